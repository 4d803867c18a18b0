# Gate-level checks

The synthesized netlist of `pg_cpm_demod` (coherent build) is simulated in
Icarus Verilog with the ASAP7 standard-cell models, starting from an unknown
state. Two release checks run on it, outside the per-landing run:

| target | check |
|---|---|
| `make gate-x` | reset from X, then every control output known at every cycle |
| `make gate-sim` | a short two-channel GMSK run whose output beats match the bit-true model word for word |

Both take the netlist from `GATE_NETLIST`, which defaults to the output of
`make synth` (`build/syn/results/asap7/pg_cpm_demod/base/1_2_yosys.v`). A
missing netlist, cell model or simulator fails the check. Work files are
placed under `build/gate/<netlist name>`.

## Simulation model

The standard cells are the RVT behavioural models of the OpenROAD flow
platform (`$FLOW_HOME/platforms/asap7/verilog/stdcell`, files `SIMPLE`,
`AO`, `OA`, `INVBUF` and `SEQ`), read as they are. Their flops are
user-defined primitives, so every flop starts at X. The RAM macros use the
models in `rtl/macros`, whose arrays also start at X. The testbench
initialises nothing inside the netlist.

Icarus runs without `-gspecify`, so the specify blocks are dropped and the
netlist has no delays. The timing paths of the asynchronous set/reset flop
in the `SEQ` file give "sorry: ifnone with an edge-sensitive path is not
supported", which is harmless for that reason and is filtered from the
compile log. The testbench changes inputs 0.2 ns after a rising clock edge
and samples outputs 0.2 ns before one.

## Reset from X

`rst_n` is low from time zero for `GATE_RESET_CYCLES` cycles (16) with the
clock running, and is then released. From the first cycle after release and
for `GATE_X_CYCLES` cycles (2,000), `s_axis_tready`, `m_axis_tvalid`,
`apb_pready`, `apb_pslverr` and `irq` must be 0 or 1 at every sample. During
the run the testbench reads `ID` and `BUILD` and checks their values, reads
`IRQ_CHANNELS` and channel 0 `STATUS`, writes `IRQ_ENABLE`, writes the
unmapped address 0x008 (PSLVERR expected), and sends one input beat to each of
two disabled channels. The verdict names the first unknown output and its
cycle after release.

## Bit-exact run

`gate_vectors generate` writes the stimulus and the expected beats. Profile
0 is loaded from `dv/tests/cases/profile_gmsk.txt`, and channels 0 and 9
(`GATE_CHANNELS`) are committed with the loop settings of
`dv/tests/cases/loop_gmsk.txt` at 10,000 ksym/s and four samples per symbol,
in the same way as the Verilator top-level bench. Each channel gets
`GATE_SYMBOLS` (150) symbols from the CPM modulator at Es/N0 14 dB with
random timing, phase and frequency offsets (`GATE_SEED`), sent at its input
rate with the bench's jitter, followed by `GATE_DRAIN` (1,500) idle cycles
and a check that `DROP_COUNT` is zero.

The expected beats are those of `pg::ChannelModel` for the same samples. A
drained channel can leave up to 19 samples unread, so each channel's sample
count is trimmed until the model gives the same number of full words with
and without the last 20 samples. The number of beats is then exact.

The testbench replays the stimulus, holds `m_axis_tready` low one cycle in
eight from a fixed LFSR, checks the control outputs for X as above and the
output payload whenever `m_axis_tvalid` is high, and writes every beat it
receives. `gate_vectors compare` then compares TDATA and TUSER per channel
(TID), in order, and prints a verdict for each channel and a closing line.

## Other netlists

Icarus cannot parse the RTL itself (named assignment patterns, first in
`rtl/pg_mf_bank.sv`). `make gate-rtl-netlist` writes the RTL elaborated by
Yosys (`read_slang`, `proc`) as `build/gate/rtl/pg_cpm_demod_rtl.v`, and both
checks run on it with `GATE_NETLIST=build/gate/rtl/pg_cpm_demod_rtl.v`. This
is how the testbench and the vectors are checked without a netlist.

With `GATE_MIXED=1`, the checks run on the top-level RTL with the units in
`GATE_MIXED_UNITS` (all ten by default) replaced by the netlists of
`make synth-unit`, found under `GATE_UNIT_DIR` (default `build`). The top is
elaborated with those units as blackboxes (`make gate-mixed-netlist`), and
the parameter overrides of their instances are removed because each unit
netlist already has them fixed. `GATE_WORK` moves the work folder, so that
two such runs can share the tree.

## Results

Every run below started from X and used the default lengths (16 reset
cycles, 2,000 cycles for `gate-x`, channels 0 and 9 with 150 symbols each
for `gate-sim`, 11,000 cycles after release). Times are wall-clock on one
core, and memory is the peak resident size.

| netlist | standard cells | compile | `gate-x` | `gate-sim` |
|---|---|---|---|---|
| RTL elaborated by Yosys | none | 263 s, 1.0 GB | PASS, 87 s, 0.2 GB | PASS, 6 of 6 beats, 573 s, 0.2 GB |
| mixed, seven units (RTL `pg_apb_regs`, `pg_mf_bank`, `pg_viterbi`) | 529,486 | 396 s, 6.3 GB | PASS, 398 s, 2.1 GB | PASS, 6 of 6 beats, 2,363 s, 2.1 GB |
| mixed, nine units (RTL `pg_mf_bank`) | 758,501 | 182 to 257 s, 8.9 GB | PASS, 882 s, 3.0 GB | stopped between cycles 4,000 and 6,000 after 2,478 s, 3.0 GB, both first beats matched |
| full-size `make synth` netlist | 1,138,114 | 201 s, 12.0 GB | PASS, 1,104 s, 4.4 GB | not run |

The unit netlists and the full-size netlist were synthesized from the RTL
before the ingress flush change (commit 561eea6), and the RTL row is from
the RTL after it. The 73 cell types of the full-size netlist are all defined
in the five model files. At the rate of the nine-unit run, about two cycles
a second, `gate-sim` on the full-size netlist takes more than 1.5 hours.

In every run `s_axis_tready` first rose two cycles after release. In every
completed `gate-sim` run the last output beat came 8,740 cycles after
release, 754 cycles before the last input beat.
