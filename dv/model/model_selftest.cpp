// Reference model self-test

#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>
#include <vector>

#include "../gen/fa_rulegen.h"
#include "fa_model.h"

using namespace fa;

namespace {

unsigned passed = 0;
unsigned failed = 0;

void check(bool ok, const std::string& what) {
  if (ok) {
    ++passed;
  } else {
    ++failed;
    std::printf("  FAIL %s\n", what.c_str());
  }
}

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

Completion run(Model& model, const Command& command, uint64_t time = 0) { return model.execute(command, time); }

void write_slot(Model& model, unsigned address, const Slot& slot, bool parity_flip = false) {
  SlotBits bits = slot.pack();
  run(model, cmd_raw_slot_write(address, 0, slot_raw_word(bits, 0)));
  run(model, cmd_raw_slot_write(address, 1, slot_raw_word(bits, 1)));
  run(model, cmd_raw_slot_write(address, 2, slot_raw_word(bits, 2), parity_flip));
}

void write_tcam(Model& model, unsigned entry, const TcamEntry& fields) {
  TcamBits bits = fields.pack();
  for (unsigned word : {0u, 1u, 3u, 2u}) run(model, cmd_raw_tcam_write(entry, word, tcam_raw_word(bits, word)));
}

// Check hash values
void test_hashes() {
  std::printf("hash functions\n");
  struct Case {
    unsigned g, h0, h1;
  };
  const Case cases[] = {{0x1234, 0x26, 0x7A}, {0x00FF, 0xFF, 0xE3}, {0x8001, 0x81, 0x82}, {0xABCD, 0x66, 0x2C}};
  for (const Case& c : cases) {
    check(hash_h0(c.g) == c.h0, "h0(" + hex(c.g) + ") = " + hex(hash_h0(c.g)));
    check(hash_h1(c.g) == c.h1, "h1(" + hex(c.g) + ") = " + hex(hash_h1(c.g)));
  }
  check(gf_xtime(0x34) == 0x68, "xtime(0x34)");
  check(gf_xtime(0x80) == 0x1D, "xtime(0x80)");
}

// Check range expansion
void test_prefixes() {
  std::printf("range expansion\n");
  check(expand_range(0, 65535).size() == 1, "0-65535 gives 1 prefix");
  check(expand_range(1, 65534).size() == 30, "1-65534 gives 30 prefixes");
  check(expand_range(1024, 65535).size() == 6, "1024-65535 gives 6 prefixes");
  check(expand_range(80, 80).size() == 1 && expand_range(80, 80)[0].len == 16, "single port is one /16");

  // Cover exactly the range with disjoint prefixes
  std::mt19937_64 rng(7);
  unsigned bad = 0;
  for (unsigned trial = 0; trial < 200; ++trial) {
    unsigned a = rng() % 65536;
    unsigned b = rng() % 65536;
    if (trial % 4 == 0) b = a + rng() % 64;
    if (b > 65535) b = 65535;
    if (a > b) std::swap(a, b);
    std::vector<unsigned> cover(65536, 0);
    for (const Prefix16& prefix : expand_range(static_cast<uint16_t>(a), static_cast<uint16_t>(b))) {
      unsigned size = 1u << (16 - prefix.len);
      if (prefix.value % size != 0) ++bad;
      for (unsigned v = prefix.value; v < prefix.value + size && v < 65536; ++v) ++cover[v];
    }
    for (unsigned v = 0; v < 65536; ++v)
      if (cover[v] != ((v >= a && v <= b) ? 1u : 0u)) {
        ++bad;
        break;
      }
  }
  check(bad == 0, "200 random ranges covered exactly by aligned disjoint prefixes");
}

// Check packing against field positions and round trips
void test_packing() {
  std::printf("pack and unpack\n");
  std::mt19937_64 rng(11);

  Key key;
  key.profile = 1;
  KeyBits bits = pack_key(key);
  unsigned others = 0;
  for (unsigned i = 0; i < 344; ++i) others += bits.bit(i);
  check(bits.bit(344) && others == 0, "key profile at bit 344");
  key = Key();
  key.frame_len = 0x3FFF;
  key.sport = 0x8001;
  bits = pack_key(key);
  check(bits.get(0, 14) == 0x3FFF && bits.bit(72) && bits.bit(87) && !bits.bit(88), "key frame_len and sport bits");
  key = Key();
  key.src = {0, uint64_t{1} << 63};
  bits = pack_key(key);
  check(bits.bit(343) && !bits.bit(342), "key src_addr top at bit 343");

  unsigned bad = 0;
  for (unsigned trial = 0; trial < 1000; ++trial) {
    KeyBits random_key;
    for (auto& w : random_key.word) w = static_cast<uint32_t>(rng());
    random_key.word.back() &= (1u << (345 % 32)) - 1;
    if (pack_key(unpack_key(random_key)) != random_key) ++bad;

    uint64_t result = rng() & ((uint64_t{1} << 37) - 1);
    if (pack_result(unpack_result(result)) != result) ++bad;

    uint32_t action = static_cast<uint32_t>(rng()) & 0x7FFFFFFF;
    if (Action::unpack(action).pack() != action) ++bad;

    SlotBits slot;
    for (auto& w : slot.word) w = static_cast<uint32_t>(rng());
    if (Slot::unpack(slot).pack() != slot) ++bad;

    TcamBits entry;
    for (auto& w : entry.word) w = static_cast<uint32_t>(rng());
    entry.word.back() &= (1u << (464 % 32)) - 1;
    if (TcamEntry::unpack(entry).pack() != entry) ++bad;
  }
  check(bad == 0, "1000 random key, result, action, slot and TCAM round trips");

  Result result;
  result.permit = true;
  result.rule = 0x1FFF;
  result.error = true;
  check(pack_result(result) == ((uint64_t{1} << 36) | (0x1FFFull << 1) | 1), "result permit, rule and error bits");
  uint32_t words[2] = {static_cast<uint32_t>(pack_result(result)), static_cast<uint32_t>(pack_result(result) >> 32)};
  check(unpack_result_words(words) == result, "result from 32-bit words");

  Action action;
  action.permit = true;
  action.policer_idx = 0x3FF;
  check(action.pack() == (1u | 0x3FFu << 21), "action permit and policer_idx bits");
  check(action_word_parity_ok(action_word(action)) && !action_word_parity_ok(action_word(action, true)),
        "action word parity and flip");

  Slot slot;
  slot.state = kValid;
  slot.kind = kKindIpv6Second;
  slot.rule = 0x1ABC;
  SlotBits slot_bits = slot.pack();
  Word128 word2 = slot_raw_word(slot_bits, 2);
  check(((word2.lo >> 40) & 3) == kValid && ((word2.lo >> 42) & 3) == kKindIpv6Second &&
            ((word2.lo >> 16) & 0x1FFF) == 0x1ABC && word2.hi == 0,
        "slot word 2 holds state, kind and rule");
  check(slot_parity_ok(with_good_parity(slot_bits)), "slot parity fixed");

  TcamEntry entry;
  entry.state = kValid;
  entry.common_mask.set_bit(89, true);
  TcamBits entry_bits = entry.pack();
  check(((tcam_raw_word(entry_bits, 2).hi >> (370 - 256 - 64)) & 3) == kValid, "TCAM state in word 2");
  check(tcam_raw_word(entry_bits, 3).hi == (uint64_t{1} << (463 - 448)), "TCAM common_mask top in word 3");
}

Slot ipv4_slot(unsigned rule, unsigned action, uint32_t src, unsigned src_len, uint32_t dst, unsigned dst_len) {
  Slot slot;
  slot.state = kValid;
  slot.kind = kKindIpv4;
  slot.rule = rule;
  slot.action = action;
  slot.addr.lo = uint64_t{src} << 32 | dst;
  slot.addr_len_a = src_len;
  slot.addr_len_b = dst_len;
  return slot;
}

// Directed lookups over hand-loaded state
void test_directed_lookup() {
  std::printf("directed lookups\n");
  Model model;

  PartCfg cfg;
  cfg.enable = true;
  cfg.profile = kIpv4;
  for (unsigned j = 0; j < 16; ++j) cfg.pos[j] = static_cast<uint16_t>(48 + j);
  check(run(model, cmd_setup_partition(0, cfg)).status == kDone, "set up partition 0");
  PartCfg bad_cfg = cfg;
  bad_cfg.pos[3] = 346;
  check(run(model, cmd_setup_partition(1, bad_cfg)).status == kBadArg, "position 346 refused");

  Action permit;
  permit.permit = true;
  Action redirect;
  redirect.redirect_en = true;
  redirect.redirect_port = 9;
  Action fallback;
  fallback.cpu_copy = true;
  run(model, cmd_write_action(5, permit));
  run(model, cmd_write_action(6, redirect));
  run(model, cmd_write_default(kIpv4, true, fallback));

  // Rule 100 on 10.1.0.0/16 -> any, gathered bits are src[31:16]
  Key key;
  key.src = {0x0A010203, 0};
  key.dst = {0xC0A80001, 0};
  LookupKey lkey = build_lookup_key(key, {});
  unsigned gathered = gather(lkey.gather_space, cfg.pos);
  check(gathered == 0x0A01, "gathered source /16 is " + hex(gathered));
  unsigned address = slot_address(0, hash_h0(gathered), 1);
  write_slot(model, address, ipv4_slot(100, 5, 0x0A010000, 16, 0, 0));
  check(model.bank_occupancy(0) == 1, "BANK_OCC counts the raw slot");

  Outcome outcome = model.lookup(key);
  check(outcome.result.hit && outcome.result.rule == 100 && outcome.result.permit && !outcome.result.error,
        "IPv4 slot hit: " + to_string(outcome.result));
  Key other = key;
  other.src.lo = 0x0A020203;
  outcome = model.lookup(other);
  check(!outcome.result.hit && !outcome.result.permit, "miss takes the all-zero default");

  // A TCAM entry with a lower rule number wins
  TcamEntry entry;
  entry.state = kValid;
  entry.kind = kKindIpv4;
  entry.rule = 50;
  entry.action = 6;
  entry.lane_value.lo = 0xC0A80000;
  entry.lane_mask.lo = 0xFFFF0000;
  write_tcam(model, 4, entry);
  outcome = model.lookup(key);
  check(outcome.result.hit && outcome.result.rule == 50 && outcome.result.redirect_en, "TCAM rule 50 beats slot 100");
  check(model.tcam_occupancy() == 1, "TCAM_OCC counts the entry");

  // Equal rule numbers: slot before TCAM
  entry.rule = 100;
  write_tcam(model, 4, entry);
  outcome = model.lookup(key);
  check(outcome.result.rule == 100 && outcome.result.permit && !outcome.result.redirect_en,
        "tie goes to the slot");

  // Matched slot with bad parity gives the fail-safe action
  write_slot(model, address, ipv4_slot(100, 5, 0x0A010000, 16, 0, 0), true);
  outcome = model.lookup(key);
  check(outcome.result.error && !outcome.result.hit && outcome.result.rule == 0 && outcome.result.cpu_copy,
        "bad parity gives fail-safe: " + to_string(outcome.result));
  check(outcome.parity.valid && outcome.parity.source == kParSlot && outcome.parity.addr == address &&
            !outcome.parity.more,
        "parity report names the slot");
  Completion read = run(model, cmd_raw_slot_read(address, 2));
  check(read.parity && read.status == kDone, "raw read flags the bad slot");
  check(run(model, cmd_raw_slot_read(address, 3)).status == kBadArg, "raw read of word 3 refused");
  outcome = model.lookup(other);
  check(!outcome.result.error, "non-matching bad slot is not an error");

  // A second failing slot sets more
  unsigned bucket1 = hash_h1(gathered);
  unsigned address2 = slot_address(1, bucket1, 0);
  write_slot(model, address2, ipv4_slot(200, 5, 0, 0, 0xC0A80000, 24), true);
  outcome = model.lookup(key);
  check(outcome.parity.valid && outcome.parity.addr == address && outcome.parity.more, "two failing slots set more");
  ParityEvent scrub = model.scrub(hash_h0(gathered));
  check(scrub.valid && scrub.source == kParScrub && scrub.addr == address, "scrub finds the slot");

  // Action word parity
  write_slot(model, address, ipv4_slot(100, 5, 0x0A010000, 16, 0, 0));
  write_slot(model, address2, Slot());
  run(model, cmd_raw_tcam_write(4, 2, Word128()));
  run(model, cmd_write_action(5, permit, true));
  outcome = model.lookup(key);
  check(outcome.result.error && outcome.parity.source == kParAction && outcome.parity.addr == 5,
        "bad action word reported with its index");
  Completion action_read = run(model, cmd_read_action(5));
  check(action_read.parity && action_read.data[0] == (action_word(permit) ^ 0x80000000u), "READ_ACTION shows flip");
  run(model, cmd_write_action(5, permit));

  // Partition set up refused while occupied
  check(run(model, cmd_setup_partition(0, cfg)).status == kPartNotEmpty, "PART_NOT_EMPTY while occupied");

  // IPv6 pair needs both halves with one rule number
  PartCfg cfg6;
  cfg6.enable = true;
  cfg6.profile = kIpv6;
  for (unsigned j = 0; j < 16; ++j) cfg6.pos[j] = static_cast<uint16_t>(112 + j);
  run(model, cmd_setup_partition(1, cfg6));
  Key key6;
  key6.profile = kIpv6;
  key6.src = {0x1, 0x20010DB800000000ull};
  key6.dst = {0x2, 0x20010DB8FFFF0000ull};
  unsigned gathered6 = gather(build_lookup_key(key6, {}).gather_space, cfg6.pos);
  unsigned base6 = slot_address(2, hash_h0(gathered6), 2);
  Slot first;
  first.state = kValid;
  first.kind = kKindIpv6First;
  first.rule = 300;
  first.action = 6;
  first.addr = {0, 0x20010DB800000000ull};
  first.addr_len_a = 32;
  Slot second = first;
  second.kind = kKindIpv6Second;
  second.addr = {0, 0x20010DB8FFFF0000ull};
  second.addr_len_a = 48;
  second.state = kPending;
  write_slot(model, base6, first);
  write_slot(model, base6 + 1, second);
  check(!model.lookup(key6).result.hit, "pair with a pending half does not match");
  second.state = kValid;
  second.rule = 301;
  write_slot(model, base6 + 1, second);
  check(!model.lookup(key6).result.hit, "pair with different rule numbers does not match");
  second.rule = 300;
  write_slot(model, base6 + 1, second, true);
  outcome = model.lookup(key6);
  check(outcome.result.error && outcome.parity.addr == base6 + 1 && !outcome.parity.more,
        "pair with bad second half reports the odd slot");
  write_slot(model, base6 + 1, second);
  outcome = model.lookup(key6);
  check(outcome.result.hit && outcome.result.rule == 300 && outcome.result.redirect_en, "IPv6 pair hit");
  Key key6_off = key6;
  key6_off.dst.hi ^= uint64_t{1} << 16;
  check(!model.lookup(key6_off).result.hit, "IPv6 destination outside /48 misses");

  // Equal rule numbers in two slots: the lower bank wins
  Model tie;
  run(tie, cmd_setup_partition(0, cfg));
  run(tie, cmd_write_action(5, permit));
  run(tie, cmd_write_action(6, redirect));
  write_slot(tie, slot_address(1, hash_h1(gathered), 0), ipv4_slot(40, 6, 0x0A010000, 16, 0, 0));
  write_slot(tie, slot_address(0, hash_h0(gathered), 3), ipv4_slot(40, 5, 0x0A010000, 16, 0, 0));
  outcome = tie.lookup(key);
  check(outcome.result.rule == 40 && outcome.result.permit && !outcome.result.redirect_en, "tie goes to bank 0");

  // A partition of the other profile is not probed
  PartCfg other_profile = cfg;
  other_profile.profile = kIpv6;
  run(tie, cmd_setup_partition(1, other_profile));
  write_slot(tie, slot_address(2, hash_h0(gathered), 0), ipv4_slot(20, 6, 0x0A010000, 16, 0, 0));
  check(tie.lookup(key).result.rule == 40, "IPv4 slot in an IPv6 partition never matches");
  other_profile.profile = kIpv4;
  check(run(tie, cmd_setup_partition(1, other_profile)).status == kPartNotEmpty, "occupied partition refused");
  other_profile.enable = false;
  Model fresh;
  run(fresh, cmd_setup_partition(1, other_profile));
  write_slot(fresh, slot_address(2, hash_h0(gathered), 0), ipv4_slot(20, 6, 0x0A010000, 16, 0, 0));
  check(!fresh.lookup(key).result.hit, "disabled partition never matches");
}

// Raw command round trips and parity status recording
void test_raw_commands() {
  std::printf("raw commands and parity status\n");
  Model model;
  Word128 ones = ~Word128();

  run(model, cmd_raw_tcam_write(9, 3, ones));
  Completion read = run(model, cmd_raw_tcam_read(9, 3));
  check(read.data[0] == 0xFFFFFFFF && read.data[1] == 0xFFFFFFFF && read.data[2] == 0xFFFF && read.data[3] == 0,
        "TCAM word 3 keeps bits 463:384 only");
  check(model.tcam_occupancy() == 0, "TCAM entry with empty state not counted");
  run(model, cmd_raw_tcam_write(9, 2, ones));
  check(model.tcam_occupancy() == 1, "TCAM entry counted once state is written");

  RangeCfg cfg{kRangeFrameLen, 64, 1518, 3};
  run(model, cmd_raw_range_write(15, cfg));
  read = run(model, cmd_raw_range_read(15));
  check(read.data[0] == (64u | 1518u << 16) && read.data[1] == (3u | 3u << 16), "range checker round trip");
  Key key;
  key.frame_len = 1518;
  check(build_lookup_key(key, model.ranges()).common.get(74 + 15, 1) == 1, "frame length 1518 hits checker 15");

  run(model, cmd_raw_dir_write(4000, 0x7FFFFFFFFull));
  read = run(model, cmd_raw_dir_read(4000));
  check(read.data[0] == 0xFFFFFFFF && read.data[1] == 7, "directory entry round trip");
  check(run(model, cmd_delete(4000)).placement_dependent, "delete of a raw directory entry is placement dependent");

  unsigned address = slot_address(3, 17, 2);
  run(model, cmd_raw_slot_write(address, 2, ones));
  read = run(model, cmd_raw_slot_read(address, 2));
  check(!read.parity && read.data[2] == 0 && read.data[3] == 0 && (read.data[1] & 0x7FFFFFFF) == 0x7FFFFFFF,
        "slot word 2 write keeps 64 bits with fresh parity");
  check(model.bank_occupancy(3) == 1, "slot with state 3 counted");
  run(model, cmd_raw_slot_write(address, 0, ones, true));
  check(run(model, cmd_raw_slot_read(address, 0)).parity, "flip leaves the slot with bad parity");

  // First event is kept, later ones set MORE only
  run(model, cmd_raw_slot_write(slot_address(5, 17, 0), 1, ones, true));
  ParityEvent scrub = model.scrub(17);
  check(scrub.valid && scrub.more && scrub.addr == address && scrub.source == kParScrub, "scrub sees two slots");
  check(!model.scrub(18).valid, "clean bucket reports nothing");
  model.record_parity({true, false, kParAction, 12});
  model.record_parity(scrub);
  check(model.par_status() == (1u | 2u | kParAction << 2) && model.par_addr() == 12 && model.par_count() == 2,
        "second event sets MORE and keeps the first");
  model.clear_parity_status();
  model.record_parity(scrub);
  check(model.par_status() == (1u | 2u | kParScrub << 2) && model.par_addr() == address && model.par_count() == 3,
        "event after clear is recorded with its own MORE");
}

// RFC 2698 colors on hand-worked cases
void test_policers() {
  std::printf("policers\n");
  Model model;
  Action metered;
  metered.permit = true;
  metered.policer_en = true;
  metered.policer_idx = 3;
  run(model, cmd_write_default(kIpv4, false, metered));

  Key key;
  key.frame_len = 1500;
  check(model.process(key, 10).result.color == kRed, "unwritten policer colors red");
  key.frame_len = 0;
  check(model.process(key, 11).result.color == kGreen, "unwritten policer colors a zero-length frame green");
  key.frame_len = 1500;

  // CIR 1 byte per cycle, PIR 2, CBS = PBS = 1500
  const uint32_t one = 1u << 24;
  check(run(model, cmd_write_policer(3, false, one, 2 * one, 1500, 1500), 0).status == kDone, "write policer");
  check(model.process(key, 10000).result.color == kGreen, "first 1500-byte frame after idle is green");
  check(model.process(key, 10001).result.color == kRed, "back-to-back frame is red (Tp = 2 bytes)");
  check(model.policer(3).tc == one && model.policer(3).tp == 2 * uint64_t{one}, "buckets hold one cycle of refill");

  // PBS 3000 leaves peak tokens, so the second frame is yellow
  run(model, cmd_write_policer(3, false, one, 2 * one, 1500, 3000), 0);
  check(model.process(key, 20000).result.color == kGreen, "green after idle with PBS 3000");
  check(model.process(key, 20001).result.color == kYellow, "back-to-back frame is yellow (Tc = 1 byte)");
  Completion read = run(model, cmd_read_policer(3), 20001);
  uint64_t tc = read.data[0] | uint64_t{read.data[1]} << 32;
  uint64_t tp = read.data[2] | uint64_t{read.data[3]} << 32;
  check(tc == one && tp == 2 * uint64_t{one}, "read policer Tc " + hex(tc) + " Tp " + hex(tp));
  read = run(model, cmd_read_policer(3), 20101);
  tc = read.data[0] | uint64_t{read.data[1]} << 32;
  check(tc == 101 * uint64_t{one}, "read policer refreshes Tc by 100 cycles");

  // Idle longer than the clamp refills to the burst
  check(model.process(key, 20001 + (uint64_t{1} << 40)).result.color == kGreen, "long idle refills");

  // Color-aware: pre-color red from the DSCP map wins
  run(model, cmd_write_policer(3, true, one, 2 * one, 1500, 3000), 30000);
  run(model, cmd_write_dscp_color(46, kRed));
  key.dscp = 46;
  check(model.process(key, 30005).result.color == kRed, "color-aware pre-color red");
  key.dscp = 0;
  check(model.process(key, 30006).result.color == kGreen, "color-aware pre-color 0 is green");

  // Refused configurations
  check(run(model, cmd_write_policer(4, false, 2 * one, one, 1500, 1500)).status == kBadArg, "PIR < CIR refused");
  check(run(model, cmd_write_policer(4, false, one, one, 0, 1500)).status == kBadArg, "CBS 0 refused");
  check(run(model, cmd_write_policer(4, false, 1, 1, 1u << 20, 1u << 20)).status == kBadArg,
        "burst that cannot fill within the clamp refused");
  check(run(model, cmd_write_policer(4, false, 0, one, 1, 1)).status == kBadArg, "CIR 0 refused");
}

// Counters, saturation and read-and-clear
void test_counters() {
  std::printf("counters\n");
  Model model;
  PartCfg cfg;
  cfg.enable = true;
  for (unsigned j = 0; j < 16; ++j) cfg.pos[j] = static_cast<uint16_t>(j);
  run(model, cmd_setup_partition(0, cfg));
  Key key;
  key.dst = {0x1234, 0};
  key.frame_len = 9000;
  write_slot(model, slot_address(0, hash_h0(0x1234), 0), ipv4_slot(77, 1, 0, 0, 0x1234, 32));

  const uint64_t almost = ~uint64_t{0} - 1;
  run(model, cmd_raw_cnt_write(77, almost, almost, false, false));
  Outcome outcome = model.process(key, 1);
  check(outcome.result.hit && outcome.counter_sat, "hit at 2^64-2 saturates");
  Completion read = run(model, cmd_read_counter(77, true));
  check(read.data[0] == 0xFFFFFFFF && read.data[1] == 0xFFFFFFFF && read.data[2] == 0xFFFFFFFF &&
            read.data[3] == 0xFFFFFFFF && read.sat_packets && read.sat_bytes,
        "read-and-clear returns both counts at 2^64-1 with both flags");
  model.process(key, 2);
  read = run(model, cmd_read_counter(77, false));
  check(read.data[0] == 1 && read.data[2] == 9000 && !read.sat_packets && !read.sat_bytes,
        "counting restarts from zero");

  // Bad counter parity sets the flag and an event, counting goes on
  run(model, cmd_raw_cnt_write(77, 5, 500, false, false, true));
  outcome = model.process(key, 3);
  check(outcome.counter_parity.valid && outcome.counter_parity.source == kParCounter &&
            outcome.counter_parity.addr == 77,
        "counter parity event");
  read = run(model, cmd_read_counter(77, false));
  check(read.parity && read.data[0] == 6 && read.data[2] == 9500, "parity flag sticky and count goes on");
  check((model.par_status() & 1) && ((model.par_status() >> 2) & 3) == kParCounter && model.par_addr() == 77,
        "PAR_STATUS records the counter event");

  // Errors never count
  run(model, cmd_write_action(1, Action(), true));
  model.process(key, 4);
  read = run(model, cmd_read_counter(77, false));
  check(read.data[0] == 6, "error result adds no hit");

  // Results counted outside a lookup
  Result taken;
  taken.hit = true;
  taken.rule = 77;
  model.count_result(taken, 100);
  taken.error = true;
  model.count_result(taken, 100);
  read = run(model, cmd_read_counter(77, false));
  check(read.data[0] == 7 && read.data[2] == 9600, "a taken hit counts and an error result does not");
}

// Engine commands at rule level
void test_engine_commands() {
  std::printf("engine commands\n");
  Model model;
  Rule rule;
  rule.number = 10;
  rule.action = 3;
  rule.src = {0x0A000000, 0};
  rule.src_len = 8;
  rule.sport_low = 1;
  rule.sport_high = 65534;
  check(run(model, cmd_insert(rule)).status == kDone, "insert with 1-65534");
  Completion range = run(model, cmd_raw_range_read(0));
  check(range.data[0] == (1u | 65534u << 16) && range.data[1] == (kRangeSport | 1u << 16), "checker 0 takes the range");
  check(run(model, cmd_insert(rule)).status == kRuleExists, "duplicate refused");

  Rule bad = rule;
  bad.number = 11;
  bad.src_len = 33;
  check(run(model, cmd_insert(bad)).status == kBadArg, "IPv4 length 33 refused");
  bad.src_len = 8;
  bad.dport_low = 9;
  bad.dport_high = 8;
  check(run(model, cmd_insert(bad)).status == kBadArg, "inverted range refused");

  Rule shared = rule;
  shared.number = 12;
  run(model, cmd_insert(shared));
  check((run(model, cmd_raw_range_read(0)).data[1] >> 16) == 2, "identical range shares the checker");

  // Use up the checkers
  unsigned done = 0;
  unsigned no_range = 0;
  for (unsigned i = 0; i < 16; ++i) {
    Rule ranged;
    ranged.number = 100 + i;
    ranged.dport_low = static_cast<uint16_t>(1 + i);
    ranged.dport_high = static_cast<uint16_t>(60000 + i);
    unsigned status = run(model, cmd_insert(ranged)).status;
    done += status == kDone;
    no_range += status == kNoRange;
  }
  check(done == 15 && no_range == 1, "sixteenth checker request gets NO_RANGE");

  Key key;
  key.src = {0x0A0B0C0D, 0};
  key.sport = 65535;
  key.dport = 70;
  Outcome outcome = model.lookup(key);
  check(outcome.result.hit && outcome.result.rule == 100, "rule 100 hits dport 70: " + to_string(outcome.result));
  key.sport = 5;
  check(model.lookup(key).result.rule == 10, "rule 10 hits sport 5");

  check(run(model, cmd_delete(10)).status == kDone, "delete");
  check(run(model, cmd_delete(10)).status == kRuleNotFound, "second delete not found");
  check(model.lookup(key).result.rule == 12, "rule 12 takes over");
  run(model, cmd_delete(12));
  check(run(model, cmd_raw_range_read(0)).data[1] == 0, "checker released to off");
  check(run(model, cmd_modify_action(100, 7)).status == kDone, "modify action");
  check(model.installed_rules().at(100).action == 7, "modify action stored");
  check(run(model, cmd_modify_action(999, 7)).status == kRuleNotFound, "modify unknown rule");

  Command unknown;
  unknown.opcode = 0x42;
  check(run(model, unknown).status == kBadArg, "unknown opcode");

  ModelOptions partial_design;
  partial_design.engine_commands = false;
  partial_design.counter_commands = false;
  Model now(partial_design);
  check(run(now, cmd_insert(rule)).status == kBadArg && run(now, cmd_read_counter(1, true)).status == kBadArg,
        "unbuilt commands refused when asked");
  partial_design.counter_commands = true;
  Model counting(partial_design);
  check(run(counting, cmd_insert(rule)).status == kBadArg && run(counting, cmd_read_counter(1, true)).status == kDone,
        "counter commands run without the engine");
}

// Placed table against the rule list
struct SetResult {
  unsigned mismatches = 0;
};

void test_placement(RuleStyle style, unsigned count, uint64_t seed, double ipv6_share, unsigned keys) {
  auto start = std::chrono::steady_clock::now();
  GenOptions options;
  options.style = style;
  options.count = count;
  options.seed = seed;
  options.ipv6_share = ipv6_share;
  RuleSet set = generate_rules(options);
  std::array<PartCfg, kNumPartitions> parts = plan_partitions(set.rules);
  Placement placement = place_rules(set.rules, parts, set.actions);

  Model model;
  unsigned refused = 0;
  for (const Command& command : placement.commands)
    if (model.execute(command).status != kDone) ++refused;

  std::vector<Rule> placed;
  std::vector<bool> dropped(kNumRules, false);
  for (unsigned number : placement.unplaced) dropped[number] = true;
  for (const Rule& rule : set.rules)
    if (!dropped[rule.number]) placed.push_back(rule);

  unsigned occupancy = 0;
  for (unsigned bank = 0; bank < kNumBanks; ++bank) occupancy += model.bank_occupancy(bank);

  // Compare lookups with the linear search
  KeyGenerator generator(seed * 7919 + 1);
  unsigned mismatches = 0;
  unsigned hits = 0;
  for (unsigned i = 0; i < keys; ++i) {
    Key key = generator.draw(placed, 0.6, 0.3);
    Result expected = linear_search(placed, key, set.actions);
    Result got = model.lookup(key).result;
    hits += expected.hit;
    if (got != expected) {
      if (mismatches < 3)
        std::printf("    key %s\n    placed %s\n    linear %s\n", to_string(key).c_str(), to_string(got).c_str(),
                    to_string(expected).c_str());
      ++mismatches;
    }
  }

  double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
  std::printf("  %-8s seed %llu: %u rules, %u placed (%u slots for %u rules, %.1f%% of 8192; TCAM %u entries for %u "
              "rules; %u checkers), %u unplaced, %u keys (%u hits), %.1fs\n",
              style_name(style), static_cast<unsigned long long>(seed), count, placement.rules_placed,
              placement.slots_used, placement.slot_rules, 100.0 * placement.slots_used / 8192, placement.tcam_entries,
              placement.tcam_rules, placement.ranges_used, static_cast<unsigned>(placement.unplaced.size()), keys,
              hits, seconds);
  std::printf("    %u copies, %u rules without a partition, %u with full buckets, ", placement.copies,
              placement.no_partition, placement.buckets_full);
  if (placement.unplaced.empty())
    std::printf("no rule refused\n");
  else
    std::printf("first refusal after %u rules at %u slots (%.1f%%)\n", placement.first_refused,
                placement.slots_at_first_refusal, 100.0 * placement.slots_at_first_refusal / 8192);
  std::string name = std::string(style_name(style)) + " seed " + std::to_string(seed);
  check(refused == 0, name + ": load commands all DONE");
  check(occupancy == placement.slots_used, name + ": BANK_OCC sum matches slots used");
  check(model.tcam_occupancy() == placement.tcam_entries, name + ": TCAM_OCC matches");
  check(mismatches == 0, name + ": " + std::to_string(mismatches) + " lookups differ from linear search");
  check(hits > keys / 2, name + ": most drawn keys hit");

  // Corrupt one placed slot and expect the comparison to notice
  if (style == RuleStyle::kAcl && placement.slots_used > 0) {
    unsigned victim = 0;
    while (victim < 8192 && Slot::unpack(model.slot_at(victim)).state != kValid) ++victim;
    Slot slot = Slot::unpack(model.slot_at(victim));
    unsigned victim_rule = slot.rule;
    slot.action = (slot.action + 1) % kNumActions;
    SlotBits bits = with_good_parity(slot.pack());
    model.execute(cmd_raw_slot_write(victim, 2, slot_raw_word(bits, 2)));
    const Rule* target = nullptr;
    for (const Rule& rule : placed)
      if (rule.number == victim_rule) target = &rule;
    unsigned noticed = 0;
    for (unsigned i = 0; target && i < 2000; ++i) {
      Key key = generator.hit(*target);
      Result expected = linear_search(placed, key, set.actions);
      if (model.lookup(key).result != expected) ++noticed;
    }
    check(noticed > 0 || set.actions.table[slot.action] == set.actions.table[(slot.action + kNumActions - 1) % kNumActions],
          name + ": a corrupted slot is noticed");
  }
}

// Everything in the TCAM when no partition is enabled
void test_tcam_only(uint64_t seed) {
  GenOptions options;
  options.style = RuleStyle::kFirewall;
  options.count = 60;
  options.seed = seed;
  options.ipv6_share = 0.4;
  RuleSet set = generate_rules(options);
  std::array<PartCfg, kNumPartitions> parts{};
  Placement placement = place_rules(set.rules, parts, set.actions);
  Model model;
  for (const Command& command : placement.commands) model.execute(command);

  std::vector<bool> dropped(kNumRules, false);
  for (unsigned number : placement.unplaced) dropped[number] = true;
  std::vector<Rule> placed;
  unsigned ipv6 = 0;
  for (const Rule& rule : set.rules)
    if (!dropped[rule.number]) {
      placed.push_back(rule);
      ipv6 += rule.profile;
    }

  KeyGenerator generator(seed);
  unsigned mismatches = 0;
  for (unsigned i = 0; i < 4000; ++i) {
    Key key = generator.draw(placed, 0.9);
    if (model.lookup(key).result != linear_search(placed, key, set.actions)) ++mismatches;
  }
  std::printf("  TCAM only seed %llu: %u rules (%u IPv6) in %u entries\n", static_cast<unsigned long long>(seed),
              placement.tcam_rules, ipv6, placement.tcam_entries);
  check(placement.slot_rules == 0 && placement.tcam_rules == placed.size() && ipv6 > 0, "TCAM holds every placed rule");
  check(model.tcam_occupancy() == placement.tcam_entries, "TCAM_OCC matches the entries written");
  check(mismatches == 0, "TCAM lookups equal linear search, " + std::to_string(mismatches) + " differ");
}

// Insert at rule level matches the linear search too
void test_insert_list(uint64_t seed) {
  GenOptions options;
  options.style = RuleStyle::kFirewall;
  options.count = 600;
  options.seed = seed;
  options.ipv6_share = 0.3;
  RuleSet set = generate_rules(options);
  Model model;
  for (unsigned i = 0; i < kNumActions; ++i) model.execute(cmd_write_action(i, set.actions.table[i]));
  for (unsigned profile = 0; profile < 2; ++profile)
    model.execute(cmd_write_default(profile, false, set.actions.default_action[profile]));

  std::vector<Rule> installed;
  for (const Rule& rule : set.rules) {
    unsigned status = model.execute(cmd_insert(rule)).status;
    if (status == kDone) installed.push_back(rule);
  }
  KeyGenerator generator(seed);
  unsigned mismatches = 0;
  for (unsigned i = 0; i < 4000; ++i) {
    Key key = generator.draw(set.rules, 0.8);
    if (model.lookup(key).result != linear_search(installed, key, set.actions)) ++mismatches;
  }
  std::printf("  insert list seed %llu: %zu of %zu inserted\n", static_cast<unsigned long long>(seed),
              installed.size(), set.rules.size());
  check(installed.size() + 16 >= set.rules.size() / 2, "most inserts succeed");
  check(mismatches == 0, "inserted list equals linear search, " + std::to_string(mismatches) + " differ");
}

}  // namespace

int main(int argc, char** argv) {
  unsigned keys = argc > 1 ? static_cast<unsigned>(std::strtoul(argv[1], nullptr, 0)) : 20000;

  test_hashes();
  test_prefixes();
  test_packing();
  test_directed_lookup();
  test_raw_commands();
  test_policers();
  test_counters();
  test_engine_commands();

  std::printf("insert at rule level\n");
  test_insert_list(3);

  std::printf("placement against linear search\n");
  test_tcam_only(5);
  test_tcam_only(6);
  for (RuleStyle style : {RuleStyle::kAcl, RuleStyle::kFirewall, RuleStyle::kIpChain}) {
    for (uint64_t seed : {1ull, 2ull, 3ull}) test_placement(style, 2000, seed, 0.15, keys / 4);
    test_placement(style, 8192, 11, 0.1, keys);
  }

  std::printf("%u passed, %u failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
