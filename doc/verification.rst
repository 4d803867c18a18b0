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
frequency offsets. Each channel and context draws its offsets, symbols and
noise from a generator of its own, seeded from the test seed and a stream
number that the test gives it, so that nothing the testbench does in time
moves them. Pulses, trellis tables, S-curve slopes and loop gains come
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
                                 refusal codes (pulse sets that need a fourth
                                 filter pulse only through the FDD or monitor
                                 pulse), commit under traffic, commit
                                 with soft reset, access after reset
NCO, derotator and Farrow        stuff at 4 and 6 samples per symbol, skip,       ``unit-front-end``
                                 clamp and re-seed corrections, slips, NCO
                                 wrap modulo 2^32, 16 interleaved channels
matched filters                  random interleaved jobs, saturation, context    ``unit-mf-bank``
                                 restarts, random memory contents
branch metrics and Viterbi       4, 8 and 16 states, M = 2 and 4, context         ``unit-viterbi``
                                 restarts, random memory, long favoured-set run
metric spread                    induction on the ACS with every 2- and          ``formal-viterbi``
                                 4-state table of 2 or 4 branches that merges
                                 within K = 2 or 4 symbols and every 8-state
                                 table of 2 branches that merges within 3,
                                 branch metrics free within +-3 and 6-bit
                                 metrics, so candidates differ by up to 30 <
                                 2^5 as 32760 < 2^15 at full width. One lemma
                                 per task, spread bound 6K reached by a cover.
                                 Exact selection at full width on two states
                                 by BMC at depth 5
metric spread at 16 states       step lemmas on one ACS ending state at full      ``formal-viterbi-16``
                                 width (16 states, 4 branches, branch metrics
                                 within +-3276) by induction at depth 5, and
                                 best-state lemmas on 16 free metrics, for
                                 every table that merges in exactly K = 1 to
                                 4 symbols; spread bound 2 * 3276 * K, every
                                 bound reached by a cover. The composition
                                 over symbols is argued, not proved by a tool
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
acquisition and lock             a quarter-symbol-rate offset at 12 and 8 dB,    ``test-top``
                                 four noise-only channels of 50,000 jobs
                                 each, frequency and phase steps in
                                 tracking, offsets of 0.5
                                 and 1.0 times the symbol rate, both builds
noise only in quaternary 3RC     twelve 3RC channels with the loop file's        ``test-top``
                                 settings at 10 Msym/s fed noise of twelve
                                 levels for 200,000 symbols each in four
                                 segments, none ever in tracking, every
                                 channel bit-exact, both builds
acquisition target               40 seeded GMSK runs in each build, twelve       ``target-acquisition``
                                 channels per simulation, bit-exact
quaternary acquisition           twelve 2RC or 3RC channels from a quarter of    ``test-top``
                                 the symbol rate at 12 dB (seeds 4001 to
                                 4012), lock job and BER per channel and the
                                 lock-time distribution printed, every
                                 channel bit-exact, both builds
quaternary acquisition target    40 seeded runs per mode and build (4001 to      ``target-acquisition-quaternary``
                                 4040), 38 required, misses printed; outside
                                 the per-landing run
quaternary fresh draws           ``ber_2rc_h14`` and ``ber_3rc_h12`` on test     ``quaternary-draws``
                                 seeds 2, 3 and 4 in both builds; outside the
                                 per-landing run
solo-run comparison              the input accepted for each neighbour replayed  ``test-top``
                                 into a second instance with only that channel
                                 enabled, output compared beat for beat (TDATA,
                                 TID, TUSER), both builds
isolation at full load           twelve channels at 10 Msym/s, one changed to    ``test-top``
                                 quaternary 3RC, flooded or fed noise, the
                                 others identical to their solo runs and within
                                 the lag allowance, both builds
admitted limits at full load     sixteen GMSK, 2RC and 3RC channels at 8 Msym/s  ``test-top``
                                 and four samples per symbol (128 Msym/s and
                                 512 MS/s), then four at 10 Msym/s and four at
                                 3 Msym/s and eight samples per symbol (again
                                 512 MS/s), every commit admitted, one step
                                 above either limit refused, ``LOAD_SYMBOL``
                                 and ``LOAD_INPUT`` as admitted, 512 MS/s
                                 accepted, no sample dropped, every channel
                                 bit-exact, in tracking and within the lag
                                 allowance, both builds (``load_limit``)
mode change mid-stream           GMSK, 3RC, 2RC and GMSK on one channel beside   ``test-top``
                                 eleven at 10 Msym/s, bit-exact, BER after lock
                                 below 2e-3 at Es/N0 20 dB and 1e-3 cycles per
                                 symbol of carrier offset, both builds
slow channel                     50 ksym/s beside eleven at 10 Msym/s,           ``test-top``
                                 bit-exact, every grant within the service
                                 bound, both builds
soft reset at full load          five resets of one channel among twelve at      ``test-top``
                                 10 Msym/s, APB access and input beat at the
                                 reset end, ``DROP_COUNT`` within the drops
                                 bounded by the recorded cycles of the input
                                 beats, the ``CMD`` write and the last and
                                 first ``STATUS`` reads before and after the
                                 reset end, exact in at least one reset,
                                 one output context of at least 200
                                 decisions after each reset, neighbours
                                 identical to their solo runs, both builds
timing slips                     sample-rate offsets of +1500 and -1500 ppm and  ``test-top``
                                 seven steps of -0.3 symbol, SLIP_COUNT equal
                                 to the model, BER below 1e-3 after lock and
                                 after every slip, at least five slips in
                                 tracking at each offset and one after the
                                 first step, both builds
output reserve                   twelve channels at 10 Msym/s with three         ``test-top``
                                 TREADY stalls, each until the reserve has
                                 halved the job rate, every word bit-exact,
                                 both builds
flush at the reserve             sixteen commits that disable a channel or       ``test-top``
                                 start a new context while the queue is at its
                                 reserve, TREADY high for single cycles of one
                                 slot phase, command and acceptance phases
                                 swept, every word bit-exact, both builds
soft reset during a flush        CMD.reset written 6 to 11 cycles after the      ``test-top``
                                 CMD.commit of a disabling commit with the
                                 queue at its reserve, every decision up to
                                 the commit received, both builds
shadow write during admission    SYMRATE and SPS writes from 0 to 11 cycles      ``test-top``
                                 after CMD.commit, back to back or each
                                 followed by a STATUS read, active values a
                                 prefix of the writes that includes every
                                 write completed while the commit was pending,
                                 at most six wait states, both builds
soft reset with a job in flight  sixteen resets, each with the job that the      ``test-top``
                                 model gives a slip, lock, loss or false lock
                                 in flight, counters and ``EVENT`` unchanged,
                                 no interrupt, both builds
commit at its own apply          a second CMD.commit of an idle channel swept    ``test-top``
                                 up to the apply cycle in every slot phase,
                                 no pending cycle after the apply, and a
                                 second commit from the cycle after it, both
                                 builds
profile header ranges            bits per symbol 0 and 3, 0 and 17 to 31         ``test-top``
                                 states, reason 8 alone, after reason 7 and
                                 ahead of the symbol load, a running channel
                                 refused without a partial word, twelve
                                 neighbours bit-exact, both builds
context replaced at job 1        one channel alone, disabled and enabled with    ``test-top``
                                 no beat between and fed exactly 20 samples,
                                 ``JOB_COUNT`` 1, ``FIFO_LEVEL``, lock state
                                 and counters against the model, then an
                                 ``SPS`` commit that starts a new context whose
                                 job 0 has the descriptor of the job before it,
                                 at least 300 jobs of it bit-exact, both builds
quaternary modes                 2RC h = 1/4 and 3RC h = 1/2 with every pulse,   ``test-top``
                                 three early/late pulses and the profile's
                                 states, twelve channels at 10 Msym/s, BER at
                                 Es/N0 10 and 12 dB against the
                                 double-precision model, both builds
interrupted lock-monitor runs    a loss run of three windows in tracking cut     ``test-top``
                                 by a commit, a soft reset or a TED probe, and
                                 a floor run in frequency refinement cut by a
                                 probe, two neighbours, every channel
                                 bit-exact, lock state and counters against
                                 the model a few windows on and at the end,
                                 both builds
false lock on the RTL            the twenty 3RC runs of ``target-false-lock``    ``target-false-lock-rtl``
                                 with the loop file's monitor settings, ten
                                 channels per simulation, both builds
open-loop S-curves               TED, PED, FDD and monitor TED of every mode,    ``target-scurves``
                                 and the 3RC false crossing, through the
                                 probe, sixteen offsets each, probe sums equal
                                 to the bit-true model, zero crossing and slope
                                 within 5 % of the double-precision model, both
                                 builds
planted faults                   36 one-line faults                               ``mutants``
===============================  ==============================================  ===================

Checks that fail and are known issues are listed in ``dv/known_issues.txt``.
They still run and print their failure, and they are counted separately so
that the per-landing run passes. A listed top-level run is excused only when
it ran to its end and none of its errors came from the scoreboard, the bus
checks or a solo-run comparison. An assertion, the watchdog, the cycle budget
or a missing verdict fails the run whether it is listed or not.

Cover points
------------

The cover points are in ``dv/checkers/pg_cover_points.sv`` at the top level,
and the egress and register-file unit benches repeat some of them under the
same names. ``make coverage`` fails when a point of this table is missing or
unhit where the table requires it, or when a database holds a point that the
table does not list.

================================  ==========  =========================================================
cover point                       hit in      event
================================  ==========  =========================================================
``cover_front_stuff``             top level   a job that reads one sample fewer than its floor
``cover_front_skip``              top level   a job that reads one sample more than its ceiling
``cover_timing_slip``             top level   a slip reported to the register file
``cover_ingress_drop``            top level   a sample dropped at a full partition
``cover_commit_flush``            top level   a commit that flushes a partial output word
``cover_soft_reset_done``         top level   a context start from a soft reset
``cover_refused_symrate_range``   top level   a commit refused for its symbol rate
``cover_refused_early_late``      top level   a commit refused for its early and late pulses
``cover_refused_lock_window``     top level   a commit refused for its lock window
``cover_refused_symbol_load``     unit bench  a commit refused for the total symbol rate
``cover_refused_input_load``      unit bench  a commit refused for the total input rate
``cover_refused_sps_range``       unit bench  a commit refused for its samples per symbol
``cover_refused_reseed_jump``     unit bench  a commit refused for its re-seed jump
``cover_state_freq_acquire``      top level   an enabled channel in lock state 0
``cover_state_freq_fine``         top level   an enabled channel in lock state 3
``cover_state_sync_acquire``      top level   an enabled channel in lock state 1
``cover_state_track``             top level   an enabled channel in lock state 2
``cover_lock_event``              top level   a lock event
``cover_loss_event``              top level   a loss event
``cover_reseed``                  top level   a false-lock re-seed
``cover_probe_done``              top level   an S-curve probe that completes
``cover_queue_full_stalled``      unit bench  a full output queue with the output stalled
``cover_queue_reserve_stalled``   unit bench  an output queue down to its reserve with the output stalled
``cover_flush_stalled``           unit bench  a flush pushed while the output is stalled
``cover_flush_no_space``          unit bench  a flush that waits for an entry beyond the reserve
================================  ==========  =========================================================

The four refusals marked unit bench are decided by the register file alone
and are hit only by its unit bench. The four output-queue points are hit
only by the egress unit bench, which drives the scheduler side of the
reserve itself.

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
most 8 slots and ``Wf`` of at most 24 slots (93 cycles from grant to
write-back), so it is granted within 39 slots (156 cycles), in which a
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
bit errors of the double-precision model plus 10. Every channel is counted.
A channel that never reaches tracking, is not in tracking at the end, or
decides at a bit error rate above 5 % after symbol 3,000 in either model is
reported as unlocked, and an unlocked channel fails the test. The error bound checks
the fixed-point datapath against the reference and is not a performance
target.

``make quaternary-draws`` runs both tests in both builds on test seeds 2, 3
and 4, whose offsets, symbols and noise differ from those of the per-landing
runs (test seed 1). On the present RTL and loop files every channel is
bit-exact against the bit-true model, and ten of twelve runs pass. The two
failures are noncoherent 3RC at 10 dB.

===========================  ====  ===========================================
run                          seed  result
===========================  ====  ===========================================
``noncoherent.ber_3rc_h12``  2     channel 2 (stream 73002) re-seeded five
                                   times from a timing false point and not in
                                   tracking at the end in the RTL. The
                                   double-precision model locks at job 16,401
                                   but decides correctly only from about
                                   symbol 9,300, above the 5 % limit
``noncoherent.ber_3rc_h12``  3     channel 1 (stream 73001) locks one symbol
                                   over at job 20,506 after two re-seeds in
                                   the RTL, so its errors from symbol 3,000
                                   exceed the limit. The double-precision
                                   model locks at job 12,296
===========================  ====  ===========================================

Lock-monitor runs
-----------------

The loops bench checks the floor and loss runs against the bit-true model in
both builds. Four channels run with ``floor_windows`` from 0 to 3 while the
input moves the reference coherence sum above and below ``REF_FLOOR``, and
show a re-seed at the end of each run, the count falling on windows above the
floor and saturating at 3 when the rule is off. Further channels place the
floor row against its neighbours (frequency good in state 3, false lock in
state 1, and the refinement limit on the same window in states 3 and 1) and
re-seed from state 1 into state 3. The loss scenarios run ``loss_windows``
from 0 to 3 through bursts of frequency-bad, timing-bad and phase-bad
windows. A run whose last window is not frequency good ends in lock state 0
and restarts the schedule, and any other in state 1 with the schedule kept.
A commit, a soft reset and an S-curve probe are placed in the middle of both
kinds of run, and the random scenarios draw ``F``, ``B`` and ``REF_FLOOR``
beside ``Q`` and ``R``. The FDD probe runs on one channel in lock state 3 and
on one in tracking, and the phase word and the integrator implied by its
steps are compared with the model across the probe. In ``long_step`` a
commit moves a channel from the last of seven one-job steps into a last step
of ``2^15 * 2^21`` or ``65,535 * 2^21`` jobs, which must hold it in lock
state 0, and the lock-monitor checker requires a step count wide enough for
the longest step that the ``FREQ_SCHEDULE`` fields allow.

In the random scenarios ten of sixteen channels, or four of eight, are
steered toward the runs. Such a channel keeps a random configuration but
has a pulse of its own for the monitor, the TED and the PED. Its thresholds,
floor and false-lock band are placed halfway between the window sums of a few
stimulus templates, which the bit-true model gives for that configuration
across every change of template. At the start of each window the bench
picks the template from the lock state and the runs of the model, and it
places a commit or a soft reset while a run is under way. The steered
channels take ``R``, ``B`` and ``F`` from 0 to 3 in turn as their goals.
Every seed must reach the following in both builds, or the bench fails:

- a re-seed from tracking after a run of ``R`` false-lock windows for each
  ``R``, and a run lowered by a clean window
- for each ``B``, a loss whose last window is frequency good and one whose
  last window is not, a bad window after the loss, and the bad runs of every
  length below ``B`` that a good window ends
- floor re-seeds from states 3 and 1 for each ``F`` from 1 to 3, ``f``
  reaching 3 with ``F = 3`` and held at 3 with ``F = 0``, and ``f`` counted
  down
- a commit that keeps the context and a soft reset, each clearing ``r``,
  ``b`` and ``f``

Seeds 1 to 41 reach each of these at least three times in both builds
(``unit-loops`` with ``LOOPS_SEED`` from 1 to 41). With ``--old-rules`` only
the re-seed runs, the losses with ``B`` of 0 or 1 and the actions that clear
``r`` are required.

``unit-model`` compares every judgement with
``F = 0`` and ``B`` of 0 or 1 with the table before the two rules, and the
register-file bench checks the reset value, read-back and commit of
``REF_FLOOR`` and of the new ``LOCK_WINDOW`` fields.

The top-level tests take every monitor setting from the loop files. The keys
``floor_windows`` and ``loss_windows`` go to ``LOCK_WINDOW`` bits 19:18 and
25:24, and ``ref_floor`` goes to ``REF_FLOOR``, with the ``_nc`` variant of a
key in the noncoherent build where the file has one. A file without them
leaves the floor off and the loss run at one window. ``phase_step`` and
``frequency_step`` require the loss within ``(B + 1) W + 9`` jobs of the
step, with ``B`` and ``W`` of the loop file. Before the step, the first
neighbour in tracking takes a commit that keeps its context and crosses the
false-lock band (``FALSE_HIGH`` ``0x80000000``, ``FALSE_LOW``
``0x7FFFFFFF``) with ``R = 3``, so every window is a false-lock window. Its
re-seed and loss must come between ``R W`` and ``(R + 1) W + 9`` jobs after
the commit.

``interrupted_runs`` runs four GMSK channels at 10 Msym/s and Es/N0 12 dB
beside two neighbours with the loop-file settings. Three channels track with
a loss run of three windows and see a frequency step of 0.1 cycles per
symbol two windows after their lock. Half a window after the first bad
window in tracking, one channel takes a commit of its own configuration, one
a soft reset and one a commit that starts a TED probe of two windows. The
fourth channel waits in frequency refinement with ``FREQ_THRESHOLD`` at
``0x7FFFFFFF``, no false-lock band, no refinement limit, a floor run of
three windows and ``REF_FLOOR`` at ``0x7FFFFFFF``, so every window there is
below the floor. Its probe starts half a window after the first window that
follows a floor re-seed. The jobs of the step and of each action are chosen
on the bit-true model alone before the simulation, which fails when the
model shows no run in progress at the action or no run that would complete
without it. Six windows after the actions the channels are drained and
compared with the scoreboard model (decisions, lock state, the lock, loss,
false-lock and slip counts, and the probe sums), and again four windows
later at the end.

The loop files set a loss run of two windows for coherent 2RC and of one
window for noncoherent 2RC, and for 3RC a floor of -90 per symbol
(``REF_FLOOR`` ``0xFFFA6000`` at ``W = 4096``) with a run of one window in
both builds. The lock events of the BER tests and the false-lock
runs on the RTL (test seed 1) compare as follows with the tree before the
floor and loss runs, which had neither rule. The RTL and the
double-precision model agree on the lock state at the end and on the lock
and loss counts of every channel in both columns.

===================================  ==========================  ==========================
run                                  before                      after
===================================  ==========================  ==========================
coherent ``ber_2rc_h14``, 10 dB      2 to 6 lock events and 2    one lock event and no loss
                                     to 5 losses per channel,    per channel, all in
                                     channel 5 (stream 72005)    tracking at the end
                                     in state 1 at the end
coherent ``ber_2rc_h14``, 12 dB      1 to 3 lock events and 0    one lock event and no loss
                                     to 2 losses per channel     per channel
noncoherent ``ber_2rc_h14``          one lock event per          unchanged
                                     channel, two lock events
                                     and one loss on channel 2
                                     (stream 72002)
``ber_3rc_h12``, both builds         one lock event and no loss  unchanged
                                     per channel
coherent false lock on the RTL       20 of 20                    20 of 20
noncoherent false lock on the RTL    18 of 20, misses 9105 (no   19 of 20, miss 9117 (late,
                                     lock) and 9117 (late,       lock by symbol 32,808
                                     lock by symbol 32,789)      after two re-seeds)
===================================  ==========================  ==========================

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
bits. At least 19 of the 20 runs must lock correctly in each build.

The seeds 9100 to 9119 are used for measurement only. The 3RC monitor
settings of the loop file were tuned in the double-precision model on seeds
9000 to 9079, 9120 to 9319, 9500 to 9519 and 9700 to 9779, and none on the
measurement seeds. The fixed monitor setting of ``target-false-lock`` was
chosen on 160 separate tuning runs, whose seeds are not recorded in the tree.

Open-loop S-curves
------------------

``target-scurves`` measures the error detectors of every mode open loop
through the S-curve probe. Each of its simulations runs sixteen channels at
8 Msym/s with every loop gain at zero. The channels carry the same noiseless
symbols, each with its own offset, and after 200 symbols every channel
commits a probe. The sweeps are given below, with timing offsets as delays
in symbols, phase offsets in radians and frequency offsets in cycles per
symbol. The probe length is in errors.

======================  ======  ===========  ===========  ====================  =======  ======
simulation              mode    detector     builds       offsets               step     length
======================  ======  ===========  ===========  ====================  =======  ======
``scurve_ted``          GMSK    TED          both         -0.1875 to 0.1875     0.025    8,000
``scurve_ped``          GMSK    PED          both         -0.375 to 0.375       0.05     8,000
``scurve_fdd``          GMSK    FDD          both         -0.0375 to 0.0375     0.005    8,000
``scurve_monitor``      GMSK    monitor TED  both         -0.2375 to 0.1375     0.025    8,000
``scurve_2rc_ted``      2RC     TED          both         -0.1875 to 0.1875     0.025    4,000
``scurve_2rc_ped``      2RC     PED          coherent     -0.375 to 0.375       0.05     4,000
``scurve_2rc_fdd``      2RC     FDD          both         -0.0475 to 0.0275     0.005    4,000
``scurve_2rc_monitor``  2RC     monitor TED  both         -0.1875 to 0.1875     0.025    4,000
``scurve_3rc_ted``      3RC     TED          both         -0.1875 to 0.1875     0.025    4,000
``scurve_3rc_ped``      3RC     PED          coherent     -0.375 to 0.375       0.05     4,000
``scurve_3rc_fdd``      3RC     FDD          both         -0.06 to 0.015        0.005    4,000
``scurve_3rc_monitor``  3RC     monitor TED  both         -0.1875 to 0.1875     0.025    4,000
``scurve_3rc_false``    3RC     TED          coherent     0.3725 to 0.42875     0.00375  4,000
======================  ======  ===========  ===========  ====================  =======  ======

In the noncoherent build the GMSK TED sweep runs from -0.2375 to 0.1375
symbol and the GMSK PED probe for 1,000 errors. A sweep is centred on the
crossing of both models where that lies away from zero. The GMSK
monitor TED and noncoherent TED cross at a delay of about -0.05 symbol. With the data and probe length of these sweeps the FDD of 2RC
crosses at -0.0096 and that of 3RC at -0.022 cycles per symbol. The
coherent 3RC TED crosses zero a second time, rising, near a delay of 0.4
symbol, which is the false crossing probed by ``probe_false_crossing``, and
``scurve_3rc_false`` sweeps it in steps of 0.015 input samples.

The scoreboard checks every probe sum against the bit-true model, and the
target repeats the bit-true model and runs the double-precision model on the
same stimulus. It fits a line through the points within a half width of the
zero crossing, once for each curve. The half width is 0.4 input samples for
the TED and the monitor TED, 0.3 rad for the PED and 0.03 cycles per symbol
for the FDD. The curve around the false crossing is straight over less than
0.2 input samples, so its half width is 0.08 input samples. The fit takes the crossing nearest zero offset,
or nearest 0.40625 symbol in ``scurve_3rc_false``, and every fitted crossing
must lie at least the half width inside its sweep. The crossing of the RTL
curve must lie within 5 % of the half width of the crossing of each model,
and its slope within 5 % of each model's slope. The noncoherent build forms
no PED error, so every sum of its GMSK PED probe must be zero, in both
models as well. The quaternary PED sweeps run in the
coherent build only.

The measured crossings are in input samples for the TED and the monitor TED
(four per symbol), in radians for the PED and in cycles per symbol for the
FDD, and the slopes are per the same units. The residual is the rms
distance of the RTL points from the fitted line, in error units per symbol.
Every RTL probe sum equals that of the bit-true model, so the RTL crossings
and slopes are also those of the bit-true model, and every noncoherent PED
sum was zero.

============  ======  ============  =============  ================  ==========  =============  ========
build         mode    detector      crossing, RTL  crossing, double  slope, RTL  slope, double  residual
============  ======  ============  =============  ================  ==========  =============  ========
coherent      GMSK    TED                -0.00009          -0.00009    2,515.92       2,515.80      0.57
coherent      GMSK    PED                -0.00007          -0.00007   18,056.99      18,057.04     12.08
coherent      GMSK    FDD                -0.00240          -0.00240   25,591.97      25,591.86      1.43
coherent      GMSK    monitor TED        -0.19868          -0.19868      632.83         632.81      0.90
coherent      2RC     TED                -0.00004          -0.00004    3,692.81       3,692.87      2.22
coherent      2RC     PED                -0.00001          -0.00001   12,818.40      12,818.47      9.69
coherent      2RC     FDD                -0.00964          -0.00964   11,228.58      11,228.31      0.53
coherent      2RC     monitor TED        -0.04489          -0.04489      717.16         717.15      1.06
coherent      3RC     TED                -0.00099          -0.00099    7,783.42       7,783.44      8.36
coherent      3RC     false TED           1.59546           1.59547    3,846.17       3,846.20     33.91
coherent      3RC     PED                 0.00042           0.00042   14,436.79      14,436.80    118.59
coherent      3RC     FDD                -0.02179          -0.02179    4,102.43       4,102.41      0.93
coherent      3RC     monitor TED        -0.03646          -0.03645      454.44         454.40      1.29
noncoherent   GMSK    TED                -0.21131          -0.21135       81.31          81.27      0.12
noncoherent   GMSK    FDD                -0.00240          -0.00240   25,591.97      25,591.86      1.43
noncoherent   GMSK    monitor TED        -0.19868          -0.20230      632.83         621.24      0.90
noncoherent   2RC     TED                -0.05268          -0.05276      184.74         184.66      0.38
noncoherent   2RC     FDD                -0.00967          -0.00967   11,228.58      11,228.32      0.33
noncoherent   2RC     monitor TED        -0.04540          -0.04482      711.17         717.56      2.11
noncoherent   3RC     TED                -0.03511          -0.03543      283.99         283.46      3.47
noncoherent   3RC     FDD                -0.02198          -0.02198    4,148.94       4,148.93      0.97
noncoherent   3RC     monitor TED        -0.03637          -0.02997      454.11         438.27      1.37
============  ======  ============  =============  ================  ==========  =============  ========

The false crossing of the 3RC TED lies at 1.595 input samples (0.399
symbol) with half the slope of the true crossing. The curve is nearly flat
between 1.595 and 1.625 input samples, which gives the fit its residual of
34, and at the 0.40625 symbol of ``probe_false_crossing`` its mean error is
76 per symbol.

The GMSK FDD sums are identical in the two builds, on the RTL and in the
bit-true model. The other FDD and monitor TED curves differ slightly between
the builds, by at most 1.1 % in slope (3RC FDD). The depth-one branch of the
double-precision model differs between its builds in some jobs, so its
noncoherent monitor TED departs from the bit-true one while its coherent one
does not. The bit-true slope is 1.9 % steeper than the double-precision one
for GMSK, 0.9 % less steep for 2RC and 3.6 % steeper for 3RC, where the
double-precision curve also crosses 0.0064 input samples higher. The 3RC
margin depends on the probe length, and with a probe of 2,000 errors the two
models alone are about 5.9 % apart in slope.

Layout sign-off
---------------

``make pnr-report`` checks every routed block at the WC and BC corners with
its extracted parasitics. Setup and hold slack cover the data checks, and
recovery and removal are checked apart from them at every asynchronous set or
reset pin that is not tied off. A block fails when any of the four slacks is
negative or one of these pins is left unchecked. It also fails unless its
final constraints give input and output maximum delays that together cover
the period less the setup uncertainty and minimum delays that together stay
within the hold uncertainty, a driving cell on every data input and a load on
every output, and no false path from ``rst_n`` other than into the
synchronizer flops. It also fails when the timing summary names no reference
flop, or one other than the flop from which the final constraints take the
port delays, and it gives the early and late clock latency at that flop and
over all registers at both corners. Each build is laid out in a folder of its own
(``build/pnr-coherent``, ``build/pnr-noncoherent``), and the report names the
build in its heading and closing line.

``make port-paths``, which ``make lint`` runs, fails on every combinational
path from an input port to an output port, with no flop or memory read port
between them, of ``pg_cpm_demod`` and each unit it instantiates in both builds
and of each layout block at its layout parameters. Under the composed budgets
of ``syn/constraints.sdc`` such a path arrives at half the period and is
required 40 ps earlier, so no layout of the block can meet it. The paths of a
module are derived from those of its sub-modules, with the RAM macros taken as
registered, and the raw ``rst_n`` into the reset synchronizer is the one path
exempted at the top.

Layout size parameters
----------------------

The size parameters added for the layout blocks (see the microarchitecture,
Layout sizes) must leave the shipped build unchanged. Each unit was checked
once when they were added, and the checks were not made part of a make
target:

======================  ============================================================
unit                    check at the default sizes
======================  ============================================================
``pg_farrow``           Yosys ``equiv_induct`` against the unit before the change,
                        4,929 of 4,929 points proven, and an identical synthesized
                        netlist
``pg_mf_lane``          Yosys ``equiv_induct``, 4,463 of 4,463 points proven, and
                        the lane at 4 to 20 taps against a 64-bit sum of products
``pg_profile_store``    random writes and reads at one to four profiles against a
                        reference, no equivalence proof
``pg_bmu``              Yosys ``equiv_induct``, 5,027 of 5,027 points proven in the
                        coherent build. The noncoherent proof was undecided after 20
                        minutes, and eqy had proven 718 of 7,692 partitions when it
                        was stopped
``pg_viterbi``          Yosys ``equiv_simple`` and ``equiv_induct``, 9,871 of 9,871
                        points proven in the coherent build. The noncoherent proof
                        ran out of its 2 GB cap with 24,042 of 26,314 points proven
                        and none failed
``pg_apb_regs``         Yosys ``equiv_simple`` of the unit with ``pg_admission``,
                        flattened, 114,130 of 114,130 points proven in the coherent
                        build. The noncoherent build, where ``COHERENT`` sets one
                        bit of ``BUILD``, was not checked
``pg_error_detectors``  Yosys ``equiv_simple``, 12,995 of 12,995 points proven in
                        the coherent build and 13,004 of 13,004 in the noncoherent
                        build, with the lock statistics, TED and masked sums inside
``pg_ingress``          Yosys ``equiv_induct`` against the unit before the change,
                        16,907 of 16,907 points proven with the two bank macros cut
                        to shared ports, and ``formal-ingress`` passes at the
                        defaults
``pg_lock_monitor``     Yosys ``equiv_simple``, 9,385 of 9,385 points proven in each
                        build, and ``pg_loop_filters`` flattened with it, 29,591 of
                        29,591 in the coherent build and 29,590 of 29,590 in the
                        noncoherent build
======================  ============================================================

Beyond these, every unit bench and top-level test runs on the shipped sizes,
bit-exact against the bit-true model in both builds.

Planted faults
--------------

``dv/mutants/table.tsv`` holds 36 one-line faults, each with its old text,
new text and the unit test that must catch it. They are deliberate test bugs.
Each is applied to a copy of the committed tree under ``build/mutants`` and
never to the product. A surviving fault needs a new test or an equivalence
argument, and ``dv/mutants/waivers.tsv`` holds the two waived ones with their
reasons.

The faults were drawn by ``scripts/mutants.py`` with ``shuf`` in two draws,
half of each in control logic. Faults 1 to 30 were drawn once from every RTL
file that has a unit test. Faults 31 to 36 were drawn later, and only from
the lines that the signed false-lock band, the tracking re-seed run and the
frequency gain schedule added to or changed in ``rtl/pg_lock_monitor.sv``,
``rtl/pg_loop_filters.sv`` and ``rtl/pg_apb_channel.sv`` (commit f073421),
with seed 20261221::

   python3 scripts/mutants.py draw --count 6 --seed 20261221 --commit f073421 \
       --files rtl/pg_lock_monitor.sv,rtl/pg_loop_filters.sv,rtl/pg_apb_channel.sv

``--commit`` keeps the lines that ``git blame`` of the committed tree still
gives to that commit, and ``--files`` limits the draw to the files named.
Lines already in the table are never drawn again. Of the lines kept, 26 hold
an operator of the script (12 control, 14 data). None of them is in the
register channel, because its only new line with such an operator is the
shadow write enable, which begins with ``end else if`` and is skipped like
every line that begins with ``end``. All six faults therefore fall to
``unit-loops``, and all six are killed. The draw ran before the refinement
limit was added and before the lock monitor was split into
``pg_lock_monitor``, ``pg_lock_window`` and ``pg_lock_rules``, which moved
the lines to the files and lines given below with the same text (and faults
8 and 25 likewise), so the same command on the present tree need not give
the same six:

==  ==========================  ================  ============================================
id  line                        change            caught by
==  ==========================  ================  ============================================
31  ``pg_loop_filters.sv:188``  ``+`` to ``-``    checker ``freq_gain_of_lock_state_and_step``
32  ``pg_lock_window.sv:226``   ``<`` to ``<=``   bench reference in the ``fall_back`` test
33  ``pg_lock_rules.sv:335``    ``+`` to ``-``    checker ``tracking_reseeds_after_run``
34  ``pg_lock_window.sv:229``   ``>`` to ``>=``   bench reference in the ``false_band`` test
35  ``pg_lock_rules.sv:390``    ``&&`` to ``||``  checker ``reseed_only_on_false_lock``
36  ``pg_lock_rules.sv:142``    ``<`` to ``<=``   checker ``step_within_schedule``
==  ==========================  ================  ============================================

With the cache of a prior ``unit-loops`` run, the six took 92 s of CPU time
together in ``scripts/mutants.py run --ids 31,32,33,34,35,36 --jobs 2``
(11 s to 28 s each), which is what they add to ``make mutants``.

Per-landing run
---------------

``.ci/run`` installs the tools and packages it is missing (make, g++,
python3 and ccache from Debian, SciPy from PyPI) and runs the per-landing
targets in three makes with ``-k`` and ``TIMES=build/times.txt``: ``lint elab
top-tb-bins``, then ``test coverage formal``, then ``mutants``. The two
top-level harnesses gate every simulation, so they are built first with the
whole machine, and the planted faults run last, when the unit benches have
filled the compiler cache. Each make has one job for each core or for each
2.5 GB of free memory, whichever is fewer. ``JOBS`` in the Makefile takes
the same default, and every parallel count comes from it: the compile jobs
of a top-level harness (``TOP_TB_BUILD_JOBS``, all of ``JOBS``) and of any
other Verilator build (``BUILD_JOBS``, half of ``JOBS``), the proof tasks
(``FORMAL_JOBS``, ``EQY_JOBS``) and the planted faults run at once. The run must finish within 30 minutes of wall time on
eight cores and use at most 180 minutes of CPU time, so that a two-core
machine finishes it in about an hour and a half.

Top-level simulations
~~~~~~~~~~~~~~~~~~~~~

Every top-level simulation runs once. Each is a make target of its own that
writes ``build/top/logs/<build>.<test>.log``, so ``test-top``, the measured
targets and ``coverage`` share one job pool, and the longest tests start
first. A simulation that ends without a verdict still leaves its log, with a
``FAIL`` line that gives its exit code. ``test-top`` judges the logs of
``TOP_TB_RUNS``. ``target-detection-loss`` and ``target-scurves`` read the
logs of ``detect_segment`` and ``scurve_*``, and ``target-acquisition`` and
``target-false-lock-rtl`` read those of their own simulations. When these
targets are given to one make, no simulation runs twice.

Most simulations run on the harness built with line and cover-point
coverage (``build/coverage/top`` and ``build/coverage/noncoherent``), which
checks the run and writes its database
(``build/coverage/data/top.<build>.<test>``) in the same process.
``coverage`` merges these databases with those of the egress and
register-file unit benches. A clock cycle of the coverage harness takes
about twice the CPU time of one of the plain harness (``build/top/<build>``),
so the longest tests, those of ``TOP_TB_PLAIN_TESTS``, run on the plain
harness and write no database: ``mode_change``, ``noise_only``,
``noise_only_3rc``, ``ber_2rc_h14``, ``ber_3rc_h12``, the three
``isolate_*`` tests, ``reset_neighbours``, ``reset_in_flight``,
``slow_channel``, ``pull_in``, ``acquire_quarter_*`` and the simulations of ``target-acquisition``
and ``target-false-lock-rtl``. They are checked in full in the same way. The
other top-level runs and the two unit benches reached 97.80 % of lines and
98.34 % of branches on an earlier tree (97.50 % and 97.91 % on the present
one) and every cover point of the test plan where it is
required, against 98.38 % and 98.41 % with the nine tests from
``ber_2rc_h14`` to ``pull_in`` added, which is the figure of the merged
databases of one per-landing run recomputed without them.

The coverage and plain harnesses of both builds are compiled twice with a
profile of the compiler. The first
build is instrumented and runs ``reconfigure`` on test seed 1, whose verdict
is not used, and the second is optimized with the profile that run wrote.
This took 30 to 70 % off the CPU time of the simulations tried
(``reset_neighbours`` 32.0 to 17.1 s, ``ber_2rc_h14`` 39.8 to 28.0 s on the
plain harness, ``track_8db`` 24.2 to 10.3 s on the coverage harness) and
adds 55 to 120 s to each harness build. The harnesses are compiled without
ccache, because a cached instrumented object keeps the profile path of the
harness that first compiled it. With the profile builds a per-landing run on
a clean clone took 12 minutes 15 seconds of wall time and 86 minutes of CPU
time on eight cores with nothing beside it. Both are compiled with their generated functions split at 1,000
statements (``--output-split-cfuncs``) and with link-time optimization. A
few unsplit functions of 10,000 to 20,000 lines took the compiler most of
the build, and link-time optimization inlines the assertion-control query
that every assertion and cover property makes on every clock edge.

===========================================  ==========  =========
harness, coherent build                      before (s)  after (s)
===========================================  ==========  =========
coverage harness build, CPU                     1,122.8      260.3
``coherent.reconfigure`` on it, median CPU          9.1        7.7
``coherent.full_load`` on it, median CPU           19.3       14.5
plain harness build, CPU                          345.8      219.0
``coherent.reconfigure`` on it, CPU                6.26       6.07
===========================================  ==========  =========

The coverage harness figures are CPU times on the shared machine at a load
of 23 to 33, the simulation times the median of six runs. The plain harness
figures come from one build and one run at a load of about 10, against the
build of a per-landing run and one run of the earlier harness at the same
load.

Split runs
~~~~~~~~~~

A clock cycle of the model costs about the same whatever the number of
active channels, so only a split that shortens the simulated time or shares
out separate simulations shortens a run. A test that splits runs part ``K``
of ``N`` with ``--part K/N``, and ``TOP_TB_PARTS_<test> := N`` in its
``dv/tb/runs_<group>.mk`` file makes its parts separate simulations, each
with its own log (``<build>.<test>.<K>.log``) and database.
``dv/tb/join_parts.py`` joins the part logs into ``<build>.<test>.log`` with
one verdict, after checking the figures of the test taken over all parts, so
a missing or failed part fails the test. A test that does not split fails
when it is given ``--part``, and a split test given no ``--part`` runs whole.

For a test in ``TOP_TB_SHARED_FIRST``, part 1 makes the shared run and
writes what the solo runs need to ``build/top/logs/<build>.<test>.shared``
(``--shared-run``): the build, test and seed, the cycle count, the profiles,
and for each neighbour its configuration, its solo-run seed, its accepted
input and its output beats. Parts 2 to ``N`` start after part 1, read the
file and share out the solo runs. A later part fails when the file is
missing, short, or was written for another build, test or seed, and part 1
removes the file before it starts.

====================  =====  ===========================================  ===========================================
test                  parts  share of a part                              joined check
====================  =====  ===========================================  ===========================================
``mode_change``       4      part 1 makes the shared run with all of its  each of the eleven neighbours is compared
                             checks, parts 2 to 4 three or four of the    with its solo run exactly once, in a later
                             eleven solo runs                             part
``noise_only_3rc``    4      50,000 symbols on all twelve channels, with  every channel runs at least 200,000 jobs
                             noise seeds 3300 + 100 K + channel           over the parts, no two parts share noise,
                                                                          and no channel is reported tracking
====================  =====  ===========================================  ===========================================

``noise_only`` runs four noise channels of 50,000 jobs each (seeds 701,
711, 721 and 731) beside the same three neighbours in one simulation, a
quarter of the simulated time of one channel of 200,000 jobs. Every check
applies to each noise channel, and the run checks 200,000 noise jobs in all
and an admitted load within the admission limits. ``ber_2rc_h14`` and
``ber_3rc_h12`` stay whole, because their two Es/N0 points are separate
channel groups of one simulation and a split in time would change the
settling and the error figures. The shared run of ``mode_change``, every
test that is not split, and ``noise_only_3rc`` run whole without
``--part`` see the same stimulus as before the split. The parts of
``noise_only_3rc`` and the four channels of ``noise_only`` draw new noise.

Unit benches and planted faults
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The unit benches run for seconds and spend most of their time in the
compiler, so their evaluation code is compiled at -O1 (``UNIT_OPT``) with
output files not grouped, which keeps the files of a bench independent of
the job count. When ``ccache`` is installed every Verilator compile goes
through it, with the cache in ``build/ccache`` and ``CCACHE_BASEDIR`` set to
the tree. ``CCACHE_SLOPPINESS=pch_defines,time_macros`` is needed because
ccache otherwise refuses every compile that uses Verilator's precompiled
header.

Each planted fault is applied to a copy under ``build/mutants`` that holds
only ``Makefile``, ``include``, ``rtl``, ``dv/checkers`` and the folder of
its unit bench, and is built on one core, with ``JOBS`` faults run at once.
The copy keeps the cache of the tree, so a fault recompiles only the files
it changes. A fault whose processes use more than 600 s of CPU time, or that
runs for an hour, is stopped and counted as a failure, never as a kill. The
limit is on CPU time because on a loaded or two-core machine a fault can
wait far longer than it runs. ``make JOBS=2 mutants`` took 2,165 s of CPU
time before these changes and 482 s after, with the cache of a prior unit
run, and every fault gave the same outcome.

Proofs
~~~~~~

The proof tasks run side by side up to ``FORMAL_JOBS`` and eqy up to
``EQY_JOBS``, both of which default to ``JOBS``. The solver of each task
group was chosen from measured CPU time. Bitwuzla runs the ingress proofs,
the spread lemmas and ``eight_cover``, and yices runs ``exact``, the smaller
covers and the scheduler proof. Bitwuzla proved the ingress ``words`` task
in 20 s of CPU time where yices took 155 s, and on the two heaviest spread
lemmas yices and boolector were stopped unfinished after 120 s while
bitwuzla finished in 55 s and 59 s. The covers up to four states run faster
on yices. ``abc pdr`` was not tried. The wall-clock limit of a spread task is
1,200 s. The longest takes under 100 s of CPU time, but on a loaded machine
the 300 s of the earlier limit was reached by one task in a trial of the
per-landing run, and a limit reached is a failure.

Run time
~~~~~~~~

``make TIMES=file`` runs every recipe line through ``.ci/time_recipe``,
which appends the make level, the target, the CPU time (user and system time
of every process that the line waited for) and the wall time of the line to
the file. ``.ci/run`` sets it and prints the CPU total of the lines of its
three makes. The last measured run of ``.ci/run`` on a clean clone with an
empty ``HOME`` (``env -i PATH=$PATH HOME=$(mktemp -d) bash .ci/run``) on the
eight-core machine, with no other work beside it and with the profile-built
harnesses, took 12 minutes 15 seconds of wall time and 86 minutes of CPU
time, against a budget of 30 and 180 minutes. That tree did not yet have
``load_limit``, the S-curves of the noncoherent build and of the monitor
TED, the steered random scenarios of the loops bench or the false-lock check
of the step tests, which add about 8 minutes of CPU time by their separate
measurements. The CPU time of one commit varies from run to run, by about
15 % between two runs of an earlier flow (172 and 197 minutes), and one run
of nearly the same flow as another took 30 minutes 15 seconds against 14
minutes 54 seconds.

The breakdown below is from the run of 30 minutes 15 seconds and 118
minutes of CPU time, on the flow before the profile-built harnesses, which
took 30 to 70 % off each simulation and added about 4 minutes of CPU time
to the harness builds.

=================================================  ========
group                                               CPU (s)
=================================================  ========
top-level simulations                               5,874.0
``formal-viterbi``                                  1,656.6
top-level harness builds (four)                     1,015.9
``mutants``                                           809.0
unit benches, builds and runs                         420.8
``mutants-equivalence``                               195.7
``target-detection-loss`` model sweep                 164.7
``formal-ingress``                                    113.6
``elab``                                              112.9
unit coverage benches (egress, register file)          99.2
model programs, coverage merge and reports             46.4
``lint``                                               19.8
``formal-scheduler``                                    3.9
=================================================  ========

The largest top-level tests, over both builds and every part, are the
following. Wall is that of the longest recipe line of the test. Every test
of this table runs on the plain harness.

==========================================  ========  ========
test                                         CPU (s)  wall (s)
==========================================  ========  ========
``mode_change``                              2,119.6     514.5
``noise_only_3rc``                           1,111.9     226.5
``noise_only``                                 270.0     221.9
``ber_3rc_h12``                                225.7     175.9
``ber_2rc_h14``                                208.5     154.0
``false_lock_rtl_a``                           195.5     140.6
``false_lock_rtl_b``                           193.0     132.0
``slow_channel``                               122.4      97.7
``reset_in_flight``                            116.3      62.2
``reset_neighbours``                           108.9      58.2
==========================================  ========  ========

Every other top-level test took less than 100 s of CPU time over both
builds. The solo runs are most of ``mode_change``, because each of the
eleven neighbours is simulated alone for the whole shared run. On a clean
clone pinned to two cores (``taskset -c 0,1``, so ``nproc`` gives 2) the
whole run passed in 69 minutes 59 seconds of wall time and 139 minutes of
CPU time.

Gate-level checks
-----------------

The synthesized netlist of ``pg_cpm_demod`` (coherent build) is simulated in
Icarus Verilog with the ASAP7 standard-cell models, starting from an unknown
state, and in Verilator with functional cell models, starting from a random
state. These release checks run on it, outside the per-landing run:

.. list-table::
   :header-rows: 1

   * - target
     - check
   * - ``make gate-x``
     - reset from X, then every control output known at every cycle
   * - ``make gate-sim``
     - a short GMSK run whose output beats match the bit-true model word for word
   * - ``make gate-sim-verilator``
     - the same run in Verilator, with every flop, latch and RAM word starting at a random value
   * - ``make gate-cells-check``
     - the Verilator cell models equal to the Icarus cell models


The simulations take the netlist from ``GATE_NETLIST``, which defaults to the
output of ``make synth`` (``build/syn/results/asap7/pg_cpm_demod/base/1_2_yosys.v``)
and can name a file outside the tree. A missing netlist, liberty file, cell
model or simulator fails the check. Work files are placed under
``build/gate/<netlist name>``, and those of Verilator in its ``verilator``
folder.

Simulation model
~~~~~~~~~~~~~~~~

The standard cells are the RVT behavioural models of the OpenROAD flow
platform (``$FLOW_HOME/platforms/asap7/verilog/stdcell``, files ``SIMPLE``,
``AO``, ``OA``, ``INVBUF`` and ``SEQ``), read as they are. Their flops are
user-defined primitives, so every flop starts at X. The RAM macros use the
models in ``rtl/macros``, whose arrays also start at X. The testbench
initialises nothing inside the netlist.

Icarus runs without ``-gspecify``, so the specify blocks are dropped and the
netlist has no delays. The timing paths of the asynchronous set/reset flop
in the ``SEQ`` file give "sorry: ifnone with an edge-sensitive path is not
supported", which is harmless for that reason and is filtered from the
compile log. The testbench changes inputs 0.2 ns after a rising clock edge
and samples outputs 0.2 ns before one.

Reset from X
~~~~~~~~~~~~

``rst_n`` is low from time zero for ``GATE_RESET_CYCLES`` cycles (16) with the
clock running, and is then released. From the first cycle after release and
for ``GATE_X_CYCLES`` cycles (2,000), ``s_axis_tready``, ``m_axis_tvalid``,
``apb_pready``, ``apb_pslverr`` and ``irq`` must be 0 or 1 at every sample. During
the run the testbench reads ``ID`` and ``BUILD`` and checks their values, reads
``IRQ_CHANNELS`` and channel 0 ``STATUS``, writes ``IRQ_ENABLE``, writes the
unmapped address 0x008 (PSLVERR expected), and sends one input beat to each of
two disabled channels. The verdict names the first unknown output and its
cycle after release.

Bit-exact run
~~~~~~~~~~~~~

``gate_vectors generate`` writes the stimulus and the expected beats. Profile
0 is loaded from ``dv/tests/cases/profile_gmsk.txt``, and channel 0
(``GATE_CHANNELS``) is committed with the loop settings of
``dv/tests/cases/loop_gmsk.txt`` at 10,000 ksym/s and four samples per symbol,
in the same way as the Verilator top-level bench. Each channel gets
``GATE_SYMBOLS`` (140, the fewest that give three output beats) symbols from
the CPM modulator at Es/N0 14 dB with
random timing, phase and frequency offsets (``GATE_SEED``), sent at its input
rate with the bench's jitter, followed by ``GATE_DRAIN`` (300) idle cycles
and a check that ``DROP_COUNT`` is zero.

The expected beats are those of ``pg::ChannelModel`` for the same samples. A
drained channel can leave up to 19 samples unread, so each channel's sample
count is trimmed until the model gives the same number of full words with
and without the last 20 samples. The number of beats is then exact.

The testbench replays the stimulus, holds ``m_axis_tready`` low one cycle in
eight from a fixed LFSR, checks the control outputs for X as above and the
output payload whenever ``m_axis_tvalid`` is high, and writes every beat it
receives. ``gate_vectors compare`` then compares TDATA and TUSER per channel
(TID), in order, and prints a verdict for each channel and a closing line.

Verilator run
~~~~~~~~~~~~~

Icarus needs about 12 GB to compile the full-size netlist and then runs about
one cycle a second, so the bit-exact run is also built with Verilator. The
Icarus cell models do not suit Verilator (user-defined primitives for the
flops, specify blocks), and ``make gate-cells`` writes functional models
instead as ``build/gate/cells/asap7_cells.v``. Yosys reads the RVT liberty
files of the synthesis corner (WC, files ``AO``, ``INVBUF``, ``OA``, ``SEQ``
and ``SIMPLE`` under ``$FLOW_HOME/platforms/asap7/lib/NLDM``) with
``read_liberty`` and no ``-lib``, which imports each cell with its function,
flops and latches included, and writes them out as Verilog. The unused
inverted state variable of every flop is removed, because it would double the
state of the netlist.

Cells without a function are handled as follows:

* The ten clock gates (``ICG*``) describe their output with a state table,
  which Yosys does not import. They have no model, and a netlist that uses one
  is refused with the reason. None of the netlists simulated so far uses
  one.
* The physical cells ``TAPCELL*``, ``FILLER*`` and ``DECAP*`` are not in these
  liberty files. When a netlist names one, it gets an empty module.
* The tie cells have a constant function and are modelled like any other
  cell.

Before the build, every cell type named in the netlist must have a model. A
missing type is listed by name and fails the build. ``make gate-cells-check``
compares the models with the Icarus ones. Yosys proves the 169 combinational
models equal to the behavioural models of the flow platform, and
``dv/gate/tb_cells.sv`` runs the 23 flops and latches of both sets side by
side in Icarus on 20,000 random steps of clock, data, scan and asynchronous
set and reset.

The testbench is ``tb_gate.sv`` under ``--timing``, with the same stimulus and
expected files and the same compare as ``gate-sim``. Verilator is two-state,
so it cannot show X. It runs with ``--x-initial unique`` and
``--x-assign unique`` instead, and every flop, latch and RAM word without
reset starts at a random value drawn from ``GATE_INIT_SEED`` (default
``GATE_SEED``). A pass therefore shows that no output beat depends on
uninitialised state for that seed, and further seeds widen the check. The
X checks of the testbench are always met in this run, and ``gate-x`` has no
Verilator counterpart.

The Verilog is translated and compiled in two steps, and the time and peak
memory of each, and of the run, are written next to the logs. The generated
code is compiled without optimization (``GATE_VERILATOR_OPT``, default
``-O0``), because at Verilator's default ``-Os`` the compile of the RTL netlist
would take about an hour (12 s a file against 1.5 s) and the run is short. Compile jobs follow ``BUILD_JOBS``.

Other netlists
~~~~~~~~~~~~~~

Icarus cannot parse the RTL itself (named assignment patterns, first in
``rtl/pg_mf_bank.sv``). ``make gate-rtl-netlist`` writes the RTL elaborated by
Yosys (``read_slang``, ``proc``) as ``build/gate/rtl/pg_cpm_demod_rtl.v``, and the
checks run on it with ``GATE_NETLIST=build/gate/rtl/pg_cpm_demod_rtl.v``. This
is how the testbench and the vectors are checked without a netlist. Variable
shifts are mapped to multiplexers there (``techmap t:$shiftx``), because
Yosys writes them as indexed part-selects whose index can be negative, and
Verilator 5.052 reads such a select wrongly. Selected at index -1, a 4-bit
vector comes out shifted down by three bits, as if the index were taken
modulo the width, where the language gives it shifted up by one.

With ``GATE_MIXED=1``, the checks run on the top-level RTL with the units in
``GATE_MIXED_UNITS`` (all ten by default) replaced by the netlists of
``make synth-unit``, found under ``GATE_UNIT_DIR`` (default ``build``). The top is
elaborated with those units as blackboxes (``make gate-mixed-netlist``), and
the parameter overrides of their instances are removed because each unit
netlist already has them fixed. ``GATE_WORK`` moves the work folder, so that
two such runs can share the tree.

Results
~~~~~~~

Every run below started from X with 16 reset cycles and 2,000 cycles for
``gate-x``. The ``gate-sim`` runs of the first three rows used two channels
(0 and 9) of 150 symbols each and 11,000 cycles after release, and the last
two rows the present defaults (channel 0, 140 symbols, about 9,100 cycles).
Times are wall-clock on one core, and memory is the peak resident size.

.. list-table::
   :header-rows: 1

   * - netlist
     - standard cells
     - compile
     - ``gate-x``
     - ``gate-sim``
   * - RTL elaborated by Yosys
     - none
     - 263 s, 1.0 GB
     - PASS, 87 s, 0.2 GB
     - PASS, 6 of 6 beats, 573 s, 0.2 GB
   * - mixed, seven units (RTL ``pg_apb_regs``, ``pg_mf_bank``, ``pg_viterbi``)
     - 529,486
     - 396 s, 6.3 GB
     - PASS, 398 s, 2.1 GB
     - PASS, 6 of 6 beats, 2,363 s, 2.1 GB
   * - mixed, nine units (RTL ``pg_mf_bank``)
     - 758,501
     - 182 to 257 s, 8.9 GB
     - PASS, 882 s, 3.0 GB
     - stopped between cycles 4,000 and 6,000 after 2,478 s, 3.0 GB, both first beats matched
   * - full-size ``make synth`` netlist, earlier RTL
     - 1,138,114
     - 201 s, 12.0 GB
     - PASS, 1,104 s, 4.4 GB
     - not run
   * - full-size ``make synth`` netlist, RTL of the start of this release's sign-off
     - 1,179,026
     - 459 s, 12.4 GB
     - PASS, 1,771 s, 4.5 GB
     - not run: stopped twice before its first beat on a loaded machine
   * - RTL elaborated by Yosys, present defaults
     - none
     - not recorded
     - not run
     - PASS, 3 of 3 beats, 597 s


The unit netlists and the first full-size netlist were synthesized from the
RTL before the redesign of lock detection and the ingress flush change, and
the first RTL row is from the RTL after both. The second full-size netlist
predates the control fixes, the detector split and the gating of
``m_axis_tvalid`` with the reset. The 73 cell types of the full-size netlist are all defined
in the five model files. At the rate of the nine-unit run, about two cycles
a second, ``gate-sim`` on the full-size netlist takes more than 1.5 hours.

In every run ``s_axis_tready`` first rose two cycles after release. In every
completed ``gate-sim`` run the last output beat came 8,740 cycles after
release, 754 cycles before the last input beat.

The Verilator runs below used the present defaults (channel 0, 140 symbols,
9,108 cycles after release) and the Yosys 0.69 and Verilator 5.052 of the
tools image. Every stage ran on one core of a machine shared with other jobs,
under a 3.5 GB address-space limit. Memory is the peak resident size, and for the
compile it is that of the largest compiler process. The two mixed units were
synthesized from the present RTL (``pg_scheduler`` 16,216 cells in 53 s,
``pg_egress`` 27,853 cells in 35 s, 0.4 GB each).

.. list-table::
   :header-rows: 1

   * - netlist
     - standard cells
     - Verilator
     - C++ compile (``-O0``)
     - ``gate-sim-verilator``
   * - RTL elaborated by Yosys, variable shifts as part-selects
     - none
     - 160 s, 2.9 GB
     - 430 s, 0.7 GB
     - FAIL, beat 3 of 3 differs in six bits of TDATA[29:22], 82 s, 0.06 GB
   * - mixed, two units (``pg_scheduler``, ``pg_egress``), variable shifts as part-selects
     - 44,069
     - 231 s, 3.1 GB
     - 444 s, 0.8 GB
     - FAIL, as the row above, 88 s, 0.06 GB
   * - RTL elaborated by Yosys
     - none
     - 178 s, 2.9 GB
     - 412 s, 0.7 GB
     - PASS, 3 of 3 beats, 96 s, 0.06 GB
   * - mixed, two units (``pg_scheduler``, ``pg_egress``)
     - 44,069
     - 225 s, 3.2 GB
     - 492 s, 0.8 GB
     - PASS, 3 of 3 beats, 92 s, 0.06 GB

The first two rows failed in the same way with all-zero initial state and
with random initial state from two seeds, and Icarus passed on the same
netlist and stimulus (3 of 3 beats, compile 171 s and 1.1 GB, run 281 s and
0.2 GB). The cause is the part-select described under "Other netlists",
which lies in ``u_front_end.u_nco_derotator``, RTL in both
netlists. The next two rows are after the shifts were mapped. Both runs
also passed with all-zero initial state and with ``GATE_INIT_SEED=2``.

The full-size netlist has not been built with Verilator. Verilator alone
needs 18 s and 0.39 GB for the 16,216 cells of ``pg_scheduler`` and 20 s and
0.51 GB for the 27,853 cells of ``pg_egress``, about 10 kB for every further
cell, and writes 9.1 MB of C++ for ``pg_egress``, which compiles in 24 s at
``-O0``. Scaled to the 1,179,026 cells of the full-size netlist, this gives
12 to 21 GB and 15 to 30 minutes to translate, about 400 MB of C++ that
compiles in about 20 minutes on one job at under 1 GB, and a run of a few
minutes, because the runs above spend 82 to 96 s on 9,108 cycles of a model
of about the same C++ size. The translation does not fit under the 3.5 GB
limit used here.

Unit netlists in the RTL top
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The full-size netlist does not fit a gate-level simulation on the machines
used here, so the top-level bit-exact check is met unit by unit.
``make gate-units`` builds the RTL top with the units named in ``GATE_UNITS``
replaced by their netlists from ``make synth-unit`` (found under
``GATE_UNIT_DIR``), while every other unit stays RTL. ``GATE_BUILD`` selects
the coherent or noncoherent build, and a unit with the ``COHERENT`` parameter
then takes the netlist of that build (``build/syn-noncoherent-<unit>``). The
unit RTL file is left out of the file list, the submodules of each netlist
get a ``_gate`` suffix so that they cannot clash with RTL modules of the
same name, and the functional cell models of ``make gate-cells`` are used.
The instances keep their parameter overrides in the RTL parent. Verilator
reports them as parameters not found, which is expected because the netlist
has them fixed, while a port not found fails the build. The same applies
below the unit level, for example ``GATE_UNITS=pg_mf_lane`` puts every filter
lane at gate level inside the RTL filter bank. ``GATE_UNIT_RTL_PARTS`` names
submodules of a unit netlist that stay RTL instead, for a unit too large for
the memory limit in one piece. Their netlist modules are removed and their
instances refer to the RTL module, which must then have the parameters of
the instance as its defaults.

Every flop, latch and RAM word without reset starts at a random value
(``GATE_INIT_SEED``), as in ``gate-sim-verilator``. The traffic is written by
``gate_vectors generate`` with ``--modes``. Channels 0 and 9
(``GATE_TRAFFIC_CHANNELS``) run GMSK and quaternary 2RC h = 1/4
(``GATE_TRAFFIC_MODES``) at 10,000 ksym/s and four samples per symbol, each
with its profile in its own slot and its loop file, with the ``_nc`` keys in
the noncoherent build. The signals are at Es/N0 16 dB with random timing and
phase, and frequency offsets of +0.001 and -0.001 cycles per symbol. The
coherent build runs 3,000 symbols per channel (seed 2). The noncoherent 2RC
lock window is 1,792 symbols, so that build runs 8,000 (seed 1). Both
channels reach tracking in the bit-true model, and the generator refuses a
stimulus in which a channel does not. After the drain, ``DROP_COUNT``, the
lock state in ``STATUS``, ``SLIP_COUNT``, ``LOCK_COUNT``, ``LOSS_COUNT`` and
``FALSE_COUNT`` are read and compared with the model. Each channel is
trimmed until its beats, lock state and counters are the same with and
without its last 20 samples, so all of them are exact. Every output word is
compared per channel with the model, as in ``gate-sim``.
``GATE_TRAFFIC_FLOOR_WINDOWS`` and ``GATE_TRAFFIC_LOSS_WINDOWS`` set the floor
and loss-run fields of ``LOCK_WINDOW`` (0 by default).

Translation, compile and run each run under an address-space limit
(``GATE_UNIT_CAP``, 3 GB), the compile with two jobs
(``GATE_UNIT_JOBS``) at ``-O0`` (``GATE_UNIT_OPT``), and Verilator splits
the generated code into small files (``--output-split``). The translation
needs about 20 kB for every cell of the unit netlists, so about 140,000
cells fit the limit. Work files are placed under
``build/gate/units-<build>-<units>``, with the cell count of each unit in
``cells.txt`` and the time and peak memory of each step next to its log.

The runs below used the RTL of the unit netlists, ``GATE_INIT_SEED`` 1 and 16
reset cycles, on a machine shared with other jobs. Memory is the peak
resident size in GiB, and for the compile that of the largest compiler
process. The synthesis time is that of the netlists in the row, from the
synthesis step of the flow alone. The first five coherent rows (the
scheduler with the egress, the ingress, the Viterbi unit with the branch
metric unit, the front end and the error detectors) are on the present RTL,
with ``GATE_TRAFFIC_FLOOR_WINDOWS=2``, ``GATE_TRAFFIC_LOSS_WINDOWS=2`` and
``GATE_UNIT_CAP`` at 5 GB. The loop-filter rows (the unit contains the lock
monitor), the register-file and filter-bank rows, and the last three
noncoherent rows (the phase reference, the error detectors and the register
file) are on the RTL with the floor run and the loss run and the model that
has them, also with both fields at 2. The coherent register-file and
filter-bank rows and the last three noncoherent rows ran with
``GATE_UNIT_CAP`` at 5 GB, and the synthesis times of those coherent rows
include the flow's timing step. The first two noncoherent rows (``pg_viterbi``
with its phase reference as RTL, and ``pg_bmu``) remain on the RTL before the
lock rules, with both fields 0 and the 3 GB limit. Every run passed: every
output word of both channels equal to the model (276 beats in the coherent build, 745 in the
noncoherent build), the lock state and counters equal to the model, and no
dropped input.

.. list-table::
   :header-rows: 1

   * - build
     - units at gate level
     - cells
     - synthesis
     - translation
     - compile
     - run (cycles after release)
   * - coherent
     - ``pg_scheduler``, ``pg_egress``
     - 44,069
     - 101 s, 0.24
     - 68 s, 0.90
     - 52 s, 0.52
     - 42 s (186,828)
   * - coherent
     - ``pg_ingress``
     - 59,155
     - 91 s, 0.21
     - 91 s, 1.09
     - 38 s, 0.52
     - 39 s (186,828)
   * - coherent
     - ``pg_viterbi``, ``pg_bmu``
     - 128,407
     - 304 s, 0.33
     - 329 s, 2.50
     - 68 s, 0.50
     - 100 s (186,828)
   * - coherent
     - ``pg_front_end``
     - 122,326
     - 349 s, 0.44
     - 325 s, 2.40
     - 66 s, 0.49
     - 113 s (186,828)
   * - coherent
     - ``pg_error_detectors``
     - 139,073
     - 461 s, 0.41
     - 449 s, 2.81
     - 82 s, 0.50
     - 234 s (186,828)
   * - coherent
     - ``pg_loop_filters`` with ``pg_lock_monitor``
     - 118,947
     - 137 s, 0.66
     - 180 s, 2.18
     - 39 s, 0.51
     - 48 s (186,828)
   * - noncoherent
     - ``pg_viterbi`` with ``pg_vit_reference`` as RTL
     - 113,180
     - 470 s, 0.98
     - 221 s, 2.05
     - 40 s, 0.49
     - 122 s (486,968)
   * - noncoherent
     - ``pg_bmu``
     - 90,076
     - 194 s, 0.59
     - 112 s, 1.80
     - 43 s, 0.49
     - 109 s (486,968)
   * - noncoherent
     - ``pg_loop_filters`` with ``pg_lock_monitor``
     - 95,949
     - 96 s, 0.59
     - 145 s, 1.76
     - 47 s, 0.49
     - 123 s (486,974)
   * - noncoherent
     - ``pg_vit_reference`` in the RTL ``pg_viterbi``
     - 106,005
     - 412 s, 0.59
     - 293 s, 2.18
     - 117 s, 0.49
     - 600 s (486,974)
   * - noncoherent
     - ``pg_error_detectors``
     - 144,035
     - 603 s, 0.41
     - 595 s, 2.92
     - 164 s, 0.53
     - 758 s (486,974)
   * - noncoherent
     - ``pg_apb_regs`` with ``pg_apb_channel`` as RTL
     - 88,834
     - 369 s, 0.47
     - 210 s, 1.79
     - 48 s, 0.53
     - 198 s (486,974)
   * - coherent
     - ``pg_apb_regs`` with ``pg_apb_channel`` as RTL
     - 88,815
     - 263 s, 1.08
     - 144 s, 1.78
     - 32 s, 0.52
     - 44 s (186,828)
   * - coherent
     - ``pg_apb_channel``, all sixteen
     - 6,818 each
     - 20 s, 0.31
     - 74 s, 1.45
     - 40 s, 2.34
     - 47 s (186,828)
   * - coherent
     - ``pg_mf_bank`` with ``pg_mf_lane`` as RTL
     - 116,564
     - 1,031 s, 1.58
     - 368 s, 2.03
     - 43 s, 0.53
     - 51 s (186,828)
   * - coherent
     - ``pg_mf_lane``, all three in the RTL filter bank
     - 91,830 each
     - 252 s, 0.55
     - 245 s, 3.86
     - 105 s, 0.51
     - 87 s (186,828)

The noncoherent ``pg_viterbi`` netlist has 218,357 cells, of which the
per-state phase reference (``pg_vit_reference``) is about 105,000, so the
whole unit does not fit the 3 GB limit. It ran with the reference as RTL, and
the reference then ran on its own inside the RTL ``pg_viterbi``. The
reference has no ``COHERENT`` parameter and is instantiated only in the
noncoherent build, so its netlist is that of ``make synth-unit`` without a
build. The noncoherent register file ran with its channel blocks as RTL. The
channel block takes no parameter from the build, so its coherent run holds
for both builds.

The units with the ``COHERENT`` parameter (``pg_apb_regs``, ``pg_bmu``,
``pg_viterbi``, ``pg_error_detectors`` and ``pg_loop_filters``, and below
them ``pg_det_lock_stats`` and ``pg_lock_monitor``) and the submodules that
take a parameter derived from it or sit in a generate on it
(``pg_vit_reference``, ``pg_vit_acs``, ``pg_vit_best``, the context RAM of
``pg_viterbi`` and ``pg_det_ted``) have passed at gate level in a run of
each build in which they are present. ``pg_det_ted`` is present in the
coherent build only. Every other unit elaborates the same in both builds,
and its coherent run holds for both.
