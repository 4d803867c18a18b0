# Planigale-CPM

Planigale-CPM is a 16-channel continuous-phase-modulation telemetry
demodulator for ASAP7 at 600 MHz. It takes 512 MS/s of aggregate complex
baseband input on one AXI4-Stream port, runs each channel at 50 ksym/s to
10 Msym/s, and does reduced-complexity Laurent (PAM) sequence detection with
joint frequency, timing and phase recovery on every channel. All channels
share one time-multiplexed datapath that accepts one job (one symbol of one
channel) every four cycles.

```
 s_axis ──► pg_ingress ──► pg_sample_fifo (16 partitions, 2 SRAM banks)
                                 │
 pg_scheduler ──► pg_front_end (NCO, derotator, cubic Farrow)
                                 │
                          pg_mf_bank (120 multipliers, 4 pulses x 20 taps)
                           │            │
                        pg_bmu ──► pg_viterbi ──► pg_error_detectors
                                        │              │
 m_axis ◄── pg_egress ◄─────────────────┘       pg_loop_filters, pg_lock_monitor
                                                       │
                        loop outputs to the front end, write-back to the scheduler
 apb ◄──► pg_apb_regs (shadow and active configuration, profiles, counters)
```

## Features

- AXI4-Stream input of one 2 x 16-bit sample per beat with a 4-bit channel
  tag, never backpressured outside reset, with per-channel SRAM partitions
  and per-channel drop counters.
- Per-channel 32-bit carrier NCO and derotator, and a cubic Farrow
  interpolator from 4 to 8 input samples per symbol to exactly 4.
- Matched-filter bank of 120 real multipliers (three lanes of 20 complex
  taps, within the 128 allowed) with up to four Laurent pulses of 20 taps
  per channel, loaded as data into four coefficient profiles (GMSK,
  quaternary 2RC h = 1/4, quaternary 3RC h = 1/2 and a spare).
- Tilted-phase trellis with up to 16 states by 4 branches, modulo path
  metrics, register-exchange survivors 32 symbols deep.
- Decision-directed TED and PED at traceback depth one, non-data-aided FDD,
  first-order timing and frequency loops, and a phase loop that is second
  order during acquisition and first or second order in tracking.
- Acquisition in four lock states (frequency acquisition, frequency
  refinement, timing and phase acquisition, tracking), judged on coherence
  statistics that are biased only when the channel is locked, with a
  per-channel frequency gain schedule that steps the acquisition gain down
  before the phase loop takes over.
- Lock monitor with a single-pulse noncoherent TED whose window sum is judged
  against a signed false-lock band, a re-seed from tracking only after a run
  of false-lock windows, a re-seed of a timing false lock before lock after
  a run of windows with the reference coherence at or below a floor, a loss
  of lock only after a run of bad windows, and an S-curve probe per channel.
- Deficit-weighted job scheduler with admission control at 512 MS/s of input
  and 128 Msym/s of symbols.
- APB register file with per-channel shadow registers applied between jobs.
  The register header is `include/pg_cpm_regs.h`.

Two builds come from the top module `pg_cpm_demod` through the parameter
`COHERENT`: the coherent build (FDD, TED and PED) and the noncoherent build,
which drops the PED and keeps a per-state phase reference with a forgetting
factor of 0.875. In the noncoherent build the frequency loop runs on the FDD
until frequency refinement ends and on the decision-directed quadrature
correlation of the monitor reference after that.

## Using it

| command | what it runs |
|---|---|
| `make lint elab test formal mutants coverage` | the per-landing checks (`.ci/run` runs them in three steps, the top-level harnesses first and the planted faults last, and prints the CPU total of its recipes) |
| `make test-top` | the top-level tests of both builds (`TOP_TB_GROUPS` selects test groups) |
| `make target-acquisition target-false-lock-rtl target-detection-loss target-scurves target-false-lock` | the measured targets, also run by `make test` |
| `make target-acquisition-quaternary`, `make quaternary-draws`, `make formal-viterbi-16`, `make signal-refine-stays`, `make signal-lock-rules`, `make signal-tuning-steps`, `make signal-tuning-rules`, `make signal-tuning-3rc` | figure runs outside the per-landing run: quaternary acquisition from a quarter of the symbol rate (40 runs per mode and build), the quaternary BER tests on three fresh test seeds, the metric-spread lemmas at 16 states, and the double-precision model on tuning seeds (stays in states 3 and 1, floor and loss runs, GMSK frequency steps, the other floors and loss runs, and 3RC acquisition from a carrier offset) |
| `make coefficients` | regenerates the profile and loop files in `dv/tests/cases` |
| `make synth` | full-size synthesis and timing on ASAP7 (`BUILD=noncoherent` for the other build, `make synth-unit UNIT=name` for one unit) |
| `make pnr`, `make pnr-report` | the OpenROAD flow block by block from `syn/config.mk` and `syn/constraints.sdc`, and its report |
| `make synth-block BLOCK=name` | synthesis and timing before placement of one layout block at its layout top and parameters |
| `make port-paths` | the check, also run by `make lint`, that no unit of the top and no layout block has a combinational path from an input port to an output port |
| `make gate-x`, `make gate-sim` | the netlist started from X in Icarus, and a short bit-exact run of it (`GATE_NETLIST` names the netlist) |

The specification is in `doc/`: `interface.rst` (ports and registers),
`datapath.rst` (bit-true algorithm and acquisition), `microarchitecture.rst`,
`verification.rst` and `design_review.rst`.

## Measured results

Every figure names the make target that measured it. Targets that have not
been measured, and checks that fail, are listed under known issues.

| figure | result | target |
|---|---|---|
| unit tests | ingress 6, egress 4, scheduler 6, register file 24, front end 30, filter bank 100,011 per seed, Viterbi engine about 191,000 per seed in each build, detectors, loops and monitor 35 in each build, with every false-lock, loss and floor run reached by the random scenarios, model operators 1,242, coefficients and double-precision model 33, including `hold_3rc_nc`, `hold_2rc_nc` and `hold_2rc` | `make test` |
| acquisition, 40 seeded GMSK runs at Es/N0 10 dB from a quarter of the symbol rate, B_nu T_s = 5e-3 (38 required) | RTL: 40 of 40 in the coherent build and 40 of 40 in the noncoherent build, every channel bit-exact against the bit-true model. Double-precision model: 39 of 40 and 40 of 40 | `make target-acquisition`, `make unit-signal` |
| acquisition and lock at the top level, both builds | `acquire_12db`, `acquire_8db`, four noise-only GMSK channels of 50,000 jobs each (200,000 in all) that never reach tracking and re-seed at most once per W + 9 jobs, twelve noise-only 3RC channels for 200,000 symbols each in four segments that never reach tracking, a frequency step and a coherent phase step reported as loss within 2 W + 9 jobs and re-acquired, acquisition from 0.5 times the symbol rate and no lock from 1.0, all passing with neighbours bit-exact | `make test-top` |
| quaternary acquisition, 20 runs from 1e-3 cycles per symbol at 20 dB (double-precision model) | coherent 3RC 19 of 20 (19 required), noncoherent 3RC 18 of 20 (17 required), noncoherent 2RC 20 of 20 (19 required); noise-only 3RC never reaches tracking in either build | `make unit-signal` |
| detection loss at BER 1e-4 (GMSK, two pulses, B_tau T_s = 1e-3, B_theta T_s = 1e-2) | 0.000 dB: Es/N0 9.305 dB for the RTL's bit-true model and for the double-precision model; an RTL segment of 143,264 symbols matches the bit-true model word for word (limit 0.3 dB) | `make target-detection-loss` |
| open-loop S-curves on the RTL through the probe, every mode | TED, FDD and monitor TED of GMSK, 2RC and 3RC in both builds, the PED in the coherent build, and the false TED crossing of 3RC (1.595 input samples, 0.399 symbol): probe sums identical to the bit-true model, zero crossings and slopes within 5 % of the double-precision model. The widest gap is the noncoherent 3RC monitor TED, 3.6 % in slope, from the double-precision model's noncoherent branch choices near ties, and every coherent curve is within 0.04 %. The noncoherent PED probe reads zero, as specified | `make target-scurves` |
| false lock, quaternary 3RC, B_tau T_s = 5e-3, Es/N0 12 dB (19 of 20 required in each build) | bit-true model and RTL, every run bit-exact: 20 of 20 in the coherent build and 19 of 20 in the noncoherent build (9117 late, locked by symbol 32,808 after two floor re-seeds). Without the floor the noncoherent build gave 18 of 20 (9105 not locked, 9117 late) | `make target-false-lock`, `make target-false-lock-rtl` |
| loss of lock after a run of bad windows, quaternary BER runs (test seed 1) | coherent 2RC at 10 dB with a run of two windows: one lock and no loss on each of six channels, all tracking at the end (with one window: 2 to 6 locks and 2 to 5 losses per channel, and channel 5 outside tracking at the end); at 12 dB one lock and no loss each (before, 1 to 3 locks). 3RC and noncoherent 2RC, which keep a run of one window, unchanged. Double-precision model on tuning seeds: coherent 2RC false losses in tracking from 106 in 3,491 windows to 4 in 4,860 at 10 dB | `make test-top` (`ber_2rc_h14`, `ber_3rc_h12`), `make signal-lock-rules` |
| quaternary BER against the double-precision model on the same input, 10 and 12 dB, every channel counted | coherent 2RC 1.038e-2 and 1.479e-3 (1.043e-2 and 1.459e-3 with a loss run of one window); coherent 3RC 5.05e-3 and 9.41e-4 (5.06e-3 and 9.26e-4); noncoherent 2RC 1.375e-2 and 2.10e-3 (1.390e-2 and 2.15e-3); noncoherent 3RC 6.28e-3 and 1.04e-3 (6.36e-3 and 9.96e-4); every channel bit-exact | `make test-top` (`ber_2rc_h14`, `ber_3rc_h12`) |
| full input load, sixteen channels at exactly 512 MS/s and 128 Msym/s (GMSK, 2RC and 3RC at 8 Msym/s), then a mix at 4 and 8 samples per symbol up to 10 Msym/s at 512 MS/s | both builds: every commit at the limits admitted and one step past them refused, 512.0 MS/s accepted, no sample dropped, every channel in tracking at the end of each phase and bit-exact against the bit-true model; worst lag 3 jobs and 34 decisions (allowances as for isolation); at most 21 samples in a 256-sample partition | `make test-top` (`load_limit`) |
| mode change, one channel through GMSK, 3RC, 2RC and GMSK beside eleven at 10 Msym/s | both builds: every mode reaches tracking with no decision error after lock, the eleven neighbours identical to their solo runs | `make test-top` (`mode_change`) |
| isolation, twelve channels at 10 Msym/s with one reconfigured, one flooded or one fed noise | eleven neighbours identical beat for beat to their solo runs on the RTL in both builds; worst lag 3 jobs (allowance 5) and 35 decisions (allowance 71). The allowances are the fixed lag of the staging word, the scheduler bound, the jobs in flight and the output word, plus the requirement's one symbol per 10,000 (verification chapter, Isolation) | `make test-top` (`isolate_*`) |
| 50 ksym/s channel beside eleven at 10 Msym/s | bit-exact in both builds; longest wait with credit 45 cycles (bound 116 coherent, 120 noncoherent), longest credit-limited wait 11,316 cycles (bound 11,356) | `make test-top` (`slow_channel`) |
| soft reset under full traffic, access and beat in the first cycle after it | neighbours identical to their solo runs, every dropped beat counted, six contexts with at least 200 decisions after each reset | `make test-top` (`reset_neighbours`) |
| commits, soft resets, shadow writes and the output reserve where they meet | output queue filled to its reserve under long stalls, flushes racing grants in every slot phase, soft reset during a flush, shadow writes during admission, `CMD.commit` in the apply cycle, jobs in flight at a soft reset, out-of-range profile headers, and a context that ends at its first job and is replaced by one whose first job has the same descriptor, all passing in both builds with every word bit-exact | `make test-top` (`reserve_*`, `reset_*`, `shadow_admission`, `commit_at_apply`, `profile_header`, `context_replace`) |
| timing slip at the Farrow base point, +-1,500 ppm and seven timing steps, with the frequency loop off and the tracking timing gain raised to the acquisition gain (the loop files hold about 400 ppm in tracking, datapath chapter, Loop settings) | SLIP_COUNT equal to the model, at least five slips in tracking at each offset, bit error rate at most 1e-3 after lock and in the windows right after slips | `make test-top` (`timing_slip`) |
| scheduler service bound | proved by 12-step induction at four channels | `make formal` (`formal-scheduler`) |
| path-metric spread | proved by induction, one lemma per task, on every two- and four-state table with two or four branches that merges within two or four symbols and every eight-state table with two branches that merges within three, with 6-bit metrics and branch metrics free within +-3; cover tasks reach the bound; exact selection at full width by BMC at depth 5 on two states | `make formal` (`formal-viterbi`) |
| path-metric spread at 16 states and full width, outside the per-landing run | per-state step lemmas (one ending state, any start states, 16 states, 4 branches, branch metrics within +-3276) by induction at depth 5 and best-state lemmas on 16 free metrics, for every table that merges in exactly 1 to 4 symbols: spread bound 2 x 3276 x K, every bound reached by a cover; 26 tasks, 389 s of CPU time in all, longest 73 s. The induction over symbols that joins the lemmas is argued in the proof file, not checked by a tool | `make formal-viterbi-16` |
| ingress write queue | no word lost, duplicated or reordered, and at most 14 of 16 entries used, proved by induction at full size | `make formal` (`formal-ingress`) |
| per-landing run on a clean clone with an empty `HOME`, eight cores, nothing beside it (budget 30 min of wall time and 180 min of CPU time) | 10 min 17 s of wall time and 76 min of CPU time on the present tree on an idle machine (17 min 48 s and 113 min on an earlier tree with two small proof jobs beside it), with the top-level harnesses built from a compiler profile; 1,452,043 checks passed, 0 failed, and no listed failure | `env -i PATH=$PATH HOME=$(mktemp -d) bash .ci/run` |
| planted faults | 34 of 36 deliberate one-line faults killed by their tests, the other 2 proved equivalent by eqy; faults 31 to 36, drawn from the lines of the false-lock band, re-seed run and gain schedule, all killed by `unit-loops` | `make mutants`, `make formal` (`mutants-equivalence`) |
| RTL coverage, both builds, top level (the runs on the coverage harness) with the egress and register-file unit benches | 97.70 % of lines, 97.98 % of branches (target 90 %), 25 of 25 cover points of the test plan hit where it requires | `make coverage` |
| full-size synthesis, slow corner, 600 MHz, before placement, Booth multipliers | present RTL with the two reset release flops merged by synthesis (mended since, not yet synthesized at full size): coherent build 1,224,351 cells, 162,585.1 um2 including 15 macros (8,629.0 um2), noncoherent build 1,396,941 cells, 185,323.7 um2 including 19 macros (9,565.4 um2). In both builds `apb_pready`, `m_axis_tvalid` and `s_axis_tready` fail by up to 37,982.8 ps (noncoherent 38,039.4 ps), because the merged flop puts them on the unbuffered reset net. With that net's arcs disabled as for the reset net, both builds leave +104.1 ps and no violating endpoint, the worst from the input `apb_pwdata` into a counter of the register file. 41 and 49 min, 4.7 and 5.3 GB. On the RTL before the floor and loss runs both builds met 600 MHz (+280.5 ps and +256.6 ps). With array multipliers both builds missed by 14.3 ps at the Farrow's second Horner step | `make synth`, `make synth BUILD=noncoherent` |
| layout with composed port budgets and the reset timed | nine blocks pass at both corners with every net routed, no DRC violation and recovery and removal met: coherent `pg_vit_best`, `pg_det_project`, `pg_loop_gain`, `pg_bmu_project`, `pg_apb_channel`, `pg_scheduler` and `pg_det_lock_stats`, noncoherent `pg_vit_best` and `pg_vit_reference_1end`; the other blocks have not passed with these constraints (see Layout below and known issues) | `make pnr`, `make pnr-report` |
| netlist from X in Icarus | full-size coherent netlist of an earlier RTL (1,179,026 cells, before the control fixes, the detector split and the release flop of the handshake outputs): every control output known for 2,000 cycles after reset, TREADY high two cycles after release; 1,771 s and 4.5 GB | `make gate-x` |
| netlist bit-exact run | Verilator with functional cell models from the ASAP7 liberty, every flop, latch and RAM word from a random start: 3 of 3 beats equal to the bit-true model on the RTL elaborated by Yosys and on the top with `pg_scheduler` and `pg_egress` at gate level (44,069 cells), 225 s to translate with 3.2 GB, 492 s to compile, 92 s to run. Icarus: the same run on the RTL elaborated by Yosys, 3 of 3. Not run on the full-size netlist (see known issues) | `make gate-sim-verilator`, `make gate-sim` |
| unit netlists inside the RTL top, bit-exact | Verilator with the functional cell models, every flop, latch and RAM word from a random start, GMSK and quaternary 2RC channels through acquisition into tracking, every output word, the lock state and the lock counters equal to the bit-true model: at gate level in passing runs are, in the coherent build, `pg_scheduler` with `pg_egress`, `pg_ingress`, `pg_viterbi` with `pg_bmu`, `pg_front_end`, `pg_error_detectors`, `pg_loop_filters` with `pg_lock_monitor`, `pg_apb_regs` (its channel blocks as RTL), `pg_apb_channel` (all sixteen), `pg_mf_lane` (all three) and `pg_mf_bank` (its lanes as RTL), so every unit of the coherent build, and in the noncoherent build `pg_viterbi` (its phase reference as RTL), the phase reference `pg_vit_reference` alone, `pg_bmu`, `pg_error_detectors`, `pg_loop_filters` with `pg_lock_monitor` and `pg_apb_regs` (its channel blocks, the same RTL in both builds, as RTL), so every unit whose RTL differs between the builds; 44,069 to 144,035 cells a run (see the verification chapter, Unit netlists in the RTL top) | `make gate-units` |

Unit synthesis at the slow corner and 600 MHz before placement, from
`make synth-unit UNIT=name`, with the array multipliers used before the flow
mapped multipliers to Booth form. The rows of `pg_loop_filters` and
`pg_apb_regs` are from the RTL before the false-lock band, the gain schedule
and the refinement limit, and the lock monitor row is from the present RTL
with Booth mapping.
With Booth multipliers `pg_farrow` alone has 56,035 cells and +264.5 ps
(+70.8 ps with array multipliers):

| unit | cells | area, um2 | worst setup slack |
|---|---|---|---|
| `pg_ingress` | 58,379 | 13,377.5 (2 macros) | +337.8 ps |
| `pg_scheduler` | 16,216 | 2,327.6 | +302.5 ps |
| `pg_front_end` | 120,937 | 14,994.0 | +71.4 ps |
| `pg_mf_bank` | 383,825 | 50,691.2 (8 macros) | +134.3 ps (389,465 cells, 50,958.7 um2 and +220.0 ps with Booth multipliers on the present RTL) |
| `pg_bmu` | 78,045 | 8,760.0 | +451.0 ps |
| `pg_viterbi` | 53,772 | 7,736.9 (5 macros) | +457.5 ps |
| `pg_error_detectors` | 134,086 | 17,175.4 | +249.7 ps |
| `pg_loop_filters` with the lock monitor | 105,725 | 13,627.2 | +442.0 ps |
| `pg_lock_monitor` with the floor and loss runs | 49,246 | 6,512.2 | +645.5 ps |
| `pg_egress` | 27,853 | 3,759.9 | +309.7 ps |
| `pg_apb_regs` | 179,039 | 24,012.6 | +298.6 ps |

The table above was timed with the earlier port budgets of 30 % of the
period. With the composed budgets of half the period on the present RTL, unit
synthesis gives `pg_scheduler` 14,492 cells and +146.7 ps, `pg_egress` 27,636
cells and +67.1 ps, and `pg_ingress` 59,155 cells and +33.3 ps, each worst
path starting at an input port. The other units have not been timed with
these budgets.

Before placement the synchronized reset is one unbuffered net, so only data
pins are timed, and the arcs from its load pins are disabled.

### Layout

`make pnr` takes each block of a build through the OpenROAD flow for ASAP7
from `syn/config.mk` and `syn/constraints.sdc` at 600 MHz into
`build/pnr-coherent` or, with `BUILD=noncoherent`, `build/pnr-noncoherent`.
`make pnr-report` prints routed nets, router DRC violations, setup, hold,
recovery and removal slack at the slow (WC) and fast (BC) corners, and
checks that the port budgets in each block's final constraints compose. The
whole design and the units above about 35,000 cells are too large to route
on a machine of 24 GB, so they are run through their repeated sub-blocks.
The noncoherent build lays out only the blocks whose logic differs from the
coherent build. The runs below were made one or two at a time under an
address-space cap set by hand (`prlimit`), which the make targets do not
set. Slack is in ps.

Each block is timed alone, with input and output maximum delays of half the
period, an input minimum of 20 ps and an output minimum of -20 ps, taken from
the clock at one of its own flops, a BUFx2 driving every input and 3.898 fF
on every output. A path between two blocks is therefore covered by the checks
of both, with 40 ps of setup and 10 ps of hold left for the wire and clock
skew between them, and `make pnr-report` fails a block whose budgets leave
less. The synchronized reset enters every block as such an input, so
recovery and removal are checked at every asynchronous pin. The top level is
not laid out, so the wire and skew between blocks and the reset distribution
from `pg_reset_sync` to each unit are budgets that an assembled chip must
meet, not checked results (listed). `make pnr-report` gives each block's
reference flop and its clock latency for that purpose. `make unit-flow`, part
of `make test`, runs the report on a committed copy of a routed
`pg_bmu_project` and on one edited copy for each check, each of which must
fail with its own note.

| build | block | run as | cells | DRC | WC setup, hold | BC setup, hold | WC, BC recovery and removal | result |
|---|---|---|---|---|---|---|---|---|
| coherent | `pg_vit_best` | whole, in `pg_viterbi` | 1,168 | 0 | 81.2, 53.7 | 466.5, 29.9 | 726.7, 35.3; 759.6, 20.2 | pass (4 min, 1.3 GB) |
| coherent | `pg_det_project` | one of ten in `pg_error_detectors` | 4,487 | 0 | 142.4, 50.3 | 587.5, 27.9 | no asynchronous pin | pass (10 min, 2.0 GB) |
| coherent | `pg_loop_gain` | one of four in `pg_loop_filters` | 4,146 | 0 | 325.0, 55.3 | 601.4, 30.1 | no asynchronous pin | pass (11 min, 1.9 GB) |
| coherent | `pg_bmu_project` | one of four in `pg_bmu` | 6,484 | 0 | 353.8, 52.1 | 560.0, 26.6 | no asynchronous pin | pass (11 min, 2.4 GB) |
| coherent | `pg_apb_channel` | one of sixteen in `pg_apb_regs` | 9,312 | 0 | 141.5, 40.6 | 475.3, 20.6 | 358.9, 33.5; 568.5, 19.0 | pass (14 min, 2.9 GB) |
| coherent | `pg_scheduler` | whole | 17,642 | 0 | 81.8, 17.3 | 471.8, 10.6 | 370.4, 24.7; 582.4, 17.0 | pass at a utilization of 16 % for its 9,341 pins (81 min, 7.8 GB) |
| coherent | `pg_det_lock_stats` | at two of its four projections, in `pg_error_detectors` | 25,189 | 0 | 83.5, 45.6 | 468.5, 25.1 | no asynchronous pin | pass (52 min, 7.7 GB) |
| noncoherent | `pg_vit_best` | whole, in `pg_viterbi`, at its noncoherent payload | 2,057 | 0 | 79.1, 44.7 | 436.3, 25.6 | 700.1, 40.9; 747.6, 21.7 | pass (5 min, 1.6 GB) |
| noncoherent | `pg_vit_reference_1end` | `pg_vit_reference` (about 105,000 cells) at one branch end | 26,276 | 0 | 176.3, 47.9 | 486.9, 22.3 | 680.2, 41.2; 738.3, 20.3 | pass in its third attempt (36 min, 8.3 GB). The first two stopped in detailed routing at a 7 GB cap |

Every run used two routing threads. The late WC clock latency at the
reference flop is 124.2 ps (`pg_vit_best`) to 185.2 ps
(`pg_det_lock_stats`) in the coherent build, and 121.3 ps (`pg_vit_best`) to
183.0 ps (`pg_vit_reference_1end`) in the noncoherent build.

Before placement (`make synth-block`, WC) the blocks not yet laid out with
these constraints leave the following worst slack at their ports:

| build | block | cells | input to flop | flop to output |
|---|---|---|---|---|
| coherent | `pg_vit_acs` | 22,808 | -128.0 | 675.5 |
| coherent | `pg_egress` | 28,260 | 84.7 | 324.9 |
| coherent | `pg_ingress_write_queue` | 24,032 | 453.7 | 366.0 |
| coherent | `pg_farrow_reduced` | 28,286 | 503.6 | 675.5 |
| coherent | `pg_mf_lane_6tap` | 27,777 | 606.6 | 655.2 |
| coherent | `pg_nco_derotator_2lane` | 24,623 | 531.9 | 657.0 |
| coherent | `pg_lock_monitor_reduced` | 26,550 | 406.3 | 647.6 |
| coherent | `pg_admission` | 27,155 | 497.9 | 349.7 |
| coherent | `pg_det_queue` | 19,403 | 479.9 | 377.1 |
| coherent | `pg_mf_line_ram` | 21,323 | 388.0 | 683.5 |
| noncoherent | `pg_det_lock_stats` | 15,361 | 530.7 | 684.5 |
| noncoherent | `pg_lock_monitor_reduced` | 26,643 | 406.5 | 647.6 |

The `pg_vit_acs` row is on the present RTL, with its start states
registered in the block. Its worst path runs from the input
`old_metric_s1`, which the parent selects from its context bank, through the
start-state select and the branch-metric adder of the first stage, and takes
more than the half period that its input budget leaves. The other rows are
on the RTL before the register moves of `pg_loop_gain`, `pg_bmu_project`,
`pg_det_lock_stats` and `pg_vit_acs`, which none of them contains.
`pg_apb_channel` passes since its read multiplexer moved into
`pg_apb_regs` (before, -505.5 and -256.3 ps at WC and BC from `apb_word` to
`apb_read_data`).
`pg_det_queue` and `pg_mf_line_ram` stopped in detailed routing at caps of 4
and then 5 GB, `pg_lock_monitor_reduced` at 7 GB with three routing threads
and `pg_sample_fifo` at 3 GB, and `pg_admission` needs a utilization of 5 %
for its 17,856 pins, with which it has not been run. Every other block of
both builds (listed in `syn/syn.mk`) has not been run with these
constraints. Under the earlier constraints, whose port budgets of 30 % of
the period on each side did not compose and which left the reset untimed,
11 of the 23 coherent blocks passed (`pg_apb_channel`, `pg_bmu_project`,
`pg_vit_best`, `pg_det_project`, `pg_loop_gain`, `pg_scheduler`,
`pg_det_queue`, `pg_farrow_reduced`, `pg_bmu_reduced`,
`pg_lock_monitor_reduced`, `pg_sample_fifo`), `pg_vit_acs` missed WC setup by
4.8 ps from its start-state input, and the others did not finish or were not
run. Blocks of about 20,000 cells take 6 to 8 GB and 45 to 80 minutes.

`pg_farrow`, `pg_nco_derotator`, `pg_mf_lane`, `pg_profile_store`, `pg_bmu`,
`pg_viterbi`, `pg_vit_reference`, `pg_apb_regs`, `pg_admission`,
`pg_ingress`, `pg_lock_monitor`, `pg_det_lock_stats`, `pg_error_detectors`
and `pg_loop_filters` have size parameters for their reduced sizes, whose
defaults are the shipped sizes (see the microarchitecture, Layout sizes, and
the verification chapter, Layout size parameters). What no block covers, so
that its layout timing is unchecked: the top-level logic of
`pg_error_detectors` (83,910 cells at two projections, two channels and two
queue entries, most of it its FDD and lock statistics), `pg_loop_filters`
(38,694 cells at two channels, 15,631 of them in its four gains),
`pg_front_end` and `pg_mf_bank`, whose sub-units are too large even at their
smallest sizes for a block of about 35,000 cells. These cell counts are from
synthesis runs of the units at those parameters that no make target
repeats. These units need a hierarchical layout that places the routed
sub-blocks as macros.

## Release 1.0

Release 1.0 is the coherent and the noncoherent build of `pg_cpm_demod` as
described above: ingress with per-channel SRAM partitions, carrier NCO and
derotator, cubic Farrow interpolator, matched-filter bank, branch-metric
unit, Viterbi engine, error detectors, loop filters, lock and false-lock
monitor, scheduler with admission control, egress and the APB register file,
with the three run-time modes loaded as profiles. Its figures are those of
Measured results, each with the make target that measured it, and its known
issues are the list below.

Checked against the release rule of the requirements:

| rule | state |
|---|---|
| every feature built | met. Every unit and mode of the requirements runs at the top level in both builds. The filter bank has 120 real multipliers in three lanes of 40, within the 128 allowed |
| no known data corruption or hang | met on the known-issues list. Every channel of every test is bit-exact against the bit-true model. A listed lock failure (a late lock or a wait at a timing false point of noncoherent 3RC at 10 dB) keeps the channel running, judged every window and re-seeded by the monitor, and a commit or soft reset restarts it. Samples of a channel whose input stops are held until input resumes |
| targets measured | detection loss (the BER curve from the bit-true model, which an RTL segment of 143,264 symbols matches word for word), GMSK acquisition, false lock, isolation and the service bound are met. Quaternary acquisition from a quarter of the symbol rate is missed and listed |
| correctness properties | S-curves of every detector of both builds within 5 % (`make target-scurves`). Path metrics proven not to overflow at 2, 4 and 8 states, and at 16 states as per-state lemmas whose induction over symbols is argued by hand (listed). NCO wrap checked bit-exact in `make unit-front-end`. Service bound proven at four channels |
| `make pnr` for every block | not met: with the composed port budgets and the timed reset, 7 of 23 coherent and 2 of 8 noncoherent blocks pass, `pg_vit_acs` misses WC setup by 128.0 ps before placement, four blocks stopped on memory, the others have not run, the top-level logic of four units lies in no block, and the assembled chip is not timed (listed) |
| synthesized netlist in one top-level test | met unit by unit on an earlier RTL (`make gate-units`): every unit of the coherent build, and every unit whose RTL differs in the noncoherent build, has passed inside the RTL top at gate level, bit-exact against the bit-true model. The register moves of the layout sign-off changed the RTL of nearly every unit since, and no unit netlist has been run on it (listed). The full-size netlist has not been simulated, because it does not fit a gate-level simulation beside other work on a machine of 24 GB (listed) |
| netlist from X in Icarus leaves reset with every control output known | met on the full-size coherent netlist of an earlier RTL (1,179,026 cells, before the control fixes and the detector split), and on the present RTL only on the netlist that Yosys elaborates from the RTL, not on a synthesized netlist of the present RTL or in the noncoherent build. Its compile takes 12.4 GB, so it needs the machine alone |
| full-size synthesis meets 600 MHz before placement | not met on the present RTL: both builds leave +104.1 ps at every endpoint except the three handshake outputs, which synthesis had put on the reset net by merging the two release flops. The mend of the synthesis script has not been run at full size (listed) |
| RTL rules of the deliverable | every RTL file is as Verible formats it (`make lint`), and no file holds more than about 600 lines of logic since the lock monitor was split into three files, proven equivalent to the single file by eqy in both builds at 4 and 16 channels (a run whose script is not kept in the tree) |

Release 1.0 is therefore not declared. The lines that keep it back are
the layout of the blocks that have not passed or not run with the composed
port budgets and of the logic that lies in no block, the timing of the
assembled chip, the full-size synthesis, whose handshake outputs failed on
the present RTL and whose mend has not been run at full size, and the unit
netlists in the RTL top and the netlist from X, which have not run on the
present RTL. Each is listed below.

## Known issues

Each line is a check that fails, a target that is missed or not yet
measured, or a weakness found by a test or by reasoning. A check of the
per-landing run that fails is also listed in `dv/known_issues.txt`, so it
runs and prints its failure without failing that run. No check of the
per-landing run fails at present, so the file is empty. The figure runs
outside it (`make target-acquisition-quaternary`, whose first simulation of
each mode and build also runs in the per-landing run, `make quaternary-draws`,
`make pnr`, `make gate-units`) print their failures as failures.

| issue | reason |
|---|---|
| Quaternary lock at 10 dB fails on two fresh draws in noncoherent 3RC (`make quaternary-draws`, 10 of 12 runs pass on the present RTL, 11 min 58 s of wall time) | Every channel of every run is bit-exact against the bit-true model, and every coherent and noncoherent 2RC run passes (coherent 2RC decides at a bit error rate of 1.07e-2 to 1.13e-2 at 10 dB, near the limit of the lock definition). In seed 2 the timing of stream 73002 settles at a false point about 1.4 samples from the true one. In some windows its reference sum lies just above the floor and its monitor sum inside the band, and each re-seed of one sample leaves it on the side of the false point, so only the fifth re-seed, at job 32,812, reaches the true point and the channel ends in state 3. The double-precision model leaves after its first re-seed and locks at job 16,401. In seed 3 the RTL and the bit-true model pull stream 73001 to a false point, and it locks one symbol over at job 20,506 after two re-seeds, while the double-precision model locks at job 12,296. The test counts errors from symbol 3,000, so each late lock exceeds its 5 % limit. Before the floor and loss runs 9 of 12 passed |
| Quaternary acquisition from a quarter of the symbol rate misses the 38 of 40 of the acquisition target in every quaternary mode and build (`make target-acquisition-quaternary`, Es/N0 12 dB, seeds 4001 to 4040) | RTL: coherent 2RC 28 of 40 (lock events of 36 runs by job 6,000 at a median of 2,569 and a 90th percentile of 4,616), noncoherent 2RC 0 of 40 (16 runs lock at job 5,385), 3RC 0 of 40 in both builds. The 3RC FDD's pattern noise leaves the word 0.016 cycles per symbol rms from the offset after a five-thousand-symbol gain schedule, (a tuning run of the double-precision model that is not kept as a make target), against a phase-loop pull-in of a few thousandths, so 3RC keeps its FDD at 2e-5 and acquires only from offsets up to about 1e-2 cycles per symbol in the coherent build and 3e-3 in the noncoherent build, figures of an earlier tree that `make signal-tuning-3rc` remeasures (on the present tree coherent 3RC acquires from 1e-2 in 69 of 80 runs at 20 dB and 67 of 80 at 12 dB). The earliest lock of noncoherent 2RC is `3 W + 9` = 5,385 jobs, and a shorter window breaks the hold check. The tuning runs and their figures are in the datapath specification, and the 4,000 symbols stay |
| A first-order tracking phase loop costs about 0.5 dB at BER 1e-4 against a second-order one (a tuning run of the double-precision model that is not kept as a make target) | It keeps adding the integrator learned during acquisition, and the held FDD word leaves a small residual that a first-order loop turns into a static phase error. The loop files select the second-order loop |
| Metric spread at 16 states is proved as per-state lemmas whose composition over symbols is argued by hand (`make formal-viterbi-16`) | The step lemmas (one ACS ending state, any start states, full width) and the best-state lemmas pass at 16 states for tables that merge in one to four symbols. The induction over symbols that joins them, and the claim that the four ending states of a cycle share only the branch enables, are not checked by a tool. Exact selection at full width is proved only on two states, and the per-landing proofs stay at 2, 4 and 8 states with 6-bit metrics |
| Layout with the composed port budgets and the timed reset passes for nine of the 31 blocks of the two builds (`make pnr-report`, `make pnr-report BUILD=noncoherent`) | Coherent `pg_vit_best`, `pg_det_project`, `pg_loop_gain`, `pg_bmu_project`, `pg_apb_channel`, `pg_scheduler` and `pg_det_lock_stats` and noncoherent `pg_vit_best` and `pg_vit_reference_1end` pass. `pg_loop_gain` (-137.1 ps before), `pg_bmu_project` (-128.5 ps) and `pg_det_lock_stats` (-380.5 ps before placement) pass since the flop of the parent that drove their multipliers moved into them. `pg_vit_acs` misses WC setup by 128.0 ps before placement, its best figure with these budgets, on the path from its input `old_metric_s1` through the start-state select and the first adder, which needs more than the half period of its input budget. It passes in the flat netlist, where the parent's context bank and this stage share one period, and would need the bank select registered inside the block or a budget of its own for that port. `pg_apb_channel` (-505.5 ps from input to output) passes since its read multiplexer moved into `pg_apb_regs`. `pg_det_queue` and `pg_mf_line_ram` stopped in detailed routing at caps of 4 and 5 GB, `pg_lock_monitor_reduced` at 7 GB with three routing threads, and `pg_sample_fifo` at 3 GB; they need about 8 GB with two threads. The other coherent and noncoherent blocks have not been run with these constraints, because a block of about 20,000 cells takes 45 to 80 minutes and 6 to 8 GB, so only one or two run at a time. Their timing before placement (Layout above) leaves at least 84.7 ps at every port. With the grown channel configuration `pg_scheduler` needs a utilization of 16 % and `pg_admission` 5 % for their pins. The top-level logic of `pg_error_detectors`, `pg_loop_filters`, `pg_front_end` and `pg_mf_bank` lies in no block, and the logic that now sits in front of a moved flop (the write decision of `pg_apb_regs`, the configuration select of `pg_loop_filters`, the profile lookup of `pg_viterbi`) is timed in no layout block, only in a layout of its unit at reduced size where one exists (`pg_apb_regs_reduced`, `pg_viterbi_reduced`, not yet run with these constraints) and before placement in full-size synthesis |
| Sub-modules that are not layout blocks keep paths from an input port to an output port (`make port-paths` reports none at the ports it checks) | `make port-paths`, part of `make lint`, finds no such path at the ports of `pg_cpm_demod`, of each unit it instantiates and of each layout block in either build. The sub-modules `pg_scheduler_arbiter` (grant from request and priority mask), `pg_lock_rules` (reseed from the window rules) and `pg_sine_table` (magnitude from index) keep such paths. They are timed inside the block or unit that holds them, but would need a register at one side if one were laid out alone |
| The assembled chip is not timed, so the margins between blocks are budgets, not results | The top level is not laid out. Wire and clock skew between two blocks must stay within 40 ps at setup and 10 ps at hold, and the reset distribution from `pg_reset_sync` must reach each unit's `rst_n` within its input budget of 833 ps. Each block's port delays are taken from the clock at one of its own flops, whose latency `make pnr-report` gives: the late WC latency runs from 124.2 ps (`pg_vit_best`) to 185.2 ps (`pg_det_lock_stats`) in the coherent build and from 121.3 ps to 183.0 ps (`pg_vit_reference_1end`) in the noncoherent build, a spread of about 61 ps in each, so the top-level clock tree must balance the blocks' insertion delays rather than deliver one latency to every block. Early and late arrival at one flop differ by up to 14 ps at WC, more than the hold margin, so an assembly must compare like arrivals. A route of 100 um between blocks with one BUFx2 driver takes about 80 ps by estimate, so long links between units would need a register or the assembled design timed with the routed blocks |
| The error-detector checker sees a context start only as a job 0 of age 0, and two checkers compare 32-bit job numbers | `push_not_repeated` requires every push to be the next job of its channel or a job 0 of age 0, so a job 0 pushed twice within one context is not caught. Catching it needs the context-start strobe at the unit. The filter-bank and Viterbi checkers compare job numbers where the RTL uses the saturating age, so they would fire on legal input after 2^32 jobs of one channel (about 229 s of one channel at 600 MHz), which no simulation reaches |
| Noncoherent 2RC holds only about 17 ppm of sample-rate offset in tracking, by the formula of the datapath chapter (Loop settings), not measured | Its timing threshold is 0.0043 symbol against 0.1 for the other modes, so with a first-order tracking timing loop at B T_s = 1e-3 its mean timing error reaches the threshold at about 17 ppm, beyond which a channel reports losses and locks every few windows while its decisions stay right |
| Full-size synthesis of the present RTL fails at the three handshake outputs, and its mend has not been synthesized at full size (`make synth`, `make synth BUILD=noncoherent`) | The keep attribute that holds the handshake release flop apart from the reset release flop matched no module, because read_slang names each module after its instance path, and was set after the first opt pass, which had already merged the two. `apb_pready`, `m_axis_tvalid` and `s_axis_tready` then hang on the unbuffered reset net before placement and fail by about 38 ns. The synthesis script now sets the attribute first and by a wildcard, which keeps the two flops apart in a test of the synchronizer alone, and the timing script fails a netlist whose release flops are merged, but the full-size runs (41 and 49 minutes, 4.7 and 5.3 GB) have not been repeated. Every other endpoint leaves +104.1 ps in both builds |
| The netlist from X has not run on the present RTL or in the noncoherent build (`make gate-x`) | It passed on the full-size coherent netlist of an earlier RTL (1,179,026 cells), before the control fixes, the detector split and the release flop that now drives TREADY and gates TVALID and PREADY, outputs that the check watches. On the present RTL it passes on the netlist that Yosys elaborates from the RTL, with TREADY first high two cycles after release. Its Icarus compile takes 12.4 GB, so it needs the machine without a layout beside it |
| The bit-exact gate-level run has not been run on the full-size netlist (`make gate-sim-verilator`, `make gate-sim`) | In Icarus the compile takes 12.4 GB and the run about one cycle a second, so the run of about 9,100 cycles did not finish. In Verilator the translation grows by about 10 kB a cell in the unit netlists, which puts the full-size netlist at 12 to 21 GB and 15 to 30 minutes before a compile of about 20 minutes, so it was not attempted, because it would not fit beside other work on a machine of 24 GB. It passes on the top with two units at gate level and passed before in Icarus with seven of ten units at gate level. The top has no reduced size to run instead, because its channel count is a package constant |
| The unit-netlist runs inside the RTL top are on an earlier RTL (`make gate-units`) | The runs of the units that the register moves of the layout sign-off changed predate those moves, which touched `pg_ingress`, `pg_sample_fifo`, `pg_front_end`, `pg_scheduler`, `pg_egress`, `pg_bmu`, `pg_viterbi`, `pg_error_detectors`, `pg_loop_filters`, `pg_apb_regs`, `pg_reset_sync` and the top. Those changes keep every cycle at the unit ports, as the unit benches and top-level tests show bit-exact against the bit-true model in both builds (for the moves into `pg_loop_gain` and `pg_vit_acs` also a Yosys equivalence proof of `pg_loop_filters` and `pg_viterbi` at full size in both builds, every point proven, a run not kept in the tree), but no netlist of their present RTL has been simulated. The noncoherent `pg_viterbi` (its phase reference as RTL) and `pg_bmu` runs are older still, on the RTL before the floor and loss runs, with both fields 0. The loop-filter rows ran before the lock monitor was split into three files, which eqy proved equivalent. Each run must fit the 3 GB cap that `make gate-units` sets (`GATE_UNIT_CAP`) |
| For GMSK the noncoherent TED and the monitor TED cross zero at a delay of about -0.05 symbol (`make target-scurves`) | The coherent TED crosses at zero. The bit-true and double-precision models agree, so this is the specified detector, and a noncoherent channel tracks about 0.05 symbol from the coherent timing point. Its cost is inside the noncoherent BER figures above |
| A channel whose input stops keeps up to 19 samples unprocessed | A job waits for 13 samples in the macro, so up to 19 samples (12 in the macro and 7 in the staging word) can be left. They are processed when input resumes, and a soft reset or the enabling of a disabled channel discards them |
| The size parameters of the layout blocks are proven to leave the shipped build unchanged except in four units (verification chapter, Layout size parameters) | The noncoherent `pg_bmu` proof was undecided after 20 minutes, the noncoherent `pg_viterbi` proof ran out of its 2 GB cap with 24,042 of 26,314 points proven and none failed, the noncoherent `pg_apb_regs` was not checked, and `pg_profile_store` was checked by random writes and reads only. Every unit bench and top-level test runs at the shipped sizes, bit-exact against the bit-true model in both builds |
| The refinement limit of 15 windows, set in every loop file, ends some stays in states 3 and 1 that would have ended in lock (`make signal-refine-stays`, outside the per-landing run) | The longest stays of channels that lock on the tuning seeds are 16 to 18 windows in coherent GMSK, coherent 2RC and both builds of 3RC, above the 15 that the 4-bit `refine_windows` field holds. Within the same runs 999 of 1,000 coherent GMSK channels lock with the limit (1,000 without), 807 coherent 2RC (814), 977 coherent 3RC (979) and 964 noncoherent 3RC (968). Those channels are re-seeded and return to frequency acquisition instead of locking within the run. The limit ends the wait in states 3 and 1 that a carrier step after the gain schedule, or a timing false lock inside the band, caused before |
| A loss in 2RC can be reported later than `(B + 1) W + 9` jobs, and noncoherent 2RC and GMSK keep a loss run of one window (`make signal-lock-rules`) | After a frequency step of 0.1 cycles per symbol some windows stay frequency and timing good. Coherent 2RC with `B = 2` reported the step in 40 of 40 runs, 31 within `3 W + 9` jobs and all within 1,352. Noncoherent 2RC with `B = 2` missed 2 of 39 steps whose windows alternated between bad and good, so it keeps `B = 1`, with 14 false losses in 597 windows at 10 dB and 6 in 631 at 12 dB. A loss back to state 0 still restarts the frequency gain schedule |
| The 3RC floor is crossed by noise at about Es/N0 0 dB and by carriers slipping by 3e-2 cycles per symbol or more (`make signal-lock-rules`) | The floor is an absolute level of `c_ref`, which scales with the input and noise power. At a noise power of 0 dB it re-seeded 32 and 13 of 180 windows of noise-only channels in the two builds, which count false locks and raise the false-lock event but never reach tracking, and in 1,440 acquisition runs per build it re-seeded 7 and 21 times, costing a timing pull-in. A false point whose `c_ref` alternates between frequency good and below the floor still passes through state 0 unless `floor_windows` is 1, as the 3RC loop files set it |
| Three event-count checks of the directed loss scenarios of the loops bench fail on some seeds other than the committed one (`make unit-loops LOOPS_SEED=n`) | In the noncoherent build `loss` does not reach its timing loss on seeds 23 and 26, and `loss_run` does not count a run down on channel 2 on seed 28. These check that a scenario reached its event, and the RTL equals the bit-true model on every seed. The per-landing run uses seed 1. The random scenarios steer ten of sixteen channels through every false-lock, loss and floor run, and seeds 1 to 41 reach every one of them in both builds |
| The noncoherent build meets the false-lock target with no margin (`make target-false-lock-rtl`: 19 of 20, 19 required) | Run 9117 waits at a timing false lock whose monitor sum lies inside the band and is re-seeded twice by the floor, but locks only at symbol 32,808, after the 30,000 of the rule. In the double-precision model the floor raised the noncoherent tuning runs from 151 to 157 of 160 |
| `reset_neighbours` checks `DROP_COUNT` exactly only where no input beat falls between the last `STATUS` read that shows the reset pending and the first that shows it done (`make test-top`: 2 of 5 resets in the coherent build, 3 of 5 in the noncoherent build) | The bench records the cycle of every beat and APB access and bounds the drops of each reset from that record, because polling `STATUS` tells the end of the reset only to within a read. A fault that drops and counts one sample more, within that gap, moves the count and the context start in the model together, as before |
| The run time of the per-landing run varies from run to run and has reached its wall-time budget of 30 minutes (`.ci/run`) | The last passing run took 10 minutes 17 seconds of wall time and 76 minutes of CPU time on an idle machine, and one before it 17 minutes 48 seconds and 113 minutes with two small proof jobs beside it, with the profile-guided harnesses (one measurement of the flow before them gave 26.2 minutes and 193 CPU minutes), and an earlier one 30 minutes 15 seconds and 118 minutes on nearly the same flow. The CPU time of one commit differed by about 15 % between two runs of an earlier flow (172 and 197 minutes), so a slow run can exceed the budget. On a clean clone pinned to two cores (`taskset -c 0,1`) an earlier flow passed in 69 minutes 59 seconds of wall time and 139 minutes of CPU time |
| Coverage leaves out the longest top-level tests (`mode_change`, `noise_only`, `noise_only_3rc`, `ber_*`, `isolate_*`, `reset_neighbours`, `reset_in_flight`, `slow_channel`, `pull_in`, `load_limit`, `acquire_quarter_*`) and the simulations of `target-acquisition` and `target-false-lock-rtl` (`make coverage`) | Each simulation runs once, and these run on the harness without coverage, which takes about half the time per clock cycle, so the per-landing run fits its CPU budget. Without them the coverage target and every cover point are still met (97.50 % of lines and 97.91 % of branches on this tree, and on an earlier tree 97.80 % and 98.34 % against 98.38 % and 98.41 % with the nine tests from `ber_*` to `pull_in`). The register-file unit bench writes its coverage every 1,024 cycles, so its last cycles are not counted |
