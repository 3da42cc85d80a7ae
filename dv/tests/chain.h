// Four-move relocation chain

#pragma once

#include <vector>

#include "place.h"

namespace tb {
namespace chain {

// Chain buckets, a in the even bank and b in the odd bank, and the anchor bucket of both
inline constexpr unsigned kAnchor = 200;
inline constexpr unsigned kA0 = 10;
inline constexpr unsigned kB0 = 20;
inline constexpr unsigned kB1 = 21;
inline constexpr unsigned kA2 = 12;
inline constexpr unsigned kB3 = 23;
inline constexpr unsigned kA4 = 14;
inline constexpr unsigned kB5 = 25;

struct Chain {
  std::vector<unsigned> movers;
};

// Build a0 -> b1 -> a2 -> b3 -> a4, where each full bucket holds one resident that leads on
// and residents below it whose alternate bucket is already on the path. A new copy for a0
// and b0 then needs four moves when a4 has room, and five when a4 is full and b5 has room.
inline Chain buildChain(place::Layout& layout, bool fullEnd) {
  Chain chain;
  if (fullEnd) {
    layout.put(kA4, kB5, 0);
    for (unsigned i = 0; i < 3; ++i) layout.put(kA4, kAnchor, 0);
  }

  // Fill b3, a2, b1, a0 and b0 in that order, the leading resident last in each
  layout.put(kA0, kB3, 1);
  layout.put(kA2, kB3, 1);
  layout.put(kA2, kB3, 1);
  chain.movers.push_back(layout.put(kA4, kB3, 1).number);
  layout.put(kA2, kB0, 0);
  layout.put(kA2, kB1, 0);
  layout.put(kA2, kB1, 0);
  chain.movers.push_back(layout.put(kA2, kB3, 0).number);
  for (unsigned i = 0; i < 3; ++i) layout.put(kA0, kB1, 1);
  chain.movers.push_back(layout.put(kA2, kB1, 1).number);
  for (unsigned i = 0; i < 3; ++i) layout.put(kA0, kB0, 0);
  chain.movers.push_back(layout.put(kA0, kB1, 0).number);
  for (unsigned i = 0; i < 4; ++i) layout.put(kA0, kB0, 1);
  return chain;
}

inline void readChain(Env& env, unsigned partition) {
  for (unsigned bucket : {kA0, kA2, kA4}) place::readBucket(env, 2 * partition, bucket);
  for (unsigned bucket : {kB0, kB1, kB3, kB5}) place::readBucket(env, 2 * partition + 1, bucket);
}

}  // namespace chain
}  // namespace tb
