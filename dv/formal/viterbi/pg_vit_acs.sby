# run from the repository root
# spread: pg_vit_acs on a two-state trellis with two branches per state,
# 6-bit path metrics, branch metrics within +-3 and a table with distinct
# predecessors on which every state reaches every state in exactly K = 2
# symbols; one ACS step every two cycles from zero metrics; k-induction at
# depth 3 over the bound 2 * K * 3 on the path-metric spread, with the
# history lemmas that make it inductive
# exact: one ACS step of pg_vit_acs at full width (16-bit path metrics,
# 13-bit branch metrics within +-3276, two states, two branches) from any
# metrics whose spread is at most 2^15 - 1 - 2 * 3276; the winner is the
# lowest branch with the largest candidate, checked by BMC at depth 5
# spread4: the same spread bound on four states with two branches, 6-bit
# path metrics, branch metrics within +-3 and any table with distinct
# predecessors that merges in exactly K = 2 symbols, by k-induction at depth 3
# over every pairwise metric difference, the exact selection and the path
# lemmas of pg_vit_acs_merge_formal; bitwuzla closes it, yices did not
# finish in the runs tried
# spread4q: as spread4, with four branches per state
[tasks]
spread
exact
spread4
spread4q

[options]
timeout 900
spread: mode prove
spread: depth 3
exact: mode bmc
exact: depth 5
spread4: mode prove
spread4: depth 3
spread4q: mode prove
spread4q: depth 3

[engines]
spread: smtbmc yices
exact: smtbmc yices
spread4: smtbmc bitwuzla
spread4q: smtbmc bitwuzla

[script]
spread: read_slang -D FORMAL --top pg_vit_acs_formal pg_vit_acs.sv pg_vit_acs_formal.sv
spread: prep -top pg_vit_acs_formal
exact: read_slang -D FORMAL -G STATES=2 -G ENDS=1 -G BRANCHES=2 --top pg_vit_acs_exact_formal pg_vit_acs.sv pg_vit_acs_exact_formal.sv
exact: prep -top pg_vit_acs_exact_formal
spread4: read_slang -D FORMAL -G STATES=4 -G BRANCHES=2 -G MERGE_STEPS=2 -G METRIC_W=6 --top pg_vit_acs_merge_formal pg_vit_acs.sv pg_vit_acs_merge_formal.sv
spread4: prep -top pg_vit_acs_merge_formal
spread4q: read_slang -D FORMAL -G STATES=4 -G BRANCHES=4 -G MERGE_STEPS=2 -G METRIC_W=6 --top pg_vit_acs_merge_formal pg_vit_acs.sv pg_vit_acs_merge_formal.sv
spread4q: prep -top pg_vit_acs_merge_formal
async2sync

[files]
rtl/pg_vit_acs.sv
dv/formal/viterbi/pg_vit_acs_formal.sv
dv/formal/viterbi/pg_vit_acs_exact_formal.sv
dv/formal/viterbi/pg_vit_acs_merge_formal.sv
