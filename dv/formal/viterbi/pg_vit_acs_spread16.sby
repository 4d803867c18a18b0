# run from the repository root
#
# step tasks (merge<K>_ceiling, merge<K>_floor<k>, merge<K>_step_cover)
# One ACS step of pg_vit_acs at full width (16 states, 4 branches, 16-bit
# path metrics, 13-bit branch metrics within +-3276) for one ending state
# with any start states. The old metrics, the best metric of the step before
# (previous_best) and the best metric of k steps back (depth_best) are free.
# Every enabled predecessor is assumed within [-2 * 3276 * K, 0] of
# previous_best. The ceiling lemma puts the new metric within
# [-2 * 3276 * K - 3276, 3276] of previous_best. The floor lemma at depth k
# also assumes previous_best within 3276 * (k - 1) of depth_best, and puts the
# new metric within 3276 * k of depth_best when an enabled predecessor lies
# within 3276 * (k - 1) of it.
#
# best tasks (merge<K>_best, merge<K>_best_cover)
# Sixteen free metrics, of which the first state_count belong to the trellis,
# meet the step conclusions: all meet the ceiling and the floor at depth K,
# and for each k < K some state meets the floor at depth k. Then every metric
# lies within [-2 * 3276 * K, 0] of a state that no other state beats, and
# that state lies within 3276 * k of the best metric of k steps back. Beats
# agrees with the order of the offsets from depth_best[K], so the state of
# largest offset is such a state.
#
# The lemmas compose by induction over steps. B(t) is the state of largest
# offset at step t and depth_best[k] at step t is the metric of B(t - k), with
# zero metrics and B = 0 before the first step. A state that B(t - k) reaches
# in k symbols has an enabled predecessor that B(t - k) reaches in k - 1, so
# the floor carries over one depth per step, and by the merge condition every
# state is reached at depth K. The best lemmas then give the spread and drift
# that the step lemmas of step t + 1 assume, in the same window predicates.
# The reach argument and the induction are not checked by a tool.
#
# Each task takes one ending state, because four ends took 390 s of process
# time on merge4_floor4 against 10 s for one. The ends share only the branch
# enables, so every end of the four is the same lemma.
#
# Prove at depth 5 so that the base case holds a completed step. At depth 3 a
# wrong bound came back unknown from the induction instead of failing.
[tasks]
--pycode-begin--
for merge in range(1, 5):
    output(f"merge{merge}_ceiling: step prove_step")
    for depth in range(1, merge + 1):
        output(f"merge{merge}_floor{depth}: step prove_step")
    output(f"merge{merge}_best: best prove_best")
    output(f"merge{merge}_step_cover: step cover_step")
    output(f"merge{merge}_best_cover: best cover_best")
--pycode-end--

[options]
# a wall-clock guard, the process time is checked by the make target
timeout 300
prove_step: mode prove
prove_step: depth 5
prove_best: mode prove
prove_best: depth 1
cover_step: mode cover
cover_step: depth 6
cover_best: mode cover
cover_best: depth 1

[engines]
smtbmc bitwuzla

[script]
--pycode-begin--
if task:
    merge = int(task[len("merge"):].split("_")[0])
    check = task.split("_", 1)[1]
    if check.startswith("floor"):
        depth = int(check[len("floor"):])
    elif check == "step_cover":
        depth = merge
    else:
        depth = 0
    if check in ("best", "best_cover"):
        output(f"read_slang -D FORMAL -G MERGE_STEPS={merge} "
               "--top pg_vit_acs_spread16_best_formal pg_vit_acs_spread16_best_formal.sv")
        output("prep -top pg_vit_acs_spread16_best_formal")
    else:
        output(f"read_slang -D FORMAL -G MERGE_STEPS={merge} -G DEPTH={depth} -G ENDS=1 "
               "--top pg_vit_acs_spread16_step_formal pg_vit_acs.sv pg_vit_acs_spread16_step_formal.sv")
        output("prep -top pg_vit_acs_spread16_step_formal")
--pycode-end--
async2sync

[files]
rtl/pg_vit_acs.sv
dv/formal/viterbi/pg_vit_acs_spread16_step_formal.sv
dv/formal/viterbi/pg_vit_acs_spread16_best_formal.sv
