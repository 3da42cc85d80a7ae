// Transaction-level model of the lookup engine and its commands

#include <algorithm>

#include "fa_model.h"

namespace fa {

namespace {

constexpr uint64_t kCountMax = ~uint64_t{0};

bool unbuilt_in_rtl(unsigned opcode, const ModelOptions& options) {
  switch (opcode) {
    case kOpInsert:
    case kOpDelete:
    case kOpModifyAction:
      return !options.engine_commands;
    case kOpReadPolicer:
    case kOpWritePolicer:
    case kOpWriteDscpColor:
      return !options.policer_commands;
    case kOpReadClearCnt:
    case kOpReadCnt:
    case kOpRawCntWrite:
    case kOpRawCntRead:
      return !options.counter_commands;
    default:
      return false;
  }
}

uint32_t top_mask32(unsigned len) { return len == 0 ? 0 : len >= 32 ? 0xFFFFFFFFu : ~((1u << (32 - len)) - 1); }

uint32_t top_mask16(unsigned len) { return len == 0 ? 0 : len >= 16 ? 0xFFFFu : 0xFFFFu & ~((1u << (16 - len)) - 1); }

Word128 arg_word128(const Command& command, unsigned first) { return Word128::from_words32(&command.args[first]); }

void put_data128(Completion& completion, const Word128& value) {
  for (unsigned i = 0; i < 4; ++i) completion.data[i] = value.word32(i);
}

bool saturating_add(uint64_t& count, uint64_t amount) {
  uint64_t sum = count + amount;
  if (sum < count || sum == kCountMax) {
    count = kCountMax;
    return true;
  }
  count = sum;
  return false;
}

}  // namespace

// Policer

void Policer::refresh(uint64_t time) {
  uint64_t elapsed = std::min<uint64_t>(time - last, 0xFFFFFFFFull);
  tc = std::min<uint64_t>(uint64_t{cbs} << 24, tc + uint64_t{cir} * elapsed);
  tp = std::min<uint64_t>(uint64_t{pbs} << 24, tp + uint64_t{pir} * elapsed);
  last = time;
}

unsigned Policer::meter(unsigned frame_len, uint64_t time, unsigned pre_color) {
  refresh(time);
  uint64_t bytes = uint64_t{frame_len} << 24;
  bool pre_red = color_aware && pre_color == kRed;
  bool pre_yellow = color_aware && pre_color == kYellow;
  if (pre_red || tp < bytes) return kRed;
  if (pre_yellow || tc < bytes) {
    tp -= bytes;
    return kYellow;
  }
  tp -= bytes;
  tc -= bytes;
  return kGreen;
}

// Model state

namespace {
unsigned default_upset_bits = 1;
}  // namespace

Model::Model(const ModelOptions& options) : options_(options), upset_bits_(default_upset_bits) { reset(); }

void Model::set_default_upset_bits(unsigned bits) { default_upset_bits = std::max(1u, bits); }

void Model::reset() {
  banks_.assign(kNumBanks * kNumBuckets * kSlotsPerBucket, SlotBits());
  slot_data_.assign(banks_.size(), SlotBits());
  slot_fields_.assign(banks_.size(), Slot::unpack(SlotBits()));
  slot_status_.assign(banks_.size(), kEccClean);
  tcam_.fill(TcamBits());
  tcam_fields_.fill(TcamEntry::unpack(TcamBits()));
  ranges_.fill(RangeCfg());
  parts_.fill(PartCfg());
  udf_ = UdfConfig{};
  actions_.assign(kNumActions, 0);
  default_.fill(Action());
  fail_safe_.fill(Action());
  dscp_color_.fill(0);
  pcp_color_.fill(0);
  rsvd_count_ = 0;
  directory_.assign(kNumRules, 0);

  // The initialization writes every slot and TCAM link word to zero, a codeword
  slot_links_.assign(kNumBanks * kNumBuckets * kSlotsPerBucket, 0);
  slot_link_known_.assign(slot_links_.size(), 1);
  tcam_links_.fill(0);
  tcam_link_known_.fill(1);
  walk_error_ = EngineError();
  counters_.assign(kNumRules, CounterWords());
  policers_.assign(kNumPolicers, Policer());
  installed_.clear();
  copy_lists_.assign(kNumRules, {});
  bank_occ_.fill(0);
  tcam_occ_ = 0;
  last_insert_ = InsertTrace();
  engine_only_ = true;
  upset_armed_ = false;
  pass_upset_armed_ = false;
  walk_upset_armed_ = false;
  retry_upset_armed_ = false;
  walks_ = 0;
  between_upsets_.clear();
  between_link_upsets_.clear();
  link_upset_armed_ = false;
  range_limit_ = kRangeLimitDefault;
  unc_ = EccRecord();
  cor_ = EccRecord();
  hard_addr_ = 0;
  hard_count_ = 0;
  fix_drops_ = 0;
  irq_events_ = 0;
  hard_table_.clear();
  fix_queue_.clear();
  scrub_pointer_ = 0;
  scrub_passes_ = 0;
  walk_pointer_ = 0;
  walk_passes_ = 0;
}

const SlotBits& Model::slot(unsigned bank, unsigned bucket, unsigned slot) const {
  return banks_[slot_address(bank, bucket, slot)];
}

void Model::store_slot(unsigned address, const SlotBits& bits) {
  unsigned& occupancy = bank_occ_[(address >> 10) & 7];
  occupancy -= slot_fields_[address].state != kEmpty;
  banks_[address] = bits;
  unsigned status = kEccClean;
  slot_data_[address] = decode_slot(bits, &status);
  slot_status_[address] = static_cast<uint8_t>(status);
  slot_fields_[address] = Slot::unpack(slot_data_[address]);
  occupancy += slot_fields_[address].state != kEmpty;
}

void Model::repair_bucket_slots(unsigned address) {
  unsigned base = address & ~3u;
  for (unsigned s = 0; s < kSlotsPerBucket; ++s)
    if (slot_status_[base + s] == kEccCorrected) store_slot(base + s, encode_slot(slot_data_[base + s]));
}

void Model::write_slot(unsigned address, const SlotBits& bits) {
  store_slot(address, encode_slot(bits));
  repair_bucket_slots(address);
}

void Model::store_tcam(unsigned entry, const TcamBits& bits) {
  tcam_occ_ -= tcam_fields_[entry].state != kEmpty;
  tcam_[entry] = bits;
  tcam_fields_[entry] = TcamEntry::unpack(bits);
  tcam_occ_ += tcam_fields_[entry].state != kEmpty;
}

uint32_t Model::part_cfg_register(unsigned partition) const {
  const PartCfg& cfg = parts_[partition & 3];
  return uint32_t{cfg.enable} | (cfg.profile & 3) << 1;
}

uint32_t Model::part_pos_register(unsigned partition, unsigned k) const {
  const PartCfg& cfg = parts_[partition & 3];
  return cfg.pos[2 * (k & 7)] | uint32_t{cfg.pos[2 * (k & 7) + 1]} << 16;
}

// Event recording

namespace {

void record(EccRecord& status, const EccEvent& event) {
  if (status.count != 0xFFFFFFFFu) ++status.count;
  if (status.valid) {
    status.more = true;
    return;
  }
  status.valid = true;
  status.more = event.more;
  status.source = event.source & 7;
  status.addr = event.addr & 0x1FFF;
}

}  // namespace

void Model::record_uncorrectable(const EccEvent& event) {
  if (!event.valid) return;
  record(unc_, event);
  irq_events_ |= kIrqEventUncorrectable;
}

void Model::record_corrected(const EccEvent& event) {
  if (!event.valid) return;
  record(cor_, event);
  irq_events_ |= kIrqEventCorrected;
}

void Model::clear_ecc_status(bool uncorrectable, bool corrected) {
  if (uncorrectable) {
    unc_.valid = false;
    unc_.more = false;
  }
  if (corrected) {
    cor_.valid = false;
    cor_.more = false;
  }
}

void Model::record_hard_error(uint32_t address) {
  if (hard_count_ != 0xFFFFFFFFu) ++hard_count_;
  hard_addr_ = address;
  irq_events_ |= kIrqEventHardError;
}

uint32_t Model::ecc_status() const {
  return uint32_t{unc_.valid} | uint32_t{unc_.more} << 1 | (unc_.source & 7) << 2 | uint32_t{cor_.valid} << 8 |
         uint32_t{cor_.more} << 9 | (cor_.source & 7) << 10;
}

// Slot and TCAM compare

bool Model::slot_matches(unsigned address, unsigned slot_index, const LookupKey& lkey) const {
  const Slot& slot = slot_fields_[address];
  if (slot.state != kValid) return false;

  bool even = slot_index % 2 == 0;
  const Word128& lane = (!even && lkey.profile == kIpv6) ? lkey.lane1 : lkey.lane0;
  if (lkey.profile == kReserved) return false;
  if (lkey.profile == kMac) {
    if (slot.kind != kKindMac) return false;
    uint64_t lane_src = (lane.lo >> 48 | lane.hi << 16) & kMacMask;
    uint64_t addr_src = (slot.addr.lo >> 48 | slot.addr.hi << 16) & kMacMask;
    if ((lane_src ^ addr_src) & mac_prefix_mask(slot.addr_len_a)) return false;
    if ((lane.lo ^ slot.addr.lo) & mac_prefix_mask(slot.addr_len_b)) return false;
  } else if (lkey.profile == kIpv4) {
    if (slot.kind != kKindIpv4) return false;
    uint32_t lane_high = static_cast<uint32_t>(lane.lo >> 32);
    uint32_t lane_low = static_cast<uint32_t>(lane.lo);
    uint32_t addr_high = static_cast<uint32_t>(slot.addr.lo >> 32);
    uint32_t addr_low = static_cast<uint32_t>(slot.addr.lo);
    if ((lane_high ^ addr_high) & top_mask32(slot.addr_len_a)) return false;
    if ((lane_low ^ addr_low) & top_mask32(slot.addr_len_b)) return false;
  } else {
    if (slot.kind != (even ? kKindIpv6First : kKindIpv6Second)) return false;
    if (!((lane ^ slot.addr) & Word128::top_mask(128, slot.addr_len_a)).zero()) return false;
  }

  // Take as true the compares whose bits hold the UDF for the kind
  bool first_half = slot.kind == kKindIpv6First;
  bool second_half = slot.kind == kKindIpv6Second;
  bool mac_slot = slot.kind == kKindMac;
  const CommonBits& common = lkey.common;
  unsigned sport = static_cast<unsigned>(common.get(0, 16));
  unsigned dport = static_cast<unsigned>(common.get(16, 16));
  if (!second_half && ((sport ^ slot.sport) & top_mask16(slot.sport_len))) return false;
  if (!second_half && !mac_slot && ((dport ^ slot.dport) & top_mask16(slot.dport_len))) return false;
  if (!slot.proto_any && common.get(32, 8) != slot.proto) return false;
  if (!first_half && ((common.get(40, 6) ^ slot.dscp) & slot.dscp_mask)) return false;
  if (!first_half && !mac_slot && ((common.get(46, 8) ^ slot.tcp_flags) & slot.tcp_flags_mask)) return false;
  if (!slot.vlan_any && common.get(54, 12) != slot.vlan) return false;
  if (!first_half && ((common.get(66, 6) ^ slot.in_port) & slot.in_port_mask)) return false;
  if ((common.get(72, 2) ^ slot.frag) & slot.frag_mask) return false;
  unsigned range_hit = static_cast<unsigned>(common.get(74, 16));
  if ((range_hit & slot.range_req) != slot.range_req) return false;

  // Compare the UDF and require each masked chunk
  uint32_t udf_mask = slot_udf_mask(slot);
  uint32_t chunks = static_cast<uint32_t>(common.get(90, 32));
  unsigned present = static_cast<unsigned>(common.get(122, 2));
  if ((chunks ^ slot_udf_value(slot)) & udf_mask) return false;
  for (unsigned c = 0; c < kUdfChunks; ++c)
    if (((udf_mask >> (16 * c)) & 0xFFFF) != 0 && !((present >> c) & 1)) return false;
  return true;
}

bool Model::tcam_matches(unsigned entry, const LookupKey& lkey, const Word128& lane) const {
  const TcamEntry& fields = tcam_fields_[entry];
  if (fields.state != kValid) return false;
  if (!((lane ^ fields.lane_value) & fields.lane_mask).zero()) return false;
  for (unsigned i = 0; i < CommonBits::kWords; ++i)
    if ((lkey.common.word[i] ^ fields.common_value.word[i]) & fields.common_mask.word[i]) return false;
  return true;
}

// Lookup

Model::Candidate Model::probe(const LookupKey& lkey, std::vector<unsigned>* uncorrectable,
                              std::vector<unsigned>* corrected) const {
  Candidate winner;

  // Probe slots on their corrected data, and list the matching slots by status
  for (unsigned p = 0; p < kNumPartitions; ++p) {
    const PartCfg& cfg = parts_[p];
    if (!cfg.enable || cfg.profile != lkey.profile) continue;
    unsigned gathered = gather(lkey.gather_space, cfg.pos);
    unsigned buckets[2] = {hash_h0(gathered), hash_h1(gathered)};

    for (unsigned half = 0; half < 2; ++half) {
      unsigned bank = 2 * p + half;
      unsigned base = slot_address(bank, buckets[half], 0);
      bool own[kSlotsPerBucket];
      for (unsigned s = 0; s < kSlotsPerBucket; ++s) own[s] = slot_matches(base + s, s, lkey);

      auto note = [&](unsigned address) {
        if (slot_status_[address] == kEccUncorrectable) uncorrectable->push_back(address);
        if (slot_status_[address] == kEccCorrected) corrected->push_back(address);
      };
      for (unsigned s = 0; s < kSlotsPerBucket; ++s) {
        unsigned rule = slot_fields_[base + s].rule;
        bool matched = false;
        if (lkey.profile != kIpv6) {
          matched = own[s];
          if (matched) note(base + s);
        } else if (s % 2 == 0) {
          matched = own[s] && own[s + 1] && slot_fields_[base + s + 1].rule == rule;
          if (matched) {
            note(base + s);
            note(base + s + 1);
          }
        }
        if (matched && (!winner.valid || rule < winner.rule)) winner = {true, rule, slot_fields_[base + s].action};
      }
    }
  }

  // Probe the TCAM
  if (lkey.profile == kIpv4 || lkey.profile == kMac) {
    unsigned kind = lkey.profile == kMac ? kKindMac : kKindIpv4;
    for (unsigned e = 0; e < kNumTcamEntries; ++e) {
      const TcamEntry& entry = tcam_fields_[e];
      if (entry.kind != kind || !tcam_matches(e, lkey, lkey.lane0)) continue;
      if (!winner.valid || entry.rule < winner.rule) winner = {true, entry.rule, entry.action};
    }
  } else if (lkey.profile == kIpv6) {
    for (unsigned e = 0; e < kNumTcamEntries; e += 2) {
      const TcamEntry& first = tcam_fields_[e];
      const TcamEntry& second = tcam_fields_[e + 1];
      if (first.kind != kKindIpv6First || second.kind != kKindIpv6Second || first.rule != second.rule) continue;
      if (!tcam_matches(e, lkey, lkey.lane0) || !tcam_matches(e + 1, lkey, lkey.lane1)) continue;
      if (!winner.valid || first.rule < winner.rule) winner = {true, first.rule, first.action};
    }
  }

  return winner;
}

Outcome Model::lookup(const Key& key) const {
  LookupKey lkey = build_lookup_key(key, ranges_, udf_);

  // Answer a key of the reserved profile without a probe
  if (lkey.profile == kReserved) {
    Outcome outcome;
    outcome.result = result_from_action(fail_safe_[kIpv4]);
    outcome.result.error = true;
    return outcome;
  }

  std::vector<unsigned> uncorrectable;
  std::vector<unsigned> corrected;
  Candidate winner = probe(lkey, &uncorrectable, &corrected);
  std::sort(uncorrectable.begin(), uncorrectable.end());
  std::sort(corrected.begin(), corrected.end());

  // Decode the winner's action word
  unsigned action_status = kEccClean;
  uint64_t action_bits = 0;
  if (winner.valid) action_bits = ecc_decode64(kCodeAction, actions_[winner.action & 0x7FF], &action_status);

  // Form the result
  Outcome outcome;
  bool action_error = action_status == kEccUncorrectable;
  bool slot_error = !uncorrectable.empty();
  Action carried;
  if (slot_error || action_error)
    carried = fail_safe_[lkey.profile];
  else if (winner.valid)
    carried = Action::unpack(static_cast<uint32_t>(action_bits) & 0x7FFFFFFF);
  else
    carried = default_[lkey.profile];

  outcome.result = result_from_action(carried);
  outcome.result.error = slot_error || action_error;
  outcome.result.hit = winner.valid && !outcome.result.error;
  outcome.result.rule = outcome.result.hit ? winner.rule : 0;
  outcome.policer_en = carried.policer_en;
  outcome.policer_idx = carried.policer_idx;

  // One event of each class, slots before the action word
  size_t unc_words = uncorrectable.size() + (action_error ? 1 : 0);
  if (slot_error)
    outcome.unc = {true, unc_words > 1, kSrcSlot, uncorrectable.front()};
  else if (action_error)
    outcome.unc = {true, false, kSrcAction, winner.action & 0x7FF};
  bool action_corrected = action_status == kEccCorrected;
  size_t cor_words = corrected.size() + (action_corrected ? 1 : 0);
  if (!corrected.empty())
    outcome.cor = {true, cor_words > 1, kSrcSlot, corrected.front()};
  else if (action_corrected)
    outcome.cor = {true, false, kSrcAction, winner.action & 0x7FF};

  // Post the lowest corrected matching slot's bucket and a corrected action word
  if (!corrected.empty()) {
    outcome.posts.bucket_valid = true;
    outcome.posts.bank_mask = 1u << ((corrected.front() >> 10) & 7);
    outcome.posts.bucket = (corrected.front() >> 2) & 0xFF;
  }
  if (action_corrected) {
    outcome.posts.action_valid = true;
    outcome.posts.action = winner.action & 0x7FF;
  }
  return outcome;
}

Outcome Model::process(const Key& key, uint64_t time) {
  Outcome outcome = lookup(key);
  record_uncorrectable(outcome.unc);
  record_corrected(outcome.cor);

  if (key.profile == kReserved) count_reserved_key();
  if (outcome.policer_en && options_.meter_colors) {
    unsigned pre_color = key.profile == kMac ? pcp_color_[key.pcp & 7] : dscp_color_[key.dscp & 0x3F];
    if (pre_color == kColorNone) pre_color = kGreen;
    outcome.result.color = policers_[outcome.policer_idx & 0x3FF].meter(key.frame_len & 0x3FFF, time, pre_color);
  }

  if (outcome.result.hit && options_.count_hits) {
    outcome.counter_sat = count_hit(outcome.result.rule, key.frame_len & 0x3FFF, &outcome.counter_unc,
                                    &outcome.counter_cor);
  }
  return outcome;
}

Outcome Model::count_result(const Result& result, unsigned frame_len) {
  Outcome outcome;
  outcome.result = result;
  if (!result.hit || result.error || !options_.count_hits) return outcome;
  outcome.counter_sat =
      count_hit(result.rule & 0x1FFF, frame_len & 0x3FFF, &outcome.counter_unc, &outcome.counter_cor);
  return outcome;
}

// Scrub reads

ScrubRead Model::peek_scrub(unsigned index) const {
  ScrubRead read;
  read.index = index & 0x1FFF;
  unsigned bucket = index & 0xFF;
  unsigned action = index & 0x7FF;
  unsigned unc_words = 0;
  unsigned cor_words = 0;

  // Every slot of the bucket in all eight banks, in address order
  for (unsigned bank = 0; bank < kNumBanks; ++bank) {
    for (unsigned s = 0; s < kSlotsPerBucket; ++s) {
      unsigned address = slot_address(bank, bucket, s);
      if (slot_status_[address] == kEccUncorrectable && unc_words++ == 0) read.unc = {true, false, kSrcScrubSlot, address};
      if (slot_status_[address] == kEccCorrected) {
        if (cor_words++ == 0) read.cor = {true, false, kSrcScrubSlot, address};
        read.posts.bucket_valid = true;
        read.posts.bank_mask |= 1u << bank;
        read.posts.bucket = bucket;
      }
    }
  }

  // Then the action word
  unsigned status = action_word_status(actions_[action]);
  if (status == kEccUncorrectable && unc_words++ == 0) read.unc = {true, false, kSrcScrubAction, action};
  if (status == kEccCorrected) {
    if (cor_words++ == 0) read.cor = {true, false, kSrcScrubAction, action};
    read.posts.action_valid = true;
    read.posts.action = action;
  }
  read.unc.more = unc_words > 1;
  read.cor.more = cor_words > 1;

  // The counter pair's events, as the read-correct-write will record them
  unsigned pair_status = kEccClean;
  decode_counter(counters_[read.index], &pair_status);
  if (pair_status == kEccUncorrectable) read.counter_unc = {true, false, kSrcCounter, read.index};
  if (pair_status == kEccCorrected) read.counter_cor = {true, false, kSrcCounter, read.index};
  return read;
}

ScrubRead Model::scrub_read(unsigned index) {
  ScrubRead read = peek_scrub(index);
  record_uncorrectable(read.unc);
  record_corrected(read.cor);
  EccEvent unc;
  EccEvent cor;
  unsigned status = kEccClean;
  read_counter(read.index, &unc, &cor, &status);
  record_uncorrectable(unc);
  record_corrected(cor);
  post_fixes(read.posts);
  return read;
}

std::vector<ScrubRead> Model::scrub(unsigned reads) {
  std::vector<ScrubRead> done;
  for (unsigned i = 0; i < reads; ++i) {
    done.push_back(scrub_read(scrub_pointer_));
    scrub_pointer_ = (scrub_pointer_ + 1) & 0x1FFF;
    if ((scrub_pointer_ & 0xFF) == 0) {
      scrub_passes_ = (scrub_passes_ + 1) & 0xFFFF;
      hard_table_.clear();
    }
  }
  return done;
}

std::vector<ScrubRead> Model::scrub_until(uint32_t scrub_status, uint32_t scrub_pos) {
  uint64_t target = uint64_t(scrub_status >> 16 & 0xFFFF) * kNumBuckets + (scrub_status & 0xFF);
  uint64_t now = uint64_t(scrub_passes_) * kNumBuckets + (scrub_pointer_ & 0xFF);
  uint64_t reads = (target - now) & 0xFFFFFF;
  std::vector<ScrubRead> done;
  if (reads >= 0x800000 || ((scrub_pointer_ + reads) & 0x1FFF) != ((scrub_pos >> 16) & 0x1FFF)) return done;
  return scrub(static_cast<unsigned>(reads));
}

std::vector<WalkStep> Model::walk_until(uint32_t walk_status) {
  uint64_t target = uint64_t(walk_status >> 16 & 0xFFFF) * kNumRules + (walk_status & 0x1FFF);
  uint64_t now = uint64_t(walk_passes_) * kNumRules + walk_pointer_;
  uint64_t steps = (target - now) & ((uint64_t{1} << 29) - 1);
  if (steps >= (uint64_t{1} << 28)) return {};
  return walk(static_cast<unsigned>(steps));
}

Model::EventRange Model::lookup_events(const std::vector<Key>& keys) const {
  EventRange range;
  Model fixed = *this;
  for (const Key& key : keys) {
    Outcome outcome = lookup(key);
    range.corrected_high += outcome.cor.valid;
    range.uncorrectable += outcome.unc.valid;
    Outcome first = fixed.lookup(key);
    range.corrected_low += first.cor.valid;
    fixed.post_fixes(first.posts);
  }
  return range;
}

// Repair

// A post of an address repaired in this pass is a hard error the first time, then filtered
bool Model::hard_filtered(bool action, unsigned index, unsigned bank_mask) {
  for (HardEntry& entry : hard_table_) {
    if (entry.action != action || entry.index != index) continue;
    if (!action && (entry.bank_mask & bank_mask) == 0) continue;
    if (!entry.reported) {
      entry.reported = true;
      record_hard_error(action ? (index & 0x7FF) | 1u << 31 : (index & 0xFF) | (bank_mask & 0xFF) << 16);
    }
    return true;
  }
  return false;
}

// Write back what is still corrected, and list the address when something was written
void Model::carry_out_fix(const FixEntry& entry) {
  bool wrote = false;
  unsigned written = 0;
  if (entry.action) {
    wrote = fix_action(entry.index);
  } else {
    for (unsigned bank = 0; bank < kNumBanks; ++bank)
      if (((entry.bank_mask >> bank) & 1) && fix_bucket(1u << bank, entry.index)) written |= 1u << bank;
    wrote = written != 0;
  }
  if (wrote && hard_table_.size() < kHardTableEntries)
    hard_table_.push_back({entry.action, entry.index, entry.action ? 0u : written, false});
}

void Model::post_fixes(const FixPosts& posts) {
  if (posts.bucket_valid && !hard_filtered(false, posts.bucket, posts.bank_mask))
    carry_out_fix({false, posts.bucket, posts.bank_mask});
  if (posts.action_valid && !hard_filtered(true, posts.action, 0)) carry_out_fix({true, posts.action, 0});
}

void Model::queue_fixes(const FixPosts& posts) {
  auto queue = [&](const FixEntry& post) {
    for (FixEntry& entry : fix_queue_) {
      if (entry.action != post.action || entry.index != post.index) continue;
      entry.bank_mask |= post.bank_mask;
      return;
    }
    if (fix_queue_.size() < kFixQueueEntries)
      fix_queue_.push_back(post);
    else
      drop_fix();
  };
  if (posts.bucket_valid && !hard_filtered(false, posts.bucket, posts.bank_mask))
    queue({false, posts.bucket & 0xFF, posts.bank_mask & 0xFF});
  if (posts.action_valid && !hard_filtered(true, posts.action, 0)) queue({true, posts.action & 0x7FF, 0});
}

bool Model::run_fix() {
  if (fix_queue_.empty()) return false;
  FixEntry entry = fix_queue_.front();
  fix_queue_.erase(fix_queue_.begin());
  carry_out_fix(entry);
  return true;
}

bool Model::fix_bucket(unsigned bank_mask, unsigned bucket) {
  bool wrote = false;
  for (unsigned bank = 0; bank < kNumBanks; ++bank) {
    if (!((bank_mask >> bank) & 1)) continue;
    unsigned base = slot_address(bank, bucket, 0);
    bool any = false;
    for (unsigned s = 0; s < kSlotsPerBucket; ++s) any = any || slot_status_[base + s] == kEccCorrected;
    if (!any) continue;
    repair_bucket_slots(base);
    wrote = true;
  }
  return wrote;
}

bool Model::fix_action(unsigned index) {
  uint64_t& word = actions_[index & 0x7FF];
  unsigned status = kEccClean;
  uint64_t corrected = ecc_decode64(kCodeAction, word, &status);
  if (status != kEccCorrected) return false;
  word = ecc_encode64(kCodeAction, corrected);
  return true;
}

void Model::repair_all() {
  for (unsigned address = 0; address < banks_.size(); address += kSlotsPerBucket) repair_bucket_slots(address);
  for (unsigned index = 0; index < kNumActions; ++index) fix_action(index);
}

// Directory and link walk

WalkStep Model::peek_walk(unsigned index) const {
  WalkStep step;
  step.index = index & 0x1FFF;
  unsigned dir = dir_status(directory_[step.index]);
  unsigned link = link_status(slot_links_[step.index]);
  if (dir == kEccUncorrectable)
    step.unc = {true, link == kEccUncorrectable, kSrcDirectory, step.index};
  else if (link == kEccUncorrectable)
    step.unc = {true, false, kSrcLink, step.index};
  if (dir == kEccCorrected)
    step.cor = {true, link == kEccCorrected, kSrcDirectory, step.index};
  else if (link == kEccCorrected)
    step.cor = {true, false, kSrcLink, step.index};
  step.dir_written = dir == kEccCorrected;
  step.link_written = link == kEccCorrected;
  return step;
}

WalkStep Model::walk_step() {
  WalkStep step = peek_walk(walk_pointer_);
  record_uncorrectable(step.unc);
  record_corrected(step.cor);
  if (step.dir_written) directory_[step.index] = dir_word(directory_entry(step.index));
  if (step.link_written) slot_links_[step.index] = link_word(link_data({false, step.index}));
  walk_pointer_ = (walk_pointer_ + 1) & 0x1FFF;
  if (walk_pointer_ == 0) walk_passes_ = (walk_passes_ + 1) & 0xFFFF;
  return step;
}

std::vector<WalkStep> Model::walk(unsigned steps) {
  std::vector<WalkStep> done;
  for (unsigned i = 0; i < steps; ++i) done.push_back(walk_step());
  return done;
}

// Counters

CounterPair Model::counter(unsigned rule, unsigned* status) const {
  return decode_counter(counters_[rule & 0x1FFF], status);
}

// Decode the pair, flag an uncorrectable one and write it back re-encoded
CounterPair Model::read_counter(unsigned rule, EccEvent* unc, EccEvent* cor, unsigned* status) {
  CounterPair pair = decode_counter(counters_[rule], status);
  if (*status == kEccUncorrectable) {
    pair.error = true;
    *unc = {true, false, kSrcCounter, rule};
  } else if (*status == kEccCorrected) {
    *cor = {true, false, kSrcCounter, rule};
  }
  counters_[rule] = encode_counter(pair);
  return pair;
}

bool Model::count_hit(unsigned rule, unsigned frame_len, EccEvent* unc, EccEvent* cor) {
  unsigned status = kEccClean;
  CounterPair pair = read_counter(rule, unc, cor, &status);
  record_uncorrectable(*unc);
  record_corrected(*cor);
  bool was_packets = pair.sat_packets;
  bool was_bytes = pair.sat_bytes;
  if (saturating_add(pair.packets, 1)) pair.sat_packets = true;
  if (saturating_add(pair.bytes, frame_len)) pair.sat_bytes = true;
  counters_[rule] = encode_counter(pair);
  bool saturated = (pair.sat_packets && !was_packets) || (pair.sat_bytes && !was_bytes);
  if (saturated) irq_events_ |= kIrqEventCounterSat;
  return saturated;
}

Completion Model::do_read_counter(const Command& command, bool clear) {
  Completion completion;
  unsigned rule = command.args[0] & 0x1FFF;
  EccEvent unc;
  EccEvent cor;
  unsigned status = kEccClean;
  CounterPair pair = read_counter(rule, &unc, &cor, &status);
  record_uncorrectable(unc);
  record_corrected(cor);

  completion.data = {static_cast<uint32_t>(pair.packets), static_cast<uint32_t>(pair.packets >> 32),
                     static_cast<uint32_t>(pair.bytes), static_cast<uint32_t>(pair.bytes >> 32)};
  completion.sat_packets = pair.sat_packets;
  completion.sat_bytes = pair.sat_bytes;
  completion.uncorrectable = pair.error;
  completion.corrected = status == kEccCorrected;
  if (clear) counters_[rule] = CounterWords();
  return completion;
}

Completion Model::do_raw_cnt_write(const Command& command) {
  Completion completion;
  CounterWords stored;
  stored.packets = command.args[1] | uint64_t{command.args[2]} << 32;
  stored.bytes = command.args[3] | uint64_t{command.args[4]} << 32;
  stored.sat_packets = (command.args[0] >> 17) & 1;
  stored.sat_bytes = (command.args[0] >> 18) & 1;
  stored.error = (command.args[0] >> 19) & 1;
  if ((command.args[0] >> 16) & 1) {
    stored.packet_check = command.args[5] & 0xFF;
    stored.byte_check = (command.args[5] >> 8) & 0xFF;
  } else {
    stored = encode_counter({stored.packets, stored.bytes, stored.sat_packets, stored.sat_bytes, stored.error});
  }
  counters_[command.args[0] & 0x1FFF] = stored;
  return completion;
}

Completion Model::do_raw_cnt_read(const Command& command) const {
  Completion completion;
  const CounterWords& stored = counters_[command.args[0] & 0x1FFF];
  bool byte_word = (command.args[0] >> 16) & 1;
  unsigned packet_status = kEccClean;
  unsigned byte_status = kEccClean;
  decode_counter(stored, nullptr, &packet_status, &byte_status);
  unsigned status = byte_word ? byte_status : packet_status;
  uint64_t count = byte_word ? stored.bytes : stored.packets;
  completion.data[0] = static_cast<uint32_t>(count);
  completion.data[1] = static_cast<uint32_t>(count >> 32);
  completion.data[2] = byte_word ? uint32_t{stored.sat_bytes} | uint32_t{stored.error} << 1 | (stored.byte_check & 0xFF) << 8
                                 : uint32_t{stored.sat_packets} | (stored.packet_check & 0xFF) << 8;
  completion.uncorrectable = status == kEccUncorrectable;
  completion.corrected = status == kEccCorrected;
  return completion;
}

void Model::upset_counter(unsigned rule, unsigned first_bit) {
  for (unsigned i = 0; i < upset_bits_; ++i) flip_counter_bit(counters_[rule & 0x1FFF], (first_bit + i) % 147);
}

void Model::flip_counter_bit(CounterWords& stored, unsigned bit) {
  if (bit < 64)
    stored.packets ^= uint64_t{1} << bit;
  else if (bit == 64)
    stored.sat_packets = !stored.sat_packets;
  else if (bit < 73)
    stored.packet_check ^= 1u << (bit - 65);
  else if (bit < 137)
    stored.bytes ^= uint64_t{1} << (bit - 73);
  else if (bit == 137)
    stored.sat_bytes = !stored.sat_bytes;
  else if (bit == 138)
    stored.error = !stored.error;
  else
    stored.byte_check ^= 1u << (bit - 139);
}

void Model::upset_action(unsigned index, unsigned word_bit) {
  for (unsigned i = 0; i < upset_bits_; ++i) actions_[index & 0x7FF] ^= uint64_t{1} << ((word_bit + i) % kActionWordW);
}

// Policer commands

Completion Model::do_write_policer(const Command& command, uint64_t time) {
  Completion completion;
  uint32_t cir = command.args[1];
  uint32_t pir = command.args[2];
  uint32_t cbs = command.args[3] & 0xFFFFFF;
  uint32_t pbs = command.args[4] & 0xFFFFFF;
  const uint64_t clamp = 0xFFFFFFFFull;
  if (pir < cir || cbs == 0 || pbs == 0 || (uint64_t{cbs} << 24) > uint64_t{cir} * clamp ||
      (uint64_t{pbs} << 24) > uint64_t{pir} * clamp) {
    completion.status = kBadArg;
    return completion;
  }

  Policer& policer = policers_[command.args[0] & 0x3FF];
  policer.cir = cir;
  policer.pir = pir;
  policer.cbs = cbs;
  policer.pbs = pbs;
  policer.color_aware = (command.args[0] >> 16) & 1;
  policer.tc = uint64_t{cbs} << 24;
  policer.tp = uint64_t{pbs} << 24;
  policer.last = time;
  return completion;
}

// Partitions and raw writes

Completion Model::do_setup_partition(const Command& command) {
  Completion completion;
  PartCfg cfg;
  cfg.enable = (command.args[0] >> 8) & 1;
  cfg.profile = (command.args[0] >> 9) & 3;
  for (unsigned k = 0; k < 8; ++k) {
    cfg.pos[2 * k] = command.args[1 + k] & 0x1FF;
    cfg.pos[2 * k + 1] = (command.args[1 + k] >> 16) & 0x1FF;
  }
  if (cfg.profile == kReserved) {
    completion.status = kBadArg;
    return completion;
  }
  for (uint16_t pos : cfg.pos) {
    if (pos >= kGatherSpaceW) {
      completion.status = kBadArg;
      return completion;
    }
  }

  unsigned partition = command.args[0] & 3;
  if (bank_occupancy(2 * partition) != 0 || bank_occupancy(2 * partition + 1) != 0) {
    completion.status = kPartNotEmpty;
    return completion;
  }
  parts_[partition] = cfg;
  return completion;
}

Completion Model::do_setup_udf(const Command& command) {
  Completion completion;
  unsigned profile = command.args[0] & 3;
  if (profile == kReserved) {
    completion.status = kBadArg;
    return completion;
  }
  UdfChunkCfg cfg;
  cfg.enable = (command.args[0] >> 8) & 1;
  cfg.anchor = (command.args[0] >> 9) & 1;
  cfg.offset = (command.args[0] >> 16) & 0x3F;
  udf_[profile][(command.args[0] >> 4) & 1] = cfg;
  return completion;
}

Completion Model::do_raw_slot_write(const Command& command) {
  Completion completion;
  unsigned address = command.args[0] & 0x1FFF;
  unsigned word = (command.args[0] >> 16) & 3;
  bool raw = (command.args[0] >> 24) & 1;
  if (word == 3) {
    completion.status = kBadArg;
    return completion;
  }

  // Raw mode changes the stored word alone. Encoded mode writes the slot's corrected data with
  // the word replaced, and the bucket write re-encodes the other corrected slots.
  if (raw) {
    SlotBits bits = banks_[address];
    set_slot_raw_word(bits, word, arg_word128(command, 1));
    store_slot(address, bits);
  } else {
    SlotBits bits = slot_data_[address];
    set_slot_raw_word(bits, word, arg_word128(command, 1));
    write_slot(address, bits);
  }
  engine_only_ = false;
  return completion;
}

// Command dispatch

Completion Model::execute(const Command& command, uint64_t time) {
  Completion completion;
  unsigned opcode = command.opcode & 0xFF;
  if (unbuilt_in_rtl(opcode, options_)) {
    completion.status = kBadArg;
  } else {
    switch (opcode) {
      case kOpNop:
        break;
      case kOpInsert:
        completion = do_insert(command);
        walk_upset_armed_ = false;
        break;
      case kOpDelete:
        completion = do_delete(command);
        walk_upset_armed_ = false;
        pass_upset_armed_ = false;
        break;
      case kOpModifyAction:
        completion = do_modify_action(command);
        walk_upset_armed_ = false;
        pass_upset_armed_ = false;
        break;
      case kOpReadClearCnt:
        completion = do_read_counter(command, true);
        break;
      case kOpReadCnt:
        completion = do_read_counter(command, false);
        break;
      case kOpReadPolicer: {
        Policer copy = policers_[command.args[0] & 0x3FF];
        copy.refresh(time);
        completion.data = {static_cast<uint32_t>(copy.tc), static_cast<uint32_t>(copy.tc >> 32) & 0xFFFF,
                           static_cast<uint32_t>(copy.tp), static_cast<uint32_t>(copy.tp >> 32) & 0xFFFF};
        break;
      }
      case kOpWritePolicer:
        completion = do_write_policer(command, time);
        break;
      case kOpSetupPartition:
        completion = do_setup_partition(command);
        break;
      case kOpSetupUdf:
        completion = do_setup_udf(command);
        break;
      case kOpWriteAction: {
        uint64_t word = action_word(Action::unpack(command.args[1] & 0x7FFFFFFF));
        if ((command.args[0] >> 16) & 1)
          word = (command.args[1] & 0x7FFFFFFFu) | uint64_t(command.args[2] & 0x7F) << kActionW;
        actions_[command.args[0] & 0x7FF] = word;
        break;
      }
      case kOpWriteDefault: {
        Action action = Action::unpack(command.args[1] & 0x7FFFFFFF);
        unsigned profile = (command.args[0] & 1) | ((command.args[0] >> 1) & 2);
        if (profile == kReserved)
          completion.status = kBadArg;
        else if ((command.args[0] >> 1) & 1)
          fail_safe_[profile] = action;
        else
          default_[profile] = action;
        break;
      }
      case kOpWriteDscpColor:
        if ((command.args[0] >> 16) & 1)
          pcp_color_[command.args[0] & 7] = (command.args[0] >> 8) & 3;
        else
          dscp_color_[command.args[0] & 0x3F] = (command.args[0] >> 8) & 3;
        break;
      case kOpRawSlotRead: {
        unsigned address = command.args[0] & 0x1FFF;
        unsigned word = (command.args[0] >> 16) & 3;
        if (word == 3) {
          completion.status = kBadArg;
          break;
        }
        put_data128(completion, slot_raw_word(banks_[address], word));
        completion.uncorrectable = slot_status_[address] == kEccUncorrectable;
        completion.corrected = slot_status_[address] == kEccCorrected;
        break;
      }
      case kOpRawSlotWrite:
        completion = do_raw_slot_write(command);
        break;
      case kOpRawTcamRead: {
        unsigned word = (command.args[0] >> 16) & 7;
        if (word >= kTcamWords) {
          completion.status = kBadArg;
          break;
        }
        put_data128(completion, tcam_raw_word(tcam_[command.args[0] & 0x7F], word));
        break;
      }
      case kOpRawTcamWrite: {
        unsigned entry = command.args[0] & 0x7F;
        unsigned word = (command.args[0] >> 16) & 7;
        if (word >= kTcamWords) {
          completion.status = kBadArg;
          break;
        }
        TcamBits bits = tcam_[entry];
        set_tcam_raw_word(bits, word, arg_word128(command, 1));
        store_tcam(entry, bits);
        engine_only_ = false;
        break;
      }
      case kOpRawRangeRead: {
        const RangeCfg& cfg = ranges_[command.args[0] & 0xF];
        completion.data[0] = cfg.low | uint32_t{cfg.high} << 16;
        completion.data[1] = (cfg.field & 3) | (cfg.ref_count & 0x3FFF) << 16;
        break;
      }
      case kOpRawRangeWrite: {
        RangeCfg& cfg = ranges_[command.args[0] & 0xF];
        cfg.field = command.args[1] & 3;
        cfg.ref_count = (command.args[1] >> 16) & 0x3FFF;
        cfg.low = command.args[2] & 0xFFFF;
        cfg.high = command.args[2] >> 16;
        engine_only_ = false;
        break;
      }
      case kOpRawDirRead: {
        uint64_t word = directory_[command.args[0] & 0x1FFF];
        unsigned status = dir_status(word);
        completion.data[0] = static_cast<uint32_t>(word);
        completion.data[1] = static_cast<uint32_t>(word >> 32) & 0x7F;
        completion.data[2] = static_cast<uint32_t>(word >> kDirEntryW) & 0x7F;
        completion.uncorrectable = status == kEccUncorrectable;
        completion.corrected = status == kEccCorrected;
        break;
      }
      case kOpRawDirWrite:
        completion = do_raw_dir_write(command);
        break;
      case kOpRawLinkRead:
        completion = do_raw_link_read(command);
        break;
      case kOpRawLinkWrite:
        completion = do_raw_link_write(command);
        break;
      case kOpRawCntWrite:
        completion = do_raw_cnt_write(command);
        break;
      case kOpRawCntRead:
        completion = do_raw_cnt_read(command);
        break;
      case kOpReadAction: {
        uint64_t word = actions_[command.args[0] & 0x7FF];
        unsigned status = action_word_status(word);
        completion.data[0] = static_cast<uint32_t>(word) & 0x7FFFFFFF;
        completion.data[1] = static_cast<uint32_t>(word >> kActionW) & 0x7F;
        completion.uncorrectable = status == kEccUncorrectable;
        completion.corrected = status == kEccCorrected;
        break;
      }
      default:
        completion.status = kBadArg;
        break;
    }
  }
  completion.opcode = opcode;
  completion.tag = command.tag & 0xFF;
  return completion;
}

}  // namespace fa
