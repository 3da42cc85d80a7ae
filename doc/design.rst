Futtsu-ACL design guide
=======================

Futtsu-ACL is one in-order lookup pipeline in a single clock domain. The
pipeline does not stall. In every cycle the slot arbiter at its head places
one item into stage S1: a key, an operation of the update engine, a
scrub read or a bubble. Every structure that a lookup reads is written only by
an operation that travels down the same pipeline and writes at the stage where
lookups read that structure. A key ahead of an operation therefore sees the old
state everywhere and a key behind it sees the new state everywhere, which is
the ordering rule of the Futtsu-ACL interface specification (section
"Ordering"). When you add a structure
that lookups read, you keep this rule by writing it from an operation at its
read stage and from nowhere else.

Every word that holds table or counter state carries a SECDED code. Lookups and
scrub reads decode every word they read, so a single flipped bit never changes
a result, and the update engine writes the corrected word back. A word with two
flipped bits is uncorrectable and gives the fail-safe action, the error flag and
an error report.

This guide describes the RTL as it stands. What is seen at the ports and
registers is fixed by the interface specification, and this guide does not
repeat it.

Units
-----

All modules use the package ``fa_pkg`` (``rtl/fa_pkg.sv``) for widths, structs
and enums, and the assertion macros of ``rtl/fa_assert.svh``. The file list is
``rtl/fa_acl.f``.

======================== ===================== ==================================================== ===========================
Module                   Instantiated in       Function                                             File
======================== ===================== ==================================================== ===========================
``fa_acl_top``           None                  Connects the units below                             ``rtl/fa_acl_top.sv``
``fa_rst_sync``          ``fa_acl_top``        Two-flop reset synchronizer                          ``rtl/fa_rst_sync.sv``
``fa_secded_enc``        several               Check bits of one word                               ``rtl/fa_secded_enc.sv``
``fa_secded_dec``        several               Syndrome, correction and outcome of one word         ``rtl/fa_secded_dec.sv``
``fa_host_if``           ``fa_acl_top``        APB4 completer, queues and scrubber                  ``rtl/fa_host_if.sv``
``fa_apb_regs``          ``fa_host_if``        Register map, interrupt, ECC event recording         ``rtl/fa_apb_regs.sv``
``fa_cmd_queue``         ``fa_host_if``        16-deep command queue on a single-port RAM           ``rtl/fa_cmd_queue.sv``
``fa_cpl_queue``         ``fa_host_if``        16-deep completion queue in flops                    ``rtl/fa_cpl_queue.sv``
``fa_scrubber``          ``fa_host_if``        Bucket, action and counter pointers of scrub reads   ``rtl/fa_scrubber.sv``
``fa_update_engine``     ``fa_acl_top``        Connects the engine's units                          ``rtl/fa_update_engine.sv``
``fa_op_port``           ``fa_update_engine``  Turns, operation port, slot encoders, occupancy      ``rtl/fa_op_port.sv``
``fa_init_walker``       ``fa_op_port``        Clears the tables after reset                        ``rtl/fa_init_walker.sv``
``fa_fix_queue``         ``fa_update_engine``  Fix queue, duplicate filter and hard-error table     ``rtl/fa_fix_queue.sv``
``fa_fix_seq``           ``fa_update_engine``  Fix sequence: reads and write-backs of one entry     ``rtl/fa_fix_seq.sv``
``fa_cmd_exec``          ``fa_update_engine``  Routes the commands that are not rule commands       ``rtl/fa_cmd_exec.sv``
``fa_table_cmd``         ``fa_cmd_exec``       Table and raw commands, unknown opcodes              ``rtl/fa_table_cmd.sv``
``fa_meter_cmd``         ``fa_cmd_exec``       Counter, policer and DSCP map commands               ``rtl/fa_meter_cmd.sv``
``fa_rule_seq``          ``fa_update_engine``  Insert, delete and modify action                     ``rtl/fa_rule_seq.sv``
``fa_insert_seq``        ``fa_rule_seq``       Steps of an insert from the plan to its status       ``rtl/fa_insert_seq.sv``
``fa_copy_walk``         ``fa_rule_seq``       Checks and changes the copies of one rule            ``rtl/fa_copy_walk.sv``
``fa_rule_dir``          ``fa_update_engine``  Rule directory, copy links, directory and link walk  ``rtl/fa_rule_dir.sv``
``fa_range_planner``     ``fa_update_engine``  Range expansion and checker reference counts         ``rtl/fa_range_planner.sv``
``fa_copy_gen``          ``fa_update_engine``  Partition ranking, copies and TCAM entries           ``rtl/fa_copy_gen.sv``
``fa_rule_image``        ``fa_copy_gen``       Gather image and slot and TCAM contents of a rule    ``rtl/fa_rule_image.sv``
``fa_slot_placer``       ``fa_update_engine``  Placement requests, bucket choice, search reads      ``rtl/fa_slot_placer.sv``
``fa_place_search``      ``fa_slot_placer``    Depth-first relocation path search                   ``rtl/fa_place_search.sv``
``fa_place_move``        ``fa_slot_placer``    Path execution and single-slot bucket writes         ``rtl/fa_place_move.sv``
``fa_bucket_summary``    ``fa_slot_placer``,   Free, movable and alternate slots of two buckets     ``rtl/fa_bucket_summary.sv``
                         ``fa_place_move``
``fa_tcam_space``        ``fa_op_port``        TCAM occupancy and lowest free entry and pair        ``rtl/fa_tcam_space.sv``
``fa_lookup_front``      ``fa_acl_top``        Stages S1 to S5                                      ``rtl/fa_lookup_front.sv``
``fa_slot_arbiter``      ``fa_lookup_front``   Key handshake, credits, guard, S1 selection          ``rtl/fa_slot_arbiter.sv``
``fa_range_check``       ``fa_lookup_front``   16 range checkers                                    ``rtl/fa_range_check.sv``
``fa_udf_extract``       ``fa_lookup_front``   UDF chunk configurations and extraction              ``rtl/fa_udf_extract.sv``
``fa_key_builder``       ``fa_lookup_front``   Address lanes and common lane                        ``rtl/fa_key_builder.sv``
``fa_partition_index``   ``fa_lookup_front``   Partition set-up, gather and bucket hash             ``rtl/fa_partition_index.sv``
``fa_rule_bank``         ``fa_lookup_front``   One bank of 256 buckets, eight instances             ``rtl/fa_rule_bank.sv``
``fa_slot_compare``      ``fa_lookup_front``   Match of one decoded slot, 32 instances              ``rtl/fa_slot_compare.sv``
``fa_lookup_back``       ``fa_acl_top``        Stages S3 to S20 and the result port                 ``rtl/fa_lookup_back.sv``
``fa_counter``           ``fa_lookup_back``    8,192 packet and byte counter pairs                  ``rtl/fa_counter.sv``
``fa_policer``           ``fa_lookup_back``    1,024 two-rate three-color meters, DSCP map          ``rtl/fa_policer.sv``
``fa_policer_refill``    ``fa_policer``        Refill of one bucket, two instances                  ``rtl/fa_policer_refill.sv``
``fa_policer_loop``      ``fa_policer``        Precompute and loop stage of the meter               ``rtl/fa_policer_loop.sv``
``fa_tcam``              ``fa_lookup_back``    128-entry overflow TCAM and its minimum tree         ``rtl/fa_tcam.sv``
``fa_merge``             ``fa_lookup_back``    Lowest rule number, lowest failing slots, bank mask  ``rtl/fa_merge.sv``
``fa_action_table``      ``fa_lookup_back``    Action RAM and decoder, default and fail-safe        ``rtl/fa_action_table.sv``
                                               actions, result, events and fix posts
``fa_result_fifo``       ``fa_lookup_back``    25-entry result FIFO                                 ``rtl/fa_result_fifo.sv``
``fa_ram_sp``            several               Single-port RAM wrapper                              ``rtl/fa_ram_sp.sv``
``fa_ram_1r1w``          several               One-read one-write RAM wrapper                       ``rtl/fa_ram_1r1w.sv``
======================== ===================== ==================================================== ===========================

Codes
-----

Every code is a linear Hsiao SECDED code. The check bits are the product of a
check matrix and the data over GF(2). Every data column has odd weight of at
least 3 and appears once, and check bit *j* has the unit column 1 << *j*, so
an all-zero word is a codeword and the zeros that the init walker writes decode
as clean. The columns are constant tables. ``rtl/gen/fa_ecc_matrix.py`` picks
them, weight 3 first and each column so that the heaviest row stays as light as
possible, and writes ``rtl/fa_ecc_matrix.svh`` (included by ``fa_pkg``), the
reference model's header and the check matrices of the interface specification
(section "Check matrices"). All three outputs are committed with the generator
and say that they are generated. ``make gen-check``, part of ``make lint``,
checks that they equal a fresh run of the generator.

================== ========== =========== ==============================================
Word               Data bits  Check bits  Stored word
================== ========== =========== ==============================================
Rule slot          302        10          The 320-bit slot, check bits in 319:310
Action word        31         7           ``{ecc, action}``, 38 bits
Copy link          28         7           ``{ecc, link}``, 35 bits
Directory entry    39         7           ``{ecc, entry}``, 46 bits
Counter packets    65         8           ``{packet_ecc, sat_packets, packets}``, 73 bits
Counter bytes      66         8           ``{byte_ecc, error, sat_bytes, bytes}``, 74 bits
================== ========== =========== ==============================================

The slot code covers slot bits 307:256 and 249:0. The reserved bits 309:308
and 255:250 are stored as written and take no part in the code.

``fa_secded_enc`` is an XOR tree per check bit over the data bits whose column
sets it. ``fa_secded_dec`` recomputes the check bits with the encoder and takes
the syndrome. A zero syndrome is clean. A syndrome equal to the column of a data
bit flips that bit, and one equal to a unit column names a check bit. Both are
corrected. Every other syndrome (even weight, or odd weight naming no column) is
uncorrectable, and the data leaves the decoder as stored. Both modules take the
data and check widths as parameters and stop elaboration for a pair that has no
table. ``fa_pkg`` also gives small encoding functions (``ecc_encode_slot``,
``ecc_check_action``, ``ecc_check_link``, ``ecc_check_dir`` and the two counter
words) for engine code that encodes one word, and ``ecc_worse`` for the outcome
of a counter pair, the worse of its two words.

The decoder asserts that its outputs are known for known inputs, that it never
gives the fourth status value, that it flips at most one data bit, that it
changes no data unless it flips a bit, and that a nonzero syndrome of even
weight is always uncorrectable. ``make formal`` proves each of the six codes at
its own width: every single flip, in a data or a check bit, is corrected to the
original data, every double flip is uncorrectable with the data as stored, and
the encoder and the package function match the table, all with any data. The
document "Formal proofs" (section "SECDED codes") gives the jobs and how the
slot code is split into one job per check bit.

Pipeline
--------

A key accepted in cycle c0 is registered in the slot arbiter and occupies S1 in
c1, S2 in c2 and so on. Through S3 every stage carries one ``fa_pipe_t`` (item
kind, operation and lookup key). From S3 on, ``fa_lookup_back`` carries only a
small item record (kind, operation kind, operation index, the low bits of
``word_mask``, frame length, DSCP and profile) next to the data that each unit
produces.

Stages
~~~~~~

======= ================================ =====================================================================
Stage   Units                            Work
======= ================================ =====================================================================
S1      ``fa_slot_arbiter``              Selects the item for S1
S1      ``fa_range_check``               Compares the selected field of each checker with its bounds
S1      ``fa_udf_extract``               Selects the two byte pairs of the key's UDF chunks, placed at the
                                         key's handshake (see `User-defined fields`_)
S1      ``fa_key_builder``               Places the addresses in lanes 0 and 1, fills the common lane and
                                         selects the ports that the range checkers compare
S2      ``fa_partition_index``           Gathers 16 bits per partition and hashes them to two bucket indices
                                         for the partitions of the key's profile
S2      ``fa_rule_bank``                 Drives the macro address for a probe, a read, a scrub read, a write
                                         or an init step
S3      ``fa_lookup_front``              Returns the stored buckets to the engine, decodes all 32 slots on the
                                         macro outputs and registers the corrected slots and their outcomes
S3      ``fa_tcam``                      Compares all 128 entries of the key's kinds, UDF chunks included, and
                                         pairs IPv6 entries on the even entry
S4      ``fa_slot_compare``              Gates on state and kind, compares address (IPv4, IPv6 or MAC mode),
                                         ports, small fields and UDF chunks of the corrected slot, and
                                         registers these partial results
S4      ``fa_lookup_front``              Returns the decoded buckets to the engine
S4      ``fa_tcam``                      Takes the minimum of each group of four entries
S5      ``fa_slot_compare``              Combines the partial results
S5      ``fa_lookup_front``              Pairs IPv6 halves, flags corrected and uncorrectable slots (matching
                                         slots for a key, every slot for a scrub read), registers candidates
S5      ``fa_tcam``                      Reduces the 32 group minima to four candidates
S6      ``fa_merge``                     Reduces the 32 slot candidates to four, finds the lowest corrected
                                         and the lowest uncorrectable slot and the bank mask of the bucket post
S6      ``fa_lookup_back``               Holds the four TCAM candidates one stage to meet the slot path
S7      ``fa_merge``                     Picks the winner of four slot and four TCAM candidates
S7      ``fa_action_table``              Addresses the action RAM with the winner, the scrub index or a read
S8      ``fa_action_table``              Decodes the action word, picks the action, forms the result, one event
                                         of each class and the fix posts
S9      ``fa_lookup_back``               Result, events and fix posts registered and shown to the host
                                         interface and the engine
S9-S20  ``fa_lookup_back``               Result register and an 11-stage delay line, pushed into the FIFO
                                         with the color of the policer
S9-S20  ``fa_policer``                   Meters the key in S9 and shows its color in S20 (see
                                         `Policer unit`_)
S9-S15  ``fa_counter``                   Counts the hit of the result in S9, off the result path (see
                                         `Counter unit`_)
c21     ``fa_result_fifo``               ``result_valid_o`` for the key accepted in c0
======= ================================ =====================================================================

A MAC key is laid onto the lanes of an IPv4 key. The key builder places
``{32'b0, src_addr[47:0], dst_addr[47:0]}`` in lane 0 and zero in lane 1,
puts the EtherType in ``sport`` and the PCP in ``dscp[2:0]`` and clears the other
IP fields of the common lane. A key of the reserved profile 3 gets zero lanes.
The range checkers take ``sport`` and ``dport`` from the builder's port select
rather than from ``key_i``, so a checker on ``sport`` compares the EtherType of a
MAC key. This select is the only logic that the MAC profile adds ahead of the
range compares in S1. It is driven by a copy of the MAC flag, registered in
``fa_lookup_front`` beside the arbiter's key register, because the profile
register also drives every lane select.

The kind rules decide which slots and TCAM entries a key can match:

============ ======================================================== =================
Key profile  Slot and TCAM kinds compared                              Lane
============ ======================================================== =================
IPv4 (0)     Kind 0 in every slot and entry                           0
IPv6 (1)     Kind 1 in even and kind 2 in odd slots and entries       0 even, 1 odd
MAC (2)      Kind 3 in every slot and entry                           0
Reserved (3) None                                                     None
============ ======================================================== =================

``fa_partition_index`` probes no partition for profile 3, whatever profile a
partition holds, and the kind rules give such a key no candidate even where a
raw write has left a valid slot or entry of any kind. It therefore reads no
action word and raises no ECC event. In the MAC mode ``fa_slot_compare``
compares ``L[95:48]`` with the top ``addr_len_a`` bits of ``addr[95:48]`` and
``L[47:0]`` with the top ``addr_len_b`` bits of ``addr[47:0]``, a length above
48 acting as 48. Each length is decoded in two small thermometers, and the
IPv4 and MAC masks are slices of the same two decodes, so the MAC mode adds no
length decode. The mode is selected by the slot kind after the three address
compares, so the S4 path grows by one select.

The latency is 21 cycles, one more than a compare on the macro outputs would
need, because the syndrome of a 312-bit slot leaves no room for a compare in the
cycle of the macro read. The decode stage registers the 32 corrected slots with
their outcomes (10,304 flops), and the compare works on those registers in S4.
Only its partial results are registered, so each slot is held in flops once.
The TCAM keeps its compare and its writes in S3, and ``fa_lookup_back`` delays
its four candidates by one stage, which costs less than carrying the key one
stage further. The action word is decoded in S8, the stage in which the action
is picked, so it adds no stage.

The default and fail-safe actions of the three profiles (IPv4, IPv6 and MAC)
are six flop registers in ``fa_action_table``, written by ``OP_DEFAULT_WRITE``
in S8 and selected by the profile carried with the key. A key of the reserved
profile 3 never has a candidate, because no partition is probed for it and the
kind rules of the slots and the TCAM match none of its lanes. It therefore
reads no action word and raises no ECC event or fix post. The action table
gives it the IPv4 fail-safe action with the error flag set and clears its
``policer_en``, so the policer never meters it and its result carries the color
0 even when that action names a policer. Its ``hit`` is 0, so it adds to no
counter. ``fa_lookup_back`` carries a reserved flag along the delay line and
raises ``reserved_key_o`` for one cycle as the result enters the FIFO.

Each reduction compares every pair of its inputs at once and selects the one
candidate that is ahead of all others, so a stage costs one comparator delay
and a one-hot select rather than a chain of comparator levels. Equal rule
numbers are resolved by position: the lower input wins a tie, and the final
pick in S7 places the four slot groups ahead of the four TCAM candidates, which
gives the tie order of the interface specification ("Merge and priority").

``fa_lookup_front`` asserts that the decoded bank return follows the stored one
by exactly one cycle, that the outcomes of a scrub read and of an engine read
are known, that an IPv6 key leaves no candidate on an odd slot and that a scrub
read leaves no candidate at all. It and ``fa_slot_compare`` and ``fa_tcam``
also assert the kind rules: a key of profile 3 has no candidate and no slot
outcome, a MAC key matches only kind 3, and an IP key never matches kind 3.
``fa_tcam`` also asserts that the UDF chunks of every key in S3 are known and
that a raw read names one of the five words of an entry.
``fa_merge`` asserts that a MORE bit is set
only with its class, that the bank mask of the bucket post is set exactly with
a corrected event and that a lookup posts at most one bank. ``fa_action_table``
asserts that a fix post always comes with a corrected event, that a result
with the error flag has ``hit`` clear, that events come only from a lookup
or a scrub read, and that a key of profile 3 has no candidate, forms no event
or fix post and is not metered. ``fa_lookup_back`` asserts that such a key makes
no counter or policer request and that its result has the error flag, ``hit``
0, rule 0 and color 0. The cover points of the lookup path count a corrected
and an uncorrectable slot for a lookup and for a scrub read, a corrected even
and odd IPv6 half and an uncorrectable IPv6 half, a corrected and an
uncorrectable action word for a lookup and for a scrub read, a slot error
that meets an uncorrectable action word, a MAC match in an even slot, in an odd
slot and in the TCAM, a key of profile 3 in S4, a result of profile 3 and a
write of each of the six default and fail-safe registers.

User-defined fields
~~~~~~~~~~~~~~~~~~~

``fa_udf_extract`` holds the six chunk configurations (``fa_udf_cfg_set_t``,
two chunks for each of the IPv4, IPv6 and MAC profiles), which reset to zero
and are written by ``OP_UDF_WRITE`` at the end of S1. The extraction is split
over two cycles so that S1 holds only a byte select. At the key's handshake
the unit places each chunk of the incoming key: it adds the anchor to the
offset in seven bits, checks the anchor and both bytes against ``l4_valid``
and ``window_len`` (clamped to 64), and registers the present bit and the
six-bit position beside the arbiter's key register. In S1 it selects the byte
pair at that position from the window in the key register, and the present
bit clears the pair of an absent chunk.

The placement must use the configuration that the key meets in S1, and an
operation in S1 in the cycle of the handshake writes it before the key gets
there. The unit therefore places each chunk under all three profiles'
configurations and under the write data at once, and the key's profile and a
write that hits the key's profile and chunk select the result last. The
profile comes from ``key_i`` and the write enable from the arbiter's grant,
so both arrive late, and neither passes through an adder.

The window bytes are paired with their next byte in 63 pairs. A chunk cannot
start at byte 63, because its second byte would lie outside the window, so
the 64th pair of the select is zero. Only the present bit lets a pair through,
so the window bytes past ``window_len`` never reach the common lane, even when
they are unknown. The key builder copies both chunks and their present bits
into ``common[123:90]`` for keys of every profile, and a key of profile 3 gets
zeros because the extraction holds no configuration for it.
``fa_partition_index`` gathers from the 380-bit gather space, padded with
zeros to the 512 positions that a 9-bit position names.

``fa_slot_compare`` takes the UDF value and mask of a slot by its kind
(``slot_udf_value`` and ``slot_udf_mask`` of ``fa_pkg``) and compares them
with ``{udf1, udf0}`` in S4, beside the address compare, and it requires the
present bit of each chunk whose half of the mask is not zero. The field
compares that the kind gives up to the UDF bits are passed by a decode of the
kind ahead of the S4 registers, so the UDF adds one register per slot
(``udf_ok_q``) and one term to the S5 match.

``fa_udf_extract`` asserts that an absent chunk is zero, that a present chunk
lies inside the frame data and never starts at byte 63, that a write never
names profile 3 and that a key of profile 3 has no chunk. In simulation it
also asserts that a key whose bytes of frame data are known gets known chunks,
so a four-state run that leaves the bytes past ``window_len`` unknown checks
that none of them reaches a chunk.
``fa_lookup_front`` extracts every S1 key's chunks again from the
configuration register and the key register and asserts that both agree,
which checks the forwarding of a write. ``fa_slot_compare`` asserts that a
match has every present bit that its mask requires, and
``fa_partition_index`` asserts that a partition write gathers only positions
below 380. The cover points count a chunk at each anchor, a chunk past the
frame data, an L4 chunk without its L4 header, a chunk on the last byte pair,
a write forwarded to a key at its handshake, a match of a rule with a UDF
mask, and a miss on an absent chunk.

Operations and where they write
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each operation kind (``fa_op_kind_e``) acts at one stage. Reads return their
data to the update engine at a fixed stage.

==================== ====================== ======== ========================= =================================
Operation            Source                 Stage    Unit                      Data used
==================== ====================== ======== ========================= =================================
``OP_RANGE_WRITE``   RAW_RANGE_WRITE        S1       ``fa_range_check``        ``fa_range_cfg_t`` (34 bits)
``OP_UDF_WRITE``     SETUP_UDF              S1       ``fa_udf_extract``        ``fa_udf_cfg_t`` (8 bits) in
                                                                               ``word_mask``
``OP_PART_WRITE``    SETUP_PARTITION        S2       ``fa_partition_index``    ``fa_part_cfg_t`` (147 bits)
``OP_BANK_WRITE``    RAW_SLOT_WRITE,        S2       ``fa_rule_bank``          Whole bucket (1,280 bits),
                     placement, fixes                                          encoded by the operation port
``OP_BANK_READ``     RAW_SLOT_READ,         S2       ``fa_rule_bank``          Stored data returns in S3,
                     placement, fixes                                          decoded data in S4
``OP_SCRUB``         Scrubber               S2, S7,  All eight banks, action   Events and fix posts formed in
                                            S9       table, counters           S8, counter pair repaired in S9
                                                                               to S14
``OP_TCAM_WRITE``    RAW_TCAM_WRITE         S3       ``fa_tcam``               Two entry images (1,280 bits)
``OP_TCAM_READ``     RAW_TCAM_READ          S3       ``fa_tcam``               Data returns in S4
``OP_ACTION_WRITE``  WRITE_ACTION, fixes    S7       ``fa_action_table``       Stored action word (38 bits)
``OP_ACTION_READ``   READ_ACTION, fixes     S7       ``fa_action_table``       Stored and decoded word return in
                                                                               S8
``OP_DEFAULT_WRITE`` WRITE_DEFAULT          S8       ``fa_action_table``       ``fa_action_t`` (31 bits)
``OP_COUNTER``       READ_CNT,              S9-S14   ``fa_counter``            ``fa_cnt_pair_t`` (131 bits) or
                     READ_CLEAR_CNT,                                           the stored word (147 bits),
                     RAW_CNT_WRITE,                                            taken in S9, data returns in S13
                     RAW_CNT_READ,
                     insert
``OP_POLICER``       READ_POLICER,          S9-S20   ``fa_policer``            ``fa_pol_cfg_t`` (113 bits),
                     WRITE_POLICER                                             taken in S10, data returns in S20
``OP_DSCP_MAP``      WRITE_DSCP_COLOR       S9       ``fa_policer``            Pre-color and map in ``word_mask``
``OP_INIT``          Init walker            S2, S3,  Banks, TCAM,              None, zeros are written
                                            S7, S9   action table, counters,
                                                     policers
==================== ====================== ======== ========================= =================================

A write lands at the end of the stage given, except that a counter pair is
written back in S14 and a policer's configuration in S10, its last update time
in S12 and its token counts in S21. ``word_mask`` carries the counter
operation (``fa_cnt_op_e``) of ``OP_COUNTER`` with the raw flag in bit 3, the
policer operation (``fa_pol_op_e``) of ``OP_POLICER``, and the pre-color of
``OP_DSCP_MAP`` in bits 1:0 with bit 2 set for the PCP map. The ``index`` of
``OP_DSCP_MAP`` is the DSCP or PCP value, and that of ``OP_DEFAULT_WRITE`` is
ARG0[2:0] of WRITE_DEFAULT. The ``index`` of ``OP_UDF_WRITE`` names the
profile in bits 2:1 and the chunk in bit 0. The index of ``OP_SCRUB``
is the counter pointer of the scrubber, and the action word and the bucket are
its low 11 and 8 bits. The rule directory, the copy links, the range checker
reference counts and the occupancy counts are not read by lookups, so the
engine reads and writes them directly, outside the pipeline.

Sharing stage S1
~~~~~~~~~~~~~~~~

``fa_slot_arbiter`` gives S1 to the key accepted in the previous cycle, or else
to a waiting operation, or else to a scrub read, or else to a bubble. During
the initialization the operation port carries the steps of the init walker, and
no key or scrub read competes with them. A scrub read is built by the arbiter
as an ``OP_SCRUB`` operation from the index of ``fa_scrubber``, with the same
bucket in all eight banks.

Keys are admitted by credits. The arbiter starts with 25 credits
(``ResultFifoDepth``, which is ``Latency`` + 4), takes one at each key handshake
and returns one at each result pop. ``key_ready_o`` is a register loaded from
the next credit count, the enable (CTRL.ENABLE and the end of the
initialization) and the guard. Because the FIFO is as deep as the credit count,
it cannot overflow, and the result side needs no path back to the key side other
than through that register.

The guard bounds the wait of an operation behind keys. A counter counts the
consecutive cycles in which an operation is waiting. When a key is accepted in
the cycle in which this count reaches 62, the guard drops ``key_ready_o`` for
one cycle. The accepted key still takes the next S1, and the operation takes
the one after it. The guard closes the key port only when a key is accepted in
that cycle, because only such a key can keep the operation out of the next S1.
Scrub reads do not take guard slots. GUARD_COUNT counts the guard cycles.

Memories
--------

``fa_ram_sp`` and ``fa_ram_1r1w`` hold arrays of 4,096 bits or less in flops
and map larger ones onto ASAP7 macros. ``fa_ram_sp`` picks the macro by depth
(``fakeram7_64x256`` up to 64 words, ``fakeram7_256x256`` up to 256 words,
``fakeram7_2048x39`` above) and tiles it in rows and columns.
``fa_ram_1r1w`` tiles ``fakeregfile_128x64``. It drives every macro input from
a live net, the write mask from the row's write enable and the unused write
bits of the last column from that column's own data bits, because the layout
gives each tied pin a tie net of its own, and thousands of them crowded the
macros' pin edges. The simulation models of the
macros are listed in ``rtl/fa_macros_sim.f``.

==================== ============= =================== ==========================================
Array                Words x bits  Wrapper             Macros
==================== ============= =================== ==========================================
Rule bank (each)     256 x 1,280   ``fa_ram_sp``       5 ``fakeram7_256x256`` side by side
Action table         2,048 x 38    ``fa_ram_sp``       1 ``fakeram7_2048x39``
Rule directory       8,192 x 45    ``fa_ram_sp``       4 rows of 2 ``fakeram7_2048x39``
Copy links           8,192 x 35    ``fa_ram_sp``       4 ``fakeram7_2048x39`` in rows
Counter pairs        8,192 x 147   ``fa_ram_1r1w`` x 8 8 x 3 ``fakeregfile_128x64`` per bank
Policer setup        1,024 x 113   ``fa_ram_1r1w``     8 x 2 ``fakeregfile_128x64``
Policer last update  1,024 x 64    ``fa_ram_1r1w``     8 ``fakeregfile_128x64``
Policer tokens       1,024 x 96    ``fa_ram_1r1w``     8 x 2 ``fakeregfile_128x64``
Command queue        16 x 496      ``fa_ram_sp``       2 ``fakeram7_64x256`` side by side
Command ARG15, ARG16 16 x 64       ``fa_ram_sp``       None (flops)
Completion queue     16 x 152      None (flops)        None
Result FIFO          25 x 37       None (flops)        None
Overflow TCAM        128 x 532     None (flops)        None
==================== ============= =================== ==========================================

The directory entry has 39 data bits and 7 check bits, which do not fit one
39-bit macro, so the array is two macros wide (78 bits, of which 46 are used).
The two-bit profile of the MAC-key profile took one of the 32 spare bits, so
the array kept its two 2048 x 39 macro columns and four rows. An entry of 32
data bits, whose word would fit one macro exactly, would need seven bits fewer
of directory state. The copy count (7 bits), the three range references (5 bits
each), ``head`` (14 bits), ``profile`` (2 bits) and ``used`` leave none to
spare. A
counter pair is stored as two codewords, packets and bytes, and its 147 bits fit
the three 64-bit columns of each row.

The range checkers, partition set-up, default and fail-safe actions, the DSCP
and PCP to pre-color maps, the 128 TCAM links (28 bits each, without check bits) and the
occupancy counters of the engine are flops and carry no code. Only the
state field of the TCAM entries is reset, and the init walker clears the rest.

Operation interface
-------------------

The update engine presents one operation at a time on a valid/ready port
(``op_valid_o``, ``op_o``, ``op_ready_i``). The operation is accepted in the
cycle in which the arbiter places it in S1. ``fa_op_t`` holds the following
fields.

=============== ====== ============================================================================
Field           Bits   Use
=============== ====== ============================================================================
``kind``        4      Operation kind
``bank_mask``   8      Banks that a bank read or write selects
``bucket``      8 x 8  Bucket index for each bank
``index``       13     Rule number, action index, TCAM entry, checker, partition, default select,
                       scrub index or init step
``word_mask``   8      TCAM words, the counter operation (``fa_cnt_op_e``) and raw flag of
                       ``OP_COUNTER``, or the chunk configuration of ``OP_UDF_WRITE``
=============== ====== ============================================================================

A TCAM read names its one word in bits 4:0 of ``word_mask``. A TCAM write names
four word groups of the entry at ``index`` in bits 3:0 and of the entry after it
in bits 7:4, and group 3 writes words 3 and 4 together. A whole entry is
therefore 0x0F, a pair 0xFF and the state words of a pair 0x44, as they were
with four-word entries.

Write data does not travel with the operation. The engine drives it on one
sideband bus (``op_wdata_o``, 1,280 bits), and each unit takes its bits from
that bus at its write stage. The bus carries stored words: each writer of an
action word, a directory or link word or an encoded counter pair computes the
check bits itself. A bank write is encoded in one place, on the way to the bus.
Its requester hands the operation port a bucket image and four ``keep`` bits.
A slot whose keep bit is set is written exactly as given, stored check bits
included, and every other slot gets fresh check bits from one of the four slot
encoders of ``fa_op_port``. The requesters set a keep bit for an untouched
uncorrectable slot and for every slot of a raw-mode write.

After an operation is accepted, the engine loads a
settle counter with ``OpSettleCycles`` (8) and takes no new operation or
command until the counter has run out. After a write the bus is left unchanged
in that time, so it is stable at least from S1 to S9 of the write. The next
operation of a command enters S1 nine cycles after the previous one at the
earliest. The init walker writes zeros, which each unit substitutes for the
bus. The counter unit takes the pair or stored word of a counter write from
the bus with its request in S9, the last cycle of the window, and carries it in
its own pipeline from there. The policer's setup write comes in S10, so
``fa_lookup_back`` holds the bus of S9 in a register for it, and
``OpSettleCycles`` stays at 8.

Read data returns on dedicated ports, each with a valid flag: the addressed
bucket of all eight banks as stored in S3 (``bank_rd_valid``), the same buckets
decoded one cycle later in S4 (``bank_dec_valid``, corrected data with the
stored check bits in each slot's ``ecc`` field, and the outcome of every slot),
one 128-bit TCAM word one cycle after S3 (``tcam_rd_valid``), the action word
stored and decoded with its outcome in S8 (``action_rd_valid``), the counter
pair with its outcome and its stored bits in S13 (``cnt_rd_valid``) and the two
token counts of a policer in S20 (``pol_rd_valid``). The engine waits for each
in one state without a timeout. All returns but the counter's and the policer's
fall inside the settle window. Those come after it, which costs a read those
cycles and nothing else, because the engine issues nothing while it waits.

Host interface
--------------

``fa_apb_regs`` answers every transfer with zero wait states once the block is
out of reset. The address, direction and write data are stable from the setup
phase on, so the transfer is decoded in the setup cycle into a register (select,
legality, push and pop) and the read data is captured in the same cycle. The
access cycle then works from flops only, and ``apb_prdata_o`` and
``apb_pslverr_o`` have no combinational path from the APB inputs. The decode
register captures in every cycle without a reset, because an access held across
the reset release completes in the first cycle after it. PREADY is the AND of
``rst_ni`` and the synchronized reset. It drops as soon as ``rst_ni`` is
asserted and rises with the release of the synchronizer, and while it is low no
access commits. The read data is forced to 0 during reset. Events from the
other units (ECC events, hard errors, dropped fix posts, counter saturation,
guard slots, posted completions) are registered once before they reach the
event counts and interrupt bits.

Three events of each class (corrected and uncorrectable) can arrive in one
cycle: one from a lookup or a scrub read, one from the counter unit and one
from the directory and link walk. The recording logic first applies a clear of
ECC_STATUS, then the three events in that order, so only the first of them can
set VALID and record its source and address, and the others set MORE. The count
of each class adds all three with one adder whose carry out saturates the
count, and FIX_DROPS adds the two posts that can be dropped in one cycle in the
same way. A hard error writes HARD_ADDR and sets IRQ_STATUS.HARD_ERROR.
``counter_sat_i`` sets IRQ_STATUS.COUNTER_SAT, which software clears like the
other event bits. ``reserved_key_i`` increments RSVD_COUNT, which stops at
0xFFFFFFFF, and sets IRQ_STATUS.RESERVED_KEY in the cycle in which the key's
result enters the result FIFO. It is taken without a register of its own,
because it comes straight from a flop of the delay line. RSVD_COUNT is read
through the group of the completion words, beside WALK_STATUS. ARG15 and ARG16
sit apart from the other argument words (0x160 and 0x164), because the words
after ARG14 belong to the completion queue, and the argument decode covers ARG0
to ARG14 alone. UDF_CFG shows ``udf_cfg_i``, the chunk configurations as the
lookup front end holds them, so a read sees a SETUP_UDF from the cycle in which
its operation lands in S1. CTRL.WALK_EN reaches the engine only once the initialization
has ended.

Command queue
~~~~~~~~~~~~~

A write to CMD pushes the opcode, the tag and a copy of the 17 ARG registers
(560 bits) into ``fa_cmd_queue``. The queue keeps its entries in single-port
RAM and presents the oldest one to the engine from a head register. The opcode,
the tag and ARG0 to ARG14 (496 bits) fit two macro columns, and ARG15 and ARG16
are kept in a second ``fa_ram_sp`` of 16 x 64 bits, which the wrapper builds
from flops. Both RAMs take every push and every refill read together, so they
act as one memory. The head
register is refilled by a RAM read when it is empty. A push always takes the
RAM port, and a refill that meets a push waits for the next cycle without
one. The count behind CMDQ_COUNT and CMDQ_FULL includes the head
register and a refill in flight, so a push is refused (PSLVERR) only when 16
commands are held in total. The RAM needs no initialization, because its
pointers are reset.

Completion queue
~~~~~~~~~~~~~~~~

``fa_cpl_queue`` holds 16 completions (``fa_cpl_t``) in flops, and its head is
shown in CPL_HEAD and CPL_DATA. Its ready output is high while it has room, and
the engine pops a command only when that output is high. A command therefore
always finds room for its completion. A write to CPL_POP advances the read
pointer. The level bit IRQ_STATUS.CPL is the not-empty flag of the queue.

Scrubber
~~~~~~~~

``fa_scrubber`` holds one 13-bit index and the pass count. Its request is
CTRL.SCRUB_EN gated by the end of the initialization, and the index advances by
one each time the arbiter grants a scrub read. The three pointers of the
interface specification are bits of that index: the counter pair is the whole
index, the action word its low 11 bits and the bucket its low 8 bits, which is
why they always advance together and all start at 0. SCRUB_STATUS shows the
bucket and the passes, and SCRUB_POS the action and counter pointers. A pass
ends when the bucket wraps from 255 to 0, which increments PASSES and sends
``scrub_wrap_o`` to the engine, where it clears the hard-error table. The
next pass count is kept in a register, so the grant only selects it.

A scrub read uses the decoders of the lookup path. S5 flags every slot of the
bucket in any state, S6 finds the lowest corrected and the lowest uncorrectable
slot and the banks that hold a corrected slot, and S8 decodes the action word
and forms one event of each class, a bucket post with that bank mask and an
action post. The counter pair of the scrub read enters the counter unit in S9
as ``CNT_SCRUB``.

Counter unit
------------

``fa_counter`` holds the 8,192 counter pairs in one RAM word per rule number,
read and written back by a pipeline that takes one request per cycle.
``fa_lookup_back`` makes the request in S9 from the item there: the hit of a
result with ``hit`` = 1, an ``OP_COUNTER`` operation, an ``OP_SCRUB`` read
(``CNT_SCRUB`` on the scrubber's counter pointer) or an ``OP_INIT`` step, which
clears the pair at its index. Hits, operations and scrub reads therefore meet
the counters in S1 order, and the result latency does not change.

A stored word (``fa_cnt_word_t``, 147 bits) is two codewords.

================= ======= ============================================
Field             Bits    Content
================= ======= ============================================
``byte_ecc``      146:139 Check bits of the byte word
``error``         138     Sticky error flag
``sat_bytes``     137     Sticky byte saturation flag
``bytes``         136:73  Byte count
``packet_ecc``    72:65   Check bits of the packet word
``sat_packets``   64      Sticky packet saturation flag
``packets``       63:0    Packet count
================= ======= ============================================

Operations
~~~~~~~~~~

Every operation that reads the word decodes both codewords, and the outcome of
the pair is the worse of the two. The operations that record an outcome
(``CNT_HIT``, ``CNT_READ``, ``CNT_READ_CLEAR`` and ``CNT_SCRUB``) count on from
the corrected pair, or from the stored pair when it is uncorrectable, set the
error flag for an uncorrectable pair, report one event of the outcome with the
rule number, and write the result back re-encoded.

================== ============ ========================================= ====================
Operation          Reads word   Writes back                               Returns
================== ============ ========================================= ====================
``CNT_HIT``        Yes          Counts plus 1 and ``frame_len``,          ..
                                saturated, flags updated, re-encoded
``CNT_READ``       Yes          The pair, re-encoded                      Pair, outcome
``CNT_READ_CLEAR`` Yes          Zero pair, flags clear                    Pair, outcome
``CNT_SCRUB``      Yes          The pair, re-encoded                      ..
``CNT_RAW_READ``   Yes          The stored bits as found                  Stored word, outcome
``CNT_CLEAR``      No           Zero pair, flags clear                    ..
``CNT_WRITE``      No           Encoded: the pair from the bus,           ..
                                re-encoded. Raw: the stored word from
                                the bus as given
================== ============ ========================================= ====================

A clear and an encoded write replace the pair without reading it and record
nothing. A raw read changes nothing, so it writes back the bits it found,
uncorrectable ones included.

Stages
~~~~~~

Stage C\ *n* of the counter is S(9 + *n*) of the lookup pipeline.

====== ======= ====================================================================
Stage  Cycle   Work
====== ======= ====================================================================
C0     S9      Request and write data, RAM read for the operations that read the word
C1     S10     Decode of the RAM word or of a raw write's word, forwarding from C4 to C6
C2     S11     Forwarding from C3 and C4, low 32-bit adds
C3     S12     Forwarding of the high halves and flags from C4, high adds, saturation,
               error flag
C4     S13     Read return, ``sat_o`` and the events, the pair to store and its check
               bits
C5     S14     RAM write from the bank write register
C6     S15     Copy of C5 for forwarding only
====== ======= ====================================================================

Each 64-bit add is split at bit 32. C2 adds the low halves (1 to the packet
count, the frame length to the byte count) and registers the sums and carries.
C3 adds each carry to its high half. A count saturates in C3 when the high add
carries out or the whole sum is 2\ :sup:`64`-1, and it is then replaced by
2\ :sup:`64`-1. A hit sets the saturation flag of a count that saturates, and
``sat_o`` pulses when that flag was clear. The two encoders sit in C4, on the
pair that C4 leaves, so the word of C5 goes to the macros from registers.

Forwarding
~~~~~~~~~~

The word is read in C0 and written in C5, so the five operations in C1 to C5
at the time of the read may have changed it since. The RAM returns undefined
data when the read meets the write of the same word. An operation that reads
the word compares its rule number with every stage ahead and takes the value
of the nearest operation of the same rule, in three places:

* C1 takes the pair left by C4, C5 or C6, whichever is nearest, in place of the
  decoded RAM data.
* C2 takes the whole pair left by C4 and, with priority, the low sums of C3.
  The rule comparisons for C2 are made a cycle earlier in C1, and each low
  half gets its own registered select, so the flag that loads the whole pair
  stays off the adders.
* C3 takes the high halves and flags left by C4 when the operation directly
  ahead has the same rule. Its low half came from C3 in the cycle before.

The low sums taken from C3 are those before saturation, because the operation
ahead finds its saturation in the same cycle. When it saturates, C4 keeps a
flag per count, and the operation behind it uses 2\ :sup:`64`-1 as its input
count in C3. A carry out of the low half travels with its own operation, so
the operation behind sees the high half of its predecessor with the carry
already added. A read-and-clear or a clear ahead forwards a zero pair.

A forwarded pair comes with the outcome of the word that its operation leaves
stored, as a read of the array would find it. An operation that records writes
a fresh codeword, so it forwards the outcome clean. A raw write is decoded in
C1, where it is written into the pipeline, and forwards its decoded pair and
the decoder's outcome, so the first recording operation behind it records the
event once, as if it had read the stored word. A raw read forwards the outcome
of the bits that it found and writes back. An operation whose data comes from
forwarding drops the outcome of the stale RAM word with its data, so an error
is recorded only by the operation that took it from the array. A raw read in
the window returns the stored bits of the latest write ahead of it.

RAM banks
~~~~~~~~~

The RAM is eight ``fa_ram_1r1w`` banks of 1,024 words, 24 macros each, chosen
by the top three bits of the rule number. Each bank has its own write address
and data register, loaded only for writes to that bank. One register for all
192 macros would drive each write data bit into 64 macro pins, and synthesis
timed that load alone at about 0.6 ns over the 1.74 ns cycle. The read data of
the bank read in C0 is selected and decoded in C1.

Checks
~~~~~~

The unit asserts that a read returns the pair last written for its rule, that
a hit adds exactly one packet below the top and never lowers the byte count,
that saturation flags stay set and are only newly set at 2\ :sup:`64`-1, that
a read meeting a write of its word never uses the RAM data, that a clear
writes a zero word, that every word written back re-encoded is a codeword, and
that no operation records an error that an operation ahead has already
recorded. These checks compare against a shadow copy of every pair written,
kept in simulation only. The shadow entries of the pair in C4 are held in
registers loaded a cycle ahead, because an array read by a variable index inside
a property made Verilator copy the whole 8,192-entry array in every cycle, which
took 62% of the instructions of ``t_smoke``. The cover points count forwarding from each stage, a
carry in flight, a saturation in flight, a corrected and an uncorrectable
event, forwarding from a raw write with an error, a forwarded operation that
drops a stale word's outcome, and a scrub that repairs a pair.

``dv/unit/counter/tb_counter.sv`` is the unit testbench (``make -C dv
unit-counter``, also run by ``make -C dv test``). It first writes, hits,
reads and clears every pair by address, then clears all pairs, runs
the 2\ :sup:`64`-2 case with a 9,000-byte hit and a read-and-clear at every
distance from 0 to 5, carries across bit 32, saturation in flight, raw writes
with one and two flipped bits followed by every operation at every distance,
and then 200,000 random cycles of all operations on four rules, back to back. A plain
64-bit saturating reference with its own decoder in the testbench checks every
read, saturation pulse and event in its cycle. The same testbench also runs at
the reduced sizes of the layouts (``unit-counter-2048`` and
``unit-counter-1024``), where each pass of the address sweep reaches a pair
through another rule number that maps to it.

Policer unit
------------

``fa_policer`` keeps the 1,024 meters in three RAMs and takes one request per
cycle. ``fa_lookup_back`` makes the request in S9 from the item there: the
meter of a key whose carried action (rule, default or fail-safe) has
``policer_en`` = 1, an ``OP_POLICER`` read or write, an ``OP_DSCP_MAP`` write,
or an ``OP_INIT`` step below 1,024, which clears the policer. The color of a
key leaves the unit in S20, in the cycle in which the key's result is pushed
into the FIFO, and is placed into the result there. Every other result is
pushed with the color 0 (none) that the policer shows for a cycle without a
meter, so the latency stays at 21.

================= =================================== ========= =========================================
RAM               Word                                Read      Written
================= =================================== ========= =========================================
Setup             ``fa_pol_cfg_t`` (113 bits)         S10       S10, by writes (bus of S9) and clears
Last update       64-bit time                         S10       S12, by meters, writes and clears
Tokens            ``fa_pol_tokens_t`` (Tc, Tp)        S17       S21, by meters, writes and clears
================= =================================== ========= =========================================

A policer read writes nothing, so it leaves the meter exactly as later keys
would have found it. The setup is read and written in the same stage, so it
needs no forwarding. The DSCP map is 64 and the PCP map 8 two-bit flops, read
by meters and written by ``OP_DSCP_MAP`` in S9. A request with ``pcp_map`` set
uses the PCP map at the low three DSCP bits, where the built key of a MAC key
carries its PCP. ``fa_lookup_back`` sets ``pcp_map`` for a key of the MAC profile
and for a PCP map write. The entry read goes with the request, and the
color-aware bit decides in the loop stage whether it is used, so the loop
stage is the same for both maps.

Time
~~~~

A free-running 64-bit counter is counted in two 32-bit halves. The high half
steps when the low half wraps, from a carry registered one cycle early, so no
carry chain is longer than 32 bits. Every request samples it in S11, so the
time of an item is its S1 cycle plus ten, and an operation *d* slots
behind another on the same policer has an elapsed time of exactly *d*. The
counter is reset to 0 and does not wrap in service.

Stages
~~~~~~

Stage P\ *n* of the policer is S(9 + *n*) of the lookup pipeline.

====== ======= =========================================================================
Stage  Cycle   Work
====== ======= =========================================================================
P0     S9      Request, DSCP or PCP map read or write, RAM address registers
P1     S10     Setup RAM read or write, last update read
P2     S11     Time sampled, time minus last update in four 16-bit pieces, setup taken
               from the RAM or from the copy of a write
P3     S12     New last update written, pieces joined, elapsed time clamped at
               2\ :sup:`32`-1
P4     S13     32 partial products of each rate and the elapsed time reduced to a sum
               and a carry word by eight levels of full adders
P5     S14     Sum and carry added in 16-bit chunks, the upper chunks for both carries
               in, three times each rate in two halves
P6     S15     Carries passed up through the chunks, product above 2\ :sup:`48` flagged
P7     S16     Nearest operation ahead on the same policer found, refill taken from the
               product, from a multiple of the rate or saturated
P8     S17     Refill minus burst, refill minus length and burst minus length, token
               read
P9     S18     Base tokens taken from the RAM or a forwarding copy
P10    S19     Loop stage: tests of the tokens against burst and length, color and
               outcome of each bucket
P11    S20     Color, tokens added up from the held outcome, read data
P12    S21     Token write from the copy register
====== ======= =========================================================================

The elapsed time fits 32 bits when the high half of the difference, after its
own inner borrow, equals the borrow out of the low half, so the clamp needs
compares and one 16-bit decrement. The refill of each bucket is the rate times
the elapsed time, saturated at 2\ :sup:`48`. The multiply spans P4 to P6. Its
partial products are reduced by a tree of full adders that is written out bit
by bit, so synthesis keeps its depth of eight adders and does not fold it into a
ripple array, and its widest add is a 16-bit chunk in P5. Any refill of
2\ :sup:`48` or more fills any bucket, since a burst is below 2\ :sup:`48`. A
write and a clear use a saturated refill, so their buckets come out full at the
new burst, which is zero for a clear. ``fa_policer_refill`` computes the refill
of one rate.

Forwarding
~~~~~~~~~~

Tokens are read in P8 and written in P12, so the four operations in P9 to P12
at the time of the read may have changed them since, and the one in P12 writes
the word in the same cycle. In P7 each request compares its index with the
four stages ahead and takes the nearest one that writes the policer (a meter,
a write or a clear). That operation is *d* = 1 to 4 slots ahead, so its last
update was exactly *d* cycles earlier and the refill is *d* times the rate. The
unit takes the rate itself, the rate shifted by one or two bits, or three times
the rate, computed in P5 and P6, and no product goes through the multiply. The
base tokens come in P9 from the tokens that P11 adds up for *d* = 2 and from
the copies in P12 and P13 for *d* = 3 and 4, and the loop stage takes the held
outcome of P11 for *d* = 1. The token read address has a register of its own,
loaded only for reads, so the address pins of the eight macro rows do not load
the index that the P7 compares use.

The last update is written in P3, two stages after its read, so it is stale
only for requests whose operation ahead is at distance 1 or 2. Those are always
forwarded and do not use it.

Loop stage
~~~~~~~~~~

P10 closes the same-policer loop for back-to-back keys, in
``fa_policer_loop``, and the loop does not pass through an adder. For each
bucket P10 decides whether the refilled count reaches the burst, so that it is
clamped, and whether it covers the frame. It colors the frame and keeps the
outcome in registers: the tokens it started from, the refill, the refill minus
the length, the burst, the burst minus the length, a clamp bit and a charge
bit. P11 adds up the new count from these registers for the read data, the
forwarding copies and the RAM. It forms both sums, the tokens plus the refill
and the tokens plus the refill minus the length, and the charge bit picks one
of them afterwards, so the outcome registers drive only the selects behind the
adders. The two sums share their fraction.

Both decisions are carries. The tokens plus (refill minus burst) mod
2\ :sup:`48` carry out of bit 47 exactly when the tokens reach the burst minus
the refill, and the same holds for the frame length. Burst and frame length are
whole bytes, so P8 subtracts them above the 24 fractional bits only, and the
same subtracts give the flags for a refill that reaches the burst or the length
on its own. Each carry is found from the generate and pass signals of 8-bit
blocks.

For *d* = 1 the count left by the operation ahead is one of four values: its
burst, its burst minus its length, its tokens plus its refill, or its tokens
plus its refill minus its length. P10 tests two of them from the held
registers, side by side, and the held clamp bit picks the result. The first is
the burst or the burst minus the length, as the held charge bit picks. The
second is the tokens plus the refill or plus the refill minus the length,
picked the same way and tested as a sum of three words reduced by one level of
full adders. The charged sum of the operation ahead dropped a carry out of bit
47 when its refill was below its length, and then bit 49 of the three-word sum
is the carry. For every other distance the base tokens come from a register
loaded in P9 and are tested in P10.

The outcome bits that select among the held values are registers, so no late
decision drives a wide select. Each 24-bit select is driven by four register
copies of six bits each. The copies are different functions of the clamp,
charge and borrow bits, equal to the charge bit wherever they are read, so
synthesis keeps them apart. Synthesis leaves nets of many pins unbuffered for
the layout, and a single charge bit would drive about a hundred pins ahead of
the carry logic.

Checks
~~~~~~

The unit asserts that the tokens entering the loop are the last ones formed
for the policer, that a forwarded operation's elapsed time equals its
distance, that no bucket exceeds its burst, that only meters are colored, that
a red frame charges nothing, that a read is not colored, that the sum and carry
words of the multiply add up to the exact product, that each refill equals the
exact product below 2\ :sup:`48` and saturates above it, and that the time
carry matches the low half. The first two compare against shadow copies kept in
simulation only. The cover points count forwarding from each distance from 1 to
4, a clamped elapsed time and a saturated refill.

``dv/unit/policer/tb_policer.sv`` is the unit testbench (``make -C dv
unit-policer``, also run by ``make -C dv test``, and at the reduced size of
the lookup back end's layout as ``unit-policer-128``). It first writes,
charges and reads every meter by address, then clears all meters and runs the
following, in both modes where the mode matters:

* two 1,500-byte frames back to back after 10,000 idle cycles with CBS = PBS =
  1,500, which must give green and then red,
* a second, third and fourth frame on one policer at each distance from 1 to 6,
  interleaved with a second policer, with reads between them,
* idle times beyond the full-fill time and elapsed times of 2\ :sup:`32`-3 to
  2\ :sup:`32`\ +1 and above, on a slow rate whose bucket does not fill within
  the clamp, so that the clamp shows in the token counts,
* a refill that saturates the product, and the time across the wrap of its
  low half,
* 200,000 cycles of random meters, reads, writes, clears and DSCP map writes on
  four policers, back to back, with random setups and time jumps.

A reference in the testbench computes each color and read with 128-bit
integers from the formulas of the interface specification. It skips long idle
times by forcing the time registers while the pipeline is empty, and it
checks the time counter against its own count in every cycle.

Update engine
-------------

``fa_update_engine`` takes one command at a time from the command queue and
hands it to one of two sequencers. ``fa_cmd_exec`` runs the table, raw,
counter and policer commands and answers unknown opcodes. ``fa_rule_seq`` runs
INSERT, DELETE and MODIFY_ACTION with the placement units. Around them
``fa_op_port`` holds the dispatch and the engine's turns, the operation port
with its slot encoders, the occupancy counts and the init walker, so that
``fa_update_engine`` only connects the units and each of them can be laid out
on its own. Between commands the engine repairs what lookups and scrub reads
found corrected (``fa_fix_queue`` and ``fa_fix_seq``) and walks the directory
and the copy links (``fa_rule_dir``).

======================== ====================================================================
Module                   Function
======================== ====================================================================
``fa_cmd_exec``          Table, raw, counter and policer commands, in ``fa_table_cmd`` and
                         ``fa_meter_cmd``
``fa_rule_seq``          Command front of INSERT, DELETE and MODIFY_ACTION: directory lookup,
                         check and write passes, completion
``fa_insert_seq``        Insert steps from the plan to the status, with the clean-up walks
``fa_copy_walk``         One walk of a rule's copy list, checking each copy and applying one
                         change to it
``fa_rule_dir``          Rule directory and copy links, their decoders and encoders, and the
                         directory and link walk
``fa_range_planner``     Range expansion, checker sharing and reference counts
``fa_copy_gen``          Partition ranking, the copies of a partition and the TCAM entries,
                         with ``fa_rule_image``
``fa_slot_placer``       Every bucket read-modify-write of placement, with
                         ``fa_place_search``, ``fa_place_move`` and
                         ``fa_bucket_summary`` (see `Placing a copy`_)
``fa_op_port``           Command dispatch and turns, owner arbitration, the registered
                         operation port with its four slot encoders, the settle window, read
                         returns, occupancy and the completion mux
``fa_fix_queue``         Fix posts, duplicate filter, the eight queue entries and the
                         hard-error table
``fa_fix_seq``           Reads and write-backs of the oldest fix
``fa_tcam_space``        TCAM used-entry bitmap, TCAM_OCC, lowest free entry and pair
``fa_init_walker``       Clears the tables and the directory after reset
======================== ====================================================================

The engine pops a command when the initialization has ended, no command, fix or
walk step is in progress, the settle counter is 0, the completion queue has room
and the command has the turn (see `Turns`_). The
placement opcodes start ``fa_rule_seq`` and every other opcode starts
``fa_cmd_exec``. Each sequencer presents exactly one completion and is idle
again once the queue has taken it, so the two are never busy together.

Turns
~~~~~

Commands, fixes and walk steps share the engine by turns, in the fixed order
command, fix, walk step. A turn is given only while none of the three is in
progress, and the requester after the one served last goes first. A requester
without work passes its turn, and so does a command while the completion queue
is full, so repair and the walk go on behind a full completion queue. The fix
queue asks for a turn while it holds an entry, and the walk while CTRL.WALK_EN
is 1 and the directory is idle. A command that can start therefore waits at
most one fix and one walk step after the previous command, which the assertion
``CmdPassedAtMostTwice`` checks. No turn is given during the initialization.

Operation port
~~~~~~~~~~~~~~

Five units request pipeline operations. The engine grants the port to one of
them at a time and keeps the settle rule: after an operation is accepted, no
operation is offered for ``OpSettleCycles`` (8) cycles, and the owner's write
data stays on ``op_wdata_o`` for that time.

==================== ============================================== =========================
Requester            Operations                                     Read data it takes
==================== ============================================== =========================
``fa_fix_seq``       ``OP_BANK_READ``, ``OP_BANK_WRITE`` of one     Bank, action
                     bank, ``OP_ACTION_READ``, ``OP_ACTION_WRITE``
``fa_slot_placer``   ``OP_BANK_READ``, ``OP_BANK_WRITE``            Bank
Range planner        ``OP_RANGE_WRITE`` through a one-entry buffer  None
``fa_rule_seq``      ``OP_BANK_READ``, ``OP_TCAM_WRITE``,           Bank, TCAM
                     ``OP_TCAM_READ`` of word 2, ``OP_COUNTER``
                     with ``CNT_CLEAR``
``fa_cmd_exec``      Every kind of the table and raw commands       Bank, TCAM, action,
                                                                    counter, policer
==================== ============================================== =========================

Only one of the fix sequencer and the command units has work at a time, because
fixes run between commands.

When the settle counter is 0 and no unit holds the port, the engine takes the
first requester in the order of the table as the owner. That unit then owns the
port until its operation is accepted and the settle window has passed. The
operation reaches the pipeline from registers: in the cycle after the owner is
taken, the engine copies its operation into ``port_op_q``, and from the next
cycle on it offers that copy on ``op_o``. The write data bus is a register that
follows the owner's write data one cycle behind, through the four slot
encoders when the operation is a bank write. The owner's ``keep`` bits pass
with the data, and a slot whose bit is clear gets its ``ecc`` field from
``slot_data()`` of the slot as given. The owner keeps its request
and write data unchanged until acceptance and through the settle window, so
both copies equal its own, encoded (assertion ``PortHoldsOwnerOp``), and the owner's
ready is the acceptance, the cycle in which the operation enters S1. An
operation therefore enters S1 two cycles after it is first requested at the
earliest, and no requester's state reaches the S1 select or the writes that
land in S1 in the same cycle. The bank, TCAM and action reads return inside
the settle window, the decoded bank return included, so a read valid goes only
to the owner. Counter and policer
reads return after it, and only ``fa_cmd_exec`` makes them. The policer read
data is registered once more in ``fa_lookup_back`` before it leaves for the
engine.

The planner's checker writes are held in a buffer of one entry. Its ready
follows the acceptance of the buffered write by the pipeline, so the planner
reports done only after its last write has entered the pipeline. Inside
``fa_rule_seq`` the operations of ``fa_copy_walk`` and ``fa_insert_seq`` share
one request, and the write data follows whichever of the two issued the last
operation.

A completion of ``fa_rule_seq`` is posted only while no unit requests an
operation, so the completion of a write command always follows its last
operation into the pipeline.

Occupancy
~~~~~~~~~

The writer of a bank write states the change of the written bank's count with
the operation: the placer's ``op_occ_delta_o``, or one up or down for a raw
slot write that turns its slot from empty to not empty or back. The engine
registers the change when the write is accepted and adds it to BANK_OCC in the
next cycle, which keeps the grant and the pipeline's ready off the adders.
``fa_tcam_space`` follows the state in word 2 of every accepted TCAM write, raw
or from the engine, for the first entry (``word_mask`` bit 2) and the entry
after it (bit 6), likewise one cycle after the acceptance. It keeps a used bit
per entry and TCAM_OCC. The old used bits of both entries are sampled with the
write, which is safe because TCAM writes are a settle window apart, so the count
update does not wait for a read of the bitmap. From the bitmap it finds the
lowest free entry, the lowest free even and odd pair and the number of free
pairs in two registered cycles, one per group of 16 entries and one across the
groups. The free entry count is 128 minus TCAM_OCC. Its outputs are marked
stale from the acceptance of a TCAM write until both cycles have seen it, and
the sequencer waits for them. Both counts are up to date before the completion
of the writing command can be read.

Insert
~~~~~~

At the pop ``fa_rule_seq`` decodes the 17 argument words into ``fa_rule_t``
(``rule_o``) and captures RANGE_LIMIT, and both stay unchanged until the
completion. The planner and the copy generator read them there.

The UDF value and mask are taken from ARG15 and ARG16 only when the UDF-valid
bit (ARG0 bit 29) is set, and are 0 otherwise, because the argument registers
keep the words of an earlier insert. The check of step 1 refuses a value bit
outside the mask together with the other BAD_ARG cases.

A MAC rule is decoded into the form of an IPv4 rule, so the planner and the
copy generator need no MAC path of their own. Its addresses take bits 47:0 of
``src`` and ``dst``, its EtherType range is the source port range, and its PCP
and PCP mask fill bits 2:0 of ``dscp`` and ``dscp_mask``. The protocol is
stored as any, the destination port range as 0 to 65535, and the TCP flags and
fragment bits as 0 with mask 0. The decode therefore drops what the check needs
to see, so a flag (``ip_field_q``) records at the pop whether the words name any
IP-only field, and the check refuses a MAC rule with that flag set.

``fa_rule_image`` lays a MAC rule over the gather space with the source on lane
0 bits 95:48 and the destination on bits 47:0, each exact within its prefix,
and with lane 0 bits 127:96 and all of lane 1 exact 0. The common lane follows
from the decoded rule as for IPv4, so the EtherType prefix sits on the
``sport`` positions and the IP-only positions are wildcards. The copy
generator ranks only the partitions of the rule's profile, as for the other
profiles. A MAC copy is one slot of kind 3, the IPv4 slot with the two 48-bit
addresses and their lengths in ``addr``, ``addr_len_a`` and ``addr_len_b``, and
a MAC TCAM entry is the IPv4 entry with kind 3 and the 48-bit lane masks.

``fa_rule_image`` also lays the UDF over positions 346 to 379. A UDF bit is
exact with the rule's bit where its mask bit is 1, and the present bit of a
chunk is exact 1 when any of the chunk's 16 mask bits is 1. All other UDF
positions are wildcards, so ranking and replication count them like any other
bit. The copy generator reads the image one gather position per cycle, 16
cycles per partition, whatever the width of the gather space. The UDF therefore
adds no cycle to ranking or copy generation, which stay inside the 4,096 cycles
that `Completion bounds`_ allows for the steps without operations. The slots are formed without the UDF and then take it with
``slot_with_udf`` of ``fa_pkg``, which places it by kind in the bits that the
interface specification gives ("Slot format"). An IPv6 first half takes chunk
0 and the second half chunk 1. A TCAM entry takes the UDF part of the common
image in ``udf_value`` and ``udf_mask``, with the present bits set in both. The
common image of an IPv6 rule is split between the two entries of the pair, with
chunk 0 and its present bit in the even entry and chunk 1 and its present bit
in the odd one.

``fa_rule_seq`` checks the arguments, reads the directory entry and, when the
entry is free and not uncorrectable, starts ``fa_insert_seq``, which runs the
remaining steps and returns the status and the error of the insert. The steps
follow the interface specification ("Rule insertion").

==== ============================================================== =========================
Step Work                                                           Ends with
==== ============================================================== =========================
1    Check the profile, prefix lengths, range bounds, the UDF value BAD_ARG
     against its mask and, for MAC, the IP-only fields of the held
     rule
2    Directory READ of the rule number                              ECC (DIRECTORY),
                                                                    RULE_EXISTS
3    Planner plan                                                   NO_RANGE
4    Directory WRITE with ``used`` set, the plan's checkers and no
     copies
5    Copy generator rank
6    For each copy of the best untried partition: placer            ECC (DIRECTORY)
     PLACE_COPY, then directory PREPEND of the new slot
7    A copy not placed: clean-up walk, then step 4 again and the    ECC
     next partition
8    No partition left: one planner retry, and when a range moved,
     steps 4 to 7 again
9    TCAM: one entry or even and odd pair per combination, written  TABLE_FULL,
     pending at the lowest free place, then PREPEND                 ECC (DIRECTORY)
10   Verify walk from ``head``, then a clean-up walk when it fails  ECC
11   ``OP_COUNTER`` with ``CNT_CLEAR`` for the rule
12   Valid walk from ``head``, then a rollback walk when it fails   ECC
==== ============================================================== =========================

While the placer carries out a relocation it reports each move before its
done. The sequencer turns each one into a directory MOVE and acknowledges the
move after the directory's done, so the copy lists always name the slots that
hold the copies. The sequencer reads ``part_valid`` in the cycle after
``part_drop`` and ``rank_done``, and ``copy_valid`` and ``tcam_valid`` in the
cycle after each ``first`` or ``next`` request.

TABLE_FULL is decided before any TCAM write: an IPv4 or MAC rule needs as many
free entries as it has combinations, an IPv6 rule as many free pairs. The checkers
are then released and the entry is freed. When the clean-up walk of step 7
meets any error, no further partition and no TCAM is tried. When the verify
walk fails, a clean-up walk clears the pending copies, and when the valid walk
fails, a rollback walk clears every copy, valid ones included. In all three
cases the checkers are released, the entry is freed and the insert completes
with ECC, unless the walk does not start from its entry (see below). The
error of a failed partition's clean-up walk is that walk's own. After a failed
verify or valid walk, the sequencer keeps that walk's error and replaces it
only when the clean-up or rollback walk stops at a LINK or MISMATCH error. The
SLOT errors of that second walk are dropped, as the interface specification
requires ("Completing an insert").

The PREPEND of step 6 or 9 and the MOVE of one of the rule's own copies read
the rule's entry again. When that entry is uncorrectable, which only an upset
during the insert can cause, the insert completes with ECC, kind DIRECTORY
and the rule number. A MOVE that finds the entry failing is acknowledged with
``PLACE_CLEAR`` on ``place_req_op``, which stops the placer's path: the next
step writes the bucket that the copy left without putting anything in, so the
move is whole, and the copy being placed is never written. The entry, the
pending copies and the checkers are left as they are, because the entry that
names the checkers cannot be trusted.

Each walk of steps 7, 10 and 12 reads the entry again with its directory FIRST
(see `Copy list walks`_). When that read is uncorrectable, the walk does not
start and returns DIRECTORY with the rule number, which replaces any error of a
failed check. The insert then completes at once with ECC and leaves the
entry, the checkers and every copy as they are, pending or valid. A rollback
that does not start therefore leaves the copies ahead of the failing one valid,
and the rule stays installed behind a failing entry. The counter pair has
already been cleared when the valid walk or its rollback finds the entry
failing. A failed insert frees its entry only after a clean-up or rollback walk
that read the entry without an uncorrectable error, or, for TABLE_FULL, over the entry that
step 4 wrote last, which no later step reads.

Placing a copy
~~~~~~~~~~~~~~

``fa_slot_placer`` serves one request at a time from ``fa_rule_seq`` or
``fa_copy_walk``. For ``PLACE_COPY`` it reads the candidate buckets A and B in
one operation, starts ``fa_place_search`` on their summaries and hands the path
that the search returns (``fa_place_path_t``) to ``fa_place_move``. A path of
no moves is the plain choice of A or B. The other requests (``PLACE_CLEAR``,
``PLACE_VERIFY``, ``PLACE_MAKE_VALID``, ``PLACE_SET_ACTION``) go straight to
``fa_place_move``, which reads the bucket, changes the slot or pair and writes
the bucket back. The placer offers the operations of the search and passes on
those of ``fa_place_move``, so the engine sees one requester.

One ``fa_bucket_summary`` inside ``fa_place_move`` condenses every bucket that
either unit reads: free slots, movable single residents (IPv4 or MAC, kind 0
or 3) and IPv6 pairs, and the
alternate bucket of every slot. It works on the decoded return, one cycle after
the stored one. An uncorrectable slot is never free or movable, and a corrected
slot is an ordinary slot. While ``fa_place_move`` is idle it summarizes
the reads of the search, for the partition that the placer names. The bank
select and the summary logic end in flops there, so no decision of the search or
of a write shares a cycle with the macro outputs. They are also the largest
logic of placement, which is why the two units share them.

Search
^^^^^^

The search is the depth-first search of the interface specification ("Placing a
copy"). It keeps the levels it has entered on a stack, which replaces a
frontier memory.

========= ================================================================= ======
Level     Held                                                              Flops
========= ================================================================= ======
1         Buckets A and B, and for each of the 8 candidates its alternate   96
          bucket, its pair bit and a bit that is set until it is descended
          through
2 to 4    The bucket entered and its bank, and for each of the 4            49
          candidates its alternate bucket, its pair bit and the same bit
Path      For each move the slot, pair bit and rule number, the 5 buckets   108
          of the path, its first bank and its length. ``fa_place_move``
          uses it in place, so the search keeps it until its next start.
========= ================================================================= ======

With the look mask, the candidate being read and the state, the search holds
about 395 flops. The state is decoded once into two registers that change in
the same cycles as ``state_q``: ``idle_q``, which is set while the search is
idle, and ``wait_level_q``, which has one bit per level and marks the level
whose read is in flight. The path is loaded only through these two, so no
decode of ``state_q`` reaches its 108 bits. Synthesis of the placer with both
units and the summary (``make synth-fa_slot_placer``) gives 2,628 µm² of
standard cells, 2,686 flops and a worst setup slack of 125.7 ps with an ideal
clock at the slow corner and 575 MHz.

A level is worked in two phases. In the look phase the search takes the
candidates in order. For each one it reads the candidate's own bucket and its
alternate bucket in one operation, since the two sit in the two banks of the
partition, and it ends the search at the first alternate with room for the
candidate. In the descend phase it takes the candidates in order once more and
reads the same two buckets again. The residents of the alternate that make
room for the candidate and whose own alternate is not on the path become the
next level, which starts with its look phase. When none qualifies, or when the
deeper levels fail, the search goes on with the next candidate. A level whose
candidates are used up is popped, and the copy cannot be placed when level 1 is
popped. The rule number of the candidate is taken for the path from its own
bucket as the read data arrives, through a select on registered side and slot
indices.

The alternate is read again for the descent rather than kept from the look
phase. Keeping the layouts of four alternates per level would cost about 170
flops per level, and the engine has no throughput target. A new candidate is
compared with the path buckets of its bank (A or B and the entered buckets of
that bank), one 8-bit comparison each, and the result is registered with the
level. Every step uses registered summary bits and the stack, one decision per
cycle.

Reads and time
^^^^^^^^^^^^^^

Every read of the search is one ``OP_BANK_READ`` of one bucket in each bank
of the partition, taken in an idle S1 slot like every engine operation. The
worst case per copy is:

================================================ =========== ===================
Reads                                            Operations  Bound
================================================ =========== ===================
A and B                                          1
Look phase, alternates of levels 1 to 4          680         8 + 32 + 128 + 512
Descend phase, levels 1 to 3                     168         8 + 32 + 128
Execution, one read and one write per bucket     10          5 buckets
================================================ =========== ===================

The search therefore makes at most 849 read operations for one copy, which
read 1,698 buckets, and the execution adds 5 reads of 9 buckets and 5 writes.
The assertion ``ReadsBounded`` of ``fa_place_search`` checks the 848 reads
after A and B in every test of ``make test``.

An operation is followed by the settle window of ``OpSettleCycles`` (8). The
decoded bank data returns in S4 and its summary two cycles later, and the search picks
and offers its next read within the window, so it makes one read every 9
cycles when no key is waiting. The worst case is then
about 849 × 9 = 7,641 cycles for the search and 90 more for the execution, or
13.4 µs at 575 MHz. At full key load the engine gets one slot in 64, and the
worst case becomes 859 × 64 = 54,976 cycles (95.6 µs) per copy. These figures
are computed from the bound. A full search occurs only when every bucket
reached is full and no alternate four moves deep has room.

The insert times that ``t_throughput`` measures on a table at 70 % of the
slots are given in the test plan, with the test.


Execution
^^^^^^^^^

``fa_place_move`` carries a path out from its far end, make before break. Step
*j* (from the path length down to 0) reads bucket *j* and bucket *j* − 1 of
the path in one operation, then writes bucket *j* once: the resident of move
*j*, already written into bucket *j* + 1 by the step before, is taken out, and
the resident of move *j* − 1 (or the new copy in step 0) is put in at the lowest
free slot or pair. After the write the unit reports the move on ``move_*`` and
waits for ``move_ready_i``, which ``fa_rule_seq`` gives after the directory's
MOVE. The bucket image is loaded from the read of the same step, so no write is
built from an image older than the last write to that bucket. The image holds
each slot's corrected data, its stored bits and its outcome. The write sets the
keep bit of every untouched slot that was read uncorrectable, so that slot goes
back exactly as stored, and every other slot, a moved copy included, is
encoded from its corrected data.

================== === ====================================================================
Port               Dir Function
================== === ====================================================================
``req_*``          in  Request: placement operation, path and copy, or slot address, pair
                       bit and action
``done_o``         out One cycle at the end, with ``ok_o`` and the new copy's ``addr_o``
``move_*``         out One relocation, held until ``move_ready_i``
``op_*``           out One bank read or write, held until ``op_ready_i``, with write data
                       and occupancy change
``bank_rd_*``      in  Read data of the eight banks
================== === ====================================================================

The read of each step checks the resident that moves in against the search,
using the copy carried from the bucket it leaves. It must still be a movable
resident of its kind that is not uncorrectable and has the rule number that the
search saw, and bucket *j* must have room for it once its own
resident is out. When the check fails, bucket *j* is still written without its
own resident, which completes the move begun by the step before, and the path
is abandoned there. The resident taken out is cleared without a check, because
its copy already stands in its new bucket and the copy list names that one.
``done_o`` then comes with ``ok_o`` low, and ``fa_rule_seq`` treats the copy as
not placed. A move acknowledged while ``req_op_i`` is ``PLACE_CLEAR`` abandons
the path in the same way at the next step, whatever that step's check gives.

The assertions of ``fa_place_move`` check every bank write against the bucket
read before it.

================================ ================================================================
Assertion                        Property
================================ ================================================================
``MakeBeforeBreak``              A slot that held a copy changes only when that copy was written
                                 into its new bucket by the previous step
``UntouchedSlotsKept``           Every slot that the step does not change is written back bit for
                                 bit
``PathBucketWrittenOnce``        Each bucket of a path is written at most once
``PathBucketsDistinct``          The buckets of a path differ within each bank
``UncorrectableNeverRewritten``  An uncorrectable slot is written back as stored, or only
                                 cleared, by a delete or as a resident taken out, or, once the
                                 resident that left it stands whole in its new bucket, given the
                                 next copy of the path
``ChangedSlotEncoded``           Every changed slot is written with its keep bit clear, so that
                                 it is encoded
``NewCopyPending``               The new copy is written pending
``OccDeltaMatches``              The occupancy change equals the change of used slots
================================ ================================================================

The same section holds the invariants of the request in flight. They are
written as clocked assertions of one expression, because the proof of
relocation takes them as lemmas, and they run in every simulation as well.

=========================== ==================================================================
Invariant                   Holds
=========================== ==================================================================
``IdleQuiet``               An idle unit offers no operation or move and waits for no read
``ReadIssued``              While a step reads, the operation offered is the read of the step
``ReadReturning``           While the unit waits, a read is in flight or its summary is being
                            formed
``WriteBuilt``              Planning and building offer nothing
``WriteOffered``            While the unit writes, the operation offered is the write of the
                            current bucket of the step
``MoveOffered``             A move is offered only after a write that put a resident in
``StepInPath``              The step never passes the path length
``MovedIntoPath``           The plan puts a resident in exactly when the check of the step
                            passed, and abandons the path otherwise
``MoveOfStepBefore``        A step that takes a resident out takes the one that the step
                            before wrote into the next bucket
``MoveOfThisStep``          The move reported names the slot read and the slot written
``ImageAsRead``             Until it is built, the write image is the bucket as read
``ImageAsPlanned``          The image written is the bucket as read, changed only by the plan
``CarryAsRead``             The carried copy is the resident as read, or the new copy, and
                            after planning it names the bucket it left
``PlanMatchesRead``         A copy goes only into a free slot or a slot taken out, and a
                            single-copy request changes only its own slots
``SummaryOfRead``           The summary used by the plan is that of the buckets read
``PlanHeld``                The plan stays as it was made until the write is done
=========================== ==================================================================

Proof of relocation
^^^^^^^^^^^^^^^^^^^

``make formal`` proves without a bound that ``fa_place_move`` carries out every
path of up to four moves that the search can return make before break, with
any grant delay from the engine and with a stop at any move. The proof follows one resident or IPv6 pair,
picked anywhere at the start of each request, and lets every other slot read
as any value, so it covers every resident without a model of the banks. It
shows that a resident leaves its slot only when its whole copy already stands in its alternate bucket, that a live copy of every
resident stands in every cycle (an IPv6 pair as a whole), that only the slots
of the path's moves and free slots that take a copy change, that every bucket
is written once from a read of it with no operation in between, and that a
placement ends in the cycle after its last write, after at most two operations
per bucket of the path. The proof runs by k-induction of depth 12, in under a
minute, in the CI run of ``make formal``. The document "Formal proofs" (section "Relocation")
gives the wrapper, its assumptions, the lemmas and the run times.

Delete and modify action
~~~~~~~~~~~~~~~~~~~~~~~~

Both start with a directory READ. An uncorrectable entry ends the command with ECC
(kind DIRECTORY, the rule number as address) and a free entry with
RULE_NOT_FOUND. Otherwise ``fa_rule_seq`` runs a check walk and then a write
walk over the copy list. When the check walk stops at a LINK or MISMATCH error,
the command completes with that error and nothing has been written. When the
write walk stops, which only an upset between the two walks can cause, the
command completes with that error, and the directory entry and the checkers are
left as they are. Both walks read the entry again at their start, and a walk
that finds it uncorrectable does not start. The command then completes with ECC,
kind DIRECTORY and the rule number, and nothing has been written, because the
check walk writes nothing. Otherwise delete writes the entry to 0 and releases
the checkers named by the entry. Both complete with ECC and the lowest
uncorrectable slot when any slot copy was uncorrectable, and with DONE
otherwise. Modify action leaves an IPv6 pair with an uncorrectable half
unwritten, both halves. A corrected entry, link word or slot is used as
corrected, as if it were clean, and the command writes it encoded.

Copy list walks
~~~~~~~~~~~~~~~

``fa_copy_walk`` starts with a directory FIRST, which reads the entry again and
gives the head, the copy count and the entry's outcome, and then takes one NEXT
per copy. NEXT returns the corrected link word of the current copy with its
outcome and
moves the directory's walk to the next copy, so every copy's link word is read,
the last one's included. For each copy the walker reads the copy's bucket (one
``OP_BANK_READ``) or word 2 of its TCAM entry and of the odd entry of a pair,
keeps the copy's one or two slots, and compares rule number, kind and state as
corrected (as stored for an uncorrectable slot). The walker takes the decoded
return. The checks run in a registered cycle of their own after the capture, so
the 32-to-1 slot select never shares a cycle with them.

A walk does not start from an uncorrectable entry. The directory then
starts no walk (``walk_valid_o`` stays 0), and the walker stops in its first
step with DIRECTORY and the rule number, before any copy is read or written.
The sequencers read the entry at the start of each command, so only an upset
during the command can bring this about.

Every walk checks the list's form on each link word that is not uncorrectable,
before
the copy is read. The walker keeps the address of the copy before and the
number of copies visited. The copy at ``head`` must have ``prev_valid`` 0,
every later one ``prev_valid`` 1 and ``prev`` equal to the address before, and
``next_valid`` must be 0 exactly at copy number ``copies``. A list of the
wrong form stops the walk with MISMATCH. Because the directory also ends the
walk after ``copies`` steps, a walk that was not stopped has visited exactly
``copies`` copies.

================ ===================== ============================================ ===========================
Walk             Slot copy             TCAM copy                                    Stops at
================ ===================== ============================================ ===========================
Check            Read only             Read only                                    LINK, MISMATCH
Delete           ``PLACE_CLEAR``       All-zero write of the entry or pair          LINK, MISMATCH
New action       ``PLACE_SET_ACTION``  Word 2 patched with the action, written      LINK, MISMATCH
                 unless a half fails   back
Clean-up         ``PLACE_CLEAR``       All-zero write of the entry or pair          LINK, MISMATCH
Rollback         ``PLACE_CLEAR``       All-zero write of the entry or pair          LINK, MISMATCH
Verify           Read only             None                                         LINK, MISMATCH
Turn valid       ``PLACE_MAKE_VALID``  Word 2 patched with state valid, written     LINK, MISMATCH, SLOT
                                       back
================ ===================== ============================================ ===========================

Besides the errors of the table, every walk can stop at its start with
DIRECTORY. Every walk keeps its errors with ``err_merge`` of ``fa_pkg``: a LINK
or MISMATCH error stops the walk and replaces any SLOT error, and of the SLOT
errors the one at the lowest address is kept. A copy must carry the kind of
the rule's profile: kind 0 for IPv4, kind 3 for MAC, and kinds 1 and 2 in the
two halves for IPv6. The profile is the directory entry's for delete and
modify action and the command's own for an insert. A profile of 3, which only
RAW_DIR_WRITE can leave in an entry, names no kind, so the first copy is a
mismatch. The check, delete and new action
walks expect the state valid, the clean-up walk expects pending and the
rollback walk accepts either. An odd address of an IPv6 copy and an address
above 127 in a TCAM list are mismatches. A copy that fails the content check
reports MISMATCH even when its link word also fails, because the link is only
trusted once the copy is the rule's. The verify and turn-valid walks check the
address, the link word's outcome and the list's form but not the contents. The
verify walk checks the outcome of each bank copy from its read, and the
turn-valid
walk relies on the placer, which refuses ``PLACE_MAKE_VALID`` on an
uncorrectable half and returns it in ``addr_o``.

Every write of a walk goes through the placer, which reads the bucket again
and writes it whole, or is a TCAM write of the walker. Nothing else writes a
bank while a command runs, so the bucket that the placer writes is the one the
walker has just checked. For a TCAM pair the walker writes both entries in one
operation (``word_mask`` 0x44 or 0xFF), so the two halves of an IPv6 rule
change in the same cycle. Bit 3 of an entry's word mask writes its words 3 and 4
together, so an all-zero write (0x0F or 0xFF) clears the UDF fields with the
rest of the entry, and a patch of word 2 (0x04 or 0x44) leaves them as stored.

Directory and links
~~~~~~~~~~~~~~~~~~~

``fa_rule_dir`` holds the 8,192 directory entries (``fa_dir_word_t``, 39 data
bits and 7 check bits) and the 8,192 slot link words (``fa_link_word_t``, 28
data bits and 7 check bits) in single-port RAMs and the 128 TCAM links in flops,
which have no code. It decodes every word it reads and encodes every word it
writes. A corrected word is used as corrected and behaves as a clean one, with
no report and no event, and the next write of the word is encoded from it. An
uncorrectable word is never written over with fresh check bits. It takes one
request at a time. ``fa_cmd_exec`` uses READ, WRITE, LINK_READ and LINK_WRITE
for the raw commands (ARG0 bit 24 is the raw mode of both raw writes, which
stores the given check bits, and a TCAM link ignores it), and ``fa_rule_seq``
uses the rest. Between requests it makes the steps of the directory and link
walk (see `Directory and link walk`_).

=========== ========================================= ==========================================
Request     Used for                                  Result kept
=========== ========================================= ==========================================
READ        Existence checks                          ``entry_o``, ``entry_ok_o``
WRITE       Installing entry, entry after a failed
            partition, freed entry
PREPEND     Each placed slot copy and TCAM copy
MOVE        Each relocation of the placer
FIRST       Start of a walk                           ``entry_o``, ``entry_ok_o``,
                                                      ``walk_valid_o``, ``walk_addr_o``
NEXT        Next copy of a walk                       ``link_o``, ``link_ok_o``,
                                                      ``walk_valid_o``, ``walk_addr_o``
LINK_READ   RAW_LINK_READ                             ``link_o``, ``link_ok_o``
LINK_WRITE  RAW_LINK_WRITE
=========== ========================================= ==========================================

A FIRST sets ``walk_valid_o`` only for an installed entry with copies that is
not uncorrectable, so a NEXT never follows a failing entry. A PREPEND over an
uncorrectable entry writes nothing, and the old head's link is patched only
when it is not uncorrectable. A MOVE reads the entry and the moved copy's link
word and writes that word to the new slot. When the word is uncorrectable, it
is copied bit for bit with its stored check bits, nothing else of the list is
written, and the placer's move goes on. Otherwise the word is written encoded
from its corrected data, and the previous and next copies that it names are
read in turn. Each of them is pointed at the new slot, with that valid bit set,
only when its own link word is not uncorrectable and still names the old slot
(``next`` of the previous copy, ``prev`` of the next copy). The neighbours are
followed whatever the entry holds, because this check keeps a stale link, such
as one left by a freed or moved copy, from writing into another rule's list.
``head`` follows only when the entry is not uncorrectable, is installed with
copies and names the old slot as a bank copy. Both PREPEND and MOVE report in
``entry_ok_o`` whether the entry is usable.

Table, raw, counter and policer commands
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``fa_cmd_exec`` hands each command to one of two units and merges their
operations and completions. ``fa_meter_cmd`` takes READ_CNT, READ_CLEAR_CNT,
RAW_CNT_WRITE, READ_POLICER, WRITE_POLICER and WRITE_DSCP_COLOR, and
``fa_table_cmd`` takes every other opcode and answers an unknown one with
BAD_ARG. The operation, its write data and the completion are taken from the
unit that received the last command, so the write data stays on the port
through the settle window after that unit has gone idle.

``fa_table_cmd`` runs one command through a small sequencer. A 1,280-bit image
register holds the data of the command in flight. It serves as the held bucket
of a read-modify-write, as the write data and, in its low 128 bits, as the
completion data.

========================= ==========================================================================
State                     Work
========================= ==========================================================================
``ST_IDLE``               Waits for its start
``ST_PREP``               Checks arguments, picks the operation kind or serves a direct read,
                          and loads the write data of an action, default or checker write
                          into the image register
``ST_ISSUE``              Presents the operation, goes on when the engine accepts it
``ST_WAIT_READ``          Loads the returning read data into the image register
``ST_PATCH``              Writes the new word into the held slot
``ST_COUNT``              Counts the slot's change of state for the occupancy and issues the
                          bucket write
``ST_EXTRACT``            Selects the requested slot word as stored and takes the slot's
                          outcome for the flags
``ST_DIR_REQ``            Sends a directory or link READ or WRITE
``ST_DIR_WAIT``           Waits for the directory and captures a read with its outcome
``ST_DONE``               Presents the completion until the queue takes it
========================= ==========================================================================

At the start the sequencer keeps the opcode, the tag, the ARG0 fields that it
uses and the 128 bits of ARG1 to ARG4. The partition set-up needs ARG1 to
ARG8, so it is loaded into the image register at the start instead.

A raw slot write is a bank read followed by a bank write of the whole bucket.
In raw mode (ARG0 bit 24) the image is the stored bucket, only the given word
changes, check bits included, and every keep bit is set, so a planted error in
any other word or slot survives. In encoded mode the image is the decoded
bucket, whose corrected data carries the stored check bits, and the slot
written is encoded anew. The other slots keep their bits when they are
uncorrectable and are encoded from their corrected data otherwise. The
occupancy counts the written slot by its state as lookups decode it, so a raw
write whose planted error reaches the state field counts the corrected state.
No other command or fix can write the bank in between, because the engine runs
one command or one fix at a time.

``fa_meter_cmd`` runs the same sequence without the patch and directory states
(``ST_PREP``, ``ST_ISSUE``, ``ST_WAIT_READ``, ``ST_CHECK``, ``ST_DONE``). Its 131-bit data
register holds the write data and then the read data of the command. The
counter commands issue one ``OP_COUNTER`` operation each, with the rule
number in ``index`` and the counter operation in ``word_mask``. RAW_CNT_WRITE
places ``fa_cnt_pair_t`` in the data register: the packet
count from ARG1 and ARG2, the byte count from ARG3 and ARG4, and ARG0 bits 17,
18 and 19 as the two saturation flags and the error flag. In raw mode (ARG0 bit
16) it places the stored word instead, with the check bits of ARG5, and sets
the raw flag in bit 3 of ``word_mask``. READ_CNT and READ_CLEAR_CNT wait for
the pair and complete with it in the data words. The UNCORRECTABLE flag is the
error flag of the pair read or an uncorrectable outcome, and CORRECTED a
corrected outcome. RAW_CNT_READ (``CNT_RAW_READ``) takes the stored word, and
``ST_CHECK`` decodes the selected word from the data register for its flags.

The policer commands issue one operation each. READ_POLICER sends
``OP_POLICER`` with ``POL_READ`` and completes with ``{16'b0, Tp, 16'b0, Tc}``
in the 128 data bits. WRITE_POLICER first checks its arguments and completes
with BAD_ARG, without an operation, when PIR < CIR, CBS = 0, PBS = 0, or a
bucket cannot fill within the elapsed clamp. Because CBS is below
2\ :sup:`24`, CBS·2\ :sup:`24` > CIR·(2\ :sup:`32`-1) holds exactly when CBS
≥ CIR·2\ :sup:`8`, so each bucket needs one 40-bit compare. Otherwise it places
``fa_pol_cfg_t`` (ARG1 to ARG4 and the color-aware bit ARG0[16]) in the low 113
bits of the data register and sends ``OP_POLICER`` with ``POL_WRITE``.
WRITE_DSCP_COLOR sends ``OP_DSCP_MAP`` with the DSCP value in ``index`` and the
pre-color in ``word_mask``. With ARG0 bit 16 set it sends ARG0[2:0] as the
PCP value and sets bit 2 of ``word_mask``, which selects the PCP map.

RAW_TCAM_READ and RAW_TCAM_WRITE take the word from ARG0 bits 18:16 and
complete with BAD_ARG for words 5 to 7. The TCAM writes words 3 and 4 under one
enable, so a raw write of either word is a TCAM read of the other one followed
by a write of both, with the word read placed beside the given one in the image
register. Nothing else writes the TCAM in between, because the engine runs one
command at a time. The raw slot commands read only bits 17:16 of the word field.

SETUP_UDF completes with BAD_ARG, without an operation, for profile 3.
Otherwise it sends one ``OP_UDF_WRITE`` and completes once the operation has
been accepted, which is the cycle in which it enters S1.

RAW_RANGE_WRITE sends the checker configuration and, when the write is
accepted, sets the checker's reference count in the planner. RAW_RANGE_READ
returns that count next to the configuration read from ``fa_range_check``.
SETUP_PARTITION takes the profile from ARG0 bits 10 and 9 and completes with
BAD_ARG for profile 3 or a position above 379, the last of the gather space. It
then checks PART_NOT_EMPTY against BANK_OCC, which also refuses a change of
profile alone while the partition holds a slot. WRITE_DEFAULT completes with BAD_ARG, without an
operation, when ARG0 bits 2 and 0 are both set (profile 3). RAW_DIR_WRITE takes
entry bits 38:32 from ARG2[6:0], and RAW_DIR_READ returns them in data1[6:0].

Init walker
~~~~~~~~~~~

After the reset release ``fa_init_walker`` runs two walks side by side. The
first issues 8,192 ``OP_INIT`` operations through the arbiter, one per cycle.
Step *i* clears counter pair *i*, action word *i* when *i* is below 2,048,
policer *i* when *i* is below 1,024, bucket *i* of all eight banks when *i* is
below 256, and TCAM entry *i* when *i* is below 128. A policer clear writes a
zero setup and zero tokens, and the step's time as last update, which no
request can tell from zero because both rates are zero. The second walk writes a
free entry into each of the 8,192 directory words and a zero into each of the
8,192 link words, one address per cycle, through the init port of
``fa_rule_dir``. Its first 128 steps also clear the 128 TCAM links, which are
flops without a reset. Zero words are codewords of every code, so the cleared tables
decode as clean. The walker is busy until both walks have ended,
which takes 8,192 cycles. The last counter clears are still in the pipeline
then, and every key and operation that follows them sees the cleared pairs.
While the walker is busy, its operations take the place of engine operations
on the operation port, and the engine gives no turn. The scrubber, the fix
queue and the walk start only when it has ended, with their pointers at 0,
because before then they would read words that the walker has not written and
could write re-encoded garbage back behind it.

Fix queue
~~~~~~~~~

``fa_fix_queue`` takes at most one bucket post and one action post per cycle
from ``fa_lookup_back``, which drives them from registers. The queue registers
each post once and classifies it in the next cycle, and posts made while the
initialization runs are dropped there. The compares of a post with the fix in
flight, the fence and the hard-error table are made in the cycle in which the
post arrives, from the post's own address, and registered with it. The fence
compare also records whether the fence stays open in the next cycle, so the
classification does not decode the fence counter. Three cases
are forwarded into that result, because the state that they compare with can
change in between: the head taken as the new fix, a fix write that moves the
fence, and an entry added to the hard-error table. Only the merge compares with
the eight entries and the choice of a free entry are left for the second
cycle. An address is a bucket index with a mask
of banks, or an action index. Each post is taken through these checks in order:

1. A post is stale when it names the fix in flight, or an address that a fix
   wrote less than ``PostDistance`` (8) cycles before. The item that made it
   entered S1 before that write, so it saw the old word. The banks that the fix
   covers are removed from a bucket post, and a post with no bank left, or a
   stale action post, is dropped as a duplicate.
2. A post that names an address of the hard-error table is not queued. When the
   entry has not been reported in this pass, the post records a hard error and
   marks the entry. Otherwise it is dropped silently.
3. A bucket post whose index an entry holds ORs its banks into that entry, and an
   action post whose index an entry holds is dropped.
4. Any other post takes a free entry, the bucket post first. A post that finds
   no free entry is dropped and counted, and ``fix_drop_o`` gives the number of
   posts dropped in the cycle, which FIX_DROPS adds up.

The eight entries form a FIFO in flops, and the fix sequencer takes the oldest.
A post that meets the head in the cycle in which the head is taken merges into
it and goes along with the fix, because the sequencer takes the bank mask one
cycle after the start. The merge is on the registered post and the pop only
selects, so the pop stays off the classification.

The hard-error table holds up to eight addresses, in the order added, each with
the banks that its fix wrote. A fix that wrote adds its address when the table
has room. The table is cleared when a scrub pass ends, and an address added in
that cycle is kept as the first entry of the new pass. The pass ends
``PostDistance`` - 1 (7) cycles after ``scrub_wrap_i``, in the cycle in which the
post of the pass's last scrub read is classified, so that post still meets the
table of its own pass. A bucket post names an entry when the index is equal and
a bank is shared, and the oldest such entry decides. A bucket post and an action post can both record a
hard error in one cycle, so the hard errors wait in a queue and leave one a
cycle on ``hard_event_o``. The queue has eight entries, one for each entry of
the table, because keys at full rate on four listed buckets and four listed
action words report eight hard errors in four cycles, while only three leave.

Fixes
~~~~~

``fa_fix_seq`` runs one fix a turn. For a bucket entry it takes the banks of the
mask from the lowest up. For each bank it reads the bucket in that bank alone
(``OP_BANK_READ`` with one bank in the mask) and waits for the decoded return.
When a slot of the bucket is still corrected, it writes the bucket back from the
decoded return, with the keep bit of every uncorrectable slot set, so that
corrected slots are re-encoded, clean slots come back as they were and
uncorrectable slots keep their stored bits. Otherwise it writes nothing and goes
to the next bank. For an action entry it reads the action word and writes it
back re-encoded, with its own encoder, when it is still corrected. A fix makes
no event and no post, because its reads are engine operations, which post
nothing.

A fix reports each write and its end to the fix queue, with the banks written
(``written_o``) and whether the action word was written, for the fence and the
hard-error table. The flags are cleared when the fix ends, so the sequencer
holds none while it is idle (``IdleWithoutWrites``). The read of a fix always finds the word that the last command
left, because no command runs during a fix and only the engine writes the banks
and the action table, so a fix never carries stale data over a command's write.
The worst fix is a bucket corrected in all eight banks, 8 reads and 8 writes, or
16 operations.

Directory and link walk
~~~~~~~~~~~~~~~~~~~~~~~

``fa_rule_dir`` holds the walk pointer (WALK_STATUS.NEXT) and its pass count. A
walk step is granted only while the directory is idle and no request waits. It
reads directory entry *p* and the link word of slot address *p*, decodes both,
writes back re-encoded each that is corrected and leaves an uncorrectable word
as it is. The step reports at most one corrected event (directory with the rule
number *p*, else link with the slot address *p*, MORE when both) and one
uncorrectable event in the same way, and then advances the pointer, counting a
pass when it wraps after 8,191. A step takes one directory request, so it ends
before the next command gets its turn, and a copy walk in progress is not
disturbed by it, because steps come only between commands.

Engine images
~~~~~~~~~~~~~

Every engine bank read returns the stored buckets in S3 and the decoded buckets
with each slot's outcome in S4. The units that build bank writes
(``fa_place_move``, ``fa_table_cmd``, ``fa_copy_walk`` through the placer and
``fa_fix_seq``) keep an image of the bucket with each slot's corrected data, its
stored bits and its outcome. A slot that the command changes is encoded by the
operation port. An untouched slot goes back exactly as stored when it is
uncorrectable and in every raw-mode write, and is encoded from its corrected
data otherwise. The decoded return carries the stored check bits in each slot's
``ecc`` field, and for an uncorrectable slot its data is the stored data, so an
image loaded from it alone holds the stored bits of every slot that must keep
them. Engine reads make no events and no posts.

Completion bounds
~~~~~~~~~~~~~~~~~

The time of a command runs from the cycle in which the engine pops it from the
command queue to the cycle in which its completion is posted to the completion
queue. The worst case is reached at full key load, where keys arrive in every
cycle and each operation gets only its guard slot. From its request an
operation then takes at most 2 cycles to reach ``op_o``, 63 cycles behind keys,
its S1 cycle and the settle window of 8 cycles, or 74 cycles. The requester's
own steps between two operations (walk steps, the plan and build of a bucket
write, the decisions of the search) are allowed 16 cycles more, so each
operation counts 90 cycles. Each directory request counts 32 cycles, and the
steps that issue neither (argument checks, the planner's expansion, ranking,
copy generation and read returns) are allowed 4,096 cycles per command. The
turns can put one fix and one walk step ahead of a command (see `Turns`_). The
worst fix takes 16 operations (see `Fixes`_), or 1,440 cycles, and a walk step
one directory request, or 32 cycles, so every bound grows by 1,472 cycles. The
bound of a command with *N* operations and *D* directory requests is therefore
90\ *N* + 32\ *D* + 4,096 + 1,472 cycles.

A walk visits at most ``copies`` copies of the directory entry, which is 127
at most. An insert links at most 64, but an upset or a raw write can raise the
count, so every walk below is counted at 127 copies. A slot copy costs one
bucket read in a check or verify walk, a bucket read and write in a valid walk
and three operations in a delete, new action, clean-up or rollback walk (the
walker's read, and the placer's read and write). A TCAM pair costs at most as
much, with two word reads and one write. Each visited copy also takes one
directory NEXT, and each walk one FIRST.

The worst insert has the most copies, 64 (16 combinations at a RANGE_LIMIT of
16, each with two wildcards), and every copy takes the longest search and a
path of four moves, 859 operations by `Reads and time`_, with one PREPEND and
four MOVEs. Every partition then fails at its last copy, the retry (at most 4
combinations once the longer range is on a checker, so 16 copies) fails the
same way, the rule spills to four TCAM pairs, and the valid walk fails at the
last copy, so a rollback follows.

=========================================================== ========== =========
Insert step                                                 Operations Directory
=========================================================== ========== =========
Entry read, ten writes that install it, and its free                 0        12
Checkers taken (3), the retry's checker (1), released (3)            7         0
Four partitions of 64 copies, 859 operations each              219,904     1,280
Their clean-up walks of 63 copies                                  756       256
Retry, four partitions of 16 copies                             54,976       320
Their clean-up walks of 15 copies                                  180        64
TCAM, four pair writes and PREPENDs                                  4         4
Verify walk                                                        127       128
Counter clear, valid walk and rollback                             763       256
Total                                                          276,717     2,320
=========================================================== ========== =========

================================= ========== ========= ======================
Command                           Operations Directory Bound (cycles)
================================= ========== ========= ======================
INSERT                               276,717     2,320 24,984,338 (43.5 ms)
DELETE, MODIFY_ACTION                    638       258 71,244
Every other opcode                         2         1 5,780
================================= ========== ========= ======================

A walk that finds its entry failing issues only its FIRST and ends the command,
so it only shortens a command, and the bounds above stay as they are.

DELETE and MODIFY_ACTION read the entry, walk 127 copies twice (254
operations to check, 381 to write), release up to three checkers and write the
entry. Of the other commands, RAW_SLOT_WRITE issues the most operations, a
bucket read and its write, and so does a RAW_TCAM_WRITE of word 3 or 4, a word
read and the write of both words. The counter and policer reads return within the
4,096 cycles, and so do the directory and link commands, which issue a single
directory request.

The assertion ``CommandWithinBound`` of ``fa_host_if`` checks these bounds in
every simulation. It counts the cycles from the pop (``cmd_valid_o`` and
``cmd_ready_i``) and fails when the completion (``cpl_valid_i`` and
``cpl_ready_o``) has not been posted by the bound's last cycle, so a command
posted *B* cycles after its pop passes and a command still running one cycle
later fails. The bounds are far above the times measured by ``t_throughput``
(`Reads and time`_), because they assume that every search is exhausted.

Checks
~~~~~~

The engine asserts that at most one unit requests the operation port and that
only the owner's operation is accepted, that the owner keeps its request until
acceptance, that the write data holds through the settle window, and that every
bank write names one bank. It asserts that each popped command ends in exactly
one completion from one sequencer, posted only when no operation is pending.
``fa_rule_seq`` asserts one completion per command, a write walk only after a
check walk that passed and nothing after a walk that stopped. It also asserts
that an insert without the UDF-valid bit holds a UDF value and mask of 0 and that
no insert starts with a UDF value bit outside its mask. ``fa_rule_image`` and
``fa_copy_gen`` assert that every copy and TCAM entry that the sequencer takes
carries the rule's UDF value and mask, with the value inside the mask and each
present bit equal in value and mask. ``fa_copy_walk``
asserts that a check or verify walk never writes, that nothing is written after
a LINK or MISMATCH error, that a walk visits no more copies than the entry's
``copies``, that a walk that was not stopped has visited exactly ``copies``
copies, and that a walk whose entry fails at its start visits no copy, writes
nothing and reports DIRECTORY with the rule number. ``fa_insert_seq`` checks
that the copies placed in a partition match ``part_copies`` and belong to the
ranked partition, that a placer move never meets its done, that ECC always
carries an error, that an insert that found its own entry failing ends without
releasing a checker or writing the entry, that a walk that does not start ends
the insert in the same way, that a placer stopped at such a move reports
its copy as not placed, and that every TCAM copy is written whole and pending.
The walker checks that a TCAM clear writes the whole entry or pair and that a
patch writes only word 2. ``fa_rule_dir`` asserts that an uncorrectable entry or
link word is never written over, that a failing moved link is copied as read and
followed no further, that a move writes only a neighbour that its link names and
that names the old slot back, and that no walk starts from a failing entry.
``fa_cmd_exec`` asserts that at most one of its units is busy and that the port
and the completion follow the unit that received the command. ``fa_tcam_space``
checks TCAM_OCC against its bitmap and that every reported free entry and pair
is free. ``fa_table_cmd`` asserts that no operation names profile 3 or a TCAM
word past 4, that a merged raw write reads the other word of words 3 and 4 and
writes group 3, and that SETUP_UDF completes with DONE exactly when its
operation has been accepted. ``fa_op_port`` asserts that a UDF write comes from
the executor and names one of the six chunks of profiles 0 to 2.

``fa_op_port`` asserts that at most one command, fix or walk step is given a
turn in a cycle, that fixes and walk steps run only between commands and never
during the initialization, that a fix issues operations only while it runs, that
the keep bits hold with the write data through the settle window, and that a
command that can start loses at most two turns in a row. ``fa_fix_queue``
asserts that no two entries hold the same address, that the count matches the
valid entries, that the queue and the hard-error table never overflow, that
nothing is queued or marked during the initialization, that only the head is
taken, that an entry always names work, and that each post merges into or hits
at most one entry. ``fa_fix_seq`` asserts that it reads one bank at a time,
that the decoded return follows the stored one by one cycle, that an
uncorrectable slot of the image equals the stored slot and that its bank mask
only shrinks. ``fa_rule_dir`` asserts that a walk step is granted only when the
directory is idle and that its events come only from a step.

Extending the block
-------------------

A new command goes into ``fa_table_cmd`` or ``fa_meter_cmd`` when it needs a
few operations of its own, with its opcode added to the routing in
``fa_cmd_exec``, and into ``fa_rule_seq`` when it works on the copies of a
rule. A unit
that issues operations becomes one more requester of the operation port in
``fa_op_port``. It must keep its request and write data stable until the
operation is accepted, keep the write data for the settle window, and take read
data only while it owns the port. A bucket write must always be built from an
image that holds the bucket as last written, with the keep bits set for the
untouched uncorrectable slots, so that they go back as stored.

The latency is fixed by ``Latency`` in ``fa_pkg``, and the assertion
``FixedLatency`` checks the cycle of every FIFO push. The policer's depth is
``PolicerLatency`` (11), and its color must meet the result at the push, which
the assertion ``ColorAtPush`` checks. A unit that lengthens the policer must
therefore lengthen the pipeline as a whole.

Writes that land after S9 cannot rely on the sideband bus, because the settle
window ends there. You can capture the data into the pipeline by S9 or raise
``OpSettleCycles``, which slows every command.

Timing
------

The block runs on one clock of 575 MHz (1,739 ps). The constraints in
``syn/fa_acl.sdc`` set 40 ps of setup uncertainty, time every port against the
clock's arrival at one register clock pin of the design and declare the paths
from ``rst_ni`` false. The layout takes that exception back for the
synchronized reset of every unit after the floorplan, so the unit resets are
timed for recovery and removal from placement on. Only the chip reset into the
synchronizer stays untimed. The constraints hold no other exception. ``make synth`` synthesizes the full-size
``fa_acl_top`` and the TCAM on its own at the slow corner and writes
``build/synth/report.txt``. The Tools document (section "Synthesis") describes
the synthesis script, its settings and what makes its figure move between runs
of nearly the same RTL.

Decode stage
~~~~~~~~~~~~

The slot decode in S3 is the longest lookup path. It starts at the clock of a
bank macro (about 0.22 ns to its outputs), forms the 10-bit syndrome of a slot
over about 128 inputs per check bit, compares it with 302 data columns and 10
unit columns and ends in the outcome register ``s4_status_q`` of the slot. The
correction itself is one XOR per data bit behind the column match and ends in
the registered slot. ``make synth-fa_lookup_front``
gives this stage a worst setup slack of -79.0 ps with an ideal clock and +50.4 ps
by the layout estimate, at the slow corner and 575 MHz, on the path from the
outputs of a bank macro to ``s4_status_q``. The syndrome bits drive nets of 70
to 90 pins, and synthesis leaves the buffering of such nets to the layout, so
the ideal-clock figure of this stage moves by over 100 ps between seeds
(``SYNTH_SEED`` 1 and 2 give -155.4 ps and +29.7 ps). The layout of the front
end at ``Banks=2`` meets setup with +367.6 ps at the slow corner.

Chunk extraction
~~~~~~~~~~~~~~~~

With the whole UDF extraction in S1, the key's profile reached the chunk
adders through the decode that also drives the lane selects, and ``make
synth-fa_lookup_front`` missed the ideal clock by 114 ps on the path into the
chunk bits of the S2 key register. With the placement at the handshake (see
`User-defined fields`_), the same run gives the byte select in S1 a slack of
+742 ps, the range compare +541 ps, and the placement +342 ps on its path from
``key_i``, which starts behind the 520 ps input delay. The extraction therefore
takes no stage of its own, and the latency stays 21 cycles.

The range checker and UDF writes are decoded from the granted operation
(``op_ready_o`` and ``op_i``) rather than from the S1 select. The scrub read's
grant drives every bucket bit of the S1 operation, and at ``Banks=2`` the
checker write enables behind it missed the ideal clock by up to 27 ps. Decoded
from the port, the write enables have +151 ps at full size.

Update paths
~~~~~~~~~~~~

The specification times lookups, not commands, so the update paths take a
register wherever a late request met wide logic. Each register below is off
the lookup path and leaves the order in which items enter S1 as it was.

========================================= ====================== ===============================================
Register                                  Module                 Path it cuts
========================================= ====================== ===============================================
``port_valid_q``, ``port_op_q``,          ``fa_op_port``         Requester state through the grant into the S1
``port_wdata_q``                                                 select, the range checker configuration and
                                                                 every write that the operation carries
``pol_rd_valid_q``, ``pol_rdata_q``       ``fa_lookup_back``     Policer write-stage adders into the image
                                                                 register of ``fa_cmd_exec``
``first_was_used_q``,                     ``fa_tcam_space``      Read of the used bitmap into the TCAM_OCC
``second_was_used_q``                                            adder
``idle_q``, ``wait_level_q``              ``fa_place_search``    Decode of the search state into the load
                                                                 enables of the 108 path bits
========================================= ====================== ===============================================

The policer loop keeps its registers. P11 forms both candidate sums from the
held operands and picks one after the adders, as described in section "Loop
stage", which takes the outcome registers off the front of the adders.

``idle_q`` and ``wait_level_q`` copy the search state rather than delay it, so a
search takes the same cycles as before. Without them, ``make synth`` timed the
decode of ``state_q`` into the path through two nets of about 90 pins, and 53
path bits missed setup by up to 64.8 ps with an ideal clock. With them, the
path bits have +618.5 ps and the worst endpoint of the search is
``deep_side_q``, at +102.4 ps.


Results
~~~~~~~

``make synth`` writes the slack of every unit, the standard-cell area without
the macros and its ratio to the TCAM synthesized on its own, whose limit is 4,
to ``build/synth/report.txt``. The README gives the figures of the current RTL.
The layouts are made unit by unit, some at reduced sizes, and the README
gives their results at both corners.
