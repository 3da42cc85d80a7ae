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

The block is written in SystemVerilog (`rtl/`) with a C++ reference model, rule
generator and Verilator harness (`dv/`). The behaviour at the ports and
registers is specified in `doc/interface.rst`, and the microarchitecture is
described in `doc/design.rst`. The C register header is `include/fa_acl_regs.h`.

## Block diagram

```
                 APB4 --> fa_host_if ---- registers, command queue, completion queue,
                              |            parity status, scrubber, irq_o
                              v
                        fa_update_engine -- command dispatch, operation port, occupancy
                          fa_cmd_exec       table, raw, counter and policer commands
                          fa_rule_seq       insert, delete, modify action (fa_copy_walk)
                          fa_range_planner  prefix counts, range checkers and their counts
                          fa_copy_gen       partition ranking, copies, slot and TCAM contents
                          fa_slot_placer    bucket choice, relocation search and path
                          fa_rule_dir       rule directory and copy lists (SRAM)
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
- Default and fail-safe actions per profile. Parity on every slot, action and
  counter word, with the failing address reported and the fail-safe action taken.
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
  buckets with a relocation search of at most four moves, and spills to the
  overflow TCAM. DELETE and MODIFY_ACTION visit a rule's copies through the
  rule directory. Keys run at full rate throughout, and every result equals the
  linear search over the rule list before or after the command.
- All host commands of the specification: insert, delete, modify action, set up
  partition, write and read action, write default and fail-safe action, read
  counter, read-and-clear counter, read and write policer, write DSCP-to-color
  map, and raw read and write of slot words, TCAM words, range checkers,
  directory entries and counter pairs (with parity flip for fault injection).

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Keys per cycle at full load, no commands | 1 | 1.0000 over 100,000 keys | `make test` (t_throughput) |
| Keys per cycle at full load with rule updates | only guard slots lost, at most 1 in 64 | 1 in 82.6 lost, every one a guard slot, on a table loaded to 70% by INSERT with relocating inserts, deletes, modify actions and read-and-clears | `make test` (t_throughput) |
| Key wait cycles at 57% load with rule updates | 0 | 0 | `make test` (t_throughput) |
| Latency | fixed, at most 24 | 20 for every result | `make test` (t_latency, t_throughput) |
| Fill before the first refused insert, ACL sets | 75% of 8,192 slots | 85.0%, 81.0% and 74.3% for seeds 1, 2 and 3 (missed on seed 3) | `make -C dv fill` |
| Fill, firewall and IP-chain sets (no target) | none | 34.8% (firewall seed 1), 88.1% (IP-chain seed 1) | `make -C dv fill` |
| Standard-cell area without macros | at most 4 x TCAM area | 61,843 um2, 1.61 x the TCAM's 38,530 um2 | `make synth` |
| Setup slack at the slow corner | no negative slack | +59 ps by the layout estimate, -61 ps with an ideal clock before repair (missed) | `make synth` |
| Line and branch coverage | 90% | 98.4% of lines, 97.7% of branches of `rtl/` without the macro models (top-level tests) | `make coverage` |
| Cover points hit | every `FA_COVER` point | 36 of 40 (missed) | `make coverage` |
| Synthesized netlist passes a top-level test | pass | `t_smoke` passes on the full-size netlist with the ASAP7 cell models | `make gate` |
| Control outputs of the netlist after a reset from unknown state | all known | all known in every cycle from the assertion of `rst_ni`, over 8,298 cycles, with STATUS read back and `key_ready_o` high after CTRL.ENABLE | `make gate` |

## Using the repository

You need Verilator, slang, GNU make, g++ and Python 3, SymbiYosys and Yosys
for the formal proofs, and for synthesis and the second simulator the tools
listed in `tools/README.rst`, which also says which tool runs each step.

| Command | What it does |
|---|---|
| `make test` | the test command: builds the testbench with coverage counters and for the second simulator, runs the model self-test, the counter and policer testbenches, every top-level test, and every top-level test but `t_throughput` and `t_random` on the second simulator, up to `JOBS` at a time, and prints `N passed, M failed` |
| `make coverage` | merges the coverage data of the last `make test` and fails below 90% of lines or branches, on a cover point not hit or on a test of the test plan that did not pass (exclusions with reasons in `dv/coverage/exclusions.tsv`), report in `build/harness/coverage.txt` |
| `make sim` | every top-level test on the second simulator |
| `make gate` | synthesizes the design if the netlist is missing or older than the RTL, runs `t_smoke` on the netlist with the ASAP7 cell models and the macro models, and resets the netlist from unknown state in four states, failing on any unknown control output |
| `make lint` | Verilator `-Wall` and slang on the shipped file lists |
| `make elab` | the synthesis tool's elaboration check for latches, loops, undriven and multiply driven nets |
| `make formal` | the counter and relocation proofs at small sizes, and the same properties in the simulator |
| `make mutants` | runs every row of `dv/mutants/mutants.tsv` against its test; a survivor fails the step unless it is waived with a reason (at most two, `waived.tsv`) or proved equivalent (`equivalent.tsv`) |
| `make synth` | full-size synthesis at the slow corner, report in `build/synth/` |
| `make -C dv fill` | the fill tool and the fill tests on three ACL sets and one firewall and one IP-chain set (minutes per set) |
| `bash .ci/run` | what CI runs: lint, test, elab, coverage, formal and mutants |

One test runs alone as `build/harness/fa_tb --test t_random --seed 116`.

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | design, file lists `fa_acl.f` (design) and `fa_macros_sim.f` (macro simulation models), lint waivers |
| `dv/` | reference model, rule-set generator, harness, tests, mutant table and scripts |
| `doc/` | `interface.rst` (specification), `design.rst` (microarchitecture), `test_plan.rst`, `design_review.rst` |
| `include/` | register header for software |
| `syn/` | timing constraints and library settings |
| `tools/` | tool-specific make include and scripts |

## Known issues

- The fill target is missed on one of the three ACL sets: seed 3 reaches 74.3%
  of the slots at its first refused insert (74.8% with RANGE_LIMIT left at 8),
  so `t_fill` fails on seed 3 in `make -C dv fill`, which is not part of CI.
  Every first refusal is TABLE_FULL with the TCAM full, mostly of IPv4 rules
  with a /0 source and a /8 to /20 destination and IPv6 rules with a /0 source
  that no partition can take. In the model, a relocation search that expands
  every candidate of each level, still within four moves, reaches 77.9% on
  seed 3, at the cost of many more bank reads per insert.
- The directory and the copy link RAM carry no parity. An upset in a link can
  make a delete or modify action write another rule's copy. The engine does not
  check the rule number of a slot before it clears or rewrites it.
- With all range checkers in use, a rule whose two port ranges have the same
  prefix count gets NO_RANGE when the source range cannot get a checker, even
  if the destination range could share one.
- A delete, or the clean-up of a failed partition, clears a copy hit by an
  upset without reporting the upset.
- When a resident on a relocation path turns bad between the search and its
  write (an upset), the slot placer stops with the moves already written, and
  the outcome is neither specified nor tested.
- The make-before-break property of the slot placer is proved only to a depth
  of 16 cycles, which reaches no placement write (the first comes at cycle 20).
  It is checked on every write by the placer's assertions in all simulations.
  The deeper proof (`FORMAL_FULL=1`) had not finished after nine minutes.
- `t_throughput` and `t_random` run on the second simulator only in `make sim`,
  not in `make test`, because they take far longer there than any other test
  (918 s and 525 s on a busy machine, against at most 182 s for the rest). Both
  pass there.
- The ACL fill tests are near the 600 s test limit on the second simulator. In
  the last `make test`, on a machine loaded by other jobs, `t_fill_acl_1` and
  `t_fill_acl_2` were stopped there by the limit, and `t_fill_acl_3` passed in
  517 s. All three pass on Verilator in at most 328 s.
- The clock is missed with an ideal clock before repair: the last `make synth`
  gives -61 ps on the path from the command executor's state to a range
  checker's configuration, while its layout estimate gives +59 ps. The figure
  moves by up to 200 ps between runs of nearly the same RTL, and a different
  engine path is worst in each run (the copy generator's prefix cursor, the
  range planner's counts, the range checker configuration). Two rounds of
  pipelining those paths did not make every run non-negative.
- Place and route and the equivalence check of the netlist are not run, so the
  clock is shown only by synthesis. The gate-level runs (`make gate`) use the
  synthesized netlist without timing, and they are not part of CI.
- The coverage step fails because three cover points are never hit:
  OwnEntryLostAtMove (an insert that finds its own directory entry failing when
  one of its copies moves), MoveOverBadEntryC of the rule directory and
  UnknownOpcode of the table command unit. Line and branch coverage meet the
  target.
- The surviving mutant M051 is equivalent at the ports; it is killed only by an
  assertion that the unused candidates of the relocation search stay clear.
- Surviving mutants are proved equivalent with the proof tool's own
  equivalence passes (induction over matched registers, `dv/mutants/equiv.sh`)
  rather than eqy, whose partitioned run took over five minutes on one module.
- The policer case of an idle time beyond the full-fill time (about 2^32 cycles)
  is checked only in the policer's own testbench, which presets the timestamp.
