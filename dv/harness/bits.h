// Wide bit vectors

#pragma once

#include <cstdint>
#include <vector>

// Little-endian vector of 32-bit words, bit 0 in word 0
class WideBits {
 public:
  explicit WideBits(unsigned width) : words_((width + 31) / 32, 0) {}

  const std::vector<uint32_t>& words() const { return words_; }

  void setBit(unsigned pos, bool value) {
    uint32_t mask = 1u << (pos % 32);
    if (value) {
      words_[pos / 32] |= mask;
    } else {
      words_[pos / 32] &= ~mask;
    }
  }

  void set(unsigned lo, unsigned count, uint64_t value) {
    for (unsigned i = 0; i < count; ++i) setBit(lo + i, (value >> i) & 1u);
  }

 private:
  std::vector<uint32_t> words_;
};
