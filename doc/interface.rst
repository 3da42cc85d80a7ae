Futtsu-ACL interface specification
==================================

Futtsu-ACL (top module ``fa_acl_top``) classifies one parsed packet header per
clock cycle against an access control list of up to 8,192 rules. It returns one
result per key, in key order, 21 cycles after the key was accepted when results
are taken at once. Rules are held in eight single-port SRAM banks of 256 buckets
by four slots and in a 128-entry overflow TCAM. The rule number (0 to 8,191) is
the priority. A result carries the action of the matching rule with the lowest
number, which equals a linear search over the installed rules wherever the rules
are placed. A key that matches no rule takes the default action of its profile
(IPv4, IPv6 or MAC). Each hit adds one packet and the frame length in bytes to the
counter pair of its rule, and an action can name one of 1,024 two-rate
three-color policers that colors the result.

You program the block through an APB4 completer. Commands are pushed into a
16-deep command queue and answered by completions in a 16-deep completion queue.
The update engine executes one command at a time. It turns each command into
operations that travel down the lookup pipeline between keys, and each operation
writes its structure at the stage where lookups read that structure. A result is
therefore computed on the tables as they stood before or after each operation,
and the engine orders its operations so that the table is a correct rule list
after each of them.

The block has one clock domain (``clk_i``, 575 MHz) and one active-low
asynchronous reset. Structs, enums and widths named here are defined in the
package ``fa_pkg``. The C register header ``fa_acl_regs.h`` carries the offsets,
fields, opcodes and status codes for software. Bit numbering follows the packed
structs, whose first field is the most significant.

Ports
-----

=================== ===== ================= =====================================================
Port                Dir   Width             Description
=================== ===== ================= =====================================================
``clk_i``           in    1                 Clock, 575 MHz
``rst_ni``          in    1                 Reset, active low, asynchronous assertion
``key_valid_i``     in    1                 Key valid
``key_ready_o``     out   1                 Key ready, driven from a register
``key_i``           in    891               Parsed header (``fa_key_t``)
``result_valid_o``  out   1                 Result valid
``result_ready_i``  in    1                 Result ready
``result_o``        out   37                Result (``fa_result_t``)
``apb_psel_i``      in    1                 APB4 select
``apb_penable_i``   in    1                 APB4 enable
``apb_pwrite_i``    in    1                 APB4 write
``apb_paddr_i``     in    12                APB4 byte address
``apb_pwdata_i``    in    32                APB4 write data
``apb_pstrb_i``     in    4                 APB4 write byte strobes
``apb_pprot_i``     in    3                 APB4 protection, ignored
``apb_pready_o``    out   1                 APB4 ready
``apb_prdata_o``    out   32                APB4 read data
``apb_pslverr_o``   out   1                 APB4 error
``irq_o``           out   1                 Interrupt, level, active high
=================== ===== ================= =====================================================

The key and result ports use valid/ready handshakes. A key is accepted in a
cycle in which ``key_valid_i`` and ``key_ready_o`` are both high, and a result
is taken in a cycle in which ``result_valid_o`` and ``result_ready_i`` are both
high. ``result_o`` holds its value while ``result_valid_o`` is high and the
result has not been taken. There is no combinational path from
``key_valid_i`` or ``result_ready_i`` to ``key_ready_o``.

Key format
~~~~~~~~~~

================ ========== ==============================================================
Field            Bits       Description
================ ========== ==============================================================
``window``       890:379    64 bytes of the frame from the first byte of the L3 header, byte *i* in bits 379+8\ *i*\ +7 to 379+8\ *i*
``window_len``   378:372    Window bytes that hold frame data, 0 to 64
``l4_offset``    371:366    Offset of the L4 header in the window, 0 to 63
``l4_valid``     365        The L4 header starts inside the window at ``l4_offset``
``profile``      364:363    0 IPv4, 1 IPv6, 2 MAC, 3 reserved
``ethertype``    362:347    EtherType (MAC keys)
``pcp``          346:344    Priority code point of the outer VLAN tag (MAC keys)
``src_addr``     343:216    Source address (IPv4 in bits 31:0, MAC in bits 47:0 of the field)
``dst_addr``     215:88     Destination address (IPv4 in bits 31:0, MAC in bits 47:0 of the field)
``sport``        87:72      L4 source port
``dport``        71:56      L4 destination port
``proto``        55:48      IP protocol or IPv6 next header
``dscp``         47:42      DSCP
``tcp_flags``    41:34      TCP flags
``vlan``         33:22      VLAN ID
``in_port``      21:16      Ingress port
``frag``         15:14      Fragment bits
``frame_len``    13:0       Frame length in bytes
================ ========== ==============================================================

Each profile uses only some of the fields, and the others are ignored:

=========== ====================================================================================
Profile     Fields used
=========== ====================================================================================
IPv4 (0)    ``src_addr[31:0]``, ``dst_addr[31:0]``, ``sport`` to ``frame_len``, the window fields
IPv6 (1)    ``src_addr``, ``dst_addr``, ``sport`` to ``frame_len``, the window fields
MAC (2)     ``ethertype``, ``pcp``, ``src_addr[47:0]``, ``dst_addr[47:0]``, ``vlan``, ``in_port``,
            ``frame_len``, the window fields
=========== ====================================================================================

The parser must fill every field that the key's profile uses. A key of the
reserved profile 3 matches no rule (see `Reserved profile`_).

The window fields carry the bytes that user-defined fields are taken from (see
`User-defined fields`_). The window starts at the first byte of the L3 header,
and for a MAC key at the first byte after the EtherType of the outer tags.
``window_len`` is the number of window bytes that hold frame data, which is
less than 64 for a short frame. The window bytes from ``window_len`` on are
ignored and may hold any value, unknown values included. A ``window_len``
above 64 is taken as 64. The parser drives ``l4_valid`` 0 for a non-first
fragment, for a frame that is not IPv4 or IPv6, for a packet whose L4 header
it does not know, and when the L4 header starts past byte 63. ``l4_offset`` is
ignored while ``l4_valid`` is 0.

Result format
~~~~~~~~~~~~~

=================== ========== ===========================================================
Field               Bits       Description
=================== ========== ===========================================================
``permit``          36         1 permit, 0 deny
``redirect_en``     35         Redirect to ``redirect_port``
``redirect_port``   34:29      Redirect port
``mirror_en``       28         Mirror to ``mirror_session``
``mirror_session``  27:25      Mirror session
``cpu_copy``        24         Copy to the CPU
``dscp_en``         23         Remark DSCP to ``dscp``
``dscp``            22:17      New DSCP
``color``           16:15      Policer color: 0 none, 1 green, 2 yellow, 3 red
``hit``             14         A rule matched and no error was found
``rule``            13:1       Number of the matching rule, 0 unless ``hit`` is 1
``error``           0          An uncorrectable error was found, the fail-safe action was taken
=================== ========== ===========================================================

Fields ``permit`` to ``dscp`` are copied from the action that the result carries
(see `Result forming`_).

Lookup
------

Key lanes
~~~~~~~~~

The key builder turns the header into two 128-bit address lanes and one 124-bit
common lane.

=========== =============================================== =====================
Profile     Lane 0                                          Lane 1
=========== =============================================== =====================
IPv4 (0)    ``{64'b0, src_addr[31:0], dst_addr[31:0]}``     0
IPv6 (1)    ``src_addr``                                    ``dst_addr``
MAC (2)     ``{32'b0, src_addr[47:0], dst_addr[47:0]}``     0
=========== =============================================== =====================

A key of profile 3 takes part in no compare, so its lanes are not specified.

The common lane (``fa_common_t``) is laid out as follows. The frame length is
not part of it and reaches the rules only through range checkers.

================ ========== ====================
Field            Bits       Gather positions
================ ========== ====================
``udf_present``  123:122    378 to 379
``udf1``         121:106    362 to 377
``udf0``         105:90     346 to 361
``range_hit``    89:74      330 to 345
``frag``         73:72      328 to 329
``in_port``      71:66      322 to 327
``vlan``         65:54      310 to 321
``tcp_flags``    53:46      302 to 309
``dscp``         45:40      296 to 301
``proto``        39:32      288 to 295
``dport``        31:16      272 to 287
``sport``        15:0       256 to 271
================ ========== ====================

The gather space is the 380-bit vector ``{common, lane1, lane0}``. Position
*p* from 0 to 127 is ``lane0[p]``, 128 to 255 is ``lane1[p-128]`` and 256 to 379
is ``common[p-256]``. ``udf0`` and ``udf1`` are the two UDF chunks of the key's
profile and ``udf_present[c]`` is the present bit of chunk *c* (see
`User-defined fields`_). They are built the same way for keys of every profile. For an IPv4 key the destination address sits at positions
0 to 31 and the source address at 32 to 63. For an IPv6 key the source address
sits at positions 0 to 127 and the destination address at 128 to 255.

A MAC key is laid onto the same lanes, so its gather positions name MAC fields.
Its common lane carries the EtherType in place of ``sport`` and the PCP in
``dscp[2:0]``. ``dport``, ``proto``, ``dscp[5:3]``, ``tcp_flags`` and ``frag``
are 0, and ``vlan``, ``in_port`` and ``range_hit`` are built as for an IP key.

=================== ====================
MAC key field       Gather positions
=================== ====================
Destination MAC     0 to 47
Source MAC          48 to 95
``ethertype``       256 to 271
``pcp``             296 to 298
``vlan``            310 to 321
``in_port``         322 to 327
``range_hit``       330 to 345
``udf0``, ``udf1``  346 to 377
``udf_present``     378 to 379
=================== ====================

All other positions of a MAC key are 0.

User-defined fields
~~~~~~~~~~~~~~~~~~~

Each of the profiles IPv4, IPv6 and MAC has two UDF chunks of 16 bits, which
let rules match bytes that the parser does not decode, such as a tunnel's
network identifier or a field behind the L4 header. Chunk *c* of profile *p* is
configured by ``fa_udf_cfg_t``, written with the SETUP_UDF command:

=========== ========== ================================================================
Field       Bits       Description
=========== ========== ================================================================
``offset``  7:2        Byte offset from the anchor, 0 to 63
``anchor``  1          0 the L3 start (window byte 0), 1 the L4 header
``enable``  0          The chunk is extracted
=========== ========== ================================================================

The chunk's position is the anchor plus the offset, 0 to 126: *pos* =
``offset`` for anchor 0 and *pos* = ``l4_offset + offset`` for anchor 1. The
chunk is present when all of these hold:

* ``enable`` is 1.
* The anchor is present: anchor 0 always is, anchor 1 when ``l4_valid`` is 1.
* Both bytes lie inside the frame data: *pos* + 2 is at most ``window_len``
  (taken as 64 when it is above 64).

A present chunk is ``{window[pos], window[pos+1]}``, so the first byte sits in
bits 15:8, as the bytes stand in the frame. An absent chunk is 0 with its
present bit 0. The key builder puts chunk 0 in ``udf0``, chunk 1 in ``udf1`` and
their present bits in ``udf_present[0]`` and ``udf_present[1]``. A key of
profile 3 has no chunks, and its ``udf0``, ``udf1`` and ``udf_present`` are 0.
After reset every chunk of every profile is disabled with anchor 0 and
offset 0, so every key's chunks are absent.

A rule names a 32-bit UDF value and a 32-bit mask over the two chunks of its own
profile, ``{chunk 1, chunk 0}``, and matches when ``(({udf1, udf0} ^ value) &
mask) == 0``. A chunk whose 16 mask bits are not all 0 also requires that chunk
to be present, so a rule never matches on the zeros of an absent chunk. A rule
whose mask is 0 matches whatever the chunks hold.

Range checkers
~~~~~~~~~~~~~~

Sixteen range checkers drive ``common.range_hit``. Checker *i* is configured by
``fa_range_cfg_t``:

=========== ========== ================================================================
Field       Bits       Description
=========== ========== ================================================================
``high``    33:18      Upper bound, inclusive
``low``     17:2       Lower bound, inclusive
``field``   1:0        0 off, 1 ``sport``, 2 ``dport``, 3 ``frame_len``
=========== ========== ================================================================

``range_hit[i]`` is 1 when ``field`` is not 0 and ``low <= value <= high``,
where the value is the common lane's ``sport`` or ``dport``, or ``frame_len``
zero-extended to 16 bits. For a MAC key a checker on ``sport`` therefore
compares the EtherType, and a checker on ``dport`` compares 0. A checker whose ``low`` is above its ``high`` never hits. Each checker
also carries a 14-bit reference count, which the lookup ignores and the update
engine uses for sharing (see `Rule insertion`_). After reset all checkers are
off with bounds and count 0.

Partitions and hashing
~~~~~~~~~~~~~~~~~~~~~~

The rule banks are grouped into four partitions. Partition *p* (0 to 3) owns
banks 2\ *p* and 2\ *p*\ +1 and holds an enable bit, a profile (0 IPv4, 1 IPv6
or 2 MAC) and 16 gather positions of 9 bits each. Only a partition that is
enabled and has the key's profile is probed, so a key of profile 3 probes none. The banks of the other partitions are idle in that cycle,
and none of their slots can match.

For a probed partition the 16 gathered bits are ``gathered[j] =
gather_space[pos[j]]`` for *j* from 0 to 15, with ``gathered[0]`` as the least
significant bit. Two fixed hash functions map them to 8-bit bucket indices::

   h0(g) = g[7:0] ^ g[15:8]
   h1(g) = xtime(g[7:0]) ^ g[15:8]
   xtime(b) = {b[6:0], 1'b0} ^ (b[7] ? 8'h1D : 8'h00)

Bank 2\ *p* reads bucket h0(g) and bank 2\ *p*\ +1 reads bucket h1(g). A few
values for checking a model:

=========== ======= =======
g           h0(g)   h1(g)
=========== ======= =======
``0x1234``  0x26    0x7A
``0x00FF``  0xFF    0xE3
``0x8001``  0x81    0x82
``0xABCD``  0x66    0x2C
=========== ======= =======

The 16 positions are the mask vector of effective bits described in "DBS: A
Bit-level Heuristic Packet Classification Algorithm for High Speed Network"
(section 3.2, Preparation phase). Software chooses them for a rule set, for
example by the sequential forward selection of the same section, minimizing the
largest block of rules that share one gathered value. A rule can be placed in a
partition only when at most two of the partition's positions are wildcards of
the rule (see `Rule insertion`_), which follows the grouping of rules by
field-length combination in "Improving Packet Classification by Projected Tuple
Pruning" (section 3). Changing a partition's positions is a table rebuild, so
the set up partition command is refused while the partition holds any slot.
Positions above 379 and profile 3 are refused. After reset all partitions are disabled with
profile 0 and all positions 0.

Slot format
~~~~~~~~~~~

A slot (``fa_slot_t``, 320 bits) holds one IPv4 rule, one half of an IPv6
rule or one MAC rule.

==================== ========== ===========================================================
Field                Bits       Description
==================== ========== ===========================================================
``ecc``              319:310    Check bits of the slot code
``rsvd_hi``          309:308    Reserved, stored as written
``alt_bucket``       307:300    The rule's bucket in the other bank of the partition
``kind``             299:298    0 IPv4, 1 IPv6 first half, 2 IPv6 second half, 3 MAC
``state``            297:296    0 empty, 1 pending, 2 valid, 3 invalid
``action``           295:285    Action index
``rule``             284:272    Rule number
``range_req``        271:256    Range checkers that must hit
``rsvd_mid``         255:250    Reserved, stored as written
``vlan_any``         249        Any VLAN
``vlan``             248:237    VLAN ID
``frag_mask``        236:235    Fragment bit mask
``frag``             234:233    Fragment bits
``in_port_mask``     232:227    Ingress port mask
``in_port``          226:221    Ingress port
``tcp_flags_mask``   220:213    TCP flag mask
``tcp_flags``        212:205    TCP flags
``dscp_mask``        204:199    DSCP mask
``dscp``             198:193    DSCP
``proto_any``        192        Any protocol
``proto``            191:184    Protocol
``dport_len``        183:179    Destination port prefix length
``dport``            178:163    Destination port
``sport_len``        162:158    Source port prefix length
``sport``            157:142    Source port
``addr_len_b``       141:136    Second address prefix length (IPv4 and MAC)
``addr_len_a``       135:128    First address prefix length
``addr``             127:0      Address lane value
==================== ========== ===========================================================

A rule's UDF value and mask are stored in bits that the slot's kind leaves
unused, all of them inside the slot code:

=================== ======================================= =========================================================
Kind                UDF value                               UDF mask
=================== ======================================= =========================================================
IPv4 (0)            ``addr[95:64]``                         ``addr[127:96]``
IPv6 first (1)      chunk 0 in bits 208:193                 chunk 0 in bits 224:209
IPv6 second (2)     chunk 1 in bits 157:142 (``sport``)     chunk 1 in bits 173:158 (``sport_len`` and ``dport[10:0]``)
MAC (3)             ``addr[127:96]``                        bits 15:0 in ``dport``, bits 31:16 in bits 220:205
=================== ======================================= =========================================================

Bits 208:193 are ``dscp``, ``dscp_mask`` and ``tcp_flags[3:0]``, bits 224:209
are ``tcp_flags[7:4]``, ``tcp_flags_mask`` and ``in_port[3:0]``, and bits
220:205 are ``tcp_flags`` and ``tcp_flags_mask``. An IPv6 pair splits the UDF by
chunk: the first half holds chunk 0 and the second half chunk 1, and the chunk
that a half does not hold is taken as value 0 and mask 0 in that half.

A slot is read and written by raw commands as three 128-bit words. Word *w* is
bits 128\ *w*\ +127 to 128\ *w*. Word 2 is bits 319:256 zero-extended, so it
contains the state, kind, rule, action and check bits. The slot code covers
302 data bits, all bits but ``ecc``, ``rsvd_hi`` and ``rsvd_mid`` (see `Codes`_).
Slot addresses are 13 bits,
``{bank[12:10], bucket[9:2], slot[1:0]}``.

Slot match
~~~~~~~~~~

All 32 slots of the eight probed buckets are compared with each key. Slot *s*
compares against a lane *L*, which is lane 0 for even slots. For odd slots it
is lane 1 when the key is IPv6 and lane 0 otherwise. A slot matches on its own
when all conditions below hold:

* ``state`` is 2 (valid).
* The kind fits the key's profile:

  ============ =========================================================
  Key profile  Slot kinds that can match
  ============ =========================================================
  IPv4 (0)     kind 0 in any slot
  IPv6 (1)     kind 1 in an even slot and kind 2 in an odd slot
  MAC (2)      kind 3 in any slot
  Reserved (3) none
  ============ =========================================================

* Address, kind 0: ``L[63:32]`` equals ``addr[63:32]`` on the top
  ``addr_len_a`` bits, and ``L[31:0]`` equals ``addr[31:0]`` on the top
  ``addr_len_b`` bits. A length above 32 acts as 32.
* Address, kinds 1 and 2: ``L`` equals ``addr`` on the top ``addr_len_a`` bits.
  A length above 128 acts as 128, and ``addr_len_b`` is ignored.
* Address, kind 3: ``L[95:48]`` equals ``addr[95:48]`` on the top
  ``addr_len_a`` bits, and ``L[47:0]`` equals ``addr[47:0]`` on the top
  ``addr_len_b`` bits. A length above 48 acts as 48. ``addr[127:96]`` is not
  compared.
* Ports: the top ``sport_len`` bits of the key's ``sport`` equal those of the
  slot, and likewise for ``dport``. A length above 16 acts as 16, and 0
  matches any port.
* Protocol: ``proto_any`` is 1 or ``proto`` is equal. VLAN: ``vlan_any`` is 1
  or ``vlan`` is equal.
* DSCP, TCP flags, ingress port and fragment bits: ``((K.f ^ slot.f) &
  slot.f_mask) == 0``.
* Ranges: ``(K.range_hit & range_req) == range_req``.
* UDF: with the slot's value *V* and mask *M* as given in `Slot format`_,
  ``(({K.udf1, K.udf0} ^ V) & M) == 0``, and ``K.udf_present[c]`` is 1 for each
  chunk *c* whose mask bits ``M[16c+15:16c]`` are not all 0.

The field compares whose bits hold the UDF are taken as true for that kind:

============ ==================================================
Kind         Compares taken as true
============ ==================================================
IPv4 (0)     none (``addr[127:64]`` is not compared)
IPv6 (1)     DSCP, TCP flags, ingress port
IPv6 (2)     source port, destination port
MAC (3)      destination port, TCP flags
============ ==================================================

The top *n* bits of a *w*-bit field are bits *w*-1 down to *w*-*n*, and a length
of 0 compares nothing. Apart from the compares taken as true above, the port, protocol, VLAN, mask
and range conditions are the same for every kind and compare the common lane of
the key as built, so a
MAC slot compares its ``sport`` field with the key's EtherType and its ``dscp``
field with the key's PCP in ``dscp[2:0]``. An IPv4 or MAC rule matches when its slot matches. An IPv6 rule
sits in slots 0 and 1 or in slots 2 and 3 of one bucket. It matches when both
slots match on their own and carry the same rule number, and it is a candidate
at the position of its even slot, with the action index of the even slot. A pair whose second half is not valid, or
whose halves carry different rule numbers, does not match and reports no error.

The insert command fills an IPv4 rule into one slot with ``addr = {64'b0, src,
dst}``, ``addr_len_a`` the source prefix length and ``addr_len_b`` the
destination prefix length. An IPv6 rule is split as follows. The first half
carries the source address and length, the ports, the protocol and
``range_req``. The second half carries the destination address and length,
DSCP, TCP flags, VLAN, ingress port and fragment bits. A field that a half does
not carry is left as any (length 0, any bit set, mask 0, ``range_req`` 0). Both
halves carry the rule number, action index, state, kind and alternate bucket.
A MAC rule takes one slot of kind 3 with ``addr = {32'b0, src, dst}`` and the
source and destination prefix lengths in ``addr_len_a`` and ``addr_len_b``, its
EtherType in ``sport`` and its PCP in ``dscp`` (see `Slot and TCAM contents`_).

TCAM entry format
~~~~~~~~~~~~~~~~~

The overflow TCAM holds 128 entries (``fa_tcam_entry_t``, 532 bits) with a
value and a mask bit for each lane and common bit. It carries no code. Bits
463:0 are laid out as in the first release, and the UDF part of the common
lane (``common[123:90]``, which is ``{udf_present, udf1, udf0}``) has its value
and mask appended above them.

==================== ========== =====================================================
Field                Bits       Description
==================== ========== =====================================================
``udf_mask``         531:498    Mask over ``common[123:90]``, 1 compares the bit
``udf_value``        497:464    Value of ``common[123:90]``
``common_mask``      463:374    Mask over ``common[89:0]``, 1 compares the bit
``kind``             373:372    As for slots
``state``            371:370    As for slots
``action``           369:359    Action index
``rule``             358:346    Rule number
``common_value``     345:256    Value of ``common[89:0]``
``lane_mask``        255:128    Mask over the address lane
``lane_value``       127:0      Address lane value
==================== ========== =====================================================

Raw word *w* (0 to 4) is bits 128\ *w*\ +127 to 128\ *w* of the entry
zero-extended to 640 bits, so word 3 holds bits 511:384 and word 4 holds bits
531:512 in its bits 19:0. Note that ``state`` sits in word 2, so a raw write
sequence that writes word 2 last turns the entry valid over all its other
fields, the UDF fields included.

Entry *e* matches key *K* when ``state`` is 2 and ``((L ^ lane_value) &
lane_mask) == 0`` and ``((K.common[89:0] ^ common_value) & common_mask) == 0``
and ``((K.common[123:90] ^ udf_value) & udf_mask) == 0``. The
kind and lane rules follow the slots, with even and odd entries in place of even
and odd slots. An IPv4 key compares kind 0 entries against lane 0, and a MAC key
compares kind 3 entries, even and odd, against lane 0. A key of profile 3
matches no entry. An IPv6 key
compares an even entry of kind 1 against lane 0 and an odd entry of kind 2
against lane 1, and the pair (2\ *i*, 2\ *i*\ +1) matches when both entries
match and carry the same rule number. A pair is a candidate at its even entry,
with the rule number and action index of the even entry.

Merge and priority
~~~~~~~~~~~~~~~~~~

The winner is the candidate with the lowest rule number among the 32 slot
candidates and the TCAM. Equal rule numbers can only come from raw writes or
from two copies of one rule. They are broken in this order: slot candidates
before TCAM candidates, then the lowest slot index (bank × 4 + slot), then the
lowest TCAM entry.

Action word
~~~~~~~~~~~

The action table holds 2,048 words. Each stored word is ``{ecc[37:31],
action[30:0]}``, the action with the seven check bits of its code (see
`Codes`_). The action (``fa_action_t``) is laid out as follows.

=================== ========== ====================================================
Field               Bits       Description
=================== ========== ====================================================
``policer_idx``     30:21      Policer index
``policer_en``      20         Meter the frame with ``policer_idx``
``dscp``            19:14      New DSCP
``dscp_en``         13         Remark DSCP
``cpu_copy``        12         Copy to the CPU
``mirror_session``  11:9       Mirror session
``mirror_en``       8          Mirror
``redirect_port``   7:2        Redirect port
``redirect_en``     1          Redirect
``permit``          0          1 permit, 0 deny
=================== ========== ====================================================

Each of the three profiles IPv4, IPv6 and MAC also has a default action and a
fail-safe action, held in registers without a code and written with the write
default command. After reset all six are all zero (deny, nothing else), and all
action table words are zero, which is a clean codeword.

Result forming
~~~~~~~~~~~~~~

=========================== ======================================== ======= ============== =======
Case                        Action carried                           ``hit`` ``rule``       ``error``
=========================== ======================================== ======= ============== =======
Hit, no error               Action table word at the winner's index  1       winner's rule  0
Miss, no error              Default action of the key's profile      0       0              0
Error                       Fail-safe action of the key's profile    0       0              1
Key of profile 3            Fail-safe action of IPv4                 0       0              1
=========================== ======================================== ======= ============== =======

A lookup has an error when any slot that matches (see `ECC and errors`_) is
uncorrectable, or when the winner's action word is uncorrectable. An error is
reported even when the winner is a clean slot or a TCAM entry. A corrected word
gives the result that it would give without the flipped bit, with ``error`` 0. ``color`` is 0
(none) when the carried action has ``policer_en`` = 0. Otherwise it is the color
that policer ``policer_idx`` gives the frame, whichever action is carried
(rule, default or fail-safe). A result with ``hit`` = 1 adds to the counters of
its rule, and no other result touches a counter.

Reserved profile
~~~~~~~~~~~~~~~~

A key of profile 3 probes no partition, and the kind rules let it match no slot
and no TCAM entry, whatever raw writes have left there. It therefore has no
candidate, reads no action word, records no ECC event and asks for no repair.
Its result carries the IPv4 fail-safe action with ``error`` = 1, ``hit`` = 0,
``rule`` = 0 and ``color`` = 0, because it is metered by no policer even when
that action has ``policer_en`` = 1. It adds to no counter. Each such key
increments RSVD_COUNT, which stops at 0xFFFFFFFF, and sets
IRQ_STATUS.RESERVED_KEY, in the cycle in which its result enters the result
FIFO.

Host interface
--------------

APB transfers
~~~~~~~~~~~~~

The APB4 completer has zero wait states once the block is out of reset
(``apb_pready_o`` high). While ``rst_ni`` is low, and until the internal reset
is released, ``apb_pready_o`` is low (see `Reset and initialization`_).
Registers are 32 bits wide at byte offsets, and ``apb_paddr_i[1:0]`` is ignored.
Reads have no side effects.

* An unmapped address gives PSLVERR and read data 0, and a write to it has no
  effect.
* A write to a read-only register gives PSLVERR and has no effect.
* A read of a write-only register returns 0 without error.
* Read-write and write-1-to-clear registers honour the byte strobes. Writes to
  CMD and CPL_POP act whatever the strobes are.
* A read returns the register as it stood in the setup phase of the transfer.
* Reserved bits read as 0 and ignore writes.
* ``apb_pprot_i`` is ignored.

Register map
~~~~~~~~~~~~

================ ============================ ====== ============ ==========================================================
Offset           Name                         Access Reset        Description
================ ============================ ====== ============ ==========================================================
0x000            ID                           RO     0x46410100   Block identifier
0x004            CTRL                         RW     0x00000000   Enable, scrubber and walk control
0x008            STATUS                       RO     0x00000001   Engine and queue status
0x00C            RANGE_LIMIT                  RW     0x00000008   Limit on the source by destination port prefix product
0x010            IRQ_STATUS                   RW1C   0x00000000   Interrupt events
0x014            IRQ_ENABLE                   RW     0x00000000   Interrupt enables, same bits as IRQ_STATUS
0x018            ECC_STATUS                   RW1C   0x00000000   Recorded uncorrectable and corrected events
0x01C            UNC_ADDR                     RO     0x00000000   Address of the recorded uncorrectable event
0x020            UNC_COUNT                    RO     0x00000000   Uncorrectable events, saturating at 0xFFFFFFFF
0x024            CMD_COUNT                    RO     0x00000000   Completions posted, wrapping
0x028            GUARD_COUNT                  RO     0x00000000   Guard slots taken, wrapping
0x02C            OVF_COUNT                    RO     0x00000000   Pushes refused on a full queue, wrapping
0x030            SCRUB_STATUS                 RO     0x00000000   Scrubber position and passes
0x034            TCAM_OCC                     RO     0x00000000   TCAM entries whose state is not empty
0x038            COR_ADDR                     RO     0x00000000   Address of the recorded corrected event
0x03C            COR_COUNT                    RO     0x00000000   Corrected events, saturating at 0xFFFFFFFF
0x040 + 4b       BANK_OCC[b], b = 0 to 7      RO     0x00000000   Slots of bank b whose state is not empty
0x060 + 4p       PART_CFG[p], p = 0 to 3      RO     0x00000000   Partition enable and profile
0x070            HARD_ADDR                    RO     0x00000000   Address of the last hard error
0x074            HARD_COUNT                   RO     0x00000000   Hard errors, saturating at 0xFFFFFFFF
0x078            FIX_DROPS                    RO     0x00000000   Repair requests dropped on a full fix queue, saturating
0x07C            SCRUB_POS                    RO     0x00000000   Action word and counter pair that the scrubber reads next
0x080 + 0x20p+4k PART_POS[p][k], k = 0 to 7   RO     0x00000000   Gather positions 2k and 2k+1 of partition p
0x100            CMD                          WO     ..           Pushes a command
0x104 + 4i       ARG[i], i = 0 to 14          RW     0x00000000   Command argument words
0x140            CPL_HEAD                     RO     0x00000000   Head of the completion queue
0x144 + 4i       CPL_DATA[i], i = 0 to 3      RO     0x00000000   Data of the head completion
0x154            CPL_POP                      WO     ..           Pops the head completion
0x158            WALK_STATUS                  RO     0x00000000   Directory and link walk position and passes
0x15C            RSVD_COUNT                   RO     0x00000000   Keys of the reserved profile, saturating at 0xFFFFFFFF
0x160 + 4i       ARG[15+i], i = 0 to 1        RW     0x00000000   Command argument words 15 and 16
0x170 + 8p + 4c  UDF_CFG[p][c], p = 0 to 2    RO     0x00000000   Configuration of UDF chunk c (0 or 1) of profile p
================ ============================ ====== ============ ==========================================================

All other offsets are unmapped. The reset value of STATUS shows INIT_BUSY, which
stays 1 until the initialization ends.

Register fields
~~~~~~~~~~~~~~~

============== ======= ============= ====== =================================================================
Register       Bits    Field         Reset  Description
============== ======= ============= ====== =================================================================
CTRL           0       ENABLE        0      Keys may be accepted
CTRL           1       SCRUB_EN      0      The scrubber may use idle pipeline slots
CTRL           2       WALK_EN       0      The engine may walk the directory and the links
STATUS         0       INIT_BUSY     1      The initialization walk is running
STATUS         1       ENGINE_BUSY   0      A command has been taken from the queue and not yet completed
STATUS         2       CMDQ_FULL     0      The command queue holds 16 commands
STATUS         12:8    CMDQ_COUNT    0      Commands waiting in the queue, 0 to 16
STATUS         20:16   CPLQ_COUNT    0      Completions waiting in the queue, 0 to 16
RANGE_LIMIT    4:0     LIMIT         8      Prefix product limit, 1 to 16
IRQ_STATUS     0       CPL           0      The completion queue is not empty (level, not clearable)
IRQ_STATUS     1       UNCORRECTABLE 0      An uncorrectable event was recorded
IRQ_STATUS     2       CMD_OVERFLOW  0      A push was refused on a full command queue
IRQ_STATUS     3       INIT_DONE     0      The initialization walk ended
IRQ_STATUS     4       COUNTER_SAT   0      A hit set a counter saturation flag
IRQ_STATUS     5       CORRECTED     0      A corrected event was recorded
IRQ_STATUS     6       HARD_ERROR    0      A hard error was recorded
IRQ_STATUS     7       RESERVED_KEY  0      A key of profile 3 was looked up
IRQ_ENABLE     7:0     ENABLE        0      Enables, one per IRQ_STATUS bit
ECC_STATUS     0       UNC_VALID     0      An uncorrectable event is recorded, write 1 to clear UNC_VALID and UNC_MORE
ECC_STATUS     1       UNC_MORE      0      Further uncorrectable events were seen while UNC_VALID was 1
ECC_STATUS     4:2     UNC_SOURCE    0      Source of the recorded uncorrectable event (see `Recording`_)
ECC_STATUS     8       COR_VALID     0      A corrected event is recorded, write 1 to clear COR_VALID and COR_MORE
ECC_STATUS     9       COR_MORE      0      Further corrected events were seen while COR_VALID was 1
ECC_STATUS     12:10   COR_SOURCE    0      Source of the recorded corrected event
UNC_ADDR       12:0    ADDR          0      Address of the recorded uncorrectable event, by UNC_SOURCE
COR_ADDR       12:0    ADDR          0      Address of the recorded corrected event, by COR_SOURCE
HARD_ADDR      10:0    INDEX         0      Bucket (bits 7:0) or action index of the last hard error
HARD_ADDR      23:16   BANKS         0      Banks of the request that found a bucket's hard error, one bit per bank
HARD_ADDR      31      ACTION        0      The last hard error was an action word
SCRUB_STATUS   7:0     NEXT_BUCKET   0      Bucket the scrubber reads next
SCRUB_STATUS   31:16   PASSES        0      Completed passes over all 256 buckets, wrapping
SCRUB_POS      10:0    NEXT_ACTION   0      Action word the scrubber reads next
SCRUB_POS      28:16   NEXT_COUNTER  0      Counter pair the scrubber reads next
WALK_STATUS    12:0    NEXT          0      Directory entry and link word that the walk reads next
WALK_STATUS    31:16   PASSES        0      Completed passes of the walk over 8,192 words, wrapping
TCAM_OCC       7:0     COUNT         0      0 to 128
BANK_OCC       10:0    COUNT         0      0 to 1,024
PART_CFG       0       ENABLE        0      Partition enabled
PART_CFG       1       PROFILE       0      Profile bit 0 (0 IPv4, 1 IPv6 with PROFILE_HI 0)
PART_CFG       2       PROFILE_HI    0      Profile bit 1 (1 MAC with PROFILE 0)
UDF_CFG        0       ENABLE        0      The chunk is extracted
UDF_CFG        1       ANCHOR        0      0 the L3 start, 1 the L4 header
UDF_CFG        13:8    OFFSET        0      Byte offset from the anchor
PART_POS       8:0     POS_EVEN      0      Gather position 2k
PART_POS       24:16   POS_ODD       0      Gather position 2k+1
CMD            7:0     OPCODE        ..     Command opcode
CMD            15:8    TAG           ..     Tag returned in the completion
CPL_HEAD       7:0     OPCODE        0      Opcode of the command
CPL_HEAD       15:8    TAG           0      Tag of the command
CPL_HEAD       19:16   STATUS        0      Status code
CPL_HEAD       20      SAT_PACKETS   0      Packet count saturated (counter reads)
CPL_HEAD       21      SAT_BYTES     0      Byte count saturated (counter reads)
CPL_HEAD       22      UNCORRECTABLE 0      The data read was uncorrectable, or a counter pair's error flag
CPL_HEAD       23      CORRECTED     0      The data read had a corrected error
CPL_HEAD       31      VALID         0      A completion is present
============== ======= ============= ====== =================================================================

``irq_o`` is ``|(IRQ_STATUS & IRQ_ENABLE)``, driven from a register, so it
follows a change of either register one cycle later. Writing 1 to an IRQ_STATUS
bit from 1 to 7 clears it, and writing 1 to bit 0 has no effect. When an event
sets a bit in the cycle in which software clears it, the bit stays set. A write
of RANGE_LIMIT with byte 0 enabled and ``pwdata[4:0]`` outside 1 to 16 gets
PSLVERR and leaves the register unchanged. Bits 31:5 of the write are ignored.
PART_CFG and PART_POS show the configuration written by the set up partition
command, and UDF_CFG the configuration written by SETUP_UDF, from the cycle in
which its operation lands in S1. The occupancy registers count the slots and entries whose state is not
0, and they follow all writes of the engine, raw writes included. A slot's state
is taken as the decoder gives it, corrected when the slot is corrected and as
stored when it is uncorrectable. They are up to
date when the completion of the writing command is posted.

Command queue
~~~~~~~~~~~~~

To issue a command, write its argument words to ARG0 to ARG16 and then write the
opcode and a tag of your choice to CMD. The write to CMD pushes the command
together with a copy of all 17 ARG registers, so you can write the next
command's arguments at once. Unused argument bits are ignored. A write to CMD
while the queue holds 16 commands gets PSLVERR. The command is dropped,
OVF_COUNT is incremented and IRQ_STATUS.CMD_OVERFLOW is set. Commands may be
pushed during initialization, and they wait until it ends.

The engine takes commands in order and runs one at a time. Each command ends in
one completion, ``{opcode, tag, status, flags, data[127:0]}``, posted in command
order. The engine starts a command only when the completion queue has room, so
no completion is lost. CPL_HEAD and CPL_DATA show the oldest completion and read
0 when the queue is empty. A write to CPL_POP removes it. A write to CPL_POP
while the queue is empty gets PSLVERR. CMD_COUNT is incremented for each
completion posted.

A write command's completion is posted only after its last operation has entered
the pipeline, so a key accepted after software has seen the completion is looked
up on the new state everywhere. Read commands post their completion when their
data has returned.

============ ================= =====================================================================
Status       Name              Meaning
============ ================= =====================================================================
0            DONE              The command was carried out
1            RULE_EXISTS       Insert of a rule number that is installed
2            RULE_NOT_FOUND    The rule number is not installed
3            TABLE_FULL        No partition and no TCAM space could take the rule
4            NO_RANGE          A range checker was needed and none was free or shareable
5            PART_NOT_EMPTY    Set up of a partition whose banks hold a slot that is not empty
6            BAD_ARG           An argument is out of range, or the opcode is unknown
7            ECC               The command met an uncorrectable word, or a copy that is not the rule's (see `Errors met by the engine`_)
============ ================= =====================================================================

Status values 8 to 15 are not used. The completion flags are 0 and the data is
0 except where the command tables below say otherwise.

Commands
~~~~~~~~

======= ===================== ===============================================================
Opcode  Name                  Purpose
======= ===================== ===============================================================
0x00    NOP                   Completes with DONE
0x01    INSERT                Installs a rule
0x02    DELETE                Removes a rule
0x03    MODIFY_ACTION         Changes the action index of an installed rule
0x04    READ_CLEAR_CNT        Reads and clears a rule's counter pair
0x05    READ_CNT              Reads a rule's counter pair
0x06    READ_POLICER          Reads a policer's token counts
0x07    WRITE_POLICER         Configures a policer and fills its buckets
0x08    SETUP_PARTITION       Configures a partition
0x09    WRITE_ACTION          Writes an action table word
0x0A    WRITE_DEFAULT         Writes a default or fail-safe action
0x0B    WRITE_DSCP_COLOR      Writes one entry of the DSCP to pre-color map
0x0C    RAW_SLOT_READ         Reads one word of a slot
0x0D    RAW_SLOT_WRITE        Writes one word of a slot
0x0E    RAW_TCAM_READ         Reads one word of a TCAM entry
0x0F    RAW_TCAM_WRITE        Writes one word of a TCAM entry
0x10    RAW_RANGE_READ        Reads a range checker
0x11    RAW_RANGE_WRITE       Writes a range checker
0x12    RAW_DIR_READ          Reads a rule directory entry
0x13    RAW_DIR_WRITE         Writes a rule directory entry
0x14    RAW_CNT_WRITE         Writes a counter pair and its flags
0x15    READ_ACTION           Reads an action table word
0x16    RAW_LINK_READ         Reads the copy link word of a slot or TCAM entry
0x17    RAW_LINK_WRITE        Writes the copy link word of a slot or TCAM entry
0x18    RAW_CNT_READ          Reads the stored bits of one word of a counter pair
0x19    SETUP_UDF             Configures one UDF chunk of a profile
======= ===================== ===============================================================

Any other opcode completes with BAD_ARG and changes nothing. When a command has
a bad argument, it completes with BAD_ARG and changes nothing, before any other
check.

Argument words
~~~~~~~~~~~~~~

Address and data values longer than 32 bits are spread over consecutive words
with the least significant word first.

================= ======== ======== ==================================================================
Command           Word     Bits     Field
================= ======== ======== ==================================================================
INSERT            ARG0     12:0     Rule number
INSERT            ARG0     26:16    Action index
INSERT            ARG0     31       Profile bit 0
INSERT            ARG0     30       Profile bit 1, so ``{ARG0[30], ARG0[31]}`` is 0 IPv4, 1 IPv6, 2 MAC
INSERT            ARG0     29       UDF valid: the rule takes its UDF value and mask from ARG15 and ARG16
INSERT            ARG1-4   31:0     Source address, ARG1 = bits 31:0 (IPv4 uses ARG1, MAC ARG1 and ARG2[15:0])
INSERT            ARG5-8   31:0     Destination address, ARG5 = bits 31:0 (IPv4 uses ARG5, MAC ARG5 and ARG6[15:0])
INSERT            ARG9     7:0      Source prefix length
INSERT            ARG9     15:8     Destination prefix length
INSERT            ARG9     23:16    Protocol
INSERT            ARG9     24       Any protocol
INSERT            ARG10    15:0     Source port low
INSERT            ARG10    31:16    Source port high
INSERT            ARG11    15:0     Destination port low
INSERT            ARG11    31:16    Destination port high
INSERT            ARG12    5:0      DSCP
INSERT            ARG12    13:8     DSCP mask
INSERT            ARG12    23:16    TCP flags
INSERT            ARG12    31:24    TCP flag mask
INSERT            ARG13    11:0     VLAN ID
INSERT            ARG13    12       Any VLAN
INSERT            ARG13    15:14    Fragment bits
INSERT            ARG13    21:16    Ingress port
INSERT            ARG13    27:22    Ingress port mask
INSERT            ARG13    29:28    Fragment mask
INSERT            ARG14    13:0     Frame length low
INSERT            ARG14    29:16    Frame length high
INSERT            ARG15    31:0     UDF value, chunk 1 in bits 31:16 and chunk 0 in bits 15:0
INSERT            ARG16    31:0     UDF mask, in the same bits
DELETE            ARG0     12:0     Rule number
MODIFY_ACTION     ARG0     12:0     Rule number
MODIFY_ACTION     ARG0     26:16    New action index
READ_CLEAR_CNT    ARG0     12:0     Rule number
READ_CNT          ARG0     12:0     Rule number
READ_POLICER      ARG0     9:0      Policer index
WRITE_POLICER     ARG0     9:0      Policer index
WRITE_POLICER     ARG0     16       Color-aware
WRITE_POLICER     ARG1     31:0     CIR
WRITE_POLICER     ARG2     31:0     PIR
WRITE_POLICER     ARG3     23:0     CBS
WRITE_POLICER     ARG4     23:0     PBS
SETUP_PARTITION   ARG0     1:0      Partition
SETUP_PARTITION   ARG0     8        Enable
SETUP_PARTITION   ARG0     9        Profile bit 0
SETUP_PARTITION   ARG0     10       Profile bit 1, so ``{ARG0[10], ARG0[9]}`` is 0 IPv4, 1 IPv6, 2 MAC
SETUP_PARTITION   ARG1-8   8:0      ARG(1+k): gather position 2k
SETUP_PARTITION   ARG1-8   24:16    ARG(1+k): gather position 2k+1
WRITE_ACTION      ARG0     10:0     Action index
WRITE_ACTION      ARG0     16       Raw mode
WRITE_ACTION      ARG1     30:0     Action
WRITE_ACTION      ARG2     6:0      Check bits, raw mode only
WRITE_DEFAULT     ARG0     0        Profile bit 0
WRITE_DEFAULT     ARG0     2        Profile bit 1, so ``{ARG0[2], ARG0[0]}`` is 0 IPv4, 1 IPv6, 2 MAC
WRITE_DEFAULT     ARG0     1        0 default action, 1 fail-safe action
WRITE_DEFAULT     ARG1     30:0     Action
WRITE_DSCP_COLOR  ARG0     5:0      DSCP value, or the PCP value in bits 2:0 when bit 16 is 1 (bits 5:3 ignored)
WRITE_DSCP_COLOR  ARG0     9:8      Pre-color: 1 green, 2 yellow, 3 red, 0 taken as green
WRITE_DSCP_COLOR  ARG0     16       0 writes the DSCP map, 1 writes the PCP map
RAW_SLOT_READ     ARG0     12:0     Slot address
RAW_SLOT_READ     ARG0     17:16    Word, 0 to 2
RAW_SLOT_WRITE    ARG0     12:0     Slot address
RAW_SLOT_WRITE    ARG0     17:16    Word, 0 to 2
RAW_SLOT_WRITE    ARG0     24       Raw mode
RAW_SLOT_WRITE    ARG1-4   31:0     Word data, ARG1 = bits 31:0
RAW_TCAM_READ     ARG0     6:0      Entry
RAW_TCAM_READ     ARG0     18:16    Word, 0 to 4
RAW_TCAM_WRITE    ARG0     6:0      Entry
RAW_TCAM_WRITE    ARG0     18:16    Word, 0 to 4
RAW_TCAM_WRITE    ARG1-4   31:0     Word data, ARG1 = bits 31:0
RAW_RANGE_READ    ARG0     3:0      Checker
RAW_RANGE_WRITE   ARG0     3:0      Checker
RAW_RANGE_WRITE   ARG1     1:0      Field
RAW_RANGE_WRITE   ARG1     29:16    Reference count
RAW_RANGE_WRITE   ARG2     15:0     Low bound
RAW_RANGE_WRITE   ARG2     31:16    High bound
RAW_DIR_READ      ARG0     12:0     Rule number
RAW_DIR_WRITE     ARG0     12:0     Rule number
RAW_DIR_WRITE     ARG0     24       Raw mode
RAW_DIR_WRITE     ARG1     31:0     Entry bits 31:0
RAW_DIR_WRITE     ARG2     6:0      Entry bits 38:32
RAW_DIR_WRITE     ARG3     6:0      Check bits, raw mode only
RAW_CNT_WRITE     ARG0     12:0     Rule number
RAW_CNT_WRITE     ARG0     16       Raw mode
RAW_CNT_WRITE     ARG0     17       Packet saturation flag
RAW_CNT_WRITE     ARG0     18       Byte saturation flag
RAW_CNT_WRITE     ARG0     19       Error flag
RAW_CNT_WRITE     ARG1-2   31:0     Packet count, ARG1 = bits 31:0
RAW_CNT_WRITE     ARG3-4   31:0     Byte count, ARG3 = bits 31:0
RAW_CNT_WRITE     ARG5     7:0      Check bits of the packet word, raw mode only
RAW_CNT_WRITE     ARG5     15:8     Check bits of the byte word, raw mode only
READ_ACTION       ARG0     10:0     Action index
RAW_LINK_READ     ARG0     12:0     Slot address, or TCAM entry in bits 6:0
RAW_LINK_READ     ARG0     15       1 for a TCAM entry's link
RAW_LINK_WRITE    ARG0     12:0     Slot address, or TCAM entry in bits 6:0
RAW_LINK_WRITE    ARG0     15       1 for a TCAM entry's link
RAW_LINK_WRITE    ARG0     24       Raw mode
RAW_LINK_WRITE    ARG1     27:0     Link bits 27:0
RAW_LINK_WRITE    ARG2     6:0      Check bits, raw mode only
RAW_CNT_READ      ARG0     12:0     Rule number
RAW_CNT_READ      ARG0     16       Word, 0 the packet word, 1 the byte word
SETUP_UDF         ARG0     1:0      Profile, 0 IPv4, 1 IPv6, 2 MAC
SETUP_UDF         ARG0     4        Chunk, 0 or 1
SETUP_UDF         ARG0     8        Enable
SETUP_UDF         ARG0     9        Anchor, 0 the L3 start, 1 the L4 header
SETUP_UDF         ARG0     21:16    Byte offset from the anchor
================= ======== ======== ==================================================================

Statuses and completion data
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

================= =========================================================== ==================================================================================
Command           Statuses                                                    Completion data and flags
================= =========================================================== ==================================================================================
NOP               DONE
INSERT            DONE, RULE_EXISTS, TABLE_FULL, NO_RANGE, BAD_ARG, ECC       With ECC, data0[17:16] the error kind and data0[12:0] its address
DELETE            DONE, RULE_NOT_FOUND, ECC                                   With ECC, data0[17:16] the error kind and data0[12:0] its address
MODIFY_ACTION     DONE, RULE_NOT_FOUND, ECC                                   With ECC, data0[17:16] the error kind and data0[12:0] its address
READ_CLEAR_CNT    DONE                                                        data0/1 packets bits 31:0/63:32, data2/3 bytes bits 31:0/63:32, flags SAT_PACKETS, SAT_BYTES, UNCORRECTABLE, CORRECTED
READ_CNT          DONE                                                        As READ_CLEAR_CNT
READ_POLICER      DONE                                                        data0 Tc[31:0], data1[15:0] Tc[47:32], data2 Tp[31:0], data3[15:0] Tp[47:32]
WRITE_POLICER     DONE, BAD_ARG
SETUP_PARTITION   DONE, PART_NOT_EMPTY, BAD_ARG
WRITE_ACTION      DONE
WRITE_DEFAULT     DONE, BAD_ARG
WRITE_DSCP_COLOR  DONE
RAW_SLOT_READ     DONE, BAD_ARG                                               The stored word, data0 = bits 31:0, and the flag of the slot's outcome
RAW_SLOT_WRITE    DONE, BAD_ARG
RAW_TCAM_READ     DONE, BAD_ARG                                               The word, data0 = bits 31:0
RAW_TCAM_WRITE    DONE, BAD_ARG
RAW_RANGE_READ    DONE                                                        data0 = {high, low}, data1[1:0] field, data1[29:16] reference count
RAW_RANGE_WRITE   DONE
RAW_DIR_READ      DONE                                                        data0 = entry bits 31:0, data1[6:0] = entry bits 38:32, data2[6:0] = check bits, as stored, and the flag of the entry's outcome
RAW_DIR_WRITE     DONE
RAW_CNT_WRITE     DONE
READ_ACTION       DONE                                                        data0[30:0] = the stored action, data1[6:0] = the stored check bits, and the flag of the word's outcome
RAW_LINK_READ     DONE                                                        data0[27:0] = the stored link, data1[6:0] = the stored check bits, and the flag of the word's outcome
RAW_LINK_WRITE    DONE
RAW_CNT_READ      DONE                                                        data0/1 = the stored count bits 31:0/63:32, data2[0] the stored saturation flag, data2[1] the stored error flag (byte word), data2[15:8] the stored check bits, and the flag of the word's outcome
SETUP_UDF         DONE, BAD_ARG
================= =========================================================== ==================================================================================

The outcome flag of a raw read or READ_ACTION is UNCORRECTABLE or CORRECTED, or
neither for a clean word, as the decoder classifies the stored word (see
`Codes`_). A raw read returns the stored bits, never corrected ones.

The commands behave as follows. Insert, delete and modify action are described
further in `Rule insertion`_, counters in `Counters`_ and policers in
`Policers`_.

* INSERT gets BAD_ARG in the cases listed in `Checks`_. It gets RULE_EXISTS when the rule number
  is installed, and then NO_RANGE, TABLE_FULL or ECC from placement. Address
  bits below a prefix and value bits outside a mask are ignored, apart from the
  UDF value, whose bits outside the UDF mask give BAD_ARG.
* DELETE clears all copies of the rule, including an uncorrectable copy, and
  releases its directory entry and range checkers. The counter pair is left as
  it is. It first checks every copy and writes nothing when a check fails (see
  `Delete and modify action`_).
* MODIFY_ACTION rewrites the action index in all copies of the rule, after the
  same checks.
* SETUP_PARTITION gets BAD_ARG when any position is above 379 or the profile is
  3, whatever the partition holds, and otherwise
  PART_NOT_EMPTY when either bank of the partition holds a slot whose state is
  not 0. The new configuration takes effect for keys behind the operation. A
  change of profile alone is refused in the same way, because it is a change of
  what the positions mean.
* WRITE_DEFAULT gets BAD_ARG for profile 3.
* WRITE_ACTION stores the action with its check bits computed, or in raw mode
  with the check bits of ARG2.
* RAW_SLOT_READ and RAW_SLOT_WRITE get BAD_ARG for word 3. For word 2, data bits
  63:0 carry slot bits 319:256 and the rest reads as 0 and is ignored when
  written. Data bits 63:54 of word 2 are the slot's check bits.
* RAW_SLOT_WRITE reads the whole bucket and writes it back. In raw mode the
  given word is stored exactly as given, check bits included, and every other
  bit of the bucket is written back as stored. In encoded mode the slot's data
  is its corrected data (its stored data when it is uncorrectable) with the word
  replaced, its check bits are computed and the check bits of the data are
  ignored. The other three slots are then written back as stored when they are
  uncorrectable and re-encoded from their corrected data otherwise. Two raw-mode
  writes to different words of one slot therefore leave both planted errors in
  place.
* RAW_TCAM_READ and RAW_TCAM_WRITE get BAD_ARG for words 5 to 7. RAW_TCAM_WRITE
  of word 4 ignores data bits 127:20. The TCAM has no code.
* SETUP_UDF gets BAD_ARG for profile 3 and otherwise writes the chunk's
  configuration with an operation that lands in S1, where the chunks are
  extracted, so every key is extracted either with the old configuration or
  with the new one. It is accepted at any time, whatever the table holds,
  because installed rules keep their values and masks and are compared with the
  chunks as the key was extracted. The lookup result stays the linear search
  over the installed rules, taken on the new chunks. The completion is posted
  once the operation has entered the pipeline.
* RAW_DIR_WRITE stores the 39 entry bits with their check bits computed, or in
  raw mode with the check bits of ARG3. RAW_LINK_WRITE does the same for the
  28-bit link word with the check bits of ARG2. A TCAM entry's link has no code:
  the raw mode and ARG2 are ignored, and its check bits read as 0 with neither
  flag. The link word of a slot or entry that holds no copy (an empty slot, or
  the odd half of an IPv6 pair) keeps whatever was written last, which is 0
  after the initialization.
* RAW_CNT_WRITE and RAW_CNT_READ are described in `Counters`_.
* The raw commands bypass the rule directory. They change the structures
  directly and keep the occupancy registers up to date, and it is up to you to
  keep the directory, copies and reference counts consistent.

Pipeline and flow control
-------------------------

Stages
~~~~~~

In each cycle the slot arbiter places one item into stage S1: the key accepted
in the previous cycle, otherwise a waiting engine operation (initialization
steps included), otherwise a scrub read when CTRL.SCRUB_EN is 1, otherwise a
bubble. The pipeline never stalls. Cycle c0 is the key handshake, stage S1
occupies cycle c1, S2 occupies c2 and so on.

======= ======= ================================================================ ====================================
Stage   Cycle   Work                                                             Writes that land at the end of it
======= ======= ================================================================ ====================================
S1      c1      Select the item, build the key lanes, range checkers, UDF chunks Range checker, UDF configuration
S2      c2      Gather and hash, bank addresses                                  Partition, bank bucket, bank init
S3      c3      Bank data out, decode of the 32 slots, TCAM compare              TCAM entry
S4      c4      Slot compare part 1 on the corrected slots, TCAM minimum         ..
S5      c5      Slot compare part 2, IPv6 pairing, slot outcomes, TCAM minimum   ..
S6      c6      Merge level 1, TCAM minimum                                      ..
S7      c7      Merge level 2, winner, action table address                      Action word, action init
S8      c8      Action data and decode, default or fail-safe select              Default and fail-safe action
S9      c9      Result and events registered, counter and policer requests       DSCP map
S10-S20 c10-c20 Policer and delay line, counters off the result path             Policer, counter pair
Out     c21     ``result_valid_o`` for the key accepted in c0                    ..
======= ======= ================================================================ ====================================

The engine's reads return at fixed stages: stored bank data in S3, the
corrected bank data with each slot's outcome in S4, TCAM data one cycle after
S3 and action words in S8. The engine keeps an operation's write
data stable for eight cycles after the operation enters S1, and it issues its
next operation only after that, so a command's operations are at least eight
cycles apart.

Latency
~~~~~~~

The latency L is 21 cycles, one cycle for each stage of the table above. A key
accepted in cycle *t* gives ``result_valid_o`` in cycle *t* + 21 when all
earlier results have been taken by then. Otherwise the result waits in the
result FIFO behind the earlier ones. The FIFO has L + 4 = 25 entries. Four
entries above L cover the cycle in which a result waits for ``result_ready_i``,
the registered ``key_ready_o`` and the credit's return path, so a key stream
with results taken at once never loses a cycle to credits. Results are never reordered or dropped. The key is registered at the
handshake and always occupies S1 in the next cycle, so no operation can come
between a key's acceptance and its lookup. ``result_valid_o`` is high in every
cycle in which the result FIFO holds a result.

Credits
~~~~~~~

A key takes one of 25 credits (the FIFO depth) at its handshake, and the credit returns when
its result is taken. Let N(*t*) be the number of keys accepted before cycle *t*
whose results had not been taken before cycle *t*. ``key_ready_o`` is high in
cycle *t* when all of these hold:

* the initialization has ended,
* CTRL.ENABLE is 1,
* N(*t*) is below 25,
* cycle *t* is not the cycle before a guard slot.

With ``result_ready_i`` held high N(*t*) stays at or below 21, so a key is
accepted in each cycle apart from the cycles before guard slots. A write to
CTRL.ENABLE reaches ``key_ready_o`` no later than the second cycle after the
access phase of the write. Keys accepted before that are looked up and give
their results as usual.

Guard slot
~~~~~~~~~~

Engine operations take S1 only in cycles that no key occupies. An operation that
waits behind keys is guaranteed a slot by the guard. An operation counts the
consecutive cycles in which it waits behind a key in S1. When a key is accepted
in the 62nd of them, ``key_ready_o`` is low in the next cycle. The accepted key
takes S1 in the 63rd cycle, no key is accepted in the cycle with ``key_ready_o``
low, and the operation takes S1 in the cycle after. The operation therefore
waits at most 63 cycles. ``key_ready_o`` drops one cycle before the guard slot,
because a key accepted in that cycle would otherwise need S1 in the guard slot
and reach the output one cycle late. Each accepted key therefore keeps latency
L. At most one key cycle in 64 is lost to the guard, and only while an operation
waits. GUARD_COUNT counts the guard slots. Scrub reads do not take guard slots.

Ordering
~~~~~~~~

Operations, scrub reads and keys pass S1 in one sequence, and each write lands
at the stage where lookups read that structure. A key that entered S1 before an
operation sees the old state in all structures, and a key that entered S1 after
it sees the new state. The update engine orders the operations of each command
so that, for each key, the table after each operation gives the same result as
the table before the command or the table after it. Each result therefore equals
a linear search over the rule list before or after any command, and not a mix of
the two.

To check results while commands run, note that a key accepted in cycle *a*
occupies S1 in cycle *a* + 1, and that each operation of a command enters S1
after the access phase of its CMD write and before its completion can be read.
A result is correct when it equals the linear search over the rule list after
some command from the last one completed before the key's acceptance to the
first one not yet completed when the result is taken.

ECC and errors
--------------

Codes
~~~~~

Every word of the rule banks, the action table, the counters, the rule
directory and the slot links carries a single-error-correcting,
double-error-detecting code. Each is a linear Hsiao code with odd-weight
columns: the check bits are ``c = H·d`` over GF(2), where column *i* of the
check matrix H belongs to data bit *i*. Every data column has odd weight of at
least 3, and check bit *j* has the column with only bit *j* set. An all-zero
word is therefore a codeword with zero check bits.

============================ ========= ========== ===============================================
Word                         Data bits Check bits Stored word
============================ ========= ========== ===============================================
Rule slot                    302       10         The 320-bit slot, check bits in 319:310
Action word                  31        7          ``{ecc[6:0], action[30:0]}``, 38 bits
Copy link of a slot          28        7          ``{ecc[6:0], link[27:0]}``, 35 bits
Directory entry              39        7          ``{ecc[6:0], entry[38:0]}``, 46 bits
Counter packet word          65        8          ``{ecc[7:0], sat_packets, packets[63:0]}``
Counter byte word            66        8          ``{ecc[7:0], error, sat_bytes, bytes[63:0]}``
============================ ========= ========== ===============================================

The data bits of a slot, from d[0], are slot bits 249:0 followed by slot bits
307:256. The reserved fields are not covered. The check matrices are given in
`Check matrices`_.

A decoder computes the syndrome ``s = H·d ^ c`` of a stored word and classifies
it:

* *Clean*: the syndrome is 0.
* *Corrected*: the syndrome equals the column of one bit, data or check. That
  bit is taken as flipped and corrected.
* *Uncorrectable*: any other syndrome (even weight, or odd weight equal to no
  column). No bit is changed, and the stored data is used.

A corrected word behaves exactly as if no bit had flipped: a lookup gives the
linear-search result with ``error`` 0, the engine treats the word as clean, and
a counter counts on from the corrected value. The event is counted and its
address recorded (see `Recording`_). An uncorrectable word behaves as a word with bad
parity did in the first release: a matching slot or winner action word gives the
fail-safe action with ``error`` 1, a counter pair sets its sticky error flag, a
slot is never relocated or rewritten by the engine, and a command completes with
status ECC. The TCAM, the TCAM links, the default and fail-safe actions and the
registers carry no code.

Lookup errors
~~~~~~~~~~~~~

All 32 slots that a key reads are decoded before they are compared, and the
compare uses the corrected slots, every field included. A lookup has an
uncorrectable error when a slot that matches on its own (for an IPv6 pair, a
pair that matches as a whole, in either half) is uncorrectable, or when the
winner's action word is uncorrectable. Either gives the fail-safe action,
``error`` = 1, ``hit`` = 0, ``rule`` = 0 and no counter hit. A slot that does
not match, for example because two upsets changed its state, is found only by
the scrubber. The winner's action word is read and decoded whenever a slot or
TCAM entry wins, also when a slot error gives the fail-safe action.

Each lookup makes at most one uncorrectable event and at most one corrected
event. For each class:

* When a matching slot has the outcome, the source is slot (0) and the address
  is the lowest such slot address. For an IPv6 pair it is the half with the
  outcome, or the even half when both have it.
* When only the winner's action word has the outcome, the source is action (1)
  and the address is the action index.
* MORE is 1 when more than one word of the lookup (slots and the action word)
  has the outcome.

A lookup with a corrected matching slot also asks for the repair of that slot's
bucket (the lowest such slot's bank and bucket), and a lookup with a corrected
action word asks for the repair of the action word (see `Repair`_).

Scrubber
~~~~~~~~

When CTRL.SCRUB_EN is 1 and the initialization has ended, the scrubber uses
idle S1 slots. It holds three pointers, the bucket (SCRUB_STATUS.NEXT_BUCKET),
the action word (SCRUB_POS.NEXT_ACTION) and the counter pair
(SCRUB_POS.NEXT_COUNTER). All three are 0 after reset and advance by one at each
scrub read, so the action and bucket pointers are always the low bits of the
counter pointer. Each scrub read takes its bucket in all eight banks, whatever
the partition configuration, its action word and its counter pair, and decodes
all 32 slots in any state and the action word. When the bucket pointer returns
from 255 to 0, PASSES is incremented and a pass ends. With no keys and no
commands a pass takes 256 cycles.

For the banks and the action word, a scrub read makes at most one uncorrectable
and one corrected event. The source is scrub slot (3) with the lowest slot
address of the class, or scrub action (4) with the action index when no slot has
the class, and MORE is 1 when more than one word has it. A scrub read asks for
the repair of its bucket in every bank in which a slot is corrected, and of its
action word when that is corrected. Uncorrectable words are reported in every
pass and never repaired. The counter pair of a scrub read is read, corrected and
written back in the counter's own stream (see `Counters`_).

Repair
~~~~~~

Only the update engine writes the banks and the action table, and it also
repairs them. Requests for repair come from lookups and scrub reads and wait in
a fix queue of eight entries. An entry is a bucket index with a mask of banks,
or an action index. A request for a bucket that an entry holds adds its banks to
that entry, and a request for an action word that an entry holds is dropped.
A request that finds all eight entries taken is dropped and counted in
FIX_DROPS, and the next scrub pass finds its word again. A request from an item
that entered S1 before the last write of a repair of the same address is
treated as a duplicate. Requests, repairs and the walk below start only when the
initialization has ended.

A repair reads its bucket in the banks of its mask, or its action word, through
the pipeline. For each bank whose bucket still holds a corrected slot, it writes
the bucket back: corrected slots re-encoded, clean slots as they are and
uncorrectable slots exactly as stored. An action word that is still corrected is
written back re-encoded. A repair changes nothing else and makes no event. Its
read of a word that a command has changed meanwhile finds the new word, because
the engine runs one command or one repair at a time.

A stuck cell fails again after each repair. The engine therefore keeps the
addresses that it repaired during the current scrub pass, up to eight, and the
list is cleared when a pass ends, after the request of the pass's last scrub
read has met it. A request that names a listed address (for a
bucket, the same bucket index and a listed bank) is not queued. The first such
request records a *hard error*: HARD_COUNT is incremented, HARD_ADDR is written
and IRQ_STATUS.HARD_ERROR is set. Further requests for that address are dropped
without a record until the pass ends. A lookup can meet a listed bucket and a
listed action word at once. The bucket is then recorded first and the action
word second, so HARD_COUNT grows by two and HARD_ADDR is left holding the
action word. When scrubbing is disabled, no pass ends and the list is kept. When eight addresses are listed, further repairs are made
but not listed.

The engine gives its turns in a fixed rotation to the command queue, the fix
queue and the walk: one whole command, one repair or one walk step a turn. A
requester with nothing to do passes its turn, and so does a command while the
completion queue is full. A command therefore waits behind at most one repair
and one walk step, and repairs and the walk go on while the completion queue is
full.

When CTRL.WALK_EN is 1 and the initialization has ended, the engine walks the
rule directory and the slot links with one pointer (WALK_STATUS.NEXT), which is
0 after reset and wraps after 8,191. A step reads directory entry *p* and the
link word of slot address *p*, decodes both, and writes back re-encoded each
that is corrected. A step makes at most one corrected event and at most one
uncorrectable event. The source is directory (5) with the rule number, or link
(6) with the slot address when the entry does not have the class, and MORE is 1
when both words have it. Uncorrectable words are not written. PASSES is
incremented when the pointer wraps.

Recording
~~~~~~~~~

Corrected and uncorrectable events are recorded apart, each class in its own
fields of ECC_STATUS, its own address register and its own count.

====== ================ ===================================
Source Name             Address
====== ================ ===================================
0      Slot             Slot address
1      Action           Action index
2      Counter          Rule number
3      Scrub slot       Slot address
4      Scrub action     Action index
5      Directory        Rule number
6      Link             Slot address
====== ================ ===================================

Events come from lookups and scrub reads (at most one of each class per cycle),
from the counter unit and from the walk. Each event increments the count of its
class (UNC_COUNT or COR_COUNT, which stop at 0xFFFFFFFF) and sets the class's
IRQ_STATUS bit (UNCORRECTABLE or CORRECTED). When the class's VALID bit is 0,
the event sets VALID and records its SOURCE, address and MORE. When VALID is 1,
the event only sets MORE. Events of one class in one cycle are taken in the
order lookup or scrub, counter, walk, so only the first of them can be recorded.
Writing 1 to ECC_STATUS bit 0 clears UNC_VALID and UNC_MORE, and writing 1 to
bit 8 clears COR_VALID and COR_MORE. A clear in the cycle of a new event acts
first, and the event is recorded as the new first one. SOURCE and the address
keep their values until the next event of the class is recorded.

Errors met by the engine
~~~~~~~~~~~~~~~~~~~~~~~~

The engine decodes each slot, directory entry and link word that it reads in
order to change it or to follow it. A corrected word is used as corrected and
behaves as a clean one, and the engine reports nothing for it. An uncorrectable
word *fails*. The engine never writes fresh check bits over a word that failed,
because that would hide the upset. A bucket write carries each slot that it does
not change back exactly as stored when the slot is uncorrectable, and
re-encoded from its corrected data otherwise. A failing slot is not relocated
and counts as occupied and immovable.

An error met by the engine appears only in the completion, with status ECC,
the error kind in ``data0[17:16]`` and its address in ``data0[12:0]``. It is not
recorded in ECC_STATUS, since the lookups, the scrubber and the walk report
failing words themselves. When one walk of a command meets several errors of its own rule,
the completion reports the first LINK or MISMATCH error met in list order, and
otherwise the SLOT error with the lowest slot address. An insert whose check
fails and whose clean-up walk then meets another error reports as given in
`Completing an insert`_. Errors met in the words of other rules, while their
copies are relocated, are not reported.

====== ============= ========================= ==============================================================
Kind   Name          Address                   Met when
====== ============= ========================= ==============================================================
0      SLOT          Slot address              A slot of the rule is uncorrectable (an IPv6 pair gives the failing half, the even one when both fail)
1      DIRECTORY     Rule number               The rule's directory entry is uncorrectable
2      LINK          Slot address or entry     A copy link word on the rule's list is uncorrectable
3      MISMATCH      Slot address or entry     A copy on the rule's list is not a copy of the rule (see `Delete and modify action`_)
====== ============= ========================= ==============================================================

What each command does on an error is given with the command: insert in
`Completing an insert`_ and `Partitions and copies`_, delete and modify action in
`Delete and modify action`_, relocation in `Placing a copy`_. Any command that
reads an uncorrectable directory entry at its start (insert, delete, modify
action) completes with ECC, kind DIRECTORY, and changes nothing. When an
insert later finds its own entry failing (it reads it again to put a copy at
the head of the list or when one of its copies moves), which only an upset in
the middle of the insert can cause, it stops placing and completes with
ECC, kind DIRECTORY. It leaves the entry as it is and its copies pending,
and its checkers stay counted, because the entry that names them cannot be
trusted. When the entry is found failing at a move of one of the insert's own
copies, the move is made whole, as when a path is abandoned: the bucket the
copy left is written with the copy taken out and nothing put in. The copy being
placed is not written, and the insert stops there. RAW_DIR_READ and RAW_LINK_READ
return the stored word and the flag of its outcome.

Every walk over a rule's copy list reads the rule's directory entry again to
find ``head`` and ``copies``. These walks are the check and write passes of
delete and modify action, the first and second checks of an insert, and the
clean-up and roll-back walks. When that read is uncorrectable, which only an
upset in the middle of the command can cause, the walk does not start. Nothing
more is written, the entry is left as it is and its checkers stay counted,
because the entry that names them cannot be trusted. Copies that the command
wrote before stay as they are, pending or valid, and a counter pair that an
insert cleared before its walk to valid stays cleared. The command completes
with ECC, kind DIRECTORY and the rule number.

The engine writes a directory entry whole from its own registers, never by
changing a word that it read. An insert frees its entry only after the last walk
over its copies read the entry without an uncorrectable error. An upset that lands after a
command's last read of an entry and before such a write is overwritten without
a report. This happens only to an entry that the command frees, or that an
insert sets up anew for its next partition or its retry, so no copy is left that the
overwritten entry would have named. An insert that fails with TABLE_FULL before
it placed any copy reads its entry at no point and frees it the same way.

Counters
--------

The block keeps 8,192 counter pairs indexed by rule number. Each pair holds a
64-bit packet count, a 64-bit byte count and three sticky flags (SAT_PACKETS,
SAT_BYTES and the error flag). It is stored as two codewords, the packet word
and the byte word (see `Codes`_), and its outcome is the worse of theirs. After
the initialization all pairs are zero with their flags clear.

A result with ``hit`` = 1 and ``error`` = 0 adds 1 to the packet count and
``frame_len`` to the byte count of its rule. A count does not pass
2\ :sup:`64`-1. When an add leaves a count at 2\ :sup:`64`-1, the count stays
there and its saturation flag is set. When a hit sets a saturation flag that was
clear, IRQ_STATUS.COUNTER_SAT is set. For example, a pair at 2\ :sup:`64`-2
packets and 2\ :sup:`64`-2 bytes hit by a 9,000-byte frame ends at
2\ :sup:`64`-1 in both counts with both flags set.

Counter operations (hits, reads, read-and-clear, clears and raw writes) form
one stream in S1 order, so nothing is lost or counted twice:

* READ_CLEAR_CNT returns the pair including the hits of all keys that entered S1
  before the command's operation, then sets both counts to 0 and clears all
  three flags. Hits behind it count from zero.
* READ_CNT returns the pair and flags and changes nothing.
* The completion flags of both reads are the pair's saturation flags as they
  stood before any clear. UNCORRECTABLE is the error flag as it stood before any
  clear, also set when the pair read was uncorrectable, and CORRECTED is set
  when the pair read was corrected. The data is the corrected pair.
* RAW_CNT_WRITE sets both counts and all three flags. In encoded mode the check
  bits are computed. In raw mode both words are stored exactly as given, with
  the check bits of ARG5. Hits behind it add to the written values.
* RAW_CNT_READ returns the stored bits of one word of the pair and the flag of
  that word's outcome, and changes nothing. A raw read inside the counter's
  forwarding window returns the bits that the latest write in the window
  stores.
* A scrub read of the pair (see `Scrubber`_) is a hit that adds nothing: it
  reads, corrects and writes the pair back.
* Insert clears the rule's pair and flags before any copy of the rule turns
  valid. Delete leaves the pair readable.

Each operation that reads a pair (a hit, READ_CNT, READ_CLEAR_CNT or a scrub
read) decodes it. A corrected pair counts on from the corrected value and
records a corrected event with source counter and the rule number. An
uncorrectable pair sets the pair's error flag, records an uncorrectable event
with source counter and the rule number, and counts on from the stored value.
The pair is written back re-encoded in both cases, so a read-and-clear returns
UNCORRECTABLE and leaves the pair with all flags clear. Clears and encoded raw
writes replace the pair without reading it and record no event.

An operation that closely follows another on the same pair takes the pair that
the earlier one writes, not the array word, so its own read of the array records
nothing. An operation that follows a raw-mode RAW_CNT_WRITE takes the written
pair as a read of the array would give it, corrected and with its outcome, and
records the event. An error is therefore recorded once, by the first operation
that reads the word.

Policers
--------

Meter state
~~~~~~~~~~~

The block has 1,024 two-rate three-color meters following RFC 2698, selected by
the action's ``policer_idx`` when ``policer_en`` is 1. All arithmetic is exact
integer arithmetic on the widths below, with no rounding.

============== ======== =============================================================
Value          Width    Unit
============== ======== =============================================================
CIR, PIR       32       Bytes per cycle, unsigned with 24 fractional bits
CBS, PBS       24       Bytes
Tc, Tp         48       Bytes with 24 fractional bits
T, last        64       Cycles
color_aware    1        0 color-blind, 1 color-aware
============== ======== =============================================================

A rate of *R* bytes per second is programmed as ``round(R * 2^24 / 575e6)``.
After the initialization all policer fields are 0 and the meter is
color-blind. A policer that was never written colors all frames red, except
frames of length 0, which are green.

The block counts cycles in a 64-bit T that does not wrap in service. The time of
an item is T in the cycle it occupies S1, plus a fixed offset, so two keys
accepted *d* cycles apart have times exactly *d* apart. Only differences of
times are visible.

Metering
~~~~~~~~

For a frame of a key with time T on policer *i* (B is the frame length with 24
fractional bits)::

   d  = min(T - last, 2^32 - 1)
   Tc = min(CBS << 24, Tc + CIR * d)
   Tp = min(PBS << 24, Tp + PIR * d)
   B  = frame_len << 24
   color-blind:
     if Tp < B:       RED
     else if Tc < B:  YELLOW, Tp = Tp - B
     else:            GREEN,  Tp = Tp - B, Tc = Tc - B
   color-aware, P = pre-color from the DSCP map:
     if P == RED or Tp < B:         RED
     else if P == YELLOW or Tc < B: YELLOW, Tp = Tp - B
     else:                          GREEN,  Tp = Tp - B, Tc = Tc - B
   last = T

The sums are formed without overflow before the minimum, so Tc and Tp always
fit 48 bits. In color-aware mode the pre-color of an IPv4 or IPv6 key is the
DSCP map entry at the key's ``dscp`` field (the value received, not a remarked
one). The pre-color of a MAC key is the PCP map entry at the key's ``pcp``
field, and the ``dscp`` field of a MAC key is never read. The DSCP map holds 64
and the PCP map 8 two-bit entries, both written by WRITE_DSCP_COLOR, and 0 is
taken as green. After reset all entries are 0. Keys on one policer are metered in S1 order, each
on the state left by the one before, so two keys on one policer back to back
have *d* = 1 between them.

Configuration and reads
~~~~~~~~~~~~~~~~~~~~~~~

WRITE_POLICER completes with BAD_ARG, and changes nothing, when any of these
holds: PIR < CIR, CBS = 0, PBS = 0, CBS·2\ :sup:`24` > CIR·(2\ :sup:`32`-1),
PBS·2\ :sup:`24` > PIR·(2\ :sup:`32`-1). The last two ensure that a bucket
fills from empty within the elapsed clamp, so a policer idle for any time comes
back with full buckets. A CIR of 0 is refused by the same rule. Otherwise the
command stores the configuration, fills both buckets (Tc = CBS << 24, Tp = PBS
<< 24) and sets ``last`` to the operation's time.

READ_POLICER returns Tc and Tp refreshed to the time of its operation with the
formulas above, without charging a frame, and leaves the meter as later keys
see it unchanged. The operation's time lies between the push and the
completion. When no key uses the policer while the command runs, a model must
accept for each bucket any value between the state refreshed to the time of the
push and the state refreshed to the time of the completion. Keys that use the
policer and enter S1 before the operation are charged first.

Rule insertion
--------------

The update engine places rules without software help. Lookups depend only on
the set of installed rules, but the placement is fixed completely below, so
that a model can predict the status of every insert, the occupancy registers
and the raw read of every slot, TCAM entry, directory entry and link word of a
copy. The steps of an insert run in the order in which they are described here.

Checks
~~~~~~

An insert gets BAD_ARG when any of these holds:

* The profile is 3.
* A prefix length is above 32 for IPv4, above 128 for IPv6 or above 48 for MAC.
* The low bound of the source port (EtherType for MAC), destination port or
  frame length range is above its high bound.
* A MAC rule names an IP-only field: any protocol (ARG9 bit 24) is 0, the
  destination port range is not 0 to 65535, the TCP flag mask is not 0 or the
  fragment mask is not 0.
* The UDF-valid bit (ARG0 bit 29) is 1 and a bit of the UDF value (ARG15) is 1
  where the UDF mask (ARG16) is 0.

When the UDF-valid bit is 0, ARG15 and ARG16 are ignored and the rule's UDF
value and mask are 0, so software that writes only ARG0 to ARG14 never installs
a UDF left in ARG15 and ARG16 by an earlier insert. A UDF on profile 3 is
refused with the profile.

A MAC rule takes the argument words of an IPv4 rule. Its MAC addresses are
bits 47:0 of the address words, its EtherType range sits in the source port
words, its PCP is ``ARG12[2:0]`` and its PCP mask ``ARG12[10:8]``. ARG12
bits 5:3 and 13:11, ``ARG2[31:16]``, ARG3, ARG4, ``ARG6[31:16]``, ARG7 and ARG8
are ignored. The values of the protocol, the TCP flags and
the fragment bits are ignored, because their masks must be 0. An insert then gets ECC, kind DIRECTORY, when
the directory entry of the rule number is uncorrectable, and RULE_EXISTS when the
entry is not free. None of these changes anything.

Range expansion and checkers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each port range is expanded into its minimal set of prefixes, in ascending
order of value. For example 0 to 65535 is one prefix of length 0, 1024 to 65535
is 6 prefixes and 1 to 65534 is 30. The EtherType range of a MAC rule is
expanded and takes the place of the source port range in the rules below, and
its destination port range is 0 to 65535. Let *S* and *D* be the source and
destination prefix counts, and *R* the value of RANGE_LIMIT when the command
starts.

* When *S* × *D* is above *R*, the range with more prefixes moves to a range
  checker (the source range on a tie). When the product of what remains is
  still above *R*, the other range moves too. A range on a checker counts as one
  prefix of length 0. On a tie, when the source range cannot get a checker
  (none equal with a count below 16,383 and none free), the destination range
  moves in its place, and the source range then moves only when the product is
  still above *R*.
* A frame length range other than 0 to 16383 always uses a checker.

A range that needs a checker uses the lowest-numbered checker whose reference
count is above 0 and below 16,383 and whose field, low and high bounds are
equal to it, and increments that count. An EtherType range takes field 1
(``sport``), so it shares a checker with an equal source port range of an IP
rule, and the count counts the rules of all profiles. Otherwise it takes the lowest-numbered checker whose count is 0, which
is written with the range and count 1. The ranges are served in the order
source port, destination port, frame length, so two new ranges of one rule take
the two lowest free checkers in that order. When any range of the rule cannot
get a checker, the insert completes with NO_RANGE and nothing is changed.

The *combinations* of a rule are the pairs of one source prefix and one
destination prefix, taken with the source prefix in the outer loop, so the
combination number is ``i * D + j`` for source prefix *i* and destination
prefix *j*.

Rule image and wildcards
~~~~~~~~~~~~~~~~~~~~~~~~

For one combination the rule has an image over the 380 gather positions (see
`Partitions and hashing`_). Each position is either exact, with a value, or a
wildcard:

=========================== ============================================================================
Positions                   Exact when
=========================== ============================================================================
Address lane bits           Within the prefix of the address in that lane bit (top bits). For IPv4,
                            lane 0 bits 63:32 hold the source and 31:0 the destination address, and
                            lane 0 bits 127:64 and all of lane 1 are exact 0. For IPv6, lane 0 holds
                            the source and lane 1 the destination address. For MAC, lane 0 bits
                            95:48 hold the source and 47:0 the destination address, and lane 0
                            bits 127:96 and all of lane 1 are exact 0.
``sport``, ``dport``        Within the combination's prefix length (top bits), with the prefix's bit
                            (for MAC, ``sport`` holds the EtherType prefix and ``dport`` is wildcard)
``proto``, ``vlan``         The any bit is 0
``dscp``, ``tcp_flags``,    The mask bit of that position is 1
``in_port``, ``frag``
``range_hit[i]``            Checker *i* is one of the rule's checkers, and then the value is 1
``udf0``, ``udf1``          The UDF mask bit of that position is 1
``udf_present[c]``          The 16 UDF mask bits of chunk *c* are not all 0, and then the value is 1
=========================== ============================================================================

The value of an exact position is the rule's bit. A MAC rule's PCP and PCP
mask take the places of ``dscp[2:0]`` and its mask, so ``dscp[5:3]`` is
wildcard, as are the protocol, the TCP flags and the fragment bits. A rule
without a UDF has all 34 UDF positions wildcard. For a
partition, the rule's
wildcard count *w* of a combination is the number of the partition's 16
positions that are wildcards.

Partitions and copies
~~~~~~~~~~~~~~~~~~~~~

A partition can take the rule when it is enabled, has the rule's profile and
the wildcard count of every combination is at most 2. The rule then needs
2\ :sup:`w` copies for each combination, one for each value of its wildcard
positions, and its copy count is the sum over the combinations. Copies are
taken in combination order, and within a combination copy *c* (0 to
2\ :sup:`w`-1) gives bit *t* of *c* to the *t*-th wildcard position in
ascending order of the position index *j*. The gathered value *g* of a copy
holds the image's value at the exact positions and the copy's bits at the
wildcard positions, so every key that matches the combination finds one copy
in the buckets it probes.

The partitions that can take the rule are tried in order of fewest copies, then
least occupancy (the sum of BANK_OCC of the two banks when the command starts),
then lowest index. The copies of a partition are placed one after the other as
described in `Placing a copy`_, in the pending state. When a copy cannot be
placed, all copies of the rule placed so far in this partition are cleared to
all-zero slots, and the next partition is tried. Relocations already done stay,
because they change no result.

When no partition takes all copies and the rule has more than one combination,
its port range with more prefixes (the source range on a tie, or on a tie the
destination range when the source range cannot get a checker) moves to a range
checker as above, which changes the rule's combinations and wildcards, and all
partitions are tried again in the order computed anew. When no checker can be
had for it, this retry is skipped and no status changes because of it. There is
only one such retry.

The copies of a failed partition are cleared by the *clean-up walk*, which
follows the rule's copy list from ``head`` and makes the checks of `Delete and
modify action`_ on each copy just before it clears it, with state pending in
place of valid. A copy whose only fault is an uncorrectable slot is cleared all the
same. At a copy that fails the link or mismatch check the walk stops and leaves
that copy and the rest of the list as they are. They are pending, so they never
match a key. When the walk met any error, the insert tries no further partition
and no TCAM: it releases its checkers, frees its directory entry and completes
with ECC, with the error chosen as in `Errors met by the engine`_.

After that, the rule goes to the overflow TCAM, with one entry (IPv4 and MAC)
or one even and odd entry pair (IPv6) for each combination. An IPv4 or MAC rule
takes the lowest-numbered empty entries and an IPv6 rule the lowest-numbered pairs whose
two entries are empty, in combination order. An entry is empty when its state
is 0. When the TCAM has too few, the insert completes with TABLE_FULL, and its
checkers are released.

Placing a copy
~~~~~~~~~~~~~~

A copy of partition *p* has two candidate buckets: A, bucket h0(*g*) of bank
2\ *p*, and B, bucket h1(*g*) of bank 2\ *p*\ +1. An IPv4 or MAC copy needs one
slot, and an IPv6 copy needs one slot pair (slots 0 and 1, or slots 2 and 3). A slot
is *free* when its state is 0 and it is not uncorrectable. A bucket has *room* for a
copy when it has a free slot (IPv4 and MAC) or a pair of two free slots (IPv6), and its
*load* is the number of its slots that are not free.

When A or B has room, the copy goes into the one with room and the lower load,
A on a tie, at its lowest free slot or lowest free pair.

Otherwise the engine relocates resident copies of other rules, or of the same
rule, along a path of at most four moves. A *resident* is an IPv4 slot (kind 0),
a MAC slot (kind 3) or an IPv6 pair (kind 1 in slot 0 or 2 and kind 2 in the slot after it, with
the same rule number). Its state must be pending or valid in each slot and its
no slot may be uncorrectable, or it cannot move. Each resident can move only to its
*alternate* bucket, bucket ``alt_bucket`` of the other bank of the partition,
and needs room there for its own kind. All other slots that are not free stay
where they are. A resident *makes room* for a copy in its bucket when the
bucket has room for that copy once the resident is taken out.

The search is depth first, with a look-ahead of one level, to at most four
moves. The *path* is the list of buckets that the search has entered: A and B
first, then the alternate bucket of each candidate descended into. A candidate
is never taken when its alternate bucket is on the path, so a path names each
bucket once.

1. The search starts at level 1, at A and B together. The candidates of level 1
   are the residents of A, then those of B, each in ascending slot order, that
   make room for the new copy.
2. At a level, the engine looks at the alternate bucket of every candidate, in
   order. When one of them has room for its candidate, the first such
   candidate is the last move of the path, and the search ends.
3. Otherwise, when the level is below 4, the search descends into the
   alternate bucket of each candidate in turn, in order. The bucket is added to
   the path, and the candidates of the next level are its residents in
   ascending slot order that make room for the candidate descended through. When
   that level and everything below it find no path, the bucket leaves the path
   and the search descends through the next candidate.
4. A level whose candidates are all used up fails. The copy cannot be placed
   when level 1 fails.

The search reads buckets only through idle S1 slots, and its outcome depends
only on the bucket contents, not on the timing of the reads. It looks at no
more than 680 alternate buckets for one copy (8 candidates at level 1, then at
most 4 for each bucket descended into at levels 2 to 4, so 8 + 32 + 128 + 512).

The path is then carried out from its far end. The resident of the last move
is written into its alternate bucket first. Then each bucket on the path, from
the far end back to A or B, is written once, with its own resident taken out
and the copy that moves into it put in, so each moved copy is written in its
new place before its old slot is cleared. A slot that is taken out becomes an
all-zero slot. Whenever a copy is put into a bucket, it takes the lowest free
slot, or the lowest free pair, of the bucket once the bucket's own resident is
taken out. A moved copy keeps all its bits except ``alt_bucket``, which
names the bucket it left, and its check bits, which are computed anew. A
corrected copy moves with its corrected data.

Before each move is written, the engine reads the bucket that the resident
leaves and the bucket it enters again. When the resident no longer qualifies
(its state, kind or rule number has changed, or it became uncorrectable) or its new bucket has no
room for it once that bucket's own resident on the path is taken out, which
only an upset since the search can cause, the path is abandoned at that move.
The bucket that the move would have entered is still written, with its own
resident taken out and nothing put in, so the move after it on the path is
whole: that resident is already in its new place. The taken-out slot is
cleared without a check, because its copy has been written in its new place.
The moves already written stay, because each of them is a whole relocation and
changes no result, and the copy counts as not placed (see `Partitions and
copies`_).

When a copy moves, its rule's copy list follows it. The moved copy's link word
is carried to its new address. When that word is not uncorrectable, each copy
that it names in a field whose valid bit is 1 is read as a neighbour. A
neighbour points back when its link word is not uncorrectable and it names the
old address in the other direction with that field's valid bit 1 (the previous
copy in ``next``, the next copy in ``prev``). Such a neighbour is written as
corrected with that address field set to the new address, so its valid bit
stays 1 and nothing else of it changes. A neighbour that does not point back is
not written, because it no longer belongs to the moved copy's list. The list is
followed in this way whatever the directory entry holds. The rule's first copy
is the one that the entry's ``head`` names, whatever the copies' ``prev_valid``
bits say. ``head`` is set to the new address when the moved copy's link word
and the entry are not uncorrectable, the entry is installed with at least one
copy, and its ``head`` names the old address in the banks. An uncorrectable
entry is left as it is, so its ``head`` may still name the old address, and
software that rewrites the entry must take ``head`` from the links. When the
moved copy's own link word is uncorrectable, it is copied to the new address
bit for bit, with its stored check bits, and nothing else of the list is
written, so the neighbours and ``head`` still name the old address. The move is
still made, and the rule's list then fails the checks of the next delete or
modify action of the rule, which reports it. Errors met in other rules' words
during a relocation are not reported by the insert that relocates.

Slot and TCAM contents
~~~~~~~~~~~~~~~~~~~~~~

A new slot carries the fields below. All bits not named, including the value
bits outside a mask or prefix and both reserved fields, are 0. The check bits
are computed over the slot's data bits. ``alt_bucket`` holds the index of the candidate
bucket that the copy did not take (h1 of the copy in bank 2\ *p*, h0 in bank
2\ *p*\ +1).

================================ ============================ =========================== =========================== ==============================
Field                            IPv4 (kind 0)                IPv6 first half (kind 1)    IPv6 second half (kind 2)   MAC (kind 3)
================================ ============================ =========================== =========================== ==============================
``addr``                         ``{64'b0, src, dst}``        ``src``                     ``dst``                     ``{32'b0, src, dst}``
``addr_len_a``                   source length                source length               destination length          source length
``addr_len_b``                   destination length           0                           0                           destination length
``sport``, ``sport_len``         combination's source prefix  as IPv4                     0, 0                        combination's EtherType prefix
``dport``, ``dport_len``         combination's dest. prefix   as IPv4                     0, 0                        0, 0
``proto``, ``proto_any``         rule                         rule                        0, 1                        0, 1
``range_req``                    rule's checkers              rule's checkers             0                           rule's checkers
``dscp``, ``dscp_mask``          rule                         0 with mask 0               rule                        ``{3'b0, PCP}``, ``{3'b0, PCP mask}``
``tcp_flags``, ``frag``, masks   rule                         0 with mask 0               rule                        0 with mask 0
``in_port``, ``in_port_mask``    rule                         0 with mask 0               rule                        rule
``vlan``, ``vlan_any``           rule                         0, 1                        rule                        rule
``rule``, ``action``             rule                         rule                        rule                        rule
UDF value and mask               both chunks                  chunk 0                     chunk 1                     both chunks
================================ ============================ =========================== =========================== ==============================

The UDF value and mask sit in the bits that `Slot format`_ gives for the kind,
and the fields whose bits they share are not stored otherwise for that kind, so
for kind 1 the ``dscp``, ``tcp_flags`` and ``in_port`` rows above give way to
the UDF bits, as do ``sport`` and ``dport`` for kind 2 and ``dport`` and
``tcp_flags`` for kind 3. Each field keeps every bit that the UDF does not use
(for kind 1, ``in_port[5:4]`` and ``in_port_mask`` stay 0).

A port on a checker is stored with length 0 and its ``range_req`` bit set. A
value field whose any bit is 1 is stored as 0, and a value field with a bit mask
(``dscp``, ``tcp_flags``, ``in_port``, ``frag``) is stored with its bits outside
the mask at 0.

A TCAM entry carries the same parts in value and mask form: ``lane_value`` and
``lane_mask`` hold the slot's address and the top bits given by its lengths
(for IPv4, source length on bits 63:32 and destination length on bits 31:0, for
MAC on bits 95:48 and 47:0). The UDF bits that an IPv4 or MAC slot keeps in
``addr[127:64]`` or ``addr[127:96]`` are not part of the address, so
``lane_value`` is ``{64'b0, src, dst}`` for IPv4 and ``{32'b0, src, dst}`` for
MAC, with the bits outside the prefixes at 0.
``common_value`` and ``common_mask`` hold the ports with their prefix masks, the
protocol with mask 0xFF unless any, DSCP, TCP flags, ingress port and fragment
bits with their masks, the VLAN with mask 0xFFF unless any, and in
``range_hit`` the rule's checkers as both value and mask, and ``udf_value``
and ``udf_mask`` hold the UDF value and mask with ``udf_present[c]`` 1 in both
value and mask for each chunk *c* whose mask is not 0. Each half of an IPv6
pair carries the parts of the slot half of the same kind, so the even entry
holds chunk 0 and its present bit and the odd entry chunk 1 and its present bit, and a MAC rule takes
one entry of kind 3 for each combination, at any free entry. Value bits outside
the mask are 0.

Completing an insert
~~~~~~~~~~~~~~~~~~~~

When all copies are placed, the engine walks the rule's copy list from
``head`` and checks that no slot of a copy and no link word is uncorrectable,
and checks the list's form (see `Delete and modify action`_). When one fails,
which can only happen through an upset after the copy was written, the engine
clears all copies of the rule to all-zero slots or entries by the clean-up walk
of `Partitions and copies`_, releases its checkers and frees its directory
entry, and the insert completes with ECC and the error chosen as in `Errors
met by the engine`_. The counter pair is not changed.

Otherwise the engine clears the rule's counter pair, then turns the copies
valid one at a time in list order from ``head``, and the insert completes with
DONE. The two halves of an
IPv6 rule are always written, and turned valid, in one bucket write or one TCAM
pair write. This walk follows the list again and makes a second check of each
copy before it turns it valid: its link word and the list's form, as in the
first check, and then each slot of a slot copy. When a
copy fails this second check, it is not turned valid, the walk stops there and
the copies after it stay pending. The engine then clears all copies of the
rule, valid ones included, releases the checkers and frees the directory entry,
as after the first check. This clean-up walk, the *roll-back*, accepts the
state valid as well as pending, because the copies ahead of the failing one in
the list are already valid. The insert completes with ECC, and the rule is
not installed. Hits counted by copies that were valid for a while stay in the
counter pair, as after a delete. Note that a key that met such a copy saw the
rule installed, which only an upset between the two checks can cause.

A failed check reports one error. The first check reports the error chosen
over the whole list as in `Errors met by the engine`_. The second check reports
the copy at which it stopped: LINK or MISMATCH with the copy's address, or SLOT
with the failing slot (the even slot of an IPv6 pair when both fail). The
clean-up walk or roll-back that follows can meet a second upset, and then the
insert reports as follows.

======================================================== ====================================
The walk after the failed check                          Error reported by the insert
======================================================== ====================================
Meets no error, or only SLOT errors                      The error of the failed check
Stops at a LINK or MISMATCH error                        The error at which the walk stopped
Does not start, because the entry is uncorrectable       DIRECTORY, with the rule number
======================================================== ====================================

The walk's LINK, MISMATCH or DIRECTORY error takes precedence, because the
copies that the walk leaves behind begin at its address, or at ``head`` when it
did not start. A roll-back that does not start leaves the copies ahead of the
failing one valid, so the rule stays installed with a failing directory entry.
DELETE then completes with ECC, kind DIRECTORY, and changes nothing, and the
rule can only be removed by raw writes. A SLOT error met by the walk
is never reported, even at a lower address than the check's, because the walk
clears that copy all the same.

A failed insert (NO_RANGE, TABLE_FULL or ECC) leaves the rule list as it
was. Its directory entry is free, its checkers are released and no copy of the
rule remains, with two exceptions caused by upsets. A clean-up walk that stops
at a link or mismatch error leaves pending copies behind it. An insert that
fails with kind DIRECTORY leaves its entry, its checkers and its copies as they
are (see `Errors met by the engine`_). Relocations done on the way stay, so
BANK_OCC can move between the two banks of a partition.

A checker is released by decrementing its count. When the count reaches 0, the
checker is written off, with field 0 and both bounds 0. A count never goes below
0, so releasing a checker whose count is already 0 (possible only after raw
writes) writes it off again. The checkers released are those named by the
rule's directory entry.

Delete and modify action
~~~~~~~~~~~~~~~~~~~~~~~~

DELETE and MODIFY_ACTION read the rule's directory entry. When it is
uncorrectable they complete with ECC, kind DIRECTORY, and change nothing. When it is
free they complete with RULE_NOT_FOUND. Otherwise they run in two passes over
the rule's copy list, starting at ``head``.

The check pass writes nothing. For each copy it reads the copy's bucket or TCAM
entry, and the copy's link word. The check fails at the first copy where:

* the link word of a slot copy is uncorrectable (kind LINK), or
* the copy is not a copy of the rule (kind MISMATCH). A copy of the rule carries
  the rule's number and the state valid, and has kind 0 for an IPv4 rule, or
  kind 1 at its even slot or entry and kind 2, the same rule number and state
  valid at the odd one after it for an IPv6 rule, and kind 3 for a MAC rule. These fields are compared as
  corrected, or as stored in an uncorrectable slot. An address that is odd for an
  IPv6 rule, or that is not a TCAM entry when ``head`` is in the TCAM (and the
  reverse), is a mismatch too. So is a list of the wrong form: the copy at
  ``head`` must have ``prev_valid`` 0, every later copy must have ``prev_valid``
  1 and ``prev`` equal to the address of the copy visited before it, and
  ``next_valid`` must be 1 at every copy before copy number ``copies`` and 0 at
  that copy. These link checks are made only on a link word that is not uncorrectable.

A copy that fails both checks reports MISMATCH, because a link is only
trusted once the copy it belongs to is the rule's. A directory entry whose
profile is 3, which only RAW_DIR_WRITE can leave, names no kind, so the check
pass stops at its first copy with ECC, kind MISMATCH. When the check fails, the
command completes with ECC, the kind and the address of that copy, and
changes nothing. The rule stays installed as it was.

The write pass then visits the same copies again. Delete clears every copy,
including an uncorrectable one, to an all-zero slot or slot pair (a bank
copy) or an all-zero entry or pair (a TCAM copy), then frees the directory entry
and releases the checkers. The counter pair is left as it is. Modify action
writes the new action index into every copy whose slots are not uncorrectable. A copy
with a failing slot, or an IPv6 pair with a failing half, is not written (neither
half), and the other copies are. TCAM copies have no
code and are always written. Both commands complete with ECC, kind SLOT and
the lowest failing slot address when any visited slot was uncorrectable, and with
DONE otherwise. A delete that reports a failing slot has still removed the rule.

In the write pass each bucket is read again before it is written. When a copy
no longer passes the check of the first pass, which only an upset between the
passes can cause, the command stops there with ECC and that kind and
address. The copies visited before it have been changed, and the directory entry
is left as it is.

During an insert, a delete or a modify action each copy gives either the old or
the new answer for a key. A key can find more than one copy of a rule (two
copies whose gathered values differ only in bits that a hash folds together can
share a bucket), but all copies carry the same rule number, and the lookup takes
one of them, so each result equals the linear search before or after the
command. A partition whose positions repeat a gather position wastes copies,
because copies whose bits differ at the repeated positions serve no key.

Rule directory
~~~~~~~~~~~~~~

The engine keeps one directory entry (``fa_dir_entry_t``, 39 bits) per rule
number, stored with its seven check bits, which the raw directory commands read
and write.

=================== ========== =========================================================
Field               Bits       Description
=================== ========== =========================================================
``copies``          38:32      Number of copies (an IPv6 slot pair or TCAM pair is one)
``len_range``       31:27      ``{valid, checker[3:0]}`` of the frame length range
``dport_range``     26:22      ``{valid, checker[3:0]}`` of the destination port range
``sport_range``     21:17      ``{valid, checker[3:0]}`` of the source port or EtherType range
``head``            16:3       ``{is_tcam, address[12:0]}`` of the first copy in the list
``profile``         2:1        0 IPv4, 1 IPv6, 2 MAC
``used``            0          0 free, 1 installed or being installed
=================== ========== =========================================================

A rule number is installed when ``used`` is 1. An insert sets it before it
places the first copy, together with the range fields of the checkers it has
taken, and clears it when it fails. A copy's address is its slot
address, or the even slot of an IPv6 pair, and for a TCAM copy its entry number
(the even entry of a pair) in the low 7 bits. Each placed copy is put at the
head of the list, so after an insert ``head`` is the copy placed last. When a
copy moves, the list and ``head`` follow it unless the moved copy's link word
is uncorrectable (see `Placing a copy`_). After the initialization all
entries are 0 (free, a clean codeword), and a freed entry is written 0.

The copies of a rule form a doubly linked list. Each slot address and each TCAM
entry has a link word (``fa_link_t``, 28 bits), held by the engine. A slot's
link word is stored with its seven check bits, and a TCAM entry's link word has
no code. For an IPv6 copy the link word of the even slot or entry is used.

=================== ========== =========================================================
Field               Bits       Description
=================== ========== =========================================================
``next_valid``      27         A next copy exists
``next``            26:14      Address of the next copy (toward the tail)
``prev_valid``      13         A previous copy exists
``prev``            12:0       Address of the previous copy (toward the head)
=================== ========== =========================================================

The copies of one rule are all in the banks of one partition or all in the
TCAM, so a list never mixes the two. Delete and modify action visit at most
``copies`` copies, so a list that loops or a directory entry written by
RAW_DIR_WRITE that does not match the table never makes them loop. Their check
pass finds such a list by its form and reports MISMATCH.

Reset and initialization
------------------------

``rst_ni`` is asserted asynchronously. Inside, it is synchronized to ``clk_i``
and released on the second rising edge of ``clk_i`` that samples ``rst_ni``
high. All logic is reset by the synchronized reset. While the block is in reset
``key_ready_o``, ``result_valid_o``, ``irq_o``, ``apb_pready_o`` and
``apb_pslverr_o`` are low and ``apb_prdata_o`` is 0.

These outputs are known in every cycle from the assertion of ``rst_ni`` on, even
when every flop and RAM bit of the block starts unknown. So are ``apb_prdata_o``
in the access phase of a read and ``result_o`` while ``result_valid_o`` is high.
You may leave ``key_i`` unknown while ``key_valid_i`` is low, the fields that
a valid key's profile ignores (see `Key format`_) unknown, the window bytes
from ``window_len`` on unknown, ``l4_offset`` unknown while ``l4_valid`` is 0, and
``apb_paddr_i``, ``apb_pwdata_i`` and ``apb_pstrb_i`` unknown while
``apb_psel_i`` is low. Inside the block every request that a unit acts on is
known in the fields that the unit reads for it, so no unknown value is written
to a table, counter or policer or reaches a result or a completion. A
four-state simulation of the RTL checks both from reset into traffic (see the
top-level test plan, section "Four-state run").

``apb_pready_o`` stays low while ``rst_ni`` is low and until the internal reset
is released, so no APB transfer completes against logic in reset. It goes high
on the second rising edge of ``clk_i`` that samples ``rst_ni`` high. An access
phase that begins before that edge is held with ``apb_pready_o`` low until then
and completes normally. From the release on, transfers complete with zero wait
states, and the first one sees the reset values in the register map.

After the release the initialization walk writes all tables to their empty
state: 256 all-zero buckets in each bank, 2,048 all-zero action words, 8,192
free directory entries, 8,192 all-zero slot link words, 128 all-zero TCAM
entries and their 128 all-zero link words, 8,192 zero counter pairs and 1,024 zero policers. Every word written is
a clean codeword. The range checkers, partitions, UDF chunk configurations, default and
fail-safe actions, the DSCP map and the PCP map are reset directly. The walk takes about 8,200 cycles.
STATUS.INIT_BUSY is 1 until it ends, and then IRQ_STATUS.INIT_DONE is set.
Until then ``key_ready_o`` stays low, the scrubber, the repairs and the
directory and link walk do not run, and the engine starts no command. They
start when the initialization ends, with their pointers at 0, because before
that they would read words that the initialization has not written yet. Register
accesses and command pushes work during the walk, and pushed commands wait.

A reset in mid-traffic loses all keys in flight (their results do not appear),
all queued commands and completions, the command being executed and the repairs
queued. All tables,
counters and policers are initialized again and all registers return to their
reset values, so software must program the block again from the start.

Requests that meet
------------------

The table gives the outcome wherever two requests can meet on one address or
resource.

=============================================================== ==========================================================================================================
Case                                                            Outcome
=============================================================== ==========================================================================================================
A key and an engine operation want S1 in one cycle              The key goes first. The operation waits at most 63 cycles (see `Guard slot`_).
A key and an operation on the same structure                    S1 order decides. A key ahead of the operation sees the old state, a key behind it the new one.
A command push in the same cycle as the engine's pop            Both take place. The engine takes the head at once, and only the refill of the head from the queue memory waits one cycle, which software cannot see.
A command push while the queue holds 16                         PSLVERR, the command is dropped, OVF_COUNT and CMD_OVERFLOW are set, even if the engine pops in that cycle.
A CPL_POP in the cycle a completion is posted                   The pop acts on the queue as it was at the start of the cycle. On an empty queue it gets PSLVERR and the new completion stays.
A read-and-clear in the same cycle as a hit on the rule         S1 order decides. A hit of a key that entered S1 before the operation is in the value returned, a later one counts from zero.
Two keys on one policer back to back                            The second is metered on the state left by the first, with *d* = 1.
A policer write or read while keys use the policer              S1 order decides. Keys behind a write see full buckets.
A DSCP map write while color-aware keys use the entry           S1 order decides. A key behind the write takes the new pre-color.
A PCP map write while color-aware MAC keys use the entry        S1 order decides. A key behind the write takes the new pre-color. MAC keys never read the DSCP map, and IP keys never read the PCP map.
A key of one profile over slots or entries of another kind      The kind rules decide, whatever raw writes have left there. Such a slot or entry never matches, so it gives no candidate, no error, no ECC event and no repair request. The scrubber still decodes every slot.
One range checker shared by an IP port range and a MAC range    Both rules count in the checker's reference count, which deletes release in either order. The checker compares ``sport`` for IP keys and the EtherType for MAC keys, and a rule requires it only through ``range_req`` of its own slots or entries.
A SETUP_UDF while keys of its profile flow                      S1 order decides. A key ahead of the operation is extracted with the old configuration and a key behind it with the new one, and each result is the linear search over the installed rules on the chunks as its key was extracted.
A SETUP_UDF and an insert of a rule that uses the changed chunk The engine runs one command at a time, and neither changes the other. The rule keeps its value and mask and is placed by them alone, so it is placed the same way before or after the SETUP_UDF, and every key compares it with the chunk as configured when the key passed S1.
A SETUP_UDF while a partition gathers UDF positions             Accepted. Keys behind the operation gather the new chunks and are hashed by them, and every rule stays in the buckets that its own value bits select.
A set up partition that changes only the profile                Refused with PART_NOT_EMPTY while either bank of the partition holds a slot that is not empty. When it is taken, keys behind the operation probe the partition by its new profile, and keys of the old profile no longer probe it.
An error in a lookup and in a scrub in the same cycle           Cannot share a cycle, because each S1 slot holds one item. The first reported is recorded and the second sets MORE.
A counter event in the same cycle as a lookup or walk event     Lookup first, then counter, then walk. The first is recorded when VALID is 0 and the others set MORE. The count grows by one for each.
A repair request for a word that a command is changing          The engine runs one command or one repair at a time. The repair reads the word after the command and writes it only when it is still corrected.
A repair request while the fix queue holds eight entries        The request is dropped and counted in FIX_DROPS. The next scrub pass finds the word again.
A stuck bit under a hot flow                                    The first repeat after a repair in one scrub pass records a hard error. Later requests in that pass are dropped.
Hard errors in a bucket and an action word met by one lookup    Both are recorded, the bucket first. HARD_COUNT grows by two and HARD_ADDR holds the action word.
A command while the completion queue is full                    The command waits and passes its turn, and repairs and the walk go on.
An ECC_STATUS clear in the cycle of a new event                 The clear acts first, and the event is recorded as the new first one.
An IRQ_STATUS clear in the cycle that sets the bit              The bit stays set.
CTRL.ENABLE cleared while keys flow                             ``key_ready_o`` drops within two cycles. Keys already accepted are looked up and give their results.
CTRL.SCRUB_EN cleared while scrubbing                           Scrub reads already in the pipeline finish and can still report. The scrubber's pointers stop and it resumes there.
RANGE_LIMIT written while an insert runs                        The engine takes RANGE_LIMIT when it starts a command. The running insert keeps the old value.
ARG registers written while commands are queued                 No effect on queued commands, which hold their own copies.
A raw slot write to a bucket holding live rules                 The bucket is read and written back with the other three slots unchanged. Keys ahead see the old bucket and keys behind it the new one. No other write can come between, because only the engine writes banks and it runs one command at a time.
An IPv6 rule whose second half is not yet valid                 The pair does not match and reports no error. The engine turns both halves valid in one bucket write. With raw writes, write word 2 (state) of each half last.
A copy moved during relocation                                  Both copies can be valid for a while. They carry the same rule and action, so the result does not change.
A hit on a rule being deleted                                   It is counted while any copy is valid. The pair stays readable after the delete.
Delete of a rule whose copy is being relocated                  Cannot happen. The engine runs one command at a time, and relocation belongs to an insert.
A scrub read and a bank write on the same bucket                S1 order decides.
A reset during an APB transfer                                  The transfer is abandoned. ``apb_pready_o`` is low until the internal reset is released.
=============================================================== ==========================================================================================================

Check matrices
--------------

.. include:: ecc_matrix.rst

References
----------

* "DBS: A Bit-level Heuristic Packet Classification Algorithm for High Speed
  Network", section 3.2 (Preparation phase). Mask vector of effective bits and
  sequential forward selection.
* "Improving Packet Classification by Projected Tuple Pruning", section 3.
  Grouping of rules by field-length combination.
* RFC 2698, "A Two Rate Three Color Marker".
