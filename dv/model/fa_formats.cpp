// Hardware formats and rule-level matching

#include <algorithm>
#include <cstdio>
#include <sstream>

#include "fa_model.h"

namespace fa {

namespace {

uint64_t low_mask(unsigned width) { return width >= 64 ? ~uint64_t{0} : (uint64_t{1} << width) - 1; }

// Top len bits of a width-bit field, width up to 64
uint64_t top_bits(unsigned width, unsigned len) {
  if (len == 0) return 0;
  if (len > width) len = width;
  return low_mask(width) & ~low_mask(width - len);
}

std::string hex128(const Word128& value) {
  char text[40];
  std::snprintf(text, sizeof text, "%016llx%016llx", static_cast<unsigned long long>(value.hi),
                static_cast<unsigned long long>(value.lo));
  return text;
}

}  // namespace

// Word128

bool Word128::bit(unsigned i) const { return i < 64 ? (lo >> i) & 1u : (hi >> (i - 64)) & 1u; }

void Word128::set_bit(unsigned i, bool value) {
  uint64_t& half = i < 64 ? lo : hi;
  uint64_t mask = uint64_t{1} << (i % 64);
  half = value ? half | mask : half & ~mask;
}

Word128 Word128::top_mask(unsigned width, unsigned len) {
  if (len > width) len = width;
  Word128 mask;
  for (unsigned i = width - len; i < width; ++i) mask.set_bit(i, true);
  return mask;
}

uint32_t Word128::word32(unsigned i) const {
  uint64_t half = i < 2 ? lo : hi;
  return static_cast<uint32_t>(half >> (32 * (i % 2)));
}

Word128 Word128::from_words32(const uint32_t* words) {
  return {uint64_t{words[0]} | uint64_t{words[1]} << 32, uint64_t{words[2]} | uint64_t{words[3]} << 32};
}

// Key

KeyBits pack_key(const Key& key) {
  KeyBits bits;
  for (unsigned i = 0; i < kWindowBytes; ++i) bits.put(379 + 8 * i, 8, key.window[i]);
  bits.put(372, 7, key.window_len);
  bits.put(366, 6, key.l4_offset);
  bits.put(365, 1, key.l4_valid);
  bits.put(363, 2, key.profile);
  bits.put(347, 16, key.ethertype);
  bits.put(344, 3, key.pcp);
  bits.put128(216, key.src);
  bits.put128(88, key.dst);
  bits.put(72, 16, key.sport);
  bits.put(56, 16, key.dport);
  bits.put(48, 8, key.proto);
  bits.put(42, 6, key.dscp);
  bits.put(34, 8, key.tcp_flags);
  bits.put(22, 12, key.vlan);
  bits.put(16, 6, key.in_port);
  bits.put(14, 2, key.frag);
  bits.put(0, 14, key.frame_len);
  return bits;
}

Key unpack_key(const KeyBits& bits) {
  Key key;
  for (unsigned i = 0; i < kWindowBytes; ++i) key.window[i] = static_cast<uint8_t>(bits.get(379 + 8 * i, 8));
  key.window_len = static_cast<unsigned>(bits.get(372, 7));
  key.l4_offset = static_cast<unsigned>(bits.get(366, 6));
  key.l4_valid = bits.get(365, 1);
  key.profile = static_cast<unsigned>(bits.get(363, 2));
  key.ethertype = static_cast<uint16_t>(bits.get(347, 16));
  key.pcp = static_cast<uint8_t>(bits.get(344, 3));
  key.src = bits.get128(216);
  key.dst = bits.get128(88);
  key.sport = static_cast<uint16_t>(bits.get(72, 16));
  key.dport = static_cast<uint16_t>(bits.get(56, 16));
  key.proto = static_cast<uint8_t>(bits.get(48, 8));
  key.dscp = static_cast<uint8_t>(bits.get(42, 6));
  key.tcp_flags = static_cast<uint8_t>(bits.get(34, 8));
  key.vlan = static_cast<uint16_t>(bits.get(22, 12));
  key.in_port = static_cast<uint8_t>(bits.get(16, 6));
  key.frag = static_cast<uint8_t>(bits.get(14, 2));
  key.frame_len = static_cast<uint16_t>(bits.get(0, 14));
  return key;
}

uint16_t common_sport(const Key& key) { return key.profile == kMac ? key.ethertype : key.sport; }

uint16_t common_dport(const Key& key) { return key.profile == kMac ? 0 : key.dport; }

uint8_t common_dscp(const Key& key) { return key.profile == kMac ? key.pcp & 7 : key.dscp & 0x3F; }

namespace {

const char* profile_name(unsigned profile) {
  static const char* const names[] = {"v4", "v6", "mac", "rsvd"};
  return names[profile & 3];
}

}  // namespace

namespace {

std::string window_text(const Key& key) {
  std::ostringstream out;
  out << " win=" << key.window_len << " l4=" << (key.l4_valid ? std::to_string(key.l4_offset) : std::string("-"))
      << " bytes=";
  unsigned shown = std::min(key.window_len, kWindowBytes);
  char text[4];
  for (unsigned i = 0; i < shown; ++i) {
    std::snprintf(text, sizeof text, "%02x", key.window[i]);
    out << text;
  }
  return out.str();
}

}  // namespace

std::string to_string(const Key& key) {
  std::ostringstream out;
  if (key.profile == kMac) {
    char text[120];
    std::snprintf(text, sizeof text, "mac src=%012llx dst=%012llx type=0x%04x pcp=%u",
                  static_cast<unsigned long long>(key.src.lo & kMacMask),
                  static_cast<unsigned long long>(key.dst.lo & kMacMask), key.ethertype, key.pcp & 7u);
    out << text << " vlan=" << key.vlan << " in_port=" << unsigned(key.in_port) << " len=" << key.frame_len
        << window_text(key);
    return out.str();
  }
  out << profile_name(key.profile) << " src=" << hex128(key.src) << " dst=" << hex128(key.dst)
      << " sport=" << key.sport << " dport=" << key.dport << " proto=" << unsigned(key.proto)
      << " dscp=" << unsigned(key.dscp) << " flags=" << unsigned(key.tcp_flags) << " vlan=" << key.vlan
      << " in_port=" << unsigned(key.in_port) << " frag=" << unsigned(key.frag) << " len=" << key.frame_len
      << window_text(key);
  return out.str();
}

// Result

bool Result::operator==(const Result& other) const { return pack_result(*this) == pack_result(other); }

uint64_t pack_result(const Result& result) {
  uint64_t bits = 0;
  bits |= uint64_t{result.permit} << 36;
  bits |= uint64_t{result.redirect_en} << 35;
  bits |= uint64_t(result.redirect_port & 0x3F) << 29;
  bits |= uint64_t{result.mirror_en} << 28;
  bits |= uint64_t(result.mirror_session & 0x7) << 25;
  bits |= uint64_t{result.cpu_copy} << 24;
  bits |= uint64_t{result.dscp_en} << 23;
  bits |= uint64_t(result.dscp & 0x3F) << 17;
  bits |= uint64_t(result.color & 0x3) << 15;
  bits |= uint64_t{result.hit} << 14;
  bits |= uint64_t(result.rule & 0x1FFF) << 1;
  bits |= uint64_t{result.error};
  return bits;
}

Result unpack_result(uint64_t bits) {
  Result result;
  result.permit = (bits >> 36) & 1;
  result.redirect_en = (bits >> 35) & 1;
  result.redirect_port = (bits >> 29) & 0x3F;
  result.mirror_en = (bits >> 28) & 1;
  result.mirror_session = (bits >> 25) & 0x7;
  result.cpu_copy = (bits >> 24) & 1;
  result.dscp_en = (bits >> 23) & 1;
  result.dscp = (bits >> 17) & 0x3F;
  result.color = (bits >> 15) & 0x3;
  result.hit = (bits >> 14) & 1;
  result.rule = (bits >> 1) & 0x1FFF;
  result.error = bits & 1;
  return result;
}

Result unpack_result_words(const uint32_t* words) {
  return unpack_result(uint64_t{words[0]} | (uint64_t{words[1]} & 0x1F) << 32);
}

std::string to_string(const Result& result) {
  static const char* const kColors[] = {"none", "green", "yellow", "red"};
  std::ostringstream out;
  out << (result.permit ? "permit" : "deny");
  if (result.redirect_en) out << " redirect=" << result.redirect_port;
  if (result.mirror_en) out << " mirror=" << result.mirror_session;
  if (result.cpu_copy) out << " cpu";
  if (result.dscp_en) out << " dscp=" << result.dscp;
  out << " color=" << kColors[result.color & 3];
  if (result.hit) out << " hit rule=" << result.rule;
  if (!result.hit && result.rule) out << " miss rule=" << result.rule;
  if (result.error) out << " error";
  return out.str();
}

// Action

uint32_t Action::pack() const {
  uint32_t bits = 0;
  bits |= (policer_idx & 0x3FFu) << 21;
  bits |= uint32_t{policer_en} << 20;
  bits |= (dscp & 0x3Fu) << 14;
  bits |= uint32_t{dscp_en} << 13;
  bits |= uint32_t{cpu_copy} << 12;
  bits |= (mirror_session & 0x7u) << 9;
  bits |= uint32_t{mirror_en} << 8;
  bits |= (redirect_port & 0x3Fu) << 2;
  bits |= uint32_t{redirect_en} << 1;
  bits |= uint32_t{permit};
  return bits;
}

Action Action::unpack(uint32_t bits) {
  Action action;
  action.policer_idx = (bits >> 21) & 0x3FF;
  action.policer_en = (bits >> 20) & 1;
  action.dscp = (bits >> 14) & 0x3F;
  action.dscp_en = (bits >> 13) & 1;
  action.cpu_copy = (bits >> 12) & 1;
  action.mirror_session = (bits >> 9) & 0x7;
  action.mirror_en = (bits >> 8) & 1;
  action.redirect_port = (bits >> 2) & 0x3F;
  action.redirect_en = (bits >> 1) & 1;
  action.permit = bits & 1;
  return action;
}

Result result_from_action(const Action& action) {
  Result result;
  result.permit = action.permit;
  result.redirect_en = action.redirect_en;
  result.redirect_port = action.redirect_port;
  result.mirror_en = action.mirror_en;
  result.mirror_session = action.mirror_session;
  result.cpu_copy = action.cpu_copy;
  result.dscp_en = action.dscp_en;
  result.dscp = action.dscp;
  return result;
}

// Slot

SlotBits Slot::pack() const {
  SlotBits bits;
  bits.put(310, 10, ecc);
  bits.put(308, 2, rsvd_hi);
  bits.put(300, 8, alt_bucket);
  bits.put(298, 2, kind);
  bits.put(296, 2, state);
  bits.put(285, 11, action);
  bits.put(272, 13, rule);
  bits.put(256, 16, range_req);
  bits.put(250, 6, rsvd_mid);
  bits.put(249, 1, vlan_any);
  bits.put(237, 12, vlan);
  bits.put(235, 2, frag_mask);
  bits.put(233, 2, frag);
  bits.put(227, 6, in_port_mask);
  bits.put(221, 6, in_port);
  bits.put(213, 8, tcp_flags_mask);
  bits.put(205, 8, tcp_flags);
  bits.put(199, 6, dscp_mask);
  bits.put(193, 6, dscp);
  bits.put(192, 1, proto_any);
  bits.put(184, 8, proto);
  bits.put(179, 5, dport_len);
  bits.put(163, 16, dport);
  bits.put(158, 5, sport_len);
  bits.put(142, 16, sport);
  bits.put(136, 6, addr_len_b);
  bits.put(128, 8, addr_len_a);
  bits.put128(0, addr);
  return bits;
}

Slot Slot::unpack(const SlotBits& bits) {
  Slot slot;
  slot.ecc = static_cast<unsigned>(bits.get(310, 10));
  slot.rsvd_hi = static_cast<unsigned>(bits.get(308, 2));
  slot.alt_bucket = static_cast<unsigned>(bits.get(300, 8));
  slot.kind = static_cast<unsigned>(bits.get(298, 2));
  slot.state = static_cast<unsigned>(bits.get(296, 2));
  slot.action = static_cast<unsigned>(bits.get(285, 11));
  slot.rule = static_cast<unsigned>(bits.get(272, 13));
  slot.range_req = static_cast<unsigned>(bits.get(256, 16));
  slot.rsvd_mid = static_cast<unsigned>(bits.get(250, 6));
  slot.vlan_any = bits.get(249, 1);
  slot.vlan = static_cast<unsigned>(bits.get(237, 12));
  slot.frag_mask = static_cast<unsigned>(bits.get(235, 2));
  slot.frag = static_cast<unsigned>(bits.get(233, 2));
  slot.in_port_mask = static_cast<unsigned>(bits.get(227, 6));
  slot.in_port = static_cast<unsigned>(bits.get(221, 6));
  slot.tcp_flags_mask = static_cast<unsigned>(bits.get(213, 8));
  slot.tcp_flags = static_cast<unsigned>(bits.get(205, 8));
  slot.dscp_mask = static_cast<unsigned>(bits.get(199, 6));
  slot.dscp = static_cast<unsigned>(bits.get(193, 6));
  slot.proto_any = bits.get(192, 1);
  slot.proto = static_cast<unsigned>(bits.get(184, 8));
  slot.dport_len = static_cast<unsigned>(bits.get(179, 5));
  slot.dport = static_cast<unsigned>(bits.get(163, 16));
  slot.sport_len = static_cast<unsigned>(bits.get(158, 5));
  slot.sport = static_cast<unsigned>(bits.get(142, 16));
  slot.addr_len_b = static_cast<unsigned>(bits.get(136, 6));
  slot.addr_len_a = static_cast<unsigned>(bits.get(128, 8));
  slot.addr = bits.get128(0);
  return slot;
}

// UDF bits of a slot by kind

uint32_t slot_udf_value(const Slot& slot) {
  switch (slot.kind) {
    case kKindIpv4: return static_cast<uint32_t>(slot.addr.hi);
    case kKindMac: return static_cast<uint32_t>(slot.addr.hi >> 32);
    case kKindIpv6First:
      return (slot.dscp & 0x3F) | (slot.dscp_mask & 0x3F) << 6 | (slot.tcp_flags & 0xF) << 12;
    default: return (slot.sport & 0xFFFF) << 16;
  }
}

uint32_t slot_udf_mask(const Slot& slot) {
  switch (slot.kind) {
    case kKindIpv4: return static_cast<uint32_t>(slot.addr.hi >> 32);
    case kKindMac: return (slot.dport & 0xFFFF) | ((slot.tcp_flags & 0xFF) | (slot.tcp_flags_mask & 0xFF) << 8) << 16;
    case kKindIpv6First:
      return ((slot.tcp_flags >> 4) & 0xF) | (slot.tcp_flags_mask & 0xFF) << 4 | (slot.in_port & 0xF) << 12;
    default: return ((slot.sport_len & 0x1F) | (slot.dport & 0x7FF) << 5) << 16;
  }
}

void set_slot_udf(Slot& slot, uint32_t value, uint32_t mask) {
  SlotBits bits = slot.pack();
  switch (slot.kind) {
    case kKindIpv4:
      bits.put(64, 32, value);
      bits.put(96, 32, mask);
      break;
    case kKindMac:
      bits.put(96, 32, value);
      bits.put(163, 16, mask & 0xFFFF);
      bits.put(205, 16, mask >> 16);
      break;
    case kKindIpv6First:
      bits.put(193, 16, value & 0xFFFF);
      bits.put(209, 16, mask & 0xFFFF);
      break;
    default:
      bits.put(142, 16, value >> 16);
      bits.put(158, 16, mask >> 16);
      break;
  }
  slot = Slot::unpack(bits);
}

Word128 slot_raw_word(const SlotBits& bits, unsigned word) {
  if (word < 2) return bits.get128(128 * word);
  return {bits.get(256, 64), 0};
}

void set_slot_raw_word(SlotBits& bits, unsigned word, const Word128& value) {
  if (word < 2)
    bits.put128(128 * word, value);
  else
    bits.put(256, 64, value.lo);
}

// TCAM entry

TcamBits TcamEntry::pack() const {
  TcamBits bits;
  for (unsigned i = 0; i < kCommonBaseW; ++i) {
    bits.set_bit(374 + i, common_mask.bit(i));
    bits.set_bit(256 + i, common_value.bit(i));
  }
  for (unsigned i = kCommonBaseW; i < kCommonW; ++i) {
    bits.set_bit(498 + i - kCommonBaseW, common_mask.bit(i));
    bits.set_bit(464 + i - kCommonBaseW, common_value.bit(i));
  }
  bits.put(372, 2, kind);
  bits.put(370, 2, state);
  bits.put(359, 11, action);
  bits.put(346, 13, rule);
  bits.put128(128, lane_mask);
  bits.put128(0, lane_value);
  return bits;
}

TcamEntry TcamEntry::unpack(const TcamBits& bits) {
  TcamEntry entry;
  for (unsigned i = 0; i < kCommonBaseW; ++i) {
    entry.common_mask.set_bit(i, bits.bit(374 + i));
    entry.common_value.set_bit(i, bits.bit(256 + i));
  }
  for (unsigned i = kCommonBaseW; i < kCommonW; ++i) {
    entry.common_mask.set_bit(i, bits.bit(498 + i - kCommonBaseW));
    entry.common_value.set_bit(i, bits.bit(464 + i - kCommonBaseW));
  }
  entry.kind = static_cast<unsigned>(bits.get(372, 2));
  entry.state = static_cast<unsigned>(bits.get(370, 2));
  entry.action = static_cast<unsigned>(bits.get(359, 11));
  entry.rule = static_cast<unsigned>(bits.get(346, 13));
  entry.lane_mask = bits.get128(128);
  entry.lane_value = bits.get128(0);
  return entry;
}

// Word 4 holds bits 531:512 in its bits 19:0, because the Bits accessors stop at bit 531
Word128 tcam_raw_word(const TcamBits& bits, unsigned word) {
  if (word >= kTcamWords) return {};
  return bits.get128(128 * word);
}

void set_tcam_raw_word(TcamBits& bits, unsigned word, const Word128& value) {
  if (word < kTcamWords) bits.put128(128 * word, value);
}

// Key builder

bool RangeCfg::hit(const Key& key) const {
  unsigned value = 0;
  switch (field) {
    case kRangeSport: value = common_sport(key); break;
    case kRangeDport: value = common_dport(key); break;
    case kRangeFrameLen: value = key.frame_len & 0x3FFF; break;
    default: return false;
  }
  return low <= value && value <= high;
}

Word128 mac_lane(uint64_t src, uint64_t dst) {
  src &= kMacMask;
  dst &= kMacMask;
  return {(dst & kMacMask) | src << 48, src >> 16};
}

uint64_t mac_prefix_mask(unsigned len) { return top_bits(48, std::min(len, kMacPrefixMax)); }

// UDF extraction

unsigned udf_position(const Key& key, const UdfChunkCfg& cfg) {
  unsigned offset = cfg.offset & 0x3F;
  return cfg.anchor == kAnchorL4 ? (key.l4_offset & 0x3F) + offset : offset;
}

bool udf_chunk_present(const Key& key, const UdfChunkCfg& cfg) {
  if (!cfg.enable) return false;
  if (cfg.anchor == kAnchorL4 && !key.l4_valid) return false;
  unsigned count = std::min(key.window_len & 0x7F, kWindowBytes);
  return udf_position(key, cfg) + 2 <= count;
}

UdfChunks extract_udf(const Key& key, const UdfConfig& config) {
  UdfChunks chunks;
  unsigned profile = key.profile & 3;
  if (profile == kReserved) return chunks;
  for (unsigned c = 0; c < kUdfChunks; ++c) {
    const UdfChunkCfg& cfg = config[profile][c];
    if (!udf_chunk_present(key, cfg)) continue;
    unsigned pos = udf_position(key, cfg);
    chunks.value[c] = static_cast<uint16_t>(key.window[pos] << 8 | key.window[pos + 1]);
    chunks.present |= 1u << c;
  }
  return chunks;
}

LookupKey build_lookup_key(const Key& key, const std::array<RangeCfg, kNumRanges>& ranges, const UdfConfig& udf) {
  LookupKey lkey;
  lkey.profile = key.profile & 3;
  bool mac = lkey.profile == kMac;
  if (lkey.profile == kIpv6) {
    lkey.lane0 = key.src;
    lkey.lane1 = key.dst;
  } else if (mac) {
    lkey.lane0 = mac_lane(key.src.lo, key.dst.lo);
  } else {
    lkey.lane0.lo = (key.src.lo & 0xFFFFFFFFu) << 32 | (key.dst.lo & 0xFFFFFFFFu);
  }

  unsigned range_hit = 0;
  for (unsigned i = 0; i < kNumRanges; ++i)
    if (ranges[i].hit(key)) range_hit |= 1u << i;

  // Lay the EtherType and PCP of a MAC key onto the port and DSCP fields
  CommonBits& common = lkey.common;
  common.put(0, 16, common_sport(key));
  common.put(16, 16, common_dport(key));
  common.put(32, 8, mac ? 0 : key.proto);
  common.put(40, 6, common_dscp(key));
  common.put(46, 8, mac ? 0 : key.tcp_flags);
  common.put(54, 12, key.vlan);
  common.put(66, 6, key.in_port);
  common.put(72, 2, mac ? 0 : key.frag);
  common.put(74, 16, range_hit);

  // Append the UDF chunks
  UdfChunks chunks = extract_udf(key, udf);
  common.put(90, 32, chunks.packed());
  common.put(122, 2, chunks.present);

  lkey.gather_space.put128(0, lkey.lane0);
  lkey.gather_space.put128(128, lkey.lane1);
  for (unsigned i = 0; i < kCommonW; ++i) lkey.gather_space.set_bit(256 + i, common.bit(i));
  return lkey;
}

unsigned gather(const GatherBits& space, const std::array<uint16_t, kGatherBits>& pos) {
  unsigned gathered = 0;
  for (unsigned j = 0; j < kGatherBits; ++j)
    if (pos[j] < kGatherSpaceW && space.bit(pos[j])) gathered |= 1u << j;
  return gathered;
}

unsigned gf_xtime(unsigned value) {
  value &= 0xFF;
  return ((value << 1) & 0xFE) ^ ((value & 0x80) ? 0x1D : 0x00);
}

unsigned hash_h0(unsigned gathered) { return (gathered & 0xFF) ^ ((gathered >> 8) & 0xFF); }

unsigned hash_h1(unsigned gathered) { return gf_xtime(gathered & 0xFF) ^ ((gathered >> 8) & 0xFF); }

unsigned slot_address(unsigned bank, unsigned bucket, unsigned slot) {
  return (bank & 7) << 10 | (bucket & 0xFF) << 2 | (slot & 3);
}

// Rule-level match

uint32_t rule_udf_value(const Rule& rule) { return rule.udf_valid ? rule.udf_value : 0; }

uint32_t rule_udf_mask(const Rule& rule) { return rule.udf_valid ? rule.udf_mask : 0; }

bool udf_matches(const Rule& rule, const UdfChunks& chunks) {
  uint32_t mask = rule_udf_mask(rule);
  if ((chunks.packed() ^ rule_udf_value(rule)) & mask) return false;
  for (unsigned c = 0; c < kUdfChunks; ++c)
    if (((mask >> (16 * c)) & 0xFFFF) != 0 && !chunks.has(c)) return false;
  return true;
}

bool place_udf(Key& key, const Rule& rule, const UdfConfig& udf) {
  unsigned profile = rule.profile & 3;
  if (profile == kReserved || (key.profile & 3) != profile) return false;
  uint32_t mask = rule_udf_mask(rule);
  uint32_t value = rule_udf_value(rule);

  // Bring the L4 anchor inside the window for every masked chunk that uses it
  for (unsigned c = 0; c < kUdfChunks; ++c) {
    const UdfChunkCfg& cfg = udf[profile][c];
    if (((mask >> (16 * c)) & 0xFFFF) == 0) continue;
    if (!cfg.enable || cfg.offset + 2 > kWindowBytes) return false;
    if (cfg.anchor != kAnchorL4) continue;
    if (!key.l4_valid) key.l4_offset = 0;
    key.l4_valid = true;
    key.l4_offset = std::min(key.l4_offset & 0x3F, kWindowBytes - 2 - cfg.offset);
  }

  // Stretch the count and write the masked bits
  unsigned count = std::min(key.window_len & 0x7F, kWindowBytes);
  for (unsigned c = 0; c < kUdfChunks; ++c) {
    unsigned chunk_mask = (mask >> (16 * c)) & 0xFFFF;
    if (chunk_mask == 0) continue;
    unsigned pos = udf_position(key, udf[profile][c]);
    count = std::max(count, pos + 2);
    unsigned chunk_value = (value >> (16 * c)) & 0xFFFF;
    unsigned bytes = key.window[pos] << 8 | key.window[pos + 1];
    bytes = (bytes & ~chunk_mask) | (chunk_value & chunk_mask);
    key.window[pos] = static_cast<uint8_t>(bytes >> 8);
    key.window[pos + 1] = static_cast<uint8_t>(bytes);
  }
  if (key.window_len < count) key.window_len = count;
  return udf_matches(rule, extract_udf(key, udf));
}

bool rule_matches(const Rule& rule, const Key& key, const UdfConfig& udf) {
  if ((key.profile & 3) != rule.profile || rule.profile == kReserved) return false;
  if (!udf_matches(rule, extract_udf(key, udf))) return false;

  if (rule.profile == kMac) {
    if ((key.src.lo ^ rule.src.lo) & mac_prefix_mask(rule.src_len)) return false;
    if ((key.dst.lo ^ rule.dst.lo) & mac_prefix_mask(rule.dst_len)) return false;
    uint16_t ethertype = key.ethertype;
    if (ethertype < rule.sport_low || ethertype > rule.sport_high) return false;
    // The built key's destination port, protocol, TCP flags and fragment bits are 0
    if (rule.dport_low > 0 || (!rule.proto_any && rule.proto != 0)) return false;
    if ((rule.tcp_flags & rule.tcp_flags_mask) || (rule.frag & rule.frag_mask & 3)) return false;
    if ((key.pcp ^ rule.dscp) & rule.dscp_mask & 7) return false;
    if (!rule.vlan_any && (key.vlan & 0xFFF) != (rule.vlan & 0xFFF)) return false;
    if ((key.in_port ^ rule.in_port) & rule.in_port_mask & 0x3F) return false;
    unsigned frame_len = key.frame_len & 0x3FFF;
    return frame_len >= rule.frame_len_low && frame_len <= rule.frame_len_high;
  }

  if (rule.profile == kIpv4) {
    uint64_t src_mask = top_bits(32, std::min(rule.src_len, 32u));
    uint64_t dst_mask = top_bits(32, std::min(rule.dst_len, 32u));
    if ((key.src.lo ^ rule.src.lo) & src_mask) return false;
    if ((key.dst.lo ^ rule.dst.lo) & dst_mask) return false;
  } else {
    if (!((key.src ^ rule.src) & Word128::top_mask(128, rule.src_len)).zero()) return false;
    if (!((key.dst ^ rule.dst) & Word128::top_mask(128, rule.dst_len)).zero()) return false;
  }

  if (key.sport < rule.sport_low || key.sport > rule.sport_high) return false;
  if (key.dport < rule.dport_low || key.dport > rule.dport_high) return false;
  if (!rule.proto_any && key.proto != rule.proto) return false;
  if ((key.dscp ^ rule.dscp) & rule.dscp_mask & 0x3F) return false;
  if ((key.tcp_flags ^ rule.tcp_flags) & rule.tcp_flags_mask) return false;
  if (!rule.vlan_any && (key.vlan & 0xFFF) != (rule.vlan & 0xFFF)) return false;
  if ((key.in_port ^ rule.in_port) & rule.in_port_mask & 0x3F) return false;
  if ((key.frag ^ rule.frag) & rule.frag_mask & 0x3) return false;
  unsigned frame_len = key.frame_len & 0x3FFF;
  return frame_len >= rule.frame_len_low && frame_len <= rule.frame_len_high;
}

std::string to_string(const Rule& rule) {
  std::ostringstream out;
  out << "rule " << rule.number << " action " << rule.action << " " << profile_name(rule.profile) << " "
      << hex128(rule.src) << "/" << rule.src_len << " -> " << hex128(rule.dst) << "/" << rule.dst_len
      << " sport " << rule.sport_low << "-" << rule.sport_high << " dport " << rule.dport_low << "-"
      << rule.dport_high << " proto " << (rule.proto_any ? std::string("any") : std::to_string(rule.proto))
      << " len " << rule.frame_len_low << "-" << rule.frame_len_high;
  if (rule.udf_valid) {
    char text[40];
    std::snprintf(text, sizeof text, " udf %08x/%08x", rule.udf_value, rule.udf_mask);
    out << text;
  }
  return out.str();
}

Result linear_search(const std::vector<Rule>& rules, const Key& key, const ActionSet& actions,
                     const UdfConfig& udf) {
  const Rule* best = nullptr;
  for (const Rule& rule : rules)
    if ((!best || rule.number < best->number) && rule_matches(rule, key, udf)) best = &rule;

  if (key.profile == kReserved) {
    Result result = result_from_action(actions.fail_safe[kIpv4]);
    result.error = true;
    return result;
  }
  if (!best) return result_from_action(actions.default_action[key.profile & 3]);
  Result result = result_from_action(actions.table[best->action % kNumActions]);
  result.hit = true;
  result.rule = best->number;
  return result;
}

// Range expansion

std::vector<Prefix16> expand_range(uint16_t low, uint16_t high) {
  std::vector<Prefix16> prefixes;
  if (low > high) return prefixes;
  uint32_t start = low;
  uint32_t end = uint32_t{high} + 1;
  while (start < end) {
    unsigned size_log = 0;
    while (size_log < 16) {
      uint32_t size = 1u << (size_log + 1);
      if (start % size != 0 || start + size > end) break;
      ++size_log;
    }
    prefixes.push_back({static_cast<uint16_t>(start), 16 - size_log});
    start += 1u << size_log;
  }
  return prefixes;
}

// Names

const char* opcode_name(unsigned opcode) {
  static const char* const kNames[] = {
      "NOP",           "INSERT",          "DELETE",         "MODIFY_ACTION",  "READ_CLEAR_CNT", "READ_CNT",
      "READ_POLICER",  "WRITE_POLICER",   "SETUP_PARTITION", "WRITE_ACTION",  "WRITE_DEFAULT",  "WRITE_DSCP_COLOR",
      "RAW_SLOT_READ", "RAW_SLOT_WRITE",  "RAW_TCAM_READ",  "RAW_TCAM_WRITE", "RAW_RANGE_READ", "RAW_RANGE_WRITE",
      "RAW_DIR_READ",  "RAW_DIR_WRITE",   "RAW_CNT_WRITE",  "READ_ACTION",
      "RAW_LINK_READ", "RAW_LINK_WRITE", "RAW_CNT_READ",  "SETUP_UDF"};
  return opcode < sizeof kNames / sizeof kNames[0] ? kNames[opcode] : "UNKNOWN";
}

const char* status_name(unsigned status) {
  static const char* const kNames[] = {"DONE",           "RULE_EXISTS", "RULE_NOT_FOUND", "TABLE_FULL",
                                       "NO_RANGE",       "PART_NOT_EMPTY", "BAD_ARG",     "ECC"};
  return status < 8 ? kNames[status] : "UNKNOWN";
}

std::string to_string(const Completion& completion) {
  char text[160];
  std::snprintf(text, sizeof text, "%s tag=%u %s flags=%u%u%u%u data=%08x_%08x_%08x_%08x",
                opcode_name(completion.opcode), completion.tag, status_name(completion.status),
                completion.sat_packets, completion.sat_bytes, completion.uncorrectable, completion.corrected,
                completion.data[3], completion.data[2], completion.data[1], completion.data[0]);
  return text;
}

// Command builders

namespace {

Command make(unsigned opcode, unsigned tag) {
  Command command;
  command.opcode = opcode;
  command.tag = tag & 0xFF;
  return command;
}

void put_word128(Command& command, unsigned first_arg, const Word128& value) {
  for (unsigned i = 0; i < 4; ++i) command.args[first_arg + i] = value.word32(i);
}

}  // namespace

Command cmd_nop(unsigned tag) { return make(kOpNop, tag); }

Command cmd_insert(const Rule& rule, unsigned tag) {
  Command command = make(kOpInsert, tag);
  command.args[0] = (rule.number & 0x1FFF) | (rule.action & 0x7FF) << 16 | (rule.profile & 1) << 31 |
                    ((rule.profile >> 1) & 1) << 30;
  put_word128(command, 1, rule.src);
  put_word128(command, 5, rule.dst);
  command.args[9] = (rule.src_len & 0xFF) | (rule.dst_len & 0xFF) << 8 | uint32_t{rule.proto} << 16 |
                    uint32_t{rule.proto_any} << 24;
  command.args[10] = rule.sport_low | uint32_t{rule.sport_high} << 16;
  command.args[11] = rule.dport_low | uint32_t{rule.dport_high} << 16;
  command.args[12] = (rule.dscp & 0x3Fu) | (rule.dscp_mask & 0x3Fu) << 8 | uint32_t{rule.tcp_flags} << 16 |
                     uint32_t{rule.tcp_flags_mask} << 24;
  command.args[13] = (rule.vlan & 0xFFFu) | uint32_t{rule.vlan_any} << 12 | (rule.frag & 3u) << 14 |
                     (rule.in_port & 0x3Fu) << 16 | (rule.in_port_mask & 0x3Fu) << 22 |
                     (rule.frag_mask & 3u) << 28;
  command.args[14] = (rule.frame_len_low & 0x3FFFu) | (rule.frame_len_high & 0x3FFFu) << 16;
  if (rule.udf_valid) {
    command.args[0] |= 1u << 29;
    command.args[15] = rule.udf_value;
    command.args[16] = rule.udf_mask;
  }
  return command;
}

Command cmd_delete(unsigned rule, unsigned tag) {
  Command command = make(kOpDelete, tag);
  command.args[0] = rule & 0x1FFF;
  return command;
}

Command cmd_modify_action(unsigned rule, unsigned action, unsigned tag) {
  Command command = make(kOpModifyAction, tag);
  command.args[0] = (rule & 0x1FFF) | (action & 0x7FF) << 16;
  return command;
}

Command cmd_read_counter(unsigned rule, bool clear, unsigned tag) {
  Command command = make(clear ? kOpReadClearCnt : kOpReadCnt, tag);
  command.args[0] = rule & 0x1FFF;
  return command;
}

Command cmd_read_policer(unsigned policer, unsigned tag) {
  Command command = make(kOpReadPolicer, tag);
  command.args[0] = policer & 0x3FF;
  return command;
}

Command cmd_write_policer(unsigned policer, bool color_aware, uint32_t cir, uint32_t pir, uint32_t cbs,
                          uint32_t pbs, unsigned tag) {
  Command command = make(kOpWritePolicer, tag);
  command.args[0] = (policer & 0x3FF) | uint32_t{color_aware} << 16;
  command.args[1] = cir;
  command.args[2] = pir;
  command.args[3] = cbs & 0xFFFFFF;
  command.args[4] = pbs & 0xFFFFFF;
  return command;
}

Command cmd_setup_partition(unsigned partition, const PartCfg& cfg, unsigned tag) {
  Command command = make(kOpSetupPartition, tag);
  command.args[0] = (partition & 3) | uint32_t{cfg.enable} << 8 | (cfg.profile & 3) << 9;
  for (unsigned k = 0; k < 8; ++k)
    command.args[1 + k] = (cfg.pos[2 * k] & 0x1FFu) | (cfg.pos[2 * k + 1] & 0x1FFu) << 16;
  return command;
}

Command cmd_write_action(unsigned index, const Action& action, bool raw, unsigned check, unsigned tag) {
  Command command = make(kOpWriteAction, tag);
  command.args[0] = (index & 0x7FF) | uint32_t{raw} << 16;
  command.args[1] = action.pack();
  command.args[2] = raw ? check & 0x7F : 0;
  return command;
}

Command cmd_write_default(unsigned profile, bool fail_safe, const Action& action, unsigned tag) {
  Command command = make(kOpWriteDefault, tag);
  command.args[0] = (profile & 1) | uint32_t{fail_safe} << 1 | (profile & 2) << 1;
  command.args[1] = action.pack();
  return command;
}

Command cmd_write_dscp_color(unsigned dscp, unsigned color, unsigned tag) {
  Command command = make(kOpWriteDscpColor, tag);
  command.args[0] = (dscp & 0x3F) | (color & 3) << 8;
  return command;
}

Command cmd_write_pcp_color(unsigned pcp, unsigned color, unsigned tag) {
  Command command = make(kOpWriteDscpColor, tag);
  command.args[0] = (pcp & 7) | (color & 3) << 8 | 1u << 16;
  return command;
}

Command cmd_raw_slot_read(unsigned address, unsigned word, unsigned tag) {
  Command command = make(kOpRawSlotRead, tag);
  command.args[0] = (address & 0x1FFF) | (word & 3) << 16;
  return command;
}

Command cmd_raw_slot_write(unsigned address, unsigned word, const Word128& data, bool raw, unsigned tag) {
  Command command = make(kOpRawSlotWrite, tag);
  command.args[0] = (address & 0x1FFF) | (word & 3) << 16 | uint32_t{raw} << 24;
  put_word128(command, 1, data);
  return command;
}

Command cmd_raw_tcam_read(unsigned entry, unsigned word, unsigned tag) {
  Command command = make(kOpRawTcamRead, tag);
  command.args[0] = (entry & 0x7F) | (word & 7) << 16;
  return command;
}

Command cmd_raw_tcam_write(unsigned entry, unsigned word, const Word128& data, unsigned tag) {
  Command command = make(kOpRawTcamWrite, tag);
  command.args[0] = (entry & 0x7F) | (word & 7) << 16;
  put_word128(command, 1, data);
  return command;
}

Command cmd_raw_range_read(unsigned checker, unsigned tag) {
  Command command = make(kOpRawRangeRead, tag);
  command.args[0] = checker & 0xF;
  return command;
}

Command cmd_raw_range_write(unsigned checker, const RangeCfg& cfg, unsigned tag) {
  Command command = make(kOpRawRangeWrite, tag);
  command.args[0] = checker & 0xF;
  command.args[1] = (cfg.field & 3) | (cfg.ref_count & 0x3FFF) << 16;
  command.args[2] = cfg.low | uint32_t{cfg.high} << 16;
  return command;
}

Command cmd_raw_dir_read(unsigned rule, unsigned tag) {
  Command command = make(kOpRawDirRead, tag);
  command.args[0] = rule & 0x1FFF;
  return command;
}

Command cmd_raw_dir_write(unsigned rule, uint64_t entry, bool raw, unsigned check, unsigned tag) {
  Command command = make(kOpRawDirWrite, tag);
  command.args[0] = (rule & 0x1FFF) | uint32_t{raw} << 24;
  command.args[1] = static_cast<uint32_t>(entry);
  command.args[2] = static_cast<uint32_t>(entry >> 32) & 0x7F;
  command.args[3] = raw ? check & 0x7F : 0;
  return command;
}

Command cmd_raw_cnt_write(unsigned rule, uint64_t packets, uint64_t bytes, bool sat_packets, bool sat_bytes,
                          bool error, unsigned tag) {
  Command command = make(kOpRawCntWrite, tag);
  command.args[0] = (rule & 0x1FFF) | uint32_t{sat_packets} << 17 | uint32_t{sat_bytes} << 18 |
                    uint32_t{error} << 19;
  command.args[1] = static_cast<uint32_t>(packets);
  command.args[2] = static_cast<uint32_t>(packets >> 32);
  command.args[3] = static_cast<uint32_t>(bytes);
  command.args[4] = static_cast<uint32_t>(bytes >> 32);
  return command;
}

Command cmd_raw_cnt_write_raw(unsigned rule, const CounterWords& stored, unsigned tag) {
  Command command = cmd_raw_cnt_write(rule, stored.packets, stored.bytes, stored.sat_packets, stored.sat_bytes,
                                      stored.error, tag);
  command.args[0] |= 1u << 16;
  command.args[5] = (stored.packet_check & 0xFF) | (stored.byte_check & 0xFF) << 8;
  return command;
}

Command cmd_raw_cnt_read(unsigned rule, bool byte_word, unsigned tag) {
  Command command = make(kOpRawCntRead, tag);
  command.args[0] = (rule & 0x1FFF) | uint32_t{byte_word} << 16;
  return command;
}

Command cmd_read_action(unsigned index, unsigned tag) {
  Command command = make(kOpReadAction, tag);
  command.args[0] = index & 0x7FF;
  return command;
}

Command cmd_raw_link_read(unsigned address, bool tcam, unsigned tag) {
  Command command = make(kOpRawLinkRead, tag);
  command.args[0] = (address & (tcam ? 0x7F : 0x1FFF)) | uint32_t{tcam} << 15;
  return command;
}

Command cmd_raw_link_write(unsigned address, bool tcam, uint32_t link, bool raw, unsigned check, unsigned tag) {
  Command command = make(kOpRawLinkWrite, tag);
  command.args[0] = (address & (tcam ? 0x7F : 0x1FFF)) | uint32_t{tcam} << 15 | uint32_t{raw} << 24;
  command.args[1] = link & 0x0FFFFFFF;
  command.args[2] = raw ? check & 0x7F : 0;
  return command;
}

Command cmd_setup_udf(unsigned profile, unsigned chunk, const UdfChunkCfg& cfg, unsigned tag) {
  Command command = make(kOpSetupUdf, tag);
  command.args[0] = (profile & 3) | (chunk & 1) << 4 | uint32_t{cfg.enable} << 8 | (cfg.anchor & 1) << 9 |
                    (cfg.offset & 0x3F) << 16;
  return command;
}

bool uses_udf_args(const Command& command) { return command.opcode == kOpInsert && ((command.args[0] >> 29) & 1); }

}  // namespace fa
