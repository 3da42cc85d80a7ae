// Table plan for a rule list

#pragma once

#include <array>
#include <vector>

#include "fa_model.h"

namespace fa {

// What software programs before it inserts a rule list
struct TablePlan {
  std::array<PartCfg, kNumPartitions> parts{};
  unsigned range_limit = kRangeLimitDefault;
};

// Lowest RANGE_LIMIT at which the distinct ranges that the list puts on checkers leave a few
// checkers free for the engine's retries
unsigned choose_range_limit(const std::vector<Rule>& rules);

// RANGE_LIMIT by choose_range_limit and the partitions by plan_partitions at that limit
TablePlan plan_table(const std::vector<Rule>& rules);

}  // namespace fa
