[tasks]
bmc
kind

[options]
bmc: mode bmc
bmc: depth 48
kind: mode prove
kind: depth 8

[engines]
bmc: smtbmc bitwuzla
kind: smtbmc yices

[script]
read_slang -D FORMAL -U SYNTHESIS tba_pkg.sv tba_ram_2p.sv tba_sched_pages.sv tba_sched_edf.sv tba_sched_handoff.sv tba_sched.sv tba_sched_progress_fv.sv --top tba_sched_progress_fv
prep -top tba_sched_progress_fv

[files]
../rtl/tba_pkg.sv
../rtl/tba_ram_2p.sv
../rtl/tba_sched_pages.sv
../rtl/tba_sched_edf.sv
../rtl/tba_sched_handoff.sv
../rtl/tba_sched.sv
tba_sched_progress_fv.sv
