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
| `make lint elab test formal mutants coverage` | the per-landing checks, as `.ci/run` calls them |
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
| unit tests | ingress 6, egress 4, scheduler 6, register file 9, front end 30, filter bank 100,011 per seed, Viterbi engine about 191,000 per seed in each build, detectors, loops and monitor 26 in each build, model operators 401, coefficients and double-precision model 24, all passing | `make test` |
| acquisition, 40 seeded GMSK runs at Es/N0 10 dB from a quarter of the symbol rate, B_nu T_s = 5e-3 (38 required) | RTL: 40 of 40 in the coherent build and 40 of 40 in the noncoherent build, every channel bit-exact against the bit-true model. Double-precision model: 39 of 40 and 40 of 40 | `make target-acquisition`, `make unit-signal` |
| acquisition and lock at the top level, both builds | `acquire_12db`, `acquire_8db`, a noise-only channel for 200,000 symbols that never reaches tracking and re-seeds at most once per W + 9 jobs, a frequency step and a coherent phase step reported as loss within 2 W + 9 jobs and re-acquired, acquisition from 0.5 times the symbol rate and no lock from 1.0, all passing with neighbours bit-exact | `make test-top` |
| detection loss at BER 1e-4 (GMSK, two pulses, B_tau T_s = 1e-3, B_theta T_s = 1e-2) | 0.000 dB: Es/N0 9.305 dB for the RTL's bit-true model and for the double-precision model (limit 0.3 dB); an RTL segment of 143,264 symbols matches the bit-true model word for word | `make target-detection-loss` |
| open-loop S-curves on the RTL through the probe | TED, PED and FDD probe sums identical to the bit-true model, slopes and crossings within 0.01 % of the double-precision model (limit 5 %) | `make target-scurves` |
| false lock, quaternary 3RC, B_tau T_s = 5e-3, Es/N0 12 dB (19 of 20 required) | bit-true model 20 of 20; RTL 20 of 20 in the coherent build, every run bit-exact; 16 of 20 in the noncoherent build (reported, not required) | `make target-false-lock`, `make target-false-lock-rtl` |
| quaternary BER against the double-precision model on the same input, 10 and 12 dB | coherent 2RC 1.055e-2 and 1.383e-3 (double 1.058e-2 and 1.381e-3); coherent 3RC 5.30e-3 and 1.67e-3 (5.28e-3 and 1.70e-3); noncoherent 3RC 6.03e-3 and 1.68e-3 (6.09e-3 and 1.57e-3); noncoherent 2RC 2.37e-3 at 12 dB (2.25e-3); every channel bit-exact | `make test-top` (`ber_2rc_h14`, `ber_3rc_h12`) |
| isolation, twelve channels at 10 Msym/s with one reconfigured, one flooded or one fed noise | eleven neighbours identical beat for beat to their solo runs on the RTL in both builds; worst lag 3 jobs (allowance 5) and 35 decisions (allowance 71) | `make test-top` (`isolate_*`) |
| 50 ksym/s channel beside eleven at 10 Msym/s | bit-exact; longest wait with credit 45 cycles (bound 116), longest credit-limited wait 11,316 cycles (bound 11,356) | `make test-top` (`slow_channel`) |
| soft reset under full traffic, access and beat in the first cycle after it | neighbours identical to their solo runs, every dropped beat counted | `make test-top` (`reset_neighbours`) |
| timing slip at the Farrow base point, +-1,500 ppm and a timing step | SLIP_COUNT equal to the model, no decision error after any slip | `make test-top` (`timing_slip`) |
| scheduler service bound | proved by 12-step induction at four channels | `make formal` (`formal-scheduler`) |
| path-metric spread | proved by induction on a two-state trellis and on a four-state trellis for tables that merge in two symbols (two and four branches); exact selection by BMC at depth 5 on two states | `make formal` (`formal-viterbi`) |
| ingress write queue | no word lost, duplicated or reordered, and at most 14 of 16 entries used, proved by induction at full size | `make formal` (`formal-ingress`) |
| planted faults | 28 of 30 deliberate one-line faults killed by their tests, the other 2 proved equivalent by eqy | `make mutants`, `make formal` (`mutants-equivalence`) |
| RTL coverage, both builds, top level with the egress and register-file unit benches | 98.59 % of lines, 98.48 % of branches (target 90 %), 25 of 25 cover points | `make coverage` |
| full-size synthesis, coherent build, slow corner, 600 MHz, before placement | 1,138,129 cells, 154,582 um2 including 15 macros; WNS -23.8 ps on 6 endpoints in the Farrow before its last fix | `make synth` |
| layout | 4 blocks pass at both corners (`pg_bmu_project`, `pg_det_project`, `pg_loop_gain`, `pg_vit_best`); see known issues | `make pnr`, `make pnr-report` |
| netlist from X in Icarus | full-size netlist: every control output known for 2,000 cycles after reset | `make gate-x` |
| netlist bit-exact run | two GMSK channels, 6 of 6 beats equal to the bit-true model on the RTL elaborated by Yosys and on a netlist with seven of ten units at gate level | `make gate-sim` |

Unit synthesis at the slow corner and 600 MHz before placement, from
`make synth-unit UNIT=name`:

| unit | cells | area, um2 | worst setup slack |
|---|---|---|---|
| `pg_ingress` | 58,664 | 13,408.5 (2 macros) | +351.8 ps |
| `pg_scheduler` | 16,341 | 2,342.8 | +315.9 ps |
| `pg_front_end` | 120,937 | 14,994.0 | +71.4 ps |
| `pg_mf_bank` | 383,982 | 50,726.8 (8 macros) | +134.3 ps |
| `pg_bmu` | 78,185 | 8,763.4 | +451.0 ps |
| `pg_viterbi` | 54,127 | 7,751.0 (5 macros) | +457.5 ps |
| `pg_error_detectors` | 120,170 | 15,749.1 | +231.3 ps after the lock statistics were added |
| `pg_loop_filters` with the lock monitor | 108,666 | 14,076.6 | +426.1 ps after the redesign |
| `pg_egress` | 28,407 | 3,805.8 | +346.6 ps |
| `pg_apb_regs` | 174,893 | 23,627.2 | +355.4 ps |

The cell and area figures of the detectors and loops are from before the
redesign of lock detection, and their slacks from after it.

## Known issues

Each line is a check that fails, a target that is missed or not yet
measured, or a weakness found by a test or by reasoning. Failing checks are
also listed in `dv/known_issues.txt`, so they run and print their failure
without failing the per-landing run.

| issue | reason |
|---|---|
| The mode change test fails (`make test-top`, `mode_change`, both builds) | The neighbours stay identical to their solo runs and the changed channel matches the bit-true model in every mode. Coherent 3RC does not reach tracking within its 24,576 symbols from a random phase with the frequency loop on, and noncoherent 2RC reports tracking at a BER of 0.32 because its references follow a residual frequency. GMSK and the other modes lock with no decision error |
| Three quaternary BER runs fail on lock, not on BER (`make test-top`: coherent `ber_3rc_h12`, noncoherent `ber_3rc_h12` and `ber_2rc_h14`) | They passed before the lock redesign. 3RC waives both coherence conditions, so one window whose TED sum reaches the timing threshold reports a loss and one of twelve channels ends outside tracking. In noncoherent 2RC at 10 dB the false-lock threshold and half-symbol re-seed chosen against its timing false lock also fire on locked channels, so four of six channels hang up (three in the double-precision model). RTL and double-precision BER agree within the bound wherever channels are compared |
| 3RC judges lock on the timing and false-lock conditions alone | Its coherence statistics do not separate lock from slipping (M = 4 lets the decided path follow a rotating carrier), so both thresholds are waived. By reasoning a noise-only 3RC channel can reach tracking, because a noise TED sum is small. No test runs a noise-only 3RC channel |
| Quaternary acquisition from a carrier offset is weak (tuning runs of the double-precision model, no make target) | Coherent 3RC locked 1 of 20 from a quarter of the symbol rate (its FDD jitters by 0.096 cycles per symbol at B_nu T_s = 5e-3), coherent 2RC 20 of 40 at 12 dB, noncoherent 2RC 0 of 40. The acquisition target is for GMSK and is met. Side runs with acquisition gains also showed coherent quaternary channels that hang while the monitor reports tracking (3RC 4 of 12 runs at 10 dB) |
| Noncoherent 2RC re-seeds a correctly locked channel in about 4 % of windows at 12 dB (tuning runs) | The false-lock threshold sits close to the monitor sum at its false lock point. Each such re-seed returns to the true point with a loss event. Its lock-point check (`make unit-signal`, `lock_point_2rc_nc`) passes with no margin, 19 of 20 |
| A first-order tracking phase loop costs about 0.5 dB at BER 1e-4 against a second-order one (one tuning run) | It keeps adding the integrator learned during acquisition, and the held FDD word leaves a small residual that a first-order loop turns into a static phase error. The loop files select the second-order loop |
| Metric spread is proved at four states only for tables that merge in two symbols (`make formal`) | Induction for K = 4 did not close in 9 minutes with bitwuzla or 5 with yices. A BMC side run reached depth 8 and is not in CI. Exact selection at four states and four branches ran 7 minutes without a result. The spread and exact selection are asserted in every simulation |
| Full-size timing is not closed (`make synth`) | The last full-size run, on the RTL before the lock redesign, had WNS -23.8 ps on 6 Farrow endpoints. Both paths were split in the RTL and the front end then synthesized at +71.4 ps, but the whole design was not synthesized again. The noncoherent build has not been synthesized at full size |
| Layout passes for 4 of 13 blocks (`make pnr-report`) | `pg_scheduler` ran out of memory in detailed routing (7.6 GB, 3,692 violations after the first pass). `pg_egress` and `pg_apb_channel` did not finish in the session. `pg_sample_fifo`, `pg_vit_acs`, `pg_ingress_write_queue`, `pg_det_queue` at 8 entries, `pg_lock_monitor` and `pg_admission` were not run. One `pg_mf_lane` (89,881 cells), `pg_farrow` (53,053) and `pg_nco_derotator` (about 45,000) are too large for a block run here and have no size parameter, and the top-level logic of `pg_bmu` and `pg_ingress` is in no block |
| The bit-exact gate-level run has not been run on the full-size netlist (`make gate-sim`) | At about two cycles a second it takes more than 1.5 hours and 12 GB. It passed on a netlist with seven of ten units at gate level. The netlists used predate the lock redesign and the ingress flush fix |
| A channel whose input stops keeps up to 20 samples unprocessed | A job waits for 13 samples in the macro, and up to 7 more can sit in the staging word |
| Coverage leaves out `noise_only` and `mode_change` (`make coverage`) | Under coverage each takes about twenty minutes, and both repeat what shorter runs reach. The register-file unit bench writes its coverage every 1,024 cycles, so its last cycles are not counted |
