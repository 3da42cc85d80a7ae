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

This guide describes the RTL as it stands. What is seen at the ports and
registers is fixed by the interface specification, and this guide does not
repeat it. Several units are not built yet (see `What is not built`_).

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
``fa_host_if``           ``fa_acl_top``        APB4 completer, queues and scrubber                  ``rtl/fa_host_if.sv``
``fa_apb_regs``          ``fa_host_if``        Register map, interrupt, parity recording            ``rtl/fa_apb_regs.sv``
``fa_cmd_queue``         ``fa_host_if``        16-deep command queue on a single-port RAM           ``rtl/fa_cmd_queue.sv``
``fa_cpl_queue``         ``fa_host_if``        16-deep completion queue in flops                    ``rtl/fa_cpl_queue.sv``
``fa_scrubber``          ``fa_host_if``        Bucket counter for scrub reads                       ``rtl/fa_scrubber.sv``
``fa_update_engine``     ``fa_acl_top``        Command sequencer, rule directory, occupancy         ``rtl/fa_update_engine.sv``
``fa_init_walker``       ``fa_update_engine``  Clears the tables after reset                        ``rtl/fa_init_walker.sv``
``fa_lookup_front``      ``fa_acl_top``        Stages S1 to S4                                      ``rtl/fa_lookup_front.sv``
``fa_slot_arbiter``      ``fa_lookup_front``   Key handshake, credits, guard, S1 selection          ``rtl/fa_slot_arbiter.sv``
``fa_range_check``       ``fa_lookup_front``   16 range checkers                                    ``rtl/fa_range_check.sv``
``fa_key_builder``       ``fa_lookup_front``   Address lanes and common lane                        ``rtl/fa_key_builder.sv``
``fa_partition_index``   ``fa_lookup_front``   Partition set-up, gather and bucket hash             ``rtl/fa_partition_index.sv``
``fa_rule_bank``         ``fa_lookup_front``   One bank of 256 buckets, eight instances             ``rtl/fa_rule_bank.sv``
``fa_slot_compare``      ``fa_lookup_front``   Match and parity of one slot, 32 instances           ``rtl/fa_slot_compare.sv``
``fa_lookup_back``       ``fa_acl_top``        Stages S3 to S19 and the result port                 ``rtl/fa_lookup_back.sv``
``fa_counter``           ``fa_lookup_back``    8,192 packet and byte counter pairs                  ``rtl/fa_counter.sv``
``fa_policer``           ``fa_lookup_back``    1,024 two-rate three-color meters, DSCP map          ``rtl/fa_policer.sv``
``fa_policer_refill``    ``fa_policer``        Refill of one bucket, two instances                  ``rtl/fa_policer_refill.sv``
``fa_policer_loop``      ``fa_policer``        Precompute and loop stage of the meter               ``rtl/fa_policer_loop.sv``
``fa_tcam``              ``fa_lookup_back``    128-entry overflow TCAM and its minimum tree         ``rtl/fa_tcam.sv``
``fa_merge``             ``fa_lookup_back``    Lowest rule number over slots and TCAM               ``rtl/fa_merge.sv``
``fa_action_table``      ``fa_lookup_back``    Action RAM, default and fail-safe actions, result    ``rtl/fa_action_table.sv``
``fa_result_fifo``       ``fa_lookup_back``    24-entry result FIFO                                 ``rtl/fa_result_fifo.sv``
``fa_ram_sp``            several               Single-port RAM wrapper                              ``rtl/fa_ram_sp.sv``
``fa_ram_1r1w``          several               One-read one-write RAM wrapper                       ``rtl/fa_ram_1r1w.sv``
======================== ===================== ==================================================== ===========================

Pipeline
--------

A key accepted in cycle c0 is registered in the slot arbiter and occupies S1 in
c1, S2 in c2 and so on. Through S3 every stage carries one ``fa_pipe_t`` (item
kind, operation and lookup key). From S3 on, ``fa_lookup_back`` carries only a
small item record (kind, operation kind, operation index, the low three bits of
``word_mask``, frame length, DSCP and profile) next to the data that each unit
produces.

Stages
~~~~~~

======= ================================ =====================================================================
Stage   Units                            Work
======= ================================ =====================================================================
S1      ``fa_slot_arbiter``              Selects the item for S1
S1      ``fa_range_check``               Compares the selected field of each checker with its bounds
S1      ``fa_key_builder``               Places the addresses in lanes 0 and 1 and fills the common lane
S2      ``fa_partition_index``           Gathers 16 bits per partition and hashes them to two bucket indices
S2      ``fa_rule_bank``                 Drives the macro address for a probe, a read, a write or an init step
S3      ``fa_slot_compare``              Gates on state and kind, compares address, ports and small fields,
                                         folds parity in 32-bit groups, and registers these partial results
S3      ``fa_tcam``                      Compares all 128 entries and pairs IPv6 entries on the even entry
S4      ``fa_slot_compare``              Combines the partial results and the parity groups
S4      ``fa_lookup_front``              Pairs IPv6 halves, flags errors on matching slots, registers candidates
S4      ``fa_tcam``                      Takes the minimum of each group of four entries
S5      ``fa_merge``                     Reduces the 32 slot candidates to four, finds the lowest failing slot
S5      ``fa_tcam``                      Reduces the 32 group minima to four candidates
S6      ``fa_merge``                     Picks the winner of four slot and four TCAM candidates
S6      ``fa_action_table``              Addresses the action RAM with the winner's action index
S7      ``fa_action_table``              Checks the action word, picks the action, forms result and parity event
S8-S19  ``fa_lookup_back``               Result register and an 11-stage delay line, pushed into the FIFO
                                         with the color of the policer
S8-S19  ``fa_policer``                   Meters the key in S8 and shows its color in S19 (see
                                         `Policer unit`_)
S8-S14  ``fa_counter``                   Counts the hit of the result in S8, off the result path (see
                                         `Counter unit`_)
c20     ``fa_result_fifo``               ``result_valid_o`` for the key accepted in c0
======= ================================ =====================================================================

The slot compare works on the macro outputs in S3 and registers only a few
partial results per slot, so no bucket is held in flops. The slot parity is
folded into ten 32-bit groups in S3, and only the ten group bits are registered
and combined in S4.

Each reduction compares every pair of its inputs at once and selects the one
candidate that is ahead of all others, so a stage costs one comparator delay
and a one-hot select rather than a chain of comparator levels. Equal rule
numbers are resolved by position: the lower input wins a tie, and the final
pick in S6 places the four slot groups ahead of the four TCAM candidates, which
gives the tie order of the interface specification ("Merge and priority").

Operations and where they write
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each operation kind (``fa_op_kind_e``) acts at one stage. Reads return their
data to the update engine at a fixed stage.

==================== ====================== ======== ========================= =================================
Operation            Source                 Stage    Unit                      Data used
==================== ====================== ======== ========================= =================================
``OP_RANGE_WRITE``   RAW_RANGE_WRITE        S1       ``fa_range_check``        ``fa_range_cfg_t`` (34 bits)
``OP_PART_WRITE``    SETUP_PARTITION        S2       ``fa_partition_index``    ``fa_part_cfg_t`` (146 bits)
``OP_BANK_WRITE``    RAW_SLOT_WRITE         S2       ``fa_rule_bank``          Whole bucket (1,280 bits)
``OP_BANK_READ``     RAW_SLOT_READ, WRITE   S2       ``fa_rule_bank``          Data returns in S3
``OP_SCRUB``         Scrubber               S2       All eight banks           Parity report formed in S7
``OP_TCAM_WRITE``    RAW_TCAM_WRITE         S3       ``fa_tcam``               Two entry images (1,024 bits)
``OP_TCAM_READ``     RAW_TCAM_READ          S3       ``fa_tcam``               Data returns in S4
``OP_ACTION_WRITE``  WRITE_ACTION           S6       ``fa_action_table``       Action word with parity
``OP_ACTION_READ``   READ_ACTION            S6       ``fa_action_table``       Data returns in S7
``OP_DEFAULT_WRITE`` WRITE_DEFAULT          S7       ``fa_action_table``       ``fa_action_t`` (31 bits)
``OP_COUNTER``       READ_CNT,              S8-S13   ``fa_counter``            ``fa_cnt_pair_t`` (131 bits),
                     READ_CLEAR_CNT,                                           taken in S9, data returns in S12
                     RAW_CNT_WRITE
``OP_POLICER``       READ_POLICER,          S8-S19   ``fa_policer``            ``fa_pol_cfg_t`` (113 bits),
                     WRITE_POLICER                                             taken in S9, data returns in S19
``OP_DSCP_MAP``      WRITE_DSCP_COLOR       S8       ``fa_policer``            Pre-color in ``word_mask``
``OP_INIT``          Init walker            S2, S3,  Banks, TCAM,              None, zeros are written
                                            S6, S8   action table, counters,
                                                     policers
==================== ====================== ======== ========================= =================================

A write lands at the end of the stage given, except that a counter pair is
written back in S13 and a policer's configuration in S9, its last update time
in S11 and its token counts in S19. ``word_mask`` carries the policer
operation (``fa_pol_op_e``) of ``OP_POLICER`` and the pre-color of
``OP_DSCP_MAP``, whose ``index`` is the DSCP value. The rule directory, the
range checker reference counts and the occupancy counts are not read by
lookups, so the engine reads and writes them directly, outside the pipeline.

Sharing stage S1
~~~~~~~~~~~~~~~~

``fa_slot_arbiter`` gives S1 to the key accepted in the previous cycle, or else
to a waiting operation, or else to a scrub read, or else to a bubble. During
the initialization the operation port carries the steps of the init walker, and
no key or scrub read competes with them. A scrub read is the bucket of
``fa_scrubber`` in all eight banks, built by the arbiter as an ``OP_SCRUB``
operation.

Keys are admitted by credits. The arbiter starts with 24 credits (the FIFO
depth), takes one at each key handshake and returns one at each result pop.
``key_ready_o`` is a register loaded from the next credit count, the enable
(CTRL.ENABLE and the end of the initialization) and the guard. Because the FIFO
is as deep as the credit count, it cannot overflow, and the result side needs
no path back to the key side other than through that register.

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
``fa_ram_1r1w`` tiles ``fakeregfile_128x64``. The simulation models of the
macros are listed in ``rtl/fa_macros_sim.f``.

==================== ============= =================== ==========================================
Array                Words x bits  Wrapper             Macros
==================== ============= =================== ==========================================
Rule bank (each)     256 x 1,280   ``fa_ram_sp``       5 ``fakeram7_256x256`` side by side
Action table         2,048 x 32    ``fa_ram_sp``       1 ``fakeram7_2048x39``
Rule directory       8,192 x 35    ``fa_ram_sp``       4 ``fakeram7_2048x39`` in rows
Counter pairs        8,192 x 132   ``fa_ram_1r1w`` x 8 8 x 3 ``fakeregfile_128x64`` per bank
Policer setup        1,024 x 113   ``fa_ram_1r1w``     8 x 2 ``fakeregfile_128x64``
Policer last update  1,024 x 64    ``fa_ram_1r1w``     8 ``fakeregfile_128x64``
Policer tokens       1,024 x 96    ``fa_ram_1r1w``     8 x 2 ``fakeregfile_128x64``
Command queue        16 x 496      ``fa_ram_sp``       2 ``fakeram7_64x256`` side by side
Completion queue     16 x 151      None (flops)        None
Result FIFO          24 x 37       None (flops)        None
Overflow TCAM        128 x 464     None (flops)        None
==================== ============= =================== ==========================================

The range checkers, partition set-up, default and fail-safe actions, the DSCP
to pre-color map and the occupancy counters of the engine are flops. Only the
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
``index``       13     Rule number, action index, TCAM entry, checker, partition, default select
                       or init step
``word_mask``   8      TCAM words to write or read, bits 3:0 for the entry and 7:4 for the next
                       one, or the counter operation (``fa_cnt_op_e``) of ``OP_COUNTER``
=============== ====== ============================================================================

Write data does not travel with the operation. The engine drives it on one
sideband bus (``op_wdata_o``, 1,280 bits), and each unit takes its bits from
that bus at its write stage. After an operation is accepted, the engine loads a
settle counter with ``OpSettleCycles`` (8) and takes no new operation or
command until the counter has run out. After a write the bus is left unchanged
in that time, so it is stable at least from S1 to S9 of the write. The next
operation of a command enters S1 nine cycles after the previous one at the
earliest. The init walker writes zeros, which each unit substitutes for the
bus. The counter unit takes the pair of a raw counter write from the bus in S9,
the last cycle of the window, and carries it in its own pipeline from there, so
``OpSettleCycles`` stays at 8. The policer writes the configuration of a
policer write into its RAM in S9 from the bus and keeps a copy for its own
pipeline.

Read data returns on dedicated ports, each with a valid flag: the addressed
bucket of all eight banks in S3 (``bank_rd_valid``), one 128-bit TCAM word one
cycle after S3 (``tcam_rd_valid``), the action word in S7
(``action_rd_valid``), the counter pair with its flags in S12
(``cnt_rd_valid``) and the two token counts of a policer in S19
(``pol_rd_valid``). The engine waits for each in one state without a timeout.
All returns but the counter's and the policer's fall inside the settle window.
Those come after it, which costs a read those cycles and nothing else, because
the engine issues nothing while it waits.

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
other units (parity events, counter saturation, guard slots, posted
completions) are registered once before they reach the event counts and
interrupt bits.

Two parity events can arrive in one cycle, one from a lookup or a scrub read
(``par_event_i``) and one from the counter unit (``cnt_par_event_i``). The
recording logic applies the lookup or scrub event to PAR_STATUS first and the
counter event to the result, so the counter event only sets MORE when the
other one was recorded. PAR_COUNT adds both, with one adder whose carry out
saturates the count. ``counter_sat_i`` sets IRQ_STATUS.COUNTER_SAT, which
software clears like the other event bits.

Command queue
~~~~~~~~~~~~~

A write to CMD pushes the opcode, the tag and a copy of the 15 ARG registers
(496 bits) into ``fa_cmd_queue``. The queue keeps its entries in a single-port
RAM and presents the oldest one to the engine from a head register. The head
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

``fa_scrubber`` holds the next bucket and the pass count shown in SCRUB_STATUS.
Its request is CTRL.SCRUB_EN gated by the end of the initialization, and it
advances by one bucket each time the arbiter grants a scrub read. The scrub
read uses the parity checkers of the lookup path. S4 flags each slot with bad
parity, in any state, and the merge and the action table report the lowest
failing slot with source scrub.

Counter unit
------------

``fa_counter`` holds the 8,192 counter pairs in one RAM word per rule number,
read and written back by a pipeline that takes one request per cycle.
``fa_lookup_back`` makes the request in S8 from the item there: the hit of a
result with ``hit`` = 1, an ``OP_COUNTER`` operation or an ``OP_INIT`` step,
which clears the pair at its index. Hits and operations therefore meet the
counters in S1 order, and the result latency does not change.

A stored word is ``{parity, fa_cnt_pair_t}`` (132 bits) with even parity.

================= ====== ============================================
Field             Bits   Content
================= ====== ============================================
``parity``        131    Parity bit, the XOR of all 132 bits is 0
``sat_packets``   130    Sticky packet saturation flag
``sat_bytes``     129    Sticky byte saturation flag
``parity`` flag   128    Sticky parity error flag
``bytes``         127:64 Byte count
``packets``       63:0   Packet count
================= ====== ============================================

Operations
~~~~~~~~~~

================== ============ ========================================= ===============
Operation          Reads word   Writes back                               Returns
================== ============ ========================================= ===============
``CNT_HIT``        Yes          Counts plus 1 and ``frame_len``,          ..
                                saturated, flags updated
``CNT_READ``       Yes          The pair, with the parity flag set when   Pair and flags
                                the word was bad
``CNT_READ_CLEAR`` Yes          Zero pair, flags clear                    Pair and flags
``CNT_CLEAR``      No           Zero pair, flags clear                    ..
``CNT_WRITE``      No           Counts and saturation flags from the      ..
                                bus, parity flag clear, parity bit
                                inverted when the flip bit is set
================== ============ ========================================= ===============

Every operation writes its pair back, so a word found with bad parity is
rewritten with good parity by the operation that found it, which also reports
it.

Stages
~~~~~~

Stage C\ *n* of the counter is S(8 + *n*) of the lookup pipeline.

====== ======= ====================================================================
Stage  Cycle   Work
====== ======= ====================================================================
C0     S8      Request, RAM read for the operations that read the word
C1     S9      RAM data and its parity, forwarding from C4 to C6, raw write data
C2     S10     Forwarding from C3 and C4, low 32-bit adds
C3     S11     Forwarding of the high halves and flags from C4, high adds, saturation
C4     S12     Read return, ``sat_o`` and the parity event, the pair to store
C5     S13     RAM write from the bank write register
C6     S14     Copy of C5 for forwarding only
====== ======= ====================================================================

Each 64-bit add is split at bit 32. C2 adds the low halves (1 to the packet
count, the frame length to the byte count) and registers the sums and carries.
C3 adds each carry to its high half. A count saturates in C3 when the high add
carries out or the whole sum is 2\ :sup:`64`-1, and it is then replaced by
2\ :sup:`64`-1. A hit sets the saturation flag of a count that saturates, and
``sat_o`` pulses when that flag was clear.

Forwarding
~~~~~~~~~~

The word is read in C0 and written in C5, so the five operations in C1 to C5
at the time of the read may have changed it since. The RAM returns undefined
data when the read meets the write of the same word. An operation that reads
the word compares its rule number with every stage ahead and takes the value
of the nearest operation of the same rule, in three places:

* C1 takes the pair left by C4, C5 or C6, whichever is nearest, in place of the
  RAM data.
* C2 takes the whole pair left by C4 and, with priority, the low sums of C3.
  The rule comparisons for C2 are made a cycle earlier in C1.
* C3 takes the high halves and flags left by C4 when the operation directly
  ahead has the same rule. Its low half came from C3 in the cycle before.

The low sums taken from C3 are those before saturation, because the operation
ahead finds its saturation in the same cycle. When it saturates, C4 keeps a
flag per count, and the operation behind it uses 2\ :sup:`64`-1 as its input
count in C3. A carry out of the low half travels with its own operation, so
the operation behind sees the high half of its predecessor with the carry
already added. A read-and-clear or a clear ahead forwards a zero pair. A raw
write ahead with the flip bit set forwards its pair with a bad parity mark, so
the operation behind reports the parity error as if it had read the stored
word.

RAM banks
~~~~~~~~~

The RAM is eight ``fa_ram_1r1w`` banks of 1,024 words, 24 macros each, chosen
by the top three bits of the rule number. Each bank has its own write address
and data register, loaded only for writes to that bank. One register for all
192 macros would drive each write data bit into 64 macro pins, and synthesis
timed that load alone at about 0.6 ns over the 1.74 ns cycle. The read data of the bank read in C0 is
selected in C1.

Checks
~~~~~~

The unit asserts that a read returns the pair last written for its rule, that
a hit adds exactly one packet below the top and never lowers the byte count,
that saturation flags stay set and are only newly set at 2\ :sup:`64`-1, that
a read meeting a write of its word never uses the RAM data, and that a clear
writes a zero word. The first checks compare against a shadow copy of every
pair written, kept in simulation only. The cover points count forwarding from
each stage, a carry in flight and a saturation in flight.

``dv/unit/counter/tb_counter.sv`` is the unit testbench (``make -C dv
unit-counter``, also run by ``make -C dv test``). It clears all pairs, runs
the 2\ :sup:`64`-2 case with a 9,000-byte hit and a read-and-clear at every
distance from 0 to 5, carries across bit 32, saturation in flight and parity
flips, and then 200,000 random cycles of all five operations on four rules,
back to back. A plain 64-bit saturating reference in the testbench checks every
read, saturation pulse and parity event in its cycle.

Policer unit
------------

``fa_policer`` keeps the 1,024 meters in three RAMs and takes one request per
cycle. ``fa_lookup_back`` makes the request in S8 from the item there: the
meter of a key whose carried action (rule, default or fail-safe) has
``policer_en`` = 1, an ``OP_POLICER`` read or write, an ``OP_DSCP_MAP`` write,
or an ``OP_INIT`` step below 1,024, which clears the policer. The color of a
key leaves the unit in S19, in the cycle in which the key's result is pushed
into the FIFO, and is placed into the result there. Every other result is
pushed with the color 0 (none) that the policer shows for a cycle without a
meter, so the latency stays at 20.

================= =================================== ========= =========================================
RAM               Word                                Read      Written
================= =================================== ========= =========================================
Setup             ``fa_pol_cfg_t`` (113 bits)         S9        S9, by writes (from the bus) and clears
Last update       64-bit time                         S9        S11, by meters, writes and clears
Tokens            ``fa_pol_tokens_t`` (Tc, Tp)        S16       S19, by meters, writes and clears
================= =================================== ========= =========================================

A policer read writes nothing, so it leaves the meter exactly as later keys
would have found it. The setup is read and written in the same stage, so it
needs no forwarding. The DSCP map is 64 two-bit flops, read by meters and
written by ``OP_DSCP_MAP`` in S8. Its entry goes with the request, and the
color-aware bit decides in the loop stage whether it is used.

Time
~~~~

A free-running 64-bit counter is counted in two 32-bit halves. The high half
steps when the low half wraps, from a carry registered one cycle early, so no
carry chain is longer than 32 bits. Every request samples it in S10, so the
time of an item is its S1 cycle plus nine, and an operation *d* slots
behind another on the same policer has an elapsed time of exactly *d*. The
counter is reset to 0 and does not wrap in service.

Stages
~~~~~~

Stage P\ *n* of the policer is S(8 + *n*) of the lookup pipeline.

====== ======= =========================================================================
Stage  Cycle   Work
====== ======= =========================================================================
P0     S8      Request, DSCP map read or write, RAM address registers
P1     S9      Setup RAM read or write, last update read
P2     S10     Time sampled, time minus last update in four 16-bit pieces, setup taken
               from the RAM or from the copy of a write
P3     S11     New last update written, pieces joined, elapsed time clamped at
               2\ :sup:`32`-1
P4     S12     16 by 4 partial products of each rate and the elapsed time
P5     S13     Partial products joined into four 16 by 16 products per rate, three times
               each rate in two halves
P6     S14     The three terms at bit 16 reduced to a sum and a carry word
P7     S15     17-bit adds of the low half and of the high half for both carries in,
               nearest operation ahead on the same policer found
P8     S16     High half picked, or the forwarded multiple of the rate taken, token read
P9     S17     Base tokens selected, refill minus burst, refill minus length, burst
               minus length
P10    S18     Loop stage: the adds on the tokens and a select, color
P11    S19     Color, read data, token write from registers
====== ======= =========================================================================

The elapsed time fits 32 bits when the high half of the difference, after its
own inner borrow, equals the borrow out of the low half, so the clamp needs
compares and one 16-bit decrement. The refill of each bucket is the rate times
the elapsed time, saturated at 2\ :sup:`48`. The multiply spans P4 to P8, and
its widest add is the 32-bit join of the partial products in P5. Any refill of
2\ :sup:`48` or more fills any bucket, since a burst is below 2\ :sup:`48`. A
write and a clear use a saturated refill, so their buckets come out full at the
new burst, which is zero for a clear. ``fa_policer_refill`` computes the refill
of one rate.

Forwarding
~~~~~~~~~~

Tokens are read in P8 and written in P11, so the three operations in P9 to P11
at the time of the read may have changed them since, and the one in P11 writes
the word in the same cycle. In P7 each request compares its index with the
three stages ahead and takes the nearest one that writes the policer (a meter,
a write or a clear). That operation is *d* = 1 to 3 slots ahead, so its last
update was exactly *d* cycles earlier and the refill is *d* times the rate. The
unit takes the rate itself, the rate shifted by one bit, or three times the
rate, computed in P5 and P6, and no product goes through the multiply. The base
tokens come in P9 from the copies of P11 and P12 for *d* = 2 and 3, and in P10
from the loop register for *d* = 1.

The last update is written in P3, two stages after its read, so it is stale
only for requests whose operation ahead is at distance 1 or 2. Those are always
forwarded and do not use it.

Loop stage
~~~~~~~~~~

P10 closes the same-policer loop for back-to-back keys, in
``fa_policer_loop``. It holds three adds on the token count of each bucket,
side by side (tokens plus refill, tokens plus refill minus burst, tokens plus
refill minus length), and a select driven by their signs, the pre-color and the
color-aware bit. Everything that does not depend on the token count is computed
in P9. Burst and frame length are whole bytes, so the precomputed differences
subtract only above the 24 fractional bits, with 26-bit subtracts.

The adds are built twice, once on the loop register (*d* = 1) and once on the
base tokens, and the forward select picks among the results, so it does not
sit in front of the carry chains. The loop register is kept twice, one copy for
the clamp compare and one for the sums, and the read port, the RAM write and
the forwarding copies have registers of their own, so no loop register drives
more than two adders.

Checks
~~~~~~

The unit asserts that the tokens entering the loop are the last ones written
for the policer, that a forwarded operation's elapsed time equals its
distance, that no bucket exceeds its burst, that only meters are colored, that
a red frame charges nothing, that a read is not colored, that each refill
equals the exact product below 2\ :sup:`48` and saturates above it, and that the
time carry matches the low half. The first two compare against shadow copies
kept in simulation only. The cover points count forwarding from each distance,
a clamped elapsed time and a saturated refill.

``dv/unit/policer/tb_policer.sv`` is the unit testbench (``make -C dv
unit-policer``, also run by ``make -C dv test``). It clears all 1,024 meters
and runs the following, in both modes where the mode matters:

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

``fa_update_engine`` runs one command at a time through a small sequencer. A
1,280-bit image register holds the data of the command in flight. It serves as
the held bucket of a read-modify-write, as the sideband write data and, in its
low 128 bits, as the completion data.

========================= ==========================================================================
State                     Work
========================= ==========================================================================
``ST_IDLE``               Pops a command once the initialization has ended, the settle counter is
                          0 and the completion queue has room
``ST_PREP``               Checks arguments, picks the operation kind or serves a direct read,
                          and loads the pair of a raw counter write or the setup of a policer
                          write into the image register
``ST_ISSUE``              Presents the operation, goes on when the arbiter accepts it
``ST_WAIT_READ``          Loads the returning read data into the image register, the counter
                          flags into the completion flags
``ST_PATCH``              Writes the new word into the held slot
``ST_PARITY``             Sets the slot's parity bit from the registered image and issues the
                          bucket write
``ST_EXTRACT``            Selects the requested slot word and checks the slot's parity
``ST_DIR_CAPTURE``        Captures a directory read
``ST_DONE``               Presents the completion until the queue takes it
========================= ==========================================================================

At the pop the engine keeps the opcode, the tag, the ARG0 fields that it uses
and the 128 bits of ARG1 to ARG4. The partition set-up needs ARG1 to ARG8, so
it is loaded into the image register at the pop instead.

A raw slot write is a bank read followed by a bank write of the whole bucket.
The three other slots go back bit for bit as they were read, parity included,
and the written slot gets parity over its new 320 bits, inverted when the flip
bit is set. No other command can write the bank in between, because the engine
runs one command at a time.

The counter commands issue one ``OP_COUNTER`` operation each, with the rule
number in ``index`` and the counter operation in ``word_mask``. RAW_CNT_WRITE
places ``fa_cnt_pair_t`` in the low 131 bits of the image register: the packet
count from ARG1 and ARG2, the byte count from ARG3 and ARG4, and ARG0 bits 17,
18 and 16 as the two saturation flags and the parity flip. READ_CNT and
READ_CLEAR_CNT wait for the pair and complete with it in the data words and
its flags in the completion flags.

The policer commands issue one operation each. READ_POLICER sends
``OP_POLICER`` with ``POL_READ`` and completes with ``{16'b0, Tp, 16'b0, Tc}``
in the 128 data bits. WRITE_POLICER first checks its arguments and completes
with BAD_ARG, without an operation, when PIR < CIR, CBS = 0, PBS = 0, or a
bucket cannot fill within the elapsed clamp. Because CBS is below
2\ :sup:`24`, CBS·2\ :sup:`24` > CIR·(2\ :sup:`32`-1) holds exactly when CBS
≥ CIR·2\ :sup:`8`, so each bucket needs one 40-bit compare. Otherwise it places
``fa_pol_cfg_t`` (ARG1 to ARG4 and the color-aware bit ARG0[16]) in the low 113
bits of the image register and sends ``OP_POLICER`` with ``POL_WRITE``.
WRITE_DSCP_COLOR sends ``OP_DSCP_MAP`` with the DSCP value in ``index`` and the
pre-color in ``word_mask``.

The engine keeps the occupancy of each bank and of the TCAM. A bank count moves
when a bank write changes its slot from empty to not empty or back, and a TCAM
bit per entry follows every write of word 2, which holds the state. These
counts feed BANK_OCC, TCAM_OCC and the PART_NOT_EMPTY check of SETUP_PARTITION.
The engine also holds the 13-bit reference count of each range checker, which
RAW_RANGE_WRITE sets and RAW_RANGE_READ returns next to the checker
configuration read directly from ``fa_range_check``.

Init walker
~~~~~~~~~~~

After the reset release ``fa_init_walker`` runs two walks side by side. The
first issues 8,192 ``OP_INIT`` operations through the arbiter, one per cycle.
Step *i* clears counter pair *i*, action word *i* when *i* is below 2,048,
policer *i* when *i* is below 1,024, bucket *i* of all eight banks when *i* is
below 256, and TCAM entry *i* when *i* is below 128. A policer clear writes a
zero setup and zero tokens, and the step's time as last update, which no
request can tell from zero because both rates are zero. The second walk writes a
free entry into each of the 8,192 directory words, one per cycle, directly into
the directory RAM. The walker is busy until both walks have ended, which takes
8,192 cycles. The last counter clears are still in the pipeline then, and every
key and operation that follows them sees the cleared pairs. While the walker is busy,
its operations take the place of engine operations on the operation port, and
the engine pops no command.

What is not built
-----------------

The following parts of the interface specification have no RTL yet.

* Insert placement: range expansion, checker allocation and sharing,
  partition choice and replication, two-choice placement with relocation, TCAM
  spill, and the copy links. INSERT, DELETE and MODIFY_ACTION complete with
  BAD_ARG.
* The counter clear of an insert, which belongs to the insert sequencer.
  ``CNT_CLEAR`` is ready for it.

Extending the block
-------------------

The update engine groups the opcodes (``command_group``). ``ST_PREP`` answers
the placement group with BAD_ARG, and its sequencer starts there.
``range_limit_i`` and ``part_cfg_i`` are already connected for the placement.
INSERT needs ARG0 to ARG14, so you must widen the held command fields or load
the extra words into the image register at the pop, as the partition set-up
does. A bucket write must always be built from an image that holds the bucket
as last written, with the untouched slots and their stored parity carried
back.

The latency is fixed by ``Latency`` in ``fa_pkg``, and the assertion
``FixedLatency`` checks the cycle of every FIFO push. The policer's depth is
``PolicerLatency`` (11), and its color must meet the result at the push, which
the assertion ``ColorAtPush`` checks. A unit that lengthens the policer must
therefore lengthen the pipeline as a whole.

Writes that land after S9 cannot rely on the sideband bus, because the settle
window ends there. You can capture the data into the pipeline by S9 or raise
``OpSettleCycles``, which slows every command.
