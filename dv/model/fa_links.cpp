// Rule directory, copy links, delete and modify action

#include <algorithm>

#include "fa_model.h"

namespace fa {

namespace {

constexpr uint64_t kDirEntryMask = (uint64_t{1} << kDirEntryW) - 1;
constexpr uint64_t kDirWordMask = (uint64_t{1} << kDirWordW) - 1;
constexpr uint64_t kLinkWordMask = (uint64_t{1} << kLinkWordW) - 1;
constexpr uint32_t kLinkFieldMask = (1u << kLinkW) - 1;
constexpr unsigned kNone = ~0u;

constexpr unsigned kStatesPending = 1u << kPending;
constexpr unsigned kStatesValid = 1u << kValid;

bool uncorrectable(unsigned status) { return status == kEccUncorrectable; }

// A walk of delete or modify action that found the entry failing has written nothing
Completion entry_failed(Completion completion, unsigned rule) {
  completion.status = kEcc;
  completion.data[0] = EngineError{true, kErrDirectory, rule & 0x1FFF}.data();
  return completion;
}

}  // namespace

// Directory entry and link word formats

uint64_t DirEntry::pack() const {
  return uint64_t(copies & 0x7F) << kDirCopiesLsb | uint64_t(len_range & 0x1F) << kDirLenRangeLsb |
         uint64_t(dport_range & 0x1F) << kDirDportRangeLsb | uint64_t(sport_range & 0x1F) << kDirSportRangeLsb |
         uint64_t(head & 0x3FFF) << kDirHeadLsb | uint64_t(profile & 3) << kDirProfileLsb | uint64_t{used};
}

DirEntry DirEntry::unpack(uint64_t bits) {
  DirEntry entry;
  entry.copies = (bits >> kDirCopiesLsb) & 0x7F;
  entry.len_range = (bits >> kDirLenRangeLsb) & 0x1F;
  entry.dport_range = (bits >> kDirDportRangeLsb) & 0x1F;
  entry.sport_range = (bits >> kDirSportRangeLsb) & 0x1F;
  entry.head = (bits >> kDirHeadLsb) & 0x3FFF;
  entry.profile = (bits >> kDirProfileLsb) & 3;
  entry.used = bits & 1;
  return entry;
}

uint32_t Link::pack() const {
  return uint32_t{next_valid} << 27 | (next & 0x1FFF) << 14 | uint32_t{prev_valid} << 13 |
         (prev & 0x1FFF);
}

Link Link::unpack(uint32_t bits) {
  Link link;
  link.next_valid = (bits >> 27) & 1;
  link.next = (bits >> 14) & 0x1FFF;
  link.prev_valid = (bits >> 13) & 1;
  link.prev = bits & 0x1FFF;
  return link;
}

// Stored words

uint64_t Model::link(const CopyAddr& copy) const {
  return copy.tcam ? tcam_links_[copy.addr & 0x7F] : slot_links_[copy.addr & 0x1FFF];
}

uint32_t Model::link_data(const CopyAddr& copy, unsigned* status) const {
  if (copy.tcam) {
    if (status) *status = kEccClean;
    return tcam_links_[copy.addr & 0x7F] & kLinkFieldMask;
  }
  unsigned found = kEccClean;
  uint64_t word = ecc_decode64(kCodeLink, slot_links_[copy.addr & 0x1FFF], &found);
  if (status) *status = found;
  return static_cast<uint32_t>(word) & kLinkFieldMask;
}

uint64_t Model::directory_entry(unsigned rule) const {
  return ecc_decode64(kCodeDir, directory_[rule & 0x1FFF], nullptr) & kDirEntryMask;
}

bool Model::link_known(const CopyAddr& copy) const {
  return copy.tcam ? tcam_link_known_[copy.addr & 0x7F] : slot_link_known_[copy.addr & 0x1FFF];
}

// A slot's or TCAM entry's link word keeps whatever was written last, zero after the
// initialization
bool Model::link_readable(const CopyAddr& copy) const { return link_known(copy); }

void Model::store_link(const CopyAddr& copy, uint64_t bits, bool known) {
  if (copy.tcam) {
    tcam_links_[copy.addr & 0x7F] = static_cast<uint32_t>(bits) & kLinkFieldMask;
    tcam_link_known_[copy.addr & 0x7F] = known;
  } else {
    slot_links_[copy.addr & 0x1FFF] = bits & kLinkWordMask;
    slot_link_known_[copy.addr & 0x1FFF] = known;
  }
}

void Model::store_directory(unsigned rule, const DirEntry& entry) {
  directory_[rule & 0x1FFF] = dir_word(entry.pack());
}

// List walks

bool Model::copy_of_rule(unsigned rule, unsigned profile, const CopyAddr& copy, unsigned states) const {
  // An entry of profile 3 names no kind, so no copy is the rule's
  bool pair = profile == kIpv6;
  if (profile == kReserved) return false;
  if (copy.tcam && copy.addr >= kNumTcamEntries) return false;
  if (pair && (copy.addr & 1)) return false;

  // Compare state, kind and rule number as decoded, whatever the status
  auto holds = [&](unsigned index, unsigned kind) {
    unsigned state = copy.tcam ? tcam_fields_[index].state : slot_fields_[index].state;
    unsigned held_kind = copy.tcam ? tcam_fields_[index].kind : slot_fields_[index].kind;
    unsigned held_rule = copy.tcam ? tcam_fields_[index].rule : slot_fields_[index].rule;
    return ((states >> state) & 1) && held_kind == kind && held_rule == rule;
  };
  if (!pair) return holds(copy.addr, profile == kMac ? kKindMac : kKindIpv4);
  return holds(copy.addr, kKindIpv6First) && holds(copy.addr + 1, kKindIpv6Second);
}

Model::ListWalk Model::walk_list(unsigned rule, const DirEntry& entry, unsigned states) const {
  ListWalk walk;
  CopyAddr copy{((entry.head >> 13) & 1) != 0, entry.head & 0x1FFF};
  for (unsigned visited = 0; visited < entry.copies; ++visited) {
    // Check the copy before its link, which is trusted only for a copy of the rule
    if (!copy_of_rule(rule, entry.profile, copy, states)) {
      walk.error = {true, kErrMismatch, copy.addr};
      return walk;
    }
    unsigned status = kEccClean;
    uint32_t word = link_data(copy, &status);
    if (!link_known(copy)) walk.unknown_link = true;
    if (uncorrectable(status)) {
      walk.error = {true, kErrLink, copy.addr};
      return walk;
    }

    // Check the list's form: no previous copy at the head, each later one pointing back, and
    // a next copy exactly up to the entry's count
    Link found = Link::unpack(word);
    bool last = visited + 1 == entry.copies;
    bool back = visited == 0 ? !found.prev_valid : found.prev_valid && found.prev == walk.copies.back().addr;
    if (!back || found.next_valid == last) {
      walk.error = {true, kErrMismatch, copy.addr};
      return walk;
    }
    walk.copies.push_back(copy);
    if (last) break;
    copy.addr = found.next;
  }
  return walk;
}

std::vector<CopyAddr> Model::linked_copies(unsigned rule, EngineError* error) const {
  DirEntry entry = DirEntry::unpack(directory_entry(rule));
  ListWalk walk;
  if (entry.used) walk = walk_list(rule & 0x1FFF, entry, kStatesValid);
  if (error) *error = walk.error;
  return walk.copies;
}

// Copy list during an insert

void Model::open_directory(unsigned rule, unsigned profile) {
  DirEntry entry;
  entry.used = true;
  entry.profile = profile;
  store_directory(rule, entry);
  copy_lists_[rule & 0x1FFF].clear();
}

// Put a placed copy at the head of the list. A failing entry stops the insert and leaves the
// copy where it was written, with no link word.
void Model::link_new_copy(unsigned rule, const CopyAddr& copy) {
  if (uncorrectable(dir_status(directory_[rule & 0x1FFF]))) {
    dir_failed_ = true;
    engine_only_ = false;
    return;
  }
  copy_lists_[rule & 0x1FFF].push_back(copy);
  DirEntry entry = DirEntry::unpack(directory_entry(rule));
  Link fresh;
  if (entry.copies > 0) {
    CopyAddr head{((entry.head >> 13) & 1) != 0, entry.head & 0x1FFF};
    fresh.next_valid = true;
    fresh.next = head.addr;
    // Patch the old head's link only when it decodes
    unsigned status = kEccClean;
    uint32_t word = link_data(head, &status);
    if (!uncorrectable(status)) {
      Link old = Link::unpack(word);
      old.prev_valid = true;
      old.prev = copy.addr;
      store_link(head, copy.tcam ? old.pack() : link_word(old.pack()));
    } else {
      engine_only_ = false;
    }
  }
  store_link(copy, copy.tcam ? fresh.pack() : link_word(fresh.pack()));
  entry.head = copy.encode();
  entry.copies += 1;
  store_directory(rule, entry);

  // Apply an armed upset to a copy's link word
  if (link_upset_armed_ && entry.copies == link_upset_after_) {
    link_upset_armed_ = false;
    const std::vector<CopyAddr>& list = copy_lists_[rule & 0x1FFF];
    if (link_upset_copy_ < list.size() && !list[link_upset_copy_].tcam) {
      upset_link(list[link_upset_copy_].addr, link_upset_bit_);
    }
  }

  // Apply an armed upset to the entry
  if (dir_upset_armed_ && entry.copies == dir_upset_after_) {
    dir_upset_armed_ = false;
    upset_directory(rule, dir_upset_bit_);
    engine_only_ = false;
  }
}

// Point the list at a copy's new place. A failing moved word is carried bit for bit but stops
// every other list write, since its neighbours cannot be trusted. A neighbour is written only
// when its own good link still points back at the old address, so a stale pointer never reaches
// a slot that has since joined another list.
void Model::follow_move(unsigned rule, const CopyAddr& from, const CopyAddr& to) {
  for (CopyAddr& copy : copy_lists_[rule & 0x1FFF]) {
    if (copy != from) continue;
    copy = to;
    break;
  }

  // Carry the moved word, a failing one with its stored check bits and a good one re-encoded
  unsigned moved_status = kEccClean;
  uint32_t moved = link_data(from, &moved_status);
  if (uncorrectable(moved_status)) {
    store_link(to, link(from), link_known(from));
    engine_only_ = false;
    return;
  }
  store_link(to, link_word(moved), link_known(from));
  if (!link_known(from)) return;

  // Patch the neighbours whatever the directory entry holds
  Link carried = Link::unpack(moved);
  auto patch = [&](unsigned address, bool previous) {
    CopyAddr neighbour{false, address};
    unsigned status = kEccClean;
    uint32_t word = link_data(neighbour, &status);
    Link found = Link::unpack(word);
    bool back = previous ? found.next_valid && found.next == from.addr : found.prev_valid && found.prev == from.addr;
    if (!link_known(neighbour) || uncorrectable(status) || !back) {
      engine_only_ = false;
      return;
    }
    if (previous) {
      found.next_valid = true;
      found.next = to.addr;
    } else {
      found.prev_valid = true;
      found.prev = to.addr;
    }
    store_link(neighbour, link_word(found.pack()));
  };
  if (carried.prev_valid) patch(carried.prev, true);
  if (carried.next_valid) patch(carried.next, false);

  // Point the head only from a good, installed entry that names the old slot
  uint64_t word = directory_[rule & 0x1FFF];
  DirEntry entry = DirEntry::unpack(directory_entry(rule));
  bool names_old = entry.head == from.encode();
  if (uncorrectable(dir_status(word))) {
    engine_only_ = false;
  } else if (entry.used && entry.copies > 0 && names_old) {
    entry.head = to.encode();
    store_directory(rule, entry);
  } else if (!carried.prev_valid) {
    engine_only_ = false;
  }
}

// Read the rule's entry at the start of a walk over its copy list, after an armed upset that lands
// just before. A failing entry stops the command where it stands, with the entry, the checkers
// and the copies kept, because the entry that names them cannot be trusted.
bool Model::start_walk(unsigned rule, DirEntry* entry) {
  if (walk_upset_armed_ && walks_ == walk_upset_index_) {
    walk_upset_armed_ = false;
    upset_directory(rule, walk_upset_bit_);
  }
  ++walks_;
  uint64_t word = directory_[rule & 0x1FFF];
  *entry = DirEntry::unpack(directory_entry(rule));
  if (!uncorrectable(dir_status(word))) return true;
  dir_failed_ = true;
  engine_only_ = false;
  return false;
}

void Model::arm_walk_upset(unsigned walk, unsigned entry_bit) {
  walk_upset_armed_ = true;
  walk_upset_index_ = walk;
  walk_upset_bit_ = entry_bit % kDirWordW;
}

// Clear the copies of the list from the head. A copy whose only fault is an uncorrectable slot is
// cleared too, and the walk stops at a copy that fails the link or mismatch check. A LINK or
// MISMATCH error is reported before the lowest failing slot.
EngineError Model::clean_up_copies(unsigned rule, bool pair, unsigned states) {
  DirEntry entry;
  if (!start_walk(rule, &entry)) return {true, kErrDirectory, rule & 0x1FFF};
  ListWalk walk = walk_list(rule, entry, states);
  unsigned failing = kNone;
  for (const CopyAddr& copy : walk.copies) {
    if (!copy.tcam) {
      for (unsigned half = 0; half < (pair ? 2u : 1u); ++half)
        if (uncorrectable(slot_status_[copy.addr + half])) failing = std::min(failing, copy.addr + half);
    }
    clear_copy(copy, pair);
  }
  EngineError error = walk.error;
  if (error.met)
    engine_only_ = false;
  else if (failing != kNone)
    error = {true, kErrSlot, failing};

  // Keep in the engine's view only what the walk left behind
  std::vector<CopyAddr>& list = copy_lists_[rule & 0x1FFF];
  std::vector<CopyAddr> left;
  for (const CopyAddr& copy : list)
    if (std::find(walk.copies.begin(), walk.copies.end(), copy) == walk.copies.end()) left.push_back(copy);
  list = left;
  entry.copies = walk.error.met ? entry.copies : 0;
  entry.head = walk.error.met ? entry.head : 0;
  store_directory(rule, entry);
  return error;
}

// Check the list of a placed rule before any copy turns valid, and give the copies in list
// order from the head
EngineError Model::check_placed(unsigned rule, bool pair, std::vector<CopyAddr>* order) {
  DirEntry entry;
  order->clear();
  if (!start_walk(rule, &entry)) return {true, kErrDirectory, rule & 0x1FFF};
  ListWalk walk = walk_list(rule, entry, 1u << kPending);
  *order = walk.copies;
  if (walk.error.met) return walk.error;
  unsigned failing = kNone;
  for (const CopyAddr& copy : walk.copies) {
    if (copy.tcam) continue;
    for (unsigned half = 0; half < (pair ? 2u : 1u); ++half)
      if (uncorrectable(slot_status_[copy.addr + half])) failing = std::min(failing, copy.addr + half);
  }
  return failing == kNone ? EngineError() : EngineError{true, kErrSlot, failing};
}

// Range checkers

bool Model::checker_available(unsigned field, uint16_t low, uint16_t high) const {
  for (const RangeCfg& cfg : ranges_) {
    if (cfg.ref_count == 0) return true;
    if (cfg.ref_count < 0x3FFF && cfg.field == field && cfg.low == low && cfg.high == high) return true;
  }
  return false;
}

// Delete and modify action

Completion Model::do_delete(const Command& command) {
  Completion completion;
  unsigned rule = command.args[0] & 0x1FFF;
  uint64_t word = directory_[rule];
  DirEntry entry = DirEntry::unpack(directory_entry(rule));
  if (uncorrectable(dir_status(word))) {
    pass_upset_armed_ = false;
    completion.status = kEcc;
    completion.data[0] = EngineError{true, kErrDirectory, rule}.data();
    return completion;
  }
  if (!entry.used) {
    pass_upset_armed_ = false;
    completion.status = kRuleNotFound;
    return completion;
  }

  // Check every copy before writing any
  walks_ = 0;
  if (!start_walk(rule, &entry)) return entry_failed(completion, rule);
  ListWalk walk = walk_list(rule, entry, kStatesValid);
  completion.unpredictable = walk.unknown_link;
  if (walk.error.met) {
    pass_upset_armed_ = false;
    completion.status = kEcc;
    completion.data[0] = walk.error.data();
    return completion;
  }
  bool pair = entry.profile == kIpv6;
  apply_pass_upset(walk, pair);
  if (!start_walk(rule, &entry)) return entry_failed(completion, rule);

  // Clear every copy, uncorrectable or not, each checked again first
  unsigned failing = kNone;
  for (size_t i = 0; i < walk.copies.size(); ++i) {
    const CopyAddr& copy = walk.copies[i];
    EngineError again = check_copy_again(rule, entry.profile, walk, i);
    if (again.met) {
      // Stop with the entry, the checkers and the rest of the list as they are
      engine_only_ = false;
      std::vector<CopyAddr>& list = copy_lists_[rule];
      for (size_t j = 0; j < i; ++j) list.erase(std::remove(list.begin(), list.end(), walk.copies[j]), list.end());
      completion.status = kEcc;
      completion.data[0] = again.data();
      return completion;
    }
    if (!copy.tcam) {
      for (unsigned half = 0; half < (pair ? 2u : 1u); ++half)
        if (uncorrectable(slot_status_[copy.addr + half])) failing = std::min(failing, copy.addr + half);
    }
    clear_copy(copy, pair);
  }
  if (failing != kNone) {
    completion.status = kEcc;
    completion.data[0] = EngineError{true, kErrSlot, failing}.data();
  }

  // Free the entry and release its checkers
  for (unsigned ref : {entry.sport_range, entry.dport_range, entry.len_range})
    if (ref & 0x10) release_checker(ref & 0xF);
  directory_[rule] = 0;
  copy_lists_[rule].clear();
  installed_.erase(rule);
  after_engine_command();
  return completion;
}

Completion Model::do_modify_action(const Command& command) {
  Completion completion;
  unsigned rule = command.args[0] & 0x1FFF;
  unsigned action = (command.args[0] >> 16) & 0x7FF;
  uint64_t word = directory_[rule];
  DirEntry entry = DirEntry::unpack(directory_entry(rule));
  if (uncorrectable(dir_status(word))) {
    pass_upset_armed_ = false;
    completion.status = kEcc;
    completion.data[0] = EngineError{true, kErrDirectory, rule}.data();
    return completion;
  }
  if (!entry.used) {
    pass_upset_armed_ = false;
    completion.status = kRuleNotFound;
    return completion;
  }

  walks_ = 0;
  if (!start_walk(rule, &entry)) return entry_failed(completion, rule);
  ListWalk walk = walk_list(rule, entry, kStatesValid);
  completion.unpredictable = walk.unknown_link;
  if (walk.error.met) {
    pass_upset_armed_ = false;
    completion.status = kEcc;
    completion.data[0] = walk.error.data();
    return completion;
  }
  bool pair = entry.profile == kIpv6;
  apply_pass_upset(walk, pair);
  if (!start_walk(rule, &entry)) return entry_failed(completion, rule);

  unsigned halves = pair ? 2 : 1;
  unsigned failing = kNone;
  for (size_t i = 0; i < walk.copies.size(); ++i) {
    const CopyAddr& copy = walk.copies[i];
    EngineError again = check_copy_again(rule, entry.profile, walk, i);
    if (again.met) {
      engine_only_ = false;
      completion.status = kEcc;
      completion.data[0] = again.data();
      return completion;
    }

    // Rewrite TCAM copies, which carry no code
    if (copy.tcam) {
      for (unsigned half = 0; half < halves; ++half) {
        unsigned index = (copy.addr + half) & 0x7F;
        TcamBits bits = tcam_[index];
        bits.put(359, 11, action);
        store_tcam(index, bits);
      }
      continue;
    }

    // Skip a slot copy with a failing half
    unsigned first_bad = kNone;
    for (unsigned half = 0; half < halves; ++half)
      if (uncorrectable(slot_status_[copy.addr + half])) first_bad = std::min(first_bad, copy.addr + half);
    if (first_bad != kNone) {
      failing = std::min(failing, first_bad);
      continue;
    }
    for (unsigned half = 0; half < halves; ++half) {
      SlotBits bits = slot_data_[copy.addr + half];
      bits.put(285, 11, action);
      write_slot(copy.addr + half, bits);
    }
  }

  if (failing != kNone) {
    completion.status = kEcc;
    completion.data[0] = EngineError{true, kErrSlot, failing}.data();
  }
  auto found = installed_.find(rule);
  if (found != installed_.end()) found->second.action = action;
  after_engine_command();
  return completion;
}

// Check one copy of a walk again before the write pass changes it, as the check pass did
EngineError Model::check_copy_again(unsigned rule, unsigned profile, const ListWalk& walk, size_t index) const {
  const CopyAddr& copy = walk.copies[index];
  if (!copy_of_rule(rule, profile, copy, kStatesValid)) return {true, kErrMismatch, copy.addr};
  unsigned status = kEccClean;
  uint32_t word = link_data(copy, &status);
  if (uncorrectable(status)) return {true, kErrLink, copy.addr};
  Link found = Link::unpack(word);
  bool last = index + 1 == walk.copies.size();
  bool back = index == 0 ? !found.prev_valid : found.prev_valid && found.prev == walk.copies[index - 1].addr;
  if (!back || found.next_valid == last) return {true, kErrMismatch, copy.addr};
  return EngineError();
}

void Model::apply_pass_upset(const ListWalk& walk, bool pair) {
  if (!pass_upset_armed_) return;
  pass_upset_armed_ = false;
  if (pass_upset_copy_ >= walk.copies.size() || walk.copies[pass_upset_copy_].tcam) return;
  if (pass_upset_link_) {
    upset_link(walk.copies[pass_upset_copy_].addr, pass_upset_bit_);
    return;
  }
  unsigned target = walk.copies[pass_upset_copy_].addr + (pass_upset_bit_ >= kSlotW && pair ? 1 : 0);
  SlotBits bits = banks_[target];
  flip_slot_bits(bits, pass_upset_bit_ % kSlotW);
  store_slot(target, bits);
  engine_only_ = false;
}

void Model::arm_pass_upset(unsigned copy_index, unsigned slot_bit, bool link) {
  pass_upset_armed_ = true;
  pass_upset_link_ = link;
  pass_upset_copy_ = copy_index;
  pass_upset_bit_ = slot_bit % (2 * kSlotW);
}

void Model::upset_slot(unsigned address, unsigned slot_bit) {
  SlotBits bits = banks_[address & 0x1FFF];
  flip_slot_bits(bits, slot_bit % kSlotW);
  store_slot(address & 0x1FFF, bits);
  engine_only_ = false;
}

// Invert the bit and, for a wider upset, the covered bits after it
void Model::flip_slot_bits(SlotBits& bits, unsigned slot_bit) const {
  unsigned bit = slot_bit % kSlotW;
  for (unsigned flipped = 0; flipped < upset_bits_;) {
    bool covered = !(bit >= 250 && bit < 256) && bit != 308 && bit != 309;
    if (covered || flipped == 0) {
      bits.set_bit(bit, !bits.bit(bit));
      ++flipped;
    }
    bit = (bit + 1) % kSlotW;
  }
}

void Model::upset_link(unsigned address, unsigned link_bit) {
  for (unsigned i = 0; i < upset_bits_; ++i) slot_links_[address & 0x1FFF] ^= uint64_t{1} << ((link_bit + i) % kLinkWordW);
  engine_only_ = false;
}

void Model::upset_directory(unsigned rule, unsigned entry_bit) {
  for (unsigned i = 0; i < upset_bits_; ++i) directory_[rule & 0x1FFF] ^= uint64_t{1} << ((entry_bit + i) % kDirWordW);
  engine_only_ = false;
}

// Raw directory and link commands

Completion Model::do_raw_dir_write(const Command& command) {
  Completion completion;
  uint64_t entry = command.args[1] | uint64_t(command.args[2] & 0x7F) << 32;
  bool raw = (command.args[0] >> 24) & 1;
  directory_[command.args[0] & 0x1FFF] =
      raw ? (entry | uint64_t(command.args[3] & 0x7F) << kDirEntryW) & kDirWordMask : dir_word(entry);
  engine_only_ = false;
  return completion;
}

Completion Model::do_raw_link_read(const Command& command) const {
  Completion completion;
  bool tcam = (command.args[0] >> 15) & 1;
  CopyAddr copy{tcam, command.args[0] & (tcam ? 0x7Fu : 0x1FFFu)};
  uint64_t word = link(copy);
  unsigned status = tcam ? unsigned{kEccClean} : link_status(word);
  completion.data[0] = static_cast<uint32_t>(word) & kLinkFieldMask;
  completion.data[1] = tcam ? 0 : static_cast<uint32_t>(word >> kLinkW) & 0x7F;
  completion.uncorrectable = uncorrectable(status);
  completion.corrected = status == kEccCorrected;
  completion.unpredictable = !link_readable(copy);
  return completion;
}

Completion Model::do_raw_link_write(const Command& command) {
  Completion completion;
  bool tcam = (command.args[0] >> 15) & 1;
  CopyAddr copy{tcam, command.args[0] & (tcam ? 0x7Fu : 0x1FFFu)};
  uint32_t bits = command.args[1] & kLinkFieldMask;
  bool raw = (command.args[0] >> 24) & 1;
  if (tcam)
    store_link(copy, bits);
  else if (raw)
    store_link(copy, bits | uint64_t(command.args[2] & 0x7F) << kLinkW);
  else
    store_link(copy, link_word(bits));
  engine_only_ = false;
  return completion;
}

}  // namespace fa
