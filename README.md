# Futtsu-ACL

Futtsu-ACL is an algorithmic ACL classification engine for a 48-port 2.5G access
switch with four 25G uplinks. It classifies one parsed IPv4, IPv6 or Ethernet
(MAC) header per clock cycle at 575 MHz on ASAP7 and replaces a large TCAM with SRAM: eight
hashed rule banks of 256 buckets by four slots, a 128-entry overflow TCAM in
flops, and a 2,048-word action table. The lowest matching rule number wins, so a
result equals a linear search over the installed rules wherever they are placed.
Every table write travels down the lookup pipeline and lands at the stage where
lookups read that table, so each result sees the tables either before or after
any command. Every table and counter word carries a SECDED code. A single
flipped bit is corrected on every read and repaired in place, and two flipped
bits give the fail-safe action with the error flag. Rules can also match two
16-bit user-defined fields (UDFs) that the block takes from the first 64 bytes
of the packet behind the L3 header, such as a VXLAN network identifier or a GRE
key.

This release has every feature of the specification, with SECDED codes,
scrubbing and repair on every table, counter, directory and link word, a
third key profile for rules on Ethernet headers, and user-defined fields taken
from packet bytes. Every unit is laid out with
all nets routed, no router DRC violation and no negative slack at either
corner, and every routed netlist is proved equal to its RTL. No test is a known
failure and no data-corruption case or hang is known. What is not yet checked
or built, and the targets that are missed, are listed under Known issues.

The block is written in SystemVerilog (`rtl/`) with a C++ reference model, rule
generator and Verilator harness (`dv/`). The behaviour at the ports and
registers is specified in `doc/interface.rst`, and the microarchitecture is
described in `doc/design.rst`. The C register header is `include/fa_acl_regs.h`.

## Block diagram

```
                 APB4 --> fa_host_if ---- registers, command queue, completion queue,
                              |            ECC status, scrubber, irq_o
                              v
                        fa_update_engine
                          fa_op_port        turns of commands, fixes and walk steps, operation
                                            port with four slot encoders, occupancy
                          fa_fix_queue      fix queue, duplicate filter, hard-error table
                          fa_fix_seq        re-reads and writes back corrected buckets and actions
                          fa_cmd_exec       fa_table_cmd (table and raw commands), fa_meter_cmd
                          fa_rule_seq       delete and modify action (check and write passes)
                          fa_insert_seq     insert steps, clean-up and roll-back (fa_copy_walk)
                          fa_range_planner  prefix counts, range checkers and their counts
                          fa_copy_gen       partition ranking, copies, slot and TCAM contents
                          fa_slot_placer    bucket choice, depth-first relocation search,
                                            path execution (fa_place_move)
                          fa_rule_dir       rule directory and copy links with ECC (SRAM),
                                            directory and link walk
                              | operations               ^ fix posts
                              v                          |
 key_i --> fa_slot_arbiter --> S1  fa_key_builder, fa_range_check (16 checkers),
           (credits, guard)        fa_udf_extract (two 16-bit chunks from the window)
                               S2  fa_partition_index (gather 16 bits, hash h0/h1)
                               S3  fa_rule_bank x8 (256 x 1,280 SRAM)   fa_tcam (128 entries)
                                   fa_secded_dec x32 (slot decode)
                               S4-S5 fa_slot_compare x32               TCAM minimum tree
                               S6-S7 fa_merge (lowest rule number, lowest failing slots)
                               S7-S8 fa_action_table (2,048 x 38 SRAM, decoder), default,
                                     fail-safe, events and fix posts
                               S9-S20 fa_policer (1,024 RFC 2698 meters)
                                      fa_counter (8,192 packet and byte pairs, two codewords
                                      each), off the result path
                               fa_result_fifo (25 entries) --> result_o, 21 cycles after the key
```

## Features

- One key per clock at a fixed latency of 21 cycles, with result backpressure
  that stalls the key port without loss or reordering.
- IPv4, IPv6 and MAC key profiles. An IPv6 rule takes two adjacent slots of one
  bucket or an even/odd TCAM entry pair.
- MAC rules for L2 ACLs: source and destination MAC prefixes of up to 48 bits
  (exact hosts or OUIs), an EtherType range, PCP by mask, VLAN, ingress port and
  frame length range. A MAC key is laid onto the same key lanes as an IP key, so
  MAC rules share the banks, partitions, range checkers, relocation and the
  overflow TCAM with IP rules, take one slot each, and never match an IP key.
- User-defined fields. The key port carries a 64-byte window of the packet from
  the first byte of the L3 header (after the EtherType for a MAC key), the
  number of bytes in it that hold frame data, and the offset of the L4 header.
  Each profile has two 16-bit chunks, each enabled with an anchor (L3 start or
  L4 header) and a byte offset by SETUP_UDF at any time. A chunk that lies past
  the frame data, or behind an L4 header that the key does not have, is absent.
  A rule names a 32-bit value and bit mask over the two chunks, and a chunk
  that the mask names must be present. The chunks and their present bits are 34
  more gather positions, so partitions can hash on them, and UDF rules are
  replicated, relocated and spilled like any other. The value and mask sit in
  slot bits that each kind leaves unused, inside the slot code, so a UDF rule
  still takes one slot (two for IPv6, one chunk in each half) and the bank
  macros are unchanged.
- A reserved profile 3. Such a key matches nothing, takes the IPv4 fail-safe
  action with the error flag, is never counted or metered, and is counted in
  RSVD_COUNT with an interrupt event of its own.
- Compact slot masks: prefix lengths for addresses and ports, exact-or-any for
  protocol and VLAN, bit masks for DSCP, TCP flags, ingress port and fragment
  bits, and 16 programmable port or frame-length range checkers.
- Four partitions, each gathering 16 key bits by its own mask vector and hashing
  them into two banks.
- A default and a fail-safe action for each of the three profiles.
- A Hsiao SECDED code on every slot, action, counter, directory and copy link
  word. All 32 slots of a key are decoded in a stage of their own, so a single
  flipped bit in any field never changes a result or sets the error flag. An
  uncorrectable word in a matching slot or the winner's action takes the
  fail-safe action with the error flag, and is never relocated or rewritten by
  the engine. Corrected and uncorrectable events are counted apart, each with
  the address and source of the first, a sticky MORE bit and its own interrupt.
- Scrubbing and repair. The scrubber reads one bucket in all eight banks, one
  action word and one counter pair in each idle slot. Corrected bank and action
  words that lookups or scrub reads find are posted to an eight-entry fix queue,
  and the update engine reads each one again and writes it back re-encoded,
  between commands. Counter pairs are corrected in their own read-modify-write
  stream, and a directory and link walk repairs the engine's own RAMs. The
  engine's turns rotate among commands, fixes and walk steps, so none of them
  starves another.
- Hard-error detection. An address repaired in the current scrub pass that
  fails again is recorded once as a hard error, with its own count, address and
  interrupt, and is not repaired again until the pass ends, so a stuck bit on
  a hot rule cannot hold the engine.
- Delete and modify action check every copy of a rule against the directory
  before they write, so an upset in a link never makes them write another
  rule's copy. A relocation points a moved copy's neighbours at its new slot
  only where their links still name the old one, so a stale link left by an
  upset never reaches another rule's list.
- 8,192 saturating 64-bit packet and byte counter pairs, updated by every hit
  in pipeline order with read-and-clear in the same stream, so no hit is lost or
  counted twice.
- 1,024 two-rate three-color policers (RFC 2698, color-blind and color-aware
  with a DSCP-to-color map for IP keys and a PCP-to-color map for MAC keys)
  that refill lazily from a 64-bit timestamp.
- APB4 host port with zero wait states, a 16-deep command queue and a 16-deep
  completion queue, a scrubber and one level interrupt.
- Rule placement in hardware: INSERT expands each port range into its minimal
  prefix set, moves ranges to shared, reference-counted range checkers by the
  RANGE_LIMIT rule, replicates a rule wildcarded on at most two of a
  partition's gathered bits, places each copy in the less loaded of its two
  buckets with a depth-first relocation search of at most four moves, and spills
  to the overflow TCAM. DELETE and MODIFY_ACTION visit a rule's copies through the
  rule directory. Keys run at full rate throughout, and every result equals the
  linear search over the rule list before or after the command.
- All host commands of the specification: insert, delete, modify action, set up
  partition, write and read action, write default and fail-safe action, read
  counter, read-and-clear counter, read and write policer, write DSCP-to-color
  map, set up UDF chunk, and raw read and write of slot words, TCAM words, range checkers,
  directory entries, copy link words and counter pairs. The writes of slot
  words, action words, directory entries, link words and counter pairs take an
  encoded mode, in which the block computes the check bits, and a raw mode, in
  which data and check bits are stored exactly as given, so one or two flipped
  bits can be planted anywhere. Their reads return the stored bits with the
  outcome of the decode.

## Using the block

After reset, wait for STATUS.INIT_BUSY to clear and set CTRL.ENABLE. Scrubbing
and the directory and link walk are off after reset. Set CTRL.SCRUB_EN and
CTRL.WALK_EN to have the block find and repair single-bit errors in the
background, and enable IRQ_STATUS.UNCORRECTABLE, CORRECTED and HARD_ERROR in
IRQ_ENABLE to be told of them. Each class of event is recorded in ECC_STATUS,
UNC_ADDR and COR_ADDR until you clear it by writing 1 to its VALID bit, and the
counts saturate. A hard error names a bucket or action word whose repair did
not hold within one scrub pass, which points at a stuck cell. To plant errors
for a test, use the raw mode of the raw write commands.

To classify Ethernet headers, give one or more partitions profile 2 with
SETUP_PARTITION (ARG0 bit 10) and gather positions that name MAC fields (the
destination MAC at positions 0 to 47, the source at 48 to 95, the EtherType at
256 to 271, the PCP at 296 to 298), then insert MAC rules with INSERT ARG0 bit
30 set. Write the MAC default and fail-safe actions with WRITE_DEFAULT ARG0 bit
2, and the PCP-to-color map with WRITE_DSCP_COLOR ARG0 bit 16. Every IPv4 and
IPv6 encoding keeps its meaning, so software that knows only those profiles
runs unchanged.

To match packet bytes that the parser does not decode, give each chunk you need
an anchor and an offset with SETUP_UDF, and read the setting back from UDF_CFG.
Then insert rules with INSERT ARG0 bit 29 set, the UDF value in ARG15 and its
mask in ARG16 (chunk 1 in bits 31:16, chunk 0 in bits 15:0). With bit 29 clear
the rule has no UDF, whatever ARG15 and ARG16 hold, so software that writes only
ARG0 to ARG14 installs no stale UDF. A partition can gather the chunks at
positions 346 to 377 and their present bits at 378 and 379. A change of a chunk
is taken by every key behind it, and installed rules keep their values, so you
should set the chunks up before you insert rules on them.

## Measured results

Every figure below was measured on this release's RTL. The tests, coverage,
proofs and mutants are those of the CI run below. `make synth`, `make gate`
and the layout and equivalence of all 19 units ran on the final RTL and
constraints (see Layout results). The rows of `t_throughput` and `t_latency`
come from runs of those tests alone on the final RTL. In the RTL, the MAC and
mixed sets were filled before the user-defined fields were added and the UDF
set after, and the firewall and IP-chain sets were not filled again.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Keys per cycle at full load, no commands | 1 | 1.0000 over 100,000 keys (58,879 IPv4, 7,788 IPv6 and 33,333 MAC) | `make test` (t_throughput, run alone after `make -C dv build`) |
| Keys per cycle at full load with rule updates | only guard slots lost, at most 1 in 64 | 1,218 of 101,218 offered cycles lost (1 in 83.1), every one a guard slot and no two closer than 74 cycles, on a table loaded to 70% by INSERT with every third rule a MAC rule and every fifth rule a UDF rule (4,445 rules, 1,481 of them MAC rules in the banks of a MAC partition, 50 TCAM entries), with 218 commands (relocating inserts, deletes, modify actions and read-and-clears, among them 21 MAC inserts, 23 MAC deletes and 14 MAC modify actions, and 17 inserts, 15 deletes and 10 modify actions of UDF rules), a third of the keys MAC keys and every key with a random window | `make test` (t_throughput, run alone after `make -C dv build`) |
| Key wait cycles at 57% load with rule updates | 0 | 0 over 100,000 arrivals of all three profiles with 1,451 commands (139 MAC inserts, 154 MAC deletes and 88 MAC modify actions, and 95 inserts, 95 deletes and 64 modify actions of UDF rules among them) | `make test` (t_throughput, run alone after `make -C dv build`) |
| Latency | fixed, at most 24 | 21 for every one of 456,625 results (12,000 of `t_latency` and 444,625 of `t_throughput`) | `make test` (t_latency, t_throughput, each run alone after `make -C dv build`) |
| Results and credits at the new latency | 21 cycles, 25 credits | all 2,800 results at 21 cycles, and exactly 25 keys outstanding with `result_ready_i` low | `make test` (t_ecc_latency) |
| Insert time on a table at 70% (no target) | none | mean 240.6 and worst 697 cycles at 57% load, mean 765.3 and worst 2,002 cycles at full load, over 100 inserts each | `make test` (t_throughput, run alone after `make -C dv build`) |
| Fill before the first refused insert, ACL sets | 75% of 8,192 slots | 88.5%, 84.7% and 77.1% for seeds 1, 2 and 3, equal in the model and the RTL | `make test` (t_fill_acl_1 to t_fill_acl_3) |
| Fill, firewall, IP-chain, MAC, mixed and UDF sets (no target) | none | 34.5% (firewall seed 1), 90.4% (IP-chain seed 1), 26.9% (MAC seed 1), 34.6% (mixed IPv4, IPv6 and MAC seed 1), 54.4% (UDF seed 1), equal in the model and the RTL. The MAC and mixed sets were measured again with the planner's group for rules without an address and did not change, see Known issues | `make -C dv fill` |
| Standard-cell area without macros | at most 4 x TCAM area | 84,372.8 um2, 1.91 x the TCAM's 44,065.9 um2. The macros are 40 `fakeram7_256x256` (rule banks), 13 `fakeram7_2048x39`, 2 `fakeram7_64x256` (command queue) and 232 `fakeregfile_128x64`, and the command queue's ARG15 and ARG16 words are flops | `make synth` |
| Setup slack at the slow corner, synthesis | no negative slack | +55.0 ps with an ideal clock before repair, in the counter (`c2_same1_q` to `c3_lo_bytes_q`), and +57 ps by the layout estimate, also in the counter (`c1_req_q` to `c2_status_q`). Through the UDF logic, with an ideal clock: +76.6 ps into the TCAM entries (`s3_op_q` to `high_q`) and +106.5 ps in the TCAM compare (`s3_lkey_q` to `hit_q`), +362.2 ps into the command queue's argument flops (`apb_penable_i` to `mem_q`), +101.2 ps in the chunk positions (`key_i` to `present_q`), +788.2 ps from the chunk positions and +409.7 ps from the S1 key registers into `s2_lkey_q`, and +320.1 ps in the S4 slot compare (`s4_slot_q` to `addr_ok_q`, +398.0 ps to `udf_ok_q`). The relocation search has +265.4 ps at worst | `make synth` |
| Slack of the slot decode stage (bank macro output through the 302-bit decoder to the S4 registers) | no negative slack | +179.2 ps with an ideal clock, from a rule bank macro's clock through the decoder to the S4 outcome registers (`s4_status_q`), and +66.3 ps by the layout estimate | `make synth` |
| Line and branch coverage | 90% | 98.0% of lines (5,415 of 5,528) and 98.5% of branches (1,485 of 1,508) of `rtl/`, without the macro models | `make coverage` (in `bash .ci/run`) |
| Cover points hit | every `FA_COVER` point | all 189 in the same run | `make coverage` (in `bash .ci/run`) |
| Formal proofs | every default job proved | all 69 default jobs proved or covered on this release's RTL (74 jobs with the simulator runs, 159 s with three at a time): key flow by k-induction without bound (21 cycles, 25 credits), counter bounded at 12 cycles (with raw-mode writes, scrubs and the rule that an error is recorded once under forwarding), search by PDR without bound (with the two facts of a found path that the move proof assumes: each move goes to the alternate bucket that its slot names, and a pair move names its even slot), the move unit by k-induction of depth 12 without bound for every path of up to four moves (make before break with IPv6 pairs moved whole, a live copy of every resident in every cycle, untouched slots kept and uncorrectable ones written as stored, each bucket of a path written once from a fresh read, done with the last write within the design guide's operation count), placer bounded at 12 cycles, each of the six SECDED codes (every clean word passes, every single-bit error is corrected and every double-bit error is flagged, by a proof of depth 2 per syndrome row and one per code), and covers that reach paths of none to four moves and every code's outcomes. The properties also pass in the simulator (5 runs). The unbounded counter proof and the longer placer runs are outside CI (`FORMAL_FULL=1`), see Known issues | `make formal` |
| Command completion within its bound, at full key load | every command | bounds of the design guide (insert 24,984,338 cycles, delete and modify action 71,244, every other opcode 5,780, which include one fix and one walk step ahead of the command) are checked by an assertion in every simulation. The worst commands that the model builds took 118,951 cycles (an insert with two exhausted searches, a retry and a TCAM spill), 38,011 (a delete of 127 copies) and 147 (RAW_SLOT_WRITE), and at full key load with a stuck bit the slowest of 857 commands took 210 cycles | `make test` (t_cmd_bound_insert, t_cmd_bound_walks, t_cmd_bound_other, t_ecc_stuck_bit) |
| Single-bit errors | the linear-search result with the error flag clear, the command completing as if clean | every field of a slot and its check bits, each half of an IPv6 pair, action words, counter pairs, directory entries and link words, met by keys, commands and the upset sweeps below, each with its corrected event | `make test` (t_ecc_*, every `_corrected` test) |
| Upsets swept over the update engine's steps, keys at full rate | every outcome equals the model's | two-bit upsets (uncorrectable): the write pass of a delete or modify action stopped between its passes in 4 to 5 of 9 runs per test, a relocation path was abandoned at its first move in 3 of 17 runs (bucket turned full) and 2 of 9 (resident turned uncorrectable), and a roll-back that met a second upset reported MISMATCH at the copy where it stopped. The three link words and the directory entry that a move reads were upset 8 times each before the move read them. A directory entry upset reached the start of every walk over a copy list (delete and modify action 4 times at the check pass and 5 at the write pass, an insert's first check 5 times and its walk to valid 8), and each walk that found the entry failing did not start. Ten upsets landed between an insert's last read of its entry and the write of its retry, which overwrote each. The same sweeps with one-bit upsets completed every command as if clean. A seeded sweep of 68 inserts with keys at full rate, each after an uncorrectable link word or directory entry was planted (most directory pairs on the `used` or head `is_tcam` bit), made 53 moves on seed 619, 2 of them past a stale neighbour, 8 through an uncorrectable entry and 17 with the moved copy's own link uncorrectable. All 725 commands equalled the model, and every rule whose words were never upset was modified and deleted with DONE | `make test` (t_upset_*, t_dir_upset_*, t_move_link_sweep) |
| Repair | every planted single error clean after one scrub pass, uncorrectable words kept as stored | banks, action words and counter pairs repaired by one pass with no keys, directory and link words by the walk; a stuck bit under full key load gave one hard error per pass while commands stayed in their bound and 20,000 keys took 20,000 cycles; a full fix queue dropped 3 of 12 requests, counted in FIX_DROPS, which the next pass repaired; repair and the walk went on with the completion queue full | `make test` (t_ecc_scrub_repair, t_ecc_dir_links, t_ecc_stuck_bit, t_ecc_fix_full, t_ecc_cpl_full) |
| Reset from random RAM contents | the empty table, nothing written back by repair | word 2 (state, kind, rule number, action index and check bits) of every slot, every action word, and every fourth directory entry, link word and counter word read back as in the empty model, the occupancy counts were 0 and none of 2,000 keys matched, after a reset from random macro contents with scrubbing and the walk enabled and after a reset in mid-traffic with repairs queued | `make test` (t_ecc_init_random, t_ecc_reset_traffic) |
| Mutants | every row killed, proved equivalent or waived (at most two) | 89 rows (four draws: the second over the lines of the ECC change, the third, M096 to M107, over the lines of the MAC-key profile, and the fourth, M108 to M119, over the lines of the user-defined fields; M014 was taken out because its line is gone, and M097 and M117 because they do not build), and M120, chosen rather than drawn, which lets SETUP_PARTITION take gather positions 380 and 381 and is killed by `t_part_positions`: 85 killed, 2 proved equivalent (M093, M116), 2 waived (M012, M015). The seven policer rows are killed by the policer's own testbench and the others by their top-level test. M099, M100, M107 and M111 survived the test drawn for their file and name the test that kills them (`t_place_v6_moves`, `t_mac_pcp_color`, `t_apb`, `t_ecc_action`) | `make mutants` (in `bash .ci/run`) |
| Synthesized netlist passes a top-level test | pass | `t_smoke` (seed 101, 9,212 cycles) passes on the full-size netlist of the final RTL (commit 96eccca) with the ASAP7 cell models | `make gate` |
| Four-state runs of the RTL from unknown state into traffic | every control output known after reset, no assertion fails | `tb_four_state`: all control outputs known in every one of 13,835 cycles from the assertion of `rst_ni`, with keys of the IPv4, IPv6, MAC and reserved profiles whose unused fields and window bytes past `window_len` are unknown, 54 commands (among them reads of seven TCAM link words, known and 0 after the initialization) and 16 results as the specification gives them and no assertion failed, in about 2 s on one thread. `tb_four_state_engine`: all control outputs known in every one of 84,441 cycles, with 365 commands and 4,133 results as the specification gives them (a relocation four moves deep and an IPv6 pair move under keys at full rate, a TCAM spill and a full TCAM, range checkers in use, shared and exhausted, 400 keys under result backpressure, errors met by commands, single and double errors repaired or reported by lookups, the scrubber and the walk, a hard error, and a reset in mid-traffic), and no assertion failed, in about 11 s on one thread. `tb_four_state_udf`: all control outputs known in every one of 14,174 cycles, with 53 commands and 462 results as the specification gives them (chunks of every profile on both anchors at offsets 0 to 63, one disabled, UDF rules of IPv4, IPv6 and MAC in the banks, one partition gathering UDF and present bits, and in the TCAM, raw slot and TCAM words read back, keys whose chunks match, differ or are absent with windows of 0 to 127 bytes, and two SETUP_UDF commands under keys at full rate), and no assertion failed, in about 3 s on one thread | `make test` (four-state, four-state-engine, four-state-udf) |
| Control outputs of the netlist after a reset from unknown state | all known | all known in every cycle from the assertion of `rst_ni`, with STATUS read back and `key_ready_o` high after CTRL.ENABLE, over 8,298 cycles of the same netlist | `make gate` |
| Layout of every unit: all nets routed, no router DRC violation, no negative setup, hold, recovery or removal slack at WC and BC | pass for every unit | all 19 units pass on the final RTL and constraints at their first run, with hold slack of +8.3 ps or more at every unit, see Layout results | `make pnr-UNIT` |
| Routed netlist equal to the RTL | every unit | equal for all 19 units on the final RTL, in 1 to 46 s each | `make equiv-UNIT` |

## Using the repository

You need Verilator, slang, GNU make, g++ and Python 3, SymbiYosys and Yosys
for the formal proofs, and for synthesis and the second simulator the tools
listed in `tools/README.rst`, which also says which tool runs each step.

| Command | What it does |
|---|---|
| `make test` | the test command: builds the testbench with coverage counters and for the second simulator, runs the model self-test, the counter and policer testbenches at the chip's size and at every reduced size of the layouts, the three four-state runs of the RTL, every top-level test (the three ACL fill tests among them), and on the second simulator the tests of `SIM_CI_TESTS` (see below), up to `JOBS` at a time with the longest first, and prints `N passed, M failed`. A test of `KNOWN_FAILURES` is reported as a known failure and not counted |
| `make coverage` | merges the coverage data of the last `make test` and fails below 90% of lines or branches, on a cover point not hit or on a test of the test plan that did not pass (exclusions with reasons in `dv/coverage/exclusions.tsv`), report in `build/harness/coverage.txt` |
| `make sim` | every top-level test on the second simulator |
| `make gate` | synthesizes the design if the netlist is missing or older than the RTL, runs `t_smoke` on the netlist with the ASAP7 cell models and the macro models, and resets the netlist from unknown state in four states, failing on any unknown control output |
| `make lint` | regenerates the ECC check matrices into `build/gen` and compares them with the committed tables (`make gen-check`), then Verilator `-Wall` and slang on the shipped file lists |
| `make elab` | the synthesis tool's elaboration check for latches, loops, undriven and multiply driven nets |
| `make formal` | the key flow, counter, relocation and SECDED code proofs at small sizes, and the same properties in the simulator, `FORMAL_PARALLEL` at a time with the longest first |
| `make mutants` | runs every row of `dv/mutants/mutants.tsv` against its test, a top-level test or the counter or policer testbench, on a copy of the design that recompiles only the changed module, `MUTANT_JOBS` rows at a time (by default all cores but the three that the proofs take in CI); a survivor fails the step unless it is waived with a reason (at most two, `waived.tsv`) or proved equivalent (`equivalent.tsv`) |
| `make synth` | full-size synthesis at the slow corner, report in `build/synth/` |
| `make pnr` | layout of each unit at the WC and BC corners, some at reduced sizes, outside CI (see Layout) |
| `make equiv` | equivalence of each routed unit with its RTL, after `make pnr`, outside CI |
| `make -C dv fill` | the model's fill tool on the three ACL sets and one firewall, one IP-chain, one MAC, one mixed and one UDF set, and the fill tests of the firewall, IP-chain, MAC, mixed and UDF sets (minutes per set) |
| `bash .ci/run` | what CI runs: lint, test, elab, coverage, formal and mutants |

One test runs alone as `build/harness/fa_tb --test t_random --seed 116`.

### Continuous integration

`bash .ci/run` installs what is missing, runs lint and elab beside the test
step, then coverage, and then the proofs on three cores beside the mutants on
the others. It prints each step's time as it ends and a table of all step times
with the total at the end. The run below was measured on a clean clone with an
empty HOME, on a machine of eight cores, with `env HOME=$(mktemp -d) bash
.ci/run`, on the RTL of this release, with no other job on the machine. It
installed ccache, which the machine lacked. The test step printed `256 passed,
0 failed`, and the run ended with `ci: 261 passed, 0 failed`.

| Step | Time | Runs beside |
|---|---|---|
| install and tool check | 3 s | |
| test | 636 s (10m36s) | lint (15 s), elab (1 s) |
| coverage | 4 s | |
| mutants | 534 s (8m54s) | formal (159 s, 74 jobs) |
| total | 1,177 s (19m37s) | |

The test step builds the two harnesses and then starts the longest runs first,
so the three ACL fill tests run beside all the others. In
`make test` the second simulator runs the tests of `SIM_CI_TESTS` in
`dv/Makefile`. These are the reset tests, a set of the others that together
reached every line, branch and cover point that the Verilator tests reached on
the RTL before the user-defined fields, apart from seven points that only the
six slowest tests (`SIM_SLOW_TESTS`) reach, and the five shorter UDF tests
(`SIM_UDF_TESTS`, see Known issues). `dv/coverage/sim_ci_set.py` computes the
set from the coverage data of a run and the second simulator's times. `make
sim` runs every test on the second simulator.

The mutant step builds the unchanged design once. Each row is applied to a copy
of `rtl/` and built with one set of C++ files per module, so only the files of
the changed module are compiled again and the rest are taken from the build of
the unchanged design. A row whose test is the counter or policer testbench
builds only that testbench. A build error or a time-out fails the step and is
never counted as a kill.

## Layout

The whole block is synthesized at full size by `make synth`. It is past 40,000
cells, so it is laid out unit by unit, and a unit past 40,000 cells after
synthesis is laid out with smaller arrays. Each unit goes from synthesis to a
routed layout through the stock OpenROAD-flow-scripts on the ASAP7 platform,
with one config (`syn/pnr/config.mk`, which reads a unit's own settings from
`syn/pnr/units/`) and the synthesis constraints (`syn/fa_acl.sdc`), at 575 MHz.
The reduced sizes are module parameters whose defaults are the chip's sizes,
set per unit in `syn/pnr/sizes.mk`. Synthesis for layout and the equivalence
reference both take them from there.

Every port has its own minimum and maximum delay, counted from the arrival of
the clock at one register clock pin of the unit, as a neighbour on the same
clock tree would launch or capture the data. Before the clock tree the
reference is the ideal clock. After it, each corner times the ports against its
own tree, so no input needs hold padding as long as the tree. The report
`6_ports.rpt` of a unit shows the worst input hold path and output setup path
of each corner with the clock path of the reference pin.

Every input, the reset included, has a maximum delay of 520 ps and a minimum
delay of 25 ps. Every output has a maximum delay of 520 ps and a minimum delay
of -15 ps. The clock carries 40 ps of setup and 10 ps of hold uncertainty. An
output that meets hold therefore changes no earlier than 25 ps after the clock
(10 ps less -15 ps), which is exactly the minimum input delay that a receiving
unit assumes. Where both reference pins see the same clock arrival, the hold
slack of a path between two units is the driver's output hold slack plus the
receiver's input hold slack plus the delay of the wire between them, so it is
met wherever both units meet hold at their ports. Hold is repaired with 10 ps
in hand (`HOLD_SLACK_MARGIN`), because detailed routing comes after the last
repair, and with 20 ps in `fa_rule_seq` and `fa_cmd_exec`.

Before placement only data pins are timed, because the reset nets are not yet
buffered. From placement on, the reset input of every unit, which comes from
the synchronizer and is released on the clock edge, is timed for recovery and
removal at WC and BC. Only the asynchronous `rst_ni` of the chip into the
synchronizer stays a false path.

| Unit | Size laid out | What it contains, and why the size keeps the full size's paths |
|---|---|---|
| `fa_lookup_front` | `Banks=2` (full size 8) | Slot arbiter, range checkers, key builder, partition index, rule banks, slot decoders, slot compares and every stage register from S1 to S5. One partition with two banks, 8 of the 32 slot decoders and 8 of the 32 slot compares is built. The gather, hash, bank access, decode and compare of one partition are those of every partition. The fan-out of the S2 to S4 key registers, the operation and the write data shrink to a quarter, and the die to 10 macros of 40, so the full-size wiring of those nets is timed only by `make synth`. |
| `fa_lookup_back` | `TcamEntries=4 CounterPairs=1024 NumMeters=128` | The stage registers, the delay line, the counter and policer request decode, the result FIFO push and the paths between the units. Each unit's own paths are covered by its own layout below. The merge keeps its full candidate ports. |
| `fa_tcam` | `NumEntries=16` (full size 128) | Each entry's compare, write decode and state register, and the tree of each group of four, are the same at every size. The last tree keeps its form over four groups instead of eight. The fan-out of the key and write data is 16 loads instead of 128. |
| `fa_merge`, `fa_action_table`, `fa_result_fifo` | full size | |
| `fa_counter` | `NumPairs=2048` (full size 8,192) | It is under 40,000 cells at full size, but its 192 macros would need a die about four times as large. The eight banks have two macro rows of three columns, which keeps the bank select, a row select, the forwarding compares and both 32-bit adder stages. The full size's row select is 8:1 instead of 2:1. |
| `fa_policer` | full size | |
| `fa_op_port`, `fa_cmd_exec`, `fa_rule_seq`, `fa_rule_dir`, `fa_range_planner`, `fa_copy_gen`, `fa_slot_placer`, `fa_fix_queue`, `fa_fix_seq` | full size | The update engine, whose own module only connects these units. The engine has no array that a parameter would reduce apart from the directory macros. Each die is sized for the unit's port bits, so the dies are far larger than the logic needs. |
| `fa_host_if` | full size | Registers, command and completion queues and the scrubber. |
| `fa_rst_sync` | full size | The only logic of `fa_acl_top` apart from one gate and the wiring between the units. |

`make pnr` runs the units one after another. `make pnr-UNIT` runs one, and
`make -j2 pnr-A pnr-B` runs two at once. A unit passes when every net is
routed, the router reports no DRC violation, every port has both delays, no
setup, hold, recovery or removal slack is negative at WC or BC, and recovery and
removal are reported at both corners wherever the reset is timed.
`syn/pnr/check_layout.py` reads this from the flow's reports and fails on a
report or a line that is missing or that it cannot read. Everything of a unit
is in `build/pnr/UNIT/`, and the table of all units in `build/pnr/summary.txt`.
`make equiv-UNIT` proves the routed netlist of a unit (`6_final.v`) equal to
its RTL at the same size, with the memory macros compared at their pins, and
`make equiv` does it for every unit. The step fails unless the equivalence
checker finds the two equal, and an unfinished proof is a failure.
`tools/README.rst` gives the options of both steps.

### Layout results

Measured by `make pnr-UNIT PNR_CORES=2` and `make equiv-UNIT PNR_CORES=2`, up
to three layouts and two equivalence checks at a time. All 19 units ran on the
same RTL and constraints. `fa_lookup_front`, `fa_lookup_back`, `fa_tcam`,
`fa_counter`, `fa_policer`, `fa_cmd_exec`, `fa_rule_seq` and `fa_slot_placer`
were laid out on commit 9cffea1 and the other eleven on 96eccca, whose RTL
differs from 9cffea1 only in `rtl/fa_rule_dir.sv`, and of the units laid out
only `fa_rule_dir` contains that module. Every unit passed at its first run.
Other jobs shared the machine, so the flow times are upper figures. Cells are
the standard cells of the layout, with port buffers, taps, tie cells and hold
cells and without fillers. Slacks are in ps, and flow time is the sum of the
flow's own steps in seconds. The hold columns are the worst of hold and removal.

| Unit | Size | Cells | Macros | Cell area um2 | Die um2 | WC setup | WC hold | BC setup | BC hold | WC recovery / removal | BC recovery / removal | DRC | Unrouted | Equivalence | Flow s | Result |
|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|
| fa_lookup_front | `Banks=2` | 67,661 | 10 | 7,561 | 69,516 | +342.8 | +34.1 | +516.9 | +10.0 | +474.1 / +51.5 | +784.5 / +29.3 | 0 | 0 | equal | 326 | pass |
| fa_lookup_back | `TcamEntries=4 CounterPairs=1024 NumMeters=128` | 63,806 | 30 | 8,065 | 63,859 | +241.8 | +16.8 | +582.5 | +9.8 | +432.0 / +114.2 | +821.1 / +61.7 | 0 | 0 | equal | 379 | pass |
| fa_tcam | `NumEntries=16` | 43,382 | 0 | 5,944 | 11,815 | +414.0 | +32.3 | +790.8 | +18.6 | +984.0 / +32.3 | +1,077.1 / +18.6 | 0 | 0 | equal | 185 | pass |
| fa_merge | full | 5,180 | 0 | 553 | 1,173 | +113.4 | +18.7 | +393.6 | +15.5 | +1,020.5 / +31.4 | +1,094.8 / +24.9 | 0 | 0 | equal | 29 | pass |
| fa_action_table | full | 5,290 | 1 | 372 | 19,266 | +348.5 | +16.4 | +667.5 | +12.0 | +1,046.4 / +58.6 | +1,115.5 / +35.6 | 0 | 0 | equal | 20 | pass |
| fa_result_fifo | full | 3,836 | 0 | 525 | 1,259 | +551.3 | +35.3 | +882.1 | +25.0 | +1,106.2 / +35.3 | +1,144.2 / +25.0 | 0 | 0 | equal | 18 | pass |
| fa_counter | `NumPairs=2048` | 23,484 | 48 | 2,355 | 52,405 | +195.1 | +22.3 | +708.3 | +14.7 | +458.3 / +79.7 | +823.9 / +49.1 | 0 | 0 | equal | 226 | pass |
| fa_policer | full | 21,903 | 40 | 2,948 | 28,841 | +296.7 | +21.5 | +748.3 | +10.5 | +801.7 / +48.2 | +988.1 / +28.1 | 0 | 0 | equal | 369 | pass |
| fa_op_port | full | 23,854 | 0 | 2,370 | 50,625 | +265.7 | +10.5 | +470.5 | +10.5 | +983.7 / +10.5 | +1,079.5 / +12.6 | 0 | 0 | equal | 87 | pass |
| fa_cmd_exec | full | 66,763 | 0 | 6,059 | 119,025 | +91.6 | +8.3 | +541.0 | +11.6 | +418.0 / +8.3 | +784.4 / +11.6 | 0 | 0 | equal | 450 | pass |
| fa_rule_seq | full | 39,516 | 0 | 2,983 | 193,600 | +216.6 | +20.2 | +441.5 | +13.7 | +859.0 / +58.1 | +1,005.1 / +30.0 | 0 | 0 | equal | 202 | pass |
| fa_rule_dir | full | 28,732 | 12 | 2,932 | 110,360 | +311.0 | +19.2 | +534.4 | +11.5 | +1,019.4 / +44.8 | +1,101.3 / +27.7 | 0 | 0 | equal | 63 | pass |
| fa_range_planner | full | 4,839 | 0 | 570 | 2,025 | +423.1 | +31.9 | +811.4 | +21.5 | +952.9 / +31.9 | +1,076.5 / +24.9 | 0 | 0 | equal | 20 | pass |
| fa_copy_gen | full | 10,151 | 0 | 949 | 7,225 | +170.3 | +24.8 | +425.4 | +15.1 | +1,032.8 / +32.9 | +1,108.2 / +23.3 | 0 | 0 | equal | 42 | pass |
| fa_slot_placer | full | 46,251 | 0 | 4,270 | 122,500 | +234.4 | +29.6 | +675.3 | +14.6 | +585.0 / +44.2 | +894.2 / +25.1 | 0 | 0 | equal | 218 | pass |
| fa_fix_queue | full | 3,515 | 0 | 464 | 1,120 | +444.9 | +20.6 | +825.4 | +17.2 | +1,009.1 / +53.9 | +1,101.5 / +34.4 | 0 | 0 | equal | 18 | pass |
| fa_fix_seq | full | 31,066 | 0 | 2,580 | 99,225 | +93.1 | +22.9 | +380.1 | +12.9 | +1,071.7 / +46.2 | +1,124.8 / +28.2 | 0 | 0 | equal | 168 | pass |
| fa_host_if | full | 23,576 | 2 | 3,224 | 12,931 | +301.4 | +17.3 | +518.1 | +11.3 | +739.8 / +83.9 | +961.4 / +53.8 | 0 | 0 | equal | 81 | pass |
| fa_rst_sync | full | 248 | 0 | 8 | 900 | +1,046.5 | +58.0 | +1,119.3 | +21.5 | chip reset, untimed | chip reset, untimed | 0 | 0 | equal | 10 | pass |

Every unit is under 40,000 cells after synthesis but `fa_lookup_back` and
`fa_lookup_front`. `fa_lookup_back` has 46,884 at its smallest sizes (the
policer about 15,000 of them, whose logic does not shrink with the number of
meters). `fa_lookup_front` has 41,060 at `Banks=2`, with 8 of the 32 slot
decoders, which is its smallest size because banks come in pairs, one pair per
partition. The cell counts above
are larger than after synthesis because of the port buffers, taps and tie
cells, and `fa_cmd_exec`, `fa_fix_seq`, `fa_rule_seq` and `fa_slot_placer`
carry over 10,000 port bits each. `fa_cmd_exec` (24,268 port bits) and
`fa_fix_seq` (21,998) place their pins on two layers each way (M4 and M6, M5 and
M7). On a 685 um die with pins on M4 and M5 only, `fa_cmd_exec` missed WC setup
by 734 ps on the wire from `bank_dec_valid_i` across the die. `fa_rule_seq` and
`fa_cmd_exec` repair hold with a 20 ps margin (`syn/pnr/units/`), because a
pass-through from `copy_i` to `place_req_copy_o` of `fa_rule_seq` missed hold by
2.66 ps after detailed routing without a margin, and an input of `fa_cmd_exec` by
2.82 ps. The other units repair with 10 ps.

Hold between units is timed only by the port budgets, so the lowest hold slack
of a unit is what a path between units has in hand at that unit's end. Each
unit's lowest hold slack follows, in ps and at BC unless WC is named, where
"removal" marks the removal check of the reset: `fa_cmd_exec` +8.3 (WC,
removal), `fa_lookup_back` +9.8, `fa_lookup_front` +10.0, `fa_policer` +10.5,
`fa_op_port` +10.5 (WC, removal), `fa_host_if` +11.3, `fa_rule_dir` +11.5,
`fa_action_table` +12.0, `fa_fix_seq` +12.9, `fa_rule_seq` +13.7,
`fa_slot_placer` +14.6, `fa_counter` +14.7, `fa_copy_gen` +15.1, `fa_merge`
+15.5, `fa_fix_queue` +17.2, `fa_tcam` +18.6 (removal), `fa_range_planner`
+21.5, `fa_rst_sync` +21.5 and `fa_result_fifo` +25.0 (removal). Routing after
the last repair takes a few picoseconds, so `fa_lookup_back` ends under its 10
ps margin and `fa_rule_seq` and `fa_cmd_exec` under their 20 ps, all above zero.

The register files of the counter, the policer and the lookup back end are
placed by scripts of `syn/pnr/` in columns or rows with their pin edges facing
the cells. A hook of those three units (`syn/pnr/regfile_pin_clearance.tcl`)
keeps M5 clear in a strip along every register file pin edge, so that a wire
leaves the edge on M4 before it climbs. Without it, vias dropped on or beside
the pins broke the spacing to the macro's own M4 supply straps, 0.024 um inside
the edge, and the counter routed with 1,324 violations. The RAM wrapper drives
every macro input from a live net (the write mask from the row's write enable,
unused write bits from data bits of the same column), which took the tie cells
of the counter's layout from 4,073 to 47. With the strip, the three units also
route clean with the router seeds `OR_SEED=3` and `OR_SEED=7` (measured on the
RTL before the MAC-key profile and not run again).

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | design, file lists `fa_acl.f` (design) and `fa_macros_sim.f` (macro simulation models), lint waivers |
| `dv/` | reference model, rule-set generator, harness, tests, mutant table and scripts |
| `doc/` | `interface.rst` (specification), `design.rst` (microarchitecture), `test_plan.rst`, `design_review.rst` |
| `include/` | register header for software |
| `syn/` | timing constraints, library settings, and the layout config, hook and report scripts (`syn/pnr/`) |
| `tools/` | tool-specific make include and scripts |

## Known issues

Layout and sign-off:

- `fa_lookup_back` has 46,884 cells after synthesis at its smallest sizes, past
  40,000, because the policer's logic (about 15,000 cells) does not shrink with
  the number of meters. It lays out clean, with about 380 s of flow time.
- `fa_lookup_front` has 41,060 cells after synthesis at `Banks=2`, past 40,000,
  since the chunk extraction and the wider common lane came in. It cannot be
  reduced further, because one partition needs its two banks. It lays out
  clean, with about 330 s of flow time.
- The reduced layouts keep every path of a unit, but not the length of the wires
  that fan out to all the copies of a repeated part: the S4 key lane and
  corrected slots to the 32 slot compares, the TCAM key and write data to 128
  entries, and the candidate wires from the rule banks to the merge, which
  crossed a 478 um die in an earlier layout of the whole back end. `make synth`
  times them at full size.
- The port delays of a unit count from the first register clock pin by name. A
  register early or late in the unit's tree moves input hold and output setup by
  that difference (in `fa_host_if` it sat at the median of the tree). A path
  from an input straight to an output gets no credit for the common clock path,
  about 22 ps of extra hold pessimism at WC in `fa_rule_seq`.
- The top is not laid out whole, so the wire from the reset synchronizer to each
  unit, like every wire between units, is timed only by the port delays of its
  two ends (520 ps maximum and 25 ps minimum at the input, 520 ps maximum and
  -15 ps minimum at the output of `fa_rst_sync`). The clock skew between the
  reference pins of two units is not timed.
- The gate-level runs (`make gate`) use the synthesized netlist without timing,
  and they are not part of CI.

Proofs:

- The counter is proved only to 12 cycles from reset (`counter_bmc`), with the
  raw-mode writes, scrubs and the rule that an error is recorded once under
  forwarding. The proof without a bound outside CI (`counter_prove`,
  `FORMAL_FULL=1`) is undecided: its base case of 12 cycles passes in about 11
  minutes, but its induction step fails on the recorded-once property, and a
  lemma that was tried made the base case run past 35 minutes.
- The move unit's proof follows one resident with every other slot read as a
  free value. It assumes that the two halves of an IPv6 pair in the banks name
  the same alternate bucket. The unit's own writes keep this
  (`CopyWrittenWhole`), but no proof covers the other writers of the banks. Its
  base case starts the registers without reset at 0, which the unit loads
  before it reads them.
- The slot placer as a whole is proved only to 12 cycles, so placements through
  the whole placer, search and move together, are checked in simulation only.
  Its 32-cycle run outside CI (`placer_deep`, `FORMAL_FULL=1`) reached its
  30-minute limit at step 21 on the RTL of the previous release, and it was not
  run on this release's RTL.
- The completion bounds of the design guide are derived, not proved. They are
  checked by an assertion in every simulation, and they lie far above every
  measured time. The full worst case of an insert (64 copies, each with an
  exhausted search and four moves, and a roll-back of a rule spilled to the
  TCAM) is not built by any test, because TCAM entries carry no code, so no
  bank upset can reach the second check of such a rule.
- M116 widens the load enable of the chunk extraction's placement registers
  from the key handshake to any cycle in which the key port is valid or ready.
  No test can see it, because S1 reads those registers only in the cycle after a
  handshake. The equivalence checker compares the registers by name and cannot
  prove it, so it is proved by a miter of two extractors in their context
  (`dv/formal/udf_accept.sby`, k-induction), which takes S1's grant of the key
  accepted in the previous cycle from the key flow proof. That proof is not
  eqy's.
- M012 and M015 are the two waived mutants, with their reasons in
  `dv/mutants/waived.tsv`. eqy gave no answer on them within 600 s.
- M093 changes a flag that only a cover point reads, in simulation-only code,
  so `fa_place_move` elaborates for synthesis to the same netlist with and
  without it. `dv/mutants/equiv.sh` accepts a survivor whose two netlists,
  written without source locations, are the same, which takes seconds. Any
  other survivor goes to eqy and then to one pass of the same equivalence
  engine (signals matched by name, SAT and induction) without eqy's
  partitioning. On M093 eqy gave no answer within 600 s, because its
  partitioning of the unit took the whole limit, and the one pass took about
  4 minutes. Neither the netlist comparison nor that pass is eqy itself.
- M081 and M087 change the reset value of a flag that every reader qualifies
  (the fix sequencer's action-written flag and the S5 IPv6 key flag). They are
  killed by the assertions `IdleWithoutWrites` and `Ipv6FlagFromKeyA`, which
  check that the sequencer holds no written flag while idle and that the S5
  flag comes from an IPv6 key two stages earlier.
- The equivalence checker of the team takes Verilog modules only and refuses
  the RTL package, so surviving mutants are proved with eqy.

Tests and specification:

- The MAC set fills 26.9% and the mixed set 34.6% of the slots before the first
  refused insert (no target, `make -C dv fill`). About one MAC rule in ten
  names no address and fills the TCAM early. The model's partition planner
  gives such rules a group of their own, whose mask vectors gather the
  EtherType, VLAN, PCP and ingress port bits that they name, but with seed 1
  of both sets the joint choice of the four partitions takes none of them,
  because such a partition holds fewer rules than the one on address bits
  that it would replace (see the test plan, section "Table fill"). The
  hardware places what it is given.
- RSVD_COUNT is not driven to its saturation at 0xFFFFFFFF (2^32 keys).
  `t_mac_reserved_entry` checks RSVD_COUNT and IRQ_STATUS.RESERVED_KEY while
  the reserved keys' results wait in the FIFO, at one distance from each
  handshake whatever the FIFO holds. The specification does not give the cycle
  of a result's entry into the FIFO as a count from the handshake, so the test
  allows one cycle between RSVD_COUNT and IRQ_STATUS and checks `irq_o` only to
  within two cycles of `result_valid_o` with the FIFO empty.
- A partition's profile can change only while its banks are empty, so no test
  can see a profile change in the middle of traffic that hits the partition.
- The UDF set fills 54.4% of the slots before the first refused insert (no
  target, `make -C dv fill`). The planner never gives an IPv4 partition the bits
  of the VXLAN network identifier, because the plain rules of the set, which
  are most of it, leave those bits open.
- The C++ harness drives the window bytes past `window_len` with random known
  values. Only the four-state runs drive them unknown.
- The test helper `probedBucket()` builds a key's gathered bits without the
  chunk configuration, so it gives the wrong bucket for a partition that
  gathers UDF positions. No test uses it with such a partition.
- An L3-anchored chunk at offset 63 can never be present, because its second
  byte would be byte 64 of the window. SETUP_UDF accepts the setting, as the
  specification allows.

- The specification does not give the link words that an insert writes for a
  new copy and for the old head, nor their order. When an upset makes an
  insert's head link uncorrectable, a move then carries it away bit for bit, and
  a later copy of the same insert lands in the slot that the head left, the
  insert fails with ECC, MISMATCH either way, but which slot the clean-up walk
  clears follows the design guide's order and is not checked by a test.
- Copies that an insert leaves behind when it stops at an ECC error stay in the
  banks under a freed rule number until software clears them with raw writes.
  A move keeps their links consistent with each other and never writes them
  into another rule's list.
- The rule that a move points `head` from the directory entry, not from the
  moved link's `prev_valid`, is checked only by the model's self-test. No
  top-level test builds a list in which the two disagree. `t_move_stale_neighbour`
  lets the stale pointer land on a rule of one copy, and
  `t_move_entry_unc_links` stops the keys before its DELETE and MODIFY_ACTION.
- `t_move_link_sweep` meets a move past a stale neighbour only 1 to 4 times a
  run (2 on its seed 619), and it fails rather than passes when a seed meets
  none. It keeps to paths of at most two moves without a TCAM spill, so long
  paths, spills and failed searches past stale links are not swept. The four
  relocation link tests have no one-bit variant of their own.
- An upset of three or more cells that turns a word into another codeword is
  not seen by the decoder, as with any SECDED code. `t_cleanup_mismatch` plants
  one (a rule number bit and the check bits of its column), which makes a
  pending copy into a clean copy of another rule, and the insert's check finds
  it by the rule number.
- The second simulator's set in `make test` was computed before the
  user-defined fields, and the UDF tests `t_udf_args`, `t_udf_raw_tcam`,
  `t_udf_match`, `t_udf_v6` and `t_udf_upsets` were added to it by hand, with
  `t_udf_reset` and `t_tcam_link_init` among the reset tests. The set was not
  computed again, so it is not known whether it reaches every point of the UDF
  logic and of the relocation's link check that the Verilator tests reach. The
  relocation tests `t_move_entry_unc_links`, `t_move_stale_neighbour` and
  `t_move_stale_own_list` run there only in `make sim`. `t_udf_extract` and `t_udf_setup`, which take 226 s and 273 s on
  the second simulator, and `t_udf_place` run there only in `make sim`.
- `t_throughput`, `t_random`, `t_place_churn` and the three ACL fill tests run
  on the second simulator only in `make sim`, because they take far longer
  there than the other tests. Two cases of the RTL are reached only by them,
  so in `make test` the second simulator does not reach them: a move of a copy
  that has both a predecessor and a successor in its rule's list, and a search
  step that uses up a candidate whose alternate bucket offers none while other
  candidates remain at its level.
- The C++ harness runs in two states on both simulators, the second through
  its Verilator-compatible front end, so the `FA_ASSERT_KNOWN` checks and the
  known-value checks of the units' requests cannot fire in the top-level
  tests, the unit testbenches or `make sim`. In `make test` three runs take
  the RTL from reset in four states, with every key's window bytes from
  `window_len` on and its `l4_offset` without an L4 header unknown.
  `four-state` (`dv/fourstate/tb_four_state.sv`) sends directed traffic of the
  IPv4, IPv6 and MAC key profiles and the reserved profile 3, runs every
  command opcode up to 0x18, a read-and-clear and a scrub pass.
  `four-state-engine` (`dv/fourstate/tb_four_state_engine.sv`) drives the
  update engine with IPv4 and IPv6 rules: inserts that fill buckets and
  relocate IPv4 copies along a path of four moves and an IPv6 pair by one move
  with keys at full rate, spills to the TCAM until TABLE_FULL, range checkers
  taken, released, shared and used up (NO_RANGE), 400 keys under result
  backpressure, a single and a double error planted by raw-mode writes in a
  slot, an action word, a counter pair, a directory entry and a link word and
  found by lookups, the scrubber and the directory and link walk, a hard
  error, DELETE and MODIFY_ACTION meeting an uncorrectable slot or directory
  entry, and a reset in mid-traffic with a register read and a key in the
  first cycle after it. `four-state-udf` (`dv/fourstate/tb_four_state_udf.sv`)
  sets up UDF chunks of the three profiles on both anchors, inserts IPv4, IPv6
  and MAC UDF rules into the banks, one partition gathering UDF and present
  bits, and into the TCAM, reads their raw slot and TCAM words, sends keys
  whose chunks match, differ or are absent, and runs two SETUP_UDF commands
  under keys at full rate (`make -C dv four-state-udf` runs it alone). Beyond
  `make test`, the netlist reset of `make gate` (not in CI) and the simulator
  runs of the formal testbenches also run in four states. Still in two states
  only are relocation of MAC copies and of UDF copies, replicated UDF copies,
  errors in UDF bits, UDF rules under a reset, searches that fail at their
  bound or backtrack, abandoned paths, replicated copies of wildcarded rules,
  errors met by inserts and moves (clean-up and roll-back) and in link words,
  a full fix queue, repairs and walk steps that contend with commands for the
  engine's turns, policers under backpressure and counters at saturation, so
  an unknown value that only they reach would not be seen.
- The policer case of an idle time beyond the full-fill time (about 2^32 cycles)
  is checked only in the policer's own testbench, which presets the timestamp.
