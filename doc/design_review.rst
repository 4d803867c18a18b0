Design review
=============

The plan was reviewed before design work, without knowledge of its
reasoning, by working concrete cases through it. A second reading of the
plan added cases 12 to 14. The redesign of acquisition and lock detection
was reviewed the same way before its RTL was written, which added cases 15
to 22. A review of the RTL found the control faults in cases 23 to 28. The
signed false-lock band, the tracking re-seed run and the frequency gain
schedule were reviewed before their RTL, which added cases 29 to 46. Cases
47 and 48 were worked through the rules and showed no fault, and are kept
with the tests that cover them. The refinement limit was reviewed before its
RTL, which added cases 49 to 55. The floor run and the loss run were
reviewed before their RTL, which added cases 56 to 62. Cases 63 to 66 were
worked through those rules and showed no fault, except that the tuning runs
then found the slow 2RC loss of case 64.

Each row gives the failing case, its severity, the fix now in the
specification, and the test or run that covers it. Every covering test named
in the table runs in the per-landing run unless its row says otherwise. Where
no test covers a case or part of one, the row says so.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - case
     - failing case
     - severity
     - fix
     - covering test or run
   * - 1
     - At 4 samples per symbol a correction of -0.05 sample puts the next
       first output at 103.97. Its cubic window needs sample 102, which had
       already been released, so every downward wrap of the fraction used a
       missing sample.
     - high
     - The front end keeps the last four derotated samples, the whole window
       of the previous job's last output.
     - ``unit-front-end``: stuff at 4 and 6 samples per symbol, bit-exact
       against an independent model
   * - 2
     - The FDD error of symbol n - 6 needs outputs of symbol n - 7, but only
       the previous symbol's outputs are kept.
     - medium
     - Job n forms the FDD error of symbol n - 5 from fresh outputs and the
       stored mid and late outputs of symbol n - 6.
     - ``unit-mf-bank`` (the stored outputs of symbol n - 6),
       ``unit-loops`` (bit-exact errors), ``test-top`` (bit-exact loops) and
       ``scurve_fdd`` (FDD probe sums at 16 frequency offsets against the
       bit-true model)
   * - 3
     - The noncoherent TED at depth one needs the phase reference of a start
       state that the next ACS has overwritten.
     - medium
     - Each ending state also keeps the reference of its surviving branch's
       start state.
     - ``unit-viterbi`` and ``unit-loops`` in the noncoherent build,
       ``test-top`` noncoherent runs bit-exact against the bit-true model,
       the noncoherent 3RC TED S-curve (``scurve_3rc_ted`` of
       ``target-scurves``) and the false-lock runs of
       ``target-false-lock-rtl``
   * - 4
     - In the coherent build a locked phase loop hides the FDD's drift and the
       phase slips within about 4,000 symbols.
     - high
     - The FDD acquires first and is held once frequency lock is declared.
       The noncoherent build keeps the FDD tracking.
     - ``unit-loops`` (frequency loop held in lock states 1 and 2) and
       ``target-acquisition`` (GMSK from a quarter of the symbol rate, met in
       both builds). Quaternary acquisition from a quarter of the symbol rate
       misses its target and is a listed known issue
       (``target-acquisition-quaternary``, of which the first simulation of
       each mode and build runs in the per-landing run). No
       test checks that the phase does not slip over the length of a BER
       run. The nearest is ``acquire_12db``, which requires a BER below 1e-3
       from the first lock to the end of a run of about 10,000 symbols and
       the channel in tracking at the end.
   * - 5
     - A channel enabled in the reset-value mode reads never-written filter
       line, metric and survivor memory, and random metrics break the modulo
       compare.
     - high
     - Per-channel context starts from the job number, every unit substitutes
       initial values for unwritten context, and decisions start at symbol 0
       (job 36).
     - ``test-top`` from random initial state with enable in the first cycle
       after reset (``global_reset``), and unit tests of the filter bank and
       Viterbi engine with random memory contents. ``make gate-x`` resets the
       netlist from X and requires every control output known in every
       cycle. It runs outside the per-landing run and has not run on a
       synthesized netlist of the present RTL (listed).
   * - 6
     - With the output stalled, two free entries and two jobs in flight, a
       third channel's commit flush takes an entry and a neighbour's word is
       lost.
     - high
     - A flush waits for a free entry beyond the entries reserved for jobs in
       flight.
     - ``unit-egress`` flush under backpressure, ``test-top`` backpressure
   * - 7
     - A TED set of four pulses needs 13 outputs in a slot, and a 0.9-symbol
       re-seed at 8 samples per symbol needs 17 new samples.
     - high
     - Commits with more than three early/late pulses or a jump above half a
       symbol are refused.
     - ``unit-apb-regs``. Its admission refusals include TED pulses 0 to 2
       with FDD pulse 3 (reason 5) and a jump of ``8 * SPS + 1`` (reason 6).
       Its early/late pulse sets refuse with reason 5 the TED pulses 0 and 1
       with FDD pulse 2 and monitor pulse 3, and sets in which the monitor
       pulse alone or the FDD pulse alone is the fourth pulse. Each set with
       one pulse fewer is admitted. ``test-top`` ``reconfigure`` refuses a
       TED mask of 0xF.
   * - 8
     - A probe at the 3RC TED's false crossing triggers a re-seed and moves
       the operating point, and a short window re-seeds again inside its own
       loop delay.
     - medium
     - The probe freezes the monitor. The monitor ignores errors for the loop
       delay and the window has a minimum.
     - ``unit-loops`` probe freeze and minimum window, ``test-top``
       ``probe_false_crossing``, which probes the false TED crossing of the
       3RC profile at one point, and ``target-scurves``, which measures the
       S-curves of all three modes in both builds (the PED in the coherent
       build) and sweeps the 3RC false crossing open loop on the RTL
       (``scurve_3rc_false``). The noncoherent 3RC TED's second crossing is
       not measured.
   * - 9
     - One 64-bit bank per store delivers 256 bits a slot against thousands of
       bits a job needs.
     - high
     - Every store has a banking and width that fits 256 bits per bank per
       slot, and there are four profiles.
     - ``make test-top`` (``load_limit``), sixteen channels at exactly the
       admission limits of 512 MS/s and 128 Msym/s, which fills 128 million
       of the 150 million job slots a second. The RAM macros are placed in
       the RTL with the banking of the memory table, and synthesis
       (``make synth``, ``make synth-unit``, outside the per-landing run)
       keeps them as macros and maps only the ROMs to logic.
   * - 10
     - The stated service bound ignored the spacing and in-flight waits, so a
       job could come 156 cycles late.
     - medium
     - The bound is the longest of the credit, spacing and in-flight waits
       plus 15 slots, with egress accepting.
     - ``formal-scheduler`` at four channels and the same property as SVA in
       every simulation
   * - 11
     - Sixteen staging words completing in 16 cycles into one bank overflow a
       small write queue.
     - medium
     - The write queue holds 16 words and the scheduler counts only samples
       in the macro.
     - ``unit-ingress`` aligned 16-channel burst
   * - 12
     - Coherent path metrics of a fixed-phase trellis form sets of paths that
       never merge, so their spread grows without limit and the modulo
       compare picks the wrong set.
     - high
     - The trellis is tilted. A per-symbol angle offset ``T(i)`` is added to
       every branch angle and all paths merge within four symbols. Branch
       metrics are clamped at 3,276, so candidates compared in one ACS
       differ by at most 32,760.
     - ``unit-viterbi`` long favoured-set run with the spread assertion,
       ``formal-viterbi``
   * - 13
     - A re-enabled channel demodulates samples left in its partition from
       before it was disabled.
     - medium
     - Enabling a disabled channel discards its stored, staged and queued
       samples. A new context on an enabled channel keeps them.
     - ``unit-apb-regs`` flush on enable, ``unit-ingress`` flush
   * - 14
     - The monitor resumed after three jobs, but the first error from the new
       timing is formed six jobs later still, so a short window re-seeds
       twice and returns to the same false lock.
     - medium
     - The hold-off after a re-seed in job n covers jobs n + 1 to n + 8, and
       the window is at least 16 symbols.
     - ``unit-loops`` re-seed hold-off
   * - 15
     - On quaternary 2RC (h = 1/4) the best path re-aligns with the received
       phase every symbol, so the unweighted coherence statistics average
       about 45 % of their locked value on noise and on a slipping carrier. A
       noise-only channel could reach tracking and a slipping one would never
       report loss.
     - high
     - The quadrature parts of both statistics are weighted by the profile's
       coherence weight, about cot(pi h / 2).
     - ``unit-loops`` weighted statistics, ``test-top`` ``noise_only`` and the
       quaternary runs
   * - 16
     - A first-order phase loop with the FDD held keeps a static error equal
       to the residual frequency over its gain. At the tracking gain it
       reaches 45 degrees, so lock and loss alternate, or a channel stays in
       state 1 for ever with a good reference coherence.
     - high
     - The phase loop is second order during acquisition. In tracking a first-
       order loop holds its integrator but keeps adding it, and state 1
       returns to state 3 when the phase is not good.
     - ``unit-loops`` lock walk, ``test-top`` ``acquire_12db``, ``target-
       acquisition``
   * - 17
     - A 3RC channel that settles at the false TED crossing in state 0 or 3
       was never re-seeded, because only states 1 and 2 could re-seed.
     - high
     - False lock re-seeds in every state.
     - ``unit-loops`` false lock in state 3, ``target-false-lock-rtl``
   * - 18
     - State 0 runs the FDD at its acquisition gain for exactly one window.
       With a window of 64 symbols a quarter-symbol-rate offset leaves about
       0.07 of the symbol rate for the tracking gain.
     - medium
     - The acquisition section states the shortest window for which state 0
       converges, and the loop files use longer windows.
     - ``target-acquisition``
   * - 19
     - With the coherence thresholds at their reset value of zero an all-zero
       input reaches tracking after three windows.
     - medium
     - Both coherence thresholds reset to 0x7FFFFFFF, the largest signed
       value, so a channel enabled with reset thresholds never locks.
     - ``unit-apb-regs`` reset values
   * - 20
     - An FDD probe on a channel past state 0 measured a closed loop, because
       the phase loop absorbed the offset the probe applies.
     - medium
     - A probe of the FDD also freezes the phase loop.
     - ``unit-loops`` ``probe_fdd``, an FDD probe in lock states 3 and 2
       whose phase word, phase integrator and frequency word are checked
       against the bit-true model, and the checker assertion
       ``phase_frozen_by_ped_and_fdd_probes``.
   * - 21
     - A commit or soft reset while a probe runs, a probe length of zero and a
       PED probe in the noncoherent build were unspecified.
     - medium
     - Each has its outcome in the interface specification.
     - ``unit-loops`` ``probe_commits`` and random probes of every select
       and of lengths from 0, ``unit-apb-regs`` soft reset
   * - 22
     - The early output of the symbol first moved by a re-seed still read one
       sample from before the jump, but its errors were judged in the next
       window.
     - low
     - The hold-off after a re-seed is 9 jobs.
     - ``unit-loops`` re-seed hold-off
   * - 23
     - The output is stalled with one entry beyond the reserve. In the last
       cycle of a slot the egress pushes a commit's flushed word and the
       scheduler grants a job against the same entry, because the job is not
       yet counted as in flight. Its decision then overwrites the head beat
       during a stall and the free count wraps.
     - high
     - The scheduler owns the reserve and counts a grant from the cycle in
       which it is decided. A flush takes only an entry beyond that count.
     - ``test-top`` ``reserve_race`` and ``reserve_fill``, the checker
       assertions ``a_reserve_total`` and ``flush_within_reserve``
   * - 24
     - A commit that disables a channel waits in its flush under a stalled
       output when a soft reset is written. The reset's discard empties the
       partial word at once, so the flush sends nothing and its decisions
       are lost.
     - medium
     - The discard of a soft reset waits while a commit is in admission or
       flush, and starts when the commit has been applied or refused.
     - ``test-top`` ``reset_during_flush``
   * - 25
     - Admission takes its snapshot of the shadow registers four cycles
       before the commit is applied. A shadow write that completes in
       between is neither applied nor reported, although the commit should
       include it.
     - medium
     - A shadow write to a channel whose commit is in admission gets wait
       states until the result, at most six in all.
     - ``test-top`` ``shadow_admission``
   * - 26
     - A job in flight when ``CMD.reset`` is written ends its lock window
       during the drain. Its lock event and a slip of a job granted just
       before the command still set ``EVENT`` and step ``LOCK_COUNT`` and
       ``SLIP_COUNT`` for a context that the reset discards.
     - medium
     - Lock, loss, false-lock, slip and probe-done results are dropped from
       the ``CMD`` write until the reset is done.
     - ``test-top`` ``reset_in_flight``
   * - 27
     - ``CMD.commit`` is written in the cycle in which a pending commit is
       applied. ``STATUS`` shows a commit pending in that cycle, yet the
       write starts a second commit, which holds and drains the channel
       again and raises a second commit-applied event.
     - low
     - A ``CMD.commit`` write has no effect while a commit is pending,
       including that cycle.
     - ``test-top`` ``commit_at_apply``
   * - 28
     - A commit enables a channel on a profile whose header gives 0 or 3
       bits per symbol, or 0 or more than 16 states. It is applied, and the
       channel sends decisions that carry no information or packs 16
       symbols of an undefined mode.
     - low
     - Admission refuses such a commit with reason 8 (profile header out of
       range).
     - ``test-top`` ``profile_header``
   * - 29
     - A step ends on the job that also ends a window. One reading judges
       the window with the new step, so the last and narrowest step runs on
       no job at all. The other judges it with the old step and adds a
       window.
     - high
     - The step update comes before the judgement, which uses the updated
       step and count. The last step has a length of its own, and state 0
       ends at the first window end at which that step has run for its
       whole length.
     - ``unit-loops`` schedule scenarios, ``unit-model``
   * - 30
     - With a step longer than the window, the row that keeps state 0 at a
       window end could be read as a transition into state 0, which clears
       the step, so the schedule never ends.
     - high
     - Only a transition from state 1 or 2 into state 0 clears the step and
       its count. State 0 has one row, and the state is otherwise
       unchanged.
     - ``unit-loops`` schedule scenarios
   * - 31
     - The loop settings still gave ``0xFFFFFFFF`` as the false-lock
       threshold, which reads as -1 in the signed ``FALSE_HIGH``, so every
       timing-good window would re-seed.
     - high
     - The loop files write every threshold as the band ``(T, -T)`` and the
       never-value as the pair ``0x7FFFFFFF``, ``0x80000000``, with
       ``reseed_windows`` and ``FREQ_SCHEDULE`` per mode.
     - No test checks the loop files for these values.
       ``make coefficients`` writes them and is not a check. The files in the
       tree give the band pair, ``reseed_windows`` and ``freq_schedule`` for
       every mode and build, and ``unit-signal`` and every top-level test run
       on them. Both readers take a lone ``0xFFFFFFFF`` threshold of an older
       file as no false lock.
   * - 32
     - The band ``(T, -T)`` was said to equal the magnitude rule exactly,
       but it differs for sums at or beyond ``2^31 - 1`` and has no pair
       for ``T >= 2^31``.
     - high
     - The text gives the range in which both rules agree and the sums at
       which the off pair still fires.
     - ``unit-model`` band operators on the bit-true model, including the
       agreement with the magnitude rule. On the RTL, ``unit-loops``
       ``false_band`` places sums one either side of each band edge and shows
       the off pair firing on sums beyond 32 bits.
   * - 33
     - A commit check of ``LOCK_WINDOW`` at least 16 reads a register that
       now also holds ``reseed_windows``, so a window of 8 with ``R = 1``
       could pass.
     - high
     - The check is on bits 15:0.
     - ``unit-apb-regs``, which refuses a window of 15 with ``R = 3`` with
       reason 7. ``test-top`` ``reconfigure`` refuses a ``LOCK_WINDOW`` of 8
       with ``R = 0`` and does not test the case.
   * - 34
     - The waiver sentence of the signed thresholds covered the band, where
       ``0x80000000`` forces false lock.
     - medium
     - The waiver is stated for the frequency and phase thresholds only,
       and the band has its own off pair.
     - ``unit-model`` band operators on the bit-true model. On the RTL,
       ``unit-loops`` ``false_band`` (the off pair), and ``test-top``
       ``frequency_step`` and ``phase_step``, whose crossed band
       (``FALSE_HIGH`` ``0x80000000``, ``FALSE_LOW`` ``0x7FFFFFFF``) shows
       false lock in every timing-good window.
   * - 35
     - ``false_high <= false_low`` had no stated outcome.
     - medium
     - Every timing-good window then shows false lock, as ``T = 0`` did
       before.
     - ``unit-loops`` band edges
   * - 36
     - A locked channel with a heavy-tailed monitor sum is still re-seeded
       on one window in states 3 and 1.
     - medium
     - ``R`` applies in tracking only, and the text gives the reason. A re-
       seed before lock costs a pull-in.
     - ``unit-signal`` ``hold_2rc_nc``
   * - 37
     - With ``R = 2`` a false lock whose windows alternate in and out of
       the band is never re-seeded.
     - medium
     - ``r`` counts up on a false-lock window and down on a clean one in
       tracking, so a false lock that shows in most windows still reaches
       ``R``.
     - ``unit-loops`` run scenarios, ``unit-model``
   * - 38
     - The loss-report bounds named the second window after the loss while
       the job bound fits the first, and the bound of a false lock with ``R
       = 3`` was not given.
     - medium
     - The text gives the first window after the loss, ``2 W + 9`` jobs,
       and ``(R + 1) W + 9`` for a false lock in tracking.
     - ``test-top`` ``frequency_step`` and ``phase_step`` in both builds. A
       step that the build reports as a loss must be reported within
       ``(B + 1) W + 9`` jobs. At the step a tracking neighbour takes a
       commit of a crossed band with ``R = 3``, and its re-seed from
       tracking must come no earlier than ``R W`` and no later than
       ``(R + 1) W + 9`` jobs after the commit.
   * - 39
     - A commit that lowers ``steps`` below the present step leaves a gain
       that the new configuration cannot produce.
     - medium
     - A commit limits the step to the new ``steps``.
     - ``unit-loops`` commit scenarios
   * - 40
     - Commits more often than one step would hold state 0 at one step
       forever, because a commit cleared the step count.
     - medium
     - A commit that does not start a context keeps the step count.
     - ``unit-loops`` commit scenarios
   * - 41
     - The interface row on a commit during the schedule did not exclude a
       commit that starts a context.
     - medium
     - The row separates the two commits.
     - ``unit-loops`` commit scenarios
   * - 42
     - The width of the step count was not given, and a 16- or 32-bit count
       never reaches the longest step.
     - medium
     - The count is 37 bits, which holds ``65,535 * 2^21``.
     - ``unit-loops`` ``long_step``, a commit into a last step of
       ``2^15 * 2^21`` and ``65,535 * 2^21`` jobs that must hold lock state
       0, and the checker assertion ``step_count_holds_longest_step``, which
       requires a 37-bit count from the ``FREQ_SCHEDULE`` field widths. No
       simulation runs a step to its end.
   * - 43
     - A carrier step after the schedule that the tracking gain cannot pull
       in keeps the channel in state 3, which has no row back to state 0.
     - medium
     - The refinement limit ``refine_windows`` re-seeds a channel that has
       not locked within ``Q`` windows after leaving state 0 and returns it
       to state 0 (cases 49 to 55).
     - ``unit-loops`` refinement-limit scenarios, ``unit-model``
   * - 44
     - A locked channel that loses lock on one window with a low ``c_ref``
       runs the whole schedule again.
     - medium
     - The loss run ``loss_windows`` (cases 56 to 66) ends tracking only
       after a run of bad windows, and only a run whose last window is not
       frequency good returns to state 0.
     - ``test-top`` ``frequency_step``, ``unit-loops`` ``loss_run``
   * - 45
     - A band placed around a locked bias can show false lock on noise in
       about half its windows, and the noise-only results were measured
       under the magnitude rule.
     - medium
     - The band is chosen with the noise sum in mind, and the noise-only
       runs use the loop files' band.
     - ``test-top`` ``noise_only_3rc``, ``unit-signal`` ``noise_3rc``
   * - 46
     - The effect of a running probe on the schedule and on ``r`` was not
       stated, and the meaning of ``step_length`` 0 was unclear.
     - low
     - The probe freezes the step count and a commit clears ``r``.
       ``step_length`` 0 is read as 1.
     - ``unit-loops`` probe scenarios
   * - 47
     - A timing false lock at each quaternary false point, with the monitor
       sum on one side of the band in every window, in states 3, 1 and 2.
       Coherent 3RC at its false point also fails ``c_phase``, so it is
       lost to state 1 on the first window and re-seeded there.
     - none
     - None needed.
     - ``target-false-lock``, ``target-false-lock-rtl``, ``unit-signal``
       ``lock_point_2rc_nc`` and ``hold_3rc_nc``
   * - 48
     - A soft reset in the middle of the schedule, and a frequency step
       while the schedule runs, which the later and narrower steps pull in
       as they would the initial offset.
     - none
     - None needed.
     - ``unit-loops`` context-start scenarios, ``test-top`` ``soft_reset``
   * - 49
     - A timing false lock in state 3 whose monitor sum stays inside the
       band (noncoherent false-lock runs 9105 and 9117) would cycle through
       state 0 for ever if the fall-back kept the timing, because the timing
       loop holds its acquisition gain there and state 0 never re-seeds.
     - high
     - The fall-back re-seeds.
     - ``target-false-lock-rtl``, ``unit-loops`` refinement-limit scenarios
   * - 50
     - With the limit row after the state-3 false-lock row, a channel that
       shows false lock in every window would never reach the limit, and
       with it before, a false-lock window at the limit would not re-seed.
     - high
     - The limit row comes first in state 3 and its result is a re-seed, so
       the window at the limit re-seeds in either case.
     - ``unit-model`` limit operator checks on the bit-true model. On the
       RTL, ``unit-loops`` ``refine_limit`` (the fall and its re-seed after
       exactly ``Q`` windows) and the checker assertions
       ``refinement_limit_in_frequency_refinement`` and
       ``fall_back_from_refinement_only_at_limit`` in every scenario,
       including the random ones that draw ``Q`` beside the band.
   * - 51
     - ``Q`` had no value and no rule for choosing it, and a ``Q W``
       shorter than a normal stay in states 3 and 1 makes a channel that
       could lock cycle through state 0.
     - high
     - ``Q W`` must exceed the longest stay of a channel that locks
       normally on the tuning seeds, and the loop settings give ``Q`` per
       mode.
     - ``unit-signal``, ``test-top`` quaternary runs
   * - 52
     - A coherent channel passing between states 3 and 1 cleared a count
       kept in state 3 alone, and a channel in state 1 that is frequency
       good but never timing good matched no row.
     - medium
     - ``q`` counts every window judged in state 3 or 1 that stays in state
       3 or 1, and the limit also applies in state 1 after the lock row.
     - ``unit-loops`` refinement-limit scenarios
   * - 53
     - What the fall-back does to the frequency word, the hold-off, the
       events and the counters was not stated, and software had no sign of
       it.
     - medium
     - It keeps the frequency word and, as a re-seed, sets the hold-off,
       counts a false lock and raises the false-lock event.
     - ``unit-model`` limit operator checks on the bit-true model. On the
       RTL, ``unit-loops`` ``refine_limit`` shows the re-seed at the fall and
       the next state 3 a hold-off and a window later, with the frequency
       word of every job equal to the bit-true model. ``unit-apb-regs``
       counts a re-seed in ``FALSE_COUNT`` and raises its event.
   * - 54
     - ``q + 1 >= Q`` overflows a 4-bit sum at ``q = 15``, and it was not
       said whether the conditions read ``q`` before or after the window.
     - low
     - The row reads ``q >= Q - 1`` on ``q`` before the window.
     - ``unit-loops`` random scenarios with ``Q`` 0 to 15
   * - 55
     - The read-back of ``LOCK_WINDOW`` must include the new field.
     - low
     - Bits 23:20 read back as written.
     - ``unit-apb-regs`` register read-back
   * - 56
     - The loop settings gave no ``REF_FLOOR``, ``floor_windows`` or
       ``loss_windows`` for any mode, so neither the noncoherent 3RC wait at
       a false point nor the losses of coherent 2RC at 10 dB could be
       checked.
     - high
     - The loop settings give the three values per mode and build with the
       tuning runs that chose them.
     - ``target-false-lock-rtl``, ``test-top`` ``ber_2rc_h14``,
       ``unit-signal``
   * - 57
     - Noise-only ``c_ref`` grows with the noise power (about -78 per symbol
       at 0 dB), and ``c_ref`` scales with the input level, so a fixed floor
       between a slipping carrier and a false point is crossed by strong
       noise or by a slipping carrier at a high input level.
     - medium
     - The floor is stated as an absolute level for the input level of the
       loop settings, a crossing without false lock costs a timing pull-in
       only, and the loop settings give the noise power at which noise
       crosses the floor (3RC: at about Es/N0 0 dB, where it re-seeds in 32
       and 13 of 180 windows in the two builds, and never at 2 dB). A
       noise-only channel re-seeded by the floor still never reaches
       tracking.
     - ``test-top`` ``noise_only_3rc``, ``unit-signal`` ``noise_3rc``
   * - 58
     - With the floor judged in state 3 alone, a false point whose window
       in state 1 falls below the floor goes to state 0, which clears the
       runs, and can cycle through states 3, 1 and 0 for ever.
     - medium
     - ``f`` is counted over states 3 and 1, and state 1 has a floor row
       ahead of its return to state 0. A false point whose ``c_ref``
       alternates between frequency good and below the floor still passes
       through state 0 unless ``F`` is 1, which the 3RC loop settings use.
     - ``unit-loops`` ``floor_run``, ``unit-model`` floor rows
   * - 59
     - With ``F = 0`` the floor run still counted and overflowed its 2 bits.
     - low
     - ``f`` saturates at 3 and ``f + 1`` is compared with ``F`` without
       overflow.
     - ``unit-model`` floor counters, ``unit-loops`` random scenarios
   * - 60
     - The register text read as if a run fell to zero on one window
       without its condition, and it grouped the refinement limit with the
       up and down runs.
     - low
     - A run counts down by one, not below zero, and the text names the
       false-lock, floor and loss runs only.
     - ``unit-loops`` ``floor_run`` and ``loss_run``
   * - 61
     - The loss and floor bounds did not say that a commit clears the runs,
       so a lost channel that is sent commits more often than ``B`` windows
       stays in tracking.
     - low
     - The bounds assume no commit after the loss starts, and every commit
       clears the runs.
     - ``test-top`` ``interrupted_runs``, ``unit-loops`` commit scenarios
   * - 62
     - The interface's commit row and the acquisition text still described
       the old single-window loss and the false-lock run alone.
     - low
     - Both now name the floor and loss runs.
     - ``unit-apb-regs`` ``LOCK_WINDOW`` and ``REF_FLOOR`` read-back
   * - 63
     - A locked channel at 10 dB whose ``c_ref`` has a heavy lower tail
       (noncoherent GMSK, 0.1 % of windows below 144 per symbol; coherent
       2RC, about 3 % of windows bad).
     - none
     - None needed where ``B = 2`` is set. Coherent 2RC with ``B = 2``
       fell from 106 false losses in 3,491 windows at 10 dB to 4 in 4,860.
       Noncoherent GMSK keeps ``B = 1`` with one false loss in 5,356
       windows.
     - ``test-top`` ``ber_2rc_h14``, ``unit-loops`` ``loss_run``
   * - 64
     - A carrier step after the schedule in tracking, and a slipping carrier
       in state 3.
     - medium
     - A loss that makes every window bad comes at the ``B``-th, to state
       0 when ``c_ref`` is below the frequency threshold. In 2RC some
       windows after a step stay good, so the loss can come later, and in
       noncoherent 2RC a run of two missed 2 of 39 steps, so that build
       keeps ``B = 1``. A carrier slipping by 3e-2 cycles per symbol or
       more can reach the 3RC floor (7 and 21 floor re-seeds in 1,440
       acquisition runs per build), and the re-seed keeps the word, the
       schedule and the phase loop, so it costs a timing pull-in only.
     - ``test-top`` ``frequency_step``, ``unit-loops`` ``loss_run``,
       ``make signal-lock-rules`` (outside the per-landing run)
   * - 65
     - A commit or a soft reset in the middle of a floor run or a loss run.
     - none
     - None needed. Both clear ``f`` and ``b``, and a soft reset starts a
       context.
     - ``test-top`` ``interrupted_runs``, ``unit-loops`` ``floor_run`` and
       ``loss_run``
   * - 66
     - The S-curve probe during a floor run or a loss run.
     - none
     - None needed. The probe's commit clears the runs and the monitor is
       frozen while it runs.
     - ``test-top`` ``interrupted_runs``, ``unit-loops`` probe scenarios
