// Update engine placement

#include <algorithm>
#include <stdexcept>

#include "fa_model.h"

namespace fa {

namespace {

constexpr unsigned kNoChecker = ~0u;
constexpr unsigned kFullLength = 16383;

// Gather positions of the common lane fields
constexpr unsigned kPosSport = 256;
constexpr unsigned kPosDport = 272;
constexpr unsigned kPosProto = 288;
constexpr unsigned kPosDscp = 296;
constexpr unsigned kPosTcpFlags = 302;
constexpr unsigned kPosVlan = 310;
constexpr unsigned kPosInPort = 322;
constexpr unsigned kPosFrag = 328;
constexpr unsigned kPosRangeHit = 330;
constexpr unsigned kPosUdf = 346;
constexpr unsigned kPosUdfPresent = 378;

uint32_t top_mask32(unsigned len) { return len == 0 ? 0 : len >= 32 ? 0xFFFFFFFFu : ~((1u << (32 - len)) - 1); }

uint32_t top_mask16(unsigned len) { return len == 0 ? 0 : len >= 16 ? 0xFFFFu : 0xFFFFu & ~((1u << (16 - len)) - 1); }

bool has_room(unsigned free_slots, bool pair) {
  if (!pair) return free_slots != 0;
  return (free_slots & 3) == 3 || (free_slots & 12) == 12;
}

unsigned load_of(unsigned free_slots) { return kSlotsPerBucket - __builtin_popcount(free_slots & 0xF); }

// Exact positions and their values over the gather space
struct Image {
  GatherBits exact;
  GatherBits value;

  void put(unsigned pos, unsigned width, uint64_t bits, uint64_t mask) {
    exact.put(pos, width, mask | exact.get(pos, width));
    value.put(pos, width, (bits & mask) | value.get(pos, width));
  }
};

Rule decode_insert(const Command& command) {
  const auto& args = command.args;
  Rule rule;
  rule.number = args[0] & 0x1FFF;
  rule.action = (args[0] >> 16) & 0x7FF;
  rule.profile = ((args[0] >> 31) & 1) | ((args[0] >> 30) & 1) << 1;
  rule.src = Word128::from_words32(&args[1]);
  rule.dst = Word128::from_words32(&args[5]);
  if (rule.profile == kIpv4) {
    rule.src = {rule.src.lo & 0xFFFFFFFFu, 0};
    rule.dst = {rule.dst.lo & 0xFFFFFFFFu, 0};
  } else if (rule.profile == kMac) {
    rule.src = {rule.src.lo & kMacMask, 0};
    rule.dst = {rule.dst.lo & kMacMask, 0};
  }
  rule.src_len = args[9] & 0xFF;
  rule.dst_len = (args[9] >> 8) & 0xFF;
  rule.proto = (args[9] >> 16) & 0xFF;
  rule.proto_any = (args[9] >> 24) & 1;
  rule.sport_low = args[10] & 0xFFFF;
  rule.sport_high = args[10] >> 16;
  rule.dport_low = args[11] & 0xFFFF;
  rule.dport_high = args[11] >> 16;
  rule.dscp = args[12] & 0x3F;
  rule.dscp_mask = (args[12] >> 8) & 0x3F;
  rule.tcp_flags = (args[12] >> 16) & 0xFF;
  rule.tcp_flags_mask = (args[12] >> 24) & 0xFF;
  rule.vlan = args[13] & 0xFFF;
  rule.vlan_any = (args[13] >> 12) & 1;
  rule.frag = (args[13] >> 14) & 3;
  rule.in_port = (args[13] >> 16) & 0x3F;
  rule.in_port_mask = (args[13] >> 22) & 0x3F;
  rule.frag_mask = (args[13] >> 28) & 3;
  rule.frame_len_low = args[14] & 0x3FFF;
  rule.frame_len_high = (args[14] >> 16) & 0x3FFF;
  rule.udf_valid = (args[0] >> 29) & 1;
  if (rule.udf_valid) {
    rule.udf_value = args[15];
    rule.udf_mask = args[16];
  }

  // Keep a MAC rule's PCP and mask, and drop the values whose masks must be 0
  if (rule.profile == kMac) {
    rule.dscp &= 7;
    rule.dscp_mask &= 7;
    rule.proto = 0;
    rule.tcp_flags = 0;
    rule.frag = 0;
  }
  return rule;
}

bool bad_insert(const Rule& rule) {
  if (rule.profile == kReserved) return true;
  if (rule.udf_valid && (rule.udf_value & ~rule.udf_mask)) return true;
  unsigned max_len = rule.profile == kIpv4 ? 32 : rule.profile == kMac ? kMacPrefixMax : 128;
  if (rule.src_len > max_len || rule.dst_len > max_len || rule.sport_low > rule.sport_high ||
      rule.dport_low > rule.dport_high || rule.frame_len_low > rule.frame_len_high)
    return true;
  if (rule.profile != kMac) return false;
  return !rule.proto_any || rule.dport_low != 0 || rule.dport_high != 0xFFFF || rule.tcp_flags_mask != 0 ||
         rule.frag_mask != 0;
}

unsigned range_ref(unsigned checker) { return checker == kNoChecker ? 0 : 0x10 | checker; }

}  // namespace

const char* where_name(InsertWhere where) {
  switch (where) {
    case InsertWhere::kPartition: return "partition";
    case InsertWhere::kTcam: return "TCAM";
    default: return "none";
  }
}

const char* cause_name(InsertCause cause) {
  switch (cause) {
    case InsertCause::kNoPartition: return "no partition eligible";
    case InsertCause::kBucketsFull: return "bucket pair full after the search";
    case InsertCause::kTcamFull: return "TCAM full";
    case InsertCause::kNoRange: return "no range checker";
    case InsertCause::kEcc: return "ecc";
    default: return "none";
  }
}

// Insert state

struct Model::InsertJob {
  struct Combination {
    Image image;
    Slot first;
    Slot second;
  };

  Rule rule;
  unsigned sport_checker = kNoChecker;
  unsigned dport_checker = kNoChecker;
  unsigned len_checker = kNoChecker;
  std::vector<Prefix16> sport;
  std::vector<Prefix16> dport;
  std::vector<Combination> combinations;
  std::array<unsigned, kNumPartitions> occupancy{};
  InsertTrace* trace = nullptr;

  bool pair() const { return rule.profile == kIpv6; }

  unsigned range_req() const {
    unsigned bits = 0;
    for (unsigned checker : {sport_checker, dport_checker, len_checker})
      if (checker != kNoChecker) bits |= 1u << checker;
    return bits;
  }
};

struct Model::Resident {
  unsigned bank = 0;
  unsigned bucket = 0;
  unsigned slot = 0;
  bool pair = false;
  unsigned rule = 0;
  unsigned alt = 0;
  unsigned kind = kKindIpv4;

  unsigned slots() const { return (pair ? 3u : 1u) << slot; }
  unsigned address() const { return slot_address(bank, bucket, slot); }
};

// Range checkers

bool Model::take_checker(unsigned field, uint16_t low, uint16_t high, unsigned* index) {
  for (unsigned i = 0; i < kNumRanges; ++i) {
    RangeCfg& cfg = ranges_[i];
    if (cfg.ref_count > 0 && cfg.ref_count < 0x3FFF && cfg.field == field && cfg.low == low && cfg.high == high) {
      ++cfg.ref_count;
      *index = i;
      return true;
    }
  }
  for (unsigned i = 0; i < kNumRanges; ++i) {
    if (ranges_[i].ref_count == 0) {
      ranges_[i] = {field, low, high, 1};
      *index = i;
      return true;
    }
  }
  return false;
}

void Model::release_checker(unsigned index) {
  RangeCfg& cfg = ranges_[index & 0xF];
  if (cfg.ref_count > 0) --cfg.ref_count;
  if (cfg.ref_count == 0) cfg = RangeCfg();
}

// Combinations, images and slot images

void Model::build_combinations(InsertJob& job) const {
  const Rule& rule = job.rule;
  job.sport = job.sport_checker != kNoChecker ? std::vector<Prefix16>{{0, 0}}
                                              : expand_range(rule.sport_low, rule.sport_high);
  job.dport = job.dport_checker != kNoChecker ? std::vector<Prefix16>{{0, 0}}
                                              : expand_range(rule.dport_low, rule.dport_high);
  unsigned range_req = job.range_req();

  // Build the parts every combination shares
  Image base;
  if (rule.profile == kMac) {
    Word128 lane = mac_lane(rule.src.lo, rule.dst.lo);
    Word128 mask = mac_lane(mac_prefix_mask(rule.src_len), mac_prefix_mask(rule.dst_len));
    mask = mask | Word128{0, 0xFFFFFFFF00000000ull};
    base.put(0, 64, lane.lo, mask.lo);
    base.put(64, 64, lane.hi, mask.hi);
    for (unsigned pos = 128; pos < 256; pos += 64) base.put(pos, 64, 0, ~uint64_t{0});
  } else if (rule.profile == kIpv4) {
    uint64_t lane = uint64_t(rule.src.lo & 0xFFFFFFFFu) << 32 | (rule.dst.lo & 0xFFFFFFFFu);
    uint64_t mask = uint64_t{top_mask32(rule.src_len)} << 32 | top_mask32(rule.dst_len);
    base.put(0, 64, lane, mask);
    base.put(64, 64, 0, ~uint64_t{0});
    for (unsigned pos = 128; pos < 256; pos += 64) base.put(pos, 64, 0, ~uint64_t{0});
  } else {
    Word128 src_mask = Word128::top_mask(128, rule.src_len);
    Word128 dst_mask = Word128::top_mask(128, rule.dst_len);
    base.put(0, 64, rule.src.lo, src_mask.lo);
    base.put(64, 64, rule.src.hi, src_mask.hi);
    base.put(128, 64, rule.dst.lo, dst_mask.lo);
    base.put(192, 64, rule.dst.hi, dst_mask.hi);
  }
  base.put(kPosProto, 8, rule.proto, rule.proto_any ? 0 : 0xFF);
  base.put(kPosDscp, 6, rule.dscp, rule.dscp_mask & 0x3F);
  base.put(kPosTcpFlags, 8, rule.tcp_flags, rule.tcp_flags_mask);
  base.put(kPosVlan, 12, rule.vlan, rule.vlan_any ? 0 : 0xFFF);
  base.put(kPosInPort, 6, rule.in_port, rule.in_port_mask & 0x3F);
  base.put(kPosFrag, 2, rule.frag, rule.frag_mask & 3);
  base.put(kPosRangeHit, 16, range_req, range_req);

  // Make the UDF bits exact where masked, and each masked chunk's present bit exact 1
  uint32_t udf_value = rule_udf_value(rule);
  uint32_t udf_mask = rule_udf_mask(rule);
  base.put(kPosUdf, 32, udf_value, udf_mask);
  for (unsigned c = 0; c < kUdfChunks; ++c)
    if ((udf_mask >> (16 * c)) & 0xFFFF) base.put(kPosUdfPresent + c, 1, 1, 1);

  // Fill the slot fields every combination shares
  Slot zero = Slot::unpack(SlotBits());
  Slot first = zero;
  first.state = kPending;
  first.rule = rule.number;
  first.action = rule.action;
  first.range_req = range_req;
  first.proto_any = rule.proto_any;
  first.proto = rule.proto_any ? 0 : rule.proto;
  Slot second = first;
  if (rule.profile == kMac) {
    first.kind = kKindMac;
    first.addr = mac_lane(rule.src.lo & mac_prefix_mask(rule.src_len), rule.dst.lo & mac_prefix_mask(rule.dst_len));
    first.addr_len_a = rule.src_len;
    first.addr_len_b = rule.dst_len;
  } else if (rule.profile == kIpv4) {
    first.kind = kKindIpv4;
    first.addr.lo = uint64_t(rule.src.lo & top_mask32(rule.src_len)) << 32 | (rule.dst.lo & top_mask32(rule.dst_len));
    first.addr_len_a = rule.src_len;
    first.addr_len_b = rule.dst_len;
  } else {
    first.kind = kKindIpv6First;
    first.addr = rule.src & Word128::top_mask(128, rule.src_len);
    first.addr_len_a = rule.src_len;
    first.vlan_any = true;
    second.kind = kKindIpv6Second;
    second.range_req = 0;
    second.proto_any = true;
    second.proto = 0;
    second.addr = rule.dst & Word128::top_mask(128, rule.dst_len);
    second.addr_len_a = rule.dst_len;
  }
  Slot& rest = rule.profile == kIpv6 ? second : first;
  rest.vlan_any = rule.vlan_any;
  rest.vlan = rule.vlan_any ? 0 : rule.vlan & 0xFFF;
  rest.dscp_mask = rule.dscp_mask & 0x3F;
  rest.dscp = rule.dscp & rest.dscp_mask;
  rest.tcp_flags_mask = rule.tcp_flags_mask;
  rest.tcp_flags = rule.tcp_flags & rule.tcp_flags_mask;
  rest.in_port_mask = rule.in_port_mask & 0x3F;
  rest.in_port = rule.in_port & rest.in_port_mask;
  rest.frag_mask = rule.frag_mask & 3;
  rest.frag = rule.frag & rest.frag_mask;

  // Take source prefixes in the outer loop
  job.combinations.clear();
  for (const Prefix16& sport : job.sport) {
    for (const Prefix16& dport : job.dport) {
      InsertJob::Combination combination;
      combination.image = base;
      combination.image.put(kPosSport, 16, sport.value, top_mask16(sport.len));
      combination.image.put(kPosDport, 16, dport.value, top_mask16(dport.len));
      combination.first = first;
      combination.first.sport = sport.value & top_mask16(sport.len);
      combination.first.sport_len = sport.len;
      combination.first.dport = dport.value & top_mask16(dport.len);
      combination.first.dport_len = dport.len;
      combination.second = second;

      // Put the UDF into the bits that the kind leaves unused, by chunk for a pair
      set_slot_udf(combination.first, udf_value & udf_mask, udf_mask);
      if (rule.profile == kIpv6) set_slot_udf(combination.second, udf_value & udf_mask, udf_mask);
      job.combinations.push_back(combination);
    }
  }
}

// Bucket contents

unsigned Model::free_mask(unsigned bank, unsigned bucket) const {
  unsigned base = slot_address(bank, bucket, 0);
  unsigned mask = 0;
  for (unsigned s = 0; s < kSlotsPerBucket; ++s)
    if (slot_fields_[base + s].state == kEmpty && slot_status_[base + s] != kEccUncorrectable) mask |= 1u << s;
  return mask;
}

std::vector<Model::Resident> Model::residents(unsigned bank, unsigned bucket) const {
  std::vector<Resident> found;
  unsigned base = slot_address(bank, bucket, 0);
  auto movable = [&](unsigned s) {
    unsigned state = slot_fields_[base + s].state;
    return (state == kPending || state == kValid) && slot_status_[base + s] != kEccUncorrectable;
  };
  for (unsigned s = 0; s < kSlotsPerBucket; ++s) {
    const Slot& slot = slot_fields_[base + s];
    if (!movable(s)) continue;
    if (slot.kind == kKindIpv4 || slot.kind == kKindMac) {
      found.push_back({bank, bucket, s, false, slot.rule, slot.alt_bucket, slot.kind});
    } else if (slot.kind == kKindIpv6First && s % 2 == 0 && movable(s + 1) &&
               slot_fields_[base + s + 1].kind == kKindIpv6Second && slot_fields_[base + s + 1].rule == slot.rule) {
      found.push_back({bank, bucket, s, true, slot.rule, slot.alt_bucket, kKindIpv6First});
      ++s;
    }
  }
  return found;
}

void Model::put_copy(unsigned bank, unsigned bucket, unsigned free_slots, const SlotBits& first,
                     const SlotBits* second, unsigned* slot) {
  unsigned chosen = 0;
  if (second) {
    chosen = (free_slots & 3) == 3 ? 0 : 2;
  } else {
    while (!((free_slots >> chosen) & 1)) ++chosen;
  }
  unsigned address = slot_address(bank, bucket, chosen);
  write_slot(address, first);
  if (second) write_slot(address + 1, *second);
  *slot = chosen;
}

// Write a resident into its alternate bucket at the lowest free slot or pair. The old slots
// stay until the caller clears them.
void Model::move_resident(const Resident& resident, unsigned to_bucket, InsertJob& job) {
  unsigned to_bank = resident.bank ^ 1;
  unsigned from = resident.address();
  SlotBits first = slot_data_[from];
  first.put(300, 8, resident.bucket);
  SlotBits second;
  if (resident.pair) {
    second = slot_data_[from + 1];
    second.put(300, 8, resident.bucket);
  }
  unsigned slot = 0;
  put_copy(to_bank, to_bucket, free_mask(to_bank, to_bucket), first, resident.pair ? &second : nullptr, &slot);
  unsigned to = slot_address(to_bank, to_bucket, slot);
  follow_move(resident.rule, {false, from}, {false, to});
  job.trace->moves.push_back({resident.rule, from, to});
}

void Model::clear_copy(const CopyAddr& copy, bool pair) {
  if (copy.tcam) {
    unsigned entry = copy.addr & 0x7F;
    store_tcam(entry, TcamBits());
    if (pair) store_tcam(entry ^ 1, TcamBits());
  } else {
    unsigned address = copy.addr & 0x1FFF;
    write_slot(address, SlotBits());
    if (pair) write_slot(address ^ 1, SlotBits());
  }
}

// Placing a copy

bool Model::place_copy(InsertJob& job, unsigned partition, unsigned gathered, const Slot& first_fields,
                       const Slot& second_fields) {
  bool pair = job.pair();
  unsigned bank_a = 2 * partition;
  unsigned bank_b = bank_a + 1;
  unsigned bucket_a = hash_h0(gathered);
  unsigned bucket_b = hash_h1(gathered);
  unsigned free_a = free_mask(bank_a, bucket_a);
  unsigned free_b = free_mask(bank_b, bucket_b);

  auto write_new = [&](unsigned bank, unsigned bucket, unsigned free_slots, unsigned alt) {
    Slot first = first_fields;
    Slot second = second_fields;
    first.alt_bucket = alt;
    second.alt_bucket = alt;
    SlotBits first_bits = first.pack();
    SlotBits second_bits = second.pack();
    unsigned slot = 0;
    put_copy(bank, bucket, free_slots, first_bits, pair ? &second_bits : nullptr, &slot);
    unsigned address = slot_address(bank, bucket, slot);
    link_new_copy(job.rule.number, {false, address});

    // Apply an armed upset to this copy
    if (upset_armed_ && copies_written_++ == upset_copy_) {
      upset_armed_ = false;
      if (upset_cells_.empty()) {
        unsigned target = address + (upset_bit_ >= kSlotW && pair ? 1 : 0);
        SlotBits bits = banks_[target];
        flip_slot_bits(bits, upset_bit_ % kSlotW);
        store_slot(target, bits);
      }
      for (unsigned cell : upset_cells_) {
        unsigned target = address + (cell >= kSlotW && pair ? 1 : 0);
        SlotBits bits = banks_[target];
        bits.set_bit(cell % kSlotW, !bits.bit(cell % kSlotW));
        store_slot(target, bits);
      }
    }
  };

  // Take the emptier bucket with room
  bool room_a = has_room(free_a, pair);
  bool room_b = has_room(free_b, pair);
  if (room_a || room_b) {
    if (room_a && (!room_b || load_of(free_a) <= load_of(free_b)))
      write_new(bank_a, bucket_a, free_a, bucket_b);
    else
      write_new(bank_b, bucket_b, free_b, bucket_a);
    return true;
  }

  // Search for a relocation path, then carry it out and put the new copy where the first
  // resident was
  std::vector<Resident> path;
  if (!find_path(bank_a, bucket_a, bank_b, bucket_b, pair, path)) return false;
  if (!carry_out_path(path, job)) return false;
  const Resident& first = path.front();
  unsigned alt = first.bank == bank_a ? bucket_b : bucket_a;
  unsigned free_slots = free_mask(first.bank, first.bucket);
  if (!has_room(free_slots, pair)) return false;
  write_new(first.bank, first.bucket, free_slots, alt);
  return true;
}

// Relocation search

bool Model::find_path(unsigned bank_a, unsigned bucket_a, unsigned bank_b, unsigned bucket_b, bool pair,
                      std::vector<Resident>& path) const {
  std::vector<std::pair<unsigned, unsigned>> buckets = {{bank_a, bucket_a}, {bank_b, bucket_b}};
  std::vector<Resident> candidates;
  for (const auto& bucket : {buckets[0], buckets[1]}) {
    unsigned free_slots = free_mask(bucket.first, bucket.second);
    for (const Resident& resident : residents(bucket.first, bucket.second)) {
      bool onward = std::find(buckets.begin(), buckets.end(), std::make_pair(resident.bank ^ 1, resident.alt)) ==
                    buckets.end();
      if (onward && has_room(free_slots | resident.slots(), pair)) candidates.push_back(resident);
    }
  }
  path.clear();
  return search_level(1, candidates, buckets, path);
}

// Depth first with a look-ahead of one level. The path holds the residents descended through,
// and on success ends with the one whose alternate bucket has room.
bool Model::search_level(unsigned level, const std::vector<Resident>& candidates,
                         std::vector<std::pair<unsigned, unsigned>>& buckets, std::vector<Resident>& path) const {
  // Look at every alternate bucket of the level first
  for (const Resident& candidate : candidates) {
    if (has_room(free_mask(candidate.bank ^ 1, candidate.alt), candidate.pair)) {
      path.push_back(candidate);
      return true;
    }
  }
  if (level == kMaxMoves) return false;

  // Descend through each candidate in turn
  for (const Resident& candidate : candidates) {
    std::pair<unsigned, unsigned> entered = {candidate.bank ^ 1, candidate.alt};
    buckets.push_back(entered);
    path.push_back(candidate);
    unsigned free_slots = free_mask(entered.first, entered.second);
    std::vector<Resident> next;
    for (const Resident& resident : residents(entered.first, entered.second)) {
      bool onward = std::find(buckets.begin(), buckets.end(), std::make_pair(resident.bank ^ 1, resident.alt)) ==
                    buckets.end();
      if (onward && has_room(free_slots | resident.slots(), candidate.pair)) next.push_back(resident);
    }
    if (search_level(level + 1, next, buckets, path)) return true;
    path.pop_back();
    buckets.pop_back();
  }
  return false;
}

// Path execution

bool Model::resident_intact(const Resident& resident) const {
  unsigned base = resident.address();
  for (unsigned half = 0; half < (resident.pair ? 2u : 1u); ++half) {
    const Slot& slot = slot_fields_[base + half];
    unsigned kind = resident.pair ? (half ? kKindIpv6Second : kKindIpv6First) : resident.kind;
    bool live = slot.state == kPending || slot.state == kValid;
    if (!live || slot_status_[base + half] == kEccUncorrectable || slot.kind != kind || slot.rule != resident.rule) return false;
  }
  return true;
}

// Write the path from its far end, one bucket at a time, each with its own resident taken out
// and the next one put in. A failed check before a move ends the path there. The bucket that
// the last moved resident left is still written without it, so that every move made is whole.
bool Model::carry_out_path(const std::vector<Resident>& path, InsertJob& job) {
  InsertTrace& trace = *job.trace;
  unsigned written = 0;
  for (size_t i = path.size(); i-- > 0;) {
    const Resident& mover = path[i];
    unsigned to_bank = mover.bank ^ 1;
    unsigned to_bucket = mover.alt;
    const Resident* leaving = i + 1 < path.size() ? &path[i + 1] : nullptr;

    // Apply an armed upset once its number of moves is written
    if (move_upset_armed_ && written == move_upset_after_) {
      move_upset_armed_ = false;
      SlotBits bits = banks_[move_upset_address_ & 0x1FFF];
      flip_slot_bits(bits, move_upset_bit_);
      store_slot(move_upset_address_ & 0x1FFF, bits);
    }

    // Read both buckets again before the move
    unsigned free_slots = free_mask(to_bank, to_bucket) | (leaving ? leaving->slots() : 0u);
    if (!resident_intact(mover) || !has_room(free_slots, mover.pair)) {
      if (leaving) clear_copy({false, leaving->address()}, leaving->pair);
      ++trace.abandoned_paths;
      return false;
    }

    if (leaving) clear_copy({false, leaving->address()}, leaving->pair);
    move_resident(mover, to_bucket, job);
    ++written;
    ++trace.total_moves;
    trace.max_moves = std::max(trace.max_moves, written);

    // Stop at a move of the rule's own copy that finds its entry failing. The bucket it left is
    // still written with the copy taken out, so the move is whole and nothing is put in.
    if (mover.rule == job.rule.number && dir_status(directory_[mover.rule & 0x1FFF]) == kEccUncorrectable) {
      dir_failed_ = true;
      engine_only_ = false;
      clear_copy({false, mover.address()}, mover.pair);
      return false;
    }
  }

  // Take the first resident out of A or B
  const Resident& first = path.front();
  clear_copy({false, first.address()}, first.pair);
  return true;
}

void Model::arm_move_upset(unsigned moves_written, unsigned address, unsigned slot_bit) {
  move_upset_armed_ = true;
  move_upset_after_ = moves_written;
  move_upset_address_ = address & 0x1FFF;
  move_upset_bit_ = slot_bit % kSlotW;
}

// Partitions and copies

bool Model::place_in_partition(InsertJob& job, unsigned partition) {
  const PartCfg& cfg = parts_[partition];
  for (const InsertJob::Combination& combination : job.combinations) {
    // Gather the exact bits and list the wildcard positions
    unsigned exact_bits = 0;
    std::vector<unsigned> wildcards;
    for (unsigned j = 0; j < kGatherBits; ++j) {
      unsigned pos = cfg.pos[j];
      if (combination.image.exact.bit(pos))
        exact_bits |= unsigned{combination.image.value.bit(pos)} << j;
      else
        wildcards.push_back(j);
    }

    for (unsigned copy = 0; copy < (1u << wildcards.size()); ++copy) {
      unsigned gathered = exact_bits;
      for (unsigned t = 0; t < wildcards.size(); ++t) gathered |= ((copy >> t) & 1u) << wildcards[t];
      bool placed = place_copy(job, partition, gathered, combination.first, combination.second);
      if (dir_failed_) return false;
      if (placed) continue;

      // Clear what this partition took, wherever relocation has moved it since
      walk_error_ = clean_up_copies(job.rule.number, job.pair(), 1u << kPending);
      return false;
    }
  }
  return true;
}

bool Model::try_partitions(InsertJob& job) {
  InsertTrace& trace = *job.trace;

  // Order the partitions that can take every combination
  struct Choice {
    unsigned copies;
    unsigned occupancy;
    unsigned partition;
  };
  std::vector<Choice> choices;
  for (unsigned p = 0; p < kNumPartitions; ++p) {
    const PartCfg& cfg = parts_[p];
    if (!cfg.enable || cfg.profile != job.rule.profile) continue;
    unsigned copies = 0;
    bool fits = true;
    for (const InsertJob::Combination& combination : job.combinations) {
      unsigned wildcards = 0;
      for (unsigned j = 0; j < kGatherBits; ++j) wildcards += !combination.image.exact.bit(cfg.pos[j]);
      if (wildcards > kMaxWildcards) fits = false;
      copies += 1u << std::min(wildcards, kMaxWildcards);
    }
    if (fits) choices.push_back({copies, job.occupancy[p], p});
  }
  std::sort(choices.begin(), choices.end(), [](const Choice& a, const Choice& b) {
    if (a.copies != b.copies) return a.copies < b.copies;
    if (a.occupancy != b.occupancy) return a.occupancy < b.occupancy;
    return a.partition < b.partition;
  });
  if (choices.empty()) {
    trace.spill = InsertCause::kNoPartition;
    return false;
  }

  for (const Choice& choice : choices) {
    trace.partitions_tried.push_back(choice.partition);
    if (place_in_partition(job, choice.partition)) {
      trace.partition = choice.partition;
      trace.copies = choice.copies;
      trace.spill = InsertCause::kNone;
      return true;
    }
    trace.partitions_failed.push_back(choice.partition);
    if (walk_error_.met || dir_failed_) return false;
  }
  trace.spill = InsertCause::kBucketsFull;
  return false;
}

// Overflow TCAM

bool Model::place_in_tcam(InsertJob& job) {
  const Rule& rule = job.rule;
  bool pair = job.pair();

  // Find the lowest empty entries or pairs
  std::vector<unsigned> entries;
  for (unsigned e = 0; e < kNumTcamEntries && entries.size() < job.combinations.size(); e += pair ? 2 : 1) {
    bool empty = tcam_fields_[e].state == kEmpty && (!pair || tcam_fields_[e + 1].state == kEmpty);
    if (empty) entries.push_back(e);
  }
  if (entries.size() < job.combinations.size()) return false;

  unsigned range_req = job.range_req();
  for (size_t i = 0; i < entries.size(); ++i) {
    const Slot& slot = job.combinations[i].first;
    TcamEntry first;
    first.state = kPending;
    first.rule = rule.number;
    first.action = rule.action;
    first.kind = slot.kind;
    TcamEntry second = first;

    // Fill the lane parts
    // Keep the slot's UDF bits in addr[127:64] out of the lane value
    if (rule.profile == kMac) {
      first.lane_mask = mac_lane(mac_prefix_mask(rule.src_len), mac_prefix_mask(rule.dst_len));
      first.lane_value = slot.addr & first.lane_mask;
    } else if (!pair) {
      first.lane_mask.lo = uint64_t{top_mask32(rule.src_len)} << 32 | top_mask32(rule.dst_len);
      first.lane_value = slot.addr & first.lane_mask;
    } else {
      first.lane_mask = Word128::top_mask(128, rule.src_len);
      first.lane_value = slot.addr;
      second.kind = kKindIpv6Second;
      second.lane_mask = Word128::top_mask(128, rule.dst_len);
      second.lane_value = job.combinations[i].second.addr;
    }

    // Fill the common parts, ports and protocol with the first half
    auto put = [](TcamEntry& entry, unsigned lsb, unsigned width, uint64_t value, uint64_t mask) {
      entry.common_value.put(lsb, width, value & mask);
      entry.common_mask.put(lsb, width, mask);
    };
    put(first, 0, 16, slot.sport, top_mask16(slot.sport_len));
    put(first, 16, 16, slot.dport, top_mask16(slot.dport_len));
    put(first, 32, 8, rule.proto, rule.proto_any ? 0 : 0xFF);
    put(first, 74, 16, range_req, range_req);
    TcamEntry& rest = pair ? second : first;
    put(rest, 40, 6, rule.dscp, rule.dscp_mask & 0x3F);
    put(rest, 46, 8, rule.tcp_flags, rule.tcp_flags_mask);
    put(rest, 54, 12, rule.vlan, rule.vlan_any ? 0 : 0xFFF);
    put(rest, 66, 6, rule.in_port, rule.in_port_mask & 0x3F);
    put(rest, 72, 2, rule.frag, rule.frag_mask & 3);

    // Append the UDF with the present bit of each masked chunk, chunk 1 in the odd entry of a pair
    uint32_t udf_value = rule_udf_value(rule);
    uint32_t udf_mask = rule_udf_mask(rule);
    for (unsigned c = 0; c < kUdfChunks; ++c) {
      unsigned chunk_mask = (udf_mask >> (16 * c)) & 0xFFFF;
      TcamEntry& holder = pair && c == 1 ? second : first;
      put(holder, 90 + 16 * c, 16, (udf_value >> (16 * c)) & 0xFFFF, chunk_mask);
      put(holder, 122 + c, 1, 1, chunk_mask != 0);
    }

    store_tcam(entries[i], first.pack());
    if (pair) store_tcam(entries[i] + 1, second.pack());
    link_new_copy(rule.number, {true, entries[i]});
  }
  return true;
}

// Insert

Completion Model::do_insert(const Command& command) {
  Completion completion;
  InsertTrace& trace = last_insert_;
  trace = InsertTrace();
  InsertJob job;
  job.trace = &trace;
  job.rule = decode_insert(command);
  const Rule& rule = job.rule;
  copies_written_ = 0;
  dir_failed_ = false;
  walks_ = 0;
  auto finish = [&](unsigned status, InsertCause refusal) {
    upset_armed_ = false;
    between_upsets_.clear();
    between_link_upsets_.clear();
    link_upset_armed_ = false;
    move_upset_armed_ = false;
    dir_upset_armed_ = false;
    retry_upset_armed_ = false;
    completion.status = status;
    trace.status = status;
    trace.refusal = refusal;
    return completion;
  };

  // Check the arguments and the directory
  if (bad_insert(rule)) return finish(kBadArg, InsertCause::kNone);
  uint64_t directory_word = directory_[rule.number];
  if (dir_status(directory_word) == kEccUncorrectable) {
    completion.data[0] = EngineError{true, kErrDirectory, rule.number}.data();
    return finish(kEcc, InsertCause::kEcc);
  }
  if (DirEntry::unpack(directory_entry(rule.number)).used) return finish(kRuleExists, InsertCause::kNone);

  // Move ranges to checkers while the prefix product is above the limit. On a tie the source
  // range moves, unless it cannot get a checker and the destination range takes its place.
  size_t sport_count = expand_range(rule.sport_low, rule.sport_high).size();
  size_t dport_count = expand_range(rule.dport_low, rule.dport_high).size();
  bool sport_on_checker = false;
  bool dport_on_checker = false;
  if (sport_count * dport_count > range_limit_) {
    bool sport_first = sport_count > dport_count ||
                       (sport_count == dport_count &&
                        checker_available(kRangeSport, rule.sport_low, rule.sport_high));
    if (sport_first) {
      sport_on_checker = true;
      sport_count = 1;
    } else {
      dport_on_checker = true;
      dport_count = 1;
    }
    if (sport_count * dport_count > range_limit_) {
      sport_on_checker = true;
      dport_on_checker = true;
    }
  }
  bool len_on_checker = rule.frame_len_low != 0 || rule.frame_len_high != kFullLength;

  // Take the checkers, source, destination and length in that order
  std::array<RangeCfg, kNumRanges> ranges_before = ranges_;
  bool ranges_ok = true;
  if (sport_on_checker) ranges_ok = take_checker(kRangeSport, rule.sport_low, rule.sport_high, &job.sport_checker);
  if (ranges_ok && dport_on_checker)
    ranges_ok = take_checker(kRangeDport, rule.dport_low, rule.dport_high, &job.dport_checker);
  if (ranges_ok && len_on_checker)
    ranges_ok = take_checker(kRangeFrameLen, rule.frame_len_low, rule.frame_len_high, &job.len_checker);
  if (!ranges_ok) {
    ranges_ = ranges_before;
    return finish(kNoRange, InsertCause::kNoRange);
  }

  // Try the partitions, then once more with one more range on a checker
  for (unsigned p = 0; p < kNumPartitions; ++p) job.occupancy[p] = bank_occ_[2 * p] + bank_occ_[2 * p + 1];
  // Name the checkers in the entry from the start, so that an insert stopped by its own entry
  // leaves them named. The entry is written whole from the insert's own state, never from the
  // stored word, so an upset that lands before the retry sets it up anew is written over.
  auto name_checkers = [&]() {
    DirEntry opened;
    opened.used = true;
    opened.profile = rule.profile;
    opened.sport_range = range_ref(job.sport_checker);
    opened.dport_range = range_ref(job.dport_checker);
    opened.len_range = range_ref(job.len_checker);
    store_directory(rule.number, opened);
  };
  open_directory(rule.number, rule.profile);
  name_checkers();
  walk_error_ = EngineError();
  build_combinations(job);
  bool placed = try_partitions(job);
  if (!placed && !walk_error_.met && !dir_failed_ && job.combinations.size() > 1) {
    bool sport_moves = job.sport.size() > job.dport.size() ||
                       (job.sport.size() == job.dport.size() &&
                        checker_available(kRangeSport, rule.sport_low, rule.sport_high));
    bool taken = sport_moves ? take_checker(kRangeSport, rule.sport_low, rule.sport_high, &job.sport_checker)
                             : take_checker(kRangeDport, rule.dport_low, rule.dport_high, &job.dport_checker);
    if (taken) {
      if (retry_upset_armed_ && !retry_upset_after_) upset_directory(rule.number, retry_upset_bit_);
      name_checkers();
      if (retry_upset_armed_ && retry_upset_after_) upset_directory(rule.number, retry_upset_bit_);
      retry_upset_armed_ = false;
      trace.retried = true;
      build_combinations(job);
      placed = try_partitions(job);
    }
  }
  trace.combinations = static_cast<unsigned>(job.combinations.size());
  for (unsigned checker : {job.sport_checker, job.dport_checker, job.len_checker})
    if (checker != kNoChecker) trace.checkers.push_back(checker);
  auto refuse = [&](unsigned status, InsertCause cause, const EngineError& error) {
    for (unsigned checker : trace.checkers) release_checker(checker);
    directory_[rule.number] = 0;
    trace.where = InsertWhere::kNone;
    if (error.met) completion.data[0] = error.data();
    return finish(status, cause);
  };

  // A failing entry of its own ends the insert where it stands, with the entry, the copies and
  // the checkers kept
  auto stop_at_entry = [&]() {
    trace.where = InsertWhere::kNone;
    completion.data[0] = EngineError{true, kErrDirectory, rule.number}.data();
    return finish(kEcc, InsertCause::kEcc);
  };
  if (dir_failed_) return stop_at_entry();

  // A clean-up walk that met an error ends the insert before the TCAM
  if (walk_error_.met) return refuse(kEcc, InsertCause::kEcc, walk_error_);

  // Spill to the TCAM
  if (placed) {
    trace.where = InsertWhere::kPartition;
  } else if (place_in_tcam(job)) {
    trace.where = InsertWhere::kTcam;
    trace.copies = trace.combinations;
  } else {
    return refuse(kTableFull, InsertCause::kTcamFull, EngineError());
  }
  std::vector<CopyAddr>& list = copy_lists_[rule.number];
  trace.copy_addresses = list;

  // Check the list and every slot copy before any turns valid
  std::vector<CopyAddr> order;
  EngineError checked = check_placed(rule.number, job.pair(), &order);
  if (dir_failed_) return stop_at_entry();
  if (checked.met) {
    EngineError cleaned = clean_up_copies(rule.number, job.pair(), 1u << kPending);
    if (dir_failed_) return stop_at_entry();
    return refuse(kEcc, InsertCause::kEcc, cleaned.met && cleaned.kind != kErrSlot ? cleaned : checked);
  }

  // Clear the counter pair, then turn the copies valid from the head, checking each copy again
  counters_[rule.number] = CounterWords();
  for (const std::pair<unsigned, unsigned>& upset : between_upsets_) {
    if (upset.first >= list.size() || list[upset.first].tcam) continue;
    unsigned target = list[upset.first].addr + (upset.second >= kSlotW && job.pair() ? 1 : 0);
    SlotBits bits = banks_[target];
    flip_slot_bits(bits, upset.second % kSlotW);
    store_slot(target, bits);
  }
  between_upsets_.clear();
  for (const std::pair<unsigned, unsigned>& upset : between_link_upsets_) {
    if (upset.first < list.size() && !list[upset.first].tcam) upset_link(list[upset.first].addr, upset.second);
  }
  between_link_upsets_.clear();
  DirEntry entry;
  if (!start_walk(rule.number, &entry)) return stop_at_entry();
  EngineError second;
  for (size_t i = 0; i < order.size(); ++i) {
    const CopyAddr& copy = order[i];
    unsigned halves = job.pair() ? 2u : 1u;

    // Link status and list form as in the first check, then the slot status
    unsigned link_found = kEccClean;
    uint32_t word = link_data(copy, &link_found);
    Link found = Link::unpack(word);
    bool last = i + 1 == order.size();
    bool back = i == 0 ? !found.prev_valid : found.prev_valid && found.prev == order[i - 1].addr;
    if (link_found == kEccUncorrectable) {
      second = {true, kErrLink, copy.addr};
    } else if (!back || found.next_valid == last) {
      second = {true, kErrMismatch, copy.addr};
    } else if (!copy.tcam) {
      unsigned failing = kNoChecker;
      for (unsigned half = 0; half < halves; ++half)
        if (slot_status_[copy.addr + half] == kEccUncorrectable) failing = std::min(failing, copy.addr + half);
      if (failing != kNoChecker) second = {true, kErrSlot, failing};
    }
    if (second.met) break;

    for (unsigned half = 0; half < halves; ++half) {
      if (copy.tcam) {
        TcamBits bits = tcam_[copy.addr + half];
        bits.put(370, 2, kValid);
        store_tcam(copy.addr + half, bits);
      } else {
        SlotBits bits = slot_data_[copy.addr + half];
        bits.put(296, 2, kValid);
        write_slot(copy.addr + half, bits);
      }
    }
  }

  // Roll back after a failed second check, valid copies included. A roll-back that stops at a
  // LINK or MISMATCH error reports that error, since the copies it leaves begin there. One that
  // does not start leaves the copies ahead of the failing one valid, and the rule installed.
  if (second.met) {
    EngineError cleaned = clean_up_copies(rule.number, job.pair(), 1u << kPending | 1u << kValid);
    if (dir_failed_) {
      installed_[rule.number] = rule;
      return stop_at_entry();
    }
    return refuse(kEcc, InsertCause::kEcc, cleaned.met && cleaned.kind != kErrSlot ? cleaned : second);
  }

  // The entry already names every copy and checker, and is not written again, so an upset that
  // lands after the last walk read it stays in it
  installed_[rule.number] = rule;
  after_engine_command();
  return finish(kDone, InsertCause::kNone);
}

void Model::arm_insert_upset(unsigned copy_index, unsigned slot_bit, bool between_checks) {
  if (between_checks) {
    between_upsets_.push_back({copy_index, slot_bit % (2 * kSlotW)});
    return;
  }
  upset_armed_ = true;
  upset_copy_ = copy_index;
  upset_bit_ = slot_bit % (2 * kSlotW);
  upset_cells_.clear();
}

void Model::arm_insert_upset(unsigned copy_index, const std::vector<unsigned>& slot_bits) {
  upset_armed_ = true;
  upset_copy_ = copy_index;
  upset_cells_.clear();
  for (unsigned bit : slot_bits) upset_cells_.push_back(bit % (2 * kSlotW));
}

void Model::arm_retry_upset(bool after_write, unsigned entry_bit) {
  retry_upset_armed_ = true;
  retry_upset_after_ = after_write;
  retry_upset_bit_ = entry_bit % kDirWordW;
}

void Model::arm_link_upset(unsigned copies_linked, unsigned copy_index, unsigned link_bit, bool between_checks) {
  if (between_checks) {
    between_link_upsets_.push_back({copy_index, link_bit % kLinkWordW});
    return;
  }
  link_upset_armed_ = true;
  link_upset_after_ = copies_linked;
  link_upset_copy_ = copy_index;
  link_upset_bit_ = link_bit % kLinkWordW;
}

void Model::arm_directory_upset(unsigned copies_linked, unsigned entry_bit) {
  dir_upset_armed_ = true;
  dir_upset_after_ = copies_linked;
  dir_upset_bit_ = entry_bit % kDirWordW;
}

void Model::after_engine_command() const {
  if (!options_.check_engine || !engine_only_) return;
  std::string first;
  uint64_t seed = installed_.size() * 7919 + last_insert_.total_moves;
  unsigned faults = check_copies(&first);
  if (faults == 0) faults = check_rules(options_.check_keys, seed, &first);
  if (faults != 0) throw std::logic_error("engine self-check: " + first);
}

}  // namespace fa
