# Page allocator at eight pages and two pages per job: no page given twice,
# none freed twice, every page exactly once in the free list, the staging set
# or the owned set. k-induction, an unbounded proof; it closes at depth 2.
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -U SYNTHESIS tba_sched_pages.sv tba_sched_pages_fv.sv --top tba_sched_pages_fv
prep -top tba_sched_pages_fv

[files]
../rtl/tba_sched_pages.sv
tba_sched_pages_fv.sv
