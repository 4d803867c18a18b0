# run from the repository root after the mutated copy is written
# the sample FIFO and the write queue are unchanged, so both are black boxes
[gold]
read_slang --top pg_ingress rtl/pg_pkg.sv rtl/pg_ingress.sv rtl/pg_ingress_write_queue.sv rtl/pg_sample_fifo.sv rtl/pg_ram_1rw.sv rtl/pg_ram_1r1w.sv rtl/macros/fakeram7_256x256.sv rtl/macros/fakeregfile_64x64.sv --blackboxed-module pg_sample_fifo --blackboxed-module pg_ingress_write_queue
prep -top pg_ingress

[gate]
read_slang --top pg_ingress rtl/pg_pkg.sv build/formal/mutants/m23/pg_ingress.sv rtl/pg_ingress_write_queue.sv rtl/pg_sample_fifo.sv rtl/pg_ram_1rw.sv rtl/pg_ram_1r1w.sv rtl/macros/fakeram7_256x256.sv rtl/macros/fakeregfile_64x64.sv --blackboxed-module pg_sample_fifo --blackboxed-module pg_ingress_write_queue
prep -top pg_ingress

[strategy sat]
use sat
depth 1
