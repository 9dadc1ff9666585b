# Scheduler progress: no job waits past its start deadline, a start is taken
# by T - START_LEAD, and the stored deadlines match their symbol time.
#
# The hand-off and the page allocator are cut out in every task, and the
# earliest-deadline choice in all but order. Their outputs are then free, so
# the proofs hold for any behaviour of theirs. The job table is full size
# (32 jobs), and so is the 32-bit output time except in order.
#
# prove: product leads, k-induction at depth 6, an unbounded proof.
# short: grid lead 6, start lead 2, records 5 to 10 cycles ahead; the same
#   unbounded proof, whose base case reaches late starts within its 7 steps.
# cover: short leads, a start, a late grid and a late start are reached.
# order: the deadline-order choice is kept, records come exactly LOOKAHEAD
#   ahead as from the timer, leads are short and compared times are 8 bits
#   wide; k-induction at depth 5 with lemmas proves that every start has
#   the earliest start time of all waiting jobs, ties to the lower stream.
[tasks]
prove product_leads
short short_leads
cover short_leads
order

[options]
prove: mode prove
prove: depth 6
short: mode prove
short: depth 7
cover: mode cover
cover: depth 12
order: mode prove
order: depth 5

[engines]
smtbmc bitwuzla

[script]
product_leads: read_slang -D FORMAL -U SYNTHESIS tba_pkg.sv tba_ram_2p.sv tba_sched_pages.sv tba_sched_edf.sv tba_sched_handoff.sv tba_sched.sv tba_sched_progress_fv.sv --top tba_sched_progress_fv --blackboxed-module tba_sched_edf --blackboxed-module tba_sched_handoff --blackboxed-module tba_sched_pages
short_leads: read_slang -D FORMAL -D FV_SHORT_LEADS -U SYNTHESIS tba_pkg.sv tba_ram_2p.sv tba_sched_pages.sv tba_sched_edf.sv tba_sched_handoff.sv tba_sched.sv tba_sched_progress_fv.sv --top tba_sched_progress_fv --blackboxed-module tba_sched_edf --blackboxed-module tba_sched_handoff --blackboxed-module tba_sched_pages
order: read_slang -D FORMAL -D FV_SHORT_LEADS -D FV_ORDER -U SYNTHESIS tba_pkg.sv tba_ram_2p.sv tba_sched_pages.sv tba_sched_edf.sv tba_sched_handoff.sv tba_sched.sv tba_sched_progress_fv.sv --top tba_sched_progress_fv --blackboxed-module tba_sched_handoff --blackboxed-module tba_sched_pages
cutpoint -blackbox
prep -top tba_sched_progress_fv

[files]
../rtl/tba_pkg.sv
../rtl/tba_ram_2p.sv
../rtl/tba_sched_pages.sv
../rtl/tba_sched_edf.sv
../rtl/tba_sched_handoff.sv
../rtl/tba_sched.sv
tba_sched_progress_fv.sv
