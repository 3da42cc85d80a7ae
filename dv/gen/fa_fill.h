// Table fill figures

#pragma once

#include <array>
#include <map>
#include <string>
#include <vector>

#include "../model/fa_model.h"

namespace fa {

// What a run of inserts in list order did, up to the first refused insert and then to the end
struct FillReport {
  unsigned rules = 0;

  // At the first refused insert
  bool refused = false;
  unsigned inserted = 0;
  unsigned refused_index = 0;
  unsigned refused_rule = 0;
  unsigned refused_profile = kIpv4;
  unsigned refused_status = kDone;
  InsertCause refused_cause = InsertCause::kNone;
  std::array<unsigned, kNumBanks> bank_occ{};
  unsigned slots = 0;
  unsigned tcam_entries = 0;
  unsigned checkers = 0;
  std::array<unsigned, kNumPartitions> largest_block{};
  std::array<unsigned, kNumPartitions> partition_rules{};
  unsigned tcam_rules = 0;
  unsigned retried = 0;
  unsigned moved_copies = 0;
  unsigned longest_path = 0;
  // Rules that went to the TCAM, by the cause that kept them out of the partitions
  std::map<InsertCause, unsigned> spills;
  // Rules by number of copies (TCAM entries for a TCAM rule, an IPv6 pair counts once)
  std::map<unsigned, unsigned> bank_copies;
  std::map<unsigned, unsigned> tcam_copies;

  // Over the whole list, when it was run to its end
  bool whole_list = false;
  std::map<InsertCause, unsigned> refusals;
  unsigned final_slots = 0;
  unsigned final_tcam_entries = 0;

  double fill_percent() const { return 100.0 * slots / (kNumBanks * kNumBuckets * kSlotsPerBucket); }
};

// Count one INSERT of the rule, with the model state after it
void tally_insert(FillReport& report, const Model& model, const Rule& rule);

// Figures of the table at its first refused insert, or at the end of a list that fits
void tally_table(FillReport& report, const Model& model);

// Largest number of copies that share one gathered value, which is one bucket pair, per partition
std::array<unsigned, kNumPartitions> largest_blocks(const Model& model);

// Program the partitions and insert the rules in list order
FillReport fill_table(const std::vector<Rule>& rules, const std::array<PartCfg, kNumPartitions>& parts,
                      unsigned range_limit = kRangeLimitDefault);

// IPv4, IPv6, MAC or reserved
const char* profile_label(unsigned profile);

// The report as lines of text
std::vector<std::string> fill_report_lines(const FillReport& report);

}  // namespace fa
