# Scheduler hand-off: per stream, jobs go to tba_cpw in creation and start
# time order, at most one job per stream waits with a complete grid, no zero
# notice names a started job, every created job is handed off exactly once
# unless a flush drops it, and no symbol request, start or play is offered
# from a flush cycle to the end of its drain.
#
# The job table is full size (32 jobs, set by the package) with the real
# hand-off and page table. The deadline-order choice and the page allocator
# are cut out, and so are the grid and start deadline flags, so the proof
# holds whatever head, staging set or deadline miss they give. The deadline
# properties of the progress proof need those flags and are removed here.
#
# prove: k-induction at depth 3 with lemmas, an unbounded proof.
# cover: a finished and a zero hand-off, a second hand-off of one stream, the
#   next grid of a stream while its job runs, and a job flushed while running.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 14

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -U SYNTHESIS tba_pkg.sv tba_ram_2p.sv tba_sched_pages.sv tba_sched_edf.sv tba_sched_handoff.sv tba_sched.sv tba_sched_handoff_model.sv tba_sched_handoff_fv.sv --top tba_sched_handoff_fv --blackboxed-module tba_sched_edf --blackboxed-module tba_sched_pages
cutpoint -blackbox
cutpoint tba_sched_handoff_fv/u_dut.grid_due_r tba_sched_handoff_fv/u_dut.start_due_r
prep -top tba_sched_handoff_fv
chformal -remove tba_sched_handoff_fv/u_dut.p_*

[files]
../rtl/tba_pkg.sv
../rtl/tba_ram_2p.sv
../rtl/tba_sched_pages.sv
../rtl/tba_sched_edf.sv
../rtl/tba_sched_handoff.sv
../rtl/tba_sched.sv
../dv/unit/sched/tba_sched_handoff_model.sv
tba_sched_handoff_fv.sv
