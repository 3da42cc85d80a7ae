Futtsu-ACL top-level test plan
==============================

The top-level testbench drives ``fa_acl_top`` from a C++ harness on Verilator.
One binary, ``fa_tb``, holds every test. Each test starts from reset with all
flops and RAM bits drawn at random from its seed, waits for STATUS.INIT_BUSY to
clear, sets CTRL.ENABLE and then programs the block through the APB4 port, as
software would. Assertions in the RTL are compiled in, and a failing assertion
ends the test as a failure.

Running the tests
-----------------

From ``dv/`` you run the whole suite with ``make test``. It builds the
top-level testbench twice, once with Verilator and once with the second
simulator's Verilator-compatible front end, and then runs the reference model's
self-test, the counter and policer units' own testbenches at every size in
`Unit testbenches`_, the two runs of the RTL in `Four-state run`_, every test below on its
own seed on Verilator, and the tests
of ``SIM_CI_TESTS`` in ``dv/Makefile`` on the second simulator. These are the
reset tests (``t_reset``, ``t_place_reset``, ``t_ecc_init_random``,
``t_ecc_reset_traffic``, ``t_counters``, ``t_policer``, ``t_mac_reset`` and
``t_udf_reset``) and a set of the
others that together reach every line, branch and cover point that the Verilator
tests reach, so that each piece of logic that the tests reach also runs with its
assertions on in a second implementation of the language. Two cases are reached
only by the six slowest tests there (``t_throughput``, ``t_random``,
``t_place_churn`` and the three ACL fill tests), which are left out of the set:
a move of a copy that has both a predecessor and a successor in its rule's
list, and a search step that uses up a candidate whose alternate bucket offers
none while other candidates remain at its level. ``dv/coverage/sim_ci_set.py``
computes the set from the coverage data of a run and the second simulator's
times, adding the test with the fewest seconds per new point until none adds
one, and dropping any test whose points the others reach. Up to ``JOBS``
of these run at a time (the number of cores unless you set it). Each test
prints its progress and ends with a ``PASS`` or ``FAIL`` line, and the run ends
with the run time of each and the line ``N passed, M failed``, which counts
every one of these. The make target exits non-zero when any test fails, cannot
be built, crashes or times out (1,500 s per test). Logs are written to
``build/harness/logs``, with the suffix ``.second`` for the second simulator.

To run one test, or to repeat a failure with another seed, call the binary
directly::

   build/harness/fa_tb --test t_two_slots_uncorrectable --seed 109

The Verilator build carries line, branch and cover point counters, and each
test writes its counts to ``build/harness/coverage``. ``make coverage`` merges
them and checks the figures below. It reruns the tests only when no run of the
current build has been made. ``make sim`` runs every test, the six slow ones
included, on the second simulator.

``make gate`` runs ``t_smoke`` on the netlist of ``make synth`` with the ASAP7
cell models and the macro models, and the netlist testbench
``dv/gate/tb_gate_reset.sv`` in four states. That testbench starts the netlist
from unknown state, resets it and fails when ``key_ready_o``,
``result_valid_o``, ``apb_pready_o``, ``apb_pslverr_o`` or ``irq_o`` is unknown
in any cycle from the assertion of ``rst_ni`` on, or when ``apb_prdata_o`` is
unknown in reset. It then reads STATUS until INIT_BUSY clears and checks that
``key_ready_o`` is high once CTRL.ENABLE is set. Neither run is part of CI.

Coverage
--------

``make coverage`` fails unless all of the following hold:

* At least 90 % of the lines and 90 % of the branches of ``rtl/`` are hit,
  counted over the merged data of every Verilator test of the run.
* Every ``FA_COVER`` point of the RTL is hit at least once, summed over the
  instances of its module.
* Every test in the table below passed in the same run, so that the cover
  points that the table lists for it were exercised.

The ECC cover points below name each outcome of each word class and each repair
path. They are counted like every other cover point.

=================== ==================================================================
Word class or path  Cover points (module: points)
=================== ==================================================================
Rule slot           ``fa_lookup_front``: LookupSlotCorrectedC,
                    LookupSlotUncorrectableC, ScrubSlotCorrectedC,
                    ScrubSlotUncorrectableC, Ipv6EvenHalfCorrectedC,
                    Ipv6OddHalfCorrectedC, Ipv6HalfUncorrectableC.
                    ``fa_table_cmd``: CorrectedSlotRead, RawWriteKeepsCorrected,
                    EncodedWriteKeepsUncorrectable. ``fa_copy_walk``:
                    CorrectedSlotJudged, SlotFailed
Action word         ``fa_action_table``: LookupActionCorrectedC,
                    LookupActionUncorrectableC, ScrubActionCorrectedC,
                    ScrubActionUncorrectableC, SlotAndActionUncorrectableC
Counter pair        ``fa_counter``: CorrectedRecorded, UncorrectableRecorded,
                    ForwardFromRawWrite, ForwardedStatusIgnored, ScrubRepair.
                    ``fa_meter_cmd``: RawCounterWrite, CorrectedPairRead,
                    UncorrectableWordRead. ``fa_cmd_exec``: RawCntRead
Directory entry     ``fa_rule_dir``: SweepRepairsEntryC, SweepFindsBadEntryC,
                    PrependOverFixedEntryC, MoveOverBadEntryC. ``fa_rule_seq``:
                    CorrectedEntryUsed, DirectoryUncorrectable.
                    ``fa_table_cmd``: CorrectedDirRead
Copy link           ``fa_rule_dir``: SweepRepairsLinkC, SweepFindsBadLinkC,
                    SweepRepairsBothC, MoveOverFixedLinkC, MoveOverBadLinkC,
                    PatchFixedNeighbourC, SweepWrapsC. ``fa_copy_walk``:
                    CorrectedLinkFollowed, LinkFailed
Fix posts           ``fa_fix_queue``: BucketQueued, ActionQueued, BothQueued,
                    BanksMerged, ActionDuplicate, StaleAfterFix, PostDropped,
                    TwoPostsDropped
Fixes               ``fa_fix_seq``: BucketFixWritten, BucketFixClean,
                    BucketFixKeptUncorrectable, BucketFixTwoBanks,
                    ActionFixWritten, ActionFixClean
Hard errors         ``fa_fix_queue``: HardError, HardFiltered, HardTableFull,
                    HardTableCleared, TwoHardErrors
Turns               ``fa_op_port``: FixStarted, WalkGranted, CmdPassedFullCpl,
                    FixPassedOverByWalk, CmdAfterFix, KeptSlotWritten
Recording           ``fa_apb_regs``: UncSourceRecordedC and CorSourceRecordedC for
                    each source, UncMoreSetC, CorMoreSetC, UncEventsMeetC,
                    CorEventsMeetC, UncClearMeetsEventC, CorClearMeetsEventC,
                    HardErrorRecordedC, HardActionRecordedC, FixDropCountedC,
                    FixDropsMeetC
Scrubber            ``fa_scrubber``: ScrubWraps, CounterPointerWraps
=================== ==================================================================

Exclusions are kept in ``dv/coverage/exclusions.tsv``, one to a line with its
reason. A line exclusion names the code of the line, so it fails when that line
changes or is gone. The only exclusions are the simulation models of the
memory macros, which synthesis keeps as black boxes. The report is written to
``build/harness/coverage.txt`` and lists the lines and branches that were not
hit and the count of every cover point.

Stimulus
--------

The harness has four agents that act in every clock cycle:

* The APB4 driver runs setup and access phases, waits for PREADY and checks
  PSLVERR against the expectation of each access. Consecutive accesses from a
  test are back to back, with no idle cycle.
* The command helper writes only the ARG registers that changed, pushes CMD,
  reads STATUS.CPLQ_COUNT, and pops each completion from CPL_HEAD and CPL_DATA.
  Tags count up, so a lost or reordered completion is seen.
* The key driver offers keys at full rate, in bursts with random gaps, or as a
  Bernoulli arrival process with a queue. A key is held on ``key_i`` until it is
  accepted.
* The result monitor drives ``result_ready_i`` high, at random, or as long low
  windows (200 to 600 cycles) between short high windows.

Keys come from the reference model's key generator, from hits and one-bit
misses of chosen rules, or from values at the edges of fields and ranges. Rule
sets are loaded through raw slot, TCAM, range, partition, action and default
writes, as the model's software placement emits them, or through directed raw
writes where a test needs a slot at a known address.

Checking
--------

Every result is compared with the reference model, the error flag included. The model is advanced by
each command at its push, and the state after each command is kept as long as
a key may still need it. A result is accepted when it equals the model's lookup
over the state after command *k*, for some *k* from the number of completions
counted at or before the key's handshake to one more than the number counted
at the first STATUS read at or after the key's lookup cycle, and never beyond the
commands pushed before the handshake. This is the before-or-after rule of the
specification, narrowed by the completion counts that the harness observes.
Every completion is compared with the model's completion (opcode, tag, status,
flags and data).

Counters are checked in the same way. The model counts each hit when its result
is taken and runs a counter command at its push, so its value for a counter
command is exact only while no key is in flight. A test therefore takes all
results before it pushes READ_CNT, READ_CLEAR_CNT or RAW_CNT_WRITE and sends no
key until the completion is seen, and the harness fails the test when this rule
is broken. A counter command pushed while keys flow is marked unordered. Its
opcode, tag and status are still compared, and the test checks its counts
itself by conservation. Hits on one rule are counted in key order, so the
packet count *k* returned by a read covers the next *k* hits on the rule, and
its byte count must equal the sum of their frame lengths. Over a run, the
read-and-clears and a last read-and-clear taken after all results must return
every hit exactly once. That last read-and-clear also brings the model's copy of
the pair back to zero. After an unordered RAW_CNT_WRITE the run starts at an
unknown hit after the previous read, and the reads that follow must fit the
written values plus one run of hits.

Policer colors are compared exactly. The harness keeps its own copy of the
1,024 policers and the DSCP map and meters each key on it, in acceptance order,
with the model's RFC 2698 arithmetic when the key's result is taken. The time of
a key is its handshake cycle. The specification adds a fixed offset, which
cancels because only differences of times are visible. The policer that a key
meets comes from the model state chosen by the window above, and a
WRITE_POLICER or WRITE_DSCP_COLOR counts as seen by the key when its index is
below that state. Once a key has seen such a command, every later key sees it
too, because keys and operations share one S1 order. The harness cannot tell
which side of a policer write a key took when both sides give the same color,
so a test that meters keys on a policer takes every result before it writes
that policer. A write fills both buckets, so the exact time of the write does not
change any color. A reset starts the copy again with every policer at zero.

The token counts of READ_POLICER are not compared by the harness, because the
time of the operation is not visible. ``t_policer_read`` checks them itself.

The harness also checks, in every test:

* no result appears without an outstanding key, and none is missing at the end,
* at most 25 keys are outstanding,
* no result comes earlier than 21 cycles after its handshake,
* a cycle watchdog ends a hung test as a failure.

ECC is checked against the model at the points where a test compares the
registers. The model decodes every word with the check matrices of the
specification and gives the outcome of each lookup, scrub read, walk step and
counter operation, the fix posts and their fixes, the hard errors and the
dropped posts. The harness then reads ECC_STATUS, UNC_COUNT, COR_COUNT,
HARD_COUNT and FIX_DROPS and compares them with the model, and UNC_ADDR,
COR_ADDR and HARD_ADDR while their class is recorded. Keys at full rate that
meet a corrected word are counted until its fix lands, and that number is not
fixed by the model, so a test that sends them checks COR_COUNT against a range
from the model instead. A test that waits for scrub passes or walk steps reads
SCRUB_STATUS or WALK_STATUS and fails when they stop advancing. Repairs are
checked by raw reads, which return the stored bits and the outcome of the word,
and where a test must see the stored word without a read operation, through a
backdoor on the memory macro models. Errors are planted by raw-mode writes,
which the model follows, and a stuck bit is planted again through the backdoor
after every write of its cell.

A failure is printed with the test, seed and cycle, the key and its acceptance
cycle, the expected result with its window of model states, and the result seen.

Tests
-----

A test that plants an error flips two stored bits of one word, which makes the
word uncorrectable and gives the behaviour of release 1.0's parity errors. A
raw-mode write flips check bits, or data bits that the rule's match ignores,
and an upset through a macro backdoor flips the bit named and the next bit that
the code covers. Each such test has a variant with the suffix ``_corrected``
and a seed of its own, which flips one bit and expects the block to behave as
if the word were clean. The relocation tests ``t_move_entry_unc_links``,
``t_move_stale_neighbour``, ``t_move_stale_own_list`` and ``t_move_link_sweep``
have no such variant. A corrected moved link or entry is covered by
``t_move_link_corrected`` and ``t_move_entry_corrected``, and a corrected
neighbour by ``t_upset_move_prev_link_corrected`` and
``t_upset_move_next_link_corrected``.

.. list-table::
   :header-rows: 1
   :widths: 14 5 40 30 11

   * - Test
     - Seed
     - What it shows
     - Cover points
     - Covers
   * - t_smoke
     - 101
     - Three raw-written rules, defaults and actions give the expected results under random gaps and backpressure.
     - Hit in bank 0 and bank 1, miss, random ready
     - End-to-end lookup
   * - t_fields
     - 102
     - Each key field is matched by its own rule kind: address prefixes, port ranges, protocol, DSCP, TCP flags, VLAN, ingress port, fragment bits and frame length.
     - Every field rule hit and missed by one bit, replicated copies, TCAM spill, frame length checker
     - Key builder, slot compare
   * - t_ipv6
     - 103
     - IPv6 rules placed as slot pairs and TCAM pairs match only as a whole. A pair whose second half is pending never matches, and keys sent while it is completed see either state.
     - Pair hit, half miss, pending second half, second half turned valid under traffic
     - IPv6 profile, requirements corner case
   * - t_tcam_priority
     - 104
     - The lowest rule number wins across slots and the TCAM. Equal numbers prefer the slot, then the lower TCAM entry. Pending entries and mismatched IPv6 pairs never match.
     - TCAM beats slot, slot beats TCAM, equal rule numbers, pending entry, IPv6 TCAM pair, mismatched pair
     - Merge
   * - t_default
     - 105
     - Misses take the default action of their profile, including defaults rewritten while keys flow.
     - Both profiles, defaults rewritten under load, IPv6 keys with only IPv4 partitions
     - Default actions
   * - t_ranges
     - 106
     - Range checkers are inclusive at both bounds for source port, destination port and frame length. Placed port ranges 0-65535 and 1-65534 give the linear search result.
     - 0-65535, 1-65534, single values, inverted bounds, field off, two checkers in one rule, placed ranges over the prefix limit
     - Range checkers, requirements corner case
   * - t_backpressure_cmds
     - 107
     - Keys held by long result backpressure see the action table as it was at their lookup, while WRITE_ACTION commands rewrite the actions they hit.
     - Results held 200 to 600 cycles while action writes complete
     - DR-1
   * - t_slot_uncorrectable
     - 108
     - A matched slot with two flipped bits, an uncorrectable word, gives the fail-safe action with the error flag. ECC_STATUS, UNC_ADDR, UNC_COUNT and IRQ_STATUS follow, and every word of the reported slot reads back with its uncorrectable flag.
     - First event, repeated events (MORE), W1C clear, raw read of words 0 to 3, repair
     - DR-6 (lookup side), DR-10
   * - t_slot_corrected
     - 901
     - One flipped bit in the matched slot is corrected: the result is the linear search with the error flag clear, one corrected event is recorded with the slot address, and the fix rewrites the slot, so later hits record nothing and raw reads are clean.
     - Corrected event, COR_ADDR and COR_COUNT, IRQ_STATUS.CORRECTED, repair by the fix queue, W1C clear
     - ECC outcomes (corrected)
   * - t_two_slots_uncorrectable
     - 109
     - A slot with two flipped bits that does not win is still reported. With two such slots the lowest address is recorded and MORE is set.
     - Losing slot only, two failing slots
     - DR-9
   * - t_two_slots_corrected
     - 902
     - As ``t_two_slots_uncorrectable`` with one flipped bit in each slot. The winner's result is unchanged, the corrected event names the losing slot, and with both slots corrected the lowest address is recorded with COR_MORE. Only that slot is posted, and its bucket was already repaired in this scrub pass, so the post is recorded as one hard error and both slots read back corrected.
     - Corrected losing slot, two corrected slots, hard error on a second post of one bucket
     - ECC outcomes (corrected)
   * - t_action_uncorrectable
     - 110
     - An action word with two flipped check bits gives the fail-safe action and reports source action with the action index.
     - Action error, action and slot error in one lookup, READ_ACTION uncorrectable flag, rewrite
     - DR-11
   * - t_action_corrected
     - 903
     - An action word with one flipped check bit gives the rule's own action with the error flag clear, records a corrected event of source action and is repaired. A corrected slot and a corrected action word in one lookup record the slot with COR_MORE.
     - Corrected action word, READ_ACTION corrected flag, slot and action in one lookup
     - ECC outcomes (corrected)
   * - t_latency
     - 111
     - Every result appears exactly 21 cycles after its handshake while result_ready_i is high, and never earlier.
     - Gaps, full-rate bursts, 50 % load, commands, random ready
     - Latency target
   * - t_throughput
     - 112
     - An ACL set of 8,192 rules, in which every third rule is replaced by a MAC rule on an exact destination with its number and action, is planned as in `Table fill`_, which gives the MAC rules a partition of their own, and inserted in list order until 70 % of the slots are in use. Every fifth rule, of either kind, has a UDF on chunk 0, chunk 1 or both, exact or on a bit mask, over chunks of both anchors that are set up before the load. Every third key is a MAC key, most of them hits of the MAC rules, and the others are the generator's IPv4 and IPv6 keys. Every key carries random window bytes, window count and L4 offset, and hits of UDF rules carry the rule's chunks. Over 100,000 keys each: one key per cycle without commands, only guard slots lost (at most one in 64) under a stream of inserts, deletes, modify actions and read-and-clears of all three profiles that holds the table near 70 %, and no waiting key at 57 % load under the same stream. Each phase must have MAC inserts, deletes and modify actions, and inserts, deletes and modify actions of UDF rules. Then one hundred inserts of waiting rules are timed at 57 % load and one hundred at full load, one insert in flight at a time, while untimed deletes hold the table near 70 %. The time runs from the cycle of the push to the cycle before ``irq_o`` rises with IRQ_ENABLE.CPL set. No key waits at 57 % here either. Every result comes exactly 21 cycles after its key.
     - Full load, full load with updates, 57 % load with updates, keys, rules in the banks and commands of all three profiles, UDF rules and key windows, inserts that relocate, read-and-clear while keys flow, timed inserts at 57 % and full load
     - Throughput and latency targets with updates, insert time
   * - t_guard
     - 113
     - A key accepted just before a guard slot keeps latency 21, lost cycles are never adjacent, and GUARD_COUNT counts them.
     - Guard slot taken, GUARD_COUNT
     - Guard slot
   * - t_reset
     - 114
     - A reset in mid-traffic drops every key and command, and the outputs stay quiet while in reset. Accesses in the first three cycles after the release complete correctly, STATUS shows INIT_BUSY, and a push in the first cycle completes.
     - Reset with keys, backpressure and commands, accesses in cycles 0, 1 and 2 after the release, CMD push in cycle 0
     - DR-7, reset requirements
   * - t_apb
     - 115
     - Reset values and access types of the register map, PSLVERR cases, the interrupt, full queues and overflow, back-to-back pushes while the engine pops, and configuration and occupancy readback. ARG15 and ARG16 sit at 0x160 and 0x164 and take byte strobes without touching ARG14, UDF_CFG reads 0 after reset and the configuration of each SETUP_UDF after it, and 0x168, 0x16C and 0x188 are unmapped. The offsets, opcode and field masks of the register header equal those of the register map.
     - RO write, unmapped access, PSTRB, RANGE_LIMIT bounds, both queues full, push on a full queue, W1C, irq_o
     - DR-13, DR-28, register map
   * - t_random
     - 116
     - ACL, firewall and IP-chain sets from the generator, partitioned by sequential forward selection and placed by software, give the linear search result for random and targeted keys. After the keys the counters of about 40 rules are read back.
     - Three styles, hits and near misses, random gaps, random ready, command stream, counter read-back
     - Verification requirements
   * - t_scrub
     - 117
     - The scrubber finds a slot with two flipped bits that no key hits, and an uncorrectable empty slot, with source scrub.
     - Scrub event, bad empty slot, MORE, SCRUB_EN cleared
     - Scrubber
   * - t_scrub_corrected
     - 904
     - The scrubber finds a slot with one flipped bit that no key hits and an empty slot likewise. Each is recorded once as a corrected event of source scrub and repaired before the next pass.
     - Corrected scrub events, repair, idle pass of 256 cycles, SCRUB_EN cleared
     - Scrubber, repair
   * - t_counters
     - 118
     - Hits on 62 rules over the whole number range, two of them in the TCAM, are counted in packets and frame bytes under random gaps and backpressure. Misses and error results count nothing, and READ_CNT after READ_CLEAR_CNT returns zero. All read-and-clears together return every hit once, and a reset with keys in flight leaves every pair at zero.
     - Unhit rules, rules 1 and 8191, IPv4 and IPv6 TCAM hits, default result, action and slot errors, frame lengths 0 and 16383, random ready, long stalls, back-to-back commands on one pair, unused argument bits, reset
     - Counter unit
   * - t_counter_race
     - 119
     - Read-and-clears, reads and raw writes of one rule run while a full-rate key stream hits it and two rules whose numbers differ from it in bit 0 and bit 12. Each read returns the next run of hits, or the written values plus a run of hits after a raw write, and no hit is lost or counted twice.
     - Reads and writes sharing cycles with hits, full rate, gaps with random ready, neighbouring rule numbers
     - Counter forwarding, requirements corner case
   * - t_counter_saturation
     - 120
     - Preset counts carry across bits 31, 32 and 63 and saturate at 2\ :sup:`64`-1 with their flags and COUNTER_SAT. A 9,000-byte hit on a pair at 2\ :sup:`64`-2 is moved across a read-and-clear from before the push to after the completion. The read either returns 2\ :sup:`64`-1 with both flags and COUNTER_SAT is set, or it returns 2\ :sup:`64`-2 with no flags and the hit counts from zero.
     - Carries, each count saturating alone, saturated pair hit again, flags preset on small counts, zero-length hit at 2\ :sup:`64`-1, hit before, in and after the read
     - DR-8, requirements corner case
   * - t_counter_uncorrectable
     - 121
     - A counter pair written in raw mode with two flipped check bits is found by the next read or hit. The completion carries the uncorrectable flag until a clear, ECC_STATUS records source counter with the rule number, and counting goes on from the stored value. A counter event close to a lookup event makes two events.
     - Read first, hit first, upset with saturation flags, second event sets MORE, encoded rewrite, counter and lookup events 0 to 23 keys apart
     - DR-11 (counter side)
   * - t_counter_corrected
     - 905
     - As ``t_counter_uncorrectable`` with one flipped check bit in each planted pair and slot. Every read returns the corrected counts with no uncorrectable flag, each upset is recorded once as a corrected event, and counting goes on from the corrected value. The slot upset again after its repair is refused a second repair in the same scrub pass, which HARD_COUNT records as the model does.
     - Read first, hit first, saturation flags, MORE, corrected counter and lookup events 0 to 23 keys apart
     - Counter ECC (corrected)
   * - t_policer
     - 122
     - Eight policers programmed in both modes with rates from 1/256 of a byte to the largest value per cycle, and bursts from 1 byte to 2\ :sup:`24`-1, color 12,000 keys at full rate, in gaps and at 40 % load, under random ready and long stalls. Misses are metered by a policer never written, which colors every frame red except those of length 0. WRITE_POLICER with PIR below CIR, CBS or PBS of 0, CIR of 0 and a burst that cannot fill within the elapsed clamp completes with BAD_ARG and leaves the policer as it was. After a reset every policer reads and meters as cleared.
     - Every color and none, both modes, rates at the clamp boundary accepted and refused, modes swapped between rounds, random DSCP map, reset
     - Policer unit, policer commands
   * - t_policer_burst
     - 123
     - After 10,000 idle cycles two back-to-back 1,500-byte frames on a policer with CBS = PBS = 1,500 give green then red, and with PBS = 3,000 green then yellow, in both modes. A 1,500-byte frame followed 1 to 8 cycles later by a 1,000-byte frame gives the color that the test computes from the refill of those cycles. Streams with keys 1 to 8 cycles apart on one policer are checked against the model.
     - Burst after idle, distances 1 to 8, all three colors on near keys, both modes
     - DR-2
   * - t_policer_read
     - 124
     - READ_POLICER returns zero for a policer never written and exactly CBS and PBS for full buckets, also after a long idle time. After keys drained part of the buckets, each read lies between the harness's state refreshed to the push and to the completion, and no read is below the one before. Keys after the reads are metered as if no read had happened.
     - Unwritten policer, full buckets, partly drained buckets in both modes, repeated reads with idle gaps
     - READ_POLICER
   * - t_dscp_color
     - 125
     - With ample tokens a color-aware policer gives the pre-color of the key's DSCP entry (green, yellow, red, and green for 0 or an unwritten entry), and a color-blind policer gives green. With few tokens a green pre-color falls to yellow and red and a yellow one to red. Rewritten entries apply to the keys behind them, also while keys flow.
     - Each pre-color, entry 0, unwritten entry, blind policer, map writes under traffic
     - DSCP map, color-aware metering
   * - t_mac_match
     - 1401
     - MAC rules in three MAC partitions (destination, source, and EtherType with VLAN positions) and in the TCAM give the linear search's result for every key at full rate, and again in gaps with random ready. Ten /48 destinations that share their gathered bits fill one bucket pair, even and odd slots, and the last two spill to the TCAM. Keys cover both sides of every prefix bound at lengths 0, 1, 24, 47 and 48 on both addresses, both sides of each EtherType and frame length bound, each PCP and ingress port bit and the VLAN. IPv4 rules of higher priority on the same lane bits, an IPv4 catch-all on an ingress port and an IPv6 catch-all on a VLAN, both in the TCAM, never match a MAC key, and the MAC keys' copies as IPv4 and IPv6 keys never match a MAC rule.
     - Winners in even slots, odd slots and the TCAM, EtherType exact, by prefixes and on checkers, PCP masks 0 to 7, VLAN any and exact, ingress port masks, frame length checker, random bits in every field that a MAC key ignores
     - MAC key profile, slot and TCAM kind rules
   * - t_mac_counters
     - 1402
     - Read-and-clears of a MAC rule in the banks and of one in the TCAM run while full-rate keys hit them, their neighbours in counter index (rule number bits 0 and 12) and an IPv4 rule. Each read returns the next run of hits with exactly their frame bytes, together they return every hit once, and the neighbours' pairs equal the model.
     - Read-and-clears inside the hit stream, frame lengths 0 and 16,383, TCAM hits, gaps with random ready
     - Counters of MAC hits, counter forwarding
   * - t_mac_place_ranges
     - 1403
     - With keys at full rate, an EtherType range is expanded into its prefixes, one copy each, and moves to a checker when its prefix count is above RANGE_LIMIT or when it is 1-65534. One checker is shared by an IPv4 source port range, an equal EtherType range and an equal IPv6 source port range, and RAW_RANGE_READ shows the count go 3, 2, 1, 0 with the IP rules deleted first, then 2, 1, 0 with the MAC rule inserted and deleted first. Checker reads, occupancy and directory entries follow the model after each step.
     - Three and six EtherType prefixes, limit 4, checker shared across three profiles, release in either order
     - Range expansion and checkers for MAC rules
   * - t_mac_place_wildcards
     - 1404
     - On partitions that gather destination bits with the two low EtherType bits, and source bits with the three PCP bits, wildcard counts 0, 1 and 2 give 1, 2 and 4 copies, a count of 3 sends the rule to the other partition or the TCAM, and the partition with fewer copies, then the lower occupancy, takes the rule. Every copy, directory entry and link is read back.
     - Wildcards on destination, EtherType and PCP positions, partition order, TCAM
     - Copies and partition choice for MAC rules
   * - t_mac_place_moves
     - 1405
     - A chain of MAC residents built by real inserts needs exactly four moves, made while keys hit every rule at full rate. A rule whose bucket pair is full of residents that lead back to it spills to the TCAM. With the TCAM then filled by MAC rules that no partition takes, an insert that needs a checker completes with TABLE_FULL, gives the checker back, and leaves every raw read the same.
     - Four moves of MAC residents, spill, TABLE_FULL with the table unchanged
     - Relocation, TCAM spill and table full for MAC rules
   * - t_mac_delete_modify
     - 1406
     - Modify action and delete of MAC rules with several bank copies, with copies in two partitions and in the TCAM, while keys hit them at full rate. Raw reads of the directory entries, slots, TCAM entries and links follow the model, the former copies read empty, and a second delete or modify action finds no rule. A MAC copy rewritten as kind 0 and an IPv4 copy rewritten as kind 3 make delete and modify action complete with ECC of kind MISMATCH.
     - Delete and modify action of MAC rules, reinsert, kind check of a MAC rule
     - Delete and modify action
   * - t_mac_bad_arg
     - 1407
     - Every BAD_ARG case of a MAC insert (a prefix length above 48 on either address, an EtherType low bound above the high bound, any protocol 0, a destination port range other than 0-65535, a TCP flag or fragment mask other than 0) and profile 3 in INSERT, SETUP_PARTITION and WRITE_DEFAULT complete with BAD_ARG and change no raw read, occupancy, partition register or default action. A profile change of an occupied partition gets PART_NOT_EMPTY. IPv4 and IPv6 inserts with the same argument bits are still accepted, and a MAC insert with bits set in the ignored PCP bits and in the protocol, TCP flag and fragment values is accepted.
     - Each refused argument, profile 3 in three commands, IPv6 insert with ARG0 bit 30 clear
     - Argument checks, DR-25
   * - t_mac_mixed
     - 1408
     - A pool of IPv4, IPv6 and MAC rules, half of it installed, takes a random stream of inserts, deletes and modify actions of every profile while 30,000 keys of all three profiles run at full rate and 20,000 more in bursts with random ready. Every result lies in the before-or-after window of the command in flight, every profile has inserts, deletes, modify actions and hits, and the occupancy and a sample of the rules equal the model at the end.
     - Commands of every profile under full load, IPv6 and MAC partitions side by side, shared checkers
     - Requirements invariant while commands run
   * - t_place_ranges
     - 301
     - With keys at full rate, 0-65535 is placed as one prefix without a checker and 1-65534 takes a checker. Equal ranges share a checker and its count. Sixteen distinct ranges fill the checkers, a seventeenth gets NO_RANGE, and a rule that needs two new checkers with one free gets NO_RANGE and gives the first back. Raw checker reads, occupancy and directory entries follow the model after each step.
     - 0-65535, 1-65534, shared source and length checkers, NO_RANGE with the table full, NO_RANGE after taking one checker, release by delete
     - Range expansion and checkers, requirements corner case
   * - t_place_range_limit
     - 302
     - RANGE_LIMIT 1, 8 and 16 decide which port ranges move to checkers, the larger range first and the source range on a tie. Sixteen combinations that overflow their bucket pair in one partition are placed as 25 copies in a partition that gathers port bits.
     - Limits 1, 8 and 16, products 1 to 36, tie, refused limits 0 and 17, next partition after a full bucket pair
     - RANGE_LIMIT, range expansion
   * - t_place_wildcards
     - 303
     - Wildcard counts 0, 1 and 2 on a partition's positions give 1, 2 and 4 copies, a count of 3 sends the rule to the next partition or the TCAM, and the partition with the fewest copies, then the least occupancy, is taken. Address, source port and IPv6 positions are used.
     - Counts 0 to 3 in IPv4 and IPv6, two port prefixes of different wildcard counts, partition order, TCAM entry and pair
     - Copies and partition choice
   * - t_place_v6_ports
     - 304
     - The six prefixes of an IPv6 rule's source port range 1024-65535 overflow their bucket pair in both IPv6 partitions, so the range moves to a checker and the partitions are tried again. With no checker free the retry is skipped and the rule takes five TCAM pairs.
     - Retry with a new checker, retry sharing a checker, retry skipped
     - Checker retry
   * - t_place_four_moves
     - 305
     - A chain built by real inserts needs exactly four moves, made while keys hit every rule at full rate. Each bucket on the path holds residents whose alternate bucket is already on the path, in slots below the resident that leads on, so a search that revisits a bucket takes another path.
     - Four moves, residents pointing back to visited buckets, directory heads after moves
     - Relocation, requirements corner case
   * - t_place_five_moves
     - 306
     - The same chain with a full last bucket would need a fifth move, so the rule spills to the TCAM. With the TCAM then filled, the same insert completes with TABLE_FULL, releases its checker and changes no result.
     - Move bound, spill to the TCAM, TABLE_FULL with keys on every rule
     - Relocation bound, requirements corner case
   * - t_place_backtrack
     - 317
     - Below a0 and b0 two branches are built from the fixed hash functions. The first resident of a0 leads through b1 and a3 to a bucket whose residents all lead back to a3, and the second through b2, a5 and b6 to an empty bucket. Every bucket has a resident to move at the next level, so a search that commits to one descent per level fails. The depth-first search leaves the first branch at level 4 and places the copy with four moves through the second, while keys hit every rule at full rate.
     - Backtracking from level 4, four moves in the second branch, dead ends whose residents lead back onto the path
     - Relocation search
   * - t_place_move_upset
     - 318
     - The four-move chain of ``t_place_four_moves`` is built, and the bit of the far end's new slot is found in the bank macros by raw writes. While the insert runs at full key rate, the testbench inverts one bit of the first resident of a0 in the macro as soon as the far end's write lands. The engine must make the two next moves, find the resident failing before its own move, clear the resident that the last move took out of b1 and send the rule to the TCAM. Keys on every other rule are checked throughout, then keys on the upset rule take the fail-safe action.
     - Upset after the first move, abandoned path, moves that stay, TCAM spill after an abandoned path
     - Placing a copy, errors met by the engine
   * - t_place_move_corrected
     - 916
     - As ``t_place_move_upset`` with one bit of the resident upset. The corrected resident moves as planned and all four moves complete.
     - Corrected resident on a relocation path
     - Placing a copy (corrected)
   * - t_place_delete_moved
     - 307
     - A delete queued behind an insert that moves a copy of the deleted rule, while keys hit that rule in every cycle, gives results of the rule list before or after each command.
     - Delete of a rule whose copy was just moved, keys at full rate on both copies
     - Requirements corner case
   * - t_place_v6_moves
     - 308
     - Keys hit IPv6 rules in every cycle while their slot pair or TCAM pair is written by insert, and while two pairs are moved by a two-move relocation.
     - IPv6 pair insert, TCAM pair insert, IPv6 pairs moved
     - IPv6 pairs, requirements corner case
   * - t_place_modify_uncorrectable
     - 309
     - With two bits of the third of four copies flipped by a raw write, MODIFY_ACTION completes with ECC and its address and updates the other copies. Keys that reach the failing copy take the fail-safe action, the scrubber reports the copy, and a delete clears it.
     - Modify with a failing copy, fail-safe results, scrub event, delete of a failing copy
     - Errors met by the engine
   * - t_place_modify_corrected
     - 917
     - As ``t_place_modify_uncorrectable`` with one flipped bit. MODIFY_ACTION completes with DONE, the scrubber finds no uncorrectable word and DELETE completes with DONE.
     - Modify and delete over a corrected copy
     - Errors met by the engine (corrected)
   * - t_place_insert_uncorrectable
     - 310
     - Two stored bits of the third of four copies are flipped in the bank macro model's memory through the simulator, after the copy's pending write and before the next copy is written. The insert completes with ECC and the address, leaves no copy, and the same insert then succeeds. The bits are located by raw-mode writes of the slot (``dv/tests/backdoor.sv`` binds a read and a flip function into each bank macro model, which works on both simulators).
     - Upset of a pending copy, failed insert with no copy left, scrubber silent, insert again
     - Completing an insert
   * - t_place_insert_corrected
     - 918
     - As ``t_place_insert_uncorrectable`` with one bit flipped. The insert completes with DONE and every copy in place.
     - Corrected pending copy
     - Completing an insert (corrected)
   * - t_place_status
     - 311
     - RULE_EXISTS, RULE_NOT_FOUND for delete and modify, and BAD_ARG for each bad length and range bound, also ahead of RULE_EXISTS, change nothing. Bits below a prefix, outside a mask and in unused argument bits are ignored.
     - Every refused case, ignored bits in IPv4 and IPv6 inserts, modify and delete after a delete
     - Command statuses
   * - t_place_random
     - 312
     - Random insert, delete, modify action and read-and-clear streams over generated ACL, firewall and IP-chain sets run under keys with gaps, random result backpressure and long stalls.
     - Three styles, commands refused and placed, read-and-clear while keys flow
     - Update engine under traffic
   * - t_place_reset
     - 313
     - A reset during an eight-copy insert at full key rate leaves every table empty, and the block can be programmed and the rule inserted again.
     - Reset while the engine is busy with an insert
     - Reset during an insert
   * - t_place_churn
     - 314
     - Random inserts, deletes and modify actions of 120 rules whose buckets fall in six buckets of each bank keep relocating copies and spilling to the TCAM while keys hit every rule at full rate. The crowded buckets and every rule are read back at the end.
     - Paths of one to four moves, spills, rules of two copies and two combinations
     - Relocation under traffic
   * - t_place_count_max
     - 315
     - A range equal to a checker preset at the largest count (16,383) takes a free checker, and one equal to a checker one below it shares that checker. Both rules are deleted and the counts read back.
     - Largest count, sharing below it, release
     - PR-9
   * - t_place_counter_clear
     - 316
     - A counter pair preset with both flags before a rule's insert reads zero with the flags clear after it, and a pair written after the insert stays readable after the delete.
     - Preset pair and flags, insert, delete
     - Counters (insert clears, delete keeps)
   * - t_link_uncorrectable
     - 401
     - With keys at full rate on a rule of four copies and its neighbour, the link word of the third copy is rewritten in raw mode with two flipped check bits. DELETE and MODIFY_ACTION of the rule complete with ECC, kind LINK and that copy's address and change no slot, link or directory entry. After the word is rewritten both commands go through.
     - Uncorrectable link on a middle copy, both commands refused, rewrite
     - Errors met by the engine, check pass
   * - t_link_corrected
     - 906
     - As ``t_link_uncorrectable`` with one flipped check bit in the link word, which the engine corrects, so MODIFY_ACTION and DELETE complete with DONE.
     - Corrected link on a middle copy, both commands done
     - Errors met by the engine (corrected)
   * - t_link_mismatch
     - 402
     - The head link of a four-copy rule is pointed at a copy of another rule, at an empty slot and at the odd half of an IPv6 pair. Each time DELETE and MODIFY_ACTION complete with ECC, kind MISMATCH and the named address, while keys hit all three rules and the other rules' copies stay as they were. A head link with a previous copy and a directory count one short break the list's form and give MISMATCH at the head and at the third copy.
     - Link to another rule, to an empty slot, to an odd half, list of the wrong form, restore
     - Check pass
   * - t_dir_uncorrectable
     - 403
     - A used directory entry and a free one are rewritten in raw mode with two flipped check bits. RAW_DIR_READ flags the entry, and INSERT, DELETE and MODIFY_ACTION of the rule and INSERT into the free entry complete with ECC, kind DIRECTORY and the rule number, with no table change. Rewriting the entries encoded repairs them.
     - Used and free entry, all three commands, repair
     - Directory ECC
   * - t_dir_corrected
     - 907
     - As ``t_dir_uncorrectable`` with one flipped check bit in each entry. RAW_DIR_READ flags the entry as corrected, and the rule's commands and the insert into the free entry complete as if the entries were clean.
     - Used and free corrected entry, all three commands
     - Directory ECC (corrected)
   * - t_delete_slot_uncorrectable
     - 404
     - Two copies of a four-copy rule get two flipped bits each. DELETE passes its checks, clears every copy, frees the entry and completes with ECC, kind SLOT and the lower failing address.
     - Two failing copies, rule removed, second delete RULE_NOT_FOUND
     - Write pass
   * - t_delete_slot_corrected
     - 908
     - As ``t_delete_slot_uncorrectable`` with one flipped bit in each of the two copies. DELETE completes with DONE and clears every copy.
     - Two corrected copies, rule removed
     - Write pass (corrected)
   * - t_cleanup_uncorrectable
     - 405
     - The fourth copy of a rule finds both buckets blocked by slots in state 3, so the partition is cleaned up. Two bits of the pending second copy are upset through the bank macro memory as soon as it is written. The clean-up walk clears every copy, and the insert completes with ECC, kind SLOT and that address without trying the TCAM, frees its entry and releases its checker. Inserted again, the rule goes to the TCAM.
     - Upset of a pending copy, clean-up walk, no TCAM after the error
     - Partitions and copies (clean-up walk)
   * - t_cleanup_corrected
     - 909
     - As ``t_cleanup_uncorrectable`` with one bit upset. The clean-up walk treats the corrected copy as clean, and the insert completes as without the upset, in the TCAM.
     - Corrected pending copy, clean-up walk, TCAM spill
     - Partitions and copies (corrected)
   * - t_cleanup_mismatch
     - 410
     - As in ``t_cleanup_uncorrectable``, but the upset inverts rule number bit 2 (slot bit 274) of the pending second copy together with the check bits of that bit's column, as an upset of several cells can. The stored word is then a clean copy of rule 16, which no decoder can tell from a real one. The clean-up walk clears the third copy, stops at the second with ECC, kind MISMATCH and its address, and leaves the first two copies pending. The entry is free and the checker released. After the two slots are cleared by raw writes the rule goes to the TCAM.
     - Clean copy of another rule, walk stopped by a mismatch, pending copy left behind
     - Partitions and copies (clean-up walk)
   * - t_move_bad_link
     - 406
     - A resident whose link word has two flipped bits is moved by an insert while keys hit it in every cycle. The move is made and the list is not written, so DELETE and MODIFY_ACTION of the moved rule complete with ECC, kind MISMATCH at the old slot. After the head and link are rewritten the delete goes through.
     - Move with a failing link word, list left at the old slot, raw repair
     - Placing a copy (list follows a move)
   * - t_move_link_corrected
     - 910
     - As ``t_move_bad_link`` with one flipped check bit in the mover's link word. The move copies the corrected link re-encoded, so the list stays whole and MODIFY_ACTION and DELETE of the mover complete with DONE.
     - Corrected link moved, both commands done
     - Relocation (corrected)
   * - t_checker_tie
     - 407
     - With every checker in use and checker 9 holding the rule's destination range, a rule whose ranges both expand to six prefixes cannot put its source range on a checker. The destination range shares checker 9, the insert completes with DONE, and the delete brings the count back.
     - Tie with no checker for the source range, shared destination checker
     - Range expansion and checkers (tie)
   * - t_link_read
     - 408
     - Raw link reads of every copy of single-copy, two-copy, TCAM and IPv6 rules follow the model after inserts, after a relocation that moves the older copy of a two-copy rule, and after deletes.
     - Head and tail links, TCAM links, neighbour pointed at a moved copy, links after deletes
     - Rule directory (link words)
   * - t_cpl_backpressure
     - 409
     - Commands are pushed without popping until both queues hold 16. The engine then waits, CMD_COUNT and STATUS stay still and a further push is refused. Completions are then popped one at a time, far apart, while pushes go on, and every completion arrives in order with the model's status and data.
     - Both queues full, engine waiting, push on a full queue, slow pops
     - Command queue, no completion lost
   * - t_make_valid_uncorrectable
     - 501
     - A four-copy rule with a length checker is inserted under a TCAM rule that wins every key of it, so keys at full rate that meet a copy while it is valid still give the rule list before or after the insert. The testbench watches the state of the head copy in the bank macro, and as soon as the head turns valid it inverts a bit of the oldest copy, which turns valid last. The insert completes with ECC, kind SLOT and the oldest copy's address. Every copy is cleared, valid ones included, the entry is free, the checker is released and the counter pair, preset before the insert, reads zero. With the TCAM rule deleted, the rule is inserted again.
     - ``MakeValidUncorrectable``, roll-back of valid copies
     - Completing an insert (second check), PR-1, ER-1
   * - t_make_valid_corrected
     - 912
     - As ``t_make_valid_uncorrectable`` with one bit of the oldest copy upset. The second check treats the copy as clean and the insert completes with DONE.
     - Corrected copy at the second check
     - Completing an insert (corrected)
   * - t_modify_pair_uncorrectable
     - 502
     - An IPv6 rule of four slot pairs gets two flipped bits in the odd half of its second pair, and after a repair in the even half of its fourth pair. Each MODIFY_ACTION writes every other pair and neither half of the failing one, and completes with ECC, kind SLOT and the failing half's address, while keys hit the rule and a neighbour at full rate. DELETE then reports the even half and removes the rule.
     - Odd half failing, even half failing, repair, delete of a failing pair
     - Delete and modify action, ER-8
   * - t_modify_pair_corrected
     - 913
     - As ``t_modify_pair_uncorrectable`` with one flipped bit in the odd half, then in the even half. MODIFY_ACTION rewrites every pair both times and DELETE completes with DONE.
     - Corrected odd half, corrected even half
     - IPv6 pairs (corrected)
   * - t_insert_dir_upset
     - 503
     - The rule's directory entry is found in the directory macros by raw directory writes (``dv/tests/backdoor.sv`` binds a read and a flip function into that macro model as well). As soon as the entry counts the first copy of a four-copy insert, bit 39 is inverted. The insert completes with ECC, kind DIRECTORY, and leaves the entry with its upset and its checker named, the checker counted, the first copy on the list and the second copy pending. DELETE and INSERT of the rule are then refused. After raw writes clear the entry, the copies and the checker, the rule is inserted again.
     - Own entry failing during placement, pending copies left, checker kept
     - Errors met by the engine, ER-5
   * - t_insert_dir_corrected
     - 914
     - As ``t_insert_dir_upset`` with one check bit of the entry upset. The insert completes with DONE and every copy valid.
     - Corrected entry during an insert
     - Directory ECC (corrected)
   * - t_unknown_opcode
     - 510
     - Ten opcodes that the specification does not define (0x1A, 0x1B, 0x1F, 0x20, 0x42, 0x7F, 0x80 to 0x82 and 0xFF) carry the arguments of an insert, a delete or a raw directory write, while keys hit two installed rules at full rate. Each completes with BAD_ARG, its own opcode and tag and no data, and a NOP behind it completes. Pushed back to back between raw directory reads, they still complete in order and count in CMD_COUNT. The tables are unchanged, and modify action, delete and insert of the two rules then work.
     - ``UnknownOpcode``, opcodes with the low bits of defined ones, arguments ignored
     - Commands (unknown opcode)
   * - t_part_positions
     - 517
     - While keys hit rules of partition 0 at full rate, SETUP_PARTITION with one gather position at 380 or 381, at each of the 16 positions and so in both halves of every ARG word, completes with BAD_ARG, its own opcode and tag and no data, on empty partitions 1 and 3 and on occupied partition 0. So do positions 382, 383, 384, 447, 448, 511 and values drawn from the seed, several positions above 379 at once, and one position at 380 among fifteen at 379. PART_CFG and PART_POS of every partition read as before each refusal, and the rules of partition 0 still hit. Position 379 is taken: occupied partition 0 gets PART_NOT_EMPTY with it, and empty partition 2 completes with DONE and reads 379 in the field of each position in turn. Partition 2 then gathers bits 15:2 of UDF chunk 1 and both present bits (positions 364 to 379), and IPv4 rules on the chunks placed there give the model's and the linear search's results, with the tables matching the model at the end.
     - Positions 380 to 511 at every gather bit, empty and occupied partition, position 379 taken, lookups through ``udf_present[1]``
     - Partitions and hashing (position limit)
   * - t_move_bad_entry
     - 511
     - The layout of ``t_move_bad_link`` is built, and the mover's directory entry is rewritten with its own fields with two check bits flipped. The insert moves the mover, which is the head of its list, while keys hit it in every cycle. The copy and its link word are found at the new slot, and the entry still names the old slot with two flipped bits. DELETE and MODIFY_ACTION of the mover complete with ECC, kind DIRECTORY. After the entry is rewritten with the new head, both go through.
     - ``MoveOverBadEntryC``, head left in a failing entry
     - Placing a copy (list follows a move)
   * - t_move_entry_corrected
     - 911
     - As ``t_move_bad_entry`` with one flipped check bit in the mover's entry. The move rewrites the entry whole, and MODIFY_ACTION and DELETE of the mover complete with DONE.
     - Corrected entry during a move, both commands done
     - Relocation (corrected)
   * - t_move_entry_unc_links
     - 513
     - A rule with two bank copies has its directory entry rewritten in raw mode with its own check bits and two bits inverted, in four runs: bits 0 and 1 (``used`` reads 0), bits 16 and 17 (the head's ``is_tcam`` reads 1), two bits of the head address and two check bits. The model finds the layout in which an insert moves the rule's head copy, and the insert is made while keys hit both rules in every cycle. The tail's link then names the new slot as its previous copy, the moved link is carried, and the entry reads back exactly as written. DELETE and MODIFY_ACTION complete with ECC, kind DIRECTORY, and after the entry is rewritten encoded with the new head both complete with DONE.
     - Neighbours followed through an uncorrectable entry, whatever its stored ``used`` and ``is_tcam``
     - Placing a copy (list follows a move)
   * - t_move_stale_neighbour
     - 514
     - The tail of rule A (two bank copies) gets an uncorrectable link word in raw mode. The insert of rule B moves that tail and puts B's copy in its old slot, so A's head still names that slot as next. The insert of rule C then moves A's head. B's link word must read as before the move, B's MODIFY_ACTION and DELETE and C's MODIFY_ACTION complete with DONE, and DELETE of A completes with ECC, kind MISMATCH at B's old slot. The layout is found with the model, and keys hit all three rules in every cycle.
     - Stale neighbour pointer into another rule's list, neighbour that does not point back
     - Placing a copy (list follows a move)
   * - t_move_stale_own_list
     - 516
     - The head of rule A (two bank copies) gets an uncorrectable link word in raw mode. Rule B of two copies is inserted: its first copy moves A's head and takes its old slot, and its second copy moves A's tail, whose previous copy still names that slot. The insert completes with DONE, B's two link words form its list, no pending copy is left, and MODIFY_ACTION and DELETE of B complete with DONE. The layout is found with the model, and keys hit both rules in every cycle.
     - Stale neighbour pointer into the list of the rule being inserted
     - Placing a copy (list follows a move)
   * - t_move_own_entry_upset
     - 512
     - Partition 0 gathers destination bits 0 and 1 as bits 0 and 8, so two copies of a four-copy rule share one bucket of bank 0. The third copy can only be placed by moving the second, which is the head of the list. As soon as the entry counts the second copy, bit 39 is inverted in the directory macro. The move is made, the third copy is not put in, and the insert completes with ECC, kind DIRECTORY. The entry, the two pending copies, the moved link word and the checker count stay. DELETE and INSERT are then refused, and after raw writes clear the entry, the copies and the checker, the rule is inserted again.
     - ``OwnEntryLostAtMove``, own entry failing at a move, bucket left with the copy taken out
     - Errors met by the engine, ER-5
   * - t_move_own_entry_corrected
     - 915
     - As ``t_move_own_entry_upset`` with one check bit of the entry upset. The move and the insert complete with DONE.
     - Corrected entry during a move of the rule's own copy
     - Relocation (corrected)
   * - t_tcam_link_init
     - 515
     - The block powers up from flops and macros drawn from the seed, and a TCAM link read pushed in the first cycle after the release waits for the initialization. Then the link words of all 128 TCAM entries, and of every 64th slot, the marked slots and 16 slots at random, read 0 with neither flag, as the model gives. RAW_LINK_WRITE marks six TCAM entries (entry 5 with 0x00ABCDEF) and four slots, and an IPv4 and an IPv6 rule of two TCAM copies each link their entries. The block is reset with keys at full rate and an insert and TCAM link writes and reads queued. A read of entry 5 pushed in the first cycle after the release and the same reads as after power-up return 0, and an insert into the cleared TCAM links its entries again.
     - TCAM and slot link words after power-up and after a reset in traffic, link read pushed during the initialization
     - Reset and initialization, raw commands
   * - t_upset_delete_passes
     - 601
     - Eight runs each insert a fresh rule of four copies in four buckets and delete it while keys hit it at full rate. Run 0 has no upset and measures the cycles from the push to the write of the oldest copy, the last in list order. The other runs invert the low state bit of that copy in the bank macro at offsets spread over that time, unless its write has landed. The model gives three outcomes: no upset met (DONE), an upset before the check pass (ECC, kind MISMATCH, nothing written) and one between the passes (ECC, kind MISMATCH, the three copies ahead cleared, the entry kept). The macros name the outcome, and the completion, the occupancy, the entry and every copy must then equal that outcome of the model. Keys that the upset would change are left out, so every result is also checked. The test fails when no upset lands between the passes. On seed 601, 5 of 8 runs did.
     - Write pass stopped by a copy that no longer passes the check, check pass stopped, upset overwritten by the write
     - Delete and modify action (write pass)
   * - t_upset_delete_passes_corrected
     - 921
     - As ``t_upset_delete_passes`` with upsets of one bit, which the engine corrects. Every outcome that the model allows completes as without the upset, and the tables follow the model.
     - One-bit upsets at the same times
     - ECC outcomes (corrected)
   * - t_upset_modify_passes
     - 602
     - As ``t_upset_delete_passes`` for MODIFY_ACTION from action 21 to 42. Between the passes the three copies ahead are rewritten and the oldest keeps its action. On seed 602, 5 of 8 runs landed between the passes.
     - Write pass stopped, copies ahead rewritten
     - Delete and modify action (write pass)
   * - t_upset_modify_passes_corrected
     - 922
     - As ``t_upset_modify_passes`` with upsets of one bit, which the engine corrects. Every outcome that the model allows completes as without the upset, and the tables follow the model.
     - One-bit upsets at the same times
     - ECC outcomes (corrected)
   * - t_upset_delete_link
     - 607
     - As ``t_upset_delete_passes``, but a bit of the oldest copy's link word is inverted in the directory macro at each offset. The command never rewrites a link word, so the model gives a fourth outcome, DONE with the word left failing, for an upset that lands after the write pass has passed that copy. Between the passes the write pass stops with ECC, kind LINK at the oldest copy.
     - Write pass stopped by a failing link word, link upset before and after the walks
     - Delete and modify action (write pass)
   * - t_upset_delete_link_corrected
     - 923
     - As ``t_upset_delete_link`` with upsets of one bit, which the engine corrects. Every outcome that the model allows completes as without the upset, and the tables follow the model.
     - One-bit upsets at the same times
     - ECC outcomes (corrected)
   * - t_upset_modify_link
     - 608
     - As ``t_upset_delete_link`` for MODIFY_ACTION.
     - Write pass stopped by a failing link word
     - Delete and modify action (write pass)
   * - t_upset_modify_link_corrected
     - 924
     - As ``t_upset_modify_link`` with upsets of one bit, which the engine corrects. Every outcome that the model allows completes as without the upset, and the tables follow the model.
     - One-bit upsets at the same times
     - ECC outcomes (corrected)
   * - t_upset_insert_link
     - 609
     - Twelve runs each insert a fresh rule of four copies under a TCAM rule that covers them all, with keys at full rate, and invert a bit of the oldest copy's link word in the directory macro at offsets spread over the insert. The model gives five outcomes: the word written after the upset (DONE), the upset met by the next copy's link, which leaves the word unpatched, by the verify walk, by the second check after the head turned valid (each ECC, kind LINK at the oldest copy, which stays pending), and after the insert (DONE with the word failing). The macros name the outcome, and the completion, the tables and the link word must equal it. The test fails unless each of the three walks that read the word meets the upset. On seed 609 they did in 1, 4 and 3 runs.
     - Old head's link left unpatched, verify walk and second check stopped by a link, clean-up and roll-back stopped at the same copy
     - Completing an insert, Errors met by the engine
   * - t_upset_insert_link_corrected
     - 925
     - As ``t_upset_insert_link`` with upsets of one bit, which the engine corrects. Every outcome that the model allows completes as without the upset, and the tables follow the model.
     - One-bit upsets at the same times
     - ECC outcomes (corrected)
   * - t_upset_next_move_resident
     - 603
     - Eight regions of partition 0 each hold a bucket a0 that is full with r1 (alternate bucket bx, one free slot), r2 (alternate by, empty) and two residents bound for the full bucket b0. A new copy for a0 and b0 moves r1 into bx. Run 0 measures the cycles to the write of the new copy, and the later runs invert a data bit of r1 at offsets spread over that time, with keys at full rate on every rule but r1. The model gives three outcomes: r1 moved (upset overwritten), r2 moved (upset before the search) and the path abandoned at its first move with the rule in the TCAM. The macros name the outcome, and the completion and the tables must equal it. The test fails when no run abandons the path. On seed 603, 2 of 8 runs abandoned the path at its first move.
     - Resident of the next move turned bad, another path after an early upset
     - Placing a copy (check before a move)
   * - t_upset_next_move_resident_corrected
     - 927
     - As ``t_upset_next_move_resident`` with upsets of one bit, which the engine corrects. Every outcome that the model allows completes as without the upset, and the tables follow the model.
     - One-bit upsets at the same times
     - ECC outcomes (corrected)
   * - t_upset_next_move_full
     - 604
     - Sixteen regions built as in ``t_upset_next_move_resident``, with the free slot of bx upset instead, so that bx turns full. On seed 604, 3 of 16 runs abandoned the path at its first move.
     - Bucket that the next move enters turned full
     - Placing a copy (check before a move)
   * - t_upset_next_move_full_corrected
     - 929
     - As ``t_upset_next_move_full`` with upsets of one bit, which the engine corrects, in eight regions. Every outcome that the model allows completes as without the upset, and the tables follow the model.
     - One-bit upsets at eight of the times
     - ECC outcomes (corrected)
   * - t_upset_next_move_chain
     - 606
     - The four-move chain of ``t_place_four_moves``. As soon as the far end is written, the resident of the second move is upset, with keys at full rate on every other rule. The first move stays whole, the path is abandoned at the second move and the rule goes to the TCAM.
     - Path abandoned at its very next move after one move written
     - Placing a copy (check before a move)
   * - t_upset_next_move_chain_corrected
     - 928
     - As ``t_upset_next_move_chain`` with upsets of one bit, which the engine corrects. Every outcome that the model allows completes as without the upset, and the tables follow the model.
     - One-bit upsets at the same times
     - ECC outcomes (corrected)
   * - t_upset_rollback_mismatch
     - 605
     - A four-copy rule is inserted under a TCAM rule that wins every key of it, with keys at full rate. As soon as the head turns valid, a data bit of the second oldest copy and the high state bit of the oldest copy are inverted in the bank macros. The second check stops at the second oldest copy with a SLOT error, and the roll-back clears the copies ahead of it and stops at the oldest copy, which is no longer pending. The insert completes with ECC, kind MISMATCH at the oldest copy, which stays. The entry is free and the checker released.
     - Roll-back stopped by a second upset
     - Completing an insert (roll-back error)
   * - t_upset_rollback_corrected
     - 926
     - As ``t_upset_rollback_mismatch`` with upsets of one bit, which the engine corrects. Every outcome that the model allows completes as without the upset, and the tables follow the model.
     - One-bit upsets at the same times
     - ECC outcomes (corrected)
   * - t_upset_move_own_link
     - 610
     - Thirteen regions of partition 0 each hold a rule of two copies (a destination /31). Its oldest copy, the tail of the list, fills bucket a with three residents that cannot move, and bucket b is full of residents that cannot move either, so a new copy for a and b moves the tail into its alternate bucket. Run 0 has no upset and measures the cycles from the push to the write of the link word at the new slot. The other twelve runs invert a bit of the moved copy's link word in the directory macro, the first four at offsets spread over the insert up to that write and the last eight two cycles apart around it, with keys at full rate on every rule. An upset is not made once the word has been carried. The model gives two outcomes: the upset met by the move, which carries the word with its two flipped bits and writes nothing else of the list, and the upset overwritten when the new copy's link is written at the old slot. The macros name the outcome, and the completion, the tables and the raw link reads of the old slot, the new slot and the other copy must equal it. MODIFY_ACTION and DELETE of the rule then complete with ECC, kind MISMATCH at the old slot, after an upset that the move met, and with DONE otherwise. The test fails when no upset lands before the move reads the word. On seed 610, 8 of 12 runs did, 1 was overwritten and 3 were not made.
     - Moved copy's failing link carried bit for bit, list left at the old slot, upset overwritten
     - Placing a copy (list follows a move)
   * - t_upset_move_own_link_corrected
     - 930
     - As ``t_upset_move_own_link`` with upsets of one bit, which the engine corrects. Every outcome that the model allows completes as without the upset, and the tables follow the model.
     - One-bit upsets at the same times
     - ECC outcomes (corrected)
   * - t_upset_move_prev_link
     - 611
     - The regions and offsets of ``t_upset_move_own_link``, with a bit of the link word of the moved copy's previous copy, the head of the list, upset instead. The model gives three outcomes: the word left as it is with the upset and still naming the old slot (the move met it), the upset overwritten by the move, and the upset made after the move pointed the word at the new slot. MODIFY_ACTION and DELETE of the rule complete with ECC, kind LINK at the head after either upset. On seed 611, 8 of 12 runs landed before the move read the word, 1 between its read and write and 3 after the write.
     - Previous copy's failing link left unpatched, upset overwritten, upset after the write
     - Placing a copy (list follows a move)
   * - t_upset_move_prev_link_corrected
     - 931
     - As ``t_upset_move_prev_link`` with upsets of one bit, which the engine corrects. Every outcome that the model allows completes as without the upset, and the tables follow the model.
     - One-bit upsets at the same times
     - ECC outcomes (corrected)
   * - t_upset_move_next_link
     - 612
     - As ``t_upset_move_prev_link``, but the new copy moves the head of the list, and the link word of its next copy, the tail, is upset. MODIFY_ACTION and DELETE of the rule complete with ECC, kind LINK at the tail after either upset. On seed 612, 8 of 12 runs landed before the move read the word, 1 between its read and write and 3 after the write.
     - Next copy's failing link left unpatched, upset overwritten, upset after the write
     - Placing a copy (list follows a move)
   * - t_upset_move_next_link_corrected
     - 932
     - As ``t_upset_move_next_link`` with upsets of one bit, which the engine corrects. Every outcome that the model allows completes as without the upset, and the tables follow the model.
     - One-bit upsets at the same times
     - ECC outcomes (corrected)
   * - t_upset_move_head_entry
     - 613
     - As ``t_upset_move_next_link``, with bit 38 of the rule's directory entry upset instead. An entry that the move met keeps the old head, and one upset after the write names the new head. MODIFY_ACTION and DELETE of the rule complete with ECC, kind DIRECTORY and the rule number after either upset. On seed 613, 8 of 12 runs landed before the move read the entry, 1 between its read and write and 3 after the write.
     - Directory entry of a moved head left with the old head, upset overwritten, upset after the write
     - Placing a copy (list follows a move)
   * - t_upset_move_head_entry_corrected
     - 933
     - As ``t_upset_move_head_entry`` with upsets of one bit, which the engine corrects. Every outcome that the model allows completes as without the upset, and the tables follow the model.
     - One-bit upsets at the same times
     - ECC outcomes (corrected)
   * - t_move_link_sweep
     - 619
     - A seeded sweep over 64 crowded slots of partition 0 (buckets 32 to 39 of bank 0 and 40 to 47 of bank 1), filled with IPv4 rules of one, two and four copies, with keys at full rate on every rule. In each of 54 rounds the model picks the next insert among the absent rules, preferring one whose moves follow a failing word or a stale neighbour, and rules are deleted now and then. Before the insert a bit pair is inverted in raw mode in the directory entry (most pairs holding bit 0 or bit 16) or in a link word of a rule that the insert moves, or of any rule in the banks. Where a rule's list names a stale slot, a new /32 rule is sought whose insert moves that copy. After each relocating insert the link words of the old and new slots, of the neighbours named and of every copy of the moved rules, and the moved rules' entries, are read back. A rule whose stale neighbour then holds another rule's copy is modified and deleted at once. Twice along the way every rule never upset is modified, and at the end every one is modified and deleted. Each of these must complete with DONE. An upset rule is repaired once twelve are held and at the end: its failing words are rewritten encoded with what they should hold, MODIFY_ACTION completes as the model gives it, and after the entry and every link are rewritten MODIFY_ACTION and DELETE complete with DONE. Every completion, raw read, result, counter pair and occupancy must equal the model. The test fails when the sweep met no stale neighbour, no list followed through a failing entry whose stored bits read free or TCAM, or no failing moved link. On seed 619, 68 inserts made 53 moves, 28 of upset rules: 2 followed a stale neighbour (both holding another rule's copy), 8 a failing entry (all read free or TCAM) and 17 moved a failing link, and 725 commands and 238,498 results were checked in 262,000 cycles.
     - Stale neighbour into another rule's list, failing entry read as free or TCAM, failing moved link, repair by encoded rewrites
     - Placing a copy (list follows a move)
   * - t_cmd_bound_insert
     - 701
     - Both banks of partition 0 are filled by raw writes with valid residents whose alternates are full buckets, so that a search finds no room four moves deep. At RANGE_LIMIT 16 a rule of 16 combinations, each of four copies, fails the partition at its first copy, fails it again after the retry has put one range on a checker, and spills to four TCAM entries. Its delete follows. The same rule under another number then takes 64 copies in partition 1, which gathers destination bits 0 to 5 and the top five bits of both ports, and all 64 are rolled back after its oldest copy is upset as soon as the head turns valid. Keys run at full rate throughout, and each command's cycles from the push to ``irq_o`` (IRQ_ENABLE.CPL) must stay within its bound.
     - Two exhausted searches, retry, TCAM spill, roll-back of 64 copies, delete of a TCAM rule
     - Completion bounds (insert)
   * - t_cmd_bound_walks
     - 702
     - A list of 127 copies of one rule, the most that a directory entry counts, is built across banks 0 and 1 by raw slot, link and directory writes. MODIFY_ACTION and then DELETE walk it twice with keys at full rate, and each must complete within its bound.
     - Check and write walks of 127 copies
     - Completion bounds (delete and modify action)
   * - t_cmd_bound_other
     - 703
     - Every other opcode, and an undefined one, is timed once with keys at full rate against the bound of the other opcodes. Counter commands are pushed unordered against the hits.
     - Each opcode once
     - Completion bounds (other opcodes)
   * - t_dir_upset_delete_walks
     - 711
     - Thirteen runs each insert a fresh rule of four copies under a TCAM rule that wins every key of them, and delete it with keys at full rate. A read monitor bound into the directory macro model (``dv/tests/backdoor.sv``) counts the reads of the rule's entry row. The command reads the entry once for itself and once at the start of each pass, so run 0, which has no upset, must show exactly three reads. The other runs invert bit 39 of the entry after 0 to 3 of these reads and a further 0 to 13 cycles (3,000 in the last run), and the reads seen before the upset name where it landed. The model then gives the outcome: before the command, at the check pass or at the write pass (ECC, kind DIRECTORY, nothing written and the entry failing), after the write pass has read the entry (DONE, the free entry written over the upset) or after the free (DONE, the free entry failing). The completion, the occupancy, the entry and every copy must equal that outcome. DELETE, MODIFY_ACTION and INSERT of every rule left with a failing entry are then refused with DIRECTORY. The test fails unless an upset lands between the command's read and the check pass, and another between the passes.
     - Check pass and write pass not started, upset written over by the free, upset in a free entry
     - Errors met by the engine (walk start), Delete and modify action
   * - t_dir_upset_delete_walks_corrected
     - 941
     - As ``t_dir_upset_delete_walks`` with upsets of one bit, which the engine corrects. Every outcome that the model allows completes as without the upset, and the tables follow the model.
     - One-bit upsets at the same times
     - ECC outcomes (corrected)
   * - t_dir_upset_modify_walks
     - 712
     - As ``t_dir_upset_delete_walks`` for MODIFY_ACTION from action 21 to 42. Modify action never writes the entry, so an upset after the write pass has read it stays, with every copy rewritten and DONE.
     - Check pass and write pass not started, upset kept after a modify action
     - Errors met by the engine (walk start), Delete and modify action
   * - t_dir_upset_modify_walks_corrected
     - 942
     - As ``t_dir_upset_modify_walks`` with upsets of one bit, which the engine corrects. Every outcome that the model allows completes as without the upset, and the tables follow the model.
     - One-bit upsets at the same times
     - ECC outcomes (corrected)
   * - t_dir_upset_first_check
     - 713
     - Nine runs each insert a fresh rule of four copies and a length checker under a TCAM rule that wins every key of them, with keys at full rate and the rule's counter pair preset to 5 packets and 500 bytes. As soon as the entry counts the fourth copy in the directory macro, the read monitor notes the reads so far, and the run inverts bit 39 after 0 to 21 more cycles (800 in the last run). The next two reads belong to the first check and to the walk that turns the copies valid, and run 0 must show exactly these two. An upset before the first check leaves four pending copies, the failing entry and the checker counted, with the counter pair as preset. One between the two walks leaves the same, with the counter pair cleared. One after both leaves the rule installed with the entry failing. The completion, the tables, the checkers and the counter pairs must equal the outcome, and delete, modify action and insert of each rule with a failing entry are refused with DIRECTORY. The test fails when no upset lands at the start of the first check.
     - First check not started, walk to valid not started, upset kept after the insert
     - Errors met by the engine (walk start), Completing an insert
   * - t_dir_upset_first_check_corrected
     - 943
     - As ``t_dir_upset_first_check`` with upsets of one bit, which the engine corrects. Every outcome that the model allows completes as without the upset, and the tables follow the model.
     - One-bit upsets at the same times
     - ECC outcomes (corrected)
   * - t_dir_upset_valid_walk
     - 714
     - As ``t_dir_upset_first_check``, with each upset made 0 to 21 cycles (800 in the last run) after the first check has read the entry. The test fails when no upset lands at the start of the walk that turns the copies valid.
     - Walk to valid not started after the counter clear
     - Errors met by the engine (walk start), Completing an insert
   * - t_dir_upset_valid_walk_corrected
     - 944
     - As ``t_dir_upset_valid_walk`` with upsets of one bit, which the engine corrects. Every outcome that the model allows completes as without the upset, and the tables follow the model.
     - One-bit upsets at the same times
     - ECC outcomes (corrected)
   * - t_dir_upset_partition_cleanup
     - 715
     - Both buckets of the fourth copy of a four-copy rule with a length checker are blocked, so the partition fails and, without an upset, the TCAM takes the rule. With keys at full rate on the rule and a neighbour, bit 39 of the entry is inverted in the directory macro as soon as it counts the third copy, the last one written before the clean-up walk, and the read monitor must see the entry read again after that. The insert completes with ECC, kind DIRECTORY. The entry keeps its upset, the three copies stay pending with their link words, the checker stays counted and the TCAM is not used. DELETE, MODIFY_ACTION and INSERT of the rule are then refused with DIRECTORY and change nothing.
     - Clean-up of a failed partition not started, no TCAM spill
     - Errors met by the engine (walk start), Partitions and copies
   * - t_dir_upset_partition_cleanup_corrected
     - 945
     - As ``t_dir_upset_partition_cleanup`` with upsets of one bit, which the engine corrects. Every outcome that the model allows completes as without the upset, and the tables follow the model.
     - One-bit upsets at the same times
     - ECC outcomes (corrected)
   * - t_dir_upset_check_cleanup
     - 716
     - The second copy of a four-copy rule takes a two-bit upset in the bank macro as it is written, so the first check fails. As soon as the read monitor sees the first check read the entry, bit 39 of the entry is inverted, so the clean-up walk that follows does not start. The insert completes with ECC, kind DIRECTORY, not with the SLOT error of the check. The four copies stay pending, one with its failing parity, and the entry and the checker count stay. The follow-up commands are refused as in ``t_dir_upset_partition_cleanup``.
     - Clean-up after a failed first check not started, DIRECTORY before SLOT
     - Completing an insert (walk after a failed check), Errors met by the engine
   * - t_dir_upset_check_cleanup_corrected
     - 946
     - As ``t_dir_upset_check_cleanup`` with upsets of one bit, which the engine corrects. Every outcome that the model allows completes as without the upset, and the tables follow the model.
     - One-bit upsets at the same times
     - ECC outcomes (corrected)
   * - t_dir_upset_rollback
     - 717
     - A four-copy rule with a length checker and a preset counter pair is inserted with keys at full rate on it and a neighbour. As soon as the head turns valid, the oldest copy, the last in list order, takes a two-bit upset and bit 39 of the entry is inverted. The second check stops at the oldest copy and the roll-back does not start. The insert completes with ECC, kind DIRECTORY. The three copies ahead stay valid and keys hit them, the oldest stays pending with its upset, the rule stays installed with its failing entry and its checker counted, and the counter pair reads zero. DELETE, MODIFY_ACTION and INSERT are then refused with DIRECTORY while keys still hit the valid copies.
     - Roll-back not started, rule left installed
     - Completing an insert (roll-back), Errors met by the engine
   * - t_dir_upset_rollback_corrected
     - 947
     - As ``t_dir_upset_rollback`` with upsets of one bit, which the engine corrects. Every outcome that the model allows completes as without the upset, and the tables follow the model.
     - One-bit upsets at the same times
     - ECC outcomes (corrected)
   * - t_dir_upset_retry
     - 718
     - Twenty-one runs each insert a fresh rule whose source range 0x0200 to 0x13FF gives four combinations, under a TCAM rule that wins every key of them, with keys at full rate. Slot 3 of the rule's bucket in bank 0 and the whole bucket in bank 1 hold slots that are neither free nor movable, so partition 0 fails at the fourth copy, the clean-up walk clears the other three, and the retry moves the source range to checker 0, writes the entry anew and places one copy. The read monitor counts the reads of the entry, and the retry's write shows in the macro as the valid bit of the entry's source range. Run 0, which has no upset, must show five reads before that write (the command, three links and the clean-up walk) and three after it. The other runs invert bit 39 of the entry 0 to 5 cycles after it counts three copies, 0 to 3 cycles after the clean-up walk has read it, 1 to 6 cycles before the retry's write as timed in the run before, or 0 to 8 cycles (3,000 in the last run) after that write shows. The reads seen, the valid bit and the low bit of the copy count name where the upset landed, and the model gives the outcome. Before the clean-up walk's read, the walk does not start (ECC, kind DIRECTORY, three pending copies). Between that read and the retry's write, the write goes over the upset and the insert completes with DONE as without it. After the write, the retry's link or a later walk finds the entry failing (ECC, kind DIRECTORY), and after the last read the upset stays in the installed rule's entry. The completion, the occupancy, the entry, both buckets and the checkers must equal the outcome. Rules left with a failing entry refuse DELETE, MODIFY_ACTION and INSERT with DIRECTORY. The TCAM rule is then deleted, so that keys reach the sweep rules, and the sweep rules whose entries pass their parity are deleted with DONE, which releases checker 0 down to the count of the stopped rules. Their counter pairs are read once the keys have stopped. The test prints where each upset landed and fails when none landed between the last read before the retry and the retry's write.
     - Upset written over by the retry's write, retry's link meets a failing entry
     - Partitions and copies (retry), Errors met by the engine (whole writes)
   * - t_dir_upset_retry_corrected
     - 948
     - As ``t_dir_upset_retry`` with upsets of one bit, which the engine corrects. Every outcome that the model allows completes as without the upset, and the tables follow the model.
     - One-bit upsets at the same times
     - ECC outcomes (corrected)
   * - t_ecc_slot_fields
     - 801
     - One bit is flipped by a raw-mode write in each field of a valid IPv4 slot that compares every field, one field at a time, with a TCAM rule below it that would win if the slot dropped out. A key on the slot gives the linear-search result with the error flag clear, and ECC_STATUS, COR_ADDR, COR_COUNT and IRQ_STATUS.CORRECTED record one corrected event with source SLOT and the slot address, as the model gives. The fix posted by the key leaves the slot clean in a raw read, and a scrub pass closes the hard-error window before the next field. Full-rate hits then record nothing, and full-rate hits on a flipped rule bit give the linear search before and after the fix.
     - Every slot field and the check bits, fix after a lookup, scrub pass after a fix, full-rate keys on a corrected slot
     - DR-16
   * - t_ecc_ipv6_half
     - 802
     - An IPv6 pair takes one flipped bit in its first half, then in its second half (the state), then in both. Each key gives the linear-search result, and the corrected event names the corrected half, or the even half with MORE when both are corrected. Each fix leaves both halves clean in raw reads.
     - Corrected first half, second half, both halves
     - DR-16
   * - t_ecc_two_words
     - 803
     - Two bits are flipped in one slot by two raw-mode writes of different words (word 0 and the check bits in word 2, and words 0 and 1). Raw reads return both planted bits with the UNCORRECTABLE flag. Every lookup, one key and then 200 at full rate, takes the fail-safe action with the error flag and records one uncorrectable event, and the slots are never rewritten. One bit flipped in each half of an IPv6 pair by two raw writes reads back with both bits and the CORRECTED flag, and a key corrects both halves.
     - Two words of one slot, uncorrectable at full rate, single errors in both IPv6 halves
     - DR-19
   * - t_ecc_action
     - 804
     - An action word written in raw mode with one flipped bit reads back with the CORRECTED flag, a key records a corrected event with source ACTION and the result is unchanged, and the posted fix leaves the word clean. With two flipped bits every hit at full rate takes the fail-safe action with the error flag and records an uncorrectable event with source ACTION, and the word is never rewritten. A corrected slot and an uncorrectable action word in one lookup record one event of each class, and an encoded WRITE_ACTION repairs the word.
     - Corrected and uncorrectable action word, both classes in one lookup, encoded rewrite
     - DR-16
   * - t_ecc_scrub_repair
     - 805
     - Single errors in six banks, in two action words and in two counter pairs, and two-bit errors in two slots, an action word and a counter pair, all within the first pass, are scrubbed with no keys. The counts, ECC_STATUS, the addresses, SCRUB_STATUS and SCRUB_POS equal the model. Every single error reads back clean, the uncorrectable slots and action word read back as planted, and the uncorrectable counter pair carries its sticky error flag. A second pass, over other action words and counter pairs, reports the uncorrectable slots again.
     - Bank, action and counter scrub, bucket and action fixes, uncorrectable words kept
     - Scrubbing and repair
   * - t_ecc_fix_race
     - 806
     - Full-rate keys on every resident of two full buckets, each resident with a flipped bit, post fixes of both buckets while an insert relocates a resident out of one of them. The same is done to a bucket while a delete clears one of its rules and while a modify action rewrites another. Afterwards raw reads of every bucket involved equal the model, the deleted rule has no copy, no hard error or drop is counted, and keys give the linear search.
     - Fix queued across a relocating insert, a delete and a modify action
     - Fixes against commands
   * - t_ecc_stuck_bit
     - 807
     - A bit of a hot rule's slot is stuck: the key source plants it again through the bank macro backdoor after every write of its cell. Under full key load with a command stream every command completes within the bound of the other opcodes plus one fix and one walk step, WALK_STATUS advances, HARD_COUNT is 1 with HARD_ADDR as the model gives, and FIX_DROPS stays 0. Without commands no key cycle is lost and no guard slot is taken. A scrub pass with no keys opens a new pass, and the hot keys then record the second hard error.
     - Stuck cell at full load, command bound, walk progress, one hard error a pass, no lost cycle
     - DR-15
   * - t_ecc_fix_full
     - 808
     - Twelve corrected slots in different buckets are hit back to back at full rate, so the posts outrun the fixes. Every bucket left unfixed (seen in the bank macro) was a dropped post, FIX_DROPS and the other registers equal the model, the test does not hang, and the next scrub passes fix the dropped buckets.
     - Fix queue full, drops, repair by a later pass
     - Fix queue
   * - t_ecc_fix_during_walk
     - 960
     - With CTRL.WALK_EN set and no command pending, the walk wants every turn. A bit is flipped in the slot of a rule, and four hits post a fix of its bucket. After 6,000 cycles WALK_STATUS must have advanced, and a raw read of the bucket, made while the walk still runs, must return every slot clean as the model repairs it. The fix takes the turn after one walk step, so a fix left waiting behind the walk shows as a CORRECTED flag in the raw read.
     - Fix turn after a walk step with the walk always ready
     - Repair (turns)
   * - t_ecc_pair_error_on_match
     - 961
     - An IPv6 rule that compares fields in both halves takes two flipped bits in word 2 of its second half, where no match looks, and its first half stays clean. A clean pair with the same destination shares its buckets, and a TCAM rule covers every key. IPv6 keys that read the bucket but miss the first half, the second half or both are sent at full rate with IPv4 hits, and every result must equal the model with the error flag clear while UNC_COUNT and UNC_VALID stay unchanged. Keys that match the pair are then sent between them, and exactly those take the fail-safe action with the error flag, with UNC_COUNT and UNC_ADDR (the second half) as the model gives. The second half reads back as planted.
     - Uncorrectable second half with each half missing, with the pair matching, at full rate
     - Lookup errors
   * - t_ecc_fix_bank_merge
     - 962
     - An IPv4 rule and an IPv6 rule are placed in the same bucket of two partitions, and a third rule in another bucket, each with a flipped bit. Three keys at full rate hit the third rule and then the two others, so the repair of the third rule's bucket holds the engine while two requests for the shared bucket, each naming one bank, wait in the fix queue. The second request must add its bank to the held entry. Raw reads of both banks of the shared bucket, made before any scrub read or key can ask for it again, must return every slot clean as the model repairs it, and FIX_DROPS and HARD_COUNT stay 0.
     - Two requests for one bucket merged into one entry
     - Repair (fix queue)
   * - t_ecc_hard_burst
     - 963
     - Twelve rules in buckets of their own (IPv4 rules in partition 0, IPv6 rules in partition 1) carry stuck bits: four in the slot and the action word, four in the slot only and four in the action word only. In each round, which starts in a fresh scrub pass, the stuck words of eight addresses are repaired by one key at a time and planted again by raw writes, and a burst of keys at full rate then asks for all eight in as few cycles as possible: four keys with two requests each in four consecutive cycles, the same in a random order followed by twelve repeats, eight keys with one request each in a random order, and two pairs with four single requests followed by random repeats. No key cycle is lost, every result equals the linear search, HARD_COUNT grows by exactly eight, and HARD_ADDR, the other ECC registers and IRQ_STATUS.HARD_ERROR are as the model gives. The stuck words read back corrected, and a scrub to the end of the pass closes each round.
     - Eight hard errors in four cycles, two a cycle, with repeats and mixed orders
     - Repair (hard errors)
   * - t_ecc_cpl_full
     - 809
     - With the completion queue full and one command waiting behind it, a key on a corrected slot and a corrected action word posts fixes and the walk is enabled. The slot is fixed (seen in the bank macro) and the walk passes the whole directory while the queue stays full. Once the queue is emptied, the registers equal the model and the slot, the action word, the corrected directory entry and the corrected link word read back clean.
     - Full completion queue during fixes and the walk
     - DR-20
   * - t_ecc_counter_raw
     - 810
     - Raw-mode counter writes with one or two flipped bits are followed by one hit at delays of 0 to 31 cycles, which must land on both sides of the write. The hit counts from the decoded pair or is overwritten, the read-and-clear after it returns the sticky error flag for two flipped bits, and exactly one event is recorded for each write. Forty hits back to back on such a pair record one event, and the counts equal the model. A RAW_CNT_READ and a READ_CLEAR_CNT at delays of 0 to 15 cycles after such a write return the stored bits and the decoded pair, compared with the model. A scrub read at offsets 0 to 23 from such a write, which must also land on both sides, records at most one event and leaves the stored bits that the model gives. A pair at 2\ :sup:`64`-2 with one flipped bit is hit by a 9,000-byte frame at delays of 0 to 23 cycles after a READ_CLEAR_CNT push: either the read returns 2\ :sup:`64`-1 with both flags and COUNTER_SAT, or it returns 2\ :sup:`64`-2 with the CORRECTED flag and the hit counts from zero, and one corrected event is recorded either way.
     - Hit, raw read, read-and-clear and scrub at each distance from a raw-mode write, one and two flipped bits, 2\ :sup:`64`-2 corner case with a flipped bit
     - DR-17, DR-22, requirements corner case
   * - t_ecc_dir_links
     - 811
     - Delete and modify action of two-copy rules whose directory entry and link words each hold one flipped bit complete with DONE, and an insert that relocates a resident with a flipped bit in its entry and link word completes as without it, with no event recorded. Then single errors in three more entries and three more link words, and two-bit errors in one entry and one link word, are left to the walk for a whole pass together with the words that the commands left corrected. The counts and WALK_STATUS equal the model, every single error reads back clean, the two-bit errors stay, and the repaired rules are modified and deleted.
     - Corrected entry and links met by delete, modify action and a move, walk repair, uncorrectable words left
     - Directory and link walk
   * - t_ecc_init_random
     - 812
     - Every memory macro is filled with bits drawn from the seed while the block is in reset, and the block leaves reset with CTRL.SCRUB_EN and CTRL.WALK_EN set by the first access after the release. No scrub read or walk step is made during the initialization, and after it the counts are 0. Raw reads of word 2 of every slot, every action word and every fourth directory entry, link word and counter word equal the empty model, the occupancy is 0, every partition can be set up, and 2,000 random keys miss.
     - Random initial contents, repair enabled before the initialization ends, full table check
     - DR-14
   * - t_ecc_latency
     - 813
     - With a corrected slot, a corrected action word and an uncorrectable slot on the key path, every result at full rate comes exactly 21 cycles after its key, and with result_ready_i low the key port takes exactly 25 keys. ``t_latency`` and the backpressure tests cover the rest once they run at the new latency.
     - Latency with decode errors, 25 credits
     - DR-18
   * - t_ecc_reset_traffic
     - 814
     - Sixteen corrected slots under full-rate keys, with scrubbing, the walk and commands running, fill the fix queue, and the block is reset and its macros filled with random bits. After the release with repair enabled the tables are checked as in ``t_ecc_init_random``.
     - Reset with fixes queued
     - DR-14
   * - t_ecc_scrub_corners
     - 815
     - A corrected slot is planted in banks 2 and 5 of bucket 50, and a corrected and an uncorrectable slot in bucket 90 of bank 3. More than 8,192 scrub reads are made, so the counter pointer wraps, and SCRUB_POS and the ECC registers equal the model. One fix writes bucket 50 in both banks, and raw reads show the corrected slots clean and the uncorrectable slot with its stored bits.
     - BucketFixTwoBanks, BucketFixKeptUncorrectable, CounterPointerWraps
     - Scrubber, Repair
   * - t_ecc_encoded_keep
     - 816
     - An encoded-mode RAW_SLOT_WRITE goes to a rule's slot while another slot of its bucket is uncorrectable and a third is corrected. Raw reads of the bucket equal the model, in which the uncorrectable slot keeps its stored bits.
     - EncodedWriteKeepsUncorrectable
     - Raw commands
   * - t_ecc_hard_pair
     - 817
     - One key finds a corrected slot and a corrected action word, and both are fixed. Both are planted again by raw writes, and the next key in the same scrub pass records two hard errors, which HARD_COUNT, HARD_ADDR and the other registers give as the model does.
     - TwoHardErrors, HardErrorRecordedC, HardActionRecordedC
     - Repair
   * - t_ecc_hard_order
     - 964
     - With only IRQ_ENABLE.HARD_ERROR set, an IPv4 rule in partition 0 and then an IPv6 rule in partition 1 each have a corrected slot and a corrected action word repaired by one key, with no hard error and ``irq_o`` low. Both are planted again, and one key meets both hard errors. HARD_COUNT grows by two and HARD_ADDR holds the action word, as the model records the bucket first. IRQ_STATUS.HARD_ERROR and ``irq_o`` follow the model and fall after a W1C clear, and a third key records nothing more.
     - TwoHardErrors, HardActionRecordedC
     - Repair, order of two hard errors
   * - t_ecc_drop_pair
     - 818
     - Twenty-four corrected slots, the last twelve also with corrected action words, are hit back to back at full rate. Every bucket left unfixed was a dropped post, the rest of FIX_DROPS is action posts, and both kinds are dropped. After the action words are rewritten, the registers and the buckets equal the model.
     - TwoPostsDropped, FixDropsMeetC
     - Fix queue
   * - t_ecc_action_clean
     - 819
     - Seven bucket fixes are queued ahead of the fix of a corrected action word, and full-rate keys leave the fixes only the guard slots. A WRITE_ACTION of the word while its fix waits leaves the new word clean, and the registers and buckets equal the model.
     - ActionFixClean
     - Repair
   * - t_ecc_clear_race
     - 820
     - Twenty-four uncorrectable slots (two check bits flipped) are hit at full rate, one event a cycle, and a write of 1 to ECC_STATUS bit 0 is swept over 40 cycle offsets of the stream. Four corrected slots are then made hard errors, so that their later posts are dropped, and 32 keys over them give one corrected event a cycle while a write of 1 to bit 8 is swept the same way. After each offset the registers equal the model with the clear placed before the event that UNC_ADDR or COR_ADDR names, and each offset one cycle later keeps the next event.
     - UncClearMeetsEventC, CorClearMeetsEventC
     - Recording
   * - t_mac_pcp_color
     - 1201
     - A MAC rule, an IPv4 rule and the MAC default action are metered by color-aware policers with ample tokens, and both color maps are written so that neighbouring entries differ. MAC hits sent in pairs that differ only in ``key_i.dscp`` get the same color, the PCP map entry of their PCP. MAC misses follow the PCP map too, and IPv4 hits sent in pairs that differ only in ``key_i.pcp`` follow the DSCP map. Six MAC hits on the MAC policer run short of tokens give green, yellow, yellow, red, red and red by their PCP pre-colors. A PCP map write pushed into a spaced stream of MAC keys of one PCP changes the color once, with the old pre-color before the push and the new one after the completion. Random writes of both maps while MAC and IPv4 keys flow are checked by the model's window.
     - PCP map, DSCP field of MAC keys ignored, PCP field of IP keys ignored, map write in mid-traffic
     - DR-23
   * - t_mac_reserved_kinds
     - 1202
     - The probed buckets of an IPv4, an IPv6 and a MAC partition hold raw-written valid slots of all four kinds in even and odd slots, and the TCAM holds entries of all four kinds, even and odd. The kinds that a profile must not match carry lower rule numbers than the one it matches, so a match of a wrong kind would win. Keys of profiles 0 to 3 then hit their own kind only, and profile 3 keys take the IPv4 fail-safe action with the error flag. Profile 3 copies of MAC keys over the MAC slot and MAC entries, whose action words hold one and then two flipped bits, record no ECC event and post no repair (ECC_STATUS, the counts and FIX_DROPS unchanged, READ_ACTION returns the planted word), increment RSVD_COUNT once per key and set IRQ_STATUS.RESERVED_KEY, which raises ``irq_o`` with its enable and clears by W1C. A MAC key on the same words then records the uncorrectable event, so the plant is live.
     - Kind rules of slots and TCAM entries for every profile, reserved key over flipped action words, RSVD_COUNT, RESERVED_KEY and ``irq_o``
     - DR-24
   * - t_mac_reserved_counts
     - 1207
     - Hits of a MAC, an IPv4 and an IPv6 rule are mixed at full rate under backpressure with profile 3 copies of them and random profile 3 keys, and the IPv4 fail-safe action names a slow color-blind policer. Each rule counts exactly the packets and bytes of its own non-reserved hits, RSVD_COUNT grows by the number of profile 3 keys, every profile 3 result carries the fail-safe action with color 0, and the policer's buckets do not drain. Profile 3 keys alone, sent while the counters are read and cleared, leave every counter at zero and set no COUNTER_SAT.
     - No counter hit and no metering of profile 3 keys, RSVD_COUNT with counter reads
     - Reserved profile
   * - t_mac_reserved_clear
     - 1208
     - Profile 3 keys run at full rate, so a reserved key's result enters the FIFO in every cycle, while IRQ_STATUS.RESERVED_KEY is cleared by W1C 24 times. Every read after a clear finds the bit set, RSVD_COUNT grows by exactly the 800 keys sent, and a clear after the keys have stopped leaves the bit 0.
     - A W1C clear meeting the reserved-key event in one cycle
     - Reserved profile, IRQ_STATUS clear against a set
   * - t_mac_reserved_entry
     - 1209
     - With ``result_ready_i`` held low and only IRQ_ENABLE.RESERVED_KEY set, seven reserved keys are sent one at a time, each behind 0 to 2 IPv4 or MAC keys, so that up to 14 results wait in the FIFO. A watch of every clock cycle finds the handshake of each reserved key and the rise of ``irq_o``, and RSVD_COUNT is read back to back meanwhile. Every reserved key raises ``irq_o`` the same number of cycles after its handshake, whatever the FIFO holds, and with the FIFO empty at most two cycles after ``result_valid_o`` rises. RSVD_COUNT steps once, by one, within one cycle of IRQ_STATUS.RESERVED_KEY, and no held result is taken. After a W1C clear ``irq_o`` falls, and once the results are taken RSVD_COUNT equals the model.
     - RSVD_COUNT and RESERVED_KEY while results are held, at a fixed distance from the handshake
     - Reserved profile, FIFO entry
   * - t_mac_defaults
     - 1203
     - An IPv4, an IPv6 and a MAC rule each hold two flipped check bits in their bank copy. WRITE_DEFAULT of profile 3 (ARG0 5 and 7) and INSERT of profile 3 (ARG0 bits 31:30 set) complete with BAD_ARG. Each of the six default and fail-safe actions is then written with its own ARG0 encoding (bits 0, 1 and 2), and after each write a miss and an error (a hit on the planted slot) of every profile and a profile 3 key must give exactly the actions written so far, so a write that lands in another profile's register shows. ``t_default`` and ``t_fields`` cover the unchanged IPv4 and IPv6 encodings.
     - Six default and fail-safe registers, WRITE_DEFAULT and INSERT of profile 3
     - DR-25
   * - t_mac_ecc_fields
     - 1204
     - A MAC rule that compares every field a MAC slot carries (a source prefix of 40, a destination of 48, an exact EtherType, PCP and mask, VLAN, ingress port and a frame length checker) sits in one slot with a TCAM rule below it. One bit flipped in each field, the two address halves, the unused address bits 127:96 and the check bits gives the linear-search result with the error flag clear and one corrected event, and after a scrub pass the same bit flipped again is repaired by the scrubber alone, which raw reads of all three words confirm. Two bits flipped in each field (a field bit with an unused address bit or a check bit, a destination bit above the 16 gathered ones and a range bit that the rule requires) and a key that matches the slot as stored give the MAC fail-safe action with the error flag at one key and 24 at full rate, except in the state and kind, where the slot no longer matches and the rule below wins. The scrubber then reports each such slot and leaves it as stored, and encoded writes restore it.
     - Corrected and uncorrectable MAC slot fields, repair by the scrubber, uncorrectable slots left as stored
     - ECC outcomes of MAC slots
   * - t_mac_part_profile
     - 1205
     - Partition 0 is set up for IPv4 and SETUP_PARTITION with profile 3 completes with BAD_ARG. Its probed buckets hold slots of kinds 0 and 3 and an IPv6 pair, and IPv4 keys hit the kind 0 slot while IPv6 and MAC keys take their defaults. A change of only the profile completes with PART_NOT_EMPTY while either bank holds a slot in state pending, valid or invalid, leaving PART_CFG as it was, and is taken once both banks are empty. Profile 3 gets BAD_ARG with slots present too. After the change to MAC (PART_CFG 0x5), and later to IPv6 (0x3) and back to IPv4 (0x1), the same slots are hit by keys of the new profile only and keys of the old profile take their default. With no MAC partition left, a MAC insert spills to the TCAM.
     - PART_NOT_EMPTY on a profile change, PART_CFG bits 1 and 2, probing by the new profile
     - Partitions
   * - t_mac_reset
     - 1206
     - MAC rules with prefixes, EtherType ranges, PCP masks and VLANs, and IPv4 rules, are hit at full rate with random backpressure by MAC, IPv4 and profile 3 keys while MAC inserts, a delete, a modify action, a PCP map write, a MAC default write, a MAC partition set-up and a read-and-clear are queued. A reset drops all of them with the outputs quiet. RSVD_COUNT reads 0 in the first cycle after the release, and after the initialization IRQ_STATUS holds INIT_DONE only, PART_CFG is 0 and every default and fail-safe action is zero. After a fresh program the PCP map gives green to every PCP, and the key mix runs again with a command stream.
     - Reset with MAC keys and MAC commands, RSVD_COUNT in the first cycle, PCP map reset
     - Reset requirements
   * - t_udf_extract
     - 1501
     - Each chunk of each profile is configured in turn for 17 cases: anchor L3 at offsets 0, 10, 61, 62 and 63, anchor L4 at offsets 0, 8 and 63, a chunk whose last byte is the last byte of the count and one a byte short, counts 0, 1, 65, 100 and 127, an L4 anchor with ``l4_valid`` 0, L4 offsets 62 and 63 and a disabled chunk. The profile's partition gathers the chunk, and three rules are inserted per case: exact on the chunk at the case's position (a slot), the same with three open bits (the TCAM, above or below it) and exact on 0x0000, which no window byte pair gives. The case's key, its count one either way, its L4 flag inverted, its bytes past the count zeroed and keys of the other profiles must equal the linear search under the configuration. Profile 3 keys take no chunk with every chunk enabled.
     - Every extraction boundary on each profile and chunk, slot and TCAM compare of the chunk, absent chunk against a zero value
     - User-defined fields
   * - t_udf_setup
     - 1502
     - A UDF set of 600 rules with its own chunks is inserted through the engine. 40,000 keys at full rate, nine in ten of them hits and near misses of its rules, meet a command stream in which three commands in eight are SETUP_UDF (the set's chunk or any chunk, profile 3 among them) and the rest are inserts, deletes and random commands. Every result must equal the model before or after each command, and UDF_CFG must read back each configuration after its completion.
     - SETUP_UDF at full rate and between engine commands, BAD_ARG of profile 3 under traffic
     - SETUP_UDF, requests that meet
   * - t_udf_args
     - 1503
     - A UDF insert leaves its value and mask in ARG15 and ARG16. An insert that then writes only ARG0 to ARG14 must take no UDF, so keys with the chunk, with another chunk value and without the chunk all hit it ahead of a later permit, and its raw copies carry UDF bits 0. Value bits outside the mask (bits 0, 7, 15, 16, 24 and 31 alone, on a free and on an installed rule number), a UDF insert on profile 3 and SETUP_UDF of profile 3 complete with BAD_ARG and change no occupancy, directory entry, UDF_CFG or lookup. With bit 29 clear, an ARG15 that is not inside ARG16 is no fault.
     - Stale ARG15 and ARG16, BAD_ARG before RULE_EXISTS, UDF-valid bit clear
     - DR-27
   * - t_udf_raw_tcam
     - 1504
     - An IPv4 entry with a UDF on both chunks and their present bits is written by raw words 0, 1, 3 and 4 and then 2. It stays out of TCAM_OCC and matches no key until word 2 is written, and then matches. Words 0 to 4 read back as the model holds them, word 4 keeps data bits 19:0 only, and words 5 to 7 are refused by both raw commands with the entry unchanged. An IPv6 pair with chunk 0 in the even and chunk 1 in the odd entry is written odd entry first and matches only once the even entry's word 2 is written.
     - Raw write order with the UDF words, fifth TCAM word, word field past the entry
     - DR-29
   * - t_udf_match
     - 1601
     - Each profile has UDF rules on chunk 0 alone, chunk 1 alone and both chunks, on exact values, random bit masks, a zero mask and zero values, in the banks and in the TCAM, beside plain rules on the same addresses and a plain rule of higher priority. Hits, keys one masked bit off, keys whose chunk is absent (a short window, or no L4 header for an L4 anchor) and windows cut exactly at a chunk's last byte give the linear search's result at full rate and in gaps with random ready. A rule that masks an absent chunk never matches, also where its value is 0. SETUP_UDF moves an IPv4 chunk to the L4 header, disables an IPv6 chunk and moves a MAC chunk to offset 63, where it is never present, while keys flow, and UDF_CFG follows the model. Profile 3 gets BAD_ARG and changes no chunk.
     - Both anchors, window counts below, at and above 64, profile 3 keys, SETUP_UDF under traffic, a disabled chunk
     - UDF extraction and match
   * - t_udf_v6
     - 1602
     - IPv6 pairs on chunk 0 alone, chunk 1 alone and both, 32 rules that each mask one of the 32 UDF bits, and two TCAM pairs give the linear search's result for hits and for keys that differ in one bit. One flipped value or mask bit in either half of a pair is corrected, with the event at that half's slot, and repaired. Two flipped bits (two value bits, two mask bits, or one with a check bit) give the fail-safe action with the error flag for a key that matches the pair as stored, and pass over the pair for a key that matched it before. Results, error flags and ECC registers follow the model.
     - Chunk 0 in the first half, chunk 1 in the second, every mask bit, corrected and uncorrectable UDF bits in each half
     - DR-26
   * - t_udf_place
     - 1603
     - Partitions gather chunk 0, the destination with both present bits, the IPv6 source with a chunk 0 bit and a present bit, and MAC chunk 1. UDF rules wildcarded on none, one and two gathered UDF or present bits take 1, 2 and 4 copies, and three wildcards send a rule to the TCAM. A chain of UDF residents makes a new copy move four deep. SETUP_UDF then moves the chunk that a partition gathers while keys flow, and of nine rules inserted after it on one chunk value, the ninth finds their bucket pair full and spills to the TCAM. Delete and modify action of replicated, moved and spilled rules run under full-rate keys, and the counters, the colors of a policed UDF rule and the raw reads of every slot, TCAM entry, directory entry and link follow the model.
     - Replication over UDF and present bits, four moves, spill, delete, modify action, counters and policer
     - UDF placement
   * - t_udf_upsets
     - 1604
     - One and two flipped UDF bits of an IPv4 slot, a MAC slot (value and both mask fields) and each half of an IPv6 pair give the model's result, error flag and ECC events for hits of the rule as installed and as stored, and the slot reads back as stored. Raw writes of a value bit, a mask bit, a present value bit, and a whole chunk mask with its present mask bit in the UDF fields of IPv4, MAC and IPv6 TCAM entries change the match as the model predicts, with no ECC event, and are written back.
     - UDF bits of every slot kind, TCAM UDF value, mask and present bits
     - ECC of UDF bits, TCAM raw writes
   * - t_udf_reset
     - 1605
     - UDF keys of every profile run at full rate with random ready while SETUP_UDF, UDF inserts, a delete, a modify action and a read-and-clear are queued, and a reset drops them with the outputs quiet. A UDF_CFG read in the first cycle after the release gives the reset value, and a key offered in that cycle waits through the initialization and misses. Every UDF_CFG reads as reset, and keys that hit UDF rules on the chunks of before the reset no longer do after the rules are inserted again. With the chunks set up again, keys run against SETUP_UDF and modify actions.
     - Reset with UDF keys and commands, UDF_CFG and a key in the first cycle after the release
     - Reset requirements

The reference model's own self-test (``model_selftest``) runs first in
``make test``. It checks that lookups over placed tables equal the linear search.
Its UDF cases check chunk extraction at every boundary of the count, the
anchors and the offsets, each profile and chunk, the slot and TCAM bits of the
UDF by kind, the forced compares, the rule image over the UDF positions, and
every BAD_ARG case of SETUP_UDF, the insert and the raw TCAM words, with the
expected values worked out by hand from the specification.

Unit testbenches
----------------

The counter and the policer each have a testbench of their own
(``dv/unit/counter`` and ``dv/unit/policer``), which drives the unit's ports
directly and checks every output in its cycle against a reference computed in
the testbench. The counter's reference is plain saturating 64-bit arithmetic,
and the policer's is the metering formulas of the specification on wide
integers.

``make test`` runs each testbench at the chip's size and at every reduced size
at which ``syn/pnr/sizes.mk`` lays the unit out, alone or inside
``fa_lookup_back``. The sizes are taken from that file, so a size whose routed
netlist is proved equal to the RTL is also a size that its testbench passes.
Each run is built in its own folder, ``build/harness/TARGET``, and counts as
one test in the closing line. You can run one alone with ``make -C dv TARGET``.

A reduced unit keeps only the low bits of the rule number or policer index, so
rules or policers that differ only above those bits share a pair or a meter.
Every run therefore starts with a sweep over the whole array of its size:

* The counter writes every pair with counts and flags of its own, hits each
  pair once in another order, reads and clears every pair, and reads them all
  back as zero from the top down.
* The policer writes every meter with rates and bursts of its own, reads the
  full buckets, charges each meter once with a green, yellow or red frame in
  another order, reads every meter again from the top down and clears it.

At a reduced size each pass reaches a pair or meter through another of its
rule numbers or policer indexes. The directed and random parts follow, as
the design guide describes them in the sections "Counter unit" and "Policer
unit". In the random part rule 8191 and policer 1023 use the last word of a
reduced array, and one more rule or policer shares the pair or meter of
another one in use.

.. list-table::
   :header-rows: 1
   :widths: 18 6 16 60

   * - Target
     - Seed
     - Size
     - What it shows
   * - unit-counter
     - 201
     - ``NumPairs=8192``
     - The chip's counter, eight banks of eight macro rows. All 8,192 pairs by encoded and raw-mode writes, raw reads, hits and read-and-clears, then the 2\ :sup:`64`-2 case with a 9,000-byte hit and a read-and-clear at distances 0 to 5, clean and with one flipped bit, carries, saturation in flight, raw-mode writes with one and two flipped bits followed at distances 0 to 6 by a hit, read-and-clear, scrub, raw read or read, one uncorrectable and one corrected word each recorded once under forwarding, and 200,000 random cycles of all seven operations on rules 7, 8, 8191 and 0.
   * - unit-counter-2048
     - 205
     - ``NumPairs=2048``
     - The counter of its own layout, two macro rows a bank. All 2,048 pairs, each reached through all four of its rules, and the same directed and random parts with rule 2055 sharing the pair of rule 7.
   * - unit-counter-1024
     - 203
     - ``NumPairs=1024``
     - The counter of the ``fa_lookup_back`` layout (``CounterPairs=1024``), one macro row a bank. All 1,024 pairs, each reached through four of its eight rules, and the same directed and random parts with rule 1031 sharing the pair of rule 7.
   * - unit-policer
     - 202
     - ``NumMeters=1024``
     - The chip's policer, which is also laid out at this size. All 1,024 meters, then bursts after idle, distances 1 to 6, idle times past the full-fill time and at the elapsed clamp, and 200,000 random cycles on policers 3, 4, 1023 and 0.
   * - unit-policer-128
     - 204
     - ``NumMeters=128``
     - The policer of the ``fa_lookup_back`` layout, one macro row in each RAM. All 128 meters, each reached through four of its eight policer indexes, and the same directed and random parts with policer 131 sharing the meter of policer 3.

Four-state run
--------------

The C++ harness runs in two states on both simulators, so ``make test`` also
runs three SystemVerilog testbenches on the RTL in four states on the second
simulator. ``dv/fourstate/tb_four_state.sv`` (target ``four-state``) covers
every key profile and every opcode, ``dv/fourstate/tb_four_state_engine.sv``
(target ``four-state-engine``) covers the update engine, errors and their
repair, result backpressure and a reset in mid-traffic, and
``dv/fourstate/tb_four_state_udf.sv`` (target ``four-state-udf``) covers the
user-defined fields. All three include ``dv/fourstate/four_state_bench.svh``,
which holds the APB and command tasks, the key builders and the instance of
``fa_acl_top``, and each writes its log to ``build/fourstate``. You run one
alone with ``make -C dv four-state``, ``make -C dv four-state-engine`` or
``make -C dv four-state-udf``.

Every flop and RAM bit starts unknown, and ``key_i`` and the APB address, write
data and strobes are driven unknown whenever they are not in use. In a valid
key every field that its profile does not use is unknown: the EtherType and
PCP of IPv4 and IPv6 keys, address bits 127:32 of IPv4 keys, the address bits
above 47, ports, protocol, DSCP, TCP flags and fragment bits of MAC keys, and
every field but the profile of a key of profile 3. Every key of the other
profiles drives ``window_len`` and ``l4_valid``, and ``l4_offset`` only while
``l4_valid`` is 1. The window bytes below ``window_len`` are known and the
bytes from ``window_len`` on are unknown. The key builders take ``window_len``
from the frame length less a 14-byte Ethernet header, at most 64, with the L4
header at byte 20 of IPv4 keys and byte 40 of IPv6 keys and none in MAC keys,
and ``tb_four_state_udf`` sets the window of each key itself. Every command
writes all 17 argument words, ARG15 and ARG16 included.

Every assertion of the RTL runs, the ``FA_ASSERT_KNOWN`` checks and the
known-value checks of each unit's requests among them. Each testbench fails
when ``key_ready_o``, ``result_valid_o``, ``apb_pready_o``, ``apb_pslverr_o``
or ``irq_o`` is unknown in any cycle from the first assertion of ``rst_ni`` on,
when an output is not low or 0 in reset, when ``apb_prdata_o`` is unknown in
the access phase of a read, when ``result_o`` is unknown while
``result_valid_o`` is high, or when a completion's head or data reads unknown.
A target fails on a failed assertion, on an exit status other than 0, on a
missing simulator and when the log has no closing ``PASS`` line. Every
expected value is worked out from the specification.

========================= ========================== ======== ============
Target                    Testbench                  Cycles   Run time
========================= ========================== ======== ============
``four-state``            ``tb_four_state``          13,835   about 2 s
``four-state-engine``     ``tb_four_state_engine``   84,441   about 11 s
``four-state-udf``        ``tb_four_state_udf``      14,174   about 3 s
========================= ========================== ======== ============

Run times are for one thread, each run alone, with the build of the simulator
included. On a machine under load they took up to three times as long.

Profiles and opcodes
~~~~~~~~~~~~~~~~~~~~

``tb_four_state`` does the following:

* It asserts ``rst_ni`` for four cycles, reads ID, waits for STATUS.INIT_BUSY
  to clear and checks IRQ_STATUS.INIT_DONE.
* It reads the link words of TCAM entries 0, 1, 5, 63, 64, 126 and 127 with
  RAW_LINK_READ. Each must return a link of 0, check bits 0 and neither flag,
  although the flops that hold them start unknown.
* It runs every opcode from 0x00 to 0x18 and the unknown opcode 0x3F, and
  checks the opcode, tag and status of each completion. The reads return the
  action written, the full buckets of a new policer (Tc = CBS·2\ :sup:`24`, Tp =
  PBS·2\ :sup:`24`), and the words written by raw writes to a slot, TCAM entry,
  range checker, directory entry, link word and counter pair that no rule uses.
* Partition 0 gathers IPv4 destination address bits 15:0, partition 1 IPv6
  source address bits 15:0 and partition 2 MAC destination address bits 7:0
  and EtherType bits 7:0. SETUP_PARTITION and WRITE_DEFAULT of profile 3 get
  BAD_ARG. One rule of each of the profiles IPv4, IPv6 and MAC with exact
  addresses is inserted, and hits and misses of the three profiles give the
  rule's action or the profile's default, with the hit flag and rule number.
  Four 64-byte frames on a color-blind policer with 100 committed and 200 peak
  bytes and the lowest rates are colored green, yellow, yellow and red.
* The MAC rule also requires its EtherType, VLAN, ingress port and PCP bit 2,
  and its insert carries all ones in the argument bits that a MAC insert
  ignores. Its action names a color-aware policer with the same buckets. With
  PCP map entry 5 yellow and DSCP map entry 6 red, 80-byte MAC frames of PCP 5
  and 6 are colored yellow and green. MAC keys that differ from the rule in the
  EtherType, PCP or source address take the MAC default, and READ_CNT returns
  2 packets and 160 bytes for the rule.
* A key of profile 3, sent between the MAC keys, takes the IPv4 fail-safe
  action with the error flag and color 0, although that action names the MAC
  policer. RSVD_COUNT then reads 1 and IRQ_STATUS.RESERVED_KEY is set.
* READ_CLEAR_CNT returns 4 packets and 256 bytes for the IPv4 rule, and READ_CNT
  then returns 0. The pair written by RAW_CNT_WRITE is read and cleared with its
  saturation flag and reads back as 0.
* After MODIFY_ACTION of the IPv6 rule and DELETE of the IPv4 rule, the keys
  behind them take the new action and the IPv4 default.
* With CTRL.SCRUB_EN set and a key in flight, one scrub pass ends, and then
  ECC_STATUS, UNC_COUNT, COR_COUNT, HARD_COUNT, FIX_DROPS and TCAM_OCC read 0,
  the IPv6 rule holds two slots of partition 1, the MAC rule one slot of
  partition 2 and no other bank holds a slot, and CMD_COUNT equals the
  completions taken.

Keys are written through the fields of ``fa_key_t`` and the profile values of
``fa_pkg``, so the testbench follows a change of the key layout.

Update engine
~~~~~~~~~~~~~

``tb_four_state_engine`` uses partition 0, gathering IPv4 destination address
bits 15:0, and partition 1, gathering IPv6 source address bits 15:0, with rules
of exact addresses, so that each rule has one copy. The testbench computes h0 and h1 as the specification gives them and
checks them against its table of values. Multiplying by ``x + 1`` in the field
of the hash is a bijection, so for each bucket A of bank 0 and B of bank 1
exactly one gathered value has h0 = A and h1 = B: its low byte *l* solves
``xtime(l) ^ l = A ^ B`` and its high byte is ``l ^ A``. The testbench gives each
rule the gathered value of the bucket pair it needs in destination bits 15:0
and its rule number in bits 28:16.

On every result it takes, the testbench checks the order and value, that the
result was held while ``result_valid_o`` was high and ``result_ready_i`` low,
and that it was valid 21 cycles after its key's handshake when every earlier
result had been taken by then, and never earlier. In every cycle ``key_ready_o``
must be low while 25 keys are outstanding, and a key must not be accepted
before CTRL.ENABLE is written after a reset. The run does the following:

* *Relocation.* Eight rules fill the sink pair (buckets 0x30 and 0x31), and 24
  rules then build a chain from its far end, each rule landing in the bucket
  with room or the lower load as the placement rules give. The chain holds r1
  in bucket 0x20 of bank 0 with its other bucket 0x22, r2 in 0x22 with 0x23, r3
  in 0x23 with 0x24 and r4 in 0x24 with 0x25, and every other resident of those
  buckets has its other bucket full or on the search path. Each insert
  completes with DONE, and RAW_SLOT_READ of word 2 finds its copy at the slot
  that the placement rules give, valid, of kind 0 and with the other bucket in
  ``alt_bucket``. A new rule on buckets 0x20 and 0x21, which are both full, then
  has one path, r4 to bucket 0x25, r3 to 0x24, r2 to 0x23 and r1 to 0x22, four
  moves deep. Keys on r1 to r4 and on fillers run at full rate while it is
  placed, and each gives its rule's result. Key cycles lost to guard slots are
  at least 64 cycles apart, and GUARD_COUNT grows by their number. After the
  insert the five copies are at the slots the search gives, each moved copy
  with the bucket it left in ``alt_bucket``, each directory entry's ``head``
  names the new slot, BANK_OCC reads 16 for banks 0 and 1, and keys on all five
  rules hit.
* *IPv6 pair move.* Four IPv6 rules fill the sink pair of partition 1 (buckets
  0x98 and 0x99), a resident on buckets 0x90 and 0x92 takes slots 0 and 1 of
  bucket 0x90 in bank 2, and fillers close the rest of 0x90 and bucket 0x91 in
  bank 3. A new IPv6 rule on 0x90 and 0x91 then moves the resident whole to
  slots 0 and 1 of bucket 0x92 and takes its place, while keys on the resident,
  the fillers and r1 run at full rate. Each half of both pairs is checked by
  RAW_SLOT_READ (kinds 1 and 2, one rule number, the other bucket), the
  directory heads follow, BANK_OCC reads 8 and 10 for banks 2 and 3, and keys
  on both rules hit.
* *TCAM spill.* A ninth rule on the sink pair, whose residents all have their
  other bucket on the path, goes to TCAM entry 0. TCAM_OCC reads 1, the
  directory entry's ``head`` names the entry, and a key hits the rule.
* *Range checkers.* A rule with source ports 1 to 65534 (30 prefixes, above a
  RANGE_LIMIT of 8) and frame lengths 64 to 1518 takes checkers 0 and 1, which
  RAW_RANGE_READ returns with their bounds, field and a count of 1. The
  directory entry names both, and the slot's ``range_req`` is 3. Keys with
  source port 0 or 65535 or a 63-byte frame miss, keys at 65534 and 1518 bytes
  hit, and READ_CNT returns 2 packets and 1,582 bytes. DELETE writes both
  checkers off.
* *Checker exhaustion.* Sixteen rules with frame length ranges of their own
  (60 - *i* to 200 + *i*) take checkers 0 to 15 with a count of 1 each. A
  seventeenth gets NO_RANGE and leaves its directory entry free, and an
  eighteenth with the range of the first shares checker 0, whose count becomes
  2. BANK_OCC of bank 0 reads 33, and keys at the edges of the shared range
  hit or miss.
* *Backpressure.* 400 keys are offered at full rate while ``result_ready_i`` is
  low for stretches of 1 to 90 cycles. No operation waits, so ``key_ready_o``
  must be high exactly when fewer than 25 keys are outstanding, and at least
  one key must wait on the credits. READ_CNT of three rules then returns their
  hits and 64 bytes for each.
* *Lookup errors.* A flipped check bit in the slot of a live rule, planted by a
  raw-mode RAW_SLOT_WRITE, gives the rule's result, one corrected event of
  source slot with the slot's address, and a repair within 200 cycles, after
  which RAW_SLOT_READ returns the original check bits with no flag. Two
  flipped check bits in a filler's slot give the IPv4 fail-safe action with
  the error flag, one uncorrectable event of source slot, no count, and no
  change to a key of another rule in the same bucket.
* *Scrubber.* One flipped bit is planted in a slot (``alt_bucket`` bit 0 of a
  filler in bucket 0x23), and one flipped bit and two flipped bits each in an
  action word (0x50 and 0x60) and a counter pair (rules 0x70 and 8). These
  are written encoded first, so that the stored check bits are known. The
  uncorrectable slot of the lookup errors stays in bucket 0x20.
  One pass adds three events to each of COR_COUNT and UNC_COUNT, records the
  slot of bucket 0x23 as the first corrected event and the pair of rule 8 as the
  first uncorrectable one (the pair is read 24 scrub reads before bucket 0x20,
  more than its event can lag behind in the counter's stream), with MORE set,
  leaves the single errors clean with their original check bits and the
  double ones uncorrectable, and rewrites the uncorrectable pair with its
  error flag, so that READ_CNT returns it with UNCORRECTABLE. The second pass
  reads action words and counter pairs 256 to 511, so it adds no corrected
  event and one uncorrectable event for the slot.
* *Walk.* One flipped bit and two flipped bits are planted in link words 2 and
  7 and in directory entries r1 (an installed rule) and 5 (free). The walk runs
  past entry 96 and adds two events to each count, with link 2 recorded first
  as corrected and directory entry 5 as uncorrectable, both with MORE. The
  single errors then read clean with their original check bits, r1's entry
  still names its copy, and the double ones are stored as written.
* *Hard error.* With scrubbing off no pass ends, so a repaired bucket stays
  listed. A flipped check bit in r2's slot is met by a key, recorded and
  repaired, and the same flip planted again and met by a second key is
  recorded as a hard error: HARD_COUNT reads 1, HARD_ADDR names bucket 0x23
  with bank 0, IRQ_STATUS.HARD_ERROR is set, both lookups are counted in
  COR_COUNT, and the slot is left corrected.
* *Corrected action word.* A flipped check bit in the action word of r1, planted
  by a raw-mode WRITE_ACTION, gives r1's result with its action, one corrected
  event of source action with the action index, and a repair within 200 cycles,
  after which READ_ACTION returns the original check bits with no flag.
* *Errors met by commands.* DELETE of the rule whose slot is uncorrectable
  completes with ECC, kind SLOT and the slot's address, clears the slot to all
  zeros and lowers BANK_OCC by one, and a key of the rule then misses. DELETE
  and MODIFY_ACTION of rule 5, whose directory entry is uncorrectable, complete
  with ECC, kind DIRECTORY. MODIFY_ACTION of r1, whose entry the walk repaired,
  completes with DONE and keys of r1 take the new action. None of these records
  an ECC event.
* *TCAM fill.* 127 more rules on the sink pair spill to TCAM entries 1 to 127
  in order, the last with its directory ``head`` at entry 127. The next rule
  gets TABLE_FULL and leaves its directory entry free, TCAM_OCC reads 128, and
  keys on the first and last spilled rules hit while a key of the refused rule
  misses.
* *Reset in mid-traffic.* With keys at full rate, an insert running
  (STATUS.ENGINE_BUSY), two commands queued and a read in its access phase,
  ``rst_ni`` is asserted a quarter period after a clock edge, held for four
  cycles and released a quarter period after an edge, with a key and a read
  of CTRL already offered. The read's access phase is held with
  ``apb_pready_o`` low on the first edge that samples ``rst_ni`` high and
  completes on the second, in the first cycle after the reset ends, with 0. A
  read of STATUS back to back returns 0x00000001. The key is not accepted
  until the initialization has ended and CTRL.ENABLE is written, and then
  misses with the all-zero IPv4 default. No result of a key accepted before the
  reset appears and no completion of the lost commands is posted: CPL_HEAD,
  CMD_COUNT, IRQ_STATUS, ECC_STATUS, UNC_COUNT, COR_COUNT, GUARD_COUNT,
  TCAM_OCC, SCRUB_STATUS, WALK_STATUS, PART_CFG[0] and every BANK_OCC read their
  reset values, RANGE_LIMIT reads 8, and the directory entries of the new rule
  and of the lost insert are free, with the new rule's counter pair at 0.

User-defined fields
~~~~~~~~~~~~~~~~~~~

``tb_four_state_udf`` computes each key's chunks from the chunk settings as
the specification gives them and each result as the linear search over the
rules it has installed, all with exact addresses. It reads every UDF_CFG
register after reset, after the set-up and after each later SETUP_UDF. The run
does the following:

* Two keys before any set-up find every chunk disabled and take the defaults.
* Partition 0 (IPv4) gathers UDF positions 346 to 352, 362 to 368, 378 and
  379, which are bits 6:0 of both chunks and both present bits. Partition 1
  gathers IPv6 source address bits 15:0 and partition 2 MAC destination
  address bits 15:0.
* The chunks are set up as follows, and SETUP_UDF of profile 3 gets BAD_ARG.

  ======== ===== ======== ====== ========================================
  Profile  Chunk Anchor   Offset Note
  ======== ===== ======== ====== ========================================
  IPv4     0     L3       0
  IPv4     1     L4       2      L4 destination port
  IPv6     0     L4       0      L4 source port
  IPv6     1     L3       63     Never present, moved to 62 under keys
  MAC      0     L3       6
  MAC      1     L4       63     Disabled, enabled later at L4 offset 0
  ======== ===== ======== ====== ========================================

* The rules are inserted with ARG0 bit 29, ARG15 and ARG16. Rule 40 (IPv4,
  both chunks exact) takes one slot in bank 0, rule 41 (IPv4, mask 0xFF00 on
  chunk 1 only) has too many wildcards for partition 0 and takes TCAM entry 0,
  rule 45 (IPv4, with a UDF in ARG15 and ARG16 but bit 29 clear) has no UDF and
  takes entry 1, rule 50 (IPv6, both chunks exact) takes a slot pair in bank
  2, and rules 60 (MAC, mask 0xFFF0 on chunk 0) and 61 (MAC, mask 0x00FF on
  chunk 1) take slots in bank 4. An insert with a value bit outside its mask
  gets BAD_ARG.
* RAW_SLOT_READ returns the three words of the slots of rules 40, 50 (both
  halves) and 60 as the slot format and the contents table give them, with
  the UDF in its kind's bits and only the check bits left unchecked.
  RAW_TCAM_READ returns words 0 to 4 of entry 0, with ``udf_mask[33:14]`` in
  word 4, and word 4 of entry 1 as 0.
* IPv4, IPv6 and MAC keys hit, miss because a chunk differs, pass a differing
  chunk under the mask, and miss because a chunk is absent: windows of 0 and
  1 bytes, a window one byte short of a chunk's last byte and one that just
  holds it, no L4 header for an L4 anchor, a disabled chunk and a chunk at
  offset 63. Windows of 64, 100 and 127 bytes are taken as 64.
* Two SETUP_UDF commands run while keys flow at full rate. The first moves
  IPv6 chunk 1 from offset 63 to 62, which turns misses of rule 50 into hits.
  The second moves IPv4 chunk 0, which partition 0 gathers, from byte 0 to
  byte 4, which moves keys from rule 40 in the banks to rule 41 in the TCAM.
  A key accepted before the CMD write must take the old result and a key
  accepted after the completion is read the new one. Between the two, each key
  may take either, but no key takes the old result after one took the new one,
  and both must be seen.
* READ_CNT of each hit rule returns its hits and bytes, TCAM_OCC reads 2 and
  BANK_OCC reads 1, 2 and 2 for banks 0, 2 and 4 and 0 for the others.

Figures measured
----------------

``t_latency`` prints the latency histogram of every result whose key saw
``result_ready_i`` high. ``t_throughput`` prints the rules and slots of the
loaded table, the keys per offered cycle at full load, the lost cycles, guard
slots and closest spacing of lost cycles under the update stream, the number of
waiting keys at 57 % load, the commands of each kind with the inserts that
relocated copies, the mean and worst insert time at 57 % and at full load, and
the latency histogram. The requirements set no target for the insert time.
With the depth-first search in the RTL, MAC rules in a partition of their own
and a UDF on every fifth rule, ``t_throughput`` (seed 112, run alone from
``build/harness/fa_tb`` after ``make -C dv build``) measured these insert times
on the table at 70 %:

========== =============== ===============
Key load   Mean (cycles)   Worst (cycles)
========== =============== ===============
57 %       240.6           697
100 %      765.3           2,002
========== =============== ===============

At full load the engine gets only the guard slot, one cycle in 64, so an insert
takes several times longer than at 57 %.

Completion bounds
~~~~~~~~~~~~~~~~~

The ``t_cmd_bound_*`` tests of ``make test`` measure each command from its push
to the rise of ``irq_o``, which is at or above the time from its pop to its
completion, with keys at full rate. The bounds are those of the design guide
("Completion bounds"), and each test fails above them. The insert with two
exhausted searches took about 1,860 operation slots of 64 cycles, as two
searches of 849 reads each and the rest of the insert would.

======================================================= ====================== ==== ========== ==========
Command                                                 Test                   Seed Cycles     Bound
======================================================= ====================== ==== ========== ==========
INSERT, two exhausted searches and a TCAM spill         ``t_cmd_bound_insert`` 701  118,891    24,984,338
INSERT of 64 copies rolled back after its second check  ``t_cmd_bound_insert`` 701  43,859     24,984,338
DELETE of a rule in four TCAM entries                   ``t_cmd_bound_insert`` 701  1,004      71,244
MODIFY_ACTION of 127 copies                             ``t_cmd_bound_walks``  702  37,876     71,244
DELETE of 127 copies                                    ``t_cmd_bound_walks``  702  37,884     71,244
Slowest other opcode (RAW_SLOT_WRITE)                   ``t_cmd_bound_other``  703  147        5,780
======================================================= ====================== ==== ========== ==========

The worst insert of the design guide, 64 copies that each take an exhausted
search and four moves in every partition, is not built. The tests build an
exhausted search, 64 copies and a roll-back, each in a command of its own. A
copy that needs both an exhausted search and four moves, and a roll-back of a
rule spilled to the TCAM (whose entries carry no code, so no upset of the
bank macros reaches its second check) are beyond them.

Table fill
----------

The fill target is measured on the generator's 8,192-rule sets. The three ACL
sets (seeds 1, 2 and 3) run in ``make test`` as ``t_fill_acl_1``, ``t_fill_acl_2``
and ``t_fill_acl_3``, which take two to three minutes each. ``make fill`` in
``dv/`` runs the model's fill tool (``build/harness/fa_fill``, source
``dv/gen/fa_fill_main.cpp``) on the three ACL sets and on one firewall and one
IP-chain set (seed 1), a MAC, a mixed and a UDF set (seed 1), and then the
top-level tests ``t_fill_firewall``, ``t_fill_ipchain``, ``t_fill_mac``,
``t_fill_mixed`` and ``t_fill_udf``, which have no target.

In the ACL style 90 % of the rules are IPv4. Source prefixes are /32, /28,
/24, /16 or /0 and destination prefixes /32, /24, /20, /16 or /8, below 48
site prefixes. Nine rules in ten name TCP or UDP, and of those 65 % name a
service port as destination port, and 10 % take 1024-65535 as source port.
The firewall style has far more address wildcards (a source /0 in 35 % of
the rules), and the IP-chain style mostly host addresses.

The MAC style holds MAC rules only. Source addresses are exact hosts (35 %),
OUI prefixes /24 (25 %) or any, and destination addresses exact hosts (45 %),
OUI prefixes (30 %) or any, the hosts drawn from 512 addresses below 32
unicast OUIs. One destination in twenty is the broadcast address, the IPv4
multicast prefix /25 or the IPv6 multicast prefix /16. Over half of the rules
name one EtherType (IPv4, ARP, IPv6, VLAN, MPLS, LLDP, EAPOL, PTP or FCoE), 15 %
a range such as 0 to 0x05DC or 0x0600 to 0xFFFF, and the rest any. A VLAN is
named in 30 % of the rules, a PCP value or its top bit in 20 % and an ingress
port in 15 %. The mixed style draws MAC rules (40 %), IPv6 rules (10 %) and
IPv4 rules, the IP rules in the ACL style. The keys of ``t_fill_mac`` and
``t_fill_mixed`` include random keys of all four profiles, and RSVD_COUNT and
IRQ_STATUS.RESERVED_KEY are compared with the model at the end.

The UDF style mixes plain ACL rules (40 %) with rules on tunnel identifiers and
fields behind a header. Half of those are IPv4 rules on UDP port 4789 between
tunnel endpoints with a VXLAN VNI from a pool of 256, the chunks taken 12 and
14 bytes behind the L4 header. A quarter are IPv6 rules on protocol 47 with a
GRE key from a pool of 128, the chunks taken 4 and 6 bytes behind the L4
header. The rest are MAC rules on EtherType 0x8847 with an MPLS label from a
pool of 128 in the chunk at the L3 start and the first bytes of the inner IPv4
header in the chunk 4 bytes behind it. Most of the rules compare their field
exactly, and the others take a bit mask that leaves low bits, one chunk or the
whole UDF open. ``t_fill_udf`` programs the set's chunks with SETUP_UDF, and
its keys carry windows as a parser fills them (an L4 header at 20 bytes or
further behind options for IPv4, at 40 for IPv6, none for MAC keys, and now
and then no L4 header or a short frame). The planner treats the 34 UDF gather
positions like any other.

Software plans the table before it inserts, as the model's planner does
(``plan_table`` in ``dv/model/fa_placement.cpp``):

* RANGE_LIMIT is the lowest of 1, 2, 4 and 8 at which the distinct ranges that
  the set puts on checkers leave four checkers free. A range on a checker costs
  one copy where its prefixes cost one copy each.
* Rules are grouped by a lower bound on the prefix length of one address field,
  which projects their field-length combinations as in "Improving Packet
  Classification by Projected Tuple Pruning" (section 3). The rules that name
  no address at all form one more group of each profile. Sequential forward
  selection, as in "DBS: A Bit-level Heuristic Packet Classification Algorithm
  for High Speed Network" (section 3.2), gives each group candidate mask vectors
  that minimize its largest block while it keeps its rules within two
  wildcards. For the group without an address the selection may take any
  position that one of its rules holds exact, so that it can reach the
  EtherType, VLAN, PCP and ingress port bits, which most of these rules leave
  open.
* The partitions of each profile take the candidates with which the model's own
  placement fits the most rules of the list before the first refused insert.
  Each partition is chosen in turn against the others until no change helps.

The fill tests program RANGE_LIMIT, the four partitions, the actions and the
defaults, and then push INSERT commands in list order until the first insert
that is refused. Every completion is compared with the model, including its
status. At the end BANK_OCC and TCAM_OCC must equal the model's, the figure is
taken from BANK_OCC, and 3,000 keys around the installed rules are checked on
the full table. An ACL fill test fails when less than 75 % of the slots are in
use. ``t_fill`` runs the ACL set of its own seed with the same check. Both the
tool and the tests print the refused rule and its cause, the TCAM entries and
checkers, the rules per partition and the largest block (copies that share one
bucket pair) of each partition, the rules that went to the TCAM by cause, and
the copies per rule.

The figures below come from the fill tool with the depth-first relocation
search of the interface specification.

.. list-table::
   :header-rows: 1
   :widths: 14 8 12 14 14 38

   * - Set
     - RANGE_LIMIT
     - Rules in
     - Slots in use
     - TCAM entries
     - Rules in the TCAM
   * - ACL, seed 1
     - 1
     - 5,398
     - 7,251 (88.5 %)
     - 128
     - 72 fit no partition, 29 met full bucket pairs
   * - ACL, seed 2
     - 1
     - 5,304
     - 6,938 (84.7 %)
     - 128
     - 52 fit no partition, 51 met full bucket pairs
   * - ACL, seed 3
     - 1
     - 4,790
     - 6,314 (77.1 %)
     - 128
     - 85 fit no partition, 11 met full bucket pairs
   * - Firewall, seed 1
     - 4
     - 1,392
     - 2,830 (34.5 %)
     - 128
     - 80 fit no partition, 20 met full bucket pairs
   * - IP-chain, seed 1
     - 1
     - 5,587
     - 7,402 (90.4 %)
     - 128
     - 51 fit no partition, 44 met full bucket pairs
   * - MAC, seed 1
     - 1
     - 1,175
     - 2,202 (26.9 %)
     - 128
     - 113 fit no partition, 15 met full bucket pairs
   * - Mixed, seed 1
     - 2
     - 1,694
     - 2,837 (34.6 %)
     - 128
     - 81 fit no partition, 45 met full bucket pairs
   * - UDF, seed 1
     - 1
     - 2,943
     - 4,457 (54.4 %)
     - 128
     - 85 fit no partition, 11 met full bucket pairs

Every first refusal is TABLE_FULL with the TCAM full. All three ACL sets meet
the target of 75 %, seed 3 by the smallest margin. Most of its TCAM holds rules
that no partition can take, IPv4 rules with a source /0 and a destination /8 to
/20 and IPv6 rules with a source /0, which take an entry pair each. Because
copies count, the share of slots in use also depends on how many copies a plan
gives each rule, and plans that fit about as many rules can differ by several
points. The planner therefore maximizes the rules that fit, not the slots in
use.

The MAC and mixed sets fill far less, because one MAC rule in ten has no
address prefix at all and is exact only in its EtherType, VLAN, PCP or ingress
port, and such rules fill the TCAM early. The planner offers a partition for
these rules, but with seed 1 of both sets the joint choice takes none of its
candidates, so the figures above are unchanged. Such a partition takes the
place of one that gathers address bits and holds few rules. Most rules without
an address name one of the nine EtherTypes of the generator or nothing that a
partition can gather, and rules that agree in every gathered bit share one
bucket pair of eight slots. It also draws MAC rules with an address whose
copies tie, because the engine then takes the less occupied partition.

Formal proofs
-------------

``make formal`` runs the proofs below, the SECDED codes at their full widths
and the other units at small sizes, and then the same properties as concurrent
assertions in the simulator. The document "Formal
proofs" gives each wrapper, its assumptions and the reason for each bound.

.. list-table::
   :header-rows: 1
   :widths: 16 18 44 22

   * - Job
     - Unit
     - What it shows
     - Bound
   * - flow_prove
     - fa_slot_arbiter, fa_result_fifo
     - No key is dropped, duplicated or reordered under any backpressure, each result leaves at latency 21 once the earlier ones are taken, credits follow N(t), no key waits for a credit at full rate, and an operation gets S1 within 64 cycles.
     - Unbounded (k-induction)
   * - counter_bmc
     - fa_counter
     - Reads, ECC events and saturation match a shadow pair of one rule over every forwarding distance.
     - 12 cycles
   * - search_prove
     - fa_place_search
     - A found path has at most four moves, starts in A or B and names each bucket once per bank. Each move goes to the alternate bucket that its named slot gives, and a move of an IPv6 pair names the pair's even slot, as the move proof assumes.
     - Unbounded (PDR)
   * - placer_bmc
     - fa_slot_placer, fa_place_move
     - Single-copy requests change only their own slots, and the search is started only when idle.
     - 12 cycles
   * - move_prove
     - fa_place_move
     - For every path of up to four moves, following one freely chosen resident with every other slot read as a free value: make before break (an IPv6 pair moves whole), a live copy of every resident in every cycle, untouched slots written back, each bucket of a path written once and never from a stale image, and the placement done with its last write within the design guide's operation count.
     - Unbounded (k-induction of depth 12)
   * - move_cover
     - fa_place_move
     - Paths of none to four moves complete, and an IPv6 pair is moved.
     - 54 cycles
   * - secded_CODE_rowN, secded_CODE_prove
     - fa_secded_enc, fa_secded_dec
     - For each of the six codes, with any data: the encoder and the package function give the table's check bits, a word with no flip is clean, every single flip of a data or check bit is corrected to the original data, and every double flip is uncorrectable with the data as stored.
     - No registers (2 steps)
   * - secded_CODE_cover
     - fa_secded_dec
     - A clean word, a single flip in a data and in a check bit, and double flips in two data bits, a data and a check bit and two check bits are reached.
     - 2 steps

Not covered yet
---------------

Design review findings DR-3, DR-12 and DR-21, and the timing part of DR-16,
are checked by synthesis, so the top-level tests do not cover them.

The completion bounds of the design guide allow one fix of 16 operations and
one walk step ahead of every command, but the ``t_cmd_bound_*`` tests build no
fix during their commands, so the fix and walk allowance is exercised only by
``t_ecc_stuck_bit``, whose fixes are of one bank.

An insert whose own entry fails at a move is covered only when the moved copy
is the head of the list (``t_move_own_entry_upset``).

The upsets of the top-level tests are made in the bank and directory macros,
and their outcome is checked against the model wherever they land. The steps
that they reach are these:

* Slot reads: the check and write passes of delete and modify action, the
  search and the check before a move, the verify walk (``t_cleanup_uncorrectable``),
  the second check of an insert and its roll-back.
* Link reads: the check and write passes of delete and modify action
  (``t_upset_delete_link``, ``t_upset_modify_link``), the PREPEND, the verify
  walk, the second check, the clean-up walk and the roll-back of an insert
  (``t_upset_insert_link``), and the three link reads of a move, of the moved
  copy's own word and of the words of its previous and next copies
  (``t_upset_move_own_link``, ``t_upset_move_prev_link``,
  ``t_upset_move_next_link``).
* Directory reads: the PREPEND and MOVE of an insert (``t_insert_dir_upset``,
  ``t_move_own_entry_upset``), and the entry of a resident whose head copy a
  move relocates (``t_upset_move_head_entry``), and the start of every walk
  over a copy list (``t_dir_upset_*``). The first read of a command meets only
  entries written uncorrectable by a raw-mode write (``t_dir_uncorrectable``).

The clean-up walk meets one injected upset per insert, so the choice between
several errors in one walk is checked only in the model's self-test.

The cover point ``CplBackpressure`` of the update engine counts a command that
waits on a full completion queue, which ``t_cpl_backpressure`` brings about.

The top-level tests drive the window bytes from ``window_len`` on with random
values, never with unknown values, because the simulator has two states.

DR-5 needs a policer left idle for longer than its full-fill time at the lowest
rate, which is about 2\ :sup:`32` cycles. That is too long to simulate at the
top level, where the time counter cannot be preset. The policer unit
testbench (``dv/unit/policer``, run by ``make unit-policer``) covers it. It
presets the policer's time register to skip idle times past the full-fill time
and around the elapsed clamp of 2\ :sup:`32`-1 cycles.
