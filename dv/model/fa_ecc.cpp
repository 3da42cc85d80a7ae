// SECDED codes and stored word formats

#include <array>
#include <cstdio>
#include <stdexcept>
#include <string>
#include <vector>

#include "fa_ecc_matrix.h"
#include "fa_model.h"

namespace fa {

namespace {

const EccCode kCodes[] = {
    {kEccSlotDataW, kEccSlotCheckW, kEccSlotColumns},
    {kEccActionDataW, kEccActionCheckW, kEccActionColumns},
    {kEccLinkDataW, kEccLinkCheckW, kEccLinkColumns},
    {kEccDirDataW, kEccDirCheckW, kEccDirColumns},
    {kEccCntPacketDataW, kEccCntPacketCheckW, kEccCntPacketColumns},
    {kEccCntByteDataW, kEccCntByteCheckW, kEccCntByteColumns},
};
constexpr unsigned kNumCodes = sizeof kCodes / sizeof kCodes[0];

// Data bit named by a syndrome, -1 for none. The tables of the six codes are built once.
int named_bit(const EccCode& code, unsigned syndrome) {
  static std::array<std::vector<int>, kNumCodes> tables;
  for (unsigned id = 0; id < kNumCodes; ++id) {
    if (kCodes[id].columns != code.columns) continue;
    std::vector<int>& table = tables[id];
    if (table.empty()) {
      table.assign(1u << code.check_w, -1);
      for (unsigned i = 0; i < code.data_w; ++i) table[code.columns[i]] = static_cast<int>(i);
    }
    return table[syndrome];
  }
  for (unsigned i = 0; i < code.data_w; ++i)
    if (code.columns[i] == syndrome) return static_cast<int>(i);
  return -1;
}

// Check bits of each value of each data byte, built once for each of the six codes
const std::vector<uint16_t>* byte_table(const EccCode& code) {
  static std::array<std::vector<uint16_t>, kNumCodes> tables;
  unsigned id = 0;
  while (id < kNumCodes && kCodes[id].columns != code.columns) ++id;
  if (id == kNumCodes) return nullptr;
  std::vector<uint16_t>& table = tables[id];
  if (table.empty()) {
    unsigned bytes = (code.data_w + 7) / 8;
    table.assign(bytes * 256, 0);
    for (unsigned byte = 0; byte < bytes; ++byte) {
      for (unsigned value = 0; value < 256; ++value) {
        uint16_t check = 0;
        for (unsigned j = 0; j < 8 && 8 * byte + j < code.data_w; ++j)
          if ((value >> j) & 1) check ^= code.columns[8 * byte + j];
        table[byte * 256 + value] = check;
      }
    }
  }
  return &table;
}

void split64(uint64_t value, uint32_t* words) {
  words[0] = static_cast<uint32_t>(value);
  words[1] = static_cast<uint32_t>(value >> 32);
  words[2] = 0;
}

uint64_t low_mask(unsigned width) { return width >= 64 ? ~uint64_t{0} : (uint64_t{1} << width) - 1; }

}  // namespace

const EccCode& ecc_code(unsigned id) { return kCodes[id < kNumCodes ? id : 0]; }

unsigned ecc_worse(unsigned a, unsigned b) { return a > b ? a : b; }

const char* ecc_status_name(unsigned status) {
  static const char* const kNames[] = {"clean", "corrected", "uncorrectable"};
  return status < 3 ? kNames[status] : "unknown";
}

unsigned ecc_check(const EccCode& code, const uint32_t* data) {
  unsigned check = 0;
  const std::vector<uint16_t>* table = byte_table(code);
  if (!table) {
    for (unsigned i = 0; i < code.data_w; ++i)
      if ((data[i / 32] >> (i % 32)) & 1u) check ^= code.columns[i];
    return check;
  }
  unsigned bytes = (code.data_w + 7) / 8;
  for (unsigned byte = 0; byte < bytes; ++byte)
    check ^= (*table)[byte * 256 + ((data[byte / 4] >> (8 * (byte % 4))) & 0xFFu)];
  return check;
}

EccDecode ecc_decode(const EccCode& code, uint32_t* data, unsigned check) {
  EccDecode decode;
  unsigned syndrome = ecc_check(code, data) ^ (check & ((1u << code.check_w) - 1));
  if (syndrome == 0) return decode;

  // A unit column is a check bit, a data column a data bit, anything else two or more flips
  if ((syndrome & (syndrome - 1)) == 0) {
    decode.status = kEccCorrected;
    decode.check_bit = __builtin_ctz(syndrome);
    return decode;
  }
  int bit = named_bit(code, syndrome);
  if (bit < 0) {
    decode.status = kEccUncorrectable;
    return decode;
  }
  decode.status = kEccCorrected;
  decode.data_bit = bit;
  data[bit / 32] ^= 1u << (bit % 32);
  return decode;
}

uint64_t ecc_encode64(unsigned id, uint64_t data) {
  const EccCode& code = ecc_code(id);
  data &= low_mask(code.data_w);
  uint32_t words[3];
  split64(data, words);
  return data | uint64_t{ecc_check(code, words)} << code.data_w;
}

uint64_t ecc_decode64(unsigned id, uint64_t stored, unsigned* status) {
  const EccCode& code = ecc_code(id);
  uint64_t data = stored & low_mask(code.data_w);
  unsigned check = static_cast<unsigned>(stored >> code.data_w) & ((1u << code.check_w) - 1);
  uint32_t words[3];
  split64(data, words);
  EccDecode decode = ecc_decode(code, words, check);
  if (status) *status = decode.status;
  uint64_t corrected = uint64_t{words[0]} | uint64_t{words[1]} << 32;
  return corrected | uint64_t{check} << code.data_w;
}

// Action words, directory entries and links

uint64_t action_word(const Action& action) { return ecc_encode64(kCodeAction, action.pack()); }

unsigned action_word_status(uint64_t word) {
  unsigned status = kEccClean;
  ecc_decode64(kCodeAction, word, &status);
  return status;
}

uint64_t dir_word(uint64_t entry) { return ecc_encode64(kCodeDir, entry); }

unsigned dir_status(uint64_t word) {
  unsigned status = kEccClean;
  ecc_decode64(kCodeDir, word, &status);
  return status;
}

uint64_t link_word(uint32_t link) { return ecc_encode64(kCodeLink, link); }

unsigned link_status(uint64_t word) {
  unsigned status = kEccClean;
  ecc_decode64(kCodeLink, word, &status);
  return status;
}

// Slots

unsigned slot_code_bit(unsigned i) { return i < 250 ? i : i + 6; }

std::vector<unsigned> slot_codeword_bits(unsigned slot_bit) {
  bool covered = slot_bit < 250 || (slot_bit >= 256 && slot_bit < 308);
  if (!covered) throw std::invalid_argument("slot bit " + std::to_string(slot_bit) + " is no data bit of the slot code");
  unsigned column = kEccSlotColumns[slot_bit < 250 ? slot_bit : slot_bit - 6];
  std::vector<unsigned> bits{slot_bit};
  for (unsigned j = 0; j < kEccSlotCheckW; ++j)
    if ((column >> j) & 1) bits.push_back(kSlotCheckLsb + j);
  return bits;
}

// Data bits 0 to 249 are slot bits 0 to 249, and data bits 250 to 301 are slot bits 256 to 307
void slot_code_data(const SlotBits& bits, uint32_t* data) {
  for (unsigned w = 0; w < 7; ++w) data[w] = bits.word[w];
  uint64_t high = bits.get(256, 52);
  data[7] = (bits.word[7] & 0x03FFFFFFu) | static_cast<uint32_t>(high & 0x3F) << 26;
  data[8] = static_cast<uint32_t>(high >> 6);
  data[9] = static_cast<uint32_t>(high >> 38) & 0x3FFFu;
}

SlotBits encode_slot(SlotBits bits) {
  uint32_t data[10];
  slot_code_data(bits, data);
  bits.put(kSlotCheckLsb, kEccSlotCheckW, ecc_check(ecc_code(kCodeSlot), data));
  return bits;
}

SlotBits decode_slot(const SlotBits& stored, unsigned* status) {
  uint32_t data[10];
  slot_code_data(stored, data);
  unsigned check = static_cast<unsigned>(stored.get(kSlotCheckLsb, kEccSlotCheckW));
  EccDecode decode = ecc_decode(ecc_code(kCodeSlot), data, check);
  if (status) *status = decode.status;
  SlotBits corrected = stored;
  if (decode.data_bit >= 0) {
    unsigned bit = slot_code_bit(static_cast<unsigned>(decode.data_bit));
    corrected.set_bit(bit, !corrected.bit(bit));
  }
  return corrected;
}

unsigned slot_status(const SlotBits& stored) {
  unsigned status = kEccClean;
  decode_slot(stored, &status);
  return status;
}

// Counter pairs

bool CounterPair::operator==(const CounterPair& other) const {
  return packets == other.packets && bytes == other.bytes && sat_packets == other.sat_packets &&
         sat_bytes == other.sat_bytes && error == other.error;
}

bool CounterWords::operator==(const CounterWords& other) const {
  return packets == other.packets && sat_packets == other.sat_packets && packet_check == other.packet_check &&
         bytes == other.bytes && sat_bytes == other.sat_bytes && error == other.error &&
         byte_check == other.byte_check;
}

CounterWords encode_counter(const CounterPair& pair) {
  CounterWords stored;
  stored.packets = pair.packets;
  stored.sat_packets = pair.sat_packets;
  stored.bytes = pair.bytes;
  stored.sat_bytes = pair.sat_bytes;
  stored.error = pair.error;
  uint32_t words[3];
  split64(pair.packets, words);
  words[2] = pair.sat_packets;
  stored.packet_check = ecc_check(ecc_code(kCodeCntPacket), words);
  split64(pair.bytes, words);
  words[2] = uint32_t{pair.sat_bytes} | uint32_t{pair.error} << 1;
  stored.byte_check = ecc_check(ecc_code(kCodeCntByte), words);
  return stored;
}

CounterPair decode_counter(const CounterWords& stored, unsigned* status, unsigned* packet_status,
                           unsigned* byte_status) {
  CounterPair pair;
  uint32_t words[3];
  split64(stored.packets, words);
  words[2] = stored.sat_packets;
  EccDecode packet = ecc_decode(ecc_code(kCodeCntPacket), words, stored.packet_check);
  pair.packets = uint64_t{words[0]} | uint64_t{words[1]} << 32;
  pair.sat_packets = words[2] & 1;

  split64(stored.bytes, words);
  words[2] = uint32_t{stored.sat_bytes} | uint32_t{stored.error} << 1;
  EccDecode byte = ecc_decode(ecc_code(kCodeCntByte), words, stored.byte_check);
  pair.bytes = uint64_t{words[0]} | uint64_t{words[1]} << 32;
  pair.sat_bytes = words[2] & 1;
  pair.error = (words[2] >> 1) & 1;

  if (status) *status = ecc_worse(packet.status, byte.status);
  if (packet_status) *packet_status = packet.status;
  if (byte_status) *byte_status = byte.status;
  return pair;
}

// Events

bool EccEvent::operator==(const EccEvent& other) const {
  if (valid != other.valid) return false;
  return !valid || (more == other.more && source == other.source && addr == other.addr);
}

std::string to_string(const EccEvent& event) {
  static const char* const kSources[] = {"SLOT",         "ACTION",    "COUNTER", "SCRUB_SLOT",
                                         "SCRUB_ACTION", "DIRECTORY", "LINK",    "7"};
  if (!event.valid) return "none";
  char text[64];
  std::snprintf(text, sizeof text, "%s 0x%04x%s", kSources[event.source & 7], event.addr,
                event.more ? " more" : "");
  return text;
}

}  // namespace fa
