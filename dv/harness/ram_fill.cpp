// Macro contents for the testbench

#include "ram_fill.h"

#include <map>
#include <string>

#include "Vfa_acl_top__Dpi.h"
#include "svdpi.h"

namespace {

using ScopeMap = std::map<std::string, svScope>;

enum Macro { kBank, kWide, kNarrow, kRegfile, kMacros };

ScopeMap& scopes(Macro macro) {
  static ScopeMap maps[kMacros];
  return maps[macro];
}

void remember(Macro macro) {
  svScope scope = svGetScope();
  scopes(macro)[svGetNameFromScope(scope)] = scope;
}

}  // namespace

void fa_ram_fill_register_fakeram7_256x256() { remember(kBank); }
void fa_ram_fill_register_fakeram7_64x256() { remember(kWide); }
void fa_ram_fill_register_fakeram7_2048x39() { remember(kNarrow); }
void fa_ram_fill_register_fakeregfile_128x64() { remember(kRegfile); }

namespace tb {

unsigned fillMacros(uint64_t seed) {
  using Fill = void (*)(int unsigned);
  const Fill fills[kMacros] = {fa_ram_fill_fakeram7_256x256, fa_ram_fill_fakeram7_64x256,
                               fa_ram_fill_fakeram7_2048x39, fa_ram_fill_fakeregfile_128x64};
  unsigned filled = 0;
  uint64_t state = seed * 0x9e3779b97f4a7c15ull + 0x632be59bd9b4e019ull;
  for (unsigned macro = 0; macro < kMacros; ++macro) {
    for (const auto& entry : scopes(Macro(macro))) {
      // Give each instance a seed of its own, never 0 unless zeros are asked for
      state ^= state >> 29;
      state *= 0xbf58476d1ce4e5b9ull;
      uint32_t own = uint32_t(state >> 32) | 1u;
      svSetScope(entry.second);
      fills[macro](seed == 0 ? 0 : own);
      ++filled;
    }
  }
  return filled;
}

}  // namespace tb
