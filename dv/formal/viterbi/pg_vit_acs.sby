# run from the repository root
# spread: pg_vit_acs on a two-state trellis with two branches per state,
# 6-bit path metrics, branch metrics within +-3 and a table with distinct
# predecessors on which every state reaches every state in exactly K = 2
# symbols; one ACS step every two cycles from zero metrics; k-induction at
# depth 3 over the bound 2 * K * 3 on the path-metric spread, with the
# history lemmas that make it inductive
# exact: one ACS step of pg_vit_acs at full width (16-bit path metrics,
# 13-bit branch metrics within +-4095, two states, two branches) from any
# metrics whose spread is at most 2^15 - 1 - 2 * 4095; the winner is the
# lowest branch with the largest candidate, checked by BMC at depth 5
[tasks]
spread
exact

[options]
spread: mode prove
spread: depth 3
exact: mode bmc
exact: depth 5

[engines]
smtbmc yices

[script]
spread: read_slang -D FORMAL --top pg_vit_acs_formal pg_vit_acs.sv pg_vit_acs_formal.sv
spread: prep -top pg_vit_acs_formal
exact: read_slang -D FORMAL -G STATES=2 -G ENDS=1 -G BRANCHES=2 --top pg_vit_acs_exact_formal pg_vit_acs.sv pg_vit_acs_exact_formal.sv
exact: prep -top pg_vit_acs_exact_formal
async2sync

[files]
rtl/pg_vit_acs.sv
dv/formal/viterbi/pg_vit_acs_formal.sv
dv/formal/viterbi/pg_vit_acs_exact_formal.sv
