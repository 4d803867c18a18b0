Interface
=========

Planigale-CPM has one clock, one asynchronous active-low reset, an
AXI4-Stream sample input, an AXI4-Stream decision output, an APB register
port and a level interrupt. All ports are synchronous to ``clk``.

Ports
-----

=================  =====  =========  ==========================================
port               width  direction  description
=================  =====  =========  ==========================================
``clk``            1      in         600 MHz clock
``rst_n``          1      in         asynchronous reset, active low; release
                                     is synchronized inside the block
``s_axis_tvalid``  1      in         input sample valid
``s_axis_tready``  1      out        low only while the block is in reset
``s_axis_tdata``   32     in         sample, I in bits 15:0, Q in 31:16,
                                     signed
``s_axis_tid``     4      in         channel tag
``m_axis_tvalid``  1      out        decision beat valid
``m_axis_tready``  1      in         decision beat accepted
``m_axis_tdata``   32     out        packed decisions, first symbol in the
                                     least significant bits
``m_axis_tid``     4      out        channel tag
``m_axis_tuser``   38     out        bits 5:0 valid symbols in the beat,
                                     bits 37:6 symbol number of the first
                                     symbol
``apb_psel``       1      in         APB select
``apb_penable``    1      in         APB enable
``apb_pwrite``     1      in         APB write
``apb_paddr``      16     in         byte address, bits 1:0 ignored
``apb_pwdata``     32     in         write data
``apb_prdata``     32     out        read data
``apb_pready``     1      out        transfer complete
``apb_pslverr``    1      out        transfer error
``irq``            1      out        level interrupt
=================  =====  =========  ==========================================

Both AXI4-Stream ports follow the AXI4-Stream rules: a beat transfers in a
cycle where TVALID and TREADY are both high, and the output holds TVALID and
its payload stable until the beat transfers. The build parameter
``COHERENT`` of ``pg_cpm_demod`` selects the coherent (1) or noncoherent (0)
build. The ports are the same in both builds.

Input stream
------------

The input accepts one beat every cycle outside reset. A sample is dropped,
and counted in its channel's drop counter, when its channel is disabled,
when its channel has a soft reset in progress, or when its partition
already holds 256 samples (counting samples that are staged or queued for
writing). A dropped sample has no other effect. Samples of one channel are
used in arrival order. A commit on a channel that stays enabled drops no
sample. When a commit enables a channel, a beat is stored from the cycle in
which a ``STATUS`` read first returns ``enable`` set, and earlier beats are
dropped as for a disabled channel.

Output stream
-------------

A beat holds ``32 / bps`` decisions of one channel (32 for GMSK, 16 for the
quaternary modes), least significant first, or fewer when a partial word is
flushed. Bits above the valid symbols of a flushed word are zero. TUSER gives the number of valid symbols and the symbol number of
the first one, counted from 0 at the start of the channel's context. Beats
of one channel are in symbol order. The order of beats of different channels
is free. While TREADY is low the block stops issuing jobs once its output
reserve is used up, so no decision is lost and input samples then overflow
their partitions as usual.

Resets
------

While ``rst_n`` is low and for two cycles after it rises, TREADY and PREADY
are low and every control register, counter and channel state is at its reset
value. The first beat and the first APB access after that are accepted. The
register file decodes an address only from the cycle after its reset ends, so
an access held through the reset completes with PREADY high in the fifth cycle
after ``rst_n`` rises (counting the cycle in which it rises as the first),
after three wait states.
Memory contents are not reset and are never read before they are written in
the current context.

A soft reset of one channel (``CMD.reset``) stops its jobs and drops its
incoming samples. Its jobs in flight finish without effect, so from the
cycle in which the ``CMD`` write is sampled until the reset is done they
raise no lock, loss, false-lock, slip or probe-done event and step no
counter. Its partial output word is discarded, and then its partition,
context and lock state are cleared and ``STATUS.reset_done`` is set. The channel's active configuration
is unchanged and, if enabled, it starts a new context. ``DROP_COUNT``,
``SLIP_COUNT``, ``LOCK_COUNT``, ``LOSS_COUNT`` and ``FALSE_COUNT`` are
cleared only by ``CMD.clear_counters``. ``JOB_COUNT`` is not cleared by it
and restarts at 0 with every context, including one that a soft reset
starts. Other channels are not affected.

An APB access samples its register in the cycle in which PENABLE rises. A
sample beat of the resetting channel that transfers in or after the cycle in
which the ``CMD`` write is sampled, and before the cycle in which
``STATUS.reset_done`` is set, is dropped and counted in ``DROP_COUNT``. A
``STATUS`` read sampled in that cycle or later returns ``reset_done`` set. A
beat that transfers in that cycle or later is stored as the first sample of
the new context when the channel is enabled. Software that polls ``STATUS``
therefore knows the end of the reset only to within its polling interval,
and the beats between its last read with ``reset_done`` clear and its first
read with it set may fall on either side. Samples held in
the partition, a staging word or the write queue when the reset starts are
discarded and not counted.

Register map
------------

Addresses are byte addresses. Global registers are at ``0x0000``, channel
``c`` at ``0x1000 + 0x100 * c``, and profile ``p`` at
``0x8000 + 0x400 * p``. An access to any other address completes with
PSLVERR and has no effect, and so does a write to a read-only register. A
read of a write-only register returns zero. Bits outside the fields of a
register or profile word are ignored on write and read as zero. Every access
completes in the cycle after PENABLE rises (one wait state), with one
exception. A write to a shadow register of a channel whose commit is being
checked by admission is held with PREADY low until the commit is applied,
refused or sent back to flush its partial word. Such a write completes at
most six cycles after PENABLE rises (six wait states).

Global registers
~~~~~~~~~~~~~~~~

========  ================  ======  ==========  ===============================
offset    name              access  reset       description
========  ================  ======  ==========  ===============================
0x000     ``ID``            RO      0x50474350  block identifier
0x004     ``BUILD``         RO      see text    bit 0 coherent, bits 15:8 number
                                                of channels
0x010     ``IRQ_ENABLE``    RW      0           per-cause interrupt enables,
                                                bits 7:0 as ``EVENT``
0x014     ``IRQ_CHANNELS``  RO      0           bit ``c`` set when channel
                                                ``c`` has an enabled event
0x018     ``LOAD_SYMBOL``   RO      0           admitted symbol rate, ksym/s
0x01C     ``LOAD_INPUT``    RO      0           admitted input rate, kS/s
========  ================  ======  ==========  ===============================

``BUILD`` reads ``0x00001001`` in the coherent build and ``0x00001000`` in
the noncoherent build. ``irq`` is high while any bit of ``IRQ_CHANNELS`` is
set.

Channel registers
~~~~~~~~~~~~~~~~~

Offsets ``0x00`` to ``0x54`` are shadow configuration registers. Software
writes them freely, and they take effect together at a commit. Reading them
returns the shadow value. Offsets ``0xC0`` to ``0xC8`` read back the active
configuration.

========  ====================  ======  ==========  ===========================
offset    name                  access  reset       description
========  ====================  ======  ==========  ===========================
0x00      ``CTRL``              RW      0           see fields below
0x04      ``SYMRATE``           RW      0           symbol rate in ksym/s,
                                                    bits 15:0
0x08      ``SPS``               RW      0x4000      samples per symbol, UQ4.12,
                                                    bits 15:0
0x0C      ``FREQ_INIT``         RW      0           initial frequency word
0x10      ``GAIN_TIMING_ACQ``   RW      0           gain, fields below
0x14      ``GAIN_TIMING_TRK``   RW      0           gain
0x18      ``GAIN_FREQ_ACQ``     RW      0           gain
0x1C      ``GAIN_FREQ_TRK``     RW      0           gain
0x20      ``GAIN_PHASE_ACQ``    RW      0           proportional phase gain
0x24      ``GAIN_PHASE_TRK``    RW      0           proportional phase gain
0x28      ``GAIN_PHINT_ACQ``    RW      0           integral phase gain
0x2C      ``GAIN_PHINT_TRK``    RW      0           integral phase gain
0x30      ``LOCK_WINDOW``       RW      64          window length and runs,
                                                    fields below
0x34      ``FREQ_THRESHOLD``    RW      0x7FFFFFFF  reference coherence sum
                                                    at or above it is
                                                    frequency good, signed
0x38      ``TIMING_THRESHOLD``  RW      0           TED sum magnitude below
                                                    it is timing good,
                                                    unsigned
0x3C      ``PHASE_THRESHOLD``   RW      0x7FFFFFFF  phase coherence sum at or
                                                    above it is phase good,
                                                    signed
0x40      ``FALSE_HIGH``        RW      0x7FFFFFFF  monitor TED sum at or
                                                    above it is false lock,
                                                    signed
0x44      ``RESEED_JUMP``       RW      0           forward jump, input
                                                    samples with 16 fraction
                                                    bits, bits 18:0
0x48      ``PROBE``             RW      0           bit 0 enable, bits 2:1
                                                    select, bits 31:16 length
0x4C      ``FALSE_LOW``         RW      0x80000000  monitor TED sum at or
                                                    below it is false lock,
                                                    signed
0x50      ``FREQ_SCHEDULE``     RW      0           frequency gain schedule,
                                                    fields below
0x54      ``REF_FLOOR``         RW      0x80000000  reference coherence sum
                                                    at or below it is below
                                                    the floor, signed
0x80      ``CMD``               WO      0           bit 0 commit, bit 1 soft
                                                    reset, bit 2 clear counters
0x84      ``STATUS``            RO      0           see fields below
0x88      ``EVENT``             W1C     0           sticky events, see below
0x8C      ``COMMIT_JOB``        RO      0           job number at which the
                                                    last commit took effect
0x90      ``DROP_COUNT``        RO      0           dropped input samples
0x94      ``SLIP_COUNT``        RO      0           timing slips
0x98      ``LOCK_COUNT``        RO      0           lock events
0x9C      ``LOSS_COUNT``        RO      0           loss-of-lock events
0xA0      ``FALSE_COUNT``       RO      0           false locks (re-seeds)
0xA4      ``JOB_COUNT``         RO      0           jobs issued in the context
0xA8      ``PROBE_SUM_LO``      RO      0           probe sum bits 31:0
0xAC      ``PROBE_SUM_HI``      RO      0           probe sum bits 47:32,
                                                    sign-extended
0xB0      ``FIFO_LEVEL``        RO      0           samples in the partition
0xC0      ``ACTIVE_CTRL``       RO      0           active ``CTRL``
0xC4      ``ACTIVE_SYMRATE``    RO      0           active ``SYMRATE``
0xC8      ``ACTIVE_SPS``        RO      0x4000      active ``SPS``
========  ====================  ======  ==========  ===========================

Counters are 32 bits and saturate at their maximum. The probe sum reads
zero while a probe runs, and holds the sum of the last completed probe until
a soft reset completes or a commit with ``PROBE.enable`` set is applied.

``CTRL`` fields:

=======  ======================  ==============================================
bits     field                   meaning
=======  ======================  ==============================================
0        ``enable``              channel enabled
2:1      ``profile``             coefficient profile 0 to 3
7:4      ``detect_mask``         pulses used by the branch metrics
11:8     ``ted_mask``            pulses used by the TED
15:12    ``ped_mask``            pulses used by the PED
17:16    ``fdd_pulse``           pulse used by the FDD
19:18    ``monitor_pulse``       pulse used by the monitor TED
20       ``phase_second_order``  second-order phase loop
27:24    ``bm_shift``            branch-metric shift
=======  ======================  ==============================================

Gain registers hold the mantissa in bits 15:0 and the shift in bits 20:16.

``LOCK_WINDOW`` fields (see the lock monitor in the datapath
specification):

=======  ===================  =================================================
bits     field                meaning
=======  ===================  =================================================
15:0     window length        symbols in a lock window, at least 16
17:16    ``reseed_windows``   run of false-lock windows that re-seeds a
                              channel in tracking, 0 read as 1
19:18    ``floor_windows``    run of windows below ``REF_FLOOR`` that
                              re-seeds a channel in lock states 3 and 1,
                              0 for none
23:20    ``refine_windows``   most judged windows in lock states 3 and 1
                              before a channel is re-seeded and returns to
                              frequency acquisition (lock state 0), 0 for no
                              limit
25:24    ``loss_windows``     run of bad windows that ends tracking (a loss
                              of lock), 0 read as 1
=======  ===================  =================================================

The false-lock, floor and loss runs count up by one on a window that shows
their condition and down by one, not below zero, on a window that does not.
Every applied commit clears them. A refused commit changes no lock-monitor
state.

``FREQ_SCHEDULE`` fields (see the lock monitor in the datapath
specification):

=======  ================  ==================================================
bits     field             meaning
=======  ================  ==================================================
2:0      ``steps``         gain steps after the first in frequency
                           acquisition, 0 for none
5:4      ``step_shift``    shift added to the acquisition frequency gain at
                           each step
9:8      ``length_shift``  each step lasts ``2^length_shift`` times as long
                           as the one before
31:16    ``step_length``   counted jobs in the first step, 0 read as 1
=======  ================  ==================================================

``STATUS`` fields: bit 0 active enable, bit 1 commit pending, bit 2 soft
reset pending, bit 3 reset done, bits 5:4 lock state, bit 6 probe running,
bits 11:8 reason of the last refused commit.

====  ==========================================================
code  reason of a refused commit
====  ==========================================================
0     none
1     symbol load
2     input load
3     symbol rate range
4     samples-per-symbol range
5     more than three early/late pulses
6     re-seed jump above half a symbol
7     window below 16
8     profile header out of range
====  ==========================================================

``EVENT`` bits: 0 commit applied, 1 commit refused, 2 lock, 3 loss of lock,
4 false lock, 5 sample dropped, 6 reset done, 7 probe done.

Profile memory
~~~~~~~~~~~~~~

=================  ======  ===================================================
offset             access  description
=================  ======  ===================================================
0x000              RW      header: bits 1:0 bits per symbol (1 or 2), bits
                           6:2 number of states (1 to 16), bits 11:8 tilt
                           step, bits 16:12 coherence weight (3 fraction
                           bits)
0x004 to 0x0A3     RW      taps, two per word: tap ``t`` of pulse ``p`` at
                           word ``1 + 10p + t/2``, even ``t`` in bits 15:0
0x100 to 0x1FC     RW      branch table, entry ``(e, j)`` at word
                           ``64 + 4e + j``: bits 3:0 start state, bits 5:4
                           symbol, bits 11:8, 15:12, 19:16, 23:20 angles of
                           pulses 0 to 3
=================  ======  ===================================================

Other profile offsets are unmapped. A write to a profile used by any enabled
channel's active or pending configuration completes with PSLVERR and has no
effect. Reads of profile memory are always allowed. Profile memory is not
reset, so a word that has not been written since power-up reads as an
undefined value, and a channel must not be enabled on a profile that has not
been loaded.

Commits and admission
---------------------

``CMD.commit`` makes the commit pending. The scheduler samples the hold once
a slot, so one more job can still be granted in the four cycles after the
write is sampled. From then on the channel receives no new job. When its
last job in flight has written back, the commit is checked and either
applied or refused, and the channel resumes. A commit is refused when
a field is out of range or when the totals over enabled channels would
exceed 128,000 ksym/s or 512,000 kS/s, where a channel's input rate is
``floor(SYMRATE * SPS / 4096)``. The ranges are: ``SYMRATE`` 50 to 10,000,
``SPS`` 0x4000 to 0x8000, at most three distinct pulses among the TED mask,
the FDD pulse and the monitor pulse, ``RESEED_JUMP`` at most ``8 * SPS``
(half a symbol), ``LOCK_WINDOW`` bits 15:0 at least 16, and in the header of the
selected profile a bits-per-symbol value of 1 or 2 and a number of states
from 1 to 16. Ranges are checked only when the new configuration has
``enable`` set. When several reasons apply, the range reasons are reported
first in the order of their codes (3 to 8), then symbol load (1), then input
load (2). A refused commit leaves the active configuration unchanged and
records its reason in ``STATUS``, where it stays until another commit is
refused.

An applied commit copies every shadow register to the active configuration.
It starts a new context when it enables a disabled channel, or changes the
profile, any of the masks or pulse fields, ``SYMRATE`` or ``SPS`` of an
enabled channel, and in no other case. A commit that only disables the
channel therefore keeps its lock state until a later commit enables the
channel and starts a new context. A running probe stays running through
such a commit unless it has ``PROBE.enable`` set, which restarts the probe.
Every unit starts the channel's context from this one decision, and a soft
reset that completes starts one as well. Enabling a disabled channel discards the
samples left in its partition. A new context on a channel that stays enabled
keeps them and starts at the next unread sample. A commit that disables the
channel, or starts a new context, first sends the channel's partial output
word. The flush happens after the commit has passed admission, and the
commit is checked once more when the flush is done. If another channel's
commit has taken the remaining load in between, the commit is then refused
after its flush. A commit refused at its first check sends no partial word.
A partial word flushed for a commit stays sent if the commit is then
refused, or is applied without a new context, and the context continues
with the next symbol number. ``COMMIT_JOB`` records the job at which an
applied commit took effect (0 for a commit that starts a new context, and
otherwise the value of ``JOB_COUNT`` at the commit, also on a disabled
channel).

Where requests meet
-------------------

======================================  =======================================
case                                    outcome
======================================  =======================================
commit and soft reset pending together  the soft reset completes first, then
                                        the commit is checked and applied
commit while a commit is pending        the later write has no further
                                        effect, also in the cycle in which
                                        the pending commit is applied or
                                        refused; the commit uses the shadow
                                        registers at the time it is applied
shadow write while a commit is pending  the write is included if it is
                                        completed before the commit is
                                        applied; a write during the
                                        admission check waits for its result
sample for a partition being read       the read sees only samples written
                                        before its job was issued; the new
                                        sample is stored
sample beat of a channel while its      dropped and counted if it transfers
soft reset is pending                   before the cycle in which
                                        ``STATUS.reset_done`` is set,
                                        stored in the new context from that
                                        cycle on
profile write while a channel uses it   PSLVERR, no change
two channels' commits at once           applied one at a time in channel
                                        order; each sees the totals left by
                                        the one before
APB access in the first cycle after     PREADY stays low until the reset has
reset                                   ended, then the access completes
sample beat in the first cycle after    accepted once TREADY is high, which is
reset                                   the third cycle after ``rst_n`` rises
output stall during a commit flush      the commit waits for a free output
                                        entry beyond those reserved for jobs
                                        in flight and for a job being granted
event and its W1C clear in one cycle    the event is set
counter increment and                   the counter is cleared
``CMD.clear_counters`` in one cycle
soft reset after a commit has started   the commit completes first and sends
its flush or admission                  its partial word, then the soft reset
                                        starts
commit during the frequency gain        an applied commit that does not start
schedule                                a context keeps the lock state, the
                                        step count and the step, limited to
                                        the new ``steps``, and clears the
                                        false-lock, refinement, floor and
                                        loss runs; a commit that starts a
                                        context restarts the schedule at
                                        step 0; a refused commit changes no
                                        lock-monitor state
soft reset during the frequency gain    the context starts again at step 0
schedule
commit while a probe runs               a commit with ``PROBE.enable`` set
                                        restarts the probe with the new
                                        configuration and clears its sum; a
                                        commit without it lets the probe run
                                        on with its own select and length,
                                        unless the commit starts a new
                                        context, which ends the probe as a
                                        soft reset does. A commit with
                                        ``PROBE.enable`` set restarts the
                                        probe also when it disables the
                                        channel. The probe then shows as
                                        running, with a zero sum, until a
                                        context start ends it or a commit
                                        restarts it
soft reset while a probe runs           the probe ends without a probe-done
                                        event and its sum reads zero. A soft
                                        reset starts no probe, whatever
                                        ``PROBE.enable`` holds
probe with ``PROBE.length`` zero        completes at the commit with a sum of
                                        zero and raises probe done
PED probe in the noncoherent build      adds zeros, because that build forms
                                        no PED error
======================================  =======================================
