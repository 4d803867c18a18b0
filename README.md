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
  statistics that are biased only when the channel is locked.
- Lock monitor with a single-pulse noncoherent TED, false-lock re-seed, and an
  S-curve probe per channel.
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
| `make coefficients` | regenerates the profile and loop files in `dv/tests/cases` |
| `make synth` | full-size synthesis and timing on ASAP7 (`BUILD=noncoherent` for the other build, `make synth-unit UNIT=name` for one unit) |
| `make pnr`, `make pnr-report` | the OpenROAD flow block by block from `syn/config.mk` and `syn/constraints.sdc`, and its report |
| `make gate-x`, `make gate-sim` | the netlist started from X in Icarus, and a short bit-exact run of it (`GATE_NETLIST` names the netlist) |

The specification is in `doc/`: `interface.rst` (ports and registers),
`datapath.rst` (bit-true algorithm and acquisition), `microarchitecture.rst`,
`verification.rst` and `design_review.rst`.

## Measured results

Every figure names the make target that measured it. Targets that have not
been measured, and checks that fail, are listed under known issues.

| figure | result | target |
|---|---|---|
| unit tests | ingress 6, egress 4, scheduler 6, register file 9, front end 30, filter bank 100,011 per seed, Viterbi engine about 191,000 per seed in each build, detectors, loops and monitor 26 in each build, model operators 401, coefficients and double-precision model 30 passing, with the 2 listed hold checks failing | `make test` |
| acquisition, 40 seeded GMSK runs at Es/N0 10 dB from a quarter of the symbol rate, B_nu T_s = 5e-3 (38 required) | RTL: 40 of 40 in the coherent build and 40 of 40 in the noncoherent build, every channel bit-exact against the bit-true model. Double-precision model: 39 of 40 and 40 of 40 | `make target-acquisition`, `make unit-signal` |
| acquisition and lock at the top level, both builds | `acquire_12db`, `acquire_8db`, four noise-only GMSK channels of 50,000 jobs each (200,000 in all) that never reach tracking and re-seed at most once per W + 9 jobs, twelve noise-only 3RC channels for 200,000 symbols each in four segments that never reach tracking, a frequency step and a coherent phase step reported as loss within 2 W + 9 jobs and re-acquired, acquisition from 0.5 times the symbol rate and no lock from 1.0, all passing with neighbours bit-exact | `make test-top` |
| quaternary acquisition, 20 runs from 1e-3 cycles per symbol at 20 dB (double-precision model) | coherent 3RC 19 of 20 (19 required), noncoherent 3RC 18 of 20 (17 required), noncoherent 2RC 20 of 20 (19 required); noise-only 3RC never reaches tracking in either build | `make unit-signal` |
| detection loss at BER 1e-4 (GMSK, two pulses, B_tau T_s = 1e-3, B_theta T_s = 1e-2) | 0.000 dB: Es/N0 9.305 dB for the RTL's bit-true model and for the double-precision model; an RTL segment of 143,264 symbols matches the bit-true model word for word (limit 0.3 dB) | `make target-detection-loss` |
| open-loop S-curves on the RTL through the probe | TED, PED and FDD probe sums identical to the bit-true model, slopes and crossings within 0.005 % of the double-precision model (limit 5 %) | `make target-scurves` |
| false lock, quaternary 3RC, B_tau T_s = 5e-3, Es/N0 12 dB (19 of 20 required) | bit-true model 20 of 20; RTL 20 of 20 in the coherent build, every run bit-exact; 18 of 20 in the noncoherent build (reported, not required) | `make target-false-lock`, `make target-false-lock-rtl` |
| quaternary BER against the double-precision model on the same input, 10 and 12 dB | coherent 2RC 1.055e-2 and 1.383e-3 (double 1.058e-2 and 1.381e-3); coherent 3RC 4.81e-3 and 9.20e-4 (4.80e-3 and 9.23e-4); noncoherent 2RC 1.369e-2 and 2.31e-3 (1.334e-2 and 2.22e-3); noncoherent 3RC 6.03e-3 and 1.12e-3 (6.09e-3 and 1.07e-3), with one channel at 10 dB hung in both models and left out; every channel bit-exact | `make test-top` (`ber_2rc_h14`, `ber_3rc_h12`) |
| mode change, one channel through GMSK, 3RC, 2RC and GMSK beside eleven at 10 Msym/s | both builds: every mode reaches tracking with no decision error after lock, the eleven neighbours identical to their solo runs | `make test-top` (`mode_change`) |
| isolation, twelve channels at 10 Msym/s with one reconfigured, one flooded or one fed noise | eleven neighbours identical beat for beat to their solo runs on the RTL in both builds; worst lag 3 jobs (allowance 5) and 35 decisions (allowance 71) | `make test-top` (`isolate_*`) |
| 50 ksym/s channel beside eleven at 10 Msym/s | bit-exact in both builds; longest wait with credit 45 cycles (bound 116 coherent, 120 noncoherent), longest credit-limited wait 11,316 cycles (bound 11,356) | `make test-top` (`slow_channel`) |
| soft reset under full traffic, access and beat in the first cycle after it | neighbours identical to their solo runs, every dropped beat counted, six contexts with at least 200 decisions after each reset | `make test-top` (`reset_neighbours`) |
| commits, soft resets, shadow writes and the output reserve where they meet | output queue filled to its reserve under long stalls, flushes racing grants in every slot phase, soft reset during a flush, shadow writes during admission, `CMD.commit` in the apply cycle, jobs in flight at a soft reset and out-of-range profile headers, all passing in both builds with every word bit-exact | `make test-top` (`reserve_*`, `reset_*`, `shadow_admission`, `commit_at_apply`, `profile_header`) |
| timing slip at the Farrow base point, +-1,500 ppm and seven timing steps | SLIP_COUNT equal to the model, at least five slips in tracking at each offset, no decision error after any slip | `make test-top` (`timing_slip`) |
| scheduler service bound | proved by 12-step induction at four channels | `make formal` (`formal-scheduler`) |
| path-metric spread | proved by induction, one lemma per task, on every two- and four-state table with two or four branches that merges within two or four symbols and every eight-state table with two branches that merges within three, with 6-bit metrics and branch metrics free within +-3; cover tasks reach the bound; exact selection at full width by BMC at depth 5 on two states | `make formal` (`formal-viterbi`) |
| ingress write queue | no word lost, duplicated or reordered, and at most 14 of 16 entries used, proved by induction at full size | `make formal` (`formal-ingress`) |
| per-landing run on a clean clone with an empty `HOME`, eight cores, nothing beside it (budget 30 min of wall time and 180 min of CPU time) | 23 min 47 s of wall time and 176 min of CPU time; 1,451,004 checks passed, 0 failed, with the 2 listed double-precision hold checks failing as known issues | `env -i PATH=$PATH HOME=$(mktemp -d) bash .ci/run` |
| planted faults | 28 of 30 deliberate one-line faults killed by their tests, the other 2 proved equivalent by eqy | `make mutants`, `make formal` (`mutants-equivalence`) |
| RTL coverage, both builds, top level (the runs on the coverage harness) with the egress and register-file unit benches | 97.80 % of lines, 98.34 % of branches (target 90 %), 25 of 25 cover points of the test plan hit where it requires | `make coverage` |
| full-size synthesis, slow corner, 600 MHz, before placement, RTL at the start of this sign-off (before the control fixes, the detector split and the output gating) | coherent build: 1,179,026 cells, 159,621.5 um2 including 15 macros, WNS +115.7 ps, no violating endpoint. Noncoherent build: 1,340,196 cells, 180,899.0 um2 including 19 macros, WNS +152.1 ps, no violating endpoint | `make synth`, `make synth BUILD=noncoherent` |
| layout | 5 of 15 blocks pass at both corners with every net routed and no DRC violation; `pg_scheduler` meets timing at both corners but leaves two router DRC violations; the others did not finish or were not run (see Layout below and known issues) | `make pnr`, `make pnr-report` |
| netlist from X in Icarus | full-size coherent netlist (same RTL as the synthesis row): every control output known for 2,000 cycles after reset, TREADY high two cycles after release; 1,771 s and 4.5 GB | `make gate-x` |
| netlist bit-exact run | not run on the full-size netlist (see known issues). The shortened run (one GMSK channel, 140 symbols) passes on the RTL elaborated by Yosys, 3 of 3 beats equal to the bit-true model | `make gate-sim` |

Unit synthesis at the slow corner and 600 MHz before placement, from
`make synth-unit UNIT=name` on the present RTL:

| unit | cells | area, um2 | worst setup slack |
|---|---|---|---|
| `pg_ingress` | 58,379 | 13,377.5 (2 macros) | +337.8 ps |
| `pg_scheduler` | 16,216 | 2,327.6 | +302.5 ps |
| `pg_front_end` | 120,937 | 14,994.0 | +71.4 ps |
| `pg_mf_bank` | 383,825 | 50,691.2 (8 macros) | +134.3 ps |
| `pg_bmu` | 78,045 | 8,760.0 | +451.0 ps |
| `pg_viterbi` | 53,772 | 7,736.9 (5 macros) | +457.5 ps |
| `pg_error_detectors` | 134,086 | 17,175.4 | +249.7 ps |
| `pg_loop_filters` with the lock monitor | 105,725 | 13,627.2 | +442.0 ps |
| `pg_egress` | 27,853 | 3,759.9 | +309.7 ps |
| `pg_apb_regs` | 179,039 | 24,012.6 | +298.6 ps |

Before placement the synchronized reset is one unbuffered net, so only data
pins are timed.

### Layout

`make pnr` takes each block through the OpenROAD flow for ASAP7 from
`syn/config.mk` and `syn/constraints.sdc` at 600 MHz, and `make pnr-report`
prints routed nets, router DRC violations and setup and hold slack at the
slow (WC) and fast (BC) corners from the flow's reports. The whole design and
the units above about 40,000 cells are too large to route here, so they are
run through their repeated sub-blocks. Slack is in ps.

| block | run as | cells | DRC | WC setup, hold | BC setup, hold | result |
|---|---|---|---|---|---|---|
| `pg_apb_channel` | one of sixteen in `pg_apb_regs` | 8,305 | 0 | 17.2, 26.5 | 352.7, 12.4 | pass |
| `pg_bmu_project` | one of four in `pg_bmu` | 7,649 | 0 | 11.0, 40.4 | 596.7, 9.3 | pass |
| `pg_vit_best` | whole, in `pg_viterbi` | 1,165 | 0 | 365.5, 44.9 | 779.4, 25.1 | pass on earlier RTL; a run on the present RTL was stopped in detailed routing for time |
| `pg_det_project` | one of ten in `pg_error_detectors` | 4,843 | 0 | 147.6, 41.2 | 945.5, 20.7 | pass on the present RTL (24 min, 2.1 GB) |
| `pg_loop_gain` | one of four in `pg_loop_filters` | 3,846 | 0 | 103.2, 68.5 | 656.3, 37.3 | pass on the present RTL (19 min, 3.0 GB) |
| `pg_scheduler` | whole | 19,185 | 2 | 191.5, 18.4 | 693.3, 12.2 | fail on the RTL before the reserve fix: timing met, two M5 spacing violations at the clock pin |
| `pg_ingress_write_queue` | whole, in `pg_ingress` | | | | | not finished |
| `pg_det_queue` | whole (8 entries of 486 bits) | | | | | not finished |
| `pg_egress` | whole | 27,853 | | | | not finished |
| `pg_sample_fifo`, `pg_det_lock_stats`, `pg_vit_acs`, `pg_lock_monitor`, `pg_admission`, `pg_mf_line_ram` (one of four line banks), `pg_nco_derotator` at two of its four lanes | whole or as stated | | | | | not run |

What no block covers, so that its layout timing is unchecked: the top-level
logic of every unit (for example 47,166 cells around the projections of
`pg_bmu`, 25,540 around the FIFO of `pg_ingress`, 58,907 in
`pg_profile_store`), `pg_farrow` (54,552 cells, whose `LANES` parameter does
not reduce its sample line), the three `pg_mf_lane` instances (about 89,000
cells each, with an adder tree written for 20 taps) and the paths between
units, which are checked only against port budgets of 30 % of the period.

## Known issues

Each line is a check that fails, a target that is missed or not yet
measured, or a weakness found by a test or by reasoning. Failing checks are
also listed in `dv/known_issues.txt`, so they run and print their failure
without failing the per-landing run.

| issue | reason |
|---|---|
| Noncoherent 3RC can stay at a timing false lock in the configuration of the quaternary BER test (`make unit-signal`, `hold_3rc_nc`, 11 of 12) | With the TED on pulses 0 to 2 the monitor sum at that false lock lies close to the false-lock threshold of 60 per symbol, so it is re-seeded only at times. Only the monitor can trigger a re-seed, so a channel that fails the coherence conditions at that point waits in state 3. The top-level run on other seeds passes |
| Noncoherent 2RC loses a correctly locked channel at Es/N0 10 dB (`make unit-signal`, `hold_2rc_nc`: 1 hang-up, 2 re-seeds in 405 windows) | The monitor sum of a locked channel has a heavy tail that reaches the false-lock threshold, and a longer window or a higher threshold fails `lock_point_2rc_nc`, which passes 20 of 20 but on 93 of 100 tuning seeds. A signed false-lock comparison or no re-seed from tracking would separate them, and neither is built |
| Quaternary lock at 10 dB depends on the offsets drawn | When a bench change shifted the random timing and phase offsets of `ber_2rc_h14`, two of six coherent 2RC channels at 10 dB ended outside tracking in both models, and one noncoherent 2RC channel at 12 dB false-locked in fixed point only, so its BER exceeded the bound. The committed draws pass |
| Quaternary acquisition range is narrow (double-precision model) | The 3RC FDD runs at B_nu T_s = 2e-5, because its pattern noise (0.092 cycles per symbol at 5e-3) is far beyond the pull-in of the phase loop. Coherent 3RC acquires from up to 1e-2 cycles per symbol (72 of 80), noncoherent 3RC from up to 3e-3. Coherent 2RC locked 20 of 40 from a quarter of the symbol rate at 12 dB. Noncoherent 2RC acquires from up to 0.5 times the symbol rate at 20 dB and 0.25 at 12 dB, and at 10 dB its BER at lock (1.4e-2) is above the 1e-2 of the lock definition. The acquisition target is for GMSK and is met |
| A first-order tracking phase loop costs about 0.5 dB at BER 1e-4 against a second-order one (one tuning run) | It keeps adding the integrator learned during acquisition, and the held FDD word leaves a small residual that a first-order loop turns into a static phase error. The loop files select the second-order loop |
| Metric spread is proved at 2, 4 and 8 states with 6-bit metrics, not at 16 states or full width (`make formal`) | The abstraction keeps the margin of the full width (a spread of 30 against 2^5 as 32,760 against 2^15). Exact selection at full width is proved only on two states; on four states and four branches it timed out at 450 s. Both are asserted in every simulation |
| Full-size synthesis predates the control fixes, the detector split and the output gating (`make synth`) | Both builds met setup on the RTL of the start of sign-off. The changed units were synthesized alone on the present RTL (table above), and the whole design was not synthesized again |
| Layout passes for 5 of 15 blocks (`make pnr-report`) | `pg_scheduler`, in its second attempt, meets setup and hold at both corners but the router leaves two M5 spacing violations between the clock pin and unused configuration pins one track away (its 7,790 pins fill three die edges). A pin placement that puts the clock on M6 is committed and not yet run, and the run predates the reserve fix. `pg_egress` did not finish in either of two attempts. `pg_ingress_write_queue` and `pg_det_queue` did not finish, and `pg_sample_fifo`, `pg_det_lock_stats`, `pg_vit_acs`, `pg_lock_monitor`, `pg_admission`, one line bank and the two-lane derotator were not run, because about 30,000 cells route in an hour here and the flows started at the beginning of the session stopped at the floorplan (a race in the flow's generated constraint files under a parallel make, now fixed). `pg_det_project` and `pg_loop_gain` pass on the present RTL, and the run of `pg_vit_best` on it was stopped in detailed routing for time. The whole design, the units above about 40,000 cells and the logic between units are covered only as the Layout section says |
| The bit-exact gate-level run has not been run on the full-size netlist (`make gate-sim`) | The netlist simulates at about one cycle a second in Icarus on a loaded machine and the shortened run needs about 9,100 cycles, so it did not finish in the session. The compile takes 12.4 GB. It passed before on a netlist with seven of ten units at gate level |
| A channel whose input stops keeps up to 20 samples unprocessed | A job waits for 13 samples in the macro, and up to 7 more can sit in the staging word |
| The top-level stimulus depends on the bench's cycle count | Eight idle cycles added to each commit changed the timing and phase offsets drawn for later channels of the same test. Every run still compares with the models on its own draws |
| `reset_neighbours` takes the start of each new context from `DROP_COUNT`, a value read from the design | The count of dropped samples places the context in the model. A fault that drops and counts one sample too many would move both together |
| The CPU time of the per-landing run is close to its budget of 180 minutes and varies from run to run (`.ci/run`) | One run of the present flow took 176 minutes. The CPU time of one commit differed by about 15 % between two runs of an earlier flow (172 and 197 minutes), so a slow run can exceed the budget. On a clean clone pinned to two cores (`taskset -c 0,1`) the same flow passed in 69 minutes 59 seconds of wall time and 139 minutes of CPU time |
| Coverage leaves out the longest top-level tests (`mode_change`, `noise_only`, `noise_only_3rc`, `ber_*`, `isolate_*`, `reset_neighbours`, `reset_in_flight`, `slow_channel`, `pull_in`) and the simulations of `target-acquisition` and `target-false-lock-rtl` (`make coverage`) | Each simulation runs once, and these run on the harness without coverage, which takes about half the time per clock cycle, so the per-landing run fits its CPU budget. Without them the coverage target and every cover point are still met (97.80 % of lines and 98.34 % of branches against 98.38 % and 98.41 % with the nine tests from `ber_*` to `pull_in`). The register-file unit bench writes its coverage every 1,024 cycles, so its last cycles are not counted |
