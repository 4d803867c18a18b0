# run from the repository root
# pg_ingress at full size with its checker bound; the macro contents are cut
# points, so read data is free and only the bank ports matter; reset in the
# first cycle only, then any input traffic, flushes and accept masks, and
# reads under the front-end contracts of the checker
# words: k-induction at depth 4 of the write-queue properties (watched word
# leaves once, in order, unchanged and in time; pointers; live words leave by
# a write; no push into a full queue), with the queue load bound assumed
# load: k-induction at depth 2 of the queue load bound (eight per queued word
# plus the staged samples of all channels) and the read-phase lemmas it needs,
# with the other checks removed
# bitwuzla runs both tasks, because yices did not finish load in the runs tried
# and took about eight times the CPU time of bitwuzla on words
[tasks]
words
load

[options]
timeout 900
words: mode prove
words: depth 4
load: mode prove
load: depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top pg_ingress_formal pg_pkg.sv pg_ram_1rw.sv pg_ram_1r1w.sv fakeram7_256x256.sv fakeregfile_64x64.sv pg_sample_fifo.sv pg_ingress_write_queue.sv pg_ingress.sv pg_ingress_checker.sv pg_ingress_formal.sv --blackboxed-module fakeram7_256x256 --blackboxed-module fakeregfile_64x64
cutpoint -blackbox
prep -top pg_ingress_formal
async2sync
setundef -undriven -anyseq
words: chformal -assert2assume c:*load_limit* c:*load_reserve*
load: chformal -assert -remove c:*watch* c:*pointers* c:*pop_valid* c:*live_written* c:*no_overflow*

[files]
rtl/pg_pkg.sv
rtl/pg_ram_1rw.sv
rtl/pg_ram_1r1w.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeregfile_64x64.sv
rtl/pg_sample_fifo.sv
rtl/pg_ingress_write_queue.sv
rtl/pg_ingress.sv
dv/checkers/pg_ingress_checker.sv
dv/formal/ingress/pg_ingress_formal.sv
