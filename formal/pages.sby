[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -U SYNTHESIS tba_sched_pages.sv tba_sched_pages_fv.sv --top tba_sched_pages_fv
prep -top tba_sched_pages_fv

[files]
../rtl/tba_sched_pages.sv
tba_sched_pages_fv.sv
