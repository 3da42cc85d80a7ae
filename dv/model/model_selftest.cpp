// Reference model self-test

#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "../gen/fa_rulegen.h"
#include "fa_ecc_matrix.h"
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

// Two flipped check bits make a word uncorrectable, as a parity error was
constexpr unsigned kTwoChecks = 3;

void write_slot(Model& model, unsigned address, const Slot& slot, bool uncorrectable = false) {
  SlotBits bits = encode_slot(slot.pack());
  run(model, cmd_raw_slot_write(address, 0, slot_raw_word(bits, 0)));
  run(model, cmd_raw_slot_write(address, 1, slot_raw_word(bits, 1)));
  run(model, cmd_raw_slot_write(address, 2, slot_raw_word(bits, 2)));
  if (!uncorrectable) return;
  Word128 word = slot_raw_word(model.slot_at(address), 2);
  word.lo ^= uint64_t{kTwoChecks} << 54;
  run(model, cmd_raw_slot_write(address, 2, word, true));
}

unsigned action_check(const Action& action) { return static_cast<unsigned>(action_word(action) >> kActionW); }

Command spoil_slot(const Model& model, unsigned address) {
  Word128 word = slot_raw_word(model.slot_at(address), 2);
  word.lo ^= uint64_t{kTwoChecks} << 54;
  return cmd_raw_slot_write(address, 2, word, true);
}

Command bad_action(unsigned index, const Action& action) {
  return cmd_write_action(index, action, true, action_check(action) ^ kTwoChecks);
}

Command bad_directory(unsigned rule, uint64_t entry) {
  return cmd_raw_dir_write(rule, entry, true, static_cast<unsigned>(dir_word(entry) >> kDirEntryW) ^ kTwoChecks);
}

Command bad_link(unsigned address, uint32_t link) {
  return cmd_raw_link_write(address, false, link, true, static_cast<unsigned>(link_word(link) >> kLinkW) ^ kTwoChecks);
}

Command bad_counter(unsigned rule, uint64_t packets, uint64_t bytes) {
  CounterWords stored = encode_counter({packets, bytes, false, false, false});
  stored.packet_check ^= kTwoChecks;
  return cmd_raw_cnt_write_raw(rule, stored);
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
  for (unsigned i = 0; i < 363; ++i) others += bits.bit(i);
  check(bits.bit(363) && !bits.bit(364) && others == 0, "key profile bit 0 at bit 363");
  key.profile = kMac;
  key.ethertype = 0x8001;
  key.pcp = 5;
  bits = pack_key(key);
  check(bits.get(363, 2) == 2 && bits.get(347, 16) == 0x8001 && bits.get(344, 3) == 5 &&
            bits.get(0, 344) == 0 && bits.get(64, 64) == 0 && bits.get(128, 64) == 0 && bits.get(192, 64) == 0 &&
            bits.get(256, 64) == 0 && bits.get(320, 24) == 0,
        "key profile at 364:363, ethertype at 362:347, pcp at 346:344");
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
    random_key.word.back() &= (1u << (kKeyW % 32)) - 1;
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
  check(action_word_status(action_word(action)) == kEccClean &&
            action_word_status(action_word(action) ^ uint64_t{1} << 31) == kEccCorrected &&
            action_word_status(action_word(action) ^ uint64_t{3} << 31) == kEccUncorrectable,
        "action word clean, one and two check bits flipped");

  Slot slot;
  slot.state = kValid;
  slot.kind = kKindIpv6Second;
  slot.rule = 0x1ABC;
  SlotBits slot_bits = slot.pack();
  Word128 word2 = slot_raw_word(slot_bits, 2);
  check(((word2.lo >> 40) & 3) == kValid && ((word2.lo >> 42) & 3) == kKindIpv6Second &&
            ((word2.lo >> 16) & 0x1FFF) == 0x1ABC && word2.hi == 0,
        "slot word 2 holds state, kind and rule");
  check(slot_status(encode_slot(slot_bits)) == kEccClean, "encoded slot decodes clean");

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
  bad_cfg.pos[3] = 380;
  check(run(model, cmd_setup_partition(1, bad_cfg)).status == kBadArg, "position 380 refused");
  bad_cfg.pos[3] = 379;
  Model spare;
  check(run(spare, cmd_setup_partition(1, bad_cfg)).status == kDone, "position 379 taken");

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
  check(outcome.unc.valid && outcome.unc.source == kSrcSlot && outcome.unc.addr == address && !outcome.unc.more,
        "uncorrectable event names the slot");
  Completion read = run(model, cmd_raw_slot_read(address, 2));
  check(read.uncorrectable && read.status == kDone, "raw read flags the bad slot");
  check(run(model, cmd_raw_slot_read(address, 3)).status == kBadArg, "raw read of word 3 refused");
  outcome = model.lookup(other);
  check(!outcome.result.error, "non-matching bad slot is not an error");

  // A second failing slot sets more
  unsigned bucket1 = hash_h1(gathered);
  unsigned address2 = slot_address(1, bucket1, 0);
  write_slot(model, address2, ipv4_slot(200, 5, 0, 0, 0xC0A80000, 24), true);
  outcome = model.lookup(key);
  check(outcome.unc.valid && outcome.unc.addr == address && outcome.unc.more, "two failing slots set more");
  ScrubRead scrub = model.peek_scrub(hash_h0(gathered));
  check(scrub.unc.valid && scrub.unc.source == kSrcScrubSlot && scrub.unc.addr == address, "scrub finds the slot");

  // Action word parity
  write_slot(model, address, ipv4_slot(100, 5, 0x0A010000, 16, 0, 0));
  write_slot(model, address2, Slot());
  run(model, cmd_raw_tcam_write(4, 2, Word128()));
  run(model, bad_action(5, permit));
  outcome = model.lookup(key);
  check(outcome.result.error && outcome.unc.source == kSrcAction && outcome.unc.addr == 5,
        "bad action word reported with its index");
  Completion action_read = run(model, cmd_read_action(5));
  check(action_read.uncorrectable && action_read.data[0] == permit.pack() &&
            action_read.data[1] == (action_check(permit) ^ kTwoChecks),
        "READ_ACTION shows the stored bits");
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
  check(outcome.result.error && outcome.unc.addr == base6 + 1 && !outcome.unc.more,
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
  check(read.data[0] == 0xFFFFFFFF && read.data[1] == 0xFFFFFFFF && read.data[2] == 0xFFFFFFFF &&
            read.data[3] == 0xFFFFFFFF,
        "TCAM word 3 keeps bits 511:384");
  run(model, cmd_raw_tcam_write(9, 4, ones));
  read = run(model, cmd_raw_tcam_read(9, 4));
  check(read.data[0] == 0x000FFFFF && read.data[1] == 0 && read.data[2] == 0 && read.data[3] == 0,
        "TCAM word 4 keeps bits 531:512 only");
  check(model.tcam_occupancy() == 0, "TCAM entry with empty state not counted");
  run(model, cmd_raw_tcam_write(9, 2, ones));
  check(model.tcam_occupancy() == 1, "TCAM entry counted once state is written");

  RangeCfg cfg{kRangeFrameLen, 64, 1518, 0x3FFF};
  run(model, cmd_raw_range_write(15, cfg));
  read = run(model, cmd_raw_range_read(15));
  check(read.data[0] == (64u | 1518u << 16) && read.data[1] == (3u | 0x3FFFu << 16),
        "range checker round trip with a 14-bit count");
  cfg.ref_count = 3;
  run(model, cmd_raw_range_write(15, cfg));
  Key key;
  key.frame_len = 1518;
  check(build_lookup_key(key, model.ranges()).common.get(74 + 15, 1) == 1, "frame length 1518 hits checker 15");

  run(model, cmd_raw_dir_write(4000, 0x7FFFFFFFFFull));
  read = run(model, cmd_raw_dir_read(4000));
  check(read.data[0] == 0xFFFFFFFF && read.data[1] == 0x7F &&
            read.data[2] == (dir_word(0x7FFFFFFFFFull) >> kDirEntryW) && !read.uncorrectable && !read.corrected,
        "39-bit directory entry round trip with computed check bits");
  Completion forged = run(model, cmd_delete(4000));
  check(forged.status == kEcc && forged.data[0] == (kErrMismatch << 16 | 0x1FFF),
        "delete through a head in TCAM entry 0x1FFF is a mismatch");
  check(run(model, cmd_raw_dir_read(4000)).data[1] == 0x7F, "the failed delete leaves the entry");
  DirEntry forged_entry;
  forged_entry.used = true;
  forged_entry.sport_range = forged_entry.dport_range = forged_entry.len_range = 0x1F;
  run(model, cmd_raw_dir_write(4000, forged_entry.pack()));
  forged = run(model, cmd_delete(4000));
  check(forged.status == kDone && run(model, cmd_raw_dir_read(4000)).data[0] == 0,
        "delete of an entry with no copies frees it");
  check(run(model, cmd_raw_range_read(15)).data[0] == 0 && run(model, cmd_raw_range_read(15)).data[1] == 0,
        "the entry names checker 15 three times: count 3 falls to 0 and the checker is off");
  run(model, cmd_raw_range_write(14, {kRangeDport, 10, 20, 0}));
  DirEntry stale;
  stale.used = true;
  stale.dport_range = 0x1E;
  run(model, cmd_raw_dir_write(4001, stale.pack()));
  run(model, cmd_delete(4001));
  check(run(model, cmd_raw_range_read(14)).data[0] == 0 && run(model, cmd_raw_range_read(14)).data[1] == 0,
        "releasing a checker at count 0 leaves 0 and writes it off");

  unsigned address = slot_address(3, 17, 2);
  run(model, cmd_raw_slot_write(address, 2, ones));
  read = run(model, cmd_raw_slot_read(address, 2));
  check(!read.uncorrectable && !read.corrected && read.data[2] == 0 && read.data[3] == 0 &&
            read.data[1] == (0xFFFFFFFFu & ~(0x3FFu << 22)) + (encode_slot(model.slot_data(address)).get(310, 10) << 22),
        "encoded slot word 2 write keeps the data bits and computes the check bits");
  check(model.bank_occupancy(3) == 1, "slot with state 3 counted");
  Word128 twice = slot_raw_word(model.slot_at(address), 0);
  twice.lo ^= 0x11;
  run(model, cmd_raw_slot_write(address, 0, twice, true));
  check(run(model, cmd_raw_slot_read(address, 0)).uncorrectable, "two raw flips leave the slot uncorrectable");

  // First event is kept, later ones set MORE only
  write_slot(model, slot_address(5, 17, 0), Slot(), true);
  ScrubRead scrub = model.peek_scrub(17);
  check(scrub.unc.valid && scrub.unc.more && scrub.unc.addr == address && scrub.unc.source == kSrcScrubSlot,
        "scrub sees two slots");
  check(!model.peek_scrub(18).unc.valid, "clean bucket reports nothing");
  model.record_uncorrectable({true, false, kSrcAction, 12});
  model.record_uncorrectable(scrub.unc);
  check(model.ecc_status() == (1u | 2u | kSrcAction << 2) && model.unc_addr() == 12 && model.unc_count() == 2,
        "second event sets MORE and keeps the first");
  model.clear_ecc_status(true, false);
  model.record_uncorrectable(scrub.unc);
  check(model.ecc_status() == (1u | 2u | kSrcScrubSlot << 2) && model.unc_addr() == address &&
            model.unc_count() == 3,
        "event after clear is recorded with its own MORE");
  check(model.cor_count() == 0 && (model.ecc_status() >> 8) == 0, "the corrected class is apart");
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

  // An uncorrectable counter sets the flag and an event, counting goes on
  run(model, bad_counter(77, 5, 500));
  outcome = model.process(key, 3);
  check(outcome.counter_unc.valid && outcome.counter_unc.source == kSrcCounter && outcome.counter_unc.addr == 77,
        "counter uncorrectable event");
  read = run(model, cmd_read_counter(77, false));
  check(read.uncorrectable && read.data[0] == 6 && read.data[2] == 9500, "error flag sticky and count goes on");
  check((model.ecc_status() & 1) && ((model.ecc_status() >> 2) & 7) == kSrcCounter && model.unc_addr() == 77,
        "ECC_STATUS records the counter event");

  // Errors never count
  run(model, bad_action(1, Action()));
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

// Engine commands: argument checks and unbuilt options
void test_engine_commands() {
  std::printf("engine commands\n");
  Model model;
  Rule rule;
  rule.number = 10;
  rule.action = 3;
  rule.src = {0x0A000000, 0};
  rule.src_len = 8;
  check(run(model, cmd_insert(rule)).status == kDone, "insert into the empty TCAM");
  check(run(model, cmd_insert(rule)).status == kRuleExists, "duplicate refused");
  check(model.last_insert().status == kRuleExists && model.last_insert().where == InsertWhere::kNone,
        "duplicate leaves no placement");

  Rule bad = rule;
  bad.number = 11;
  bad.src_len = 33;
  check(run(model, cmd_insert(bad)).status == kBadArg, "IPv4 length 33 refused");
  bad.src_len = 8;
  bad.dport_low = 9;
  bad.dport_high = 8;
  check(run(model, cmd_insert(bad)).status == kBadArg, "inverted range refused");
  bad.dport_low = 0;
  bad.dport_high = 65535;
  bad.frame_len_low = 2000;
  bad.frame_len_high = 1000;
  check(run(model, cmd_insert(bad)).status == kBadArg, "inverted frame length range refused");
  bad = rule;
  bad.number = 11;
  bad.profile = kIpv6;
  bad.src_len = 128;
  bad.dst_len = 129;
  check(run(model, cmd_insert(bad)).status == kBadArg, "IPv6 length 129 refused");
  check(run(model, cmd_raw_dir_read(11)).data[0] == 0 && model.tcam_occupancy() == 1, "refusals change nothing");

  check(run(model, cmd_delete(999)).status == kRuleNotFound, "delete of a free entry");
  check(run(model, cmd_modify_action(999, 7)).status == kRuleNotFound, "modify of a free entry");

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

Rule any_rule(unsigned number, unsigned action = 1) {
  Rule rule;
  rule.number = number;
  rule.action = action;
  return rule;
}

PartCfg partition_of(unsigned profile, const std::vector<uint16_t>& positions) {
  PartCfg cfg;
  cfg.enable = true;
  cfg.profile = profile;
  for (unsigned j = 0; j < kGatherBits; ++j) cfg.pos[j] = positions[j];
  return cfg;
}

std::vector<uint16_t> span(uint16_t first, unsigned count) {
  std::vector<uint16_t> positions;
  for (unsigned i = 0; i < count; ++i) positions.push_back(static_cast<uint16_t>(first + i));
  return positions;
}

DirEntry dir_of(Model& model, unsigned rule) {
  Completion read = run(model, cmd_raw_dir_read(rule));
  return DirEntry::unpack(read.data[0] | uint64_t(read.data[1] & 0x7F) << 32);
}

unsigned port_field(const TcamEntry& entry, unsigned lsb, bool mask) {
  return static_cast<unsigned>((mask ? entry.common_mask : entry.common_value).get(lsb, 16));
}

// A host rule that partition 0 of test_checkers takes with one copy per g
Rule host_rule(unsigned number) {
  Rule rule = any_rule(number);
  rule.dst = {0x0A000000u + number, 0};
  rule.dst_len = 32;
  return rule;
}

unsigned total_occupancy(const Model& model) {
  unsigned slots = 0;
  for (unsigned bank = 0; bank < kNumBanks; ++bank) slots += model.bank_occupancy(bank);
  return slots + model.tcam_occupancy();
}

// Range expansion and checkers. Partition 0 gathers destination bits 0 to 14 and position 273
// (destination port bit 1), so every rule here fits and no retry comes in.
void test_checkers() {
  std::printf("range checkers\n");
  std::vector<Prefix16> high = expand_range(1024, 65535);
  const unsigned lengths[] = {6, 5, 4, 3, 2, 1};
  bool ascending = high.size() == 6;
  for (unsigned i = 0; ascending && i < 6; ++i)
    ascending = high[i].value == (1024u << i) && high[i].len == lengths[i];
  check(ascending, "1024-65535 is 1024/6, 2048/5 ... 32768/1 in ascending order");

  Model model;
  std::vector<uint16_t> positions = span(0, 15);
  positions.push_back(273);
  run(model, cmd_setup_partition(0, partition_of(kIpv4, positions)));

  // 6 x 6 is above 8, the tie moves the source, 1 x 6 stays
  Rule rule = host_rule(1);
  rule.sport_low = 1024;
  rule.dport_low = 1024;
  check(run(model, cmd_insert(rule)).status == kDone, "insert 1024-65535 by 1024-65535");
  DirEntry entry = dir_of(model, 1);
  check(entry.sport_range == 0x10 && entry.dport_range == 0 && entry.len_range == 0,
        "the source range moves on a tie, to checker 0");
  const InsertTrace& trace = model.last_insert();
  check(trace.combinations == 6 && !trace.retried && trace.where == InsertWhere::kPartition && trace.copies == 12,
        "six combinations, each with port bit 1 open: twelve copies");
  Completion range = run(model, cmd_raw_range_read(0));
  check(range.data[0] == (1024u | 65535u << 16) && range.data[1] == (kRangeSport | 1u << 16),
        "checker 0 holds source 1024-65535 with count 1");
  Slot last = Slot::unpack(model.slot_at(trace.copy_addresses[11].addr));
  check(last.dport == 32768 && last.dport_len == 1 && last.sport_len == 0 && last.range_req == 1,
        "combination 5 is destination 32768/1 with the source on checker 0");

  // 1 x 30 moves the destination
  rule = host_rule(2);
  rule.sport_low = rule.sport_high = 80;
  rule.dport_low = 1;
  rule.dport_high = 65534;
  run(model, cmd_insert(rule));
  entry = dir_of(model, 2);
  check(entry.sport_range == 0 && entry.dport_range == 0x11 && model.last_insert().combinations == 1,
        "1-65534 against one port moves the destination to checker 1");

  // 30 x 30 moves both, the destination shares checker 1
  rule = host_rule(3);
  rule.sport_low = rule.dport_low = 1;
  rule.sport_high = rule.dport_high = 65534;
  run(model, cmd_insert(rule));
  entry = dir_of(model, 3);
  check(entry.sport_range == 0x12 && entry.dport_range == 0x11, "both ranges move, 1-65534 shares checker 1");
  check((run(model, cmd_raw_range_read(1)).data[1] >> 16) == 2, "shared checker counts 2");

  // Frame length ranges always take a checker
  rule = host_rule(4);
  rule.frame_len_low = 64;
  rule.frame_len_high = 1518;
  run(model, cmd_insert(rule));
  check(dir_of(model, 4).len_range == 0x13 && run(model, cmd_raw_range_read(3)).data[1] == (kRangeFrameLen | 1u << 16),
        "frame length 64-1518 takes checker 3");
  rule = host_rule(5);
  rule.frame_len_high = 16383;
  run(model, cmd_insert(rule));
  check(dir_of(model, 5).len_range == 0 && model.last_insert().checkers.empty(), "0-16383 needs no checker");

  // The limit is read when the command starts
  rule = host_rule(6);
  rule.sport_low = 1024;
  rule.dport_low = 1;
  rule.dport_high = 2;
  model.set_range_limit(16);
  run(model, cmd_insert(rule));
  check(model.last_insert().combinations == 12 && model.last_insert().checkers.empty() &&
            model.last_insert().copy_addresses.size() == 12,
        "6 x 2 stays under limit 16: twelve combinations, one copy each");
  Slot combination1 = Slot::unpack(model.slot_at(model.last_insert().copy_addresses[1].addr));
  Slot combination2 = Slot::unpack(model.slot_at(model.last_insert().copy_addresses[2].addr));
  check(combination1.sport == 1024 && combination1.sport_len == 6 && combination1.dport == 2 &&
            combination1.dport_len == 16 && combination2.sport == 2048 && combination2.sport_len == 5 &&
            combination2.dport == 1 && combination2.dport_len == 16,
        "combination i * D + j takes the source prefix in the outer loop");
  model.set_range_limit(8);
  rule = host_rule(7);
  rule.sport_low = 1024;
  rule.dport_low = 1;
  rule.dport_high = 2;
  run(model, cmd_insert(rule));
  check(model.last_insert().combinations == 2 && dir_of(model, 7).sport_range == 0x10 &&
            (run(model, cmd_raw_range_read(0)).data[1] >> 16) == 2,
        "6 x 2 moves the source under 8, sharing checker 0");

  // Take checkers up to 14, then a rule that needs two new ones
  for (unsigned i = 4; i < 15; ++i) {
    Rule ranged = host_rule(100 + i);
    ranged.frame_len_low = static_cast<uint16_t>(i);
    run(model, cmd_insert(ranged));
  }
  check(run(model, cmd_raw_range_read(14)).data[1] == (kRangeFrameLen | 1u << 16), "checkers 0 to 14 in use");
  unsigned occupancy = total_occupancy(model);
  rule = host_rule(8);
  rule.sport_low = rule.dport_low = 2;
  rule.sport_high = rule.dport_high = 65533;
  Completion refused = run(model, cmd_insert(rule));
  check(refused.status == kNoRange && model.last_insert().refusal == InsertCause::kNoRange, "NO_RANGE");
  check(run(model, cmd_raw_range_read(15)).data[1] == 0 && !dir_of(model, 8).used &&
            total_occupancy(model) == occupancy,
        "NO_RANGE gives back the checker it took on the way");

  // Delete releases: a count falls, a last user writes the checker off
  check(run(model, cmd_delete(3)).status == kDone, "delete rule 3");
  check(run(model, cmd_raw_range_read(2)).data[0] == 0 && run(model, cmd_raw_range_read(2)).data[1] == 0,
        "checker 2 written off");
  check((run(model, cmd_raw_range_read(1)).data[1] >> 16) == 1, "checker 1 falls to count 1");

  // A checker at the largest count is not shared
  Model saturated;
  run(saturated, cmd_raw_range_write(0, {kRangeSport, 1, 65534, 0x3FFF}));
  rule = host_rule(9);
  rule.sport_low = 1;
  rule.sport_high = 65534;
  run(saturated, cmd_insert(rule));
  check(dir_of(saturated, 9).sport_range == 0x11 && (run(saturated, cmd_raw_range_read(0)).data[1] >> 16) == 0x3FFF,
        "a range equal to a checker at count 16383 takes a free checker");
  check(model.check_copies() == 0 && model.check_rules(2000, 3) == 0,
        "tables equal the rule list after the checker cases");
}

// One partition worked by hand: positions 18 to 31 (destination bits 18 to 31), 17 and 271
// (source port bit 15)
void test_wildcards() {
  std::printf("wildcards and copies\n");
  Model model;
  std::vector<uint16_t> positions = span(18, 14);
  positions.push_back(17);
  positions.push_back(271);
  run(model, cmd_setup_partition(0, partition_of(kIpv4, positions)));

  // 10.20.0.0/15: all 16 positions exact, g = 0x0285, h0 = 0x87, h1 = 0x15
  Rule exact = any_rule(20, 5);
  exact.dst = {0x0A140000, 0};
  exact.dst_len = 15;
  exact.sport_high = 32767;
  check(run(model, cmd_insert(exact)).status == kDone && model.last_insert().copies == 1,
        "/15 with sport 0-32767 is one copy");
  unsigned address = slot_address(0, 0x87, 0);
  Slot slot = Slot::unpack(model.slot_at(address));
  check(slot.state == kValid && slot.kind == kKindIpv4 && slot.rule == 20 && slot.action == 5 &&
            slot.alt_bucket == 0x15,
        "copy in bank 0 bucket 0x87 slot 0 with alt_bucket 0x15");
  check(slot.addr == Word128{0x0A140000, 0} && slot.addr_len_a == 0 && slot.addr_len_b == 15 && slot.sport == 0 &&
            slot.sport_len == 1 && slot.dport_len == 0 && slot.proto_any && slot.vlan_any && slot.range_req == 0 &&
            slot.rsvd_hi == 0 && slot.rsvd_mid == 0 && (slot_status(model.slot_at(address)) != kEccUncorrectable),
        "slot fields of the copy");
  DirEntry entry = dir_of(model, 20);
  check(entry.used && entry.copies == 1 && entry.head == address && entry.profile == kIpv4,
        "directory: one copy, head at the slot");
  check(model.directory(20) == dir_word(0x1000010E1ull), "directory entry 0x1000010E1, encoded");

  // 10.20.0.0/14 with any source port: wildcards at j = 14 and 15, copies 0x0285 to 0xC285
  Rule wide = any_rule(21, 6);
  wide.dst = {0x0A140000, 0};
  wide.dst_len = 14;
  run(model, cmd_insert(wide));
  const InsertTrace& trace = model.last_insert();
  std::vector<CopyAddr> expected = {{false, slot_address(1, 0x15, 0)},
                                    {false, slot_address(0, 0xC7, 0)},
                                    {false, slot_address(0, 0x07, 0)},
                                    {false, slot_address(0, 0x47, 0)}};
  check(trace.copies == 4 && trace.combinations == 1 && trace.copy_addresses == expected,
        "four copies: bank 1 bucket 0x15 (bank 0 bucket 0x87 is fuller), then 0xC7, 0x07 and 0x47 of bank 0");
  check(Slot::unpack(model.slot_at(slot_address(1, 0x15, 0))).alt_bucket == 0x87 &&
            Slot::unpack(model.slot_at(slot_address(0, 0xC7, 0))).alt_bucket == 0x55 &&
            dir_of(model, 21).head == slot_address(0, 0x47, 0) && dir_of(model, 21).copies == 4,
        "alternate buckets and head of the last copy");

  // Keys of both rules
  Key key;
  key.dst = {0x0A150001, 0};
  key.sport = 1000;
  check(model.lookup(key).result.hit && model.lookup(key).result.rule == 20, "10.21.0.1 hits rule 20");
  key.dst = {0x0A170001, 0};
  check(model.lookup(key).result.rule == 21, "10.23.0.1 hits rule 21 through the copy with bit 17 set");

  // /13 has three wildcards and goes to the TCAM
  Rule wider = any_rule(22);
  wider.dst = {0x0A100000, 0};
  wider.dst_len = 13;
  run(model, cmd_insert(wider));
  check(model.last_insert().where == InsertWhere::kTcam && model.last_insert().spill == InsertCause::kNoPartition,
        "three wildcards: no partition, TCAM");

  // Six source prefixes with bit 15 exact in each
  Rule ports = any_rule(23);
  ports.dst = {0x0A140000, 0};
  ports.dst_len = 16;
  ports.sport_low = 1024;
  run(model, cmd_insert(ports));
  check(model.last_insert().where == InsertWhere::kPartition && model.last_insert().combinations == 6 &&
            model.last_insert().copies == 6,
        "1024-65535 gives six copies without wildcards");
  check(model.check_copies() == 0 && model.check_rules(2000, 1) == 0, "tables equal the rule list");
}

// Partition order: fewest copies, then least occupancy, then lowest index
void test_partition_order() {
  std::printf("partition order\n");
  Model model;
  std::vector<uint16_t> exact16 = span(1, 16);
  run(model, cmd_setup_partition(3, partition_of(kIpv4, exact16)));
  for (unsigned i = 0; i < 3; ++i) {
    Rule host = any_rule(30 + i);
    host.dst = {0x0A000000u + 2 * i, 0};
    host.dst_len = 32;
    run(model, cmd_insert(host));
  }
  check(model.bank_occupancy(6) + model.bank_occupancy(7) == 3, "three rules in partition 3");
  run(model, cmd_setup_partition(1, partition_of(kIpv4, span(0, 16))));
  run(model, cmd_setup_partition(2, partition_of(kIpv4, span(0, 16))));

  // /31 leaves position 0 open in partitions 1 and 2 only
  Rule pair_of_hosts = any_rule(40);
  pair_of_hosts.dst = {0x0B000000, 0};
  pair_of_hosts.dst_len = 31;
  run(model, cmd_insert(pair_of_hosts));
  check(model.last_insert().partition == 3 && model.last_insert().copies == 1 &&
            model.last_insert().partitions_tried == std::vector<unsigned>{3},
        "one copy in partition 3 beats two in empty partitions 1 and 2");

  Rule host = any_rule(41);
  host.dst = {0x0C000001, 0};
  host.dst_len = 32;
  run(model, cmd_insert(host));
  check(model.last_insert().partition == 1, "equal copies and occupancy: lowest index");
  host.number = 42;
  host.dst.lo = 0x0C000003;
  run(model, cmd_insert(host));
  check(model.last_insert().partition == 2, "equal copies: least occupancy");
}

// Retry with a checker, worked by hand. Positions 19 to 31 (destination bits), then 332, 330
// and 331 (range_hit bits 2, 0 and 1).
void test_retry() {
  std::printf("range retry\n");
  std::vector<uint16_t> positions = span(19, 13);
  positions.push_back(332);
  positions.push_back(330);
  positions.push_back(331);
  Model model;
  run(model, cmd_setup_partition(0, partition_of(kIpv4, positions)));

  // Source 3-4 is two prefixes, and three range_hit positions are open, so no partition takes it
  Rule rule = any_rule(30, 2);
  rule.dst = {0x0A000000, 0};
  rule.dst_len = 13;
  rule.sport_low = 3;
  rule.sport_high = 4;
  check(run(model, cmd_insert(rule)).status == kDone, "insert 10.0.0.0/13 sport 3-4");
  const InsertTrace& trace = model.last_insert();
  check(trace.retried && trace.where == InsertWhere::kPartition && trace.combinations == 1 && trace.copies == 4 &&
            trace.checkers == std::vector<unsigned>{0} && dir_of(model, 30).sport_range == 0x10,
        "the retry puts the source on checker 0 and range_hit 0 becomes exact: 4 copies");

  // Copy 0 has g = 0x4140: bank 0 bucket 0x01, alternate 0xC1
  Slot slot = Slot::unpack(model.slot_at(slot_address(0, 0x01, 0)));
  check(slot.rule == 30 && slot.alt_bucket == 0xC1 && slot.sport_len == 0 && slot.range_req == 1,
        "copy 0 at bank 0 bucket 0x01 with range_req 1 and no source prefix");
  check(trace.copy_addresses.size() == 4 && trace.copy_addresses[1].addr == slot_address(0, 0x21, 0),
        "copy 1 (g = 0x6140) at bank 0 bucket 0x21");
  Key key;
  key.dst = {0x0A012345, 0};
  key.sport = 4;
  check(model.lookup(key).result.rule == 30 && model.lookup(key).result.hit, "sport 4 hits through the checker");
  key.sport = 5;
  check(!model.lookup(key).result.hit, "sport 5 misses");

  // With every checker taken the retry is skipped and both combinations go to the TCAM
  Model full;
  run(full, cmd_setup_partition(0, partition_of(kIpv4, positions)));
  for (unsigned i = 0; i < kNumRanges; ++i) {
    Rule ranged = any_rule(100 + i);
    ranged.frame_len_low = static_cast<uint16_t>(i + 1);
    run(full, cmd_insert(ranged));
  }
  rule.number = 31;
  check(run(full, cmd_insert(rule)).status == kDone && !full.last_insert().retried &&
            full.last_insert().where == InsertWhere::kTcam && full.last_insert().copies == 2,
        "no checker for the retry: two TCAM entries, still DONE");
}

void fill_bucket(Model& model, unsigned bank, unsigned bucket, unsigned first_slot = 0) {
  Slot blocker = Slot::unpack(SlotBits());
  blocker.state = kBadState;
  for (unsigned s = first_slot; s < kSlotsPerBucket; ++s) write_slot(model, slot_address(bank, bucket, s), blocker);
}

void write_resident(Model& model, unsigned bank, unsigned bucket, unsigned slot, unsigned rule, unsigned alt) {
  Slot resident = ipv4_slot(rule, 1, 0, 0, 0x0B000000 + rule, 32);
  resident.alt_bucket = alt;
  write_slot(model, slot_address(bank, bucket, slot), resident);
}

// Relocation worked by hand. Partition 0 gathers destination bits 0 to 15, so 0.0.0.0/32 has
// g = 0 and candidates bank 0 bucket 0 (A) and bank 1 bucket 0 (B).
void test_relocation() {
  std::printf("relocation\n");
  Model model;
  run(model, cmd_setup_partition(0, partition_of(kIpv4, span(0, 16))));

  // A holds rules 101 to 104 (alternates 0x10 to 0x13 of bank 1), B rules 105 to 108 (0x20 to 0x23
  // of bank 0). All those alternates are full, and only bank 1 bucket 0x11 has a resident that
  // can move: rule 109 in slot 2, whose alternate bank 0 bucket 0x30 is empty.
  for (unsigned s = 0; s < 4; ++s) {
    write_resident(model, 0, 0x00, s, 101 + s, 0x10 + s);
    write_resident(model, 1, 0x00, s, 105 + s, 0x20 + s);
    fill_bucket(model, 0, 0x20 + s);
    if (s != 1) fill_bucket(model, 1, 0x10 + s);
  }
  fill_bucket(model, 1, 0x11);
  write_resident(model, 1, 0x11, 2, 109, 0x30);

  // Rule 110 in 101's alternate could make room but would go back to A, so 101 is passed over
  write_resident(model, 1, 0x10, 0, 110, 0x00);
  SlotBits moved_before = model.slot_at(slot_address(0, 0x00, 1));

  // Level 1 finds no room; 101 has nothing to move onward, 102 has 109, which has room
  Rule rule = any_rule(50, 9);
  rule.dst_len = 32;
  check(run(model, cmd_insert(rule)).status == kDone, "insert 0.0.0.0/32 into full buckets");
  const InsertTrace& trace = model.last_insert();
  check(trace.max_moves == 2 && trace.total_moves == 2 && trace.moves.size() == 2, "a path of two moves");
  check(trace.moves.size() == 2 && trace.moves[0].rule == 109 && trace.moves[0].from == slot_address(1, 0x11, 2) &&
            trace.moves[0].to == slot_address(0, 0x30, 0) && trace.moves[1].rule == 102 &&
            trace.moves[1].from == slot_address(0, 0x00, 1) && trace.moves[1].to == slot_address(1, 0x11, 2),
        "109 moves to bank 0 bucket 0x30 first, then 102 into its slot");
  Slot new_copy = Slot::unpack(model.slot_at(slot_address(0, 0x00, 1)));
  Slot moved = Slot::unpack(model.slot_at(slot_address(1, 0x11, 2)));
  Slot far = Slot::unpack(model.slot_at(slot_address(0, 0x30, 0)));
  check(new_copy.rule == 50 && new_copy.state == kValid && new_copy.alt_bucket == 0x00,
        "the new copy takes slot 1 of A");
  SlotBits expected_move = moved_before;
  expected_move.put(300, 8, 0x00);
  check(moved.rule == 102 && model.slot_at(slot_address(1, 0x11, 2)) == encode_slot(expected_move),
        "102 keeps every bit but alt_bucket (now 0x00) and parity");
  check(far.rule == 109 && far.alt_bucket == 0x11 && (slot_status(model.slot_at(slot_address(0, 0x30, 0))) != kEccUncorrectable),
        "109 names bank 1 bucket 0x11 as its alternate");
  check(dir_of(model, 50).head == slot_address(0, 0x00, 1), "head of rule 50");
  Key key;
  check(model.lookup(key).result.rule == 50, "0.0.0.0 hits rule 50");
}

// A chain of residents that needs the given number of moves
void test_chain(unsigned length) {
  Model model;
  run(model, cmd_setup_partition(0, partition_of(kIpv4, span(0, 16))));
  fill_bucket(model, 1, 0x00);
  for (unsigned k = 0; k < length; ++k) {
    write_resident(model, k % 2, k, 0, 201 + k, k + 1);
    fill_bucket(model, k % 2, k, 1);
  }
  Rule rule = any_rule(50);
  rule.dst_len = 32;
  unsigned status = run(model, cmd_insert(rule)).status;
  const InsertTrace& trace = model.last_insert();
  std::string name = "chain of " + std::to_string(length);
  if (length <= kMaxMoves) {
    check(status == kDone && trace.where == InsertWhere::kPartition && trace.max_moves == length,
          name + " moves places the copy");
    check(Slot::unpack(model.slot_at(slot_address(length % 2, length, 0))).rule == 200 + length &&
              Slot::unpack(model.slot_at(slot_address(0, 0, 0))).rule == 50,
          name + ": the last resident reaches the empty bucket and the copy takes its first slot");
  } else {
    check(status == kDone && trace.where == InsertWhere::kTcam && trace.spill == InsertCause::kBucketsFull &&
              trace.moves.empty() && trace.partitions_failed == std::vector<unsigned>{0},
          name + " moves is past the bound: nothing moves and the rule goes to the TCAM");
  }
}

// Relocations that the depth-first search finds only by backtracking. Partition 0 gathers
// destination bits 0 to 15, so 0.0.0.0/32 has A = bank 0 bucket 0 and B = bank 1 bucket 0. The
// first resident of A leads into a dead end that still has a resident one level further on, which
// is the branch that a search committing to one descent per level would take.
Model backtrack_start() {
  Model model;
  run(model, cmd_setup_partition(0, partition_of(kIpv4, span(0, 16))));

  // Fill A with two leads and two residents bound for B, and B with residents bound for A
  write_resident(model, 0, 0x00, 0, 301, 0x10);
  write_resident(model, 0, 0x00, 1, 302, 0x11);
  write_resident(model, 0, 0x00, 2, 303, 0x00);
  write_resident(model, 0, 0x00, 3, 304, 0x00);
  for (unsigned s = 0; s < 4; ++s) write_resident(model, 1, 0x00, s, 305 + s, 0x00);
  return model;
}

void test_backtrack() {
  std::printf("relocation with backtracking\n");

  // Dead end at level 2: 311 leads to bank 0 bucket 0x20, whose residents all return to 0x10
  Model model = backtrack_start();
  write_resident(model, 1, 0x10, 0, 311, 0x20);
  fill_bucket(model, 1, 0x10, 1);
  for (unsigned s = 0; s < 4; ++s) write_resident(model, 0, 0x20, s, 321 + s, 0x10);
  write_resident(model, 1, 0x11, 0, 312, 0x21);
  fill_bucket(model, 1, 0x11, 1);
  Rule rule = any_rule(50, 9);
  rule.dst_len = 32;
  check(run(model, cmd_insert(rule)).status == kDone, "backtrack: insert 0.0.0.0/32");
  InsertTrace trace = model.last_insert();
  check(trace.where == InsertWhere::kPartition && trace.total_moves == 2 && trace.moves.size() == 2 &&
            trace.moves[0].rule == 312 && trace.moves[0].to == slot_address(0, 0x21, 0) &&
            trace.moves[1].rule == 302 && trace.moves[1].from == slot_address(0, 0x00, 1) &&
            trace.moves[1].to == slot_address(1, 0x11, 0),
        "backtrack: 301's branch fails at level 3, then 312 and 302 move");
  check(Slot::unpack(model.slot_at(slot_address(0, 0x00, 1))).rule == 50 &&
            Slot::unpack(model.slot_at(slot_address(1, 0x10, 0))).rule == 311 &&
            Slot::unpack(model.slot_at(slot_address(0, 0x00, 0))).rule == 301,
        "backtrack: the new copy takes 302's slot and the dead branch is left as it was");

  // Dead end at level 4 in the first branch, and a path of four moves in the second
  model = backtrack_start();
  write_resident(model, 1, 0x10, 0, 311, 0x20);
  fill_bucket(model, 1, 0x10, 1);
  write_resident(model, 0, 0x20, 0, 321, 0x30);
  fill_bucket(model, 0, 0x20, 1);
  for (unsigned s = 0; s < 4; ++s) write_resident(model, 1, 0x30, s, 331 + s, 0x20);
  write_resident(model, 1, 0x11, 0, 312, 0x22);
  fill_bucket(model, 1, 0x11, 1);
  write_resident(model, 0, 0x22, 0, 322, 0x32);
  fill_bucket(model, 0, 0x22, 1);
  write_resident(model, 1, 0x32, 0, 332, 0x42);
  fill_bucket(model, 1, 0x32, 1);
  check(run(model, cmd_insert(rule)).status == kDone, "deep backtrack: insert 0.0.0.0/32");
  trace = model.last_insert();
  std::vector<unsigned> order;
  for (const Move& move : trace.moves) order.push_back(move.rule);
  check(trace.where == InsertWhere::kPartition && trace.max_moves == 4 &&
            order == std::vector<unsigned>{332, 322, 312, 302} &&
            trace.moves[0].to == slot_address(0, 0x42, 0),
        "deep backtrack: four moves through 302 after 301's branch fails at level 4");

  // Without the second branch the search fails and nothing moves
  model = backtrack_start();
  write_resident(model, 1, 0x10, 0, 311, 0x20);
  fill_bucket(model, 1, 0x10, 1);
  for (unsigned s = 0; s < 4; ++s) write_resident(model, 0, 0x20, s, 321 + s, 0x10);
  fill_bucket(model, 1, 0x11);
  check(run(model, cmd_insert(rule)).status == kDone, "no path: insert 0.0.0.0/32");
  trace = model.last_insert();
  check(trace.where == InsertWhere::kTcam && trace.moves.empty() && trace.spill == InsertCause::kBucketsFull,
        "no path: every branch fails, nothing moves and the rule goes to the TCAM");
}

// A resident or a bucket that turns bad between the search and a move abandons the path. The
// chain is that of test_chain with four moves, 201 in A leading to 204, whose alternate bank 0
// bucket 4 is empty.
Model upset_chain() {
  Model model;
  run(model, cmd_setup_partition(0, partition_of(kIpv4, span(0, 16))));
  fill_bucket(model, 1, 0x00);
  for (unsigned k = 0; k < 4; ++k) {
    write_resident(model, k % 2, k, 0, 201 + k, k + 1);
    fill_bucket(model, k % 2, k, 1);
  }
  return model;
}

void test_move_upset() {
  std::printf("relocation upsets\n");
  Rule rule = any_rule(50);
  rule.dst_len = 32;

  // Upset 201 once 204 has moved: 203 and 202 follow, then the path stops at 201
  Model model = upset_chain();
  unsigned first = slot_address(0, 0, 0);
  model.arm_move_upset(1, first, 17);
  check(run(model, cmd_insert(rule)).status == kDone, "upset after one move: insert completes");
  InsertTrace trace = model.last_insert();
  std::vector<unsigned> order;
  for (const Move& move : trace.moves) order.push_back(move.rule);
  check(trace.where == InsertWhere::kTcam && trace.abandoned_paths == 1 && trace.total_moves == 3 &&
            order == std::vector<unsigned>{204, 203, 202} && trace.spill == InsertCause::kBucketsFull,
        "upset after one move: three moves stay and the rule goes to the TCAM");
  check(Slot::unpack(model.slot_at(slot_address(0, 4, 0))).rule == 204 &&
            Slot::unpack(model.slot_at(slot_address(1, 3, 0))).rule == 203 &&
            Slot::unpack(model.slot_at(slot_address(0, 2, 0))).rule == 202 &&
            model.slot_at(slot_address(1, 1, 0)) == SlotBits() && !(slot_status(model.slot_at(first)) != kEccUncorrectable) &&
            Slot::unpack(model.slot_at(first)).rule == 201,
        "upset after one move: 202 leaves bank 1 bucket 1, 201 stays with bad parity");

  // Upset the far resident before the first move: nothing moves
  model = upset_chain();
  model.arm_move_upset(0, slot_address(1, 3, 0), 300);
  run(model, cmd_insert(rule));
  trace = model.last_insert();
  check(trace.where == InsertWhere::kTcam && trace.abandoned_paths == 1 && trace.moves.empty() &&
            Slot::unpack(model.slot_at(slot_address(1, 3, 0))).rule == 204 &&
            Slot::unpack(model.slot_at(slot_address(0, 4, 0))).state == kEmpty,
        "upset before the first move: nothing moves and the rule goes to the TCAM");

  // Upset the last free slot of the far bucket: no room there any more
  model = upset_chain();
  fill_bucket(model, 0, 4, 1);
  model.arm_move_upset(0, slot_address(0, 4, 0), 3);
  run(model, cmd_insert(rule));
  trace = model.last_insert();
  check(trace.where == InsertWhere::kTcam && trace.abandoned_paths == 1 && trace.moves.empty() &&
            Slot::unpack(model.slot_at(slot_address(1, 3, 0))).rule == 204,
        "far bucket turned full: nothing moves and the rule goes to the TCAM");

  // Upset 202 after two moves: 204 and 203 stay, 203's old slot is cleared
  model = upset_chain();
  model.arm_move_upset(2, slot_address(1, 1, 0), 40);
  run(model, cmd_insert(rule));
  trace = model.last_insert();
  check(trace.where == InsertWhere::kTcam && trace.total_moves == 2 &&
            Slot::unpack(model.slot_at(slot_address(1, 3, 0))).rule == 203 &&
            model.slot_at(slot_address(0, 2, 0)) == SlotBits() &&
            Slot::unpack(model.slot_at(slot_address(0, 0, 0))).rule == 201,
        "upset after two moves: the bucket that 203 left is written without it");

  // With no upset the same chain places the copy
  model = upset_chain();
  run(model, cmd_insert(rule));
  check(model.last_insert().where == InsertWhere::kPartition && model.last_insert().abandoned_paths == 0 &&
            model.last_insert().total_moves == 4,
        "no upset: four moves place the copy");
}

// TCAM spill, entry contents and TABLE_FULL
void test_tcam() {
  std::printf("overflow TCAM\n");
  Model model;
  Rule rule = any_rule(70, 12);
  rule.src = {0xC0A80100, 0};
  rule.src_len = 24;
  rule.dst = {0x0A000001, 0};
  rule.dst_len = 32;
  rule.sport_low = rule.sport_high = 80;
  rule.dport_low = 1024;
  rule.dport_high = 2047;
  rule.proto = 6;
  rule.proto_any = false;
  rule.dscp = 0x2E;
  rule.dscp_mask = 0x3F;
  rule.tcp_flags = 0x13;
  rule.tcp_flags_mask = 0x12;
  run(model, cmd_insert(rule));
  TcamEntry entry = TcamEntry::unpack(model.tcam(0));
  check(entry.state == kValid && entry.kind == kKindIpv4 && entry.rule == 70 && entry.action == 12,
        "entry 0 holds rule 70");
  check(entry.lane_value == Word128{0xC0A801000A000001ull, 0} && entry.lane_mask == Word128{0xFFFFFF00FFFFFFFFull, 0},
        "lane value and mask from the two prefix lengths");
  check(port_field(entry, 0, false) == 80 && port_field(entry, 0, true) == 0xFFFF &&
            port_field(entry, 16, false) == 1024 && port_field(entry, 16, true) == 0xFC00 &&
            entry.common_value.get(32, 8) == 6 && entry.common_mask.get(32, 8) == 0xFF &&
            entry.common_value.get(40, 6) == 0x2E && entry.common_value.get(46, 8) == 0x12 &&
            entry.common_mask.get(46, 8) == 0x12 && entry.common_mask.get(54, 12) == 0 &&
            entry.common_mask.get(74, 16) == 0,
        "common value and mask: ports, protocol, DSCP, flags outside the mask cleared, VLAN any");

  // An IPv6 rule takes the lowest pair with both entries empty, an IPv4 rule the lowest entry
  Rule v6 = any_rule(71, 13);
  v6.profile = kIpv6;
  v6.src = {0, 0x20010DB800000000ull};
  v6.src_len = 32;
  v6.vlan = 7;
  v6.vlan_any = false;
  run(model, cmd_insert(v6));
  check(model.last_insert().copy_addresses == std::vector<CopyAddr>{{true, 2}} &&
            dir_of(model, 71).head == (1u << 13 | 2),
        "IPv6 pair at entries 2 and 3, head {1, 2}");
  TcamEntry even = TcamEntry::unpack(model.tcam(2));
  TcamEntry odd = TcamEntry::unpack(model.tcam(3));
  check(even.kind == kKindIpv6First && even.lane_mask == Word128::top_mask(128, 32) &&
            even.common_mask.get(54, 12) == 0 && odd.kind == kKindIpv6Second && odd.lane_mask.zero() &&
            odd.common_value.get(54, 12) == 7 && odd.common_mask.get(54, 12) == 0xFFF &&
            odd.common_mask.get(0, 32) == 0,
        "source in the even entry, VLAN in the odd one");
  Rule v4 = any_rule(72);
  run(model, cmd_insert(v4));
  check(model.last_insert().copy_addresses == std::vector<CopyAddr>{{true, 1}}, "IPv4 rule at entry 1");
  check(model.tcam_occupancy() == 4, "TCAM_OCC 4");

  // Fill the TCAM, then one more with a checker
  for (unsigned number = 100; model.tcam_occupancy() < kNumTcamEntries; ++number)
    run(model, cmd_insert(any_rule(number)));
  std::array<RangeCfg, kNumRanges> ranges = model.ranges();
  Rule last = any_rule(99);
  last.frame_len_low = 100;
  Completion full = run(model, cmd_insert(last));
  check(full.status == kTableFull && model.last_insert().refusal == InsertCause::kTcamFull &&
            !dir_of(model, 99).used && model.copies_of(99).empty(),
        "TABLE_FULL leaves the directory free");
  bool same = true;
  for (unsigned i = 0; i < kNumRanges; ++i)
    same = same && model.range(i).ref_count == ranges[i].ref_count && model.range(i).field == ranges[i].field;
  check(same, "TABLE_FULL releases the checker it took");
  check(model.check_copies() == 0, "copy lists consistent with a full TCAM");
}

// IPv6 halves, modify action and delete
void test_delete_modify() {
  std::printf("delete and modify action\n");
  Model model;
  run(model, cmd_setup_partition(0, partition_of(kIpv4, span(0, 16))));
  run(model, cmd_setup_partition(1, partition_of(kIpv6, span(112, 16))));
  Action first_action;
  first_action.permit = true;
  Action second_action;
  second_action.redirect_en = true;
  second_action.redirect_port = 3;
  run(model, cmd_write_action(1, first_action));
  run(model, cmd_write_action(9, second_action));

  // 10.0.0.0/31 is two copies, with a frame length checker
  Rule v4 = any_rule(60, 1);
  v4.dst = {0x0A000000, 0};
  v4.dst_len = 31;
  v4.frame_len_low = 100;
  v4.frame_len_high = 200;
  run(model, cmd_raw_cnt_write(60, 5, 500, true, false));
  check(run(model, cmd_insert(v4)).status == kDone && model.copies_of(60).size() == 2, "rule 60 in two copies");
  Completion count = run(model, cmd_read_counter(60, false));
  check(count.data[0] == 0 && count.data[2] == 0 && !count.sat_packets, "insert clears the counter pair");
  Key key;
  key.dst = {0x0A000001, 0};
  key.frame_len = 150;
  check(model.process(key, 1).result.rule == 60, "hit on rule 60");

  // IPv6 2001:db8::/32 to 2001:db8:ffff::/48, g = 0x2001: bank 2 bucket 0x21, alternate 0x22
  Rule v6 = any_rule(61, 1);
  v6.profile = kIpv6;
  v6.src = {0, 0x20010DB800000000ull};
  v6.src_len = 32;
  v6.dst = {0, 0x20010DB8FFFF0000ull};
  v6.dst_len = 48;
  v6.sport_low = v6.sport_high = 80;
  v6.dport_low = v6.dport_high = 443;
  v6.proto = 6;
  v6.proto_any = false;
  v6.dscp = 10;
  v6.dscp_mask = 0x3F;
  v6.tcp_flags = 0x03;
  v6.tcp_flags_mask = 0x12;
  v6.vlan = 100;
  v6.vlan_any = false;
  v6.in_port = 5;
  v6.in_port_mask = 0x3F;
  v6.frag = 1;
  v6.frag_mask = 3;
  run(model, cmd_insert(v6));
  unsigned pair = slot_address(2, 0x21, 0);
  Slot half1 = Slot::unpack(model.slot_at(pair));
  Slot half2 = Slot::unpack(model.slot_at(pair + 1));
  check(model.copies_of(61) == std::vector<CopyAddr>{{false, pair}} && half1.alt_bucket == 0x22 &&
            half2.alt_bucket == 0x22,
        "IPv6 copy in slots 0 and 1 of bank 2 bucket 0x21");
  check(half1.kind == kKindIpv6First && half1.addr == Word128{0, 0x20010DB800000000ull} && half1.addr_len_a == 32 &&
            half1.sport == 80 && half1.sport_len == 16 && half1.dport == 443 && half1.proto == 6 && !half1.proto_any &&
            half1.dscp_mask == 0 && half1.tcp_flags_mask == 0 && half1.vlan_any && half1.vlan == 0 &&
            half1.in_port_mask == 0 && half1.frag_mask == 0,
        "first half: source, ports and protocol, the rest any");
  check(half2.kind == kKindIpv6Second && half2.addr == Word128{0, 0x20010DB8FFFF0000ull} && half2.addr_len_a == 48 &&
            half2.sport_len == 0 && half2.dport_len == 0 && half2.proto_any && half2.proto == 0 && half2.dscp == 10 &&
            half2.tcp_flags == 0x02 && half2.tcp_flags_mask == 0x12 && !half2.vlan_any && half2.vlan == 100 &&
            half2.in_port == 5 && half2.frag == 1 && half2.range_req == 0,
        "second half: destination, DSCP, flags, VLAN, port and fragment bits");

  // /29 has three open positions and goes to the TCAM
  Rule spilled = any_rule(62, 1);
  spilled.dst = {0x0C000000, 0};
  spilled.dst_len = 29;
  run(model, cmd_insert(spilled));
  check(model.copies_of(62) == std::vector<CopyAddr>{{true, 0}}, "rule 62 in TCAM entry 0");

  // Modify every copy
  check(run(model, cmd_modify_action(60, 9)).status == kDone && run(model, cmd_modify_action(62, 9)).status == kDone,
        "modify rules 60 and 62");
  check(Slot::unpack(model.slot_at(model.copies_of(60)[0].addr)).action == 9 &&
            Slot::unpack(model.slot_at(model.copies_of(60)[1].addr)).action == 9 &&
            TcamEntry::unpack(model.tcam(0)).action == 9 && (slot_status(model.slot_at(model.copies_of(60)[1].addr)) != kEccUncorrectable),
        "both slot copies and the TCAM entry hold action 9 with good parity");
  key.dst.lo = 0x0A000000;
  check(model.lookup(key).result.redirect_en, "the result carries the new action");

  // A copy with bad parity is skipped and reported
  unsigned bad = model.copies_of(60)[1].addr;
  run(model, spoil_slot(model, bad));
  Completion modified = run(model, cmd_modify_action(60, 1));
  check(modified.status == kEcc && modified.data[0] == bad, "PARITY with the failing copy's address");
  check(Slot::unpack(model.slot_at(model.copies_of(60)[0].addr)).action == 1 &&
            Slot::unpack(model.slot_at(bad)).action == 9,
        "the good copy is rewritten, the failing one is not");
  run(model, spoil_slot(model, pair + 1));
  modified = run(model, cmd_modify_action(61, 9));
  check(modified.status == kEcc && modified.data[0] == pair + 1 && Slot::unpack(model.slot_at(pair)).action == 1,
        "IPv6 copy with a failing second half: neither half written");

  // Delete clears every copy, bad parity or not, and leaves the counter
  unsigned occupancy = model.bank_occupancy(0) + model.bank_occupancy(1);
  Completion removed = run(model, cmd_delete(60));
  check(removed.status == kEcc && removed.data[0] == (kErrSlot << 16 | bad), "delete rule 60: PARITY, kind SLOT");
  check(model.slot_at(bad) == SlotBits() && model.bank_occupancy(0) + model.bank_occupancy(1) == occupancy - 2,
        "both copies all-zero, BANK_OCC down by 2");
  check(!dir_of(model, 60).used && model.directory(60) == 0 && model.range(0).field == kRangeOff,
        "directory entry 0 and the checker off");
  check(run(model, cmd_read_counter(60, false)).data[0] == 1, "the counter pair stays readable");
  check(run(model, cmd_delete(60)).status == kRuleNotFound &&
            run(model, cmd_modify_action(60, 1)).status == kRuleNotFound,
        "rule 60 is gone");
  run(model, cmd_delete(61));
  run(model, cmd_delete(62));
  check(model.slot_at(pair) == SlotBits() && model.slot_at(pair + 1) == SlotBits() && model.tcam(0) == TcamBits() &&
            model.tcam_occupancy() == 0 && model.bank_occupancy(2) == 0,
        "IPv6 pair and TCAM entry all-zero");
}

// An upset of a pending copy makes the insert fail with PARITY and change nothing
void test_insert_upset() {
  std::printf("insert parity\n");
  Model model;
  run(model, cmd_setup_partition(0, partition_of(kIpv4, span(0, 16))));
  Rule rule = any_rule(80);
  rule.dst = {0x0A000000, 0};
  rule.dst_len = 30;
  rule.frame_len_low = 64;
  run(model, cmd_raw_cnt_write(80, 7, 70, false, false));
  model.arm_insert_upset(2, 5);
  Completion completion = run(model, cmd_insert(rule));
  const InsertTrace& trace = model.last_insert();
  check(completion.status == kEcc && completion.data[0] == trace.copy_addresses[2].addr &&
            trace.refusal == InsertCause::kEcc,
        "PARITY with the upset copy's address");
  check(model.bank_occupancy(0) + model.bank_occupancy(1) == 0 && model.directory(80) == 0 &&
            model.range(0).ref_count == 0 && run(model, cmd_read_counter(80, false)).data[0] == 7,
        "no copy, free entry, checker released, counter unchanged");
  check(run(model, cmd_insert(rule)).status == kDone && model.copies_of(80).size() == 4, "the upset is gone next time");

  // An upset between the two checks rolls back the copies already valid
  run(model, cmd_delete(80));
  run(model, cmd_raw_cnt_write(80, 7, 70, false, false));
  model.arm_insert_upset(2, 300, true);
  completion = run(model, cmd_insert(rule));
  check(completion.status == kEcc && completion.data[0] == model.last_insert().copy_addresses[2].addr,
        "second check: PARITY with the upset copy's address");
  check(model.bank_occupancy(0) + model.bank_occupancy(1) == 0 && model.directory(80) == 0 &&
            model.range(0).ref_count == 0 && run(model, cmd_read_counter(80, false)).data[0] == 0,
        "second check: every copy cleared, free entry, checker released, counter pair cleared");
  check(model.check_copies() == 0, "copy lists consistent after the upsets");
}

// Upsets between the passes of delete and modify action, and a roll-back that meets a second upset
void test_pass_upsets() {
  std::printf("upsets between passes\n");
  Rule rule = any_rule(80, 1);
  rule.dst = {0x0A000000, 0};
  rule.dst_len = 30;
  rule.frame_len_low = 64;
  auto start = [&]() {
    Model model;
    run(model, cmd_setup_partition(0, partition_of(kIpv4, span(0, 16))));
    run(model, cmd_insert(rule));
    return model;
  };

  // The write pass of a delete stops at the upset copy, the copies before it cleared
  Model model = start();
  std::vector<CopyAddr> order = model.linked_copies(80);
  uint64_t entry = model.directory(80);
  model.arm_pass_upset(2, 296);
  Completion completion = run(model, cmd_delete(80));
  check(completion.status == kEcc && completion.data[0] == (kErrMismatch << 16 | order[2].addr),
        "delete: PARITY, kind MISMATCH at the third copy");
  check(model.slot_at(order[0].addr) == SlotBits() && model.slot_at(order[1].addr) == SlotBits() &&
            Slot::unpack(model.slot_at(order[2].addr)).state == kPending &&
            Slot::unpack(model.slot_at(order[3].addr)).state == kValid && model.directory(80) == entry &&
            model.range(0).ref_count == 1,
        "delete: two copies cleared, two left, entry and checker kept");

  // An upset before the check pass changes nothing
  model = start();
  model.upset_slot(order[2].addr, 296);
  completion = run(model, cmd_delete(80));
  check(completion.data[0] == (kErrMismatch << 16 | order[2].addr) &&
            Slot::unpack(model.slot_at(order[0].addr)).state == kValid,
        "delete: an upset before the check pass writes nothing");

  // Modify action writes the copies before the upset one
  model = start();
  model.arm_pass_upset(3, 297);
  completion = run(model, cmd_modify_action(80, 9));
  check(completion.data[0] == (kErrMismatch << 16 | order[3].addr) &&
            Slot::unpack(model.slot_at(order[2].addr)).action == 9 &&
            Slot::unpack(model.slot_at(order[3].addr)).action == 1,
        "modify action: stops at the last copy with the others rewritten");

  // A link upset between the passes stops the write pass with LINK
  model = start();
  model.arm_pass_upset(3, 3, true);
  completion = run(model, cmd_delete(80));
  check(completion.data[0] == (kErrLink << 16 | order[3].addr) && model.slot_at(order[2].addr) == SlotBits() &&
            Slot::unpack(model.slot_at(order[3].addr)).state == kValid,
        "delete: a link upset between the passes stops at that copy");

  // A second check that fails at one copy and a roll-back stopped at another
  model = Model();
  run(model, cmd_setup_partition(0, partition_of(kIpv4, span(0, 16))));
  model.arm_insert_upset(1, 31, true);
  model.arm_insert_upset(0, 297, true);
  completion = run(model, cmd_insert(rule));
  const InsertTrace& trace = model.last_insert();
  check(completion.status == kEcc && completion.data[0] == (kErrMismatch << 16 | trace.copy_addresses[0].addr),
        "roll-back stopped by a mismatch reports it");
  check(Slot::unpack(model.slot_at(trace.copy_addresses[0].addr)).state == kBadState &&
            model.slot_at(trace.copy_addresses[1].addr) == SlotBits() && model.directory(80) == 0 &&
            model.range(0).ref_count == 0,
        "roll-back: the oldest copy left, the others cleared, entry free, checker released");

  // A roll-back that meets only a slot error reports the second check's error
  model = Model();
  run(model, cmd_setup_partition(0, partition_of(kIpv4, span(0, 16))));
  model.arm_insert_upset(1, 31, true);
  model.arm_insert_upset(0, 31, true);
  completion = run(model, cmd_insert(rule));
  check(completion.data[0] == (kErrSlot << 16 | model.last_insert().copy_addresses[1].addr),
        "roll-back with a slot error reports the second check's error");
}

// Gathered value whose candidate buckets are bucket0 and bucket1
unsigned gathered_for(unsigned bucket0, unsigned bucket1) {
  for (unsigned g = 0; g < (1u << 16); ++g)
    if (hash_h0(g) == bucket0 && hash_h1(g) == bucket1) return g;
  return 0;
}

Rule host_at(unsigned number, unsigned gathered, unsigned action = 1) {
  Rule rule = any_rule(number, action);
  rule.dst = {0x0A000000u | (number & 0xFF) << 16 | gathered, 0};
  rule.dst_len = 32;
  return rule;
}

// An upset of the inserting rule's own entry stops the insert where it stands
void test_directory_upset() {
  std::printf("directory upset during an insert\n");
  Model model;
  run(model, cmd_setup_partition(0, partition_of(kIpv4, span(0, 16))));
  Rule four = any_rule(20, 2);
  four.dst = {0x0A000000, 0};
  four.dst_len = 30;
  four.frame_len_low = 64;
  Model plain = model;
  check(run(plain, cmd_insert(four)).status == kDone && plain.copies_of(20).size() == 4, "rule 20 in four copies");
  std::vector<CopyAddr> planned = plain.copies_of(20);

  model.arm_directory_upset(1, kDirEntryW);
  Completion completion = run(model, cmd_insert(four));
  check(completion.status == kEcc && completion.data[0] == (kErrDirectory << 16 | 20),
        "PARITY, kind DIRECTORY, the rule number");
  uint64_t word = model.directory(20);
  DirEntry entry = DirEntry::unpack(word ^ uint64_t{3} << kDirEntryW);
  check(!(dir_status(word) != kEccUncorrectable) && entry.used && entry.copies == 1 && entry.head == planned[0].encode(),
        "the entry keeps the upset and names the first copy");
  auto state = [&](unsigned copy) { return Slot::unpack(model.slot_at(planned[copy].addr)).state; };
  check(state(0) == kPending && state(1) == kPending && state(2) == kEmpty && state(3) == kEmpty,
        "the copy that met the entry stays pending and no further copy is placed");
  check(model.copies_of(20).size() == 1 && model.link({false, planned[1].addr}) == 0,
        "only the first copy is on the list");
  check(((run(model, cmd_raw_range_read(0)).data[1] >> 16) & 0x3FFF) == 1 && entry.len_range == 0x10,
        "the checker stays counted and named");
  check(run(model, cmd_delete(20)).status == kEcc, "delete meets the failing entry");
}

// An upset of the rule's own entry at the start of a walk over its copy list stops the command
// there, with the entry, the checkers and the copies as they are
void test_walk_upsets() {
  std::printf("directory upset at the start of a list walk\n");
  Rule four = any_rule(20, 2);
  four.dst = {0x0A000000, 0};
  four.dst_len = 30;
  four.frame_len_low = 64;
  uint32_t directory_error = kErrDirectory << 16 | 20;
  auto fresh = []() {
    Model model;
    run(model, cmd_setup_partition(0, partition_of(kIpv4, span(0, 16))));
    run(model, cmd_raw_cnt_write(20, 5, 500, false, false));
    return model;
  };
  auto states = [](const Model& model, const std::vector<CopyAddr>& copies) {
    std::vector<unsigned> found;
    for (const CopyAddr& copy : copies) found.push_back(Slot::unpack(model.slot_at(copy.addr)).state);
    return found;
  };
  auto checker_count = [](Model& model) { return (run(model, cmd_raw_range_read(0)).data[1] >> 16) & 0x3FFF; };

  // Without an upset an insert walks twice, delete and modify action twice each
  Model plain = fresh();
  check(run(plain, cmd_insert(four)).status == kDone && plain.last_walks() == 2, "insert walks twice");
  std::vector<CopyAddr> placed = plain.copies_of(20);
  uint64_t installed = plain.directory(20);
  Model removed = plain;
  check(run(removed, cmd_delete(20)).status == kDone && removed.last_walks() == 2, "delete walks twice");

  // Delete and modify action stop at either pass and change nothing
  for (unsigned walk = 0; walk < 2; ++walk) {
    for (bool remove : {true, false}) {
      Model model = plain;
      model.arm_walk_upset(walk, kDirEntryW);
      Completion completion = run(model, remove ? cmd_delete(20) : cmd_modify_action(20, 7));
      bool same = model.directory(20) == (installed ^ uint64_t{3} << kDirEntryW) && checker_count(model) == 1;
      for (const CopyAddr& copy : placed) same = same && model.slot_at(copy.addr) == plain.slot_at(copy.addr);
      check(completion.status == kEcc && completion.data[0] == directory_error && same &&
                model.last_walks() == walk + 1 && model.installed_rules().count(20) == 1,
            std::string(remove ? "delete" : "modify action") + " stopped at pass " + std::to_string(walk) +
                ": DIRECTORY, nothing written");
    }
  }

  // The first check and the walk to valid leave every copy pending; only the second clears the
  // counter pair
  for (unsigned walk = 0; walk < 2; ++walk) {
    Model model = fresh();
    model.arm_walk_upset(walk, kDirEntryW);
    Completion completion = run(model, cmd_insert(four));
    DirEntry entry = DirEntry::unpack(model.directory(20) ^ uint64_t{3} << kDirEntryW);
    const CounterPair& pair = model.counter(20);
    check(completion.status == kEcc && completion.data[0] == directory_error &&
              !(dir_status(model.directory(20)) != kEccUncorrectable) && entry.used && entry.copies == 4 && entry.len_range == 0x10 &&
              checker_count(model) == 1 && states(model, placed) == std::vector<unsigned>(4, kPending) &&
              model.installed_rules().count(20) == 0 && (pair.packets == (walk == 0 ? 5u : 0u)),
          "insert stopped at walk " + std::to_string(walk) + ": entry, checker and pending copies kept");
    check(run(model, cmd_delete(20)).data[0] == directory_error && run(model, cmd_insert(four)).data[0] == directory_error,
          "delete and insert of the rule then meet the failing entry");
  }

  // A clean-up walk after a failed partition does not start, and the TCAM is not tried
  Model blocked = fresh();
  fill_bucket(blocked, 0, hash_h0(3));
  fill_bucket(blocked, 1, hash_h1(3));
  Model spilled = blocked;
  check(run(spilled, cmd_insert(four)).status == kDone && spilled.last_insert().where == InsertWhere::kTcam &&
            spilled.last_walks() == 3,
        "fourth copy blocked: clean-up walk, then the TCAM and two more walks");
  blocked.arm_walk_upset(0, kDirEntryW);
  Completion completion = run(blocked, cmd_insert(four));
  check(completion.status == kEcc && completion.data[0] == directory_error && blocked.tcam_occupancy() == 0 &&
            blocked.copies_of(20).size() == 3 && checker_count(blocked) == 1 &&
            DirEntry::unpack(blocked.directory(20) ^ uint64_t{3} << kDirEntryW).copies == 3,
        "clean-up of the partition stopped: three pending copies, no TCAM entry");

  // A clean-up after a failed first check does not start
  Model checked = fresh();
  checked.arm_insert_upset(1, 5);
  checked.arm_walk_upset(1, kDirEntryW);
  completion = run(checked, cmd_insert(four));
  check(completion.status == kEcc && completion.data[0] == directory_error &&
            states(checked, placed) == std::vector<unsigned>(4, kPending) && !(slot_status(checked.slot_at(placed[1].addr)) != kEccUncorrectable) &&
            checker_count(checked) == 1,
        "clean-up after the first check stopped: DIRECTORY, four pending copies");

  // A roll-back that does not start leaves the copies ahead of the failing one valid
  Model rolled = fresh();
  rolled.arm_insert_upset(0, 31, true);
  rolled.arm_walk_upset(2, kDirEntryW);
  completion = run(rolled, cmd_insert(four));
  check(completion.status == kEcc && completion.data[0] == directory_error &&
            states(rolled, placed) == std::vector<unsigned>({kPending, kValid, kValid, kValid}) &&
            rolled.installed_rules().count(20) == 1 && rolled.counter(20).packets == 0 && checker_count(rolled) == 1,
        "roll-back stopped: three copies valid, the oldest pending, the rule installed");
  Model refused = rolled;
  check(run(refused, cmd_delete(20)).data[0] == directory_error && refused.slot_at(placed[3].addr) == rolled.slot_at(placed[3].addr),
        "delete then meets the failing entry and changes nothing");
}

// An upset of the entry just before the retry sets it up anew is written over, and one just
// after stops the insert at the link of the retry's first copy
void test_retry_upset() {
  std::printf("directory upset around the retry\n");
  Rule rule = any_rule(40, 3);
  rule.dst = {0x0A001230, 0};
  rule.dst_len = 32;
  rule.sport_low = 0x0200;
  rule.sport_high = 0x13FF;
  uint32_t directory_error = kErrDirectory << 16 | 40;

  // Leave three free slots in the bucket pair, so the fourth combination fails the partition
  Model blocked;
  run(blocked, cmd_setup_partition(0, partition_of(kIpv4, span(0, 16))));
  fill_bucket(blocked, 0, hash_h0(0x1230), 3);
  fill_bucket(blocked, 1, hash_h1(0x1230));
  Model plain = blocked;
  check(run(plain, cmd_insert(rule)).status == kDone && plain.last_insert().retried &&
            plain.last_insert().copies == 1 && plain.last_walks() == 3 && dir_of(plain, 40).sport_range == 0x10 &&
            dir_of(plain, 40).copies == 1,
        "four combinations fail the partition, and the retry places one copy with checker 0");

  // Before the write: the same tables as without the upset
  Model before = blocked;
  before.arm_retry_upset(false, kDirEntryW);
  Completion completion = run(before, cmd_insert(rule));
  check(completion.status == kDone && before.directory(40) == plain.directory(40) &&
            before.copies_of(40) == plain.copies_of(40) && before.installed_rules().count(40) == 1,
        "upset before the retry's write is written over");

  // After the write: the retry's copy stays pending off the list, and its checker stays counted
  Model after = blocked;
  after.arm_retry_upset(true, kDirEntryW);
  completion = run(after, cmd_insert(rule));
  DirEntry entry = DirEntry::unpack(after.directory(40) ^ uint64_t{3} << kDirEntryW);
  unsigned first = plain.copies_of(40).front().addr;
  check(completion.status == kEcc && completion.data[0] == directory_error && !(dir_status(after.directory(40)) != kEccUncorrectable) &&
            entry.used && entry.copies == 0 && entry.sport_range == 0x10 &&
            Slot::unpack(after.slot_at(first)).state == kPending && after.installed_rules().count(40) == 0 &&
            ((run(after, cmd_raw_range_read(0)).data[1] >> 16) & 0x3FFF) == 1,
        "upset after the retry's write: DIRECTORY at the first link, one pending copy, checker counted");
}

// Positions that put destination bits 0 and 1 at gathered bits 0 and 8, which h0 folds together
std::vector<uint16_t> folded_positions() {
  std::vector<uint16_t> positions = {0, 2, 3, 4, 5, 6, 7, 8, 1};
  for (uint16_t p = 9; p < 16; ++p) positions.push_back(p);
  return positions;
}

// Destination address whose gathered value on folded_positions() is g
uint32_t folded_dst(unsigned g) {
  uint32_t dst = 0x0A000000u | (g & 0xFE00);
  dst |= g & 1;
  dst |= (g >> 8 & 1) << 1;
  dst |= (g & 0xFE) << 1;
  return dst;
}

Rule folded_host(unsigned number, unsigned bucket0, unsigned bucket1) {
  Rule rule = any_rule(number, 1);
  rule.dst = {folded_dst(gathered_for(bucket0, bucket1)) | (number & 0xFF) << 16, 0};
  rule.dst_len = 32;
  return rule;
}

// An upset of the inserting rule's own entry met when its head copy is relocated
void test_directory_upset_at_move() {
  std::printf("directory upset met by a move of the inserting rule's copy\n");
  Model model;
  run(model, cmd_setup_partition(0, partition_of(kIpv4, folded_positions())));

  // Copies 1 and 2 of rule 20 (g = 0x1235 and 0x1334) share bucket 0x27 of bank 0
  constexpr unsigned kAnchor = 200;
  for (unsigned i = 0; i < 8; ++i) run(model, cmd_insert(folded_host(900 + i, kAnchor, kAnchor)));
  for (unsigned i = 0; i < 3; ++i) run(model, cmd_insert(folded_host(910 + i, 0x27, kAnchor)));
  for (unsigned i = 0; i < 3; ++i) run(model, cmd_insert(folded_host(920 + i, kAnchor, 0x78)));
  for (unsigned i = 0; i < 4; ++i) run(model, cmd_insert(folded_host(930 + i, kAnchor, 0x7B)));
  Rule four = any_rule(20, 2);
  four.dst = {folded_dst(0x1234), 0};
  four.dst_len = 30;
  four.frame_len_low = 64;

  Model plain = model;
  check(run(plain, cmd_insert(four)).status == kDone && plain.last_insert().moves.size() == 1 &&
            plain.last_insert().moves[0].rule == 20,
        "without an upset the third copy moves the second");
  Move moved = plain.last_insert().moves[0];

  model.arm_directory_upset(2, kDirEntryW);
  Completion completion = run(model, cmd_insert(four));
  check(completion.status == kEcc && completion.data[0] == (kErrDirectory << 16 | 20),
        "PARITY, kind DIRECTORY, the rule number");
  check(model.last_insert().moves.size() == 1 && model.last_insert().moves[0].to == moved.to,
        "the move is made");
  uint64_t word = model.directory(20);
  DirEntry entry = DirEntry::unpack(word ^ uint64_t{3} << kDirEntryW);
  check(!(dir_status(word) != kEccUncorrectable) && entry.used && entry.copies == 2 && entry.head == moved.from,
        "the entry keeps the upset and still names the old place");
  auto state = [&](unsigned address) { return Slot::unpack(model.slot_at(address)).state; };
  check(state(moved.to) == kPending && state(moved.from) == kEmpty, "the moved copy is pending at its new place");
  check(Slot::unpack(model.slot(0, 0x27, 0)).rule == 910 && Slot::unpack(model.slot(0, 0x27, 3)).state == kEmpty,
        "the third copy is not put in");
  check(model.link_known({false, moved.to}) && (link_status(model.link({false, moved.to})) != kEccUncorrectable),
        "the link word moved with the copy");
  check(((run(model, cmd_raw_range_read(0)).data[1] >> 16) & 0x3FFF) == 1, "the checker stays counted");
  Completion removed = run(model, cmd_delete(20));
  check(removed.status == kEcc && removed.data[0] == (kErrDirectory << 16 | 20), "delete meets the failing entry");
}

// Directory parity, link words, the two passes of delete and modify, and the clean-up walk
void test_links() {
  std::printf("directory and copy links\n");
  Model model;
  run(model, cmd_setup_partition(0, partition_of(kIpv4, span(0, 16))));
  run(model, cmd_setup_partition(1, partition_of(kIpv6, span(112, 16))));

  // Formats
  check(link_word(1) == (1 | uint64_t{kEccLinkColumns[0]} << kLinkW) && link_status(link_word(1)) == kEccClean &&
            link_status(1) == kEccCorrected && link_status(3) == kEccUncorrectable && link_word(0) == 0,
        "link word {check, link}, 0 is a codeword");
  check(dir_word(1) == (1 | uint64_t{kEccDirColumns[0]} << kDirEntryW) && dir_status(dir_word(1)) == kEccClean &&
            dir_status(1) == kEccCorrected && dir_status(3) == kEccUncorrectable && dir_status(0) == kEccClean,
        "directory word {check, entry}, 0 is a codeword");

  // Four copies at g = 0 to 3 form a list from the last placed
  Rule four = any_rule(20, 2);
  four.dst = {0x0A000000, 0};
  four.dst_len = 30;
  check(run(model, cmd_insert(four)).status == kDone && model.copies_of(20).size() == 4, "rule 20 in four copies");
  std::vector<CopyAddr> placed = model.copies_of(20);
  DirEntry entry = DirEntry::unpack(model.directory(20));
  check(entry.used && entry.copies == 4 && entry.head == placed[3].encode() && (dir_status(model.directory(20)) != kEccUncorrectable),
        "directory head is the last copy placed");
  bool chain = true;
  for (unsigned i = 0; i < 4; ++i) {
    Completion read = run(model, cmd_raw_link_read(placed[i].addr, false));
    Link link = Link::unpack(read.data[0]);
    chain = chain && !read.uncorrectable && !read.corrected && !read.unpredictable &&
            read.data[1] == (link_word(read.data[0]) >> kLinkW);
    chain = chain && link.next_valid == (i > 0) && (i == 0 || link.next == placed[i - 1].addr);
    chain = chain && link.prev_valid == (i < 3) && (i == 3 || link.prev == placed[i + 1].addr);
  }
  check(chain, "links run from the head to the first copy placed, with good parity");
  check(model.linked_copies(20) == std::vector<CopyAddr>(placed.rbegin(), placed.rend()), "linked_copies follows them");
  Completion empty_link = run(model, cmd_raw_link_read(slot_address(5, 9, 1), false));
  check(!empty_link.unpredictable && empty_link.data[0] == 0 && empty_link.data[1] == 0,
        "link word of an empty slot reads 0 after the initialization");
  Completion empty_entry = run(model, cmd_raw_link_read(5, true));
  check(!empty_entry.unpredictable && empty_entry.data[0] == 0 && empty_entry.data[1] == 0,
        "link word of a TCAM entry reads 0 after the initialization");

  // Raw directory write and read with a flipped parity
  uint64_t saved = model.directory(20);
  run(model, bad_directory(20, saved));
  Completion read = run(model, cmd_raw_dir_read(20));
  check(read.uncorrectable && read.data[0] == static_cast<uint32_t>(saved) && read.data[1] == ((saved >> 32) & 0x3F) &&
            read.data[2] == ((saved >> kDirEntryW) ^ kTwoChecks),
        "RAW_DIR_READ returns the stored word with its UNCORRECTABLE flag");
  std::vector<SlotBits> before;
  for (const CopyAddr& copy : placed) before.push_back(model.slot_at(copy.addr));
  Completion removed = run(model, cmd_delete(20));
  Completion modified = run(model, cmd_modify_action(20, 7));
  Completion inserted = run(model, cmd_insert(four));
  uint32_t directory_error = kErrDirectory << 16 | 20;
  check(removed.status == kEcc && removed.data[0] == directory_error && modified.status == kEcc &&
            modified.data[0] == directory_error && inserted.status == kEcc && inserted.data[0] == directory_error,
        "insert, delete and modify: PARITY, kind DIRECTORY, the rule number");
  bool same = true;
  for (size_t i = 0; i < placed.size(); ++i) same = same && model.slot_at(placed[i].addr) == before[i];
  check(same && model.directory(20) == (saved ^ uint64_t{kTwoChecks} << kDirEntryW), "nothing changed");
  run(model, cmd_raw_dir_write(20, saved));
  check(model.directory(20) == saved, "rewrite with good parity restores the entry");

  // A link with bad parity stops both commands at the check pass
  uint64_t middle = model.link({false, placed[2].addr});
  run(model, bad_link(placed[2].addr, middle));
  check(run(model, cmd_raw_link_read(placed[2].addr, false)).uncorrectable, "RAW_LINK_READ flags the flipped word");
  uint32_t link_error = kErrLink << 16 | placed[2].addr;
  removed = run(model, cmd_delete(20));
  modified = run(model, cmd_modify_action(20, 7));
  same = true;
  for (size_t i = 0; i < placed.size(); ++i) same = same && model.slot_at(placed[i].addr) == before[i];
  check(removed.status == kEcc && removed.data[0] == link_error && modified.status == kEcc &&
            modified.data[0] == link_error && same && model.directory(20) == saved,
        "delete and modify: PARITY, kind LINK at the copy, nothing changed");
  run(model, cmd_raw_link_write(placed[2].addr, false, middle));

  // A link to a copy of another rule, an empty slot and the odd half of an IPv6 pair
  Rule other = host_at(21, 0x0100, 3);
  run(model, cmd_insert(other));
  Rule v6 = any_rule(22, 4);
  v6.profile = kIpv6;
  v6.src = {0, 0x20010DB800000000ull};
  v6.src_len = 32;
  run(model, cmd_insert(v6));
  unsigned other_slot = model.copies_of(21).at(0).addr;
  unsigned odd_half = model.copies_of(22).at(0).addr + 1;
  unsigned empty_slot = slot_address(0, 200, 3);
  Link redirected = Link::unpack(model.link({false, placed[3].addr}));
  for (unsigned target : {other_slot, empty_slot, odd_half}) {
    Link forged = redirected;
    forged.next = target;
    run(model, cmd_raw_link_write(placed[3].addr, false, forged.pack()));
    removed = run(model, cmd_delete(20));
    modified = run(model, cmd_modify_action(20, 7));
    uint32_t mismatch = kErrMismatch << 16 | target;
    check(removed.status == kEcc && removed.data[0] == mismatch && modified.status == kEcc &&
              modified.data[0] == mismatch && Slot::unpack(model.slot_at(placed[0].addr)).action == 2 &&
              model.copies_of(21).size() == 1 && model.directory(20) == saved,
          "link to " + hex(target) + ": PARITY, kind MISMATCH, nothing changed");
  }
  run(model, cmd_raw_link_write(placed[3].addr, false, redirected.pack()));

  // A list of the wrong form is a mismatch at the copy where the form breaks
  auto broken_form = [&](unsigned address, const Link& forged, const std::string& what) {
    uint64_t kept = model.link({false, address});
    run(model, cmd_raw_link_write(address, false, forged.pack()));
    Completion deleted = run(model, cmd_delete(20));
    Completion changed = run(model, cmd_modify_action(20, 7));
    uint32_t mismatch = kErrMismatch << 16 | address;
    check(deleted.status == kEcc && deleted.data[0] == mismatch && changed.status == kEcc &&
              changed.data[0] == mismatch && model.directory(20) == saved,
          what + ": PARITY, kind MISMATCH at " + hex(address));
    run(model, cmd_raw_link_write(address, false, kept));
  };
  Link head_link = Link::unpack(model.link({false, placed[3].addr}));
  Link forged = head_link;
  forged.prev_valid = true;
  broken_form(placed[3].addr, forged, "head with a previous copy");
  forged = Link::unpack(model.link({false, placed[2].addr}));
  forged.prev = placed[0].addr;
  broken_form(placed[2].addr, forged, "second copy pointing back elsewhere");
  forged = Link::unpack(model.link({false, placed[1].addr}));
  forged.next_valid = false;
  broken_form(placed[1].addr, forged, "list ending before the count");
  forged = Link::unpack(model.link({false, placed[0].addr}));
  forged.next_valid = true;
  forged.next = placed[3].addr;
  broken_form(placed[0].addr, forged, "list looping at the last copy");
  DirEntry short_entry = DirEntry::unpack(saved);
  short_entry.copies = 3;
  run(model, cmd_raw_dir_write(20, short_entry.pack()));
  removed = run(model, cmd_delete(20));
  check(removed.status == kEcc && removed.data[0] == (kErrMismatch << 16 | placed[1].addr),
        "count one short: MISMATCH at the third copy, which has a next copy");
  run(model, cmd_raw_dir_write(20, saved));

  // A LINK error of the check pass wins over a failing slot of the write pass
  run(model, spoil_slot(model, placed[3].addr));
  run(model, bad_link(placed[1].addr, model.link({false, placed[1].addr})));
  removed = run(model, cmd_delete(20));
  check(removed.status == kEcc && removed.data[0] == (kErrLink << 16 | placed[1].addr) &&
            Slot::unpack(model.slot_at(placed[0].addr)).rule == 20,
        "LINK at the third copy is reported before the failing head slot, nothing cleared");
  run(model, cmd_raw_link_write(placed[1].addr, false, model.link({false, placed[1].addr})));
  run(model, cmd_raw_slot_write(placed[3].addr, 0, slot_raw_word(model.slot_at(placed[3].addr), 0)));

  // The write pass of a delete reports the lowest failing slot and still removes the rule
  unsigned high = std::max(placed[0].addr, placed[1].addr);
  unsigned low = std::min(placed[0].addr, placed[1].addr);
  run(model, spoil_slot(model, high));
  run(model, spoil_slot(model, low));
  modified = run(model, cmd_modify_action(20, 8));
  check(modified.status == kEcc && modified.data[0] == low && Slot::unpack(model.slot_at(placed[3].addr)).action == 8,
        "modify: PARITY, kind SLOT at the lowest failing copy, the good copies written");
  removed = run(model, cmd_delete(20));
  check(removed.status == kEcc && removed.data[0] == low && model.slot_at(high) == SlotBits() &&
            !DirEntry::unpack(model.directory(20)).used && run(model, cmd_delete(20)).status == kRuleNotFound,
        "delete: PARITY, kind SLOT at the lowest, and the rule is gone");

  // TCAM links have no parity
  run(model, cmd_raw_link_write(6, true, 0x0FFFFFFF, true));
  read = run(model, cmd_raw_link_read(6, true));
  check(read.data[0] == 0x0FFFFFFF && !read.uncorrectable, "TCAM link: flip ignored, bit 28 reads 0");
}

// The clean-up walk of a failed partition and a move whose link word is bad
void test_clean_up() {
  std::printf("clean-up walk and moves\n");
  Rule four = any_rule(30, 2);
  four.dst = {0x0A000000, 0};
  four.dst_len = 30;
  four.frame_len_low = 64;
  auto blocked = []() {
    Model model;
    run(model, cmd_setup_partition(0, partition_of(kIpv4, span(0, 16))));
    fill_bucket(model, 0, hash_h0(3));
    fill_bucket(model, 1, hash_h1(3));
    return model;
  };

  // Without an upset the rule goes to the TCAM
  Model plain = blocked();
  check(run(plain, cmd_insert(four)).status == kDone && plain.last_insert().where == InsertWhere::kTcam &&
            plain.bank_occupancy(0) == 4,
        "fourth copy blocked: the partition is cleared and the TCAM takes the rule");

  // A pending copy with bad parity is cleared, and the insert ends with PARITY before the TCAM
  Model slot_upset = blocked();
  slot_upset.arm_insert_upset(1, 5);
  Completion completion = run(slot_upset, cmd_insert(four));
  unsigned second = slot_address(0, hash_h0(1), 0);
  check(completion.status == kEcc && completion.data[0] == (kErrSlot << 16 | second),
        "walk meets the failing copy: PARITY, kind SLOT at " + hex(second));
  check(slot_upset.tcam_occupancy() == 0 && slot_upset.bank_occupancy(0) == 4 && slot_upset.directory(30) == 0 &&
            slot_upset.range(0).ref_count == 0 && slot_upset.slot_at(second) == SlotBits(),
        "every copy cleared, no TCAM entry, free entry, checker released");

  // A state bit upset is a mismatch: the walk stops there and leaves the older copies pending
  Model state_upset = blocked();
  state_upset.arm_insert_upset(1, 296);
  completion = run(state_upset, cmd_insert(four));
  unsigned first = slot_address(0, hash_h0(0), 0);
  check(completion.status == kEcc && completion.data[0] == (kErrMismatch << 16 | second),
        "walk meets a copy turned empty: PARITY, kind MISMATCH");
  check(Slot::unpack(state_upset.slot_at(first)).state == kPending &&
            state_upset.slot_at(slot_address(0, hash_h0(2), 0)) == SlotBits() && state_upset.tcam_occupancy() == 0 &&
            state_upset.directory(30) == 0 && state_upset.range(0).ref_count == 0,
        "copy 0 stays pending, copy 2 cleared, free entry, checker released");

  // Rule number bit 2 (slot bit 274) upset with the check bits of its column leaves a clean copy
  // of rule 26, which the walk meets as a mismatch whatever the upset width
  std::vector<unsigned> cells = slot_codeword_bits(274);
  Model codeword_upset = blocked();
  codeword_upset.arm_insert_upset(1, cells);
  completion = run(codeword_upset, cmd_insert(four));
  check(completion.status == kEcc && completion.data[0] == (kErrMismatch << 16 | second),
        "walk meets a clean copy of another rule: PARITY, kind MISMATCH at " + hex(second));
  SlotBits restored = codeword_upset.slot_at(second);
  for (unsigned cell : cells) restored.set_bit(cell, !restored.bit(cell));
  check(codeword_upset.slot_status_at(second) == kEccClean && Slot::unpack(codeword_upset.slot_at(second)).rule == 26 &&
            slot_status(restored) == kEccClean && Slot::unpack(restored).rule == 30 &&
            Slot::unpack(restored).state == kPending,
        "exactly the armed bits inverted, the stored copy is clean and names rule 26");
  check(Slot::unpack(codeword_upset.slot_at(first)).state == kPending &&
            codeword_upset.slot_at(slot_address(0, hash_h0(2), 0)) == SlotBits() &&
            codeword_upset.tcam_occupancy() == 0 && codeword_upset.directory(30) == 0 &&
            codeword_upset.range(0).ref_count == 0,
        "codeword upset: copy 0 stays pending, copy 2 cleared, free entry, checker released");

  // A copy whose link is bad moves, and its list is not written
  Model model;
  run(model, cmd_setup_partition(0, partition_of(kIpv4, span(0, 16))));
  fill_bucket(model, 1, 40);
  fill_bucket(model, 1, 20);
  Rule mover = host_at(40, gathered_for(10, 41));
  run(model, cmd_insert(mover));
  for (unsigned i = 0; i < 3; ++i) run(model, cmd_insert(host_at(41 + i, gathered_for(10, 40))));
  unsigned old_address = slot_address(0, 10, 0);
  check(model.copies_of(40) == std::vector<CopyAddr>{{false, old_address}}, "rule 40 in bank 0 bucket 10 slot 0");
  uint64_t word = model.link({false, old_address});
  run(model, bad_link(old_address, word));
  run(model, cmd_insert(host_at(50, gathered_for(10, 20))));
  unsigned new_address = slot_address(1, 41, 0);
  check(model.last_insert().moves.size() == 1 && model.last_insert().moves[0].to == new_address &&
            Slot::unpack(model.slot_at(new_address)).rule == 40,
        "rule 40 moves to bank 1 bucket 41");
  check(DirEntry::unpack(model.directory(40)).head == old_address &&
            model.link({false, new_address}) == (word ^ uint64_t{kTwoChecks} << kLinkW),
        "head still names the old slot, the failing link is carried bit for bit");
  completion = run(model, cmd_delete(40));
  check(completion.status == kEcc && completion.data[0] == (kErrMismatch << 16 | old_address) &&
            Slot::unpack(model.slot_at(new_address)).rule == 40,
        "delete: PARITY, kind MISMATCH at the old slot, nothing changed");

  // A directory entry with bad parity is not pointed at the new slot, the link still moves
  Model stale;
  run(stale, cmd_setup_partition(0, partition_of(kIpv4, span(0, 16))));
  fill_bucket(stale, 1, 40);
  fill_bucket(stale, 1, 20);
  run(stale, cmd_insert(mover));
  for (unsigned i = 0; i < 3; ++i) run(stale, cmd_insert(host_at(41 + i, gathered_for(10, 40))));
  uint64_t entry_bits = stale.directory(40);
  run(stale, bad_directory(40, entry_bits));
  run(stale, cmd_insert(host_at(50, gathered_for(10, 20))));
  completion = run(stale, cmd_delete(40));
  check(stale.directory(40) == (entry_bits ^ uint64_t{kTwoChecks} << kDirEntryW) && stale.link({false, new_address}) == word &&
            completion.status == kEcc && completion.data[0] == (kErrDirectory << 16 | 40),
        "bad directory entry: left as it was, link carried, delete reports DIRECTORY");
  DirEntry repaired = DirEntry::unpack(entry_bits);
  repaired.head = new_address;
  run(stale, cmd_raw_dir_write(40, repaired.pack()));
  check(run(stale, cmd_delete(40)).status == kDone, "after the head is rewritten the delete goes through");

  // A neighbour whose link is bad is not pointed at the moved copy, the moved link is carried
  unsigned pair_base = 0;
  for (unsigned g = 0; g < (1u << 16) && !pair_base; g += 2)
    if (hash_h0(g) == 10 && hash_h1(g) != 40 && hash_h1(g) != 20 && hash_h1(g + 1) != 40 && hash_h1(g + 1) != 20)
      pair_base = g;
  Model neighbour;
  run(neighbour, cmd_setup_partition(0, partition_of(kIpv4, span(0, 16))));
  fill_bucket(neighbour, 1, 40);
  fill_bucket(neighbour, 1, 20);
  Rule two = any_rule(45, 1);
  two.dst = {0x0B000000u | pair_base, 0};
  two.dst_len = 31;
  run(neighbour, cmd_insert(two));
  std::vector<CopyAddr> two_copies = neighbour.copies_of(45);
  for (unsigned i = 0; i < 3; ++i) run(neighbour, cmd_insert(host_at(41 + i, gathered_for(10, 40))));
  uint64_t tail_word = neighbour.link(two_copies[0]);
  run(neighbour, bad_link(two_copies[1].addr, neighbour.link(two_copies[1])));
  uint64_t head_word = neighbour.link(two_copies[1]);
  run(neighbour, cmd_insert(host_at(50, gathered_for(10, 20))));
  const InsertTrace& moved = neighbour.last_insert();
  bool tail_moved = moved.moves.size() == 1 && moved.moves[0].from == two_copies[0].addr;
  check(two_copies.size() == 2 && two_copies[0].addr == slot_address(0, 10, 0) && tail_moved &&
            neighbour.link({false, moved.moves[0].to}) == tail_word && neighbour.link(two_copies[1]) == head_word,
        "tail copy moves, its link is carried, the failing head link is left as it was");
  completion = run(neighbour, cmd_delete(45));
  check(completion.status == kEcc && completion.data[0] == (kErrLink << 16 | two_copies[1].addr),
        "delete then stops at the head with LINK");

  // A good move carries the link and points the head at the new slot
  Model good;
  run(good, cmd_setup_partition(0, partition_of(kIpv4, span(0, 16))));
  fill_bucket(good, 1, 40);
  fill_bucket(good, 1, 20);
  run(good, cmd_insert(mover));
  for (unsigned i = 0; i < 3; ++i) run(good, cmd_insert(host_at(41 + i, gathered_for(10, 40))));
  run(good, cmd_insert(host_at(50, gathered_for(10, 20))));
  Completion link_read = run(good, cmd_raw_link_read(new_address, false));
  check(DirEntry::unpack(good.directory(40)).head == new_address && !link_read.unpredictable &&
            link_read.data[0] == word && run(good, cmd_delete(40)).status == kDone,
        "good link: carried to the new slot, head follows, delete DONE");
}

// A move writes a neighbour only when its good link points back at the old slot, whatever the
// entry holds, and the head only from a good entry that names the old slot
void test_move_neighbours() {
  std::printf("neighbours and head of a moved copy\n");
  unsigned old_address = slot_address(0, 10, 0);
  unsigned new_address = slot_address(1, 41, 0);
  unsigned previous = slot_address(2, 5, 1);
  unsigned next = slot_address(2, 6, 2);
  auto layout = []() {
    Model model;
    run(model, cmd_setup_partition(0, partition_of(kIpv4, span(0, 16))));
    fill_bucket(model, 1, 40);
    fill_bucket(model, 1, 20);
    run(model, cmd_insert(host_at(40, gathered_for(10, 41))));
    for (unsigned i = 0; i < 3; ++i) run(model, cmd_insert(host_at(41 + i, gathered_for(10, 40))));
    return model;
  };
  auto linked = [](bool next_valid, unsigned next_address, bool prev_valid, unsigned prev_address) {
    Link link;
    link.next_valid = next_valid;
    link.next = next_address;
    link.prev_valid = prev_valid;
    link.prev = prev_address;
    return link.pack();
  };
  auto moved = [&](Model& model) {
    run(model, cmd_insert(host_at(50, gathered_for(10, 20))));
    return model.last_insert().moves.size() == 1 && model.last_insert().moves[0].from == old_address &&
           model.last_insert().moves[0].to == new_address;
  };

  // Both neighbours point back: both follow, the head follows since the entry names the old slot
  Model both = layout();
  run(both, cmd_raw_link_write(old_address, false, linked(true, next, true, previous)));
  run(both, cmd_raw_link_write(previous, false, linked(true, old_address, false, 0)));
  run(both, cmd_raw_link_write(next, false, linked(false, 0, true, old_address)));
  check(moved(both) && both.link_data({false, previous}) == linked(true, new_address, false, 0) &&
            both.link_data({false, next}) == linked(false, 0, true, new_address) &&
            DirEntry::unpack(both.directory(40)).head == new_address,
        "neighbours that point back are pointed at the new slot, and the head follows");

  // A neighbour that names another copy, or the old slot with its valid bit clear, is left
  Model stale = layout();
  uint32_t previous_word = linked(false, old_address, true, 0x123);
  uint32_t next_word = linked(true, 0x456, true, 0x321);
  run(stale, cmd_raw_link_write(old_address, false, linked(true, next, true, previous)));
  run(stale, cmd_raw_link_write(previous, false, previous_word));
  run(stale, cmd_raw_link_write(next, false, next_word));
  check(moved(stale) && stale.link_data({false, previous}) == previous_word &&
            stale.link_data({false, next}) == next_word,
        "neighbours that do not point back are not written");

  // A failing neighbour is left as stored
  Model failing = layout();
  run(failing, cmd_raw_link_write(old_address, false, linked(true, next, false, 0)));
  run(failing, bad_link(next, linked(false, 0, true, old_address)));
  uint64_t failing_word = failing.link({false, next});
  check(moved(failing) && failing.link({false, next}) == failing_word, "a failing neighbour is not written");

  // An uncorrectable entry with used read as 0 still lets the neighbours follow and is left
  Model entry = layout();
  run(entry, cmd_raw_link_write(old_address, false, linked(true, next, false, 0)));
  run(entry, cmd_raw_link_write(next, false, linked(false, 0, true, old_address)));
  uint64_t stored = entry.directory(40) ^ 3;
  run(entry, cmd_raw_dir_write(40, stored & ((uint64_t{1} << kDirEntryW) - 1), true,
                               static_cast<unsigned>(stored >> kDirEntryW)));
  check(moved(entry) && entry.link_data({false, next}) == linked(false, 0, true, new_address) &&
            entry.directory(40) == stored,
        "failing entry: the next copy follows, the entry stays as written");

  // The head follows the entry, not the moved link's prev_valid
  Model elsewhere = layout();
  DirEntry other = DirEntry::unpack(elsewhere.directory_entry(40));
  other.head = previous;
  run(elsewhere, cmd_raw_dir_write(40, other.pack()));
  check(moved(elsewhere) && DirEntry::unpack(elsewhere.directory(40)).head == previous,
        "an entry whose head names another slot is not written");
  Model unused = layout();
  DirEntry freed = DirEntry::unpack(unused.directory_entry(40));
  freed.copies = 0;
  run(unused, cmd_raw_dir_write(40, freed.pack()));
  check(moved(unused) && DirEntry::unpack(unused.directory(40)).head == old_address,
        "an entry with no copies is not written");
}

// The destination range takes a checker when the source range cannot get one on a tie
void test_checker_tie() {
  std::printf("checker tie\n");
  Model model;
  run(model, cmd_setup_partition(0, partition_of(kIpv4, span(0, 16))));
  for (unsigned i = 0; i < kNumRanges; ++i) {
    RangeCfg cfg{kRangeFrameLen, static_cast<uint16_t>(i + 1), 2000, 1};
    if (i == 9) cfg = {kRangeDport, 1024, 65535, 1};
    run(model, cmd_raw_range_write(i, cfg));
  }
  Rule rule = host_at(60, 0x1234);
  rule.sport_low = 1024;
  rule.dport_low = 1024;
  Completion completion = run(model, cmd_insert(rule));
  DirEntry entry = DirEntry::unpack(model.directory(60));
  check(completion.status == kDone && entry.sport_range == 0 && entry.dport_range == (0x10 | 9) &&
            model.range(9).ref_count == 2 && model.last_insert().combinations == 6,
        "6 by 6 prefixes, no checker for the source: the destination shares checker 9, six combinations");

  // With a free checker the source range moves as before
  run(model, cmd_raw_range_write(4, RangeCfg()));
  rule.number = 61;
  rule.dst.lo ^= 0x100;
  completion = run(model, cmd_insert(rule));
  entry = DirEntry::unpack(model.directory(61));
  check(completion.status == kDone && entry.sport_range == (0x10 | 4) && entry.dport_range == 0,
        "with checker 4 free the source range takes it");

  // The retry moves the destination range when the source range cannot get a checker
  Model retry;
  for (unsigned i = 0; i < kNumRanges; ++i) {
    RangeCfg cfg{kRangeFrameLen, static_cast<uint16_t>(i + 1), 2000, 1};
    if (i == 3) cfg = {kRangeDport, 101, 102, 1};
    run(retry, cmd_raw_range_write(i, cfg));
  }
  Rule two_by_two = host_at(63, 0x4321);
  two_by_two.sport_low = 201;
  two_by_two.sport_high = 202;
  two_by_two.dport_low = 101;
  two_by_two.dport_high = 102;
  completion = run(retry, cmd_insert(two_by_two));
  entry = DirEntry::unpack(retry.directory(63));
  check(completion.status == kDone && retry.last_insert().retried && entry.sport_range == 0 &&
            entry.dport_range == (0x10 | 3) && retry.tcam_occupancy() == 2 && retry.range(3).ref_count == 2,
        "retry on a tie with no checker for the source: the destination shares checker 3, two TCAM entries");

  // Neither range can get a checker
  run(model, cmd_raw_range_write(9, {kRangeDport, 1, 2, 1}));
  rule.number = 62;
  rule.dst.lo ^= 0x200;
  rule.sport_low = 2048;
  check(run(model, cmd_insert(rule)).status == kNoRange && !DirEntry::unpack(model.directory(62)).used,
        "no checker for either range: NO_RANGE");
}

// Random insert, delete and modify against the rule list
// Program the chunks that a generated set is written for
void setup_chunks(Model& model, const UdfConfig& udf) {
  for (unsigned p = 0; p < kNumProfiles; ++p)
    for (unsigned c = 0; c < kUdfChunks; ++c)
      if (udf[p][c].enable) check(run(model, cmd_setup_udf(p, c, udf[p][c])).status == kDone, "SETUP_UDF of the set");
}

void test_engine_stream(RuleStyle style, uint64_t seed, unsigned commands) {
  GenOptions options;
  options.style = style;
  options.count = 3000;
  options.seed = seed;
  options.ipv6_share = 0.2;
  options.frame_len_share = 0.05;
  RuleSet set = generate_rules(options);
  std::array<PartCfg, kNumPartitions> parts = plan_partitions(set.rules);
  Model model;
  for (unsigned p = 0; p < kNumPartitions; ++p) run(model, cmd_setup_partition(p, parts[p]));
  for (unsigned i = 0; i < kNumActions; ++i) run(model, cmd_write_action(i, set.actions.table[i]));
  setup_chunks(model, set.udf);

  std::mt19937_64 rng(seed);
  unsigned chunk_changes = 0;
  unsigned statuses[8] = {};
  unsigned copy_faults = 0;
  unsigned differences = 0;
  unsigned moves = 0;
  std::string first;
  for (unsigned i = 1; i <= commands; ++i) {
    const Rule& rule = set.rules[rng() % set.rules.size()];
    unsigned op = rng() % 10;
    Completion completion;
    if (op < 6) {
      completion = run(model, cmd_insert(rule));
      moves += model.last_insert().total_moves;
    } else if (op < 9) {
      completion = run(model, cmd_delete(rule.number));
    } else {
      completion = run(model, cmd_modify_action(rule.number, static_cast<unsigned>(rng() % 64)));
    }
    ++statuses[completion.status & 7];

    // Move a chunk now and then in a UDF stream; the tables must still equal the rule list
    if (style == RuleStyle::kUdf && rng() % 16 == 0) {
      unsigned profile = static_cast<unsigned>(rng() % kNumProfiles);
      unsigned chunk = static_cast<unsigned>(rng() % kUdfChunks);
      UdfChunkCfg cfg = rng() % 2 ? set.udf[profile][chunk]
                                  : UdfChunkCfg{rng() % 4 != 0, static_cast<unsigned>(rng() % 2),
                                                static_cast<unsigned>(rng() % 64)};
      chunk_changes += run(model, cmd_setup_udf(profile, chunk, cfg)).status == kDone;
    }
    if (i % 500 == 0) {
      copy_faults += model.check_copies(first.empty() ? &first : nullptr);
      differences += model.check_rules(400, seed + i, first.empty() ? &first : nullptr);
    }
  }

  // Put back the set's own chunks and compare once more
  if (style == RuleStyle::kUdf) {
    setup_chunks(model, set.udf);
    differences += model.check_rules(2000, seed, first.empty() ? &first : nullptr);
  }

  // Count slots in use against the copies
  unsigned slots = 0;
  for (const auto& item : model.installed_rules())
    for (const CopyAddr& copy : model.copies_of(item.first))
      if (!copy.tcam) slots += item.second.profile == kIpv6 ? 2 : 1;
  unsigned occupancy = 0;
  for (unsigned bank = 0; bank < kNumBanks; ++bank) occupancy += model.bank_occupancy(bank);

  std::string name = std::string(style_name(style)) + " stream seed " + std::to_string(seed);
  std::printf("  %s: %u commands, DONE %u, RULE_EXISTS %u, RULE_NOT_FOUND %u, TABLE_FULL %u, NO_RANGE %u, %u moves, "
              "%zu rules in %u slots\n",
              name.c_str(), commands, statuses[kDone], statuses[kRuleExists], statuses[kRuleNotFound],
              statuses[kTableFull], statuses[kNoRange], moves, model.installed_rules().size(), occupancy);
  if (!first.empty()) std::printf("    %s\n", first.c_str());
  check(copy_faults == 0, name + ": copies where the directory says");
  check(differences == 0, name + ": slot-level lookup equals the linear search");
  check(slots == occupancy, name + ": BANK_OCC equals the slots of the copy lists");
  check(statuses[kDone] > commands / 4 && statuses[kRuleNotFound] > 0 && moves > 0, name + ": the stream did work");
  if (style == RuleStyle::kUdf) check(chunk_changes > 0, name + ": chunks moved during the stream");

  // The checks can fail: a freed entry and a changed action are both noticed
  Model broken = model;
  unsigned victim = model.installed_rules().begin()->first;
  run(broken, cmd_raw_dir_write(victim, 0));
  check(broken.check_copies() > 0, name + ": a freed directory entry with copies is noticed");
  Model changed = model;
  const CopyAddr copy = model.copies_of(victim).front();
  if (copy.tcam) {
    TcamBits bits = changed.tcam(copy.addr);
    bits.put(359, 11, (TcamEntry::unpack(bits).action + 1) % kNumActions);
    run(changed, cmd_raw_tcam_write(copy.addr, 2, tcam_raw_word(bits, 2)));
  } else {
    Slot slot = Slot::unpack(changed.slot_at(copy.addr));
    slot.action = (slot.action + 1) % kNumActions;
    run(changed, cmd_raw_slot_write(copy.addr, 2, slot_raw_word(encode_slot(slot.pack()), 2)));
  }
  KeyGenerator generator(seed);
  if (style == RuleStyle::kUdf) generator.set_udf(model.udf_config());
  const Rule& target = model.installed_rules().at(victim);
  unsigned noticed = 0;
  for (unsigned i = 0; i < 2000; ++i) {
    Key key = generator.hit(target);
    noticed += !(changed.table_winner(key) == changed.linear_winner(key));
  }
  check(noticed > 0, name + ": a changed action is noticed");
  check(model.check_copies() == 0, name + ": the copies made for these checks leave the model alone");
}

// The debug option checks after every engine command
void test_engine_debug_check() {
  std::printf("engine debug check\n");
  GenOptions options;
  options.style = RuleStyle::kAcl;
  options.count = 600;
  options.seed = 9;
  options.ipv6_share = 0.3;
  RuleSet set = generate_rules(options);
  std::array<PartCfg, kNumPartitions> parts = plan_partitions(set.rules);
  ModelOptions debug;
  debug.check_engine = true;
  debug.check_keys = 32;
  Model model(debug);
  for (unsigned p = 0; p < kNumPartitions; ++p) run(model, cmd_setup_partition(p, parts[p]));
  std::mt19937_64 rng(9);
  unsigned commands = 0;
  std::string error;
  try {
    for (; commands < 1500; ++commands) {
      const Rule& rule = set.rules[rng() % set.rules.size()];
      if (rng() % 3 == 0)
        run(model, cmd_delete(rule.number));
      else
        run(model, cmd_insert(rule));
    }
  } catch (const std::exception& failure) {
    error = failure.what();
  }
  if (!error.empty()) std::printf("    %s\n", error.c_str());
  check(error.empty() && commands == 1500 && !model.installed_rules().empty(),
        "1500 commands pass the check after each");
}

// A full rule set inserted in order, for speed and the fill figure
void test_fill(RuleStyle style, uint64_t seed) {
  GenOptions options;
  options.style = style;
  options.count = 8192;
  options.seed = seed;
  RuleSet set = generate_rules(options);
  std::array<PartCfg, kNumPartitions> parts = plan_partitions(set.rules);
  Model model;
  for (unsigned p = 0; p < kNumPartitions; ++p) run(model, cmd_setup_partition(p, parts[p]));
  setup_chunks(model, set.udf);

  auto start = std::chrono::steady_clock::now();
  unsigned done = 0;
  unsigned slots_at_refusal = 0;
  bool refused = false;
  for (const Rule& rule : set.rules) {
    unsigned status = run(model, cmd_insert(rule)).status;
    done += status == kDone;
    if (status != kDone && !refused) {
      refused = true;
      for (unsigned bank = 0; bank < kNumBanks; ++bank) slots_at_refusal += model.bank_occupancy(bank);
    }
  }
  double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
  std::printf("  %s seed %llu: %u of %zu inserted, first refusal at %u slots (%.1f%%), %.1f us per insert\n",
              style_name(style), static_cast<unsigned long long>(seed), done, set.rules.size(), slots_at_refusal,
              100.0 * slots_at_refusal / 8192, 1e6 * seconds / set.rules.size());
  std::string name = std::string(style_name(style)) + " fill seed " + std::to_string(seed);
  check(seconds / set.rules.size() < 1e-3, name + ": an insert takes under a millisecond");
  check(model.check_copies() == 0 && model.check_rules(3000, seed) == 0, name + ": tables equal the rule list");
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
  setup_chunks(model, set.udf);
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
  if (style == RuleStyle::kUdf) generator.set_udf(set.udf);
  unsigned mismatches = 0;
  unsigned hits = 0;
  for (unsigned i = 0; i < keys; ++i) {
    Key key = generator.draw(placed, 0.6, 0.3);
    Result expected = linear_search(placed, key, set.actions, set.udf);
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

  // Corrupt every copy of one placed rule that wins some of its own keys, and expect the
  // comparison to notice. A rule shadowed by a lower number would hide the change.
  if (style == RuleStyle::kAcl && placement.slots_used > 0) {
    std::map<unsigned, const Rule*> by_number;
    for (const Rule& rule : placed) by_number[rule.number] = &rule;
    const Rule* target = nullptr;
    std::vector<Key> winning;
    for (unsigned address = 0; address < 8192 && !target; ++address) {
      Slot slot = Slot::unpack(model.slot_at(address));
      if (slot.state != kValid || slot.kind == kKindIpv6Second || !by_number.count(slot.rule)) continue;
      const Rule* rule = by_number[slot.rule];
      for (unsigned i = 0; i < 50; ++i) {
        Key key = generator.hit(*rule);
        Result expected = linear_search(placed, key, set.actions);
        if (expected.hit && expected.rule == rule->number) winning.push_back(key);
      }
      if (!winning.empty()) target = rule;
    }
    unsigned old_action = target ? target->action : 0;
    unsigned new_action = (old_action + 1) % kNumActions;
    for (unsigned address = 0; target && address < 8192; ++address) {
      Slot slot = Slot::unpack(model.slot_at(address));
      if (slot.state == kEmpty || slot.rule != target->number) continue;
      slot.action = new_action;
      SlotBits bits = encode_slot(slot.pack());
      model.execute(cmd_raw_slot_write(address, 2, slot_raw_word(bits, 2)));
    }
    unsigned noticed = 0;
    for (const Key& key : winning)
      if (model.lookup(key).result != linear_search(placed, key, set.actions)) ++noticed;
    check(target && (noticed > 0 || set.actions.table[new_action] == set.actions.table[old_action]),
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

}  // namespace

// Every single and double flip of one word, against the decoder's rules
void test_code(unsigned id, const char* name, std::mt19937_64& rng) {
  const EccCode& code = ecc_code(id);
  unsigned width = code.data_w + code.check_w;
  unsigned words = (code.data_w + 31) / 32;

  // Columns: distinct, odd weight of at least 3
  bool columns_ok = true;
  for (unsigned i = 0; i < code.data_w; ++i) {
    unsigned weight = __builtin_popcount(code.columns[i]);
    columns_ok = columns_ok && weight >= 3 && weight % 2 == 1 && code.columns[i] < (1u << code.check_w);
    for (unsigned j = 0; j < i; ++j) columns_ok = columns_ok && code.columns[i] != code.columns[j];
  }
  check(columns_ok, std::string(name) + ": data columns distinct, odd weight 3 or more");

  unsigned clean = 0;
  unsigned single = 0;
  unsigned dual = 0;
  unsigned tried = 0;
  for (unsigned round = 0; round < 3; ++round) {
    std::vector<uint32_t> data(10, 0);
    for (unsigned w = 0; w < words; ++w) data[w] = round == 0 ? 0 : round == 1 ? 0xFFFFFFFFu : uint32_t(rng());
    if (code.data_w % 32) data[words - 1] &= (1u << (code.data_w % 32)) - 1;
    unsigned check_bits = ecc_check(code, data.data());

    // Flip bit a of the stored word, data bits first, then check bits
    auto flip = [&](std::vector<uint32_t>& stored, unsigned& stored_check, unsigned a) {
      if (a < code.data_w)
        stored[a / 32] ^= 1u << (a % 32);
      else
        stored_check ^= 1u << (a - code.data_w);
    };
    std::vector<uint32_t> copy = data;
    EccDecode none = ecc_decode(code, copy.data(), check_bits);
    clean += none.status == kEccClean && copy == data;
    for (unsigned a = 0; a < width; ++a) {
      std::vector<uint32_t> stored = data;
      unsigned stored_check = check_bits;
      flip(stored, stored_check, a);
      EccDecode one = ecc_decode(code, stored.data(), stored_check);
      bool named = a < code.data_w ? one.data_bit == int(a) : one.check_bit == int(a - code.data_w);
      single += one.status == kEccCorrected && stored == data && named;
      for (unsigned b = a + 1; b < width; ++b) {
        std::vector<uint32_t> twice = data;
        unsigned twice_check = check_bits;
        flip(twice, twice_check, a);
        flip(twice, twice_check, b);
        std::vector<uint32_t> as_stored = twice;
        EccDecode two = ecc_decode(code, twice.data(), twice_check);
        dual += two.status == kEccUncorrectable && twice == as_stored;
        ++tried;
      }
    }
  }
  check(clean == 3, std::string(name) + ": codewords decode clean");
  check(single == 3 * width, std::string(name) + ": every single flip corrected, " + std::to_string(single) + " of " +
                                 std::to_string(3 * width));
  check(dual == tried, std::string(name) + ": every double flip uncorrectable and left as stored, " +
                           std::to_string(dual) + " of " + std::to_string(tried));
}

void test_codes() {
  std::printf("SECDED codes\n");
  std::mt19937_64 rng(41);
  test_code(kCodeSlot, "slot (302, 10)", rng);
  test_code(kCodeAction, "action (31, 7)", rng);
  test_code(kCodeLink, "link (28, 7)", rng);
  test_code(kCodeDir, "directory (38, 7)", rng);
  test_code(kCodeCntPacket, "counter packet word (65, 8)", rng);
  test_code(kCodeCntByte, "counter byte word (66, 8)", rng);

  // Odd weight that names no column is uncorrectable too
  const EccCode& action = ecc_code(kCodeAction);
  unsigned unused = 0;
  for (unsigned syndrome = 1; syndrome < (1u << action.check_w) && !unused; ++syndrome) {
    if (__builtin_popcount(syndrome) < 3 || __builtin_popcount(syndrome) % 2 == 0) continue;
    bool used = false;
    for (unsigned i = 0; i < action.data_w; ++i) used = used || action.columns[i] == syndrome;
    if (!used) unused = syndrome;
  }
  uint32_t zero[2] = {0, 0};
  check(unused != 0 && ecc_decode(action, zero, unused).status == kEccUncorrectable && zero[0] == 0,
        "odd syndrome naming no column is uncorrectable");

  // The slot code leaves the reserved bits out
  SlotBits bits;
  bits.put(250, 6, 0x3F);
  bits.put(308, 2, 3);
  check(encode_slot(bits).get(310, 10) == 0 && slot_status(bits) == kEccClean, "reserved slot bits are not covered");
  check(slot_code_bit(249) == 249 && slot_code_bit(250) == 256 && slot_code_bit(301) == 307, "slot code data order");

  // Inverting a data bit with its column's check bits gives the codeword of the other data
  SlotBits data;
  for (unsigned i = 0; i < kEccSlotDataW; ++i) data.set_bit(slot_code_bit(i), rng() & 1);
  SlotBits codeword = encode_slot(data);
  unsigned hidden = 0;
  for (unsigned i = 0; i < kEccSlotDataW; ++i) {
    unsigned bit = slot_code_bit(i);
    std::vector<unsigned> cells = slot_codeword_bits(bit);
    SlotBits upset = codeword;
    for (unsigned cell : cells) upset.set_bit(cell, !upset.bit(cell));
    SlotBits other = data;
    other.set_bit(bit, !other.bit(bit));
    hidden += cells.size() >= 4 && cells.front() == bit && upset == encode_slot(other) && slot_status(upset) == kEccClean;
  }
  check(hidden == kEccSlotDataW, "slot codeword upsets decode clean as the other data, " + std::to_string(hidden) +
                                     " of " + std::to_string(kEccSlotDataW));
  unsigned refused = 0;
  for (unsigned bit : {250u, 308u, 310u, 319u}) {
    try {
      slot_codeword_bits(bit);
    } catch (const std::invalid_argument&) {
      ++refused;
    }
  }
  check(refused == 4, "no codeword upset of a reserved or check bit");

  // Counter words
  CounterPair pair{0x0123456789ABCDEFull, 0xFEDCBA9876543210ull, true, false, true};
  CounterWords stored = encode_counter(pair);
  unsigned status = kEccClean;
  check(decode_counter(stored, &status) == pair && status == kEccClean, "counter pair round trip");
  CounterWords hit = stored;
  hit.error = !hit.error;
  unsigned packet_status = 0;
  unsigned byte_status = 0;
  check(decode_counter(hit, &status, &packet_status, &byte_status) == pair && status == kEccCorrected &&
            packet_status == kEccClean && byte_status == kEccCorrected,
        "flipped error flag corrected in the byte word");
  hit.packet_check ^= 0x81;
  decode_counter(hit, &status, &packet_status, &byte_status);
  check(status == kEccUncorrectable && packet_status == kEccUncorrectable, "pair status is the worse word's");
}

// A matching IPv4 slot at bank 0, its address, and a key that hits it
struct Planted {
  Model model;
  unsigned address = 0;
  unsigned other = 0;
  Key key;
  Result clean;
};

Planted planted_slot() {
  Planted planted;
  Model& model = planted.model;
  model.set_upset_bits(1);
  PartCfg cfg;
  cfg.enable = true;
  for (unsigned j = 0; j < 16; ++j) cfg.pos[j] = static_cast<uint16_t>(48 + j);
  run(model, cmd_setup_partition(0, cfg));
  Action action;
  action.permit = true;
  action.redirect_en = true;
  action.redirect_port = 9;
  run(model, cmd_write_action(5, action));
  Key key;
  key.src.lo = 0x0A010203;
  key.dst.lo = 0xC0A80001;
  key.sport = 1000;
  key.dport = 80;
  key.proto = 6;
  unsigned gathered = gather(build_lookup_key(key, model.ranges()).gather_space, cfg.pos);
  planted.address = slot_address(0, hash_h0(gathered), 1);
  planted.other = slot_address(0, hash_h0(gathered), 2);
  Slot slot = ipv4_slot(100, 5, 0x0A010000, 16, 0xC0A80000, 24);
  slot.sport = 1000;
  slot.sport_len = 16;
  slot.proto_any = false;
  slot.proto = 6;
  write_slot(model, planted.address, slot);
  planted.key = key;
  planted.clean = model.lookup(key).result;
  return planted;
}

// DR-16: one flip anywhere in a matching slot leaves the result as it was
void test_corrected_fields() {
  std::printf("corrected slot fields\n");
  Planted planted = planted_slot();
  check(planted.clean.hit && planted.clean.rule == 100 && planted.clean.redirect_en, "clean slot hits rule 100");
  unsigned same = 0;
  unsigned events = 0;
  unsigned covered = 0;
  for (unsigned bit = 0; bit < kSlotW; ++bit) {
    if ((bit >= 250 && bit < 256) || bit == 308 || bit == 309) continue;
    ++covered;
    Model model = planted.model;
    model.upset_slot(planted.address, bit);
    Outcome outcome = model.lookup(planted.key);
    same += outcome.result == planted.clean && !outcome.result.error;
    events += outcome.cor.valid && outcome.cor.source == kSrcSlot && outcome.cor.addr == planted.address &&
              !outcome.cor.more && !outcome.unc.valid && outcome.posts.bucket_valid &&
              outcome.posts.bank_mask == 1 && outcome.posts.bucket == ((planted.address >> 2) & 0xFF);
  }
  check(covered == 312 && same == covered, "every one of 312 single flips gives the clean result, " +
                                               std::to_string(same) + " did");
  check(events == covered, "every single flip gives one corrected SLOT event and a bucket post");

  // Two flips give the fail-safe action and the uncorrectable event
  Model model = planted.model;
  model.set_upset_bits(2);
  model.upset_slot(planted.address, 296);
  Outcome outcome = model.lookup(planted.key);
  check(!outcome.result.hit && !outcome.result.error, "two flips of the state leave a pending slot that no key matches");
  model = planted.model;
  model.set_upset_bits(2);
  model.upset_slot(planted.address, 312);
  outcome = model.lookup(planted.key);
  check(outcome.result.error && !outcome.result.hit && outcome.unc.valid && outcome.unc.addr == planted.address &&
            !outcome.cor.valid && !outcome.posts.bucket_valid,
        "two check bit flips: fail-safe, uncorrectable event, no post");

  // A corrected winner action word is reported and posted, the result unchanged
  model = planted.model;
  model.upset_action(5, 3);
  outcome = model.lookup(planted.key);
  check(outcome.result == planted.clean && outcome.cor.valid && outcome.cor.source == kSrcAction &&
            outcome.cor.addr == 5 && outcome.posts.action_valid && outcome.posts.action == 5,
        "corrected action word: clean result, ACTION event and post");
  model.upset_slot(planted.address, 7);
  outcome = model.lookup(planted.key);
  check(outcome.cor.valid && outcome.cor.source == kSrcSlot && outcome.cor.more, "slot and action corrected: MORE");
  model = planted.model;
  model.upset_slot(planted.address, 7);
  model.set_upset_bits(2);
  model.upset_action(5, 3);
  outcome = model.lookup(planted.key);
  check(outcome.result.error && outcome.unc.source == kSrcAction && outcome.cor.valid && outcome.cor.source == kSrcSlot &&
            !outcome.cor.more,
        "uncorrectable action word with a corrected slot: one event of each class");
}

// Raw modes and the stored words of a bucket
void test_raw_modes() {
  std::printf("raw write modes\n");
  Planted planted = planted_slot();
  Model model = planted.model;
  unsigned address = planted.address;

  // DR-19: two planted errors in different words of one slot
  Word128 word0 = slot_raw_word(model.slot_at(address), 0);
  word0.lo ^= uint64_t{1} << 2;
  run(model, cmd_raw_slot_write(address, 0, word0, true));
  check(model.slot_status_at(address) == kEccCorrected, "raw flip of bit 2 leaves the slot corrected");
  Completion read = run(model, cmd_raw_slot_read(address, 0));
  check(read.corrected && !read.uncorrectable && read.data[0] == static_cast<uint32_t>(word0.lo),
        "raw read returns the stored word and CORRECTED");
  Word128 word2 = slot_raw_word(model.slot_at(address), 2);
  word2.lo ^= uint64_t{1} << 57;
  run(model, cmd_raw_slot_write(address, 2, word2, true));
  check(model.slot_status_at(address) == kEccUncorrectable && slot_raw_word(model.slot_at(address), 0) == word0,
        "a second raw write keeps the first error: uncorrectable");
  Outcome outcome = model.lookup(planted.key);
  check(outcome.result.error && outcome.unc.addr == address, "lookups see the double error");

  // An encoded write starts from the corrected data of the slot
  model = planted.model;
  model.upset_slot(address, 10);
  Word128 word1 = slot_raw_word(model.slot_at(address), 1);
  run(model, cmd_raw_slot_write(address, 1, word1));
  check(model.slot_status_at(address) == kEccClean &&
            model.slot_at(address) == encode_slot(planted.model.slot_at(address)),
        "encoded write of word 1 repairs word 0 from the corrected data");

  // Neighbours: corrected ones re-encoded by an encoded write, carried as stored by a raw one
  model = planted.model;
  write_slot(model, planted.other, ipv4_slot(7, 1, 0, 0, 0, 0));
  SlotBits neighbour = model.slot_at(planted.other);
  model.upset_slot(planted.other, 20);
  SlotBits flipped = model.slot_at(planted.other);
  Word128 data = slot_raw_word(model.slot_at(address), 0);
  run(model, cmd_raw_slot_write(address, 0, data, true));
  check(model.slot_at(planted.other) == flipped, "raw write carries a corrected neighbour as stored");
  run(model, cmd_raw_slot_write(address, 0, data));
  check(model.slot_at(planted.other) == neighbour, "encoded write re-encodes a corrected neighbour");
  model.set_upset_bits(2);
  model.upset_slot(planted.other, 20);
  flipped = model.slot_at(planted.other);
  run(model, cmd_raw_slot_write(address, 0, data));
  check(model.slot_at(planted.other) == flipped, "encoded write carries an uncorrectable neighbour as stored");
  Word128 checks = slot_raw_word(model.slot_at(address), 2);
  checks.lo ^= uint64_t{0x3FF} << 54;
  run(model, cmd_raw_slot_write(address, 2, checks));
  check(model.slot_status_at(address) == kEccClean, "encoded write ignores the given check bits");

  // Action words
  Action action;
  action.dscp_en = true;
  action.dscp = 12;
  unsigned good = static_cast<unsigned>(action_word(action) >> kActionW);
  run(model, cmd_write_action(7, action, true, good ^ 1));
  read = run(model, cmd_read_action(7));
  check(read.corrected && read.data[0] == action.pack() && read.data[1] == (good ^ 1u), "raw WRITE_ACTION stored as given");
  run(model, cmd_write_action(7, action, false, good ^ 1));
  read = run(model, cmd_read_action(7));
  check(!read.corrected && !read.uncorrectable && read.data[1] == good, "encoded WRITE_ACTION ignores the check bits");

  // Directory and links
  run(model, cmd_raw_dir_write(30, 0x2512345678ull, true, 0x55));
  read = run(model, cmd_raw_dir_read(30));
  unsigned planted_status = dir_status(0x2512345678ull | uint64_t{0x55} << kDirEntryW);
  check(read.data[0] == 0x12345678 && read.data[1] == 0x25 && read.data[2] == 0x55 && planted_status != kEccClean &&
            read.uncorrectable == (planted_status == kEccUncorrectable) &&
            read.corrected == (planted_status == kEccCorrected),
        "raw directory write and read with its flags");
  run(model, cmd_raw_link_write(0x123, false, 0xABCDEF1, true, 0x2A));
  read = run(model, cmd_raw_link_read(0x123, false));
  check(read.data[0] == 0xABCDEF1 && read.data[1] == 0x2A, "raw link write and read");
  run(model, cmd_raw_link_write(0x123, false, 0xABCDEF1));
  read = run(model, cmd_raw_link_read(0x123, false));
  check(read.data[1] == (link_word(0xABCDEF1) >> kLinkW) && !read.corrected, "encoded link write");
  run(model, cmd_raw_link_write(9, true, 0xABCDEF1, true, 0x2A));
  read = run(model, cmd_raw_link_read(9, true));
  check(read.data[0] == 0xABCDEF1 && read.data[1] == 0 && !read.corrected && !read.uncorrectable,
        "TCAM link: raw ignored, no check bits");

  // Counters
  CounterWords stored = encode_counter({1000, 64000, false, false, false});
  stored.packets = 1000 ^ 8;
  run(model, cmd_raw_cnt_write_raw(77, stored));
  read = run(model, cmd_raw_cnt_read(77, false));
  check(read.corrected && read.data[0] == (1000 ^ 8) && read.data[1] == 0 && read.data[2] == (stored.packet_check << 8),
        "RAW_CNT_READ of the packet word: stored bits, CORRECTED");
  read = run(model, cmd_raw_cnt_read(77, true));
  check(!read.corrected && read.data[0] == 64000 && read.data[2] == (stored.byte_check << 8), "byte word clean");
  check(model.counter_words(77) == stored, "RAW_CNT_READ changes nothing");
  read = run(model, cmd_read_counter(77, false));
  check(read.corrected && !read.uncorrectable && read.data[0] == 1000 && model.cor_count() == 1 &&
            model.counter_words(77) == encode_counter({1000, 64000, false, false, false}),
        "READ_CNT: corrected pair, CORRECTED, event, written back re-encoded");
  run(model, cmd_raw_cnt_write(78, 5, 6, true, false, true));
  read = run(model, cmd_raw_cnt_read(78, true));
  check(read.data[2] == (2u | (encode_counter({5, 6, true, false, true}).byte_check << 8)),
        "encoded RAW_CNT_WRITE sets the error flag");
  read = run(model, cmd_read_counter(78, true));
  check(read.uncorrectable && read.sat_packets && model.counter(78) == CounterPair(), "error flag read and cleared");
}

// Engine writes of a bucket with a corrected and an uncorrectable neighbour
void test_engine_writes() {
  std::printf("engine bucket writes\n");
  Model model;
  model.set_upset_bits(1);
  run(model, cmd_setup_partition(0, partition_of(kIpv4, span(0, 16))));
  Rule rule = any_rule(10, 1);
  rule.dst = {0x0A000001, 0};
  rule.dst_len = 32;
  run(model, cmd_insert(rule));
  CopyAddr copy = model.copies_of(10).at(0);
  unsigned base = copy.addr & ~3u;
  unsigned corrected = base + ((copy.addr + 1) & 3);
  unsigned broken = base + ((copy.addr + 2) & 3);
  write_slot(model, corrected, ipv4_slot(500, 1, 0x0B000000, 8, 0, 0));
  write_slot(model, broken, ipv4_slot(501, 1, 0x0C000000, 8, 0, 0));
  SlotBits good = model.slot_at(corrected);
  model.upset_slot(corrected, 100);
  model.set_upset_bits(2);
  model.upset_slot(broken, 100);
  SlotBits kept = model.slot_at(broken);
  check(run(model, cmd_modify_action(10, 2)).status == kDone, "modify action of rule 10");
  check(model.slot_at(corrected) == good && model.slot_at(broken) == kept,
        "the modify's bucket write re-encodes the corrected slot and keeps the uncorrectable one");
  model.set_upset_bits(1);
  model.upset_slot(corrected, 101);
  check(run(model, cmd_delete(10)).status == kDone && model.slot_at(copy.addr) == SlotBits() &&
            model.slot_at(corrected) == good && model.slot_at(broken) == kept,
        "delete's bucket write does the same");
  check(model.directory(10) == 0, "deleted entry freed");
}

// Scrub reads, fixes, the hard-error table and the walk
void test_repair() {
  std::printf("scrub, repair and walk\n");
  Planted planted = planted_slot();
  Model model = planted.model;
  unsigned address = planted.address;
  unsigned bucket = (address >> 2) & 0xFF;
  model.upset_slot(address, 40);
  model.upset_slot(slot_address(6, bucket, 3), 2);
  model.set_upset_bits(2);
  model.upset_slot(slot_address(3, bucket, 0), 2);
  model.set_upset_bits(1);
  model.upset_action(bucket, 4);
  model.upset_counter(bucket, 70);
  ScrubRead peek = model.peek_scrub(bucket);
  check(peek.cor.valid && peek.cor.source == kSrcScrubSlot && peek.cor.addr == address && peek.cor.more &&
            peek.unc.valid && peek.unc.addr == slot_address(3, bucket, 0) && !peek.unc.more &&
            peek.posts.bucket_valid && peek.posts.bank_mask == 0x41 && peek.posts.bucket == bucket &&
            peek.posts.action_valid && peek.posts.action == bucket && peek.counter_cor.valid &&
            peek.counter_cor.addr == bucket && !peek.counter_unc.valid,
        "scrub read finds both classes, posts banks 0 and 6 and the action word, and the counter");

  // One pass: the corrected words repaired, the uncorrectable one kept, events recorded once
  SlotBits kept = model.slot_at(slot_address(3, bucket, 0));
  model.scrub(256);
  check(model.slot_status_at(address) == kEccClean && model.slot_status_at(slot_address(6, bucket, 3)) == kEccClean &&
            model.slot_at(slot_address(3, bucket, 0)) == kept && action_word_status(model.action_word_at(bucket)) == kEccClean,
        "a pass repairs the corrected slots and the action word and keeps the uncorrectable slot");
  check(model.cor_count() == 2 && model.unc_count() == 1 && model.corrected_record().source == kSrcScrubSlot &&
            model.cor_addr() == address,
        "one corrected bank event and one counter event, one uncorrectable event");
  unsigned status = 0;
  model.counter(bucket, &status);
  check(status == kEccClean && model.scrub_pointer() == 256 && model.scrub_passes() == 1 &&
            model.scrub_status() == (1u << 16) && model.scrub_pos() == (256u | 256u << 16),
        "counter rewritten, pointers and passes advanced");

  // A stuck bit: repaired once, then a hard error, then filtered until the pass ends
  model.scrub(bucket);
  model.upset_slot(address, 40);
  model.scrub(1);
  model.upset_slot(address, 40);
  model.post_fixes(model.lookup(planted.key).posts);
  check(model.hard_count() == 1 && model.hard_addr() == (bucket | 1u << 16) &&
            (model.irq_events() & kIrqEventHardError) && model.slot_status_at(address) == kEccCorrected,
        "a post of a slot repaired in this pass is a hard error and is not fixed");
  model.post_fixes(model.lookup(planted.key).posts);
  check(model.hard_count() == 1, "later posts of it are filtered");
  model.scrub(256);
  check(model.slot_status_at(address) == kEccClean && model.hard_count() == 1, "the next pass repairs it again");

  // Uncorrectable counters are rewritten with the error flag
  model.set_upset_bits(2);
  model.upset_counter(300, 5);
  model.scrub((300 - model.scrub_pointer()) & 0x1FFF);
  std::vector<ScrubRead> counter_read = model.scrub(1);
  CounterPair pair = model.counter(300, &status);
  check(status == kEccClean && pair.error && counter_read[0].counter_unc.valid &&
            counter_read[0].counter_unc.addr == 300 && model.unc_addr() != 300,
        "scrubbed uncorrectable counter: error flag, re-encoded, event");

  // The fix queue: banks of a held bucket merge, a held action is a duplicate, a full queue drops
  Model queued = planted.model;
  for (unsigned i = 0; i < 7; ++i) {
    FixPosts posts;
    posts.bucket_valid = true;
    posts.bucket = 10 + i;
    posts.bank_mask = 1;
    queued.queue_fixes(posts);
  }
  FixPosts merge;
  merge.bucket_valid = true;
  merge.bucket = 10;
  merge.bank_mask = 4;
  merge.action_valid = true;
  merge.action = 99;
  queued.queue_fixes(merge);
  FixPosts again;
  again.action_valid = true;
  again.action = 99;
  queued.queue_fixes(again);
  check(queued.fix_queue().size() == 8 && queued.fix_queue()[0].bank_mask == 5 && queued.fix_drops() == 0,
        "eight entries: merged banks, a duplicate action index not counted");
  FixPosts full;
  full.bucket_valid = true;
  full.bucket = 200;
  full.bank_mask = 2;
  queued.queue_fixes(full);
  check(queued.fix_queue().size() == 8 && queued.fix_drops() == 1, "a post on a full queue is dropped and counted");
  queued.upset_slot(slot_address(2, 10, 1), 33);
  check(queued.run_fix() && queued.fix_queue().size() == 7 && queued.slot_status_at(slot_address(2, 10, 1)) == kEccClean,
        "the oldest entry runs first and repairs bank 2 of bucket 10");
  while (queued.run_fix()) {
  }
  check(!queued.run_fix(), "an empty queue runs nothing");
  model.drop_fix();
  check(model.fix_drops() == 1, "FIX_DROPS counts a drop");

  // Directory and link walk
  Model walk = planted.model;
  walk.set_upset_bits(1);
  walk.upset_directory(3, 5);
  walk.upset_link(3, 5);
  walk.set_upset_bits(2);
  walk.upset_directory(9, 5);
  WalkStep step = walk.peek_walk(3);
  check(step.cor.valid && step.cor.source == kSrcDirectory && step.cor.addr == 3 && step.cor.more && !step.unc.valid,
        "walk step: DIRECTORY with MORE for a corrected entry and link");
  walk.walk(10);
  check(walk.directory(3) == 0 && walk.link({false, 3}) == 0 && walk.directory(9) != 0 && walk.cor_count() == 1 &&
            walk.unc_count() == 1 && walk.uncorrectable_record().source == kSrcDirectory && walk.unc_addr() == 9 &&
            walk.walk_status() == 10,
        "walk repairs corrected words, keeps the uncorrectable entry and reports it");
  walk.walk(8182);
  check(walk.walk_status() == 1u << 16, "WALK_STATUS wraps and counts a pass");
  check(walk.walk_until(1u << 16 | 100).size() == 100 && walk.walk_pointer() == 100, "walk up to a WALK_STATUS");

  // Positions read from the registers, and the range of corrected events of a key sequence
  Model until = planted.model;
  unsigned until_reads = 2 * 256 + 5;
  check(until.scrub_until(2u << 16 | 5, (until_reads & 0x1FFF) << 16 | (until_reads & 0x7FF)).size() == until_reads &&
            until.scrub_status() == (2u << 16 | 5),
        "scrub up to a SCRUB_STATUS and SCRUB_POS");
  check(until.scrub_until(0, 0).empty(), "a position behind the model's makes no read");
  until.upset_slot(planted.address, 9);
  Model::EventRange range = until.lookup_events({planted.key, planted.key, planted.key});
  check(range.corrected_low == 1 && range.corrected_high == 3 && range.uncorrectable == 0 &&
            until.slot_status_at(planted.address) == kEccCorrected,
        "three keys on a corrected slot: one to three corrected events");
}

namespace {

Command make_command(unsigned opcode) {
  Command command;
  command.opcode = opcode;
  return command;
}

// MAC profile: key builder and range checkers
void test_mac_key() {
  std::printf("MAC key builder\n");
  Key key;
  key.profile = kMac;
  key.src = {0x001122334455ull, 0};
  key.dst = {0x66778899AABBull, 0};
  key.ethertype = 0x0800;
  key.pcp = 5;
  key.vlan = 100;
  key.in_port = 7;
  key.frame_len = 1500;
  key.sport = 1234;
  key.dport = 80;
  key.proto = 6;
  key.dscp = 0x2A;
  key.tcp_flags = 0x12;
  key.frag = 2;

  std::array<RangeCfg, kNumRanges> ranges{};
  ranges[0] = {kRangeSport, 0x0800, 0x0800, 1};
  ranges[1] = {kRangeDport, 0, 0, 1};
  ranges[2] = {kRangeSport, 1234, 1234, 1};
  ranges[3] = {kRangeDport, 80, 80, 1};
  ranges[4] = {kRangeFrameLen, 1500, 1500, 1};
  LookupKey lkey = build_lookup_key(key, ranges);
  check(lkey.profile == kMac && lkey.lane0.lo == 0x445566778899AABBull && lkey.lane0.hi == 0x112233 &&
            lkey.lane1.zero(),
        "MAC lane 0 is {32'b0, src, dst} and lane 1 is 0");
  const CommonBits& common = lkey.common;
  check(common.get(0, 16) == 0x0800 && common.get(16, 16) == 0 && common.get(32, 8) == 0 && common.get(40, 6) == 5 &&
            common.get(46, 8) == 0 && common.get(54, 12) == 100 && common.get(66, 6) == 7 && common.get(72, 2) == 0,
        "MAC common lane: EtherType as sport, PCP in dscp[2:0], IP fields 0");
  check(common.get(74, 16) == 0x13, "checkers on sport compare the EtherType, on dport 0 (range_hit 0x13)");
  check(lkey.gather_space.bit(267) && lkey.gather_space.bit(296) && !lkey.gather_space.bit(297) &&
            lkey.gather_space.bit(298) && lkey.gather_space.get(299, 3) == 0 && lkey.gather_space.get(96, 32) == 0 &&
            lkey.gather_space.get(128, 64) == 0 && lkey.gather_space.bit(48 + 2) && !lkey.gather_space.bit(47),
        "MAC gather positions: EtherType 256-271, PCP 296-298, source 48-95, zero above 95");

  // IP keys ignore the EtherType and PCP
  Key ip = key;
  ip.profile = kIpv4;
  LookupKey ip_lkey = build_lookup_key(ip, ranges);
  check(ip_lkey.lane0.lo == 0x2233445588990000ull + 0xAABB && ip_lkey.lane0.hi == 0 &&
            ip_lkey.common.get(0, 16) == 1234 && ip_lkey.common.get(16, 16) == 80 &&
            ip_lkey.common.get(40, 6) == 0x2A && ip_lkey.common.get(74, 16) == 0x1C,
        "IPv4 key ignores EtherType and PCP (range_hit 0x1C)");
  ip.ethertype = 0x86DD;
  ip.pcp = 2;
  check(build_lookup_key(ip, ranges).gather_space == ip_lkey.gather_space, "IPv4 gather space without EtherType and PCP");
  Key other = key;
  other.sport = 9;
  other.dport = 9;
  other.proto = 17;
  other.dscp = 1;
  other.tcp_flags = 0xFF;
  other.frag = 1;
  other.src.hi = 0xFFFF;
  other.src.lo |= 0xFFFF000000000000ull;
  check(build_lookup_key(other, ranges).gather_space == lkey.gather_space, "MAC gather space ignores the IP fields");

  // Rule-level match of a MAC rule
  Rule rule;
  rule.profile = kMac;
  rule.src = {0x001122000000ull, 0};
  rule.src_len = 24;
  rule.dst = {0x66778899AABBull, 0};
  rule.dst_len = 48;
  rule.sport_low = 0x0800;
  rule.sport_high = 0x0806;
  rule.dscp = 5;
  rule.dscp_mask = 7;
  check(rule_matches(rule, key), "MAC rule: OUI, host, EtherType range and PCP");
  Key miss = key;
  miss.src.lo ^= uint64_t{1} << 24;
  check(!rule_matches(rule, miss), "MAC rule: source bit 24 inside the OUI misses");
  miss = key;
  miss.src.lo ^= uint64_t{1} << 23;
  check(rule_matches(rule, miss), "MAC rule: source bit 23 below the OUI is ignored");
  miss = key;
  miss.ethertype = 0x0807;
  check(!rule_matches(rule, miss), "MAC rule: EtherType above the range misses");
  miss = key;
  miss.pcp = 4;
  check(!rule_matches(rule, miss), "MAC rule: PCP 4 misses PCP 5 mask 7");
  miss = key;
  miss.profile = kIpv4;
  check(!rule_matches(rule, miss), "MAC rule: IPv4 key misses");
  miss.profile = kReserved;
  check(!rule_matches(rule, miss), "MAC rule: profile 3 key misses");
  rule.src_len = 60;
  rule.src = {0x001122334455ull, 0};
  check(rule_matches(rule, key), "MAC rule: length 60 acts as 48");
}

// A slot and a TCAM entry that match every key of their kind
Slot wildcard_slot(unsigned kind, unsigned rule, unsigned action) {
  Slot slot;
  slot.kind = kind;
  slot.state = kValid;
  slot.rule = rule;
  slot.action = action;
  return slot;
}

TcamEntry wildcard_entry(unsigned kind, unsigned rule, unsigned action) {
  TcamEntry entry;
  entry.kind = kind;
  entry.state = kValid;
  entry.rule = rule;
  entry.action = action;
  return entry;
}

Key key_of(unsigned profile) {
  Key key;
  key.profile = profile;
  key.src = {0x0000AAAA00001234ull, 0};
  key.dst = {0x0000BBBB00001234ull, 0};
  if (profile == kIpv6) key.src = {0x1234, 0x1};
  return key;
}

// Kind rules of every profile in slots, the TCAM and the results of profile 3
void test_mac_kinds() {
  std::printf("MAC and reserved kind rules\n");
  Model model;
  Action fail_safe;
  fail_safe.cpu_copy = true;
  fail_safe.policer_en = true;
  fail_safe.policer_idx = 1;
  Action mac_default;
  mac_default.redirect_en = true;
  mac_default.redirect_port = 2;
  run(model, cmd_write_default(kIpv4, true, fail_safe));
  run(model, cmd_write_default(kMac, false, mac_default));
  for (unsigned p = 0; p < 3; ++p) run(model, cmd_setup_partition(p, partition_of(p, span(0, 16))));
  check(model.part_cfg_register(2) == 0x5 && model.partition(2).profile == kMac, "PART_CFG of a MAC partition is 0x5");

  // Every kind in bucket 0x26 of each partition's first bank, which all keys gathering 0x1234 probe
  const unsigned bucket = hash_h0(0x1234);
  check(bucket == 0x26, "h0(0x1234) = 0x26");
  for (unsigned p = 0; p < 3; ++p) {
    unsigned base = 10 * (p + 4);
    write_slot(model, slot_address(2 * p, bucket, 0), wildcard_slot(kKindIpv4, base, 1));
    write_slot(model, slot_address(2 * p, bucket, 1), wildcard_slot(kKindMac, base + 1, 1));
    write_slot(model, slot_address(2 * p, bucket, 2), wildcard_slot(kKindIpv6First, base + 2, 1));
    write_slot(model, slot_address(2 * p, bucket, 3), wildcard_slot(kKindIpv6Second, base + 2, 1));
  }
  check(model.table_winner(key_of(kIpv4)).rule == 40, "IPv4 key: kind 0 of the IPv4 partition only");
  check(model.table_winner(key_of(kIpv6)).rule == 52, "IPv6 key: the kind 1 and 2 pair of the IPv6 partition only");
  check(model.table_winner(key_of(kMac)).rule == 61, "MAC key: kind 3 in an odd slot of the MAC partition only");
  check(!model.table_winner(key_of(kReserved)).hit, "profile 3 key: no slot of any kind");

  // The TCAM, even and odd entries of every kind
  Model tcam;
  run(tcam, cmd_write_default(kIpv4, true, fail_safe));
  write_tcam(tcam, 0, wildcard_entry(kKindMac, 30, 1));
  write_tcam(tcam, 1, wildcard_entry(kKindMac, 31, 1));
  write_tcam(tcam, 2, wildcard_entry(kKindIpv4, 20, 1));
  write_tcam(tcam, 4, wildcard_entry(kKindIpv6First, 10, 1));
  write_tcam(tcam, 5, wildcard_entry(kKindIpv6Second, 10, 1));
  check(tcam.table_winner(key_of(kMac)).rule == 30 && tcam.table_winner(key_of(kIpv4)).rule == 20 &&
            tcam.table_winner(key_of(kIpv6)).rule == 10 && !tcam.table_winner(key_of(kReserved)).hit,
        "TCAM: MAC key kind 3, IPv4 kind 0, IPv6 the pair, profile 3 nothing");
  TcamEntry empty = wildcard_entry(kKindMac, 30, 1);
  empty.state = kEmpty;
  write_tcam(tcam, 0, empty);
  check(tcam.table_winner(key_of(kMac)).rule == 31, "TCAM: MAC key matches kind 3 in an odd entry");

  // A profile 3 key over an uncorrectable MAC slot and a bad action word: fail-safe of IPv4, no event
  write_slot(model, slot_address(4, bucket, 1), wildcard_slot(kKindMac, 61, 7), true);
  run(model, bad_action(1, Action()));
  Outcome mac = model.lookup(key_of(kMac));
  check(mac.result.error && mac.unc.valid && mac.unc.addr == slot_address(4, bucket, 1),
        "MAC key over the uncorrectable MAC slot has an error");
  Outcome reserved = model.process(key_of(kReserved), 100);
  Result expected = result_from_action(fail_safe);
  expected.error = true;
  check(reserved.result == expected && reserved.result.color == kColorNone && !reserved.unc.valid &&
            !reserved.cor.valid && !reserved.posts.bucket_valid && !reserved.posts.action_valid && !reserved.policer_en,
        "profile 3 key: IPv4 fail-safe, error 1, hit 0, rule 0, color 0, no event, no repair");
  check(model.rsvd_count() == 1 && (model.irq_events() & kIrqEventReservedKey) && model.unc_count() == 0,
        "profile 3 key: RSVD_COUNT 1 and IRQ bit 7, no ECC event");
  model.process(key_of(kReserved), 101);
  check(model.rsvd_count() == 2 && model.counter(0).packets == 0, "second profile 3 key: RSVD_COUNT 2, no counter");
  ActionSet actions;
  actions.fail_safe[kIpv4] = fail_safe;
  actions.default_action[kMac] = mac_default;
  check(linear_search({}, key_of(kReserved), actions) == expected && linear_search({}, key_of(kMac), actions) ==
                                                                          result_from_action(mac_default),
        "linear search: profile 3 gives the IPv4 fail-safe with error, a MAC miss the MAC default");
}

// Set up partition, defaults and the PCP map
void test_mac_commands() {
  std::printf("MAC profile commands\n");
  Model model;
  check(cmd_setup_partition(1, partition_of(kMac, span(0, 16))).args[0] == 0x501, "SETUP_PARTITION MAC is ARG0 bit 10");
  Command reserved = cmd_setup_partition(1, partition_of(kIpv4, span(0, 16)));
  reserved.args[0] |= 3u << 9;
  check(run(model, reserved).status == kBadArg && !model.partition(1).enable, "SETUP_PARTITION profile 3 refused");
  run(model, cmd_setup_partition(1, partition_of(kMac, span(0, 16))));
  Rule rule;
  rule.number = 5;
  rule.profile = kMac;
  rule.dst = {0x1234, 0};
  rule.dst_len = 48;
  check(run(model, cmd_insert(rule)).status == kDone && model.bank_occupancy(2) + model.bank_occupancy(3) == 1,
        "MAC rule in the MAC partition");
  check(run(model, cmd_setup_partition(1, partition_of(kIpv4, span(0, 16)))).status == kPartNotEmpty &&
            model.partition(1).profile == kMac,
        "profile change refused while the partition holds a slot");
  run(model, cmd_delete(5));
  check(run(model, cmd_setup_partition(1, partition_of(kIpv4, span(0, 16)))).status == kDone &&
            model.part_cfg_register(1) == 0x1,
        "profile change taken once empty");

  // WRITE_DEFAULT: profile {ARG0[2], ARG0[0]}, ARG0[1] fail-safe
  check(cmd_write_default(kMac, false, Action()).args[0] == 4 && cmd_write_default(kMac, true, Action()).args[0] == 6 &&
            cmd_write_default(kIpv6, true, Action()).args[0] == 3 && cmd_write_default(kIpv4, true, Action()).args[0] == 2,
        "WRITE_DEFAULT encodings");
  Action actions[6];
  for (unsigned i = 0; i < 6; ++i) {
    actions[i].redirect_en = true;
    actions[i].redirect_port = 10 + i;
    Command write = make_command(kOpWriteDefault);
    write.args[0] = ((i / 2) & 1) | (i % 2) << 1 | ((i / 2) & 2) << 1;
    write.args[1] = actions[i].pack();
    check(run(model, write).status == kDone, "WRITE_DEFAULT ARG0 " + hex(write.args[0]));
  }
  for (unsigned profile = 0; profile < kNumProfiles; ++profile) {
    check(model.default_action(profile) == actions[2 * profile] && model.fail_safe_action(profile) == actions[2 * profile + 1],
          "default and fail-safe of profile " + std::to_string(profile));
  }
  Command bad = make_command(kOpWriteDefault);
  bad.args[0] = 5;
  check(run(model, bad).status == kBadArg && model.fail_safe_action(kIpv6) == actions[3], "WRITE_DEFAULT profile 3 refused");
  Key mac_key;
  mac_key.profile = kMac;
  check(model.lookup(mac_key).result == result_from_action(actions[4]), "MAC miss takes the MAC default");

  // PCP map: ARG0 bit 16, pre-color of color-aware MAC keys only
  check(cmd_write_pcp_color(5, kRed).args[0] == 0x10305, "WRITE_DSCP_COLOR PCP encoding");
  const uint32_t one = 1u << 24;
  Action metered;
  metered.policer_en = true;
  metered.policer_idx = 3;
  run(model, cmd_write_default(kMac, false, metered));
  run(model, cmd_write_default(kIpv4, false, metered));
  run(model, cmd_write_policer(3, true, one, 2 * one, 100000, 100000), 0);
  run(model, cmd_write_pcp_color(5, kRed));
  run(model, cmd_write_dscp_color(0x2A, kYellow));
  check(model.pcp_color(5) == kRed && model.dscp_color(5) == 0 && model.dscp_color(0x2A) == kYellow,
        "PCP and DSCP maps written apart");
  mac_key.frame_len = 64;
  mac_key.pcp = 5;
  mac_key.dscp = 0;
  check(model.process(mac_key, 10).result.color == kRed, "MAC key PCP 5: red from the PCP map");
  mac_key.pcp = 4;
  mac_key.dscp = 0x2A;
  check(model.process(mac_key, 11).result.color == kGreen, "MAC key PCP 4 with DSCP 0x2A: green, DSCP map not read");
  Key ip_key;
  ip_key.frame_len = 64;
  ip_key.dscp = 0x2A;
  ip_key.pcp = 5;
  check(model.process(ip_key, 12).result.color == kYellow, "IPv4 key DSCP 0x2A: yellow, PCP map not read");
  Model fresh;
  check(fresh.pcp_color(5) == 0 && fresh.rsvd_count() == 0, "PCP map and RSVD_COUNT reset to 0");
}

Rule mac_rule(unsigned number, unsigned action) {
  Rule rule;
  rule.number = number;
  rule.action = action;
  rule.profile = kMac;
  rule.src = {0x001122334455ull, 0};
  rule.src_len = 24;
  rule.dst = {0x66778899AABBull, 0};
  rule.dst_len = 48;
  rule.sport_low = rule.sport_high = 0x0800;
  rule.dscp = 5;
  rule.dscp_mask = 7;
  rule.vlan = 100;
  rule.vlan_any = false;
  rule.in_port = 3;
  rule.in_port_mask = 0x3F;
  return rule;
}

// Insert checks, slot and TCAM contents and the directory entry
void test_mac_insert() {
  std::printf("MAC insert\n");
  Model model;
  Rule rule = mac_rule(77, 9);
  Command insert = cmd_insert(rule);
  check(insert.args[0] == (77u | 9u << 16 | 1u << 30) && insert.args[1] == 0x22334455 && insert.args[2] == 0x0011 &&
            insert.args[5] == 0x8899AABB && insert.args[6] == 0x6677 && insert.args[9] == (24u | 48u << 8 | 1u << 24) &&
            insert.args[10] == 0x08000800 && insert.args[11] == 0xFFFF0000 && insert.args[12] == 0x0705,
        "MAC INSERT argument words");

  // Refusals, each changing nothing
  struct Bad {
    const char* what;
    Command command;
  };
  std::vector<Bad> bad;
  Command reserved = cmd_insert(rule);
  reserved.args[0] |= 1u << 31;
  bad.push_back({"profile 3", reserved});
  Rule changed = rule;
  changed.src_len = 49;
  bad.push_back({"source length 49", cmd_insert(changed)});
  changed = rule;
  changed.dst_len = 49;
  bad.push_back({"destination length 49", cmd_insert(changed)});
  changed = rule;
  changed.sport_low = 0x0801;
  bad.push_back({"EtherType low above high", cmd_insert(changed)});
  changed = rule;
  changed.proto_any = false;
  changed.proto = 0;
  bad.push_back({"a protocol", cmd_insert(changed)});
  changed = rule;
  changed.dport_low = 1;
  bad.push_back({"destination ports 1 to 65535", cmd_insert(changed)});
  changed = rule;
  changed.dport_high = 65534;
  bad.push_back({"destination ports 0 to 65534", cmd_insert(changed)});
  changed = rule;
  changed.tcp_flags_mask = 0x01;
  bad.push_back({"TCP flag mask", cmd_insert(changed)});
  changed = rule;
  changed.frag_mask = 0x02;
  bad.push_back({"fragment mask", cmd_insert(changed)});
  changed = rule;
  changed.frame_len_low = 100;
  changed.frame_len_high = 99;
  bad.push_back({"frame length low above high", cmd_insert(changed)});
  for (const Bad& item : bad) {
    check(run(model, item.command).status == kBadArg && model.directory(77) == 0 && model.tcam_occupancy() == 0 &&
              model.range(0).ref_count == 0,
          "MAC insert refused: " + std::string(item.what));
  }

  // Fields that a MAC rule ignores
  changed = rule;
  changed.src_len = 48;
  changed.dst_len = 0;
  changed.proto = 6;
  changed.tcp_flags = 0x12;
  changed.frag = 1;
  changed.number = 78;
  Command ignored = cmd_insert(changed);
  ignored.args[12] |= 0x3838;
  check(run(model, ignored).status == kDone, "MAC insert with lengths 48 and 0, protocol, flag and fragment values");
  TcamEntry stored = TcamEntry::unpack(model.tcam(0));
  check(stored.kind == kKindMac && stored.common_mask.get(32, 8) == 0 && stored.common_mask.get(40, 6) == 7 &&
            stored.common_value.get(40, 6) == 5 && stored.common_mask.get(46, 8) == 0 && stored.common_mask.get(72, 2) == 0,
        "ARG12 bits 5:3 and 13:11 and the value fields are dropped");

  // TCAM entry of a MAC rule, with no partition set up, at the next free entry
  check(run(model, cmd_insert(rule)).status == kDone && model.last_insert().where == InsertWhere::kTcam, "MAC rule to the TCAM");
  TcamEntry entry = TcamEntry::unpack(model.tcam(1));
  check(entry.state == kValid && entry.kind == kKindMac && entry.rule == 77 && entry.action == 9 &&
            entry.lane_mask == Word128{0x0000FFFFFFFFFFFFull, 0xFFFFFF00} &&
            entry.lane_value == Word128{0x000066778899AABBull, 0x00112200},
        "TCAM lane: source prefix on 95:48, destination on 47:0");
  check(entry.common_value.get(0, 16) == 0x0800 && entry.common_mask.get(0, 16) == 0xFFFF &&
            entry.common_mask.get(16, 16) == 0 && entry.common_mask.get(32, 8) == 0 && entry.common_value.get(40, 6) == 5 &&
            entry.common_mask.get(40, 6) == 7 && entry.common_value.get(54, 12) == 100 &&
            entry.common_mask.get(54, 12) == 0xFFF && entry.common_value.get(66, 6) == 3 &&
            entry.common_mask.get(66, 6) == 0x3F && entry.common_mask.get(74, 16) == 0,
        "TCAM common: EtherType, PCP, VLAN and ingress port");

  // Slot of a MAC rule: g = 0xAABB, h0 = 0x11, h1 = 0x6B ^ 0xAA = 0xC1
  Model slots;
  run(slots, cmd_setup_partition(0, partition_of(kMac, span(0, 16))));
  check(run(slots, cmd_insert(rule)).status == kDone && slots.last_insert().copies == 1, "MAC rule in one slot");
  unsigned address = slot_address(0, 0x11, 0);
  Slot slot = Slot::unpack(slots.slot_at(address));
  check(slot.kind == kKindMac && slot.state == kValid && slot.rule == 77 && slot.action == 9 && slot.alt_bucket == 0xC1 &&
            slot.addr == Word128{0x000066778899AABBull, 0x00112200} && slot.addr_len_a == 24 && slot.addr_len_b == 48,
        "MAC slot: kind 3, {32'b0, src, dst}, lengths 24 and 48, alt_bucket 0xC1");
  check(slot.sport == 0x0800 && slot.sport_len == 16 && slot.dport == 0 && slot.dport_len == 0 && slot.proto == 0 &&
            slot.proto_any && slot.dscp == 5 && slot.dscp_mask == 7 && slot.tcp_flags == 0 && slot.tcp_flags_mask == 0 &&
            slot.frag == 0 && slot.frag_mask == 0 && slot.in_port == 3 && slot.in_port_mask == 0x3F && slot.vlan == 100 &&
            !slot.vlan_any && slot.range_req == 0 && slot.rsvd_hi == 0 && slot.rsvd_mid == 0,
        "MAC slot: EtherType in sport, PCP in dscp, IP fields any");
  DirEntry dir = dir_of(slots, 77);
  check(dir.used && dir.profile == kMac && dir.copies == 1 && dir.head == address, "directory: profile 2, one copy");
  uint64_t entry_bits = uint64_t{1} << 32 | uint64_t{address} << 3 | 2u << 1 | 1u;
  check(entry_bits == 0x100000225ull && slots.directory(77) == dir_word(entry_bits), "directory entry 0x100000225");
  unsigned code = 0;
  for (unsigned bit : {0u, 2u, 5u, 9u, 32u}) code ^= kEccDirColumns[bit];
  check(ecc_code(kCodeDir).data_w == 39 && ecc_code(kCodeDir).check_w == 7 &&
            (dir_word(entry_bits) >> 39) == code && kDirWordW == 46,
        "directory code: 39 data bits, check bits the XOR of columns 0, 2, 5, 9 and 32");
  Completion read = run(slots, cmd_raw_dir_read(77));
  check(read.data[0] == 0x225 && read.data[1] == 1 && read.data[2] == code, "RAW_DIR_READ data1[6:0] holds bits 38:32");
  check(run(slots, cmd_raw_dir_write(200, uint64_t{0x7F} << 32)).status == kDone &&
            DirEntry::unpack(slots.directory_entry(200)).copies == 0x7F,
        "RAW_DIR_WRITE ARG2[6:0] holds bits 38:32");

  // Slot match: the MAC compare of the placed slot
  Key key;
  key.profile = kMac;
  key.src = {0x0011229ABCDEull, 0};
  key.dst = {0x66778899AABBull, 0};
  key.ethertype = 0x0800;
  key.pcp = 5;
  key.vlan = 100;
  key.in_port = 3;
  key.sport = 1;
  key.dscp = 0x3F;
  check(slots.table_winner(key).rule == 77, "placed MAC slot matches its OUI and host");
  Key miss = key;
  miss.ethertype = 0x0806;
  check(!slots.table_winner(miss).hit, "placed MAC slot misses EtherType 0x0806");
  miss = key;
  miss.pcp = 1;
  check(!slots.table_winner(miss).hit, "placed MAC slot misses PCP 1");

  // Lengths above 48 and address bits 127:96 in a raw slot, in a partition that gathers
  // destination bits 16 to 31 (g = 0x8899, h0 = 0x11), so that address bits 0 decide alone
  Model wide;
  run(wide, cmd_setup_partition(0, partition_of(kMac, span(16, 16))));
  check(hash_h0(0x8899) == 0x11, "h0(0x8899) = 0x11");
  Slot raw = slot;
  raw.rule = 90;
  raw.addr_len_a = 200;
  raw.addr_len_b = 63;
  raw.addr.hi |= 0xFFFF000000000000ull;
  raw.addr.hi = (raw.addr.hi & ~0xFFFFFFFFull) | 0x00112233;
  raw.addr.lo = (raw.addr.lo & 0x0000FFFFFFFFFFFFull) | 0x4455000000000000ull;
  write_slot(wide, slot_address(0, 0x11, 1), raw);
  Key exact = key;
  exact.src = {0x001122334455ull, 0};
  check(wide.table_winner(exact).rule == 90, "lengths 200 and 63 act as 48, addr[127:96] not compared");
  miss = exact;
  miss.src.lo ^= 1;
  check(!wide.table_winner(miss).hit, "source bit 0 compared at length 48");
  miss = exact;
  miss.dst.lo ^= 1;
  check(!wide.table_winner(miss).hit, "destination bit 0 compared at length 48");

  // Delete and modify expect kind 3
  Model kinds;
  run(kinds, cmd_insert(rule));
  TcamBits bits = kinds.tcam(0);
  bits.put(372, 2, kKindIpv4);
  run(kinds, cmd_raw_tcam_write(0, 2, tcam_raw_word(bits, 2)));
  Completion modified = run(kinds, cmd_modify_action(77, 3));
  check(modified.status == kEcc && modified.data[0] == (kErrMismatch << 16 | 0), "modify of a MAC rule over kind 0: MISMATCH");
  bits.put(372, 2, kKindMac);
  run(kinds, cmd_raw_tcam_write(0, 2, tcam_raw_word(bits, 2)));
  check(run(kinds, cmd_modify_action(77, 3)).status == kDone, "modify of the MAC rule with kind 3");

  // An entry whose profile a raw write made 3 fails the check at its first copy
  uint64_t mac_entry = kinds.directory_entry(77);
  run(kinds, cmd_raw_dir_write(77, mac_entry | uint64_t{3} << kDirProfileLsb));
  Completion reserved_delete = run(kinds, cmd_delete(77));
  check(reserved_delete.status == kEcc && reserved_delete.data[0] == (kErrMismatch << 16 | 0) &&
            kinds.tcam_occupancy() == 1,
        "delete over a directory entry of profile 3: MISMATCH at the first copy, nothing changed");
  run(kinds, cmd_raw_dir_write(77, mac_entry));
  check(run(kinds, cmd_delete(77)).status == kDone && kinds.tcam_occupancy() == 0, "delete once the entry is MAC again");
}

// EtherType ranges on the checkers shared with source port ranges
void test_mac_ranges() {
  std::printf("MAC EtherType ranges\n");
  check(expand_range(0, 0x05DC).size() == 8, "EtherType 0 to 0x05DC is 8 prefixes");
  Model model;
  model.set_range_limit(4);
  run(model, cmd_setup_partition(0, partition_of(kMac, span(0, 16))));
  run(model, cmd_setup_partition(1, partition_of(kIpv4, span(0, 16))));
  Rule ip = any_rule(1, 1);
  ip.dst = {0x0A000001, 0};
  ip.dst_len = 32;
  ip.sport_high = 0x05DC;
  Rule mac = mac_rule(2, 2);
  mac.sport_low = 0;
  mac.sport_high = 0x05DC;
  check(run(model, cmd_insert(ip)).status == kDone && run(model, cmd_insert(mac)).status == kDone,
        "IPv4 and MAC rules with the range 0 to 0x05DC");
  const RangeCfg& shared = model.range(0);
  check(shared.field == kRangeSport && shared.low == 0 && shared.high == 0x05DC && shared.ref_count == 2 &&
            model.range(1).ref_count == 0,
        "one checker on field 1 shared, reference count 2");
  DirEntry dir = dir_of(model, 2);
  check(dir.sport_range == 0x10 && dir.dport_range == 0 && dir.profile == kMac, "MAC directory entry names checker 0");
  unsigned address = model.copies_of(2).front().addr;
  Slot slot = Slot::unpack(model.slot_at(address));
  check(slot.range_req == 1 && slot.sport == 0 && slot.sport_len == 0, "MAC slot requires checker 0, sport 0/0");
  Key key;
  key.profile = kMac;
  key.src = {0x001122000001ull, 0};
  key.dst = {0x66778899AABBull, 0};
  key.ethertype = 0x05DC;
  key.pcp = 5;
  key.vlan = 100;
  key.in_port = 3;
  key.sport = 0xFFFF;
  check(model.table_winner(key).rule == 2, "EtherType 0x05DC hits through the checker");
  key.ethertype = 0x05DD;
  key.sport = 0;
  check(!model.table_winner(key).hit, "EtherType 0x05DD misses, the key's sport ignored");
  run(model, cmd_delete(1));
  check(model.range(0).ref_count == 1, "IPv4 delete leaves the MAC reference");
  run(model, cmd_delete(2));
  check(model.range(0).ref_count == 0 && model.range(0).field == kRangeOff, "MAC delete frees the checker");
}

// User-defined fields. Window byte i holds 0x10 + i, so a chunk at position p reads
// {0x10 + p, 0x11 + p}, and every expected chunk below is written out from that.
Key window_key(unsigned profile, unsigned window_len, bool l4_valid = false, unsigned l4_offset = 0) {
  Key key;
  key.profile = profile;
  for (unsigned i = 0; i < kWindowBytes; ++i) key.window[i] = static_cast<uint8_t>(0x10 + i);
  key.window_len = window_len;
  key.l4_valid = l4_valid;
  key.l4_offset = l4_offset;
  return key;
}

UdfConfig one_chunk(unsigned profile, unsigned chunk, bool enable, unsigned anchor, unsigned offset) {
  UdfConfig config{};
  config[profile][chunk] = {enable, anchor, offset};
  return config;
}

// Chunks as {present, udf1, udf0}, the order of the common lane's bits 123:90
uint64_t chunk_word(const UdfChunks& chunks) { return uint64_t{chunks.present} << 32 | chunks.packed(); }

void test_udf_extract() {
  std::printf("UDF extraction\n");
  struct Case {
    const char* what;
    unsigned window_len;
    bool l4_valid;
    unsigned l4_offset;
    bool enable;
    unsigned anchor;
    unsigned offset;
    uint64_t chunk0;
  };
  static const Case kCases[] = {
      {"reset configuration", 64, true, 0, false, 0, 0, 0},
      {"L3 offset 0", 64, false, 0, true, 0, 0, 0x1'0000'1011},
      {"L3 offset 1", 64, false, 0, true, 0, 1, 0x1'0000'1112},
      {"L3 offset 62, last byte is byte 63", 64, false, 0, true, 0, 62, 0x1'0000'4E4F},
      {"L3 offset 62, count 63 one byte short", 63, false, 0, true, 0, 62, 0},
      {"L3 offset 61, count 63 ends on the last byte", 63, false, 0, true, 0, 61, 0x1'0000'4D4E},
      {"L3 offset 63 never fits", 64, false, 0, true, 0, 63, 0},
      {"count 2, offset 0", 2, false, 0, true, 0, 0, 0x1'0000'1011},
      {"count 1, offset 0", 1, false, 0, true, 0, 0, 0},
      {"count 0, offset 0", 0, false, 0, true, 0, 0, 0},
      {"count 65 taken as 64", 65, false, 0, true, 0, 62, 0x1'0000'4E4F},
      {"count 127 taken as 64", 127, false, 0, true, 0, 62, 0x1'0000'4E4F},
      {"count 100 keeps offset 63 out", 100, false, 0, true, 0, 63, 0},
      {"disabled chunk", 64, true, 0, false, 1, 4, 0},
      {"L4 anchor with l4_valid 0", 64, false, 20, true, 1, 0, 0},
      {"L4 anchor 20, offset 8", 64, true, 20, true, 1, 8, 0x1'0000'2C2D},
      {"L4 anchor 0, offset 0", 64, true, 0, true, 1, 0, 0x1'0000'1011},
      {"L4 anchor 62, offset 0", 64, true, 62, true, 1, 0, 0x1'0000'4E4F},
      {"L4 anchor 63, offset 0 past the window", 64, true, 63, true, 1, 0, 0},
      {"L4 anchor 40, offset 23 past the window", 64, true, 40, true, 1, 23, 0},
      {"L4 anchor 40, offset 22", 64, true, 40, true, 1, 22, 0x1'0000'4E4F},
      {"L4 anchor 63, offset 63, position 126", 64, true, 63, true, 1, 63, 0},
      {"L4 anchor 30, offset 10, count 42 ends on the last byte", 42, true, 30, true, 1, 10, 0x1'0000'3839},
      {"L4 anchor 30, offset 10, count 41 one byte short", 41, true, 30, true, 1, 10, 0},
  };

  // Check each case on chunk 0 and chunk 1 of every profile
  for (const Case& c : kCases) {
    for (unsigned profile = 0; profile < kNumProfiles; ++profile) {
      for (unsigned chunk = 0; chunk < kUdfChunks; ++chunk) {
        Key key = window_key(profile, c.window_len, c.l4_valid, c.l4_offset);
        UdfConfig config = one_chunk(profile, chunk, c.enable, c.anchor, c.offset);
        uint64_t expected = chunk == 0 ? c.chunk0 : (c.chunk0 >> 32) << 33 | (c.chunk0 & 0xFFFF) << 16;
        UdfChunks chunks = extract_udf(key, config);
        check(chunk_word(chunks) == expected, std::string(c.what) + ", profile " + std::to_string(profile) +
                                                  " chunk " + std::to_string(chunk) + ": " + hex(chunk_word(chunks)));

        // Check that the other profiles see no chunk
        Key other = key;
        other.profile = (profile + 1) % kNumProfiles;
        check(chunk_word(extract_udf(other, config)) == 0, std::string(c.what) + ", other profile sees nothing");
      }
    }
  }

  // Profile 3 takes no chunk whatever the configuration
  UdfConfig all{};
  for (auto& profile : all)
    for (auto& cfg : profile) cfg = {true, kAnchorL3, 0};
  check(chunk_word(extract_udf(window_key(kReserved, 64), all)) == 0, "profile 3 has no chunks");
  check(chunk_word(extract_udf(window_key(kIpv6, 64), all)) == 0x3'1011'1011, "both IPv6 chunks at offset 0");

  // Two chunks of one profile at once, one anchored at L4
  UdfConfig both{};
  both[kMac][0] = {true, kAnchorL3, 14};
  both[kMac][1] = {true, kAnchorL4, 2};
  check(chunk_word(extract_udf(window_key(kMac, 64, true, 8), both)) == 0x3'1A1B'1E1F, "MAC chunks at 14 and L4 8 + 2");
  check(chunk_word(extract_udf(window_key(kMac, 64, false, 8), both)) == 0x1'0000'1E1F, "MAC chunk 1 absent without L4");

  // Check the chunks' place in the common lane and the gather space
  Key key = window_key(kIpv4, 64, true, 20);
  LookupKey lkey = build_lookup_key(key, {}, both);
  check(lkey.common.get(90, 34) == 0, "MAC chunks leave an IPv4 key's lane at 0");
  UdfConfig v4{};
  v4[kIpv4][0] = {true, kAnchorL4, 8};
  v4[kIpv4][1] = {true, kAnchorL3, 0};
  lkey = build_lookup_key(key, {}, v4);
  check(lkey.common.get(90, 16) == 0x2C2D && lkey.common.get(106, 16) == 0x1011 && lkey.common.get(122, 2) == 3,
        "udf0, udf1 and udf_present in common bits 105:90, 121:106 and 123:122");
  check(lkey.gather_space.get(346, 16) == 0x2C2D && lkey.gather_space.get(362, 16) == 0x1011 &&
            lkey.gather_space.get(378, 2) == 3,
        "UDF gather positions 346 to 379");

  // Pack the window fields at their key bits
  Key packed = key;
  packed.window[0] = 0xAB;
  packed.window[63] = 0xCD;
  packed.window_len = 0x41;
  packed.l4_offset = 0x2A;
  KeyBits bits = pack_key(packed);
  check(bits.get(379, 8) == 0xAB && bits.get(883, 8) == 0xCD && bits.get(387, 8) == 0x11,
        "window bytes 0, 1 and 63 at key bits 386:379, 394:387 and 890:883");
  check(bits.get(372, 7) == 0x41 && bits.get(366, 6) == 0x2A && bits.get(365, 1) == 1,
        "window_len, l4_offset and l4_valid at key bits 378:372, 371:366 and 365");
  Key back = unpack_key(bits);
  check(back.window == packed.window && back.window_len == 0x41 && back.l4_offset == 0x2A && back.l4_valid,
        "key window round trip");
}

Rule udf_rule(unsigned number, unsigned profile, uint32_t value, uint32_t mask) {
  Rule rule = any_rule(number);
  rule.profile = profile;
  rule.udf_valid = true;
  rule.udf_value = value;
  rule.udf_mask = mask;
  return rule;
}

void test_udf_match() {
  std::printf("UDF rule matching\n");
  UdfConfig config{};
  config[kIpv4][0] = {true, kAnchorL3, 4};
  config[kIpv4][1] = {true, kAnchorL4, 0};

  // Window byte 4 on gives chunk 0 = 0x1415, L4 at 30 gives chunk 1 = 0x2E2F
  Key key = window_key(kIpv4, 64, true, 30);
  check(rule_matches(udf_rule(1, kIpv4, 0x2E2F1415, 0xFFFFFFFF), key, config), "both chunks exact");
  check(!rule_matches(udf_rule(1, kIpv4, 0x2E2F1414, 0xFFFFFFFF), key, config), "chunk 0 bit 0 differs");
  check(rule_matches(udf_rule(1, kIpv4, 0x2E2F1414, 0xFFFFFFFE), key, config), "chunk 0 bit 0 unmasked");
  check(!rule_matches(udf_rule(1, kIpv4, 0xAE2F1415, 0xFFFFFFFF), key, config), "chunk 1 bit 15 differs");
  check(rule_matches(udf_rule(1, kIpv4, 0x00001400, 0x0000FF00), key, config), "chunk 0 first byte");
  check(rule_matches(udf_rule(1, kIpv4, 0, 0), key, config), "mask 0 matches");

  // An absent chunk never matches its zeros
  Key no_l4 = key;
  no_l4.l4_valid = false;
  check(!rule_matches(udf_rule(1, kIpv4, 0, 0xFFFF0000), no_l4, config), "absent chunk 1 with value 0");
  check(rule_matches(udf_rule(1, kIpv4, 0x00001415, 0x0000FFFF), no_l4, config), "chunk 0 alone while chunk 1 absent");
  check(!rule_matches(udf_rule(1, kIpv4, 0x00000000, 0x00010000), no_l4, config), "one mask bit requires chunk 1");
  check(!rule_matches(udf_rule(1, kIpv4, 0x00001415, 0x0000FFFF), key, UdfConfig{}), "reset configuration");

  // Without the UDF-valid bit the value and mask are 0
  Rule stale = udf_rule(1, kIpv4, 0x12345678, 0xFFFFFFFF);
  stale.udf_valid = false;
  check(rule_matches(stale, no_l4, config), "UDF ignored without the valid bit");

  // Search linearly with the configuration
  ActionSet actions;
  actions.table[1].permit = true;
  std::vector<Rule> rules = {udf_rule(5, kIpv4, 0x00001415, 0x0000FFFF), any_rule(9, 2)};
  check(linear_search(rules, key, actions, config).rule == 5, "linear search takes the UDF rule");
  check(linear_search(rules, key, actions, UdfConfig{}).rule == 9, "linear search without the chunk");
}

Completion setup_udf(Model& model, unsigned profile, unsigned chunk, bool enable, unsigned anchor, unsigned offset) {
  return run(model, cmd_setup_udf(profile, chunk, {enable, anchor, offset}));
}

void test_udf_commands() {
  std::printf("UDF commands\n");
  Model model;
  for (unsigned p = 0; p < kNumProfiles; ++p)
    for (unsigned c = 0; c < kUdfChunks; ++c) check(model.udf_cfg_register(p, c) == 0, "UDF_CFG reset 0");

  // Build the argument word and check the read-back register
  Command command = cmd_setup_udf(1, 1, {true, kAnchorL4, 40});
  check(command.opcode == 0x19 && command.args[0] == 0x00280311, "SETUP_UDF ARG0: " + hex(command.args[0]));
  check(run(model, command).status == kDone, "SETUP_UDF IPv6 chunk 1");
  check(model.udf_cfg_register(1, 1) == 0x2803, "UDF_CFG[1][1]: " + hex(model.udf_cfg_register(1, 1)));
  check(model.udf_cfg_register(1, 0) == 0 && model.udf_cfg_register(0, 1) == 0, "other chunks unchanged");
  check(setup_udf(model, 2, 0, true, kAnchorL3, 63).status == kDone &&
            model.udf_cfg_register(2, 0) == 0x3F01,
        "UDF_CFG[2][0] offset 63");

  // Ignore the bits outside the fields
  Command noisy;
  noisy.opcode = kOpSetupUdf;
  noisy.args[0] = 0xFFC0FFFC;
  check(run(model, noisy).status == kDone && model.udf_cfg_register(0, 0) == 0 &&
            model.udf_cfg_register(0, 1) == 0x0003,
        "SETUP_UDF reads bits 21:16, 9, 8, 4 and 1:0 only: " + hex(model.udf_cfg_register(0, 1)));

  // Refuse profile 3 and change nothing
  std::array<uint32_t, 6> before{};
  for (unsigned i = 0; i < 6; ++i) before[i] = model.udf_cfg_register(i / 2, i % 2);
  Command reserved = cmd_setup_udf(3, 0, {true, kAnchorL3, 5});
  check(reserved.args[0] == 0x00050103, "SETUP_UDF profile 3 ARG0");
  check(run(model, reserved).status == kBadArg, "SETUP_UDF profile 3 BAD_ARG");
  bool same = true;
  for (unsigned i = 0; i < 6; ++i) same = same && model.udf_cfg_register(i / 2, i % 2) == before[i];
  check(same, "profile 3 changes no configuration");

  // Insert words: bit 29, ARG15 and ARG16
  Rule rule = udf_rule(7, kIpv4, 0x00AB0012, 0x00FF00FF);
  Command insert = cmd_insert(rule);
  check(insert.args[0] == (0x20000007u | 1u << 16) && insert.args[15] == 0x00AB0012 && insert.args[16] == 0x00FF00FF,
        "INSERT ARG0 bit 29, ARG15 and ARG16");
  check(uses_udf_args(insert), "a UDF insert uses ARG15 and ARG16");
  Command plain = cmd_insert(any_rule(8));
  check(!uses_udf_args(plain) && ((plain.args[0] >> 29) & 1) == 0, "a plain insert leaves bit 29 clear");

  // Refuse value bits outside the mask, each bit alone, before any other check
  Model inserts;
  for (unsigned bit : {0u, 15u, 16u, 31u}) {
    Command bad = cmd_insert(any_rule(3));
    bad.args[0] |= 1u << 29;
    bad.args[15] = 1u << bit;
    bad.args[16] = ~(1u << bit);
    check(run(inserts, bad).status == kBadArg, "value bit " + std::to_string(bit) + " outside the mask is BAD_ARG");
  }
  check(inserts.installed_rules().empty() && total_occupancy(inserts) == 0, "refused inserts change nothing");
  check(inserts.execute(cmd_insert(udf_rule(3, kIpv4, 0x00010000, 0x00010000))).status == kDone,
        "value inside the mask is taken");
  Command exists = cmd_insert(any_rule(3));
  exists.args[0] |= 1u << 29;
  exists.args[15] = 1;
  exists.args[16] = 0;
  check(run(inserts, exists).status == kBadArg, "BAD_ARG comes before RULE_EXISTS");
  Command reserved_udf = cmd_insert(udf_rule(4, kReserved, 0x1, 0x1));
  check(run(inserts, reserved_udf).status == kBadArg, "a UDF on profile 3 is BAD_ARG");

  // Take value and mask as 0 when bit 29 is clear, whatever ARG15 and ARG16 hold
  Command stale = cmd_insert(any_rule(5));
  stale.args[15] = 0x12345678;
  stale.args[16] = 0x0000FFFF;
  check(run(inserts, stale).status == kDone, "stale ARG15 and ARG16 with bit 29 clear are ignored");
  const Rule& taken = inserts.installed_rules().at(5);
  check(rule_udf_mask(taken) == 0 && rule_udf_value(taken) == 0, "the rule's UDF is 0 without bit 29");
  Key key = window_key(kIpv4, 0);
  check(inserts.lookup(key).result.hit && inserts.lookup(key).result.rule == 5,
        "the plain rule matches a key without chunks");

  // Refuse TCAM words 5 to 7 in both directions and leave the entry alone
  Model tcam;
  Word128 ones = ~Word128();
  for (unsigned word = 0; word < kTcamWords; ++word) run(tcam, cmd_raw_tcam_write(3, word, ones));
  TcamBits full = tcam.tcam(3);
  for (unsigned word = 5; word < 8; ++word) {
    check(run(tcam, cmd_raw_tcam_read(3, word)).status == kBadArg, "RAW_TCAM_READ word " + std::to_string(word));
    check(run(tcam, cmd_raw_tcam_write(3, word, Word128())).status == kBadArg,
          "RAW_TCAM_WRITE word " + std::to_string(word));
  }
  check(tcam.tcam(3) == full, "refused TCAM words change nothing");
  check(cmd_raw_tcam_read(3, 4).args[0] == 0x00040003 && cmd_raw_tcam_write(3, 6, ones).args[0] == 0x00060003,
        "TCAM word field in ARG0 bits 18:16");
  Completion word4 = run(tcam, cmd_raw_tcam_read(3, 4));
  check(word4.status == kDone && word4.data[0] == 0xFFFFF && word4.data[1] == 0, "TCAM word 4 reads bits 531:512");
  unsigned occupied = tcam.tcam_occupancy();
  check(occupied == 1, "an entry written all ones counts as occupied");
}

// Slot and TCAM contents of UDF rules, read back at their bit positions
void test_udf_contents() {
  std::printf("UDF slot and TCAM contents\n");

  // IPv4 in one slot: value in addr[95:64], mask in addr[127:96]
  Model v4;
  run(v4, cmd_setup_partition(0, partition_of(kIpv4, span(0, 16))));
  Rule v4_rule = udf_rule(10, kIpv4, 0x12340078, 0xFFFF00FF);
  v4_rule.dst = {0x0A000001, 0};
  v4_rule.dst_len = 32;
  check(run(v4, cmd_insert(v4_rule)).status == kDone, "IPv4 UDF rule placed");
  check(!v4.copies_of(10).at(0).tcam, "IPv4 UDF rule in a slot");
  SlotBits slot = v4.slot_data(v4.copies_of(10).at(0).addr);
  check(slot.get(64, 32) == 0x12340078 && slot.get(96, 32) == 0xFFFF00FF, "IPv4 slot UDF bits 127:64");

  // MAC: value in addr[127:96], mask bits 15:0 in dport and 31:16 in bits 220:205
  Model mac;
  run(mac, cmd_setup_partition(0, partition_of(kMac, span(0, 16))));
  Rule mac_rule = udf_rule(11, kMac, 0x0A0B1200, 0x0F0FFF00);
  mac_rule.dst = {0x0000AABBCCDDull, 0};
  mac_rule.dst_len = 48;
  check(run(mac, cmd_insert(mac_rule)).status == kDone, "MAC UDF rule placed");
  check(!mac.copies_of(11).at(0).tcam, "MAC UDF rule in a slot");
  slot = mac.slot_data(mac.copies_of(11).at(0).addr);
  check(slot.get(96, 32) == 0x0A0B1200 && slot.get(163, 16) == 0xFF00 && slot.get(205, 16) == 0x0F0F,
        "MAC slot UDF bits");
  check(slot.get(0, 48) == 0xAABBCCDD && slot.get(48, 48) == 0, "MAC addresses keep bits 95:0");

  // IPv6 pair: chunk 0 in the first half's bits 224:193, chunk 1 in the second half's 173:142
  Model v6;
  run(v6, cmd_setup_partition(0, partition_of(kIpv6, span(0, 16))));
  Rule v6_rule = udf_rule(12, kIpv6, 0xBEEF1200, 0xFFFFFF00);
  v6_rule.src = {0x1111, 0};
  v6_rule.src_len = 128;
  v6_rule.dscp = 0x2A;
  v6_rule.dscp_mask = 0x3F;
  check(run(v6, cmd_insert(v6_rule)).status == kDone, "IPv6 UDF rule placed");
  check(!v6.copies_of(12).at(0).tcam, "IPv6 UDF rule in a slot pair");
  unsigned even = v6.copies_of(12).at(0).addr;
  SlotBits first = v6.slot_data(even);
  SlotBits second = v6.slot_data(even + 1);
  check(first.get(193, 16) == 0x1200 && first.get(209, 16) == 0xFF00 && first.get(225, 8) == 0,
        "IPv6 first half chunk 0, in_port[5:4] and in_port_mask 0");
  check(second.get(142, 16) == 0xBEEF && second.get(158, 16) == 0xFFFF, "IPv6 second half chunk 1");
  check(second.get(193, 6) == 0x2A && second.get(199, 6) == 0x3F, "IPv6 second half keeps its DSCP");

  // Read the UDF of random slots of every kind back from its bit positions
  std::mt19937_64 rng(17);
  unsigned agree = 0;
  for (unsigned i = 0; i < 400; ++i) {
    SlotBits random_bits;
    for (auto& word : random_bits.word) word = static_cast<uint32_t>(rng());
    random_bits.put(298, 2, i % 4);
    Slot random_slot = Slot::unpack(random_bits);
    uint32_t value = 0;
    uint32_t mask = 0;
    switch (i % 4) {
      case kKindIpv4:
        value = static_cast<uint32_t>(random_bits.get(64, 32));
        mask = static_cast<uint32_t>(random_bits.get(96, 32));
        break;
      case kKindIpv6First:
        value = static_cast<uint32_t>(random_bits.get(193, 16));
        mask = static_cast<uint32_t>(random_bits.get(209, 16));
        break;
      case kKindIpv6Second:
        value = static_cast<uint32_t>(random_bits.get(142, 16)) << 16;
        mask = static_cast<uint32_t>(random_bits.get(158, 16)) << 16;
        break;
      default:
        value = static_cast<uint32_t>(random_bits.get(96, 32));
        mask = static_cast<uint32_t>(random_bits.get(163, 16) | random_bits.get(205, 16) << 16);
        break;
    }
    agree += slot_udf_value(random_slot) == value && slot_udf_mask(random_slot) == mask;
  }
  check(agree == 400, "UDF value and mask of 400 random slots read from their bits");

  // Spill the same rules to the TCAM: {present, udf1, udf0} value at 497:464 and mask at 531:498
  Model spill;
  check(run(spill, cmd_insert(udf_rule(20, kIpv4, 0x12340078, 0xFFFF00FF))).status == kDone, "IPv4 UDF to TCAM");
  check(spill.tcam(0).get(464, 34) == 0x3'1234'0078ull && spill.tcam(0).get(498, 34) == 0x3'FFFF'00FFull,
        "IPv4 TCAM entry UDF value and mask");
  check(run(spill, cmd_insert(udf_rule(21, kIpv4, 0x56780000, 0xFFFF0000))).status == kDone, "chunk 1 alone to TCAM");
  check(spill.tcam(1).get(464, 34) == 0x2'5678'0000ull && spill.tcam(1).get(498, 34) == 0x2'FFFF'0000ull,
        "chunk 1 alone sets present bit 1 only");
  check(run(spill, cmd_insert(v6_rule)).status == kDone, "IPv6 UDF rule to the TCAM");
  check(spill.tcam(2).get(464, 34) == 0x1'0000'1200ull && spill.tcam(2).get(498, 34) == 0x1'0000'FF00ull,
        "even entry holds chunk 0");
  check(spill.tcam(3).get(464, 34) == 0x2'BEEF'0000ull && spill.tcam(3).get(498, 34) == 0x2'FFFF'0000ull,
        "odd entry holds chunk 1");
  check(spill.tcam(0).get(370, 2) == kValid && spill.tcam(2).get(370, 2) == kValid, "TCAM entries valid");
  check(spill.tcam(0).get128(0) == Word128() && spill.tcam(0).get128(128) == Word128(),
        "IPv4 UDF entry keeps its lane value and mask at 0 outside the prefixes");
  Rule mac_spill = mac_rule;
  mac_spill.number = 22;
  check(run(spill, cmd_insert(mac_spill)).status == kDone, "MAC UDF rule to the TCAM");
  const TcamBits& mac_entry = spill.tcam(4);
  check(mac_entry.get(0, 48) == 0xAABBCCDD && mac_entry.get(48, 64) == 0 && mac_entry.get(112, 16) == 0 &&
            mac_entry.get(128, 48) == 0xFFFFFFFFFFFF && mac_entry.get(176, 64) == 0 && mac_entry.get(240, 16) == 0,
        "MAC UDF entry lane: destination only, bits 127:96 at 0");
  check(mac_entry.get(464, 34) == 0x3'0A0B'1200ull && mac_entry.get(498, 34) == 0x3'0F0F'FF00ull,
        "MAC TCAM entry UDF value and mask");
  Completion word3 = run(spill, cmd_raw_tcam_read(0, 3));
  Completion word4 = run(spill, cmd_raw_tcam_read(0, 4));
  check(word3.data[2] == 0x00780000 && word3.data[3] == (0xFFu << 18 | 0x3u << 16 | 0x1234u),
        "raw word 3 holds UDF value bits 33:0 and mask bits 13:0: " + hex(word3.data[3]));
  check(word4.data[0] == 0xFFFFC && word4.data[1] == 0, "raw word 4 holds mask bits 33:14: " + hex(word4.data[0]));
}

// Gather positions on UDF bits, forced compares and the chunk split of an IPv6 pair
void test_udf_placement() {
  std::printf("UDF rule images and compares\n");
  UdfConfig config{};

  // Gather udf0: a rule exact on chunk 0 = 0x1234 has g = 0x1234, bucket 0x26 of bank 0
  Model model;
  run(model, cmd_setup_partition(0, partition_of(kIpv4, span(346, 16))));
  run(model, cmd_setup_udf(kIpv4, 0, {true, kAnchorL4, 2}));
  config[kIpv4][0] = {true, kAnchorL4, 2};
  check(run(model, cmd_insert(udf_rule(30, kIpv4, 0x1234, 0xFFFF))).status == kDone, "exact chunk 0 rule");
  check(model.copies_of(30).size() == 1 && !model.copies_of(30)[0].tcam && model.copies_of(30)[0].addr == 0x098,
        "one copy at bank 0 bucket 0x26 slot 0");

  // Two wildcard bits give four copies, three send the rule to the TCAM
  check(run(model, cmd_insert(udf_rule(31, kIpv4, 0x5670, 0xFFFC))).status == kDone, "two wildcard bits");
  check(model.copies_of(31).size() == 4 && !model.copies_of(31)[0].tcam, "four copies for two wildcards");
  check(run(model, cmd_insert(udf_rule(32, kIpv4, 0x9AB0, 0xFFF8))).status == kDone, "three wildcard bits");
  check(model.copies_of(32).size() == 1 && model.copies_of(32)[0].tcam, "three wildcards go to the TCAM");
  check(run(model, cmd_insert(any_rule(33))).status == kDone && model.copies_of(33)[0].tcam,
        "a rule without a UDF is all wildcard on udf0");

  // Gather the present bits: exact 1 for a masked chunk, wildcard without one
  Model present;
  std::vector<uint16_t> positions = span(0, 14);
  positions.push_back(378);
  positions.push_back(379);
  run(present, cmd_setup_partition(0, partition_of(kIpv4, positions)));
  Rule host = udf_rule(40, kIpv4, 0x00000001, 0x00000001);
  host.dst = {0x00003FFF, 0};
  host.dst_len = 32;
  check(run(present, cmd_insert(host)).status == kDone && present.copies_of(40).size() == 2,
        "chunk 0 masked: present 0 exact, present 1 wildcard, two copies");
  Rule plain = any_rule(41);
  plain.dst = {0x00001234, 0};
  plain.dst_len = 32;
  check(run(present, cmd_insert(plain)).status == kDone && present.copies_of(41).size() == 4,
        "no UDF: both present positions wildcard, four copies");

  // Look up through the slots with keys worked out by hand
  Key key = window_key(kIpv4, 64, true, 10);
  key.window[12] = 0x12;
  key.window[13] = 0x34;
  check(model.lookup(key).result.hit && model.lookup(key).result.rule == 30, "chunk 0x1234 hits rule 30");
  key.window[13] = 0x73;
  key.window[12] = 0x56;
  check(model.lookup(key).result.rule == 31, "chunk 0x5673 hits rule 31 through a wildcard copy");
  key.window[13] = 0x74;
  check(model.lookup(key).result.rule == 33, "chunk 0x5674 falls to rule 33");
  key.window[12] = 0x9A;
  key.window[13] = 0xB7;
  check(model.lookup(key).result.rule == 32, "chunk 0x9AB7 hits rule 32 in the TCAM");
  key.l4_valid = false;
  check(model.lookup(key).result.rule == 33, "no L4 header: chunk absent, rule 33");

  // Forced compares: fields that hold UDF bits never decide for their kind
  Model forced;
  run(forced, cmd_setup_partition(0, partition_of(kIpv6, span(346, 16))));
  run(forced, cmd_setup_partition(1, partition_of(kMac, span(362, 16))));
  run(forced, cmd_setup_udf(kIpv6, 0, {true, kAnchorL3, 0}));
  run(forced, cmd_setup_udf(kIpv6, 1, {true, kAnchorL3, 2}));
  run(forced, cmd_setup_udf(kMac, 0, {true, kAnchorL3, 0}));
  run(forced, cmd_setup_udf(kMac, 1, {true, kAnchorL3, 2}));
  check(run(forced, cmd_insert(udf_rule(50, kIpv6, 0xFFFFFFFF, 0xFFFFFFFF))).status == kDone, "IPv6 all-ones UDF");
  check(run(forced, cmd_insert(udf_rule(51, kMac, 0xFFFFFFFF, 0xFFFFFFFF))).status == kDone, "MAC all-ones UDF");
  check(!forced.copies_of(50).at(0).tcam && !forced.copies_of(51).at(0).tcam, "both rules in slots");
  Key ones = window_key(kIpv6, 4);
  for (unsigned i = 0; i < 4; ++i) ones.window[i] = 0xFF;
  ones.sport = 0x1234;
  ones.dport = 0x0001;
  check(forced.lookup(ones).result.rule == 50 && forced.lookup(ones).result.hit,
        "IPv6 halves ignore DSCP, TCP flags, in_port and ports that hold the UDF");
  ones.profile = kMac;
  check(forced.lookup(ones).result.rule == 51 && forced.lookup(ones).result.hit,
        "MAC slot ignores the destination port and TCP flags that hold the UDF");
  ones.window[3] = 0xFE;
  check(!forced.lookup(ones).result.hit, "MAC chunk 1 bit 0 still compared");

  // IPv6 chunks alone and together, every mask bit exercised by a one-bit change
  std::vector<std::pair<unsigned, uint32_t>> pairs;
  for (unsigned place = 0; place < 2; ++place)
    for (uint32_t mask : {0x0000FFFFu, 0xFFFF0000u, 0xFFFFFFFFu}) pairs.push_back({place, mask});
  for (auto [place, mask] : pairs) {
    Model pair;
    std::string where = place == 0 ? "IPv6 slot pair, mask " : "IPv6 TCAM pair, mask ";
    if (place == 0) run(pair, cmd_setup_partition(0, partition_of(kIpv6, span(mask & 0xFFFF ? 346 : 362, 16))));
    run(pair, cmd_setup_udf(kIpv6, 0, {true, kAnchorL3, 8}));
    run(pair, cmd_setup_udf(kIpv6, 1, {true, kAnchorL4, 0}));
    uint32_t value = 0xC0DE5A5Au & mask;
    run(pair, cmd_insert(udf_rule(60, kIpv6, value, mask)));
    check(pair.copies_of(60).size() == 1 && pair.copies_of(60)[0].tcam == (place == 1), where + hex(mask) + " placed");
    Key base = window_key(kIpv6, 64, true, 40);
    base.window[8] = 0x5A;
    base.window[9] = 0x5A;
    base.window[40] = 0xC0;
    base.window[41] = 0xDE;
    check(pair.lookup(base).result.hit, where + hex(mask) + " hits");
    unsigned misses = 0;
    unsigned hits = 0;
    for (unsigned bit = 0; bit < 32; ++bit) {
      Key changed = base;
      unsigned index = bit < 16 ? 9 - bit / 8 : 41 - (bit - 16) / 8;
      changed.window[index] ^= static_cast<uint8_t>(1u << (bit % 8));
      bool masked = (mask >> bit) & 1;
      bool hit = pair.lookup(changed).result.hit;
      misses += masked && !hit;
      hits += !masked && hit;
    }
    unsigned masked_bits = __builtin_popcount(mask);
    check(misses == masked_bits && hits == 32 - masked_bits, where + hex(mask) + ": each masked bit misses, each open bit hits");
    Key short_window = base;
    short_window.window_len = 9;
    check(!pair.lookup(short_window).result.hit,
          where + hex(mask) + ": count 9 leaves chunk 0 absent and chunk 1 past the count");
  }
}

}  // namespace

int main(int argc, char** argv) {
  // The upset tests of release 1.0 need uncorrectable words, two flipped bits each
  Model::set_default_upset_bits(2);
  unsigned keys = argc > 1 ? static_cast<unsigned>(std::strtoul(argv[1], nullptr, 0)) : 20000;

  test_hashes();
  test_prefixes();
  test_packing();
  test_codes();
  test_directed_lookup();
  test_raw_commands();
  test_policers();
  test_counters();
  test_engine_commands();
  test_checkers();
  test_wildcards();
  test_partition_order();
  test_retry();
  test_relocation();
  std::printf("relocation bound\n");
  for (unsigned length = 1; length <= kMaxMoves + 1; ++length) test_chain(length);
  test_backtrack();
  test_move_upset();
  test_tcam();
  test_delete_modify();
  test_insert_upset();
  test_pass_upsets();
  test_links();
  test_directory_upset();
  test_directory_upset_at_move();
  test_walk_upsets();
  test_retry_upset();
  test_clean_up();
  test_move_neighbours();
  test_checker_tie();
  test_engine_debug_check();
  test_corrected_fields();
  test_raw_modes();
  test_engine_writes();
  test_repair();
  test_mac_key();
  test_mac_kinds();
  test_mac_commands();
  test_mac_insert();
  test_mac_ranges();
  test_udf_extract();
  test_udf_match();
  test_udf_commands();
  test_udf_contents();
  test_udf_placement();

  std::printf("engine streams against the rule list\n");
  test_engine_stream(RuleStyle::kAcl, 1, 12000);
  test_engine_stream(RuleStyle::kFirewall, 2, 12000);
  test_engine_stream(RuleStyle::kIpChain, 3, 12000);
  test_engine_stream(RuleStyle::kMac, 4, 12000);
  test_engine_stream(RuleStyle::kMixed, 5, 12000);
  test_engine_stream(RuleStyle::kUdf, 6, 12000);
  std::printf("engine fill\n");
  test_fill(RuleStyle::kAcl, 1);
  test_fill(RuleStyle::kFirewall, 1);
  test_fill(RuleStyle::kMac, 1);
  test_fill(RuleStyle::kMixed, 1);
  test_fill(RuleStyle::kUdf, 1);

  std::printf("placement against linear search\n");
  test_tcam_only(5);
  test_tcam_only(6);
  for (RuleStyle style : {RuleStyle::kAcl, RuleStyle::kFirewall, RuleStyle::kIpChain}) {
    for (uint64_t seed : {1ull, 2ull, 3ull}) test_placement(style, 2000, seed, 0.15, keys / 4);
    test_placement(style, 8192, 11, 0.1, keys);
  }
  test_placement(RuleStyle::kUdf, 2000, 1, 0.1, keys / 4);
  test_placement(RuleStyle::kUdf, 8192, 11, 0.1, keys);

  std::printf("%u passed, %u failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
