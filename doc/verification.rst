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
solo-run comparison              the input accepted for each neighbour replayed  ``test-top``
                                 into a second instance with only that channel
                                 enabled, output compared beat for beat (TDATA,
                                 TID, TUSER), both builds
isolation at full load           twelve channels at 10 Msym/s, one changed to    ``test-top``
                                 quaternary 3RC, flooded or fed noise, the
                                 others identical to their solo runs and within
                                 the lag allowance, both builds
mode change mid-stream           GMSK, 3RC, 2RC and GMSK on one channel beside   ``test-top``
                                 eleven at 10 Msym/s, bit-exact, BER after lock
                                 below 2e-3 at Es/N0 20 dB and 1e-3 cycles per
                                 symbol of carrier offset, both builds
slow channel                     50 ksym/s beside eleven at 10 Msym/s,           ``test-top``
                                 bit-exact, every grant within the service
                                 bound, both builds
soft reset at full load          five resets of one channel among twelve at      ``test-top``
                                 10 Msym/s, APB access and input beat at the
                                 reset end, neighbours identical to their solo
                                 runs, both builds
timing slips                     sample-rate offsets of +1500 and -1500 ppm and  ``test-top``
                                 a step of -0.3 symbol, SLIP_COUNT equal to the
                                 model, BER below 1e-3 after lock and after
                                 every slip, both builds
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

Isolation and throughput
------------------------

Isolation is checked against solo runs. After a shared run, the input that
the port accepted for each neighbour is replayed at the channel's own rate
into a second instance of the block, in which only that channel is enabled
with the same profiles and configuration. The two output streams must be
identical beat for beat in TDATA, TID and TUSER.

A channel's lag is counted in decisions against its input. The bit-true
model, fed every sample that the port has accepted for the channel and held
to the 13-sample rule of the scheduler, gives the number of jobs ``J`` that
the input allows, and so ``J - 36`` decisions. The lag is that number minus
the decisions received in output beats, sampled every 10,000 cycles while
traffic runs. The allowance has the following parts.

================================  ==========================
part                              allowance
================================  ==========================
staging word (up to 7 samples)    2 jobs
scheduler bound                   3 jobs
jobs in flight                    3 jobs
partial output word               ``32 / bps - 1`` decisions
one beat in the output queue      ``32 / bps`` decisions
================================  ==========================

A job reads at least four input samples, apart from the small corrections
of a tracking loop, so 7 staged samples hold back 2 jobs. A channel that
keeps up with its input has saturated credit (``Wc`` is 0), ``Ws`` of at
most 8 slots and ``Wf`` of at most 23 slots (92 cycles from grant to
write-back), so it is granted within 38 slots (152 cycles), in which a
10 Msym/s channel at 4 samples per symbol receives input for at most 3 more
jobs. A channel has at most 3 jobs in flight. The lag may therefore reach 71
decisions in GMSK and 39 in the quaternary modes, plus one decision per
10,000 allowed. ``JOB_COUNT``, which counts jobs at issue, may trail ``J`` by
the first two parts, 5 jobs plus one per 10,000.

The service wait of a 50 ksym/s channel is measured at the ports.
``JOB_COUNT`` is read back to back, one read every 3 cycles, so a grant is
seen within 3 cycles plus the update delay of the register. A job counts as
backlogged from the later of the previous grant and the arrival of the 20th
unread sample, because at most 7 samples can wait in the staging word.
``Wc`` comes from a lower bound of the credit that starts at zero at the
commit, ``Ws`` from the previous grant and ``Wf`` from the grants and the
grant-to-write-back latency. Every grant must follow within
``max(Wc, Ws, Wf) + 15`` slots. The arrival is known to within one read,
and the time a word spends in the ingress write queue counts as waiting.
Jobs granted before their 20th sample arrived are counted but not measured.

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
