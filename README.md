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
                        fa_update_engine -- command sequencer, init walker, directory
                              | operations
                              v
 key_i --> fa_slot_arbiter --> S1  fa_key_builder, fa_range_check (16 checkers)
           (credits, guard)    S2  fa_partition_index (gather 16 bits, hash h0/h1)
                               S3  fa_rule_bank x8 (256 x 1,280 SRAM)   fa_tcam (128 entries)
                               S4  fa_slot_compare x32, parity          TCAM minimum tree
                               S5-S6 fa_merge (lowest rule number)
                               S6-S7 fa_action_table (2,048 x 32 SRAM), default, fail-safe
                               S8-S19 fa_policer (1,024 RFC 2698 meters)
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
- Host commands built so far: set up partition, write and read action, write
  default and fail-safe action, read counter, read-and-clear counter, read and
  write policer, write DSCP-to-color map, and raw read and write of slot words,
  TCAM words, range checkers, directory entries and counter pairs (with parity
  flip for fault injection).

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Keys per cycle at full load, no commands | 1 | 1.0000 over 100,000 keys | `make test` (t_throughput) |
| Keys per cycle at full load with commands | only guard slots lost, at most 1 in 64 | 1 in 75 lost, every one a guard slot | `make test` (t_throughput) |
| Key wait cycles at 57% load with commands | 0 | 0 | `make test` (t_throughput) |
| Latency | fixed, at most 24 | 20 for every result | `make test` (t_latency) |
| Standard-cell area without macros | at most 4 x TCAM area | 55,175 um2, 1.43 x the TCAM's 38,530 um2 | `make synth` |
| Setup slack at the slow corner | no negative slack | +58 ps by the layout estimate, -136 ps with an ideal clock before repair | `make synth` |
| Line and branch coverage | 90% | 98.4% of lines, 98.0% of branches (top-level tests) | `make -C dv coverage` |
| Fill before the first refused insert | 75% of 8,192 slots | not measured, insert is not built | none |

## Using the repository

You need Verilator, slang, GNU make, g++ and Python 3, and for synthesis and
the second simulator the tools listed in `tools/README.rst`, which also says
which tool runs each step.

| Command | What it does |
|---|---|
| `make test` | the test command: runs the model self-test, the counter and policer testbenches, one test on the second simulator and every top-level test, and prints `N passed, M failed` |
| `make lint` | Verilator `-Wall` and slang on the shipped file lists |
| `make elab` | the synthesis tool's elaboration check for latches, loops, undriven and multiply driven nets |
| `make mutants` | runs every row of `dv/mutants/mutants.tsv` against its test |
| `make synth` | full-size synthesis at the slow corner, report in `build/synth/` |
| `make -C dv coverage` | the tests with line and branch coverage |
| `bash .ci/run` | what CI runs: lint, test, elab and mutants |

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

- Not built yet: insert placement, delete and modify action in the update
  engine (rule directory links, relocation, range expansion in hardware). The
  commands INSERT, DELETE and MODIFY_ACTION complete with BAD_ARG, so rules are
  loaded by raw slot, TCAM and range writes computed in software.
- The fill target cannot be measured until insert exists. The software
  placement of the reference model reaches 59% to 68% of the slots in use at
  its first refused ACL rule, so the hardware placement will need more than
  that algorithm.
- The worst path with an ideal clock before repair is the policer's same-index
  loop at -136 ps. The layout estimate of synthesis meets the clock with +58 ps,
  but no layout has been run, so the clock is not yet shown to be met.
- Place and route, the equivalence check of the netlist, formal proofs and the
  coverage target in CI are not run yet.
- The policer case of an idle time beyond the full-fill time (about 2^32 cycles)
  is checked only in the policer's own testbench, which presets the timestamp.
