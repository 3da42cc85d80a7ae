// Seeded rule-set and key generator

#include "fa_rulegen.h"

#include <algorithm>
#include <numeric>

namespace fa {

namespace {

// Draw from the engine's raw output only, because the standard distributions and shuffle
// differ between libraries and a seed must give the same set everywhere
double unit(std::mt19937_64& rng) { return static_cast<double>(rng() >> 11) * (1.0 / 9007199254740992.0); }

struct PortRange {
  uint16_t low;
  uint16_t high;
};

const uint16_t kServicePorts[] = {80,  443, 22,  25,   53,   110,  143,  3389, 8080,
                                  123, 161, 389, 445, 1433, 3306, 5060, 8443, 179};

// Common port ranges, the two corner cases first
const PortRange kPortRanges[] = {{0, 65535},     {1, 65534},     {1024, 65535}, {0, 1023},   {49152, 65535},
                                 {6000, 6063},   {33434, 33534}, {5060, 5061},  {8000, 8999}, {20, 21}};

const PortRange kFrameLenRanges[] = {{64, 1518}, {0, 127}, {1519, 16383}};

// EtherType values and ranges: IPv4, ARP, IPv6, VLAN, MPLS, LLDP, EAPOL, PTP, FCoE, and the 802.3
// length field, Ethernet II, MPLS and the slow protocols up to the Ethernet II types
const uint16_t kEthertypes[] = {0x0800, 0x0806, 0x86DD, 0x8100, 0x8847, 0x88CC, 0x888E, 0x88F7, 0x8906};
const PortRange kEthertypeRanges[] = {{0x0000, 0x05DC}, {0x0600, 0xFFFF}, {0x8847, 0x8848}, {0x0000, 0x05FF},
                                      {0x8808, 0x8809}};

// Multicast and broadcast destinations: all-hosts broadcast, IPv4 multicast and IPv6 multicast
const uint64_t kBroadcast = 0xFFFFFFFFFFFFull;
const uint64_t kIpv4MulticastOui = 0x01005E000000ull;
const uint64_t kIpv6MulticastPrefix = 0x333300000000ull;

class Builder {
 public:
  Builder(const GenOptions& options) : options_(options), rng_(options.seed) {
    for (unsigned i = 0; i < 48; ++i) sites_v4_.push_back(static_cast<uint32_t>(bits(16)) << 16);
    for (unsigned i = 0; i < 24; ++i) sites_v6_.push_back({0, 0x20010000'00000000ull | bits(32) << 16});
    for (unsigned i = 0; i < 256; ++i) hosts_v4_.push_back(site_v4() | static_cast<uint32_t>(bits(16)));
  }

  RuleSet build();

 private:
  // Draw the MAC pools after the IP ones, so that the IP sets keep their streams. The OUIs are
  // unicast and globally administered.
  void mac_pools() {
    for (unsigned i = 0; i < 32; ++i) ouis_.push_back((bits(24) & 0xFCFFFF) << 24);
    for (unsigned i = 0; i < 512; ++i) hosts_mac_.push_back(ouis_[pick(32)] | bits(24));
    for (unsigned i = 0; i < 24; ++i) vlans_.push_back(static_cast<uint16_t>(1 + pick(4094)));
  }

  uint64_t bits(unsigned width) {
    uint64_t value = rng_();
    return width >= 64 ? value : value & ((uint64_t{1} << width) - 1);
  }
  bool chance(double p) { return unit(rng_) < p; }
  unsigned pick(unsigned count) { return static_cast<unsigned>(rng_() % count); }

  uint32_t site_v4() { return sites_v4_[pick(static_cast<unsigned>(sites_v4_.size()))]; }

  unsigned weighted_len(const std::vector<std::pair<unsigned, unsigned>>& table) {
    unsigned total = 0;
    for (const auto& entry : table) total += entry.second;
    unsigned draw = pick(total);
    for (const auto& entry : table) {
      if (draw < entry.second) return entry.first;
      draw -= entry.second;
    }
    return table.back().first;
  }

  void address_v4(Word128& address, unsigned& len, const std::vector<std::pair<unsigned, unsigned>>& lens) {
    len = weighted_len(lens);
    uint32_t value = len == 32 && chance(0.5) ? hosts_v4_[pick(static_cast<unsigned>(hosts_v4_.size()))]
                                               : site_v4() | static_cast<uint32_t>(bits(16));
    uint32_t mask = len == 0 ? 0 : ~uint32_t{0} << (32 - len);
    address = {value & mask, 0};
  }

  void address_v6(Word128& address, unsigned& len, const std::vector<std::pair<unsigned, unsigned>>& lens) {
    len = weighted_len(lens);
    Word128 value = sites_v6_[pick(static_cast<unsigned>(sites_v6_.size()))];
    value.hi |= bits(16);
    value.lo = bits(64);
    address = value & Word128::top_mask(128, len);
  }

  PortRange service_port() {
    uint16_t port = kServicePorts[pick(sizeof kServicePorts / sizeof kServicePorts[0])];
    return {port, port};
  }

  PortRange range_from_pool() { return kPortRanges[1 + pick(sizeof kPortRanges / sizeof kPortRanges[0] - 1)]; }

  void small_fields(Rule& rule, double share);
  Rule acl_rule(unsigned profile);
  Rule firewall_rule(unsigned profile);
  Rule chain_rule(unsigned profile);
  Rule mac_rule();
  void udf_pools();
  void udf_config(RuleSet& set) const;
  Rule udf_rule(unsigned draw);
  void udf_mask(Rule& rule, uint32_t value, uint32_t exact, const std::vector<uint32_t>& masks);
  void mac_address(Word128& address, unsigned& len, const std::vector<std::pair<unsigned, unsigned>>& lens,
                   bool destination);
  Action random_action();

  GenOptions options_;
  std::mt19937_64 rng_;
  std::vector<uint32_t> sites_v4_;
  std::vector<Word128> sites_v6_;
  std::vector<uint32_t> hosts_v4_;
  std::vector<uint64_t> ouis_;
  std::vector<uint64_t> hosts_mac_;
  std::vector<uint16_t> vlans_;
  std::vector<uint32_t> vnis_;
  std::vector<uint32_t> gre_keys_;
  std::vector<uint32_t> labels_;
};

// UDF chunks: the VXLAN VNI sits 12 bytes behind the UDP header, the GRE key 4 bytes behind a GRE
// header without checksum, and an MPLS label stack entry at the L3 start of a MAC key with the
// first bytes of the inner IPv4 header behind it
constexpr unsigned kVxlanVniOffset = 12;
constexpr unsigned kGreKeyOffset = 4;
constexpr unsigned kInnerHeaderOffset = 4;
constexpr uint16_t kVxlanPort = 4789;
constexpr uint8_t kProtoGre = 47;
constexpr uint16_t kEthertypeMpls = 0x8847;

Action Builder::random_action() {
  Action action;
  action.permit = chance(0.7);
  action.redirect_en = chance(0.1);
  action.redirect_port = pick(52);
  action.mirror_en = chance(0.1);
  action.mirror_session = pick(8);
  action.cpu_copy = chance(0.05);
  action.dscp_en = chance(0.15);
  action.dscp = pick(64);
  action.policer_en = chance(0.1);
  action.policer_idx = pick(kNumPolicers);
  return action;
}

void Builder::small_fields(Rule& rule, double share) {
  if (chance(share)) {
    rule.dscp = pick(64);
    rule.dscp_mask = chance(0.5) ? 0x3F : 0x38;
  }
  if (chance(share) && !rule.proto_any && rule.proto == 6) {
    rule.tcp_flags = 0x02;
    rule.tcp_flags_mask = chance(0.5) ? 0x12 : 0x02;
  }
  if (chance(share)) {
    rule.vlan_any = false;
    rule.vlan = 1 + pick(4094);
  }
  if (chance(share)) {
    rule.in_port = pick(52);
    rule.in_port_mask = 0x3F;
  }
  if (chance(share / 2)) {
    rule.frag = 1;
    rule.frag_mask = chance(0.5) ? 1 : 3;
  }
  if (chance(options_.frame_len_share)) {
    PortRange range = kFrameLenRanges[pick(sizeof kFrameLenRanges / sizeof kFrameLenRanges[0])];
    rule.frame_len_low = range.low;
    rule.frame_len_high = range.high;
  }
}

// Prefix pairs, service ports and a protocol
Rule Builder::acl_rule(unsigned profile) {
  Rule rule;
  rule.profile = profile;
  if (profile == kIpv4) {
    address_v4(rule.src, rule.src_len, {{32, 30}, {24, 40}, {16, 15}, {28, 10}, {0, 5}});
    address_v4(rule.dst, rule.dst_len, {{32, 25}, {24, 45}, {16, 15}, {20, 10}, {8, 5}});
  } else {
    address_v6(rule.src, rule.src_len, {{128, 25}, {64, 40}, {56, 15}, {48, 15}, {0, 5}});
    address_v6(rule.dst, rule.dst_len, {{128, 25}, {64, 45}, {56, 15}, {48, 15}});
  }

  unsigned proto_draw = pick(100);
  rule.proto_any = proto_draw >= 95;
  rule.proto = proto_draw < 60 ? 6 : proto_draw < 90 ? 17 : 1;
  if (rule.proto == 6 || rule.proto == 17) {
    PortRange dport = chance(0.65) ? service_port() : chance(0.6) ? range_from_pool() : kPortRanges[0];
    rule.dport_low = dport.low;
    rule.dport_high = dport.high;
    PortRange sport = chance(0.85) ? kPortRanges[0] : chance(0.7) ? PortRange{1024, 65535} : service_port();
    rule.sport_low = sport.low;
    rule.sport_high = sport.high;
  }
  small_fields(rule, 0.04);
  return rule;
}

// Wider matches and more port ranges
Rule Builder::firewall_rule(unsigned profile) {
  Rule rule;
  rule.profile = profile;
  if (profile == kIpv4) {
    address_v4(rule.src, rule.src_len, {{0, 35}, {8, 5}, {16, 20}, {24, 25}, {32, 15}});
    address_v4(rule.dst, rule.dst_len, {{0, 10}, {16, 20}, {24, 40}, {32, 30}});
  } else {
    address_v6(rule.src, rule.src_len, {{0, 35}, {48, 25}, {64, 25}, {128, 15}});
    address_v6(rule.dst, rule.dst_len, {{0, 10}, {48, 20}, {64, 40}, {128, 30}});
  }

  unsigned proto_draw = pick(100);
  rule.proto_any = proto_draw >= 80;
  rule.proto = proto_draw < 50 ? 6 : proto_draw < 75 ? 17 : 47;
  if (!rule.proto_any && (rule.proto == 6 || rule.proto == 17)) {
    PortRange dport = chance(0.45) ? service_port() : range_from_pool();
    rule.dport_low = dport.low;
    rule.dport_high = dport.high;
    PortRange sport = chance(0.7) ? kPortRanges[0] : range_from_pool();
    rule.sport_low = sport.low;
    rule.sport_high = sport.high;
  }
  small_fields(rule, 0.08);
  return rule;
}

// Host and subnet chains, mostly exact addresses
Rule Builder::chain_rule(unsigned profile) {
  Rule rule;
  rule.profile = profile;
  if (profile == kIpv4) {
    address_v4(rule.src, rule.src_len, {{32, 60}, {24, 30}, {16, 10}});
    address_v4(rule.dst, rule.dst_len, {{32, 50}, {24, 35}, {16, 10}, {0, 5}});
  } else {
    address_v6(rule.src, rule.src_len, {{128, 60}, {64, 30}, {48, 10}});
    address_v6(rule.dst, rule.dst_len, {{128, 50}, {64, 35}, {48, 10}, {0, 5}});
  }
  rule.proto_any = chance(0.5);
  rule.proto = chance(0.7) ? 6 : 17;
  if (!rule.proto_any && chance(0.3)) {
    PortRange dport = chance(0.8) ? service_port() : range_from_pool();
    rule.dport_low = dport.low;
    rule.dport_high = dport.high;
  }
  small_fields(rule, 0.02);
  return rule;
}

// Tunnel identifiers, drawn after the MAC pools
void Builder::udf_pools() {
  for (unsigned i = 0; i < 256; ++i) vnis_.push_back(static_cast<uint32_t>(bits(24)));
  for (unsigned i = 0; i < 128; ++i) gre_keys_.push_back(static_cast<uint32_t>(bits(32)));
  for (unsigned i = 0; i < 128; ++i) labels_.push_back(16 + static_cast<uint32_t>(bits(20) % ((1u << 20) - 16)));
}

void Builder::udf_config(RuleSet& set) const {
  set.udf[kIpv4][0] = {true, kAnchorL4, kVxlanVniOffset};
  set.udf[kIpv4][1] = {true, kAnchorL4, kVxlanVniOffset + 2};
  set.udf[kIpv6][0] = {true, kAnchorL4, kGreKeyOffset};
  set.udf[kIpv6][1] = {true, kAnchorL4, kGreKeyOffset + 2};
  set.udf[kMac][0] = {true, kAnchorL3, 0};
  set.udf[kMac][1] = {true, kAnchorL3, kInnerHeaderOffset};
}

// Take one of the masks, most often the exact one, and keep the value bits inside it
void Builder::udf_mask(Rule& rule, uint32_t value, uint32_t exact, const std::vector<uint32_t>& masks) {
  rule.udf_valid = true;
  rule.udf_mask = chance(0.6) ? exact : masks[pick(static_cast<unsigned>(masks.size()))];
  rule.udf_value = value & rule.udf_mask;
}

// A VXLAN rule between tunnel endpoints, a GRE rule on its key or an MPLS rule on its label
Rule Builder::udf_rule(unsigned draw) {
  Rule rule;
  if (draw < 50) {
    rule = acl_rule(kIpv4);
    rule.proto_any = false;
    rule.proto = 17;
    rule.sport_low = 0;
    rule.sport_high = 0xFFFF;
    rule.dport_low = rule.dport_high = kVxlanPort;
    uint32_t vni = vnis_[pick(static_cast<unsigned>(vnis_.size()))];

    // {chunk 1, chunk 0} is {VNI[7:0], reserved byte, VNI[23:8]}
    uint32_t value = (vni & 0xFF) << 24 | vni >> 8;
    udf_mask(rule, value, 0xFF00FFFF, {0xF000FFFF, 0x0000FFFF, 0x0000FF00, 0});
    return rule;
  }
  if (draw < 75) {
    rule = acl_rule(kIpv6);
    rule.proto_any = false;
    rule.proto = kProtoGre;
    rule.sport_low = rule.dport_low = 0;
    rule.sport_high = rule.dport_high = 0xFFFF;
    uint32_t key = gre_keys_[pick(static_cast<unsigned>(gre_keys_.size()))];
    uint32_t value = (key & 0xFFFF) << 16 | key >> 16;
    udf_mask(rule, value, 0xFFFFFFFF, {0xFF00FFFF, 0x0000FFFF, 0xFFFF0000});
    return rule;
  }
  rule = mac_rule();
  rule.sport_low = rule.sport_high = kEthertypeMpls;
  uint32_t label = labels_[pick(static_cast<unsigned>(labels_.size()))];

  // Chunk 0 holds label bits 19:4, chunk 1 the inner version, header length and TOS
  uint32_t inner = chance(0.7) ? 0x4500 : 0x4500 | (pick(64) << 2);
  uint32_t value = inner << 16 | label >> 4;
  udf_mask(rule, value, 0xF000FFFF, {0xFFFCFFFF, 0x0000FFFF, 0xF0000000, 0x0000FFF0});
  return rule;
}

// Exact hosts from a pool that shares OUIs, OUI prefixes (/24), a few multicast destinations
void Builder::mac_address(Word128& address, unsigned& len, const std::vector<std::pair<unsigned, unsigned>>& lens,
                          bool destination) {
  len = weighted_len(lens);
  uint64_t value = hosts_mac_[pick(static_cast<unsigned>(hosts_mac_.size()))];
  if (destination && chance(0.05)) {
    unsigned kind = pick(3);
    value = kind == 0 ? kBroadcast : kind == 1 ? kIpv4MulticastOui | bits(23) : kIpv6MulticastPrefix | bits(32);
    len = kind == 0 ? 48 : kind == 1 ? 25 : 16;
  }
  address = {value & mac_prefix_mask(len), 0};
}

// MAC addresses, an EtherType value or range, and now and then a VLAN, PCP or ingress port
Rule Builder::mac_rule() {
  Rule rule;
  rule.profile = kMac;
  mac_address(rule.src, rule.src_len, {{48, 35}, {24, 25}, {0, 40}}, false);
  mac_address(rule.dst, rule.dst_len, {{48, 45}, {24, 30}, {0, 25}}, true);

  unsigned type_draw = pick(100);
  if (type_draw < 55) {
    rule.sport_low = rule.sport_high = kEthertypes[pick(sizeof kEthertypes / sizeof kEthertypes[0])];
  } else if (type_draw < 70) {
    PortRange range = kEthertypeRanges[pick(sizeof kEthertypeRanges / sizeof kEthertypeRanges[0])];
    rule.sport_low = range.low;
    rule.sport_high = range.high;
  }
  if (chance(0.3)) {
    rule.vlan_any = false;
    rule.vlan = vlans_[pick(static_cast<unsigned>(vlans_.size()))];
  }
  if (chance(0.2)) {
    rule.dscp = pick(8);
    rule.dscp_mask = chance(0.7) ? 7 : 4;
    rule.dscp &= rule.dscp_mask;
  }
  if (chance(0.15)) {
    rule.in_port = pick(52);
    rule.in_port_mask = chance(0.8) ? 0x3F : 0x30;
    rule.in_port &= rule.in_port_mask;
  }
  if (chance(options_.frame_len_share)) {
    PortRange range = kFrameLenRanges[pick(sizeof kFrameLenRanges / sizeof kFrameLenRanges[0])];
    rule.frame_len_low = range.low;
    rule.frame_len_high = range.high;
  }
  return rule;
}

RuleSet Builder::build() {
  RuleSet set;
  unsigned count = std::min(options_.count, kNumRules);
  unsigned num_actions = std::max(1u, std::min(options_.num_actions, kNumActions));

  // Draw sorted distinct rule numbers
  std::vector<unsigned> numbers(kNumRules);
  std::iota(numbers.begin(), numbers.end(), 0u);
  for (unsigned i = kNumRules - 1; i > 0; --i) std::swap(numbers[i], numbers[rng_() % (i + 1)]);
  numbers.resize(count);
  std::sort(numbers.begin(), numbers.end());

  // Firewall lists end in a few deny-all rules
  bool udf_style = options_.style == RuleStyle::kUdf;
  bool mac_style = options_.style == RuleStyle::kMac || options_.style == RuleStyle::kMixed || udf_style;
  if (mac_style) mac_pools();
  if (udf_style) {
    udf_pools();
    udf_config(set);
  }
  unsigned tails = options_.style == RuleStyle::kFirewall ? std::min(count, 1 + count / 1000) : 0;
  for (unsigned i = 0; i < count; ++i) {
    Rule rule;
    if (udf_style) {
      double draw = unit(rng_);
      rule = draw < options_.udf_share ? udf_rule(pick(100)) : acl_rule(chance(options_.ipv6_share) ? kIpv6 : kIpv4);
      rule.number = numbers[i];
      rule.action = pick(num_actions);
      set.rules.push_back(rule);
      continue;
    }
    if (mac_style) {
      double draw = unit(rng_);
      bool mac = options_.style == RuleStyle::kMac || draw < options_.mac_share;
      bool ipv6 = !mac && draw < options_.mac_share + options_.ipv6_share;
      rule = mac ? mac_rule() : acl_rule(ipv6 ? kIpv6 : kIpv4);
      rule.number = numbers[i];
      rule.action = pick(num_actions);
      set.rules.push_back(rule);
      continue;
    }
    unsigned profile = chance(options_.ipv6_share) ? kIpv6 : kIpv4;
    if (i + tails >= count) {
      rule.profile = profile;
      rule.proto_any = chance(0.5);
      rule.proto = 6;
    } else if (options_.style == RuleStyle::kAcl) {
      rule = acl_rule(profile);
    } else if (options_.style == RuleStyle::kFirewall) {
      rule = firewall_rule(profile);
    } else {
      rule = chain_rule(profile);
    }
    rule.number = numbers[i];
    rule.action = pick(num_actions);
    set.rules.push_back(rule);
  }

  // Fill the action table and defaults
  for (unsigned i = 0; i < num_actions; ++i) set.actions.table[i] = random_action();
  for (unsigned profile = 0; profile < 2; ++profile) {
    set.actions.default_action[profile] = random_action();
    set.actions.fail_safe[profile] = Action();
    set.actions.fail_safe[profile].cpu_copy = true;
  }
  if (mac_style) {
    set.actions.default_action[kMac] = random_action();
    set.actions.fail_safe[kMac] = Action();
    set.actions.fail_safe[kMac].cpu_copy = true;
    set.actions.fail_safe[kMac].mirror_en = true;
  }
  return set;
}

}  // namespace

const char* style_name(RuleStyle style) {
  switch (style) {
    case RuleStyle::kAcl: return "acl";
    case RuleStyle::kFirewall: return "firewall";
    case RuleStyle::kIpChain: return "ipchain";
    case RuleStyle::kMac: return "mac";
    case RuleStyle::kMixed: return "mixed";
    case RuleStyle::kUdf: return "udf";
  }
  return "unknown";
}

RuleSet generate_rules(const GenOptions& options) { return Builder(options).build(); }

// Keys

uint64_t KeyGenerator::bits(unsigned width) {
  uint64_t value = rng_();
  return width >= 64 ? value : value & ((uint64_t{1} << width) - 1);
}

unsigned KeyGenerator::between(unsigned low, unsigned high) {
  return low + static_cast<unsigned>(rng_() % (uint64_t{high} - low + 1));
}

Key KeyGenerator::random(unsigned profile) {
  Key key;
  key.profile = profile & 3;
  if (key.profile >= kMac) {
    // Fill the IP fields too, which MAC and reserved keys must ignore
    key.src = {bits(48), 0};
    key.dst = {bits(48), 0};
    key.ethertype = rng_() % 2 ? kEthertypes[rng_() % (sizeof kEthertypes / sizeof kEthertypes[0])]
                               : static_cast<uint16_t>(bits(16));
    key.pcp = static_cast<uint8_t>(bits(3));
  } else if (key.profile == kIpv4) {
    key.src = {bits(32), 0};
    key.dst = {bits(32), 0};
  } else {
    key.src = {bits(64), bits(64)};
    key.dst = {bits(64), bits(64)};
  }
  key.sport = static_cast<uint16_t>(bits(16));
  key.dport = static_cast<uint16_t>(bits(16));
  static const uint8_t kProtocols[] = {6, 17, 1, 47, 50};
  key.proto = rng_() % 4 ? kProtocols[rng_() % 5] : static_cast<uint8_t>(bits(8));
  key.dscp = static_cast<uint8_t>(bits(6));
  key.tcp_flags = static_cast<uint8_t>(bits(8));
  key.vlan = static_cast<uint16_t>(bits(12));
  key.in_port = static_cast<uint8_t>(bits(6));
  key.frag = static_cast<uint8_t>(bits(2));
  key.frame_len = static_cast<uint16_t>(rng_() % 4 ? between(64, 1518) : bits(14));
  if (windows_) random_window(key);
  return key;
}

// An IPv4 header of 20 bytes or with options, an IPv6 header of 40 bytes, and no L4 header for a
// MAC key, a non-first fragment or now and then an unknown protocol. Short frames cut the window.
void KeyGenerator::random_window(Key& key) {
  for (uint8_t& byte : key.window) byte = static_cast<uint8_t>(bits(8));
  unsigned draw = static_cast<unsigned>(rng_() % 16);
  key.window_len = draw == 0 ? static_cast<unsigned>(rng_() % 64) : draw == 1 ? between(65, 127) : kWindowBytes;
  key.l4_valid = key.profile < kMac && rng_() % 8 != 0;
  key.l4_offset = key.profile == kIpv6 ? 40 : rng_() % 4 ? 20 : between(24, 60) & ~3u;
}

Key KeyGenerator::hit(const Rule& rule) {
  Key key = random(rule.profile);

  // Keep every bit the rule fixes, draw the rest
  if (rule.profile == kMac) {
    uint64_t src_mask = mac_prefix_mask(rule.src_len);
    uint64_t dst_mask = mac_prefix_mask(rule.dst_len);
    key.src.lo = (rule.src.lo & src_mask) | (key.src.lo & ~src_mask & kMacMask);
    key.dst.lo = (rule.dst.lo & dst_mask) | (key.dst.lo & ~dst_mask & kMacMask);
  } else if (rule.profile == kIpv4) {
    uint64_t src_mask = rule.src_len == 0 ? 0 : (0xFFFFFFFFull << (32 - std::min(rule.src_len, 32u))) & 0xFFFFFFFFu;
    uint64_t dst_mask = rule.dst_len == 0 ? 0 : (0xFFFFFFFFull << (32 - std::min(rule.dst_len, 32u))) & 0xFFFFFFFFu;
    key.src.lo = (rule.src.lo & src_mask) | (key.src.lo & ~src_mask & 0xFFFFFFFFu);
    key.dst.lo = (rule.dst.lo & dst_mask) | (key.dst.lo & ~dst_mask & 0xFFFFFFFFu);
  } else {
    Word128 src_mask = Word128::top_mask(128, rule.src_len);
    Word128 dst_mask = Word128::top_mask(128, rule.dst_len);
    key.src = (rule.src & src_mask) | (key.src & ~src_mask);
    key.dst = (rule.dst & dst_mask) | (key.dst & ~dst_mask);
  }

  // Favour range ends, where off-by-one faults live
  auto in_range = [this](unsigned low, unsigned high) {
    unsigned draw = static_cast<unsigned>(rng_() % 8);
    if (draw == 0) return low;
    if (draw == 1) return high;
    return between(low, high);
  };
  key.sport = static_cast<uint16_t>(in_range(rule.sport_low, rule.sport_high));
  key.dport = static_cast<uint16_t>(in_range(rule.dport_low, rule.dport_high));
  key.frame_len = static_cast<uint16_t>(in_range(rule.frame_len_low, std::min<unsigned>(rule.frame_len_high, 16383)));
  if (!rule.proto_any) key.proto = rule.proto;
  key.dscp = static_cast<uint8_t>(((rule.dscp & rule.dscp_mask) | (key.dscp & ~rule.dscp_mask)) & 0x3F);
  key.tcp_flags = static_cast<uint8_t>((rule.tcp_flags & rule.tcp_flags_mask) | (key.tcp_flags & ~rule.tcp_flags_mask));
  if (!rule.vlan_any) key.vlan = rule.vlan & 0xFFF;
  key.in_port = static_cast<uint8_t>(((rule.in_port & rule.in_port_mask) | (key.in_port & ~rule.in_port_mask)) & 0x3F);
  key.frag = static_cast<uint8_t>(((rule.frag & rule.frag_mask) | (key.frag & ~rule.frag_mask)) & 0x3);
  if (rule.profile == kMac) {
    key.ethertype = static_cast<uint16_t>(in_range(rule.sport_low, rule.sport_high));
    key.pcp = static_cast<uint8_t>(((rule.dscp & rule.dscp_mask) | (key.pcp & ~rule.dscp_mask)) & 7);
  }
  if (windows_) place_udf(key, rule, udf_);
  return key;
}

// Move one compared field just outside the rule
Key KeyGenerator::near(const Rule& rule) {
  Key key = hit(rule);
  std::vector<unsigned> fields;
  if (rule.src_len) fields.push_back(0);
  if (rule.dst_len) fields.push_back(1);
  if (rule.sport_low != 0 || rule.sport_high != 0xFFFF) fields.push_back(2);
  if (rule.dport_low != 0 || rule.dport_high != 0xFFFF) fields.push_back(3);
  if (!rule.proto_any) fields.push_back(4);
  if (rule.dscp_mask) fields.push_back(5);
  if (rule.tcp_flags_mask) fields.push_back(6);
  if (!rule.vlan_any) fields.push_back(7);
  if (rule.in_port_mask) fields.push_back(8);
  if (rule.frag_mask) fields.push_back(9);
  if (rule.frame_len_low != 0 || rule.frame_len_high < 16383) fields.push_back(10);
  if (windows_ && rule_udf_mask(rule) != 0) fields.push_back(11);
  if (fields.empty()) return key;

  unsigned width = rule.profile == kIpv4 ? 32 : rule.profile == kMac ? 48 : 128;
  auto flip_prefix = [&](Word128& address, unsigned len) {
    unsigned bit = width - 1 - static_cast<unsigned>(rng_() % std::min(len, width));
    address.set_bit(bit, !address.bit(bit));
  };
  auto flip_masked = [&](unsigned value, unsigned mask) {
    std::vector<unsigned> bits;
    for (unsigned i = 0; i < 16; ++i)
      if ((mask >> i) & 1) bits.push_back(i);
    return value ^ (1u << bits[rng_() % bits.size()]);
  };
  auto outside = [&](unsigned low, unsigned high, unsigned top) {
    bool below = low > 0 && (high >= top || rng_() % 2 == 0);
    return below ? low - 1 : high + 1;
  };

  switch (fields[rng_() % fields.size()]) {
    case 0: flip_prefix(key.src, rule.src_len); break;
    case 1: flip_prefix(key.dst, rule.dst_len); break;
    case 2:
      if (rule.profile == kMac)
        key.ethertype = static_cast<uint16_t>(outside(rule.sport_low, rule.sport_high, 0xFFFF));
      else
        key.sport = static_cast<uint16_t>(outside(rule.sport_low, rule.sport_high, 0xFFFF));
      break;
    case 3: key.dport = static_cast<uint16_t>(outside(rule.dport_low, rule.dport_high, 0xFFFF)); break;
    case 4: key.proto = static_cast<uint8_t>(rule.proto ^ (1u << (rng_() % 8))); break;
    case 5:
      if (rule.profile == kMac)
        key.pcp = static_cast<uint8_t>(flip_masked(key.pcp, rule.dscp_mask & 7));
      else
        key.dscp = static_cast<uint8_t>(flip_masked(key.dscp, rule.dscp_mask & 0x3F));
      break;
    case 6: key.tcp_flags = static_cast<uint8_t>(flip_masked(key.tcp_flags, rule.tcp_flags_mask)); break;
    case 7: key.vlan = static_cast<uint16_t>(rule.vlan ^ (1u << (rng_() % 12))); break;
    case 8: key.in_port = static_cast<uint8_t>(flip_masked(key.in_port, rule.in_port_mask & 0x3F)); break;
    case 9: key.frag = static_cast<uint8_t>(flip_masked(key.frag, rule.frag_mask & 0x3)); break;
    case 10:
      key.frame_len = static_cast<uint16_t>(outside(rule.frame_len_low, rule.frame_len_high, 16383));
      break;
    default: {
      // Flip one masked bit of a chunk, or cut the window one byte short of it
      unsigned profile = rule.profile & 3;
      uint32_t mask = rule_udf_mask(rule);
      unsigned chunk = (mask & 0xFFFF) && ((mask >> 16) == 0 || rng_() % 2) ? 0 : 1;
      unsigned pos = udf_position(key, udf_[profile][chunk]);
      if (rng_() % 4 == 0) {
        key.window_len = pos + 1;
        break;
      }
      unsigned bit = flip_masked(0, (mask >> (16 * chunk)) & 0xFFFF);
      unsigned index = __builtin_ctz(bit);
      key.window[pos + (index < 8 ? 1 : 0)] ^= static_cast<uint8_t>(1u << (index % 8));
      break;
    }
  }
  return key;
}

Key KeyGenerator::draw(const std::vector<Rule>& rules, double hit_share, double near_share) {
  double draw = unit(rng_);
  if (rules.empty() || draw >= hit_share + near_share) return random(static_cast<unsigned>(rng_() % profiles_));
  const Rule& rule = rules[rng_() % rules.size()];
  return draw < hit_share ? hit(rule) : near(rule);
}

}  // namespace fa
