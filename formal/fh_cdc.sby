# Stream FIFO at four entries: entries leave in write order, each once and
# unchanged, none is written over an unread one or read before it was
# written, and delivered items form whole frames (a first beat only outside
# a frame, every later beat the next one of the same stream frame, a frame
# left unfinished closed by a cut mark, a reset mark only inside a frame).
# The output holds while stalled and is low in reset, and both sides run
# within 8 cycles of each clock after the later reset.
#
# Each clock is the global clock gated by a free enable, so the two tick in
# any order. Both resets are free. TDATA carries each beat's frame number,
# its place in the frame, TLAST, TUSER and TKEEP in its low 26 bits, and the
# rest of it is free.
#
# bmc: the core clock faster than the stream clock, as in the product,
#   every property to depth 30, a bounded proof. The first reset may end
#   after one edge of each clock, since any longer first reset leaves the
#   same state, and every later one lasts 8 edges of each clock. A full FIFO
#   is reached at step 23 and the first delivered entry at step 27, so the
#   run checks the first frames of a bring-up, not a later reset.
# cover: as bmc, a full FIFO and a delivered entry, to depth 32.
# cover_deep (not run by default): an overflow mark and a reset mark each
#   closing a frame, and an entry delivered after a later stream reset, to
#   depth 52.
# pdr (not run by default): as bmc, abc pdr. It did not close within 40
#   minutes, nor find a counterexample.
# free (not run by default): both clocks free, abc pdr, without the run
#   property, which needs the clock ratio.
[tasks]
bmc ratio default
cover ratio default
cover_deep ratio
pdr
free

[options]
bmc: mode bmc
bmc: depth 30
cover: mode cover
cover: depth 32
cover_deep: mode cover
cover_deep: depth 52
pdr: mode prove
free: mode prove
multiclock on

[engines]
bmc: smtbmc yices
cover: smtbmc yices
cover_deep: smtbmc yices
pdr: abc pdr
free: abc pdr

[script]
ratio: read_slang -D FORMAL -D SYNTHESIS -D FV_CORE_FASTER tba_pkg.sv tba_fh_pkg.sv tba_sync.sv tba_ram_2c.sv tba_fh_cdc.sv tba_fh_cdc_fv.sv --top tba_fh_cdc_fv
pdr: read_slang -D FORMAL -D SYNTHESIS -D FV_CORE_FASTER tba_pkg.sv tba_fh_pkg.sv tba_sync.sv tba_ram_2c.sv tba_fh_cdc.sv tba_fh_cdc_fv.sv --top tba_fh_cdc_fv
free: read_slang -D FORMAL -D SYNTHESIS tba_pkg.sv tba_fh_pkg.sv tba_sync.sv tba_ram_2c.sv tba_fh_cdc.sv tba_fh_cdc_fv.sv --top tba_fh_cdc_fv
prep -top tba_fh_cdc_fv
cover: chformal -cover -remove tba_fh_cdc_fv/c_overflow_cut tba_fh_cdc_fv/c_reset_cut tba_fh_cdc_fv/c_after_reset
cover_deep: chformal -cover -remove tba_fh_cdc_fv/c_entry tba_fh_cdc_fv/c_full

[files]
../rtl/tba_pkg.sv
../rtl/tba_fh_pkg.sv
../rtl/tba_sync.sv
../rtl/tba_ram_2c.sv
../rtl/tba_fh_cdc.sv
tba_fh_cdc_fv.sv
