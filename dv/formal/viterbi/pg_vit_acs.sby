# run from the repository root
#
# spread tasks (<trellis>_lemma<n> and <trellis>_cover)
# pg_vit_acs updates every state of a small trellis, one step every two
# cycles from zero metrics, with 6-bit path metrics. The table and the
# branch enables are free constants (any start states, repeats allowed,
# branch 0 enabled) on which every state reaches every state in exactly
# MERGE_STEPS symbols over the enabled branches. Branch metrics are free in
# every step within the clamp range +-3, so the bound holds for any input
# sequence. At MERGE_STEPS = 4 candidates differ by up to 2 * 4 * 3 + 2 * 3
# = 30 < 2^5, the same margin as 32760 < 2^15 at full width, and the proof
# uses the width only through the absence of wrap in every comparison.
#
# The invariant keeps the best state and metric of each of the last
# MERGE_STEPS steps. Every state that the best state of k steps back reaches
# in k steps lies within 3k of that best metric, and the best metric drifts
# by at most 3k in k steps, so after MERGE_STEPS steps all metrics lie within
# 3 * MERGE_STEPS of one value. Proved in one task, lemmas of this kind did
# not close in the runs tried, so each task proves one lemma (GOAL) by
# k-induction and assumes every lemma in the cycles before and the lemmas of
# lower number in the same cycle. This is sound: in a trace where a lemma
# fails, take the first such cycle and in it the lowest such lemma.
# Everything its task assumes holds up to that cycle, and the task proves
# the lemma there.
#
# Lemmas in order: pipeline, successors, exact selection at each end, floor
# and ceiling of the reach bound for k = 1 .. MERGE_STEPS, the spread bound
# 2 * MERGE_STEPS * 3 (the requirement), candidate spread, best state, and
# best-metric drift for k = 1 .. MERGE_STEPS.
#
# Trellises (states, branches, MERGE_STEPS): two (2, 2, 2), four_k2
# (4, 2, 2), four (4, 2, 4), quad_k2 (4, 4, 2), quad (4, 4, 4) and eight
# (8, 2, 3). A table that merges in fewer symbols also merges in
# MERGE_STEPS, so four and quad take every table of their size that merges
# within 4 symbols. The cover task reaches the spread bound on a table that
# needs every merge step, so the environment is not empty and the bound is
# tight.
#
# exact: one ACS step at full width (16-bit path metrics, 13-bit branch
# metrics within +-3276, two states, two branches) from any metrics whose
# spread is at most 2^15 - 1 - 2 * 3276; the winner is the lowest branch
# with the largest candidate, checked by BMC at depth 5
[tasks]
--pycode-begin--
trellises = (("two", 2, 2), ("four_k2", 4, 2), ("four", 4, 4), ("quad_k2", 4, 2), ("quad", 4, 4),
             ("eight", 8, 3))
for trellis, states, steps in trellises:
    for lemma in range(states + 3 * steps + 5):
        output(f"{trellis}_lemma{lemma}: spread")
    output(f"{trellis}_cover: spread_cover")
--pycode-end--
exact

[options]
# A wall-clock guard only. The longest task takes under 100 s of CPU time, but on a two-core
# machine the tasks share the cores with the simulations of the per-landing run.
timeout 1200
spread: mode prove
spread: depth 3
spread_cover: mode cover
spread_cover: depth 14
exact: mode bmc
exact: depth 5

# yices runs exact and the covers up to four states, where it took less CPU
# time than bitwuzla. Bitwuzla runs the lemmas and eight_cover, because yices
# and boolector took longer on the heaviest lemmas and yices on eight_cover.
[engines]
--pycode-begin--
if task == "exact" or (task and task.endswith("_cover") and task != "eight_cover"):
    output("smtbmc yices")
else:
    output("smtbmc bitwuzla")
--pycode-end--

[script]
--pycode-begin--
sizes = {
    "two": "-G STATES=2 -G BRANCHES=2 -G MERGE_STEPS=2",
    "four_k2": "-G STATES=4 -G BRANCHES=2 -G MERGE_STEPS=2",
    "four": "-G STATES=4 -G BRANCHES=2 -G MERGE_STEPS=4",
    "quad_k2": "-G STATES=4 -G BRANCHES=4 -G MERGE_STEPS=2",
    "quad": "-G STATES=4 -G BRANCHES=4 -G MERGE_STEPS=4",
    "eight": "-G STATES=8 -G BRANCHES=2 -G MERGE_STEPS=3",
}
if task and task != "exact":
    trellis, check = task.rsplit("_", 1)
    goal = check[len("lemma"):] if check.startswith("lemma") else "-1"
    output(f"read_slang -D FORMAL {sizes[trellis]} -G METRIC_W=6 -G GOAL={goal} "
           "--top pg_vit_acs_spread_formal pg_vit_acs.sv pg_vit_acs_spread_formal.sv")
    output("prep -top pg_vit_acs_spread_formal")
--pycode-end--
exact: read_slang -D FORMAL -G STATES=2 -G ENDS=1 -G BRANCHES=2 --top pg_vit_acs_exact_formal pg_vit_acs.sv pg_vit_acs_exact_formal.sv
exact: prep -top pg_vit_acs_exact_formal
async2sync

[files]
rtl/pg_vit_acs.sv
dv/formal/viterbi/pg_vit_acs_spread_formal.sv
dv/formal/viterbi/pg_vit_acs_exact_formal.sv
