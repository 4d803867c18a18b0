Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and worked concrete cases through it. A second reading of the plan added
cases 12 to 14. Each row gives the failing case, its severity, the fix now in
the specification, and the test or run that covers it. The status of each
covering test in the current tree is listed in the README.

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
     - ``unit-loops`` (bit-exact errors), ``test-top`` (bit-exact loops)
   * - 3
     - The noncoherent TED at depth one needs the phase reference of a start
       state that the next ACS has overwritten.
     - medium
     - Each ending state also keeps the reference of its surviving branch's
       start state.
     - ``unit-viterbi`` and ``unit-loops`` in the noncoherent build,
       ``test-top`` noncoherent runs bit-exact against the bit-true model
   * - 4
     - In the coherent build a locked phase loop hides the FDD's drift and the
       phase slips within about 4,000 symbols.
     - high
     - The FDD acquires first and is held once frequency lock is declared.
       The noncoherent build keeps the FDD tracking.
     - ``unit-loops`` (frequency loop held in lock states 1 and 2),
       ``unit-signal`` acquisition from a quarter-symbol-rate offset, which
       misses its target and is a listed known issue
   * - 5
     - A channel enabled in the reset-value mode reads never-written filter
       line, metric and survivor memory, and random metrics break the modulo
       compare.
     - high
     - Per-channel context starts from the job number, every unit substitutes
       initial values for unwritten context, and decisions start at symbol 0
       (job 36).
     - ``test-top`` from random initial state with enable in the first cycle
       after reset; unit tests of the filter bank and Viterbi engine with
       random memory contents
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
     - ``unit-apb-regs`` refusal reason codes
   * - 8
     - A probe at the 3RC TED's false crossing triggers a re-seed and moves
       the operating point, and a short window re-seeds again inside its own
       loop delay.
     - medium
     - The probe freezes the monitor. The monitor ignores errors for the loop
       delay and the window has a minimum.
     - ``unit-loops`` probe freeze and minimum window, ``test-top``
       ``probe_false_crossing`` on the 3RC profile
   * - 9
     - One 64-bit bank per store delivers 256 bits a slot against thousands of
       bits a job needs.
     - high
     - Every store has a banking and width that fits 256 bits per bank per
       slot, and there are four profiles.
     - ``test-top`` ``full_load`` with twelve channels at 10 Msym/s; unit
       synthesis with memory mapping (``make synth-unit``)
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
