# Receive scheduler: no queue or free-entry count out of bounds, one hand-off
# per pushed job in push order, PRACH jobs only behind symbol jobs and outside
# a window's tail, and a flush that drops every held job with its own pages.
#
# The queues are full size (16 each, set by the package). The page allocator
# is cut out, so the proof holds whatever it answers to the drain's returns.
# Jobs are compared on prach, lost, stream, two SFN bits and one bit of each
# page. The window and PRACH units are the promise model of their admission
# rule, and the flush is held four cycles or more and ends after an idle cycle.
#
# prove: k-induction at depth 2 with lemmas, an unbounded proof.
# cover: a symbol job handed off, a PRACH job held while a symbol job is
#   loaded, a flush dropping a job with pages while others are held, and a
#   drain held off for two cycles in a row with symbol jobs queued.
# bmc (not run by default): every property to depth 12.
[tasks]
prove default
cover default
bmc

[options]
prove: mode prove
prove: depth 2
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc bitwuzla
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS tba_pkg.sv tba_rx_pkg.sv tba_ram_2p.sv tba_sched_pages.sv tba_rxsched_fifo.sv tba_rxsched.sv tba_rxsched_model.sv tba_rxsched_fv.sv --top tba_rxsched_fv --blackboxed-module tba_sched_pages
cutpoint -blackbox
prep -top tba_rxsched_fv
memory_map
opt -fast
splitcells
opt_clean
bmc: chformal -remove tba_rxsched_fv/h_* tba_rxsched_fv/g_lem_*
cover: chformal -remove tba_rxsched_fv/h_* tba_rxsched_fv/g_lem_*

[files]
../rtl/tba_pkg.sv
../rtl/tba_rx_pkg.sv
../rtl/tba_ram_2p.sv
../rtl/tba_sched_pages.sv
../rtl/tba_rxsched_fifo.sv
../rtl/tba_rxsched.sv
../dv/unit/rxsched/tba_rxsched_model.sv
tba_rxsched_fv.sv
