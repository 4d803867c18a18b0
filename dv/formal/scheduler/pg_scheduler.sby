# run from the repository root
# four channels, k-induction at depth 12
# assumed: reset in the first cycle only, write-backs only for channels with
# jobs in flight, context starts only on idle channels held for a full slot;
# symbol rates, enables, holds, partition levels and the output reserve are
# unconstrained, and slots with a short output reserve are not counted
[tasks]
prove

[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top pg_scheduler_formal pg_pkg.sv pg_scheduler_arbiter.sv pg_scheduler.sv pg_scheduler_checker.sv pg_scheduler_formal.sv
prep -top pg_scheduler_formal
async2sync

[files]
rtl/pg_pkg.sv
rtl/pg_scheduler_arbiter.sv
rtl/pg_scheduler.sv
dv/checkers/pg_scheduler_checker.sv
dv/formal/scheduler/pg_scheduler_formal.sv
