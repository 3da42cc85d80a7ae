// Model self-checks

#include <cstdio>
#include <random>

#include "fa_model.h"

namespace fa {

namespace {

uint64_t top_bits64(unsigned width, unsigned len) {
  if (len == 0) return 0;
  if (len >= width) return width >= 64 ? ~uint64_t{0} : (uint64_t{1} << width) - 1;
  return ((uint64_t{1} << len) - 1) << (width - len);
}

uint16_t port_in(std::mt19937_64& rng, uint16_t low, uint16_t high) {
  switch (rng() % 6) {
    case 0: return low;
    case 1: return high;
    case 2: return static_cast<uint16_t>(low - 1);
    case 3: return static_cast<uint16_t>(high + 1);
    default: return static_cast<uint16_t>(low + rng() % (uint32_t{high} - low + 1));
  }
}

// Key inside a rule, with edges of its ranges and now and then one field changed
Key key_near(const Rule& rule, const UdfConfig& udf, std::mt19937_64& rng) {
  Key key;
  key.profile = rule.profile;
  if (rule.profile == kMac) {
    uint64_t src_mask = mac_prefix_mask(rule.src_len);
    uint64_t dst_mask = mac_prefix_mask(rule.dst_len);
    key.src.lo = (rng() & kMacMask & ~src_mask) | (rule.src.lo & src_mask);
    key.dst.lo = (rng() & kMacMask & ~dst_mask) | (rule.dst.lo & dst_mask);
  } else if (rule.profile == kIpv4) {
    uint64_t src_mask = top_bits64(32, rule.src_len);
    uint64_t dst_mask = top_bits64(32, rule.dst_len);
    key.src.lo = ((rng() & 0xFFFFFFFFu) & ~src_mask) | (rule.src.lo & src_mask);
    key.dst.lo = ((rng() & 0xFFFFFFFFu) & ~dst_mask) | (rule.dst.lo & dst_mask);
  } else {
    Word128 src_mask = Word128::top_mask(128, rule.src_len);
    Word128 dst_mask = Word128::top_mask(128, rule.dst_len);
    key.src = (Word128{rng(), rng()} & ~src_mask) | (rule.src & src_mask);
    key.dst = (Word128{rng(), rng()} & ~dst_mask) | (rule.dst & dst_mask);
  }
  key.sport = port_in(rng, rule.sport_low, rule.sport_high);
  key.dport = port_in(rng, rule.dport_low, rule.dport_high);
  key.proto = rule.proto_any ? rng() & 0xFF : rule.proto;
  key.dscp = ((rng() & ~uint64_t{rule.dscp_mask}) | (rule.dscp & rule.dscp_mask)) & 0x3F;
  key.tcp_flags = (rng() & ~uint64_t{rule.tcp_flags_mask}) | (rule.tcp_flags & rule.tcp_flags_mask);
  key.vlan = rule.vlan_any ? rng() & 0xFFF : rule.vlan & 0xFFF;
  key.in_port = ((rng() & ~uint64_t{rule.in_port_mask}) | (rule.in_port & rule.in_port_mask)) & 0x3F;
  key.frag = ((rng() & ~uint64_t{rule.frag_mask}) | (rule.frag & rule.frag_mask)) & 3;
  key.frame_len = port_in(rng, rule.frame_len_low, rule.frame_len_high) & 0x3FFF;
  if (rule.profile == kMac) {
    key.ethertype = port_in(rng, rule.sport_low, rule.sport_high);
    key.pcp = ((rng() & ~uint64_t{rule.dscp_mask}) | (rule.dscp & rule.dscp_mask)) & 7;
  }

  // Draw a window, short or past 64 now and then, and meet the rule's UDF in most keys
  for (uint8_t& byte : key.window) byte = rng() & 0xFF;
  key.window_len = rng() % 4 == 0 ? rng() % 128 : kWindowBytes;
  key.l4_offset = rng() % 64;
  key.l4_valid = rng() % 4 != 0;
  if (rule_udf_mask(rule) != 0 && rng() % 8 != 0) place_udf(key, rule, udf);

  // Change one field in a quarter of the keys
  switch (rng() % 16) {
    case 0: key.src.lo ^= uint64_t{1} << (rng() % 32); break;
    case 1: key.dst.lo ^= uint64_t{1} << (rng() % 32); break;
    case 2: key.proto ^= 1; break;
    case 3: key.vlan ^= 1; break;
    case 4: key.pcp ^= 1 << (rng() % 3); break;
    case 5: key.src.lo ^= uint64_t{1} << (32 + rng() % 16); break;
    case 6: key.window[rng() % kWindowBytes] ^= 1 << (rng() % 8); break;
    case 7: key.window_len = rng() % 64; break;
    default: break;
  }
  return key;
}

}  // namespace

bool Model::Winner::operator==(const Winner& other) const {
  return hit == other.hit && rule == other.rule && action == other.action;
}

Model::Winner Model::linear_winner(const Key& key) const {
  for (const auto& item : installed_)
    if (rule_matches(item.second, key, udf_)) return {true, item.first, item.second.action};
  return {};
}

Model::Winner Model::table_winner(const Key& key) const {
  std::vector<unsigned> uncorrectable;
  std::vector<unsigned> corrected;
  Candidate winner = probe(build_lookup_key(key, ranges_, udf_), &uncorrectable, &corrected);
  if (!winner.valid) return {};
  return {true, winner.rule, winner.action};
}

unsigned Model::check_rules(unsigned keys, uint64_t seed, std::string* first) const {
  std::vector<const Rule*> rules;
  for (const auto& item : installed_) rules.push_back(&item.second);
  std::mt19937_64 rng(seed);
  unsigned differences = 0;
  for (unsigned i = 0; i < keys; ++i) {
    Key key;
    if (rules.empty() || rng() % 8 == 0) {
      key.profile = rng() & 3;
      key.ethertype = rng() & 0xFFFF;
      key.pcp = rng() & 7;
      key.src = {rng(), rng()};
      key.dst = {rng(), rng()};
      key.sport = rng() & 0xFFFF;
      key.dport = rng() & 0xFFFF;
      key.frame_len = rng() & 0x3FFF;
    } else {
      key = key_near(*rules[rng() % rules.size()], udf_, rng);
    }
    Winner table = table_winner(key);
    Winner linear = linear_winner(key);
    if (table == linear) continue;
    if (differences++ == 0 && first) {
      char text[160];
      std::snprintf(text, sizeof text, "tables give hit %d rule %u action %u, the rule list hit %d rule %u action %u: ",
                    table.hit, table.rule, table.action, linear.hit, linear.rule, linear.action);
      *first = text + to_string(key);
    }
  }
  return differences;
}

unsigned Model::check_copies(std::string* first) const {
  unsigned faults = 0;
  auto fault = [&](const char* format, unsigned a, unsigned b) {
    if (faults++ == 0 && first) {
      char text[160];
      std::snprintf(text, sizeof text, format, a, b);
      *first = text;
    }
  };

  // Count the occupancy again
  for (unsigned bank = 0; bank < kNumBanks; ++bank) {
    unsigned used = 0;
    for (unsigned i = 0; i < kNumBuckets * kSlotsPerBucket; ++i)
      used += slot_fields_[bank * kNumBuckets * kSlotsPerBucket + i].state != kEmpty;
    if (used != bank_occ_[bank]) fault("bank %u holds %u slots in use, BANK_OCC differs", bank, used);
  }
  unsigned entries = 0;
  for (const TcamEntry& entry : tcam_fields_) entries += entry.state != kEmpty;
  if (entries != tcam_occ_) fault("TCAM holds %u entries in use, TCAM_OCC is %u", entries, tcam_occ_);

  // Walk each copy list against the directory and the tables
  std::vector<uint8_t> slot_claimed(kNumBanks * kNumBuckets * kSlotsPerBucket, 0);
  std::vector<uint8_t> entry_claimed(kNumTcamEntries, 0);
  std::array<unsigned, kNumRanges> references{};
  for (unsigned number = 0; number < kNumRules; ++number) {
    DirEntry entry = DirEntry::unpack(directory_entry(number));
    const std::vector<CopyAddr>& list = copy_lists_[number];
    auto installed = installed_.find(number);
    if (!entry.used) {
      if (!list.empty() || installed != installed_.end()) fault("rule %u has copies with a free entry (%u)", number, 0);
      continue;
    }
    if (!engine_only_) continue;
    unsigned status = dir_status(directory_[number]);
    if (installed == installed_.end() || status == kEccUncorrectable) {
      fault("rule %u has a used directory entry and is not in the rule list (entry status %u)", number, status);
      continue;
    }
    const Rule& rule = installed->second;
    if (entry.copies != list.size() || list.empty()) fault("rule %u directory copies %u differ", number, entry.copies);
    if (!list.empty() && entry.head != list.back().encode())
      fault("rule %u head 0x%x is not its last copy", number, entry.head);
    if (entry.profile != rule.profile) fault("rule %u directory profile %u", number, entry.profile);

    // Follow the link words from the head, which must give the list newest first
    EngineError error;
    std::vector<CopyAddr> linked = linked_copies(number, &error);
    std::vector<CopyAddr> newest_first(list.rbegin(), list.rend());
    if (error.met) fault("rule %u list check fails with kind %u", number, error.kind);
    else if (linked != newest_first) fault("rule %u links give %u copies that differ from its list", number,
                                           static_cast<unsigned>(linked.size()));
    for (unsigned ref : {entry.sport_range, entry.dport_range, entry.len_range})
      if (ref & 0x10) ++references[ref & 0xF];

    unsigned halves = rule.profile == kIpv6 ? 2 : 1;
    for (const CopyAddr& copy : list) {
      for (unsigned half = 0; half < halves; ++half) {
        unsigned kind = rule.profile == kIpv4 ? kKindIpv4 : rule.profile == kMac ? kKindMac : half == 0 ? kKindIpv6First : kKindIpv6Second;
        if (copy.tcam) {
          unsigned index = (copy.addr + half) & 0x7F;
          const TcamEntry& held = tcam_fields_[index];
          if (held.state != kValid || held.rule != number || held.kind != kind || held.action != rule.action)
            fault("rule %u copy in TCAM entry %u does not hold the rule", number, index);
          if (entry_claimed[index]++) fault("TCAM entry %u is in two copy lists (rule %u)", index, number);
        } else {
          unsigned address = (copy.addr + half) & 0x1FFF;
          const Slot& held = slot_fields_[address];
          if (held.state != kValid || held.rule != number || held.kind != kind || held.action != rule.action ||
              slot_status_[address] == kEccUncorrectable)
            fault("rule %u copy in slot 0x%x does not hold the rule", number, address);
          if (slot_claimed[address]++) fault("slot 0x%x is in two copy lists (rule %u)", address, number);
        }
      }
    }
  }
  if (!engine_only_) return faults;

  // Every slot and entry in use belongs to a copy, and checker counts equal their users
  for (unsigned address = 0; address < slot_claimed.size(); ++address)
    if (slot_fields_[address].state != kEmpty && !slot_claimed[address])
      fault("slot 0x%x is in use but in no copy list (rule %u)", address, slot_fields_[address].rule);
  for (unsigned index = 0; index < kNumTcamEntries; ++index)
    if (tcam_fields_[index].state != kEmpty && !entry_claimed[index])
      fault("TCAM entry %u is in use but in no copy list (rule %u)", index, tcam_fields_[index].rule);
  for (unsigned i = 0; i < kNumRanges; ++i) {
    const RangeCfg& cfg = ranges_[i];
    if (cfg.ref_count != references[i]) fault("checker %u count %u differs from its rules", i, cfg.ref_count);
    if (cfg.ref_count == 0 && (cfg.field != kRangeOff || cfg.low != 0 || cfg.high != 0))
      fault("checker %u is free but not off (field %u)", i, cfg.field);
  }
  return faults;
}

}  // namespace fa
