// Opcodes outside the command set

#include "place.h"

namespace tb {

TB_TEST(t_unknown_opcode, 510) {
  env.startUp();
  place::writeActions(env);
  setupPartition(env, 0, fa::kIpv4, positionsFrom(kPosLane0));
  place::KeyPool keys(env);

  // Install two rules under running keys
  fa::Rule first = place::ipv4Rule(20, 21, 0xc0a81230, 30);
  fa::Rule second = place::ipv4Rule(21, 22, 0xc0a81240, 32);
  std::vector<fa::Key> pool;
  for (const fa::Rule& rule : {first, second}) {
    std::vector<fa::Key> some = place::hitsOf(env, rule, 16);
    pool.insert(pool.end(), some.begin(), some.end());
    some = place::missesOf(env, rule, 4);
    pool.insert(pool.end(), some.begin(), some.end());
  }
  keys.set(pool);
  keys.start(KeyMode::kFull);
  env.check(place::insert(env, first).status == fa::kDone, "insert of rule %u", first.number);
  env.check(place::insert(env, second).status == fa::kDone, "insert of rule %u", second.number);

  // Give each unknown opcode the arguments of a delete, an insert or a raw write, so that
  // a decoder that looks at the low opcode bits alone would change the tables
  std::vector<fa::Command> unknown;
  for (unsigned opcode : {0x1Au, 0x1Bu, 0x1Fu, 0x20u, 0x42u, 0x7Fu, 0x80u, 0x81u, 0x82u, 0xFFu}) {
    fa::Command command = fa::cmd_insert(place::ipv4Rule(30, 23, 0xc0a81250, 32));
    if (opcode & 1) command = fa::cmd_delete(first.number);
    if (opcode == 0x82) command = fa::cmd_raw_dir_write(second.number, 0);
    command.opcode = opcode;
    unknown.push_back(command);
  }

  // Run each alone, then check the completion and that a NOP behind it completes. The host
  // numbers the tags, so the NOP must carry the next one.
  for (const fa::Command& command : unknown) {
    fa::Completion completion = env.host.run(command);
    env.progress("opcode 0x%02x: %s", command.opcode, fa::to_string(completion).c_str());
    env.check(completion.status == fa::kBadArg && completion.opcode == command.opcode &&
                  completion.data == std::array<uint32_t, 4>{} && !completion.uncorrectable,
              "opcode 0x%02x: expected BAD_ARG with no data, seen opcode 0x%02x %s", command.opcode,
              completion.opcode, fa::status_name(completion.status));
    fa::Completion next = env.host.run(fa::cmd_nop());
    env.check(next.status == fa::kDone && next.opcode == fa::kOpNop && next.tag == ((completion.tag + 1) & 0xFF),
              "NOP after opcode 0x%02x (tag 0x%02x): %s", command.opcode, completion.tag,
              fa::to_string(next).c_str());
  }

  // Push them back to back between real commands
  uint32_t countBefore = env.apb.read(reg::kCmdCount);
  for (const fa::Command& command : unknown) {
    env.host.push(command);
    env.host.push(fa::cmd_raw_dir_read(first.number));
  }
  env.host.drain();
  uint32_t countAfter = env.apb.read(reg::kCmdCount);
  env.check(countAfter - countBefore == 2 * unknown.size(), "CMD_COUNT went from %u to %u, expected %zu more",
            countBefore, countAfter, 2 * unknown.size());
  env.tick(200);

  // Nothing changed, and both rules still delete and insert
  place::checkTables(env, "after the unknown opcodes", {first.number, second.number, 30});
  env.check(place::modify(env, second.number, 24) == fa::kDone, "modify action of rule %u", second.number);
  env.check(place::remove(env, first.number) == fa::kDone, "delete of rule %u", first.number);
  env.check(place::insert(env, first).status == fa::kDone, "insert of rule %u again", first.number);
  env.tick(200);
  keys.stop();
  place::checkTables(env, "after the commands that follow", {first.number, second.number});
}

}  // namespace tb
