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
testbench, runs the reference model's self-test and then every test below on
its own seed. Each test prints its progress and ends with a ``PASS`` or
``FAIL`` line, and the run ends with the line ``N passed, M failed``. The make
target exits non-zero when any test fails, cannot be built, crashes or times out
(600 s per test). Logs are written to ``build/harness/logs``.

To run one test, or to repeat a failure with another seed, call the binary
directly::

   build/harness/fa_tb --test t_parity_two --seed 109

``make coverage`` builds a second copy with line and user coverage, runs the
same list and prints the line and branch figures of the merged data.
``make sim`` builds the testbench with the simulator's Verilator-compatible front
end (see ``tools/README.rst``) and runs ``t_smoke``. Neither target runs in CI
yet.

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

Every result is compared with the reference model. The model is advanced by
each command at its push, and the state after each command is kept as long as
a key may still need it. A result is accepted when it equals the model's lookup
over the state after command *k*, for some *k* from the number of completions
counted at or before the key's handshake to one more than the number counted
at the first STATUS read at or after the key's lookup cycle, and never beyond the
commands pushed before the handshake. This is the before-or-after rule of the
specification, narrowed by the completion counts that the harness observes.
Every completion is compared with the model's completion (opcode, tag, status,
flags and data).

The harness also checks, in every test:

* no result appears without an outstanding key, and none is missing at the end,
* at most 24 keys are outstanding,
* no result comes earlier than 20 cycles after its handshake,
* a cycle watchdog ends a hung test as a failure.

A failure is printed with the test, seed and cycle, the key and its acceptance
cycle, the expected result with its window of model states, and the result seen.

Tests
-----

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
   * - t_parity_slot
     - 108
     - A matched slot with bad parity gives the fail-safe action with the error flag. PAR_STATUS, PAR_ADDR, PAR_COUNT and IRQ_STATUS follow, and every word of the reported slot reads back with its parity flag.
     - First event, repeated events (MORE), W1C clear, raw read of words 0 to 3, repair
     - DR-6 (lookup side), DR-10
   * - t_parity_two
     - 109
     - A corrupted slot that does not win is still reported. With two corrupted slots the lowest address is recorded and MORE is set.
     - Losing slot only, two failing slots
     - DR-9
   * - t_parity_action
     - 110
     - An action word with bad parity gives the fail-safe action and reports source action with the action index.
     - Action error, action and slot error in one lookup, READ_ACTION parity flag, repair
     - DR-11
   * - t_latency
     - 111
     - Every result appears exactly 20 cycles after its handshake while result_ready_i is high, and never earlier.
     - Gaps, full-rate bursts, 50 % load, commands, random ready
     - Latency target
   * - t_throughput
     - 112
     - Over 100,000 keys each: one key per cycle without commands, only guard slots lost (at most one in 64) with a command stream, and no waiting key at 57 % load with the command stream.
     - Full load, full load with commands, 57 % load with commands
     - Throughput target
   * - t_guard
     - 113
     - A key accepted just before a guard slot keeps latency 20, lost cycles are never adjacent, and GUARD_COUNT counts them.
     - Guard slot taken, GUARD_COUNT
     - Guard slot
   * - t_reset
     - 114
     - A reset in mid-traffic drops every key and command, and the outputs stay quiet while in reset. Accesses in the first three cycles after the release complete correctly, STATUS shows INIT_BUSY, and a push in the first cycle completes.
     - Reset with keys, backpressure and commands, accesses in cycles 0, 1 and 2 after the release, CMD push in cycle 0
     - DR-7, reset requirements
   * - t_apb
     - 115
     - Reset values and access types of the register map, PSLVERR cases, the interrupt, full queues and overflow, back-to-back pushes while the engine pops, and configuration and occupancy readback.
     - RO write, unmapped access, PSTRB, RANGE_LIMIT bounds, both queues full, push on a full queue, W1C, irq_o
     - DR-13, register map
   * - t_random
     - 116
     - ACL, firewall and IP-chain sets from the generator, partitioned by sequential forward selection and placed by software, give the linear search result for random and targeted keys.
     - Three styles, hits and near misses, random gaps, random ready, command stream
     - Verification requirements
   * - t_scrub
     - 117
     - The scrubber finds a flipped slot that no key hits, and a bad empty slot, with source scrub.
     - Scrub event, bad empty slot, MORE, SCRUB_EN cleared
     - Scrubber

The reference model's own self-test (``model_selftest``) runs first in
``make test``. It checks that lookups over placed tables equal the linear search.

Figures measured
----------------

``t_latency`` prints the latency histogram of every result whose key saw
``result_ready_i`` high. ``t_throughput`` prints the keys per offered cycle at
full load, the lost cycles, guard slots and closest spacing of lost cycles with
the command stream, and the number of waiting keys at 57 % load.

Not covered yet
---------------

The tests use only the commands that the RTL builds in this landing. Insert,
delete, modify action, the counter and policer commands and the DSCP color map
are not issued, and the model is run with those units switched off, so results
carry no policer color and no counter is compared. Design review findings DR-2
to DR-5 and DR-8 need those units, and DR-12 is checked by synthesis, so none of
them is covered by these tests.
