# Fronthaul symbol unit: a PRB is granted only to an on-time frame whose tag
# is that of the symbol bound to its stream's slot, before that symbol's
# seal, grid done, grid error or zero notice, and a written bit rises only in
# the cycle after the good END of the frame that was granted that RB, taken
# while its symbol was still bound and not sealed. The unit's own
# p_no_grant_after_seal, p_written_from_commit and p_mask_stable run with
# them.
#
# The unit is full size (eight streams, 100 RBs, four symbols per carrier,
# 32-bit output time), since those sizes come from the package. The seal
# lead is 4 cycles and requests come 1 to 12 cycles before their seal, so
# seals fall early in the run. The scheduler, the grid store, the parser and
# the PRB unit are held to their contracts as listed in the harness, and
# every other input is free.
#
# bmc: every property to depth 14, a bounded proof. A grid error is first
#   reached at step 6, a grant at step 9 and a commit at step 13, so the
#   first grants and commits with the seals, zero notices and slot frees
#   around them are checked.
# cover (not run by default, to keep CI short): a grid error (step 6), a
#   grant and a grant in the cycle before its seal (step 9), a grid done
#   (step 11) and a commit (step 13), all reached, which shows that the
#   bmc depth takes in commits.
[tasks]
bmc default
cover

[options]
bmc: mode bmc
bmc: depth 14
cover: mode cover
cover: depth 14

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS tba_pkg.sv tba_fh_pkg.sv tba_fh_sym_tab.sv tba_fh_sym_verdict.sv tba_fh_sym.sv tba_fh_sym_fv.sv --top tba_fh_sym_fv
prep -top tba_fh_sym_fv

[files]
../rtl/tba_pkg.sv
../rtl/tba_fh_pkg.sv
../rtl/tba_fh_sym_tab.sv
../rtl/tba_fh_sym_verdict.sv
../rtl/tba_fh_sym.sv
tba_fh_sym_fv.sv
