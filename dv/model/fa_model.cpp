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

Model::Model(const ModelOptions& options) : options_(options) { reset(); }

void Model::reset() {
  banks_.assign(kNumBanks * kNumBuckets * kSlotsPerBucket, SlotBits());
  slot_fields_.assign(banks_.size(), Slot::unpack(SlotBits()));
  slot_ok_.assign(banks_.size(), 1);
  tcam_.fill(TcamBits());
  tcam_fields_.fill(TcamEntry::unpack(TcamBits()));
  ranges_.fill(RangeCfg());
  parts_.fill(PartCfg());
  actions_.assign(kNumActions, 0);
  default_.fill(Action());
  fail_safe_.fill(Action());
  dscp_color_.fill(0);
  directory_.assign(kNumRules, 0);
  slot_links_.assign(kNumBanks * kNumBuckets * kSlotsPerBucket, 0);
  slot_link_known_.assign(slot_links_.size(), 0);
  tcam_links_.fill(0);
  tcam_link_known_.fill(0);
  walk_error_ = EngineError();
  counters_.assign(kNumRules, CounterPair());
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
  par_valid_ = false;
  par_more_ = false;
  par_source_ = 0;
  par_addr_ = 0;
  par_count_ = 0;
}

const SlotBits& Model::slot(unsigned bank, unsigned bucket, unsigned slot) const {
  return banks_[slot_address(bank, bucket, slot)];
}

void Model::store_slot(unsigned address, const SlotBits& bits) {
  unsigned& occupancy = bank_occ_[(address >> 10) & 7];
  occupancy -= slot_fields_[address].state != kEmpty;
  banks_[address] = bits;
  slot_fields_[address] = Slot::unpack(bits);
  slot_ok_[address] = slot_parity_ok(bits);
  occupancy += slot_fields_[address].state != kEmpty;
}

void Model::store_tcam(unsigned entry, const TcamBits& bits) {
  tcam_occ_ -= tcam_fields_[entry].state != kEmpty;
  tcam_[entry] = bits;
  tcam_fields_[entry] = TcamEntry::unpack(bits);
  tcam_occ_ += tcam_fields_[entry].state != kEmpty;
}

uint32_t Model::part_cfg_register(unsigned partition) const {
  const PartCfg& cfg = parts_[partition & 3];
  return uint32_t{cfg.enable} | (cfg.profile & 1) << 1;
}

uint32_t Model::part_pos_register(unsigned partition, unsigned k) const {
  const PartCfg& cfg = parts_[partition & 3];
  return cfg.pos[2 * (k & 7)] | uint32_t{cfg.pos[2 * (k & 7) + 1]} << 16;
}

// Parity status

void Model::record_parity(const ParityEvent& event) {
  if (!event.valid) return;
  if (par_count_ != 0xFFFFFFFFu) ++par_count_;
  if (par_valid_) {
    par_more_ = true;
    return;
  }
  par_valid_ = true;
  par_more_ = event.more;
  par_source_ = event.source;
  par_addr_ = event.addr;
}

void Model::clear_parity_status() {
  par_valid_ = false;
  par_more_ = false;
}

uint32_t Model::par_status() const {
  return uint32_t{par_valid_} | uint32_t{par_more_} << 1 | (par_source_ & 3) << 2;
}

// Slot and TCAM compare

bool Model::slot_matches(unsigned address, unsigned slot_index, const LookupKey& lkey) const {
  const Slot& slot = slot_fields_[address];
  if (slot.state != kValid) return false;

  bool even = slot_index % 2 == 0;
  const Word128& lane = (!even && lkey.profile == kIpv6) ? lkey.lane1 : lkey.lane0;
  if (lkey.profile == kIpv4) {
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

  const CommonBits& common = lkey.common;
  unsigned sport = static_cast<unsigned>(common.get(0, 16));
  unsigned dport = static_cast<unsigned>(common.get(16, 16));
  if ((sport ^ slot.sport) & top_mask16(slot.sport_len)) return false;
  if ((dport ^ slot.dport) & top_mask16(slot.dport_len)) return false;
  if (!slot.proto_any && common.get(32, 8) != slot.proto) return false;
  if ((common.get(40, 6) ^ slot.dscp) & slot.dscp_mask) return false;
  if ((common.get(46, 8) ^ slot.tcp_flags) & slot.tcp_flags_mask) return false;
  if (!slot.vlan_any && common.get(54, 12) != slot.vlan) return false;
  if ((common.get(66, 6) ^ slot.in_port) & slot.in_port_mask) return false;
  if ((common.get(72, 2) ^ slot.frag) & slot.frag_mask) return false;
  unsigned range_hit = static_cast<unsigned>(common.get(74, 16));
  return (range_hit & slot.range_req) == slot.range_req;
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

Model::Candidate Model::probe(const LookupKey& lkey, std::vector<unsigned>* failing) const {
  Candidate winner;

  // Probe slots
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

      for (unsigned s = 0; s < kSlotsPerBucket; ++s) {
        unsigned rule = slot_fields_[base + s].rule;
        bool matched = false;
        if (lkey.profile == kIpv4) {
          matched = own[s];
          if (matched && !slot_ok_[base + s]) failing->push_back(base + s);
        } else if (s % 2 == 0) {
          matched = own[s] && own[s + 1] && slot_fields_[base + s + 1].rule == rule;
          if (matched && !slot_ok_[base + s]) failing->push_back(base + s);
          if (matched && !slot_ok_[base + s + 1]) failing->push_back(base + s + 1);
        }
        if (matched && (!winner.valid || rule < winner.rule)) winner = {true, rule, slot_fields_[base + s].action};
      }
    }
  }

  // Probe the TCAM
  if (lkey.profile == kIpv4) {
    for (unsigned e = 0; e < kNumTcamEntries; ++e) {
      const TcamEntry& entry = tcam_fields_[e];
      if (entry.kind != kKindIpv4 || !tcam_matches(e, lkey, lkey.lane0)) continue;
      if (!winner.valid || entry.rule < winner.rule) winner = {true, entry.rule, entry.action};
    }
  } else {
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
  LookupKey lkey = build_lookup_key(key, ranges_);
  std::vector<unsigned> failing;
  Candidate winner = probe(lkey, &failing);

  // Form the result
  Outcome outcome;
  bool action_error = winner.valid && !action_word_parity_ok(actions_[winner.action]);
  bool slot_error = !failing.empty();
  Action carried;
  if (slot_error || action_error)
    carried = fail_safe_[lkey.profile];
  else if (winner.valid)
    carried = Action::unpack(actions_[winner.action] & 0x7FFFFFFF);
  else
    carried = default_[lkey.profile];

  outcome.result = result_from_action(carried);
  outcome.result.error = slot_error || action_error;
  outcome.result.hit = winner.valid && !outcome.result.error;
  outcome.result.rule = outcome.result.hit ? winner.rule : 0;
  outcome.policer_en = carried.policer_en;
  outcome.policer_idx = carried.policer_idx;

  if (slot_error) {
    outcome.parity = {true, failing.size() > 1 || action_error, kParSlot, failing.front()};
  } else if (action_error) {
    outcome.parity = {true, false, kParAction, winner.action};
  }
  return outcome;
}

Outcome Model::process(const Key& key, uint64_t time) {
  Outcome outcome = lookup(key);
  record_parity(outcome.parity);

  if (outcome.policer_en && options_.meter_colors) {
    unsigned pre_color = dscp_color_[key.dscp & 0x3F];
    if (pre_color == kColorNone) pre_color = kGreen;
    outcome.result.color = policers_[outcome.policer_idx & 0x3FF].meter(key.frame_len & 0x3FFF, time, pre_color);
  }

  if (outcome.result.hit && options_.count_hits) {
    outcome.counter_parity = check_counter_parity(outcome.result.rule);
    record_parity(outcome.counter_parity);
    outcome.counter_sat = count_hit(outcome.result.rule, key.frame_len & 0x3FFF);
  }
  return outcome;
}

Outcome Model::count_result(const Result& result, unsigned frame_len) {
  Outcome outcome;
  outcome.result = result;
  if (!result.hit || result.error || !options_.count_hits) return outcome;
  outcome.counter_parity = check_counter_parity(result.rule & 0x1FFF);
  record_parity(outcome.counter_parity);
  outcome.counter_sat = count_hit(result.rule & 0x1FFF, frame_len & 0x3FFF);
  return outcome;
}

ParityEvent Model::scrub(unsigned bucket) const {
  ParityEvent event;
  unsigned failures = 0;
  for (unsigned bank = 0; bank < kNumBanks; ++bank) {
    for (unsigned s = 0; s < kSlotsPerBucket; ++s) {
      unsigned address = slot_address(bank, bucket, s);
      if (slot_ok_[address]) continue;
      if (failures++ == 0) event = {true, false, kParScrub, address};
    }
  }
  event.more = failures > 1;
  return event;
}

// Counters

ParityEvent Model::check_counter_parity(unsigned rule) {
  CounterPair& pair = counters_[rule];
  if (!pair.stored_parity_bad) return ParityEvent();
  pair.parity_flag = true;
  pair.stored_parity_bad = false;
  return {true, false, kParCounter, rule};
}

bool Model::count_hit(unsigned rule, unsigned frame_len) {
  CounterPair& pair = counters_[rule];
  bool was_packets = pair.sat_packets;
  bool was_bytes = pair.sat_bytes;
  if (saturating_add(pair.packets, 1)) pair.sat_packets = true;
  if (saturating_add(pair.bytes, frame_len)) pair.sat_bytes = true;
  return (pair.sat_packets && !was_packets) || (pair.sat_bytes && !was_bytes);
}

Completion Model::do_read_counter(const Command& command, bool clear) {
  Completion completion;
  unsigned rule = command.args[0] & 0x1FFF;
  CounterPair& pair = counters_[rule];
  bool stored_bad = pair.stored_parity_bad;
  record_parity(check_counter_parity(rule));

  completion.data = {static_cast<uint32_t>(pair.packets), static_cast<uint32_t>(pair.packets >> 32),
                     static_cast<uint32_t>(pair.bytes), static_cast<uint32_t>(pair.bytes >> 32)};
  completion.sat_packets = pair.sat_packets;
  completion.sat_bytes = pair.sat_bytes;
  completion.parity = pair.parity_flag || stored_bad;
  if (clear) pair = CounterPair();
  return completion;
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
  cfg.profile = (command.args[0] >> 9) & 1;
  for (unsigned k = 0; k < 8; ++k) {
    cfg.pos[2 * k] = command.args[1 + k] & 0x1FF;
    cfg.pos[2 * k + 1] = (command.args[1 + k] >> 16) & 0x1FF;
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

Completion Model::do_raw_slot_write(const Command& command) {
  Completion completion;
  unsigned address = command.args[0] & 0x1FFF;
  unsigned word = (command.args[0] >> 16) & 3;
  bool flip = (command.args[0] >> 24) & 1;
  if (word == 3) {
    completion.status = kBadArg;
    return completion;
  }
  SlotBits bits = banks_[address];
  set_slot_raw_word(bits, word, arg_word128(command, 1));
  bits = with_good_parity(bits);
  if (flip) bits.set_bit(319, !bits.bit(319));
  store_slot(address, bits);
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
      case kOpWriteAction:
        actions_[command.args[0] & 0x7FF] =
            action_word(Action::unpack(command.args[1] & 0x7FFFFFFF), (command.args[0] >> 16) & 1);
        break;
      case kOpWriteDefault: {
        Action action = Action::unpack(command.args[1] & 0x7FFFFFFF);
        if ((command.args[0] >> 1) & 1)
          fail_safe_[command.args[0] & 1] = action;
        else
          default_[command.args[0] & 1] = action;
        break;
      }
      case kOpWriteDscpColor:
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
        completion.parity = !slot_ok_[address];
        break;
      }
      case kOpRawSlotWrite:
        completion = do_raw_slot_write(command);
        break;
      case kOpRawTcamRead:
        put_data128(completion, tcam_raw_word(tcam_[command.args[0] & 0x7F], (command.args[0] >> 16) & 3));
        break;
      case kOpRawTcamWrite: {
        unsigned entry = command.args[0] & 0x7F;
        TcamBits bits = tcam_[entry];
        set_tcam_raw_word(bits, (command.args[0] >> 16) & 3, arg_word128(command, 1));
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
        uint64_t entry = directory_[command.args[0] & 0x1FFF];
        completion.data[0] = static_cast<uint32_t>(entry);
        completion.data[1] = static_cast<uint32_t>(entry >> 32) & 0x7F;
        completion.parity = !dir_parity_ok(entry);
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
      case kOpRawCntWrite: {
        CounterPair& pair = counters_[command.args[0] & 0x1FFF];
        pair.packets = command.args[1] | uint64_t{command.args[2]} << 32;
        pair.bytes = command.args[3] | uint64_t{command.args[4]} << 32;
        pair.sat_packets = (command.args[0] >> 17) & 1;
        pair.sat_bytes = (command.args[0] >> 18) & 1;
        pair.parity_flag = false;
        pair.stored_parity_bad = (command.args[0] >> 16) & 1;
        break;
      }
      case kOpReadAction: {
        uint32_t word = actions_[command.args[0] & 0x7FF];
        completion.data[0] = word;
        completion.parity = !action_word_parity_ok(word);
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
