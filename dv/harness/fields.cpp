// Port formats

#include "fields.h"

#include <cstdio>

namespace tb {

namespace {

void setAddr(WideBits& bits, unsigned lo, const fa::Word128& value) {
  bits.set(lo, 64, value.lo);
  bits.set(lo + 64, 64, value.hi);
}

}  // namespace

WideBits packKey(const fa::Key& key) {
  WideBits bits(fa::kKeyW);
  for (unsigned i = 0; i < fa::kWindowBytes; ++i) bits.set(379 + 8 * i, 8, key.window[i]);
  bits.set(372, 7, key.window_len);
  bits.set(366, 6, key.l4_offset);
  bits.set(365, 1, key.l4_valid);
  bits.set(363, 2, key.profile);
  bits.set(347, 16, key.ethertype);
  bits.set(344, 3, key.pcp);
  setAddr(bits, 216, key.src);
  setAddr(bits, 88, key.dst);
  bits.set(72, 16, key.sport);
  bits.set(56, 16, key.dport);
  bits.set(48, 8, key.proto);
  bits.set(42, 6, key.dscp);
  bits.set(34, 8, key.tcp_flags);
  bits.set(22, 12, key.vlan);
  bits.set(16, 6, key.in_port);
  bits.set(14, 2, key.frag);
  bits.set(0, 14, key.frame_len);
  return bits;
}

fa::Result unpackResult(uint64_t bits) {
  fa::Result result;
  result.permit = (bits >> 36) & 1;
  result.redirect_en = (bits >> 35) & 1;
  result.redirect_port = (bits >> 29) & 0x3f;
  result.mirror_en = (bits >> 28) & 1;
  result.mirror_session = (bits >> 25) & 7;
  result.cpu_copy = (bits >> 24) & 1;
  result.dscp_en = (bits >> 23) & 1;
  result.dscp = (bits >> 17) & 0x3f;
  result.color = (bits >> 15) & 3;
  result.hit = (bits >> 14) & 1;
  result.rule = (bits >> 1) & 0x1fff;
  result.error = bits & 1;
  return result;
}

std::string keyText(const fa::Key& key) {
  char buffer[320];
  if (key.profile == fa::kMac || key.profile == fa::kReserved) {
    std::snprintf(buffer, sizeof buffer, "%s %012llx>%012llx type=%04x pcp=%u vlan=%u in=%u len=%u",
                  key.profile == fa::kMac ? "mac" : "rsvd", (unsigned long long)(key.src.lo & fa::kMacMask),
                  (unsigned long long)(key.dst.lo & fa::kMacMask), key.ethertype, key.pcp, key.vlan, key.in_port,
                  key.frame_len);
  } else if (key.profile == fa::kIpv4) {
    std::snprintf(buffer, sizeof buffer,
                  "v4 %08x>%08x sp=%u dp=%u pr=%u dscp=%u tf=%02x vlan=%u in=%u frag=%u len=%u",
                  unsigned(key.src.lo & 0xffffffffu), unsigned(key.dst.lo & 0xffffffffu), key.sport,
                  key.dport, key.proto, key.dscp, key.tcp_flags, key.vlan, key.in_port, key.frag,
                  key.frame_len);
  } else {
    std::snprintf(buffer, sizeof buffer,
                  "v6 %016llx%016llx>%016llx%016llx sp=%u dp=%u pr=%u dscp=%u tf=%02x vlan=%u "
                  "in=%u frag=%u len=%u",
                  (unsigned long long)key.src.hi, (unsigned long long)key.src.lo,
                  (unsigned long long)key.dst.hi, (unsigned long long)key.dst.lo, key.sport,
                  key.dport, key.proto, key.dscp, key.tcp_flags, key.vlan, key.in_port, key.frag,
                  key.frame_len);
  }
  std::string text = buffer;

  // Append the window bytes that hold frame data
  std::snprintf(buffer, sizeof buffer, " win=%u l4=%s%u ", key.window_len, key.l4_valid ? "" : "!", key.l4_offset);
  text += buffer;
  for (unsigned i = 0; i < key.window_len && i < fa::kWindowBytes; ++i) {
    std::snprintf(buffer, sizeof buffer, "%02x", key.window[i]);
    text += buffer;
  }
  return text;
}

std::string resultText(const fa::Result& result) {
  char buffer[200];
  std::snprintf(buffer, sizeof buffer,
                "{%s hit=%u rule=%u err=%u redir=%u:%u mirror=%u:%u cpu=%u dscp=%u:%u color=%u}",
                result.permit ? "permit" : "deny", result.hit, result.rule, result.error,
                result.redirect_en, result.redirect_port, result.mirror_en, result.mirror_session,
                result.cpu_copy, result.dscp_en, result.dscp, result.color);
  return buffer;
}

}  // namespace tb
