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
quaternary modes                 2RC h = 1/4 and 3RC h = 1/2 with every pulse,   ``test-top``
                                 three early/late pulses and the profile's
                                 states, twelve channels at 10 Msym/s, BER at
                                 Es/N0 10 and 12 dB against the
                                 double-precision model, both builds
false lock on the RTL            the twenty 3RC runs of ``target-false-lock``    ``target-false-lock-rtl``
                                 with the loop file's monitor settings, ten
                                 channels per simulation, both builds
planted faults                   thirty one-line faults                           ``mutants``
===============================  ==============================================  ===================

Checks that fail and are known issues are listed in ``dv/known_issues.txt``.
They still run and print their failure, and they are counted separately so
that the per-landing run passes.

Quaternary modes
----------------

``ber_2rc_h14`` and ``ber_3rc_h12`` run twelve channels at 10 Msym/s and
four samples per symbol, six at Es/N0 10 dB and six at 12 dB, with timing
offsets within 0.2 symbol, phase offsets within 0.3 rad and no carrier
offset. Every pulse of the profile is used for detection and for the PED,
its three lowest pulses for the TED, and the trellis has the states of the
profile header. The timing and phase loops run at their tracking gains in
every lock state, the phase loop is of first order, the frequency loop is
off, and the monitor takes its settings from the loop file. After the run,
the double-precision model is fed the samples that each channel accepted,
and both are scored against the transmitted symbols from symbol 3,000 on, at
the lag with the fewest errors.

Over the channels of one Es/N0 point, the RTL may make at most 1.3 times the
bit errors of the double-precision model plus 10. A channel whose bit error
rate is above 5 % in either model is taken to have hung at a false timing
or phase point. It is printed and left out of the sums, and at least half of
the channels of each point must remain. The bound checks the fixed-point
datapath against the reference and is not a performance target.

False lock on the RTL
---------------------

``target-false-lock-rtl`` sends the twenty runs of ``target-false-lock``
through ``pg_cpm_demod``, ten channels at 10 Msym/s in each of two
simulations, in both builds. The runs use the noise seeds 9100 to 9119 and
the offsets drawn from generator seed 2026, as in the bit-true target. Every
monitor setting comes from the 3RC loop file, with the ``_nc`` variant of a
key in the noncoherent build where the file has one, and a monitor key that
the test cannot map fails it. The lock state is read from ``STATUS`` and
``LOCK_COUNT`` every 1,000 cycles (about 17 symbols), so the time to lock is
rounded up by at most that much.

A run locks correctly under the rule of the bit-true target. Its last stretch
in tracking starts by symbol 30,000 and lasts to symbol 36,000, and its bit
error rate from the start of that stretch is below 1e-2 over at least 2,000
bits. At least 19 of the 20 coherent runs must lock correctly. The
noncoherent figure is reported only.

The seeds 9100 to 9119 are used for measurement only. The monitor settings
of the present loop files are computed from the detector slopes and were not
tuned on any run. The fixed monitor setting of ``target-false-lock`` was
chosen on 160 separate tuning runs, whose seeds are not recorded in the tree.

Planted faults
--------------

``dv/mutants/table.tsv`` holds thirty one-line faults drawn once by
``scripts/mutants.py`` from the RTL with ``shuf``, half in control logic,
each with its old text, new text and the unit test that must catch it. They
are deliberate test bugs. Each is applied to a copy of the committed tree
under ``build/mutants`` and never to the product. A surviving fault needs a
new test or an equivalence argument, and ``dv/mutants/waivers.tsv`` holds the
two waived ones with their reasons.
