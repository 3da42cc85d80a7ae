Design review
=============

The architecture plan was reviewed before design work by working concrete cases
through it by hand: operations meeting on the same state, full queues, errors
and resets in mid-operation, and the timing and area budgets. Rows DR-1 to
DR-13 come from the review of the first plan, and rows SR-1 to SR-3 from a
second review of the fixed plan. Every fix is part of the interface
specification. A row whose test needs a unit that is not built yet says so.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - DR-1
     - A key held at the input by result backpressure waits while two whole
       commands on the rule it hits run, and then returns the action of the
       second command, which is neither the table before nor after the command
       in flight at its acceptance.
     - Serious
     - A key takes its result credit at the handshake and occupies S1 in the
       next cycle, so no operation can come between its acceptance and its
       lookup.
     - t_backpressure_cmds
   * - DR-2
     - Two keys hit an idle policer back to back. The second reads the state
       before the first writes it back and is refilled for the whole idle time
       again, so a burst after idle passes green.
     - Serious
     - Every policer operation takes its time at one stage. An operation *d*
       slots behind another on the same policer is refilled by *d* times the
       rate from precomputed multiples.
     - unit_policer, t_policer_burst
   * - DR-3
     - The same-index policer loop (forward, refill add, clamp, compare and
       subtract, select) needs about 3.0 ns against a 1.74 ns clock.
     - Serious
     - Everything that does not depend on the forwarded token count is computed
       a stage earlier, leaving one add and a select in the loop stage.
     - ``make synth`` (the loop path has positive slack in the layout estimate
       and negative slack with an ideal clock before repair, listed as a known
       issue)
   * - DR-4
     - A relocation path that visits a bucket twice writes that bucket from a
       stale image, so one rule loses its only copy and another gains a copy
       the directory does not know.
     - Serious
     - The relocation search never visits a bucket twice, and every held
       bucket image is patched after each write to it.
     - Not yet written, needs the update engine (relocation). Planned as a
       directed test on a cycle of candidate buckets and the formal proof of
       make-before-break
   * - DR-5
     - Under full key load for more than 2\ :sup:`32` cycles a background
       refresh walker never runs, and an unhit policer wraps its elapsed time
       and colors a conforming frame red.
     - Serious
     - 64-bit timestamps, the elapsed time clamped before the multiply at the
       full-fill time, and no walker.
     - unit_policer (the timestamp is preset to skip the idle time, which is
       too long for a top-level test)
   * - DR-6
     - A modify action, or turning a pending copy valid, rewrites a slot hit by
       an upset with fresh parity, so the upset rule matches silently and the
       scrubber never reports it.
     - Serious
     - The engine checks the parity of every slot it changes, leaves a failing
       slot untouched and completes with PARITY. Untouched slots of a bucket
       are written back bit for bit.
     - t_parity_slot for the lookup and scrubber side. The modify and insert
       side is not yet written and needs the update engine (modify action,
       insert)
   * - DR-7
     - A CMD write in the first cycle after reset completes at once while the
       queue pointers are still in reset, so the command is lost without
       PSLVERR. PREADY also accepts transfers while ``rst_ni`` is low.
     - Serious
     - PREADY is low while ``rst_ni`` or the synchronized reset is asserted.
     - t_reset
   * - DR-8
     - A read-and-clear returns 2\ :sup:`64`-1 without a flag and clears the
       flag, and a counter at 2\ :sup:`64`-2 cannot be set up for the test.
     - Minor
     - The completion head carries both saturation flags and the parity flag.
       A raw counter write presets a counter and its flags.
     - t_counter_saturation, unit_counter
   * - DR-9
     - A key matches clean rule 10 and corrupted rule 50, and the parity status
       names rule 10's slot. Several errors in one cycle leave no sign of the
       others.
     - Minor
     - The merge forwards the failing slot's address, a fixed priority picks
       the one recorded, and MORE records further errors.
     - t_parity_two
   * - DR-10
     - A raw read of a whole bucket (1,280 bits) fits neither the command nor
       the completion queue.
     - Minor
     - Raw access moves one 128-bit word of one slot or TCAM entry.
     - t_parity_slot (read-back of every word of a reported slot)
   * - DR-11
     - Action and counter parity errors cannot be injected, so their handling
       cannot be tested.
     - Minor
     - Parity-flip bits on action writes and raw counter writes.
     - t_parity_action for action words, t_counter_parity for counter words
   * - DR-12
     - The copy links need 8,320 words, one word over four macros.
     - Minor
     - The 128 TCAM links are flops.
     - ``make synth`` macro list, needs the update engine (copy links)
   * - DR-13
     - The command queue RAM can meet a push, a pop and initialization in one
       cycle.
     - Minor
     - A push beats the pop, which retries in the next cycle. The queue RAM is
       not initialized, because its pointers are reset.
     - t_apb (back-to-back pushes while the engine pops)
   * - SR-1
     - A parity error met in the middle of a modify action or of turning an
       insert's copies valid leaves the rule half updated or half installed.
     - Serious
     - Modify action skips the failing copy, updates all others and completes
       with PARITY. The insert clears all its copies, releases its directory
       entry and range checkers, and completes with PARITY.
     - Not yet written, needs the update engine (insert, modify action)
   * - SR-2
     - The port prefix copies of one rule overflow their bucket pair in every
       partition and then use up the TCAM, so the insert fails although a
       range checker would have made it fit.
     - Minor
     - The larger port range moves to a shared range checker and the partitions
       are tried again before the TCAM.
     - Not yet written, needs the update engine (insert placement)
   * - SR-3
     - A key accepted in the cycle before a guard slot finds S1 taken by the
       operation and returns its result after L + 1 cycles.
     - Serious
     - ``key_ready_o`` drops one cycle before the guard slot, so every accepted
       key keeps latency L.
     - t_guard, t_latency
