Verification
============

The block is verified against one bit-true transaction-level model of a
channel (``dv/model/pg_model``), written from the datapath specification
without reference to the RTL. Because a channel's results depend only on its
own samples and configuration, every channel of a simulation is compared bit
for bit with its own model instance. A double-precision model of the same
receiver (``dv/model/pg_float_model``) is the reference for error rates and
acquisition, and a CPM modulator built from the signal model of the
reference thesis (*Reduced-Complexity Joint Frequency, Timing and Phase
Recovery for PAM Based CPM Receivers*, chapter 2) produces the stimulus with AWGN and timing, phase and
frequency offsets. Pulses, trellis tables, S-curve slopes and loop gains come
from ``scripts/gen_coefficients.py``, which writes the files in
``dv/tests/cases``.

All simulations run in Verilator with assertions on, random initial state and
fixed seeds. The bound checkers in ``dv/checkers`` hold the concurrent
assertions of every unit.

Test plan
---------

===============================  ==============================================  ===================
item                             test                                            target
===============================  ==============================================  ===================
sample FIFO burst and overflow   aligned 16-channel burst, one partition          ``unit-ingress``
                                 overflowing, flush, random reads, reset in
                                 traffic
output packing and reserve       flush under stall with the reserve full,         ``unit-egress``
                                 discard, random backpressure
scheduler                        fairness at mixed rates, spacing, in-flight      ``unit-scheduler``
                                 rule, reserve, a 50 ksym/s channel beside
                                 eleven full-rate channels
service bound                    induction at four channels                      ``formal-scheduler``
registers and commits            reset values and access types, PSLVERR,          ``unit-apb-regs``
                                 refusal codes, commit under traffic, commit
                                 with soft reset, access after reset
NCO, derotator and Farrow        stuff at 4 and 6 samples per symbol, skip,       ``unit-front-end``
                                 clamp and re-seed corrections, slips, NCO
                                 wrap modulo 2^32, 16 interleaved channels
matched filters                  random interleaved jobs, saturation, context    ``unit-mf-bank``
                                 restarts, random memory contents
branch metrics and Viterbi       4, 8 and 16 states, M = 2 and 4, context         ``unit-viterbi``
                                 restarts, random memory, long favoured-set run
metric spread                    induction on the ACS, exact selection by BMC     ``formal-viterbi``
detectors, loops, monitor        every error and loop output, lock walk through   ``unit-loops``
                                 states 0, 3, 1 and 2, false lock and hold-off,
                                 probe freeze, second-order phase loop
model operators                  hand-computed vectors for every step             ``unit-model``
coefficients and float model     trellis checks, noiseless decoding in all        ``unit-signal``
                                 modes, BER, acquisition
top level                        tracking BER, rates from 50 ksym/s to            ``test-top``
                                 10 Msym/s, global and soft reset in traffic,
                                 backpressure, reconfiguration, refused
                                 commit, flood, twelve-channel full load, both
                                 builds
planted faults                   thirty one-line faults                           ``mutants``
===============================  ==============================================  ===================

Checks that fail and are known issues are listed in ``dv/known_issues.txt``.
They still run and print their failure, and they are counted separately so
that the per-landing run passes.

Planted faults
--------------

``dv/mutants/table.tsv`` holds thirty one-line faults drawn once by
``scripts/mutants.py`` from the RTL with ``shuf``, half in control logic,
each with its old text, new text and the unit test that must catch it. They
are deliberate test bugs. Each is applied to a copy of the committed tree
under ``build/mutants`` and never to the product. A surviving fault needs a
new test or an equivalence argument, and ``dv/mutants/waivers.tsv`` holds the
two waived ones with their reasons.
