Microarchitecture
=================

The block is a fixed-cadence pipeline. The scheduler issues at most one job
every slot of four cycles, and every unit accepts one job per slot without
stalling. Jobs pass from unit to unit in issue order, each carried by a
one-cycle valid strobe and a job descriptor (``job_t``: channel, job number
and a saturating age). Every unit forwards every job, including jobs that
have no work for it, so the write-back at the end of the pipeline counts
every job. Where a unit needs results of two earlier units, it buffers the
earlier one in an in-order queue and pops it when the later one arrives.

Block diagram
-------------

.. code-block:: text

   s_axis -> pg_ingress (staging, write queue, pg_sample_fifo)
                 |
   pg_scheduler -+-> pg_front_end (pg_nco_derotator, pg_farrow)
                        |
                        v
                    pg_mf_bank -----------------------+
                        |                             |
                        v                             v
                    pg_bmu -> pg_viterbi -> pg_error_detectors
                                  |                   |
                                  v                   v
                    m_axis <- pg_egress     pg_loop_filters (pg_lock_monitor)
                                                      |
                        loop outputs to pg_front_end, write-back to pg_scheduler

   pg_apb_regs (shadow and active configuration, profiles, counters, commits)

Unit interfaces
---------------

=============================  ============================================
signal group                   contract
=============================  ============================================
``sched_front_job_*``          one strobe per grant, at most one per slot;
                               never the same channel twice within 8 slots
``front_fifo_read_*``          one request per job for ``count`` samples
                               (at most 13) from the head of the channel's
                               partition; ``fifo_front_data`` returns the
                               next 16 samples at a fixed latency, and the
                               head advances by ``count``
``sched_loop_read_*``          the grant of job ``n`` with the low two bits
                               of ``n``; the loops read ring entry
                               ``(n + 1) mod 4`` of the channel, and
                               ``loop_front_apply`` is valid the next cycle
``front_mf_*``                 one strobe per job with the four filter-line
                               samples ``4n .. 4n+3``
``mf_bmu_*``                   one strobe per job with the fresh outputs of
                               symbol ``n - 5`` and the stored outputs of
                               symbol ``n - 6`` (zero where not computed)
``bmu_vit_*``                  four consecutive strobes per job; cycle ``c``
                               carries metrics of ending states ``4c`` to
                               ``4c + 3``, element ``4 (e mod 4) + j``;
                               in the noncoherent build
                               ``bmu_vit_correlations`` carries the branch
                               correlations ``r`` in the same order
``vit_det_*``                  one strobe per job with the depth-one branch
``vit_egress_*``               one strobe per decision (jobs ``n >= 36``)
``det_loop_*``                 one strobe per job with the four errors,
                               the two lock statistics and ``e_vq``;
                               ``errors_valid`` is low for ``n < 6``
``loop_sched_done_*``          one strobe per job when its last context
                               write has completed
=============================  ============================================

Latency
-------

=============================================  =========  ============
path                                           coherent   noncoherent
=============================================  =========  ============
grant to filter-line samples (FIFO latency 4)  31         31
filter line to filter outputs                  17         17
filter outputs to depth-one branch             20         25
depth-one branch to errors                     12         12
errors to write-back                           8          8
grant to write-back                            88         93
=============================================  =========  ============

Job ``n`` reads the loop outputs that job ``n - 3`` writes into the apply
ring one cycle before its write-back. At the minimum spacing of 8 slots the
two grants are 96 cycles apart, so the write-back must come at most 96
cycles after the grant. The margin is 8 cycles in the coherent build and 3
cycles in the noncoherent build, and a checker asserts in every simulation
that job ``n`` reads the entry of job ``n - 3``. The in-flight limit is a
second interlock. Eligibility is sampled three cycles before the grant, so
job ``n`` is granted at least four cycles after job ``n - 3`` has written
back. In the noncoherent build this delays the fourth of four jobs at the
minimum spacing by one slot. At full load about 23 jobs are in flight,
which the 48-beat output reserve covers.

Matched-filter bank
-------------------

The bank has three lanes of 20 complex taps. A lane multiplies 20 complex
filter-line samples by 20 real taps, which takes 40 real multipliers, so
the bank has 120 real multipliers, within the 128 that the requirements
allow. Each job has four passes, one a cycle. In every pass lane 0 forms the
on-time output of one pulse, and lanes 1 and 2 form the early and late
outputs of one of the at most three early/late pulses. In the last pass
lane 1 forms the mid output of the FDD pulse instead. A job therefore gets
at most 4 on-time, 3 early, 3 late and 1 mid output, which covers every
configuration that admission accepts. The remaining 8 multipliers would not
add a whole lane, so they are not built.

Viterbi engine
--------------

The branch-metric unit sends the metrics of four ending states in each of
the four cycles of a job, four branches each, and the engine compares all
16 branches of a cycle in parallel, so a 16-state trellis takes the four
cycles of one slot.

Per-channel context
-------------------

Every unit that keeps per-channel context reads it when a job enters and
writes it back within 32 cycles. Because a channel is never granted twice
within 8 slots and nothing stalls, the next job of the channel always reads
the written-back value, and no unit forwards or interlocks. Context that has
not been written since the context started is replaced by its initial value,
chosen from the job number, so memories are never cleared. The flops that
hold per-channel state in the front end, the detectors and the loops are
treated the same way.

The register file changes a channel's active configuration only while the
channel has no job in flight, so a job sees one configuration from issue to
write-back. Its address decode is registered every cycle, and the write
selects and read multiplexers start from these flops. The read multiplexers
are in ``pg_apb_regs`` itself and read the state that ``pg_apb_channel`` and
``pg_profile_store`` give as outputs, because a path from an input port to an
output port of a layout block cannot meet the port budgets.

Scheduler
---------

Each channel has a credit counter (28 bits, 24 fraction bits, in jobs). Every
cycle it gains ``(SYMRATE * 7606) >> 8``, which is the configured symbol rate
times 17/16 divided by 600 MHz, and it saturates at 4.0 jobs. The symbol rate
is registered as it enters the scheduler and the product is formed in the next
cycle, so the gain follows the active configuration two cycles later. A grant
costs 1.0. A channel is eligible when it is enabled, not held by the register
file, its partition holds at least 13 samples in the macro, its credit is at
least 1.0, its last grant is at least 8 slots old, it has fewer than 3 jobs in
flight, and the output reserve covers every job in flight plus one. At the
first cycle of each slot one eligible channel is granted, in round-robin order
starting after the last grant.

The scheduler owns the output reserve. It gives the egress the number of
reserved entries, which counts every job in flight and also the job whose
grant is decided in the last cycle of a slot or issued in the first, before
the job is counted as in flight. A flushed partial word is pushed only into
a free entry beyond that number, so a flush and a grant never take the same
entry.

The output queue holds a pushed beat in a staging register for one cycle
before it writes the beat into its entry, and it reads the head from that
register while the beat waits. The write enables of the 48 entries then
follow registers instead of the discard and flush inputs, and every output
keeps its cycle.

A backlogged channel, one that is enabled and not held and whose partition
holds at least 13 samples, is granted within
``max(Wc, Ws, Wf) + 15`` slots of becoming backlogged, where ``Wc`` is the
number of slots until its credit reaches 1.0, ``Ws`` the number of slots
until its last grant is 8 slots old, and ``Wf`` the number of slots until its
oldest job in flight writes back, provided the output reserve is not short.
This bound is proved for four channels and asserted in every simulation.

Memories
--------

=======================  =================================  =================
store                    organisation                       wrapper
=======================  =================================  =================
sample FIFO              two banks of 256 words x 256 bits  ``pg_ram_1rw``
                         (8 samples a word), word address
                         interleaved
filter line              four banks of 64 x 64 bits, pairs  ``pg_ram_1r1w``
                         of samples interleaved by pair
                         index
Viterbi context          64 rows x 320 bits (576 bits in    ``pg_ram_1r1w``
                         the noncoherent build), four rows
                         a channel
previous filter outputs  flops
detector queue           8 entries of 486 bits of flops,
                         at most 5 in use (7 in the
                         noncoherent build)
profiles                 flops, written through APB
output queue             48 beats of flops, one entry
                         reserved per job in flight or
                         being granted
=======================  =================================  =================

The wrappers map arrays above 4,096 bits to the PDK's fakeram and
fakeregfile macros and smaller ones to flops. Their simulation models return
read data one cycle after the read, and a read of the address written in the
same cycle returns the old data.

Lock monitor
------------

``pg_lock_monitor`` holds the monitor state of every channel in flops,
reads it when a job enters, classifies the job and writes the new state back
in stage 6. Two submodules run in its six-stage pipeline on its stage valids.
``pg_lock_window`` accumulates the window and probe sums and compares the
window sums with the thresholds, and ``pg_lock_rules`` carries the lock
state, the schedule step and the runs and judges each complete window in
stage 5.

The lock monitor keeps three runs of each channel in flops beside the lock
state and the false-lock run: the refinement run ``q`` (4 bits), the floor
run ``f`` and the loss run ``b`` (2 bits each), 128 flops in all. A job
reads them when it enters the monitor, as zero for the first job of a
context, and carries them through the pipeline with the other monitor
state. The comparisons of the runs with ``refine_windows``,
``floor_windows`` and ``loss_windows`` are made in the stage that reads the
window length and the thresholds from the active configuration, and their
results are registered. ``ref_floor`` is registered in the same stage, and
the below-floor comparison of ``Sr`` is made in the next stage beside the
threshold comparisons, so the judgement stage sees a few more flop inputs
and no longer path. The new values are written back with the lock state. An
applied commit or a context start clears the runs of its channel in the
write-back flops. Neither comes while the channel has a job in flight, so
the clear never meets a write-back. The runs and their pipeline copies are reset
asynchronously.

The floor run saturates at 3 and is compared as ``f >= F - 1`` with ``F``
not zero, so it never overflows. It can be stored at ``F`` or above only
when ``REF_FLOOR`` is at or above ``FREQ_THRESHOLD``, through the
frequency-good row of state 3, and the floor row of state 1 then re-seeds at
the next window below the floor. The loss run needs no saturation, because a
bad window that would take it to ``B`` ends tracking and clears it.

Reset
-----

``pg_reset_sync`` synchronizes ``rst_n`` with two flops, and the second one
resets every unit asynchronously. A third release flop, identical to the
second, drives ``s_axis_tready`` and gates ``m_axis_tvalid`` and
``apb_pready`` in ``pg_cpm_demod``, so none of them passes through the reset
tree or through a unit, as the port budgets of the layout blocks require.
Synthesis keeps the two release flops apart.

Layout sizes
------------

Each layout block is timed alone, and its port delays are taken from the
clock arrival at one of its own flops, the reference flop. The assembled chip
must deliver the clock to the reference flop of each block within 40 ps of
that of any other block at setup and within 10 ps at hold, and the wire
between two blocks is part of those margins. The reset from
``pg_reset_sync`` must reach the ``rst_n`` of each unit within the input
budget of half the period. ``make pnr-report`` gives the reference flop of
each block and its clock latency at both corners for this purpose.

Units too large to route whole on a machine of 24 GB have size parameters used only by their
layout blocks. Every default is the shipped size, and only the defaults are
built into the product.

======================  ===================  =======  =====================
module                  parameter            shipped  reduced
======================  ===================  =======  =====================
``pg_nco_derotator``    ``LANES``            4        2
``pg_nco_derotator``    ``GROUP_W``          2        3
``pg_farrow``           ``LANES``            4        2
``pg_farrow``           ``GROUP_W``          2        1
``pg_farrow``           ``WINDOW_W``         4        2
``pg_farrow``           ``COUNT_W``          4        2
``pg_farrow``           ``OUTPUTS``          4        2
``pg_farrow``           ``READ_SAMPLES``     16       4
``pg_farrow``           ``JOB_SAMPLES``      13       3
``pg_farrow``           ``CHANNELS``         16       2
``pg_farrow``           ``JOB_SLOTS``        4        2
``pg_mf_lane``          ``TAP_COUNT``        20       6
``pg_profile_store``    ``PROFILE_COUNT``    4        2
``pg_bmu``              ``ENDS``             4        1
``pg_bmu``              ``PROJECTIONS``      4        2
``pg_bmu``              ``CONFIG_CHANNELS``  16       1
``pg_bmu``              ``CONFIG_PROFILES``  4        1
``pg_vit_reference``    ``ENDS``             4        1
``pg_viterbi``          ``ENDS``             4        2
``pg_viterbi``          ``CONFIG_CHANNELS``  16       2
``pg_viterbi``          ``CONFIG_PROFILES``  4        2
``pg_apb_regs``         ``CHANNELS``         16       2
``pg_apb_regs``         ``PROFILE_COUNT``    4        1
``pg_admission``        ``CHANNELS``         16       2
``pg_det_lock_stats``   ``PROJECTIONS``      4        2
``pg_error_detectors``  ``PROJECTIONS``      4        2
``pg_error_detectors``  ``CHANNELS``         16       2
``pg_error_detectors``  ``QUEUE_DEPTH``      8        2
``pg_ingress``          ``CHANNELS``         16       8
``pg_ingress``          ``QUEUE_WORDS``      16       4
``pg_lock_monitor``     ``CHANNELS``         16       4
``pg_loop_filters``     ``CHANNELS``         16       2
======================  ===================  =======  =====================

Each reduced size is that of a layout block, except that ``pg_admission``
takes two channels only inside a reduced ``pg_apb_regs`` and is laid out
whole as a block of its own, and that ``pg_error_detectors`` (below) and
``pg_loop_filters`` (38,694 cells at two channels) have no layout block.

A reduced ``pg_farrow`` keeps its line assembly, job slots, history and the
whole interpolation pipeline at full width. It needs
``JOB_SAMPLES = READ_SAMPLES - LANES + 1``, at least two outputs, and powers
of two of at least two for ``CHANNELS`` and ``JOB_SLOTS``, and it indexes
its history by the low channel bits. A lane with fewer taps keeps its eight
stages and registers its sum through the adder-tree levels it does not need.
It adds the rounding half to the odd term of the first level that carries
one, which at 20 taps is the third level, as before. A profile store with
fewer profiles reads zero and ignores writes at an index beyond its count.
A reduced ``pg_bmu`` computes the metrics of its first ``ENDS`` branch ends
of every cycle from its first ``PROJECTIONS`` pulses (an even number), and
keeps only the low bits of channel and profile numbers, so a higher number
reads the configuration of a lower one. Its block holds the unit's own logic
with two projections.

A reduced ``pg_viterbi`` takes ``ENDS`` ending states in each of the four
cycles of a job, so its trellis has four times ``ENDS`` states, and it keeps
the low bits of the start states in the profile tables. It keeps its job
slots, context banks and context RAM, the predecessor table of every channel,
the reference pipeline and the depth-one and decision outputs, and
``pg_vit_best`` sees the ends it does not have as disabled. ``ENDS`` must be
2 or 4, and the configuration is read as in a reduced ``pg_bmu``.

A reduced ``pg_apb_regs`` keeps its address decode, access control, global
registers, read mux and the profile locks over the whole channel and profile
index range. A channel past its count reads zero and ignores writes, and a
profile past its count has a zero header, which admission refuses. ``BUILD``
gives the channel count the unit was built with.

``pg_det_lock_stats`` at two projections correlates only the first two
pulses. A reduced ``pg_error_detectors`` projects its first ``PROJECTIONS``
pulses in the timing, phase and lock-statistics paths and keeps only the low
bits of pulse and channel numbers, so a higher number selects a lower one.
Its FDD, monitor, selections and job pipeline stay whole, so even at two
projections, two channels and two queue entries it has 83,910 cells, too many
to route here, and it has no layout block. Its queue is then shallower than
the jobs that wait in it, so the reduced unit is for layout only.

A reduced ``pg_ingress`` keeps its input register, admission, staging words,
level and pointer updates, write queue and both sample FIFO banks, with eight
channels and a write queue of four words. Both sizes are powers of two of at
least two, and it keeps only the low bits of a channel number. The queue load
bound holds only at the shipped sizes.

A reduced ``pg_lock_monitor`` keeps its six-stage pipeline, window sums,
schedule, probe and write-back logic whole, and holds state for ``CHANNELS``
channels (a power of two from 2 to 16), indexed by the low bits of the
channel number.
