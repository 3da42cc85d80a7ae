Design review
=============

The architecture plan was reviewed before design work by working concrete cases
through it by hand: operations meeting on the same state, full queues, errors
and resets in mid-operation, and the timing and area budgets. Rows DR-1 to
DR-13 come from the review of the first plan, rows SR-1 to SR-3 from a
second review of the fixed plan, rows PR-1 to PR-10 from a review of the
rule placement once the specification fixed it completely, and rows ER-1 to
ER-8 from a review of the error checks on directory entries and copy links, the
checks made before a delete or modify action writes, and the depth-first
relocation search. Row ER-9 was found later, when the walks over a copy list
were checked against that review's rules. Rows DR-14 to DR-22 come from a
review of the change that replaced parity with SECDED codes, scrubbing and
repair, rows DR-23 to DR-25 from a review of the MAC-key profile against
the built specification, and rows DR-26 to DR-29 from a review of the
user-defined fields against the built specification.

The rows before DR-14 were written for the parity of the first release. Where
they say parity, a parity error or bad parity, the block now has the
uncorrectable outcome of its ECC, with the same behaviour, and where they name
the PARITY status, the status is now ECC. A single flipped bit is now corrected
and never reaches those rows. Their covering tests keep their names and now
plant two flipped bits, which is the uncorrectable case. The widths and macro
counts of PR-10 are those of the first release, and the design guide (section
"Memories") gives the current ones.

Every fix is part of the interface specification. A row whose fault was left
open says why, and the fault is also listed in the known issues of the README.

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
     - ``make pnr-fa_policer`` (after routing every path of the unit, the
       loop included, meets setup at WC and BC, the worst with +295 ps)
   * - DR-4
     - A relocation path that visits a bucket twice writes that bucket from a
       stale image, so one rule loses its only copy and another gains a copy
       the directory does not know.
     - Serious
     - The relocation search never visits a bucket twice, and the slot placer
       reads each bucket again right before it writes it, so no write is built
       from a stale image.
     - t_place_four_moves (a path of four moves whose residents point back to
       buckets already on the path), t_place_churn, and the slot placer's
       make-before-break assertions and invariants in every test. ``make
       formal`` proves that a path names each bucket once, and proves without a
       bound that the move unit writes each bucket of a path once, from a read
       of it with no operation in between, and that every resident keeps a live
       copy in every cycle of a path of up to four moves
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
     - t_slot_uncorrectable for the lookup and scrubber side, t_place_modify_uncorrectable
       and t_place_insert_uncorrectable for the engine side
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
     - t_two_slots_uncorrectable
   * - DR-10
     - A raw read of a whole bucket (1,280 bits) fits neither the command nor
       the completion queue.
     - Minor
     - Raw access moves one 128-bit word of one slot or TCAM entry.
     - t_slot_uncorrectable (read-back of every word of a reported slot)
   * - DR-11
     - Action and counter parity errors cannot be injected, so their handling
       cannot be tested.
     - Minor
     - Parity-flip bits on action writes and raw counter writes.
     - t_action_uncorrectable for action words, t_counter_uncorrectable for counter words
   * - DR-12
     - The copy links need 8,320 words, one word over four macros.
     - Minor
     - The 128 TCAM links are flops.
     - ``make synth`` macro list (thirteen fakeram7_2048x39: one for the action
       table, eight for the directory and four for the copy links)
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
     - t_place_modify_uncorrectable, t_place_insert_uncorrectable. Every slot copy is checked
       before any copy turns valid, so an insert never ends half installed
   * - SR-2
     - The port prefix copies of one rule overflow their bucket pair in every
       partition and then use up the TCAM, so the insert fails although a
       range checker would have made it fit.
     - Minor
     - The larger port range moves to a shared range checker and the partitions
       are tried again before the TCAM.
     - t_place_v6_ports (IPv6 with 1024-65535 in both ports, a retry that
       shares a checker, and a retry skipped when no checker is free)
   * - SR-3
     - A key accepted in the cycle before a guard slot finds S1 taken by the
       operation and returns its result after L + 1 cycles.
     - Serious
     - ``key_ready_o`` drops one cycle before the guard slot, so every accepted
       key keeps latency L.
     - t_guard, t_latency
   * - PR-1
     - A copy passes the parity check after placement, takes an upset, and
       fails the check made just before it turns valid. Left pending while the
       other copies turn valid, it leaves an installed rule that some keys
       miss, with no error flag.
     - Serious
     - A failed second check rolls the insert back like the first: all copies
       are cleared, valid ones included, the checkers and the directory entry
       are released, and the insert completes with PARITY.
     - t_make_valid_uncorrectable, t_place_insert_uncorrectable (upset before the first
       check), model_selftest
   * - PR-2
     - An upset in the copy link RAM or the directory, which carry no parity,
       makes a delete follow a link into another rule's copy. The deleted rule
       keeps matching and the other rule loses a copy, with no report.
     - Serious
     - Directory entries and slot link words carry parity. Delete and modify
       action run a check pass over the copy list (link parity, and the rule
       number, kind and state of every copy) and write nothing when it fails,
       then a write pass. The error kind and address are given in the
       completion.
     - t_link_uncorrectable, t_link_mismatch, t_dir_uncorrectable, t_link_read
   * - PR-3
     - The descent of the relocation search could enter a bucket whose
       residents all point back to visited buckets, and then refuse a copy that
       another candidate's path would place.
     - Minor
     - The search descends only into a bucket where the next level has a
       candidate.
     - t_place_four_moves, t_place_churn, t_throughput (table loaded by
       INSERT, occupancy compared)
   * - PR-4
     - The text claimed that a key finds exactly one copy of a rule. Two copies
       whose gathered values differ only in bits that a hash folds together can
       share a bucket, and a partition with a repeated gather position makes
       copies that no key uses.
     - Minor
     - The text is corrected. Copies carry the same rule number and action, so
       the lookup result does not change. Repeated positions are not refused,
       and the specification says that they waste copies.
     - t_place_wildcards, t_place_random
   * - PR-5
     - With all checkers in use, a rule whose two port ranges tie on prefix
       count gets NO_RANGE because the source range cannot get a checker,
       although the destination range could share one.
     - Minor
     - On a tie, the destination range takes the checker when the source range
       cannot get one, in the first plan and in the one retry.
     - t_checker_tie
   * - PR-6
     - A delete, or the clean-up of a failed partition, clears a copy that an
       upset had hit, and the upset is never reported.
     - Minor
     - Both report it. A delete completes with PARITY, kind SLOT, and still
       removes the rule. A clean-up that meets a failing copy clears it and
       ends the insert with PARITY.
     - t_delete_slot_uncorrectable, t_cleanup_uncorrectable
   * - PR-7
     - A refused insert can leave relocations behind, so raw reads and the
       split of BANK_OCC between the two banks of a partition change.
     - Minor
     - The specification says that a refused insert leaves the rule list and
       every result as they were, and that relocations stay.
     - t_place_five_moves, t_place_random (occupancy compared with the model)
   * - PR-8
     - The specification did not say which half of an IPv6 pair gives the
       action index.
     - Minor
     - The even slot or even entry gives it, as the lookup is built.
     - t_ipv6, t_place_v6_moves
   * - PR-9
     - A 13-bit reference count wraps when all 8,192 rules share one checker,
       and the next release writes the checker off under live rules.
     - Minor
     - Counts are 14 bits, and a checker at the maximum count is not shared.
     - t_place_count_max
   * - PR-10
     - The directory's macro count was missing from the memory budget.
     - Minor
     - The directory is 8,192 words of 39 bits in four fakeram7_2048x39.
     - ``make synth`` macro list
   * - ER-1
     - A copy fails the second check after copies ahead of it were turned
       valid. The roll-back walk, which expects pending copies, stops at the
       first valid one, so a rule that is no longer installed keeps matching
       keys and cannot be deleted.
     - Serious
     - The roll-back after the second check accepts valid as well as pending
       copies. Both completing passes walk the list from its head, and copies
       turn valid in list order.
     - t_make_valid_uncorrectable, model_selftest (upset between the two checks)
   * - ER-2
     - A path is abandoned at a move after the far end was written. The
       resident of the next move is then valid in both its old and its new
       bucket, and only one of them is on its rule's list, so a later delete
       leaves a copy that keeps matching.
     - Serious
     - The bucket that the abandoned move would have entered is still written,
       with its own resident taken out, so every move written is whole. Room
       in the re-check is counted once that resident is out.
     - t_place_move_upset, t_upset_next_move_resident and
       t_upset_next_move_chain (the resident of the very next move turned bad),
       t_upset_next_move_full (the bucket it enters turned full),
       model_selftest (upsets after 0, 1 and 2 moves and a target bucket turned
       full)
   * - ER-3
     - A copy whose own link word failed is moved. The new address keeps a
       stale word with good parity, which hides the upset, and a later move
       of the copy patches another rule's list through it.
     - Serious
     - A failing moved link word is copied to the new address bit for bit,
       with its bad parity, and nothing else of the list is written.
     - t_move_bad_link, t_upset_move_own_link (upset swept over the move's
       read of the word)
   * - ER-4
     - A link whose next-valid bit is cleared by an upset, or that points back
       to one of the rule's own copies, passes the check pass. Delete then
       leaves copies installed behind the end of the list, or half deletes the
       rule.
     - Serious
     - The check pass also checks the list's form: the head has no previous
       copy, each copy names the one before it, and the list ends exactly at
       the directory's copy count.
     - t_link_mismatch (two list-form cases), model_selftest
   * - ER-5
     - The inserting rule's own directory entry takes an upset in the middle of
       the insert, and the rules for a failing entry contradict each other, so
       the outcome is not defined.
     - Minor
     - The insert stops with PARITY, kind DIRECTORY, and leaves the entry, its
       pending copies and its checker counts as they are. When the entry fails
       at a move of one of the insert's own copies, that move is made whole and
       the copy being placed is not written.
     - t_insert_dir_upset (upset while the next copy is placed),
       t_move_own_entry_upset (upset met when the head copy moves, the copy
       being placed left unwritten), model_selftest
   * - ER-6
     - With several errors in one command, "the first one met" and "the lowest
       failing slot" give different reports.
     - Minor
     - One precedence within a walk: the first LINK or MISMATCH of the
       command's own rule in list order, otherwise the SLOT error with the
       lowest address. After a failed check of an insert, the check's error
       stands unless the clean-up or roll-back walk stops at a LINK or
       MISMATCH. Errors in other rules' words met during relocation are not
       reported.
     - model_selftest, t_delete_slot_uncorrectable, t_upset_rollback_mismatch
       (roll-back that meets a second upset)
   * - ER-7
     - The retry's tie rule could be read as applying when the two ranges have
       different prefix counts.
     - Minor
     - The destination range takes the source range's place only on a tie.
     - t_checker_tie, model_selftest
   * - ER-8
     - It was not said whether modify action writes the good half of an IPv6
       pair whose other half fails.
     - Minor
     - Neither half is written.
     - t_modify_pair_uncorrectable, model_selftest (IPv6 halves, modify action and
       delete)
   * - ER-9
     - A rule's directory entry takes an upset after the command's first read
       of it. The next walk over the copy list takes ``head`` and ``copies``
       from the failing entry without a check, follows a wrong list, reports
       MISMATCH and, in an insert, clears the copies it can reach and frees the
       entry, which hides the upset.
     - Minor
     - Every walk checks the entry's parity when it reads it at its start. A
       walk that finds it failing does not start, nothing more is written, the
       entry, its checkers and the copies stay as they are, and the command
       completes with PARITY, kind DIRECTORY.
     - t_dir_upset_delete_walks, t_dir_upset_modify_walks,
       t_dir_upset_first_check, t_dir_upset_valid_walk,
       t_dir_upset_partition_cleanup, t_dir_upset_check_cleanup,
       t_dir_upset_rollback, model_selftest

   * - DR-14
     - After reset the engine has no command, so it takes a repair posted by a
       scrub read of a bucket that the initialization has not reached. About
       30% of random 312-bit words decode as corrected, so the repair writes
       re-encoded garbage back behind the initialization, and a phantom valid
       rule stays that no delete can reach.
     - Serious
     - Scrub reads, repair requests, repairs and the directory and link walk
       start only when the initialization has ended, with their pointers at 0.
     - t_ecc_init_random, t_ecc_reset_traffic
   * - DR-15
     - A stuck cell in a bucket that a hot flow hits makes every key post a
       repair. The fix queue never empties, the walk never runs, commands get
       half of the engine and each repair takes guard slots at full load.
     - Serious
     - The engine lists the addresses repaired in the current scrub pass. A
       repeat is recorded once as a hard error and dropped until the pass
       ends, and the engine's turns rotate among commands, repairs and walk
       steps.
     - t_ecc_stuck_bit
   * - DR-16
     - Correcting only the compare terms leaves state, kind, rule number and
       action index wrong, so a flipped state or rule bit drops the slot or
       gives another rule's action with the error flag clear. A 312-bit
       syndrome behind the macro's clock-to-output leaves no room for a
       compare in the same cycle.
     - Serious
     - The 32 slots are decoded in a stage of their own, every field is
       corrected, the corrected slots and their outcomes are registered and
       the compare follows in the next stage.
     - t_ecc_slot_fields, ``make synth`` and ``make synth-fa_lookup_front``
       (slack of the decode stage)
   * - DR-17
     - A raw-mode counter write stores 1,008 packets with the check bits of
       1,000, and a hit in the forwarding window takes 1,008 and writes 1,009
       with clean check bits. With two planted errors the hit sets no error
       flag and the write-back hides them.
     - Serious
     - A raw-mode counter write is decoded where it is written, and its
       decoded pair and outcome are forwarded. A raw read inside the window
       returns the stored bits.
     - t_ecc_counter_raw, unit-counter, counter_bmc
   * - DR-18
     - Latency, result FIFO depth and credit count taken from a guess of the
       stage count.
     - Minor
     - L is derived from the stage list of the specification (21), and the
       FIFO depth and the credit count are L + 4.
     - t_latency, t_ecc_latency, t_backpressure_cmds, flow_prove
   * - DR-19
     - A planted error in one word of a slot is cleaned by the next raw-mode
       write to another word of the slot, because the write rebuilds the
       bucket from a corrected image, so two errors cannot be planted in
       different words.
     - Minor
     - The engine's images keep each slot's stored bits and outcome. A
       raw-mode write carries every untouched bit as stored, and an
       uncorrectable untouched slot is always written back as stored.
     - t_ecc_two_words
   * - DR-20
     - The engine waits before a command while the completion queue is full,
       and the waiting command holds the turn, so repairs and the walk stop.
     - Minor
     - A command that cannot start passes its turn.
     - t_ecc_cpl_full
   * - DR-21
     - The counter word table dropped the sticky error flag.
     - Minor
     - The counter pair codes 131 data bits, the two saturation flags and the
       error flag included, within the three register file columns.
     - ``make synth`` macro list, t_ecc_counter_raw
   * - DR-22
     - An operation in the forwarding window of an operation that read an
       uncorrectable counter word reads the same stale word from the array and
       records the error again.
     - Minor
     - An operation whose data comes from forwarding ignores the outcome of the
       array word that it read.
     - t_ecc_counter_raw, unit-counter
   * - DR-23
     - A color-aware policer hit by a MAC rule takes its pre-color from the
       DSCP map at the key's DSCP field, which a MAC key ignores. Two MAC keys
       that differ only in that field get green and red, and a model that
       ignores the field cannot follow.
     - Serious
     - An eight-entry PCP-to-color map, written by WRITE_DSCP_COLOR with ARG0
       bit 16 set, indexed by the PCP of the built key and carried down the
       pipeline as the DSCP is for IP keys. MAC keys never read the DSCP map.
     - t_mac_pcp_color
   * - DR-24
     - With all four kind values in use, a key of the reserved profile 3 whose
       lane matches a MAC slot or TCAM entry could win, read its action word
       and record a corrected or uncorrectable event and a repair.
     - Minor
     - The kind rules give a profile-3 key no candidate in any slot or entry,
       so it reads no action word. It takes the IPv4 fail-safe action with the
       error flag and is counted in RSVD_COUNT with its own interrupt event.
     - t_mac_reserved_kinds, t_mac_reserved_counts
   * - DR-25
     - Widening the profile field in place changes old encodings: WRITE_DEFAULT
       ARG0 = 2 (the IPv4 fail-safe action) would read as the MAC default, and
       an IPv6 insert with ARG0 bit 31 set would read as profile 2.
     - Minor
     - The second profile bit goes into a free bit of each word (INSERT ARG0
       bit 30, WRITE_DEFAULT ARG0 bit 2, SETUP_PARTITION ARG0 bit 10, PART_CFG
       bit 2).
     - t_mac_defaults, t_mac_bad_arg, and the IPv4 and IPv6 tests unchanged
       (t_default, t_fields, t_ipv6)
   * - DR-26
     - An IPv6 rule with a 32-bit UDF value and mask needs 64 coded bits in its
       first half, which has 63 free (57 small-field bits and the unused second
       length), because that half already carries the ports, protocol and range
       bits. One mask bit would be dropped or stored outside the code, and a
       key that the linear search rejects would match.
     - Serious
     - The pair splits the UDF by chunk. The first half holds chunk 0 in its
       small-field bits and the second half chunk 1 in its port bits, and each
       half compares its own chunk and present bit.
     - t_udf_v6
   * - DR-27
     - The argument registers keep their values, so an insert written by
       software that knows only ARG0 to ARG14, after a UDF insert, takes the
       stale UDF words. A deny rule then requires a present chunk, and keys
       without those bytes fall through to a later permit.
     - Serious
     - A UDF-valid bit in INSERT ARG0 (bit 29). When it is 0 the UDF value and
       mask are taken as 0.
     - t_udf_args
   * - DR-28
     - The two new argument words widen each command queue entry past its two
       256-bit macros, and the next free offsets after ARG14 belong to the
       completion queue.
     - Minor
     - ARG15 and ARG16 sit at the free offsets 0x160 and 0x164, and the queue
       keeps them in a 16 by 64 flop array of its own behind the RAM wrapper.
     - t_apb, and the macro list of ``make synth``
   * - DR-29
     - Growing the TCAM entry's common fields in place moves the state and rule
       into other raw words, so a raw write sequence that ends with word 2 turns
       the entry valid early over stale fields, and the word field cannot name
       a fifth word.
     - Minor
     - Bits 463:0 keep their places and the UDF value and mask are appended
       above them. The word field widens to ARG0 bits 18:16, and words 5 to 7
       are refused with BAD_ARG.
     - t_udf_raw_tcam

The same review checked these cases and found them sound: a neighbour link or
directory entry failing during a move (since tested by t_upset_move_prev_link,
t_upset_move_next_link and t_upset_move_head_entry), a directory entry failing at the start
of a command, an IPv6 pair whose halves disagree, a rule with all its copies in
the TCAM, an upset between the two passes of a delete (reported, and every
result stays before or after the command, tested by t_upset_delete_passes and
t_upset_delete_link), the bound on delete and modify
walks, pending copies left behind a clean-up error (they never match), buckets
repeated across branches of the search (a path still names each bucket once),
and the bound of 680 alternate buckets looked at for one copy.

The review of the ECC change checked these cases and found them sound: a fix
against an insert, delete, relocation, modify action or raw write on the same
bucket or action word (fixes run only between commands and read the word
first, tested by t_ecc_fix_race), lookups on either side of a fix write, a
counter scrub against an insert's clear, a read-and-clear, hits and saturation
(one ordered stream), IPv6 halves decoded each on its own and written in one
bucket write (t_ecc_ipv6_half), the check-bit counts against the macro widths,
and a reset in mid-repair (one reset domain, and the init walker rewrites every
table array, tested by t_ecc_reset_traffic).

The review of the MAC-key profile checked these cases and found them sound: the
slot and directory widths, the insert argument words, the key port width, the
timing of the S1 overlay and the S4 compare, the latency of 21, one range
checker shared by an IP source port range and a MAC EtherType range
(t_mac_place_ranges), and relocation, TCAM spill, delete, modify action, ECC and
counting of MAC rules (t_mac_place_moves, t_mac_delete_modify, t_mac_ecc_fields,
t_mac_counters).

The review of the user-defined fields checked these cases and found them sound:
the IPv4 and MAC slot budgets, placement and SETUP_UDF at any time, also while
a partition gathers UDF positions (t_udf_setup, t_udf_place), absent chunks at
every boundary, with positions up to 126 in seven bits and a chunk present when
its position plus two is at most the byte count (t_udf_extract), the present
bit in the gather image, the slot compare and the TCAM, relocation, delete,
repair and the walks (t_udf_place, t_udf_upsets), the 380 gather positions in
nine bits, the S1 extraction, the S4 compare, the area, and profile 3
(t_udf_extract).
