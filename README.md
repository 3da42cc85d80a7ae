# Futtsu-ACL

Futtsu-ACL is an algorithmic ACL classification engine for a 48-port 2.5G access
switch with four 25G uplinks. It classifies one parsed IPv4 or IPv6 header per
clock cycle at 575 MHz on ASAP7 and replaces a large TCAM with SRAM: eight
hashed rule banks of 256 buckets by four slots, a 128-entry overflow TCAM in
flops, and a 2,048-word action table. The lowest matching rule number wins, so a
result equals a linear search over the installed rules wherever they are placed.
Every table write travels down the lookup pipeline and lands at the stage where
lookups read that table, so each result sees the tables either before or after
any command.

This is release 1.0. It has every feature of the specification. The targets it
misses, with their best figures, are listed under Known issues.

The block is written in SystemVerilog (`rtl/`) with a C++ reference model, rule
generator and Verilator harness (`dv/`). The behaviour at the ports and
registers is specified in `doc/interface.rst`, and the microarchitecture is
described in `doc/design.rst`. The C register header is `include/fa_acl_regs.h`.

## Block diagram

```
                 APB4 --> fa_host_if ---- registers, command queue, completion queue,
                              |            parity status, scrubber, irq_o
                              v
                        fa_update_engine -- command dispatch, registered operation port, occupancy
                          fa_cmd_exec       fa_table_cmd (table and raw commands), fa_meter_cmd
                          fa_rule_seq       delete and modify action (check and write passes)
                          fa_insert_seq     insert steps, clean-up and roll-back (fa_copy_walk)
                          fa_range_planner  prefix counts, range checkers and their counts
                          fa_copy_gen       partition ranking, copies, slot and TCAM contents
                          fa_slot_placer    bucket choice, depth-first relocation search,
                                            path execution (fa_place_move)
                          fa_rule_dir       rule directory and copy links with parity (SRAM)
                              | operations
                              v
 key_i --> fa_slot_arbiter --> S1  fa_key_builder, fa_range_check (16 checkers)
           (credits, guard)    S2  fa_partition_index (gather 16 bits, hash h0/h1)
                               S3  fa_rule_bank x8 (256 x 1,280 SRAM)   fa_tcam (128 entries)
                               S4  fa_slot_compare x32, parity          TCAM minimum tree
                               S5-S6 fa_merge (lowest rule number)
                               S6-S7 fa_action_table (2,048 x 32 SRAM), default, fail-safe
                               S8-S20 fa_policer (1,024 RFC 2698 meters)
                                      fa_counter (8,192 packet and byte pairs), off the result path
                               fa_result_fifo (24 entries) --> result_o, 20 cycles after the key
```

## Features

- One key per clock at a fixed latency of 20 cycles, with result backpressure
  that stalls the key port without loss or reordering.
- IPv4 and IPv6 key profiles. An IPv6 rule takes two adjacent slots of one
  bucket or an even/odd TCAM entry pair.
- Compact slot masks: prefix lengths for addresses and ports, exact-or-any for
  protocol and VLAN, bit masks for DSCP, TCP flags, ingress port and fragment
  bits, and 16 programmable port or frame-length range checkers.
- Four partitions, each gathering 16 key bits by its own mask vector and hashing
  them into two banks.
- Default and fail-safe actions per profile. Parity on every slot, action,
  counter, directory and copy link word, with the failing address reported and
  the fail-safe action taken. Delete and modify action check every copy of a
  rule against the directory before they write, so an upset in a link never
  makes them write another rule's copy.
- 8,192 saturating 64-bit packet and byte counter pairs, updated by every hit
  in pipeline order with read-and-clear in the same stream, so no hit is lost or
  counted twice.
- 1,024 two-rate three-color policers (RFC 2698, color-blind and color-aware
  with a DSCP-to-color map) that refill lazily from a 64-bit timestamp.
- APB4 host port with zero wait states, a 16-deep command queue and a 16-deep
  completion queue, a bank scrubber and one level interrupt.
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
  map, and raw read and write of slot words, TCAM words, range checkers,
  directory entries, copy link words and counter pairs (with parity flip for
  fault injection).

## Measured results

Every figure below was measured on this release's RTL, except where the row
says otherwise.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Keys per cycle at full load, no commands | 1 | 1.0000 over 100,000 keys | `make test` (t_throughput) |
| Keys per cycle at full load with rule updates | only guard slots lost, at most 1 in 64 | 1,193 of 101,193 offered cycles lost (1 in 84.8), every one a guard slot and no two closer than 74 cycles, on a table loaded to 70% by INSERT with relocating inserts, deletes, modify actions and read-and-clears | `make test` (t_throughput) |
| Key wait cycles at 57% load with rule updates | 0 | 0 over 100,000 arrivals with 1,306 commands | `make test` (t_throughput) |
| Latency | fixed, at most 24 | 20 for every one of 457,369 results | `make test` (t_latency, t_throughput) |
| Insert time on a table at 70% (no target) | none | mean 261.1 and worst 701 cycles at 57% load, mean 888.5 and worst 3,425 cycles at full load, over 100 inserts each | `make test` (t_throughput) |
| Fill before the first refused insert, ACL sets | 75% of 8,192 slots | 88.5%, 84.7% and 77.1% for seeds 1, 2 and 3, equal in the model and the RTL | `make test` (t_fill_acl_1 to t_fill_acl_3) |
| Fill, firewall and IP-chain sets (no target) | none | 34.5% (firewall seed 1), 90.4% (IP-chain seed 1) | `make -C dv fill` |
| Standard-cell area without macros | at most 4 x TCAM area | 65,332.8 um2, 1.69 x the TCAM's 38,575.1 um2 | `make synth` |
| Setup slack at the slow corner, synthesis | no negative slack | +70.4 ps with an ideal clock before repair and +56 ps by the layout estimate, the same on three consecutive runs | `make synth` |
| Line and branch coverage | 90% | 98.6% of lines (4,155 of 4,213) and 98.6% of branches (1,102 of 1,118) of `rtl/`, without the macro models | `make coverage` |
| Cover points hit | every `FA_COVER` point | all 60 | `make coverage` |
| Formal proofs | every default job proved | all 9 default jobs proved or covered (key flow by k-induction without bound, counter bounded at 12 cycles, search by PDR without bound, placer bounded at 12 cycles, covers), and their properties pass in the simulator; the move unit is proved only to 13 cycles (see Known issues) | `make formal` |
| Mutants | every row killed, proved equivalent or waived (at most two) | 43 rows: 41 killed, 2 waived (M012, M015) | `make mutants` |
| Synthesized netlist passes a top-level test | pass | `t_smoke` passes on the full-size netlist with the ASAP7 cell models | `make gate` |
| Control outputs of the netlist after a reset from unknown state | all known | all known in every cycle from the assertion of `rst_ni`, with STATUS read back and `key_ready_o` high after CTRL.ENABLE | `make gate` |
| Layout of every unit: all nets routed, no router DRC violation, no negative setup or hold slack at WC and BC | pass for every unit | missed: see Layout results | `make pnr-UNIT` |
| Routed netlist equal to the RTL | every unit | equal for every routed unit that was checked (see Layout results) | `make equiv-UNIT` |

## Using the repository

You need Verilator, slang, GNU make, g++ and Python 3, SymbiYosys and Yosys
for the formal proofs, and for synthesis and the second simulator the tools
listed in `tools/README.rst`, which also says which tool runs each step.

| Command | What it does |
|---|---|
| `make test` | the test command: builds the testbench with coverage counters and for the second simulator, runs the model self-test, the counter and policer testbenches, every top-level test (the three ACL fill tests among them), and every top-level test but the six slowest (`SIM_SLOW_TESTS`) on the second simulator, up to `JOBS` at a time, and prints `N passed, M failed`. A test of `KNOWN_FAILURES` is reported as a known failure and not counted |
| `make coverage` | merges the coverage data of the last `make test` and fails below 90% of lines or branches, on a cover point not hit or on a test of the test plan that did not pass (exclusions with reasons in `dv/coverage/exclusions.tsv`), report in `build/harness/coverage.txt` |
| `make sim` | every top-level test on the second simulator |
| `make gate` | synthesizes the design if the netlist is missing or older than the RTL, runs `t_smoke` on the netlist with the ASAP7 cell models and the macro models, and resets the netlist from unknown state in four states, failing on any unknown control output |
| `make lint` | Verilator `-Wall` and slang on the shipped file lists |
| `make elab` | the synthesis tool's elaboration check for latches, loops, undriven and multiply driven nets |
| `make formal` | the key flow, counter and relocation proofs at small sizes, and the same properties in the simulator |
| `make mutants` | runs every row of `dv/mutants/mutants.tsv` against its test; a survivor fails the step unless it is waived with a reason (at most two, `waived.tsv`) or proved equivalent (`equivalent.tsv`) |
| `make synth` | full-size synthesis at the slow corner, report in `build/synth/` |
| `make pnr` | layout of each unit at the WC and BC corners, outside CI (see Layout) |
| `make equiv` | equivalence of each routed unit with its RTL, after `make pnr`, outside CI |
| `make -C dv fill` | the model's fill tool on the three ACL sets and one firewall and one IP-chain set, and the fill tests of the firewall and IP-chain sets (minutes per set) |
| `bash .ci/run` | what CI runs: lint, test, elab, coverage, formal and mutants |

One test runs alone as `build/harness/fa_tb --test t_random --seed 116`.

## Layout

The whole block is synthesized by `make synth` and is past 40,000 cells, so it
is laid out unit by unit. Each unit goes from synthesis to a routed layout
through the stock OpenROAD-flow-scripts on the ASAP7 platform, with one config
(`syn/pnr/config.mk`) and the synthesis constraints (`syn/fa_acl.sdc`), at
575 MHz. The constraints give every data port its own minimum and maximum
delay against a virtual copy of the clock and take `rst_ni` out of timing, so
only data pins are timed while the resets are still unbuffered.

| Unit | Why it is laid out on its own |
|---|---|
| `fa_lookup_front` | key builder, range checkers, partition index, the eight rule banks (40 macros) and the slot compares |
| `fa_lookup_back` | overflow TCAM, merge, action table, counters, policers, result FIFO and the stage registers between them |
| `fa_update_engine` | all of rule placement, with the directory and copy link macros |
| `fa_host_if` | registers, command and completion queues and the scrubber |
| `fa_rst_sync` | the only logic of `fa_acl_top` apart from one gate and the wiring between the units |

`fa_lookup_back` is laid out whole, although it is past 40,000 cells, because
its own stage registers and operation decode sit between its units and would
otherwise be left out. The TCAM is most of it, and the RTL has no parameter
that reduces the number of TCAM entries (`NumTcamEntries` is fixed in
`fa_pkg`), so the TCAM is laid out at full size.

`make pnr` runs the units one after another, with four cores for each.
`make pnr-UNIT` runs one, and `make -j2 pnr-A pnr-B` runs two at once. A unit
passes when every net is routed, the router reports no DRC violation, and no
setup or hold slack is negative at WC or BC. `syn/pnr/check_layout.py` reads
this from the flow's reports and fails on a report or a line that is missing
or that it cannot read. Everything of a unit is in `build/pnr/UNIT/`, and the
table of all units in `build/pnr/summary.txt`.

### Layout results

Measured by `make pnr-UNIT` and `make equiv-UNIT` on three or four cores of a
loaded machine. The `fa_update_engine` row is from this release's RTL, and the
other rows from the RTL before the directory parity, the depth-first search and
the timing changes of this release. Cells are the standard cells of the layout,
with buffers, taps and hold cells and without fillers. Flow time is the sum of
the flow's own steps.

| Unit | Cells | Macros | Cell area um2 | Die um2 | WC setup ps | WC hold ps | BC setup ps | BC hold ps | DRC | Unrouted | Equivalence | Flow s | Result |
|---|---|---|---|---|---|---|---|---|---|---|---|---|---|
| fa_lookup_front | 152,832 | 40 | 14,137 | 242,301 | +5.9 (both corners) | -167.5 | | | not routed | not routed | not run | stopped in global routing, 2,150 s of wall time | fail, hold |
| fa_lookup_back | 433,284 | 233 | 53,926 | 228,818 | -134.7 | +0.7 (both corners) | | | not routed | not routed | not run | stopped after the clock tree, 3,212 s | not finished |
| fa_update_engine | 180,537 | 8 | 19,554 | 133,753 | +42.4 | -13.75 | +239.45 | -39.68 | 0 | 0 | equal (x of the RTL as don't care) | 904 | fail, hold |
| fa_host_if | 20,034 | 2 | 2,545 | 11,180 | +237.8 | +28.5 | +461.1 | +3.5 | 0 | 0 | equal | 97 | pass |
| fa_rst_sync | 248 | 0 | 8 | 900 | +1,032.2 | +58.0 | +1,117.9 | +21.0 | 0 | 0 | equal | 39 | pass |
| fa_merge | 4,886 | 0 | 520 | 1,105 | +48.4 | +53.2 | +346.7 | +16.3 | 0 | 0 | equal | 65 | pass |
| fa_action_table | 5,062 | 1 | 316 | 18,761 | +757.3 | +36.5 | +899.8 | +23.5 | 0 | 0 | equal | 38 | pass |
| fa_result_fifo | 3,691 | 0 | 505 | 1,213 | +564.2 | +35.3 | +900.5 | +18.9 | 0 | 0 | equal | 53 | pass |
| fa_policer | 27,748 | 40 | 3,073 | 47,473 | +0.3 (both corners, before routing) | +1.7 (both corners, before routing) | | | 5,362 (4,575 at 50% utilization) | not reported | not run | 383 | fail, DRC |

The figures of `fa_lookup_front` and `fa_lookup_back` are those after the
clock tree (`4_cts_final.rpt`), where the runs were stopped, and give the
worst slack over both corners where one column holds it. `fa_policer` routed
with thousands of spacing violations and shorts around its register file
macros at both 50% and 30% utilization, so the flow's extraction refused the
layout and no final timing was reported.

Four units of `fa_lookup_back` were also laid out alone (`make pnr-fa_merge`
and so on), to show which of them meet the targets on their own.
`fa_counter` and `fa_tcam` were not.

`make equiv-UNIT` proves the routed netlist of a unit (`6_final.v`) equal to
its RTL, with the memory macros compared at their pins, and `make equiv` does
it for every unit. The step fails unless the equivalence checker finds the two
equal, and an unfinished proof is a failure. `tools/README.rst` gives the
options of both steps.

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

- `make pnr` does not pass. `fa_lookup_front` misses hold at WC after layout.
  The port clock follows the clock tree, but the router gives it the earliest
  arrival of the tree (325 ps, at BC) as its early latency at both corners,
  while the tree reaches the registers at about 551 ps at WC. Every input bit
  then needs about 170 ps of hold padding at WC. Hold repair stopped at its
  buffer limit after 25,473 buffers with 1,521 endpoints still failing (worst
  -167.5 ps), and the padded unit did not global route (an overflow of 9,629
  tracks), where the run was stopped. The tree is long because the 40 bank
  macros spread the unit over 242,000 um2. Two attempts were made.
- `fa_lookup_back` was stopped after its clock tree, 54 minutes into the flow:
  hold was met, and setup missed by 134.7 ps at WC on 282 endpoints, the worst
  from the input `slot_cand_i` to the group registers of `fa_merge` across a
  478 um die. It was neither routed nor checked for equivalence.
- `fa_update_engine`, laid out on this release's RTL, misses hold by
  13.75 ps at WC and 39.68 ps at BC after routing, with 0 DRC violations, every
  net routed, setup met at both corners (+42.4 ps at WC, +239.45 ps at BC), and
  the routed netlist proved equal to the RTL. Its inputs are timed against the
  port clock as in `fa_lookup_front`, so the cause is probably the same.
- `fa_policer`, laid out alone, does not route clean: 4,575 router violations
  at 50% utilization and 5,362 at 30%, mostly metal spacing, end-of-line
  spacing and shorts near its 40 register file macros.
- `fa_counter` (192 register file macros) and `fa_tcam` have not been laid out
  alone. `fa_lookup_back` (433,284 cells) and `fa_tcam` (260,605 cells) are past
  40,000 cells, and the RTL has no parameter that reduces the TCAM, so neither
  can be laid out at a reduced size.
- The layouts of `fa_lookup_front`, `fa_lookup_back`, `fa_policer`, `fa_host_if`
  and the small units were made on the RTL before the directory parity, the
  depth-first search and the timing changes of this release. Of these, the
  changes touch the lookup units only through the registered operation port and
  the policer's read data. They have not been laid out again.
- The reset tree is not timed by any layout: `rst_ni` is a false path in every
  unit, and the top level, where the synchronizer drives the resets, is not
  laid out whole.
- The gate-level runs (`make gate`) use the synthesized netlist without timing,
  and they are not part of CI.

Proofs and coverage:

- The make-before-break property of the relocation move unit is proved only to
  13 cycles (`FORMAL_FULL=1`), which covers single-slot requests and placements
  with no move. The bounded run to 54 cycles, which covers a path of four
  moves, had not finished after 19 minutes. A proof of the same unit by the PDR
  engine ran out of its 50 minutes, and a bounded check by ABC reached 22 cycles
  in 25 minutes. Moves are
  checked on every write by the move unit's assertions in every simulation,
  and `make formal` proves the search (every path names each bucket once).
- That a started command completes within a bound is not proved. The engine,
  the directory, the placer and the pipeline read-backs need more cycles than
  the proof tools reach.
- `t_move_own_entry_upset` fails, and it is listed in `KNOWN_FAILURES` of
  `dv/Makefile`, so `make test` reports it without failing. When an insert's
  own directory entry fails at a move of one of its own copies, the
  specification makes that move whole and stops before the copy being placed
  is written. The RTL finishes the path and also writes the copy being placed,
  pending and on no list. No key matches a pending copy, but its slot stays in
  use until software clears it. The case needs an upset in the middle of an
  insert.
- Mutant M054 (an extra enable of the directory RAM in idle steps) changes no
  port of the directory unit. eqy could not prove it equivalent, and it is
  killed in `t_link_read` by the assertion that the directory RAM is enabled
  only in the steps that use it. M012 and M015 are the two waived mutants, with
  their reasons in `dv/mutants/waived.tsv`. eqy gave no answer on them within
  600 s.
- The equivalence checker of the team takes Verilog modules only and refuses
  the RTL package, so surviving mutants are proved with eqy.

Tests:

- The write pass of DELETE and MODIFY_ACTION stops when a copy no longer passes
  the check of the first pass. Only an upset between the two passes can cause
  that, and no test injects one there.
- A relocation path abandoned because the bucket that a resident enters turned
  full, or because the resident of the very next move turned bad, is checked by
  the model's self-test only. `t_place_move_upset` upsets a resident two moves
  ahead.
- `t_throughput`, `t_random`, `t_place_churn` and the three ACL fill tests run
  on the second simulator only in `make sim`, not in `make test`, because they
  take far longer there than any other test (up to about 15 minutes each on a
  busy machine).
- The policer case of an idle time beyond the full-fill time (about 2^32 cycles)
  is checked only in the policer's own testbench, which presets the timestamp.
