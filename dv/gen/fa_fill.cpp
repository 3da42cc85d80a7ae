// Table fill figures

#include "fa_fill.h"

#include <algorithm>

namespace fa {

std::array<unsigned, kNumPartitions> largest_blocks(const Model& model) {
  std::array<unsigned, kNumPartitions> largest{};
  for (unsigned p = 0; p < kNumPartitions; ++p) {
    std::map<unsigned, unsigned> blocks;

    // Key each copy by its bucket pair, which stands for exactly one gathered value
    for (unsigned half = 0; half < 2; ++half) {
      for (unsigned bucket = 0; bucket < kNumBuckets; ++bucket) {
        for (unsigned s = 0; s < kSlotsPerBucket; ++s) {
          Slot slot = Slot::unpack(model.slot(2 * p + half, bucket, s));
          if (slot.state == kEmpty || slot.kind == kKindIpv6Second) continue;
          unsigned pair = half ? slot.alt_bucket << 8 | bucket : bucket << 8 | slot.alt_bucket;
          ++blocks[pair];
        }
      }
    }
    for (const auto& entry : blocks) largest[p] = std::max(largest[p], entry.second);
  }
  return largest;
}

void tally_table(FillReport& report, const Model& model) {
  report.slots = 0;
  for (unsigned bank = 0; bank < kNumBanks; ++bank) {
    report.bank_occ[bank] = model.bank_occupancy(bank);
    report.slots += report.bank_occ[bank];
  }
  report.tcam_entries = model.tcam_occupancy();
  report.checkers = 0;
  for (unsigned i = 0; i < kNumRanges; ++i) report.checkers += model.range(i).ref_count > 0;
  report.largest_block = largest_blocks(model);
}

void tally_insert(FillReport& report, const Model& model, const Rule& rule) {
  const InsertTrace& trace = model.last_insert();
  unsigned index = report.rules++;

  // Count refusals over the whole list
  if (trace.status != kDone) {
    ++report.refusals[trace.refusal];
    if (report.refused) return;
    report.refused = true;
    report.refused_index = index;
    report.refused_rule = rule.number;
    report.refused_profile = rule.profile;
    report.refused_status = trace.status;
    report.refused_cause = trace.refusal;
    tally_table(report, model);
    return;
  }
  if (report.refused) return;

  // Count the placement of an insert before the first refusal
  ++report.inserted;
  report.retried += trace.retried;
  report.moved_copies += trace.total_moves;
  report.longest_path = std::max(report.longest_path, trace.max_moves);
  if (trace.where == InsertWhere::kPartition) {
    ++report.partition_rules[trace.partition % kNumPartitions];
    ++report.bank_copies[trace.copies];
  } else if (trace.where == InsertWhere::kTcam) {
    ++report.tcam_rules;
    ++report.tcam_copies[trace.copies];
    ++report.spills[trace.spill];
  }
}

FillReport fill_table(const std::vector<Rule>& rules, const std::array<PartCfg, kNumPartitions>& parts,
                      unsigned range_limit) {
  FillReport report;
  Model model;
  model.set_range_limit(range_limit);
  for (unsigned p = 0; p < kNumPartitions; ++p) model.execute(cmd_setup_partition(p, parts[p]));

  // Insert every rule, noting the first one refused
  for (const Rule& rule : rules) {
    model.execute(cmd_insert(rule));
    tally_insert(report, model, rule);
  }
  if (!report.refused) tally_table(report, model);
  for (unsigned bank = 0; bank < kNumBanks; ++bank) report.final_slots += model.bank_occupancy(bank);
  report.final_tcam_entries = model.tcam_occupancy();
  report.whole_list = true;
  return report;
}

const char* profile_label(unsigned profile) {
  static const char* const labels[] = {"IPv4", "IPv6", "MAC", "reserved"};
  return labels[profile & 3];
}

std::vector<std::string> fill_report_lines(const FillReport& report) {
  std::vector<std::string> lines;
  char text[512];
  auto add = [&](const std::string& line) { lines.push_back(line); };
  const double slots = kNumBanks * kNumBuckets * kSlotsPerBucket;

  // First refusal and the table at that point
  if (report.refused) {
    std::snprintf(text, sizeof text, "first refused insert: list index %u, rule %u (%s), %s, %s", report.refused_index,
                  report.refused_rule, profile_label(report.refused_profile), status_name(report.refused_status),
                  cause_name(report.refused_cause));
    add(text);
  } else {
    add("no insert refused");
  }
  std::snprintf(text, sizeof text, "%u rules in, %u slots in use (%.1f%%), %u TCAM entries, %u range checkers",
                report.inserted, report.slots, 100.0 * report.slots / slots, report.tcam_entries, report.checkers);
  add(text);
  std::string line = "BANK_OCC";
  for (unsigned occupancy : report.bank_occ) line += " " + std::to_string(occupancy);
  add(line);
  line = "rules per partition";
  for (unsigned count : report.partition_rules) line += " " + std::to_string(count);
  line += ", largest block per partition";
  for (unsigned block : report.largest_block) line += " " + std::to_string(block);
  add(line);

  // Where the rules went
  line = "TCAM rules " + std::to_string(report.tcam_rules) + ":";
  for (const auto& entry : report.spills)
    line += " " + std::to_string(entry.second) + " " + cause_name(entry.first) + ",";
  std::snprintf(text, sizeof text, " %u retried with a range checker, %u copies moved, longest path %u",
                report.retried, report.moved_copies, report.longest_path);
  add(line + text);
  line = "copies per bank rule:";
  for (const auto& entry : report.bank_copies)
    line += " " + std::to_string(entry.first) + "x" + std::to_string(entry.second);
  add(line);
  line = "entries per TCAM rule:";
  for (const auto& entry : report.tcam_copies)
    line += " " + std::to_string(entry.first) + "x" + std::to_string(entry.second);
  add(line);

  // Whole list
  if (report.whole_list) {
    std::snprintf(text, sizeof text, "whole list of %u rules: %u slots (%.1f%%) and %u TCAM entries at the end, refusals:",
                  report.rules, report.final_slots, 100.0 * report.final_slots / slots, report.final_tcam_entries);
    line = text;
    if (report.refusals.empty()) line += " none";
    for (const auto& entry : report.refusals)
      line += " " + std::to_string(entry.second) + " " + cause_name(entry.first) + ",";
    add(line);
  }
  return lines;
}

}  // namespace fa
