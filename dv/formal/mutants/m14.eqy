# run from the repository root after the mutated copy is written
[gold]
read_slang --top pg_apb_channel rtl/pg_pkg.sv rtl/pg_apb_channel.sv
prep -top pg_apb_channel

[gate]
read_slang --top pg_apb_channel rtl/pg_pkg.sv build/formal/mutants/m14/pg_apb_channel.sv
prep -top pg_apb_channel

[strategy sat]
use sat
depth 1
