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
                          pg_mf_bank (128 multipliers, 4 pulses x 20 taps)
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
- Matched-filter bank of 128 real multipliers with up to four Laurent pulses
  of 20 taps per channel, loaded as data into four coefficient profiles
  (GMSK, quaternary 2RC h = 1/4, quaternary 3RC h = 1/2 and a spare).
- Tilted-phase trellis with up to 16 states by 4 branches, modulo path
  metrics, register-exchange survivors 32 symbols deep.
- Decision-directed TED and PED at traceback depth one, non-data-aided FDD,
  first-order timing and frequency loops, first- or second-order phase loop.
- Lock monitor with a single-pulse noncoherent TED, false-lock re-seed, and an
  S-curve probe per channel.
- Deficit-weighted job scheduler with admission control at 512 MS/s of input
  and 128 Msym/s of symbols.
- APB register file with per-channel shadow registers applied between jobs.
  The register header is `include/pg_cpm_regs.h`.

Two builds come from the top module `pg_cpm_demod` through the parameter
`COHERENT`: the coherent build (FDD, TED and PED) and the noncoherent build.

## Using it

| command | what it runs |
|---|---|
| `make lint elab test` | the per-landing checks (the test command of `.ci/run`) |
| `make formal` | SymbiYosys proofs of the scheduler bound and the metric spread |
| `make coefficients` | regenerates the profile and loop files in `dv/tests/cases` |
| `make synth` | full-size synthesis and timing on ASAP7 |
| `make pnr` | the OpenROAD flow from `syn/config.mk` and `syn/constraints.sdc` |
| `make mutants` | the planted-fault runs of `dv/mutants/table.tsv` |

The specification is in `doc/`: `interface.rst` (ports and registers),
`datapath.rst` (bit-true algorithm), `microarchitecture.rst` and
`design_review.rst`.

## Measured results

Not yet measured in this tree.

## Known issues

Not yet compiled.
