// Futtsu-ACL reference model

#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <map>
#include <string>
#include <utility>
#include <vector>

namespace fa {

// Geometry
constexpr unsigned kNumBanks = 8;
constexpr unsigned kNumBuckets = 256;
constexpr unsigned kSlotsPerBucket = 4;
constexpr unsigned kNumPartitions = 4;
constexpr unsigned kGatherBits = 16;
constexpr unsigned kGatherSpaceW = 380;
constexpr unsigned kNumTcamEntries = 128;
constexpr unsigned kNumRanges = 16;
constexpr unsigned kNumRules = 8192;
constexpr unsigned kNumActions = 2048;
constexpr unsigned kNumPolicers = 1024;
constexpr unsigned kCmdArgs = 17;
constexpr unsigned kRangeLimitDefault = 8;
constexpr unsigned kMaxWildcards = 2;
constexpr unsigned kMaxMoves = 4;
constexpr unsigned kUdfChunks = 2;
constexpr unsigned kWindowBytes = 64;
constexpr unsigned kTcamWords = 5;

// Widths
constexpr unsigned kKeyW = 891;
constexpr unsigned kResultW = 37;
constexpr unsigned kActionW = 31;
constexpr unsigned kSlotW = 320;
constexpr unsigned kTcamEntryW = 532;
constexpr unsigned kCommonW = 124;
constexpr unsigned kCommonBaseW = 90;
constexpr unsigned kDirEntryW = 39;
constexpr unsigned kDirWordW = 46;
constexpr unsigned kLinkW = 28;
constexpr unsigned kLinkWordW = 35;
constexpr unsigned kActionWordW = 38;
constexpr unsigned kSlotCheckLsb = 310;

// Encodings
enum Profile : unsigned { kIpv4 = 0, kIpv6 = 1, kMac = 2, kReserved = 3 };
constexpr unsigned kNumProfiles = 3;
enum SlotState : unsigned { kEmpty = 0, kPending = 1, kValid = 2, kBadState = 3 };
enum SlotKind : unsigned { kKindIpv4 = 0, kKindIpv6First = 1, kKindIpv6Second = 2, kKindMac = 3 };
enum Color : unsigned { kColorNone = 0, kGreen = 1, kYellow = 2, kRed = 3 };
enum RangeField : unsigned { kRangeOff = 0, kRangeSport = 1, kRangeDport = 2, kRangeFrameLen = 3 };
enum EccSource : unsigned {
  kSrcSlot = 0,
  kSrcAction = 1,
  kSrcCounter = 2,
  kSrcScrubSlot = 3,
  kSrcScrubAction = 4,
  kSrcDirectory = 5,
  kSrcLink = 6
};

enum Opcode : unsigned {
  kOpNop = 0x00,
  kOpInsert = 0x01,
  kOpDelete = 0x02,
  kOpModifyAction = 0x03,
  kOpReadClearCnt = 0x04,
  kOpReadCnt = 0x05,
  kOpReadPolicer = 0x06,
  kOpWritePolicer = 0x07,
  kOpSetupPartition = 0x08,
  kOpWriteAction = 0x09,
  kOpWriteDefault = 0x0A,
  kOpWriteDscpColor = 0x0B,
  kOpRawSlotRead = 0x0C,
  kOpRawSlotWrite = 0x0D,
  kOpRawTcamRead = 0x0E,
  kOpRawTcamWrite = 0x0F,
  kOpRawRangeRead = 0x10,
  kOpRawRangeWrite = 0x11,
  kOpRawDirRead = 0x12,
  kOpRawDirWrite = 0x13,
  kOpRawCntWrite = 0x14,
  kOpReadAction = 0x15,
  kOpRawLinkRead = 0x16,
  kOpRawLinkWrite = 0x17,
  kOpRawCntRead = 0x18,
  kOpSetupUdf = 0x19
};

enum Status : unsigned {
  kDone = 0,
  kRuleExists = 1,
  kRuleNotFound = 2,
  kTableFull = 3,
  kNoRange = 4,
  kPartNotEmpty = 5,
  kBadArg = 6,
  kEcc = 7
};

// IRQ_STATUS bits that events set
constexpr uint32_t kIrqEventUncorrectable = 1u << 1;
constexpr uint32_t kIrqEventCounterSat = 1u << 4;
constexpr uint32_t kIrqEventCorrected = 1u << 5;
constexpr uint32_t kIrqEventHardError = 1u << 6;
constexpr uint32_t kIrqEventReservedKey = 1u << 7;

// Repair
constexpr unsigned kFixQueueEntries = 8;
constexpr unsigned kHardTableEntries = 8;

// Error kinds of an ECC completion, in data0[17:16]
enum ErrorKind : unsigned { kErrSlot = 0, kErrDirectory = 1, kErrLink = 2, kErrMismatch = 3 };

// 128-bit value
struct Word128 {
  uint64_t lo = 0;
  uint64_t hi = 0;

  bool bit(unsigned i) const;
  void set_bit(unsigned i, bool value);
  static Word128 top_mask(unsigned width, unsigned len);
  Word128 operator&(const Word128& other) const { return {lo & other.lo, hi & other.hi}; }
  Word128 operator|(const Word128& other) const { return {lo | other.lo, hi | other.hi}; }
  Word128 operator^(const Word128& other) const { return {lo ^ other.lo, hi ^ other.hi}; }
  Word128 operator~() const { return {~lo, ~hi}; }
  bool operator==(const Word128& other) const { return lo == other.lo && hi == other.hi; }
  bool operator!=(const Word128& other) const { return !(*this == other); }
  bool zero() const { return lo == 0 && hi == 0; }
  uint32_t word32(unsigned i) const;
  static Word128 from_words32(const uint32_t* words);
};

// Wide bit vector, word[0] bit 0 is the LSB
template <unsigned N>
struct Bits {
  static constexpr unsigned kWords = (N + 31) / 32;
  std::array<uint32_t, kWords> word{};

  bool bit(unsigned i) const { return i < N && ((word[i / 32] >> (i % 32)) & 1u); }

  void set_bit(unsigned i, bool value) { put(i, 1, value); }

  uint64_t get(unsigned lsb, unsigned width) const {
    width = std::min(width, 64u);
    uint64_t value = 0;
    for (unsigned done = 0; done < width;) {
      unsigned pos = lsb + done;
      unsigned index = pos / 32;
      if (pos >= N || index >= kWords) break;
      unsigned offset = pos % 32;
      unsigned chunk = std::min(32 - offset, width - done);
      uint64_t bits = (word[index] >> offset) & (chunk == 32 ? 0xFFFFFFFFu : (1u << chunk) - 1);
      value |= bits << done;
      done += chunk;
    }
    return width >= 64 ? value : value & ((uint64_t{1} << width) - 1);
  }

  void put(unsigned lsb, unsigned width, uint64_t value) {
    width = std::min(width, 64u);
    for (unsigned done = 0; done < width;) {
      unsigned pos = lsb + done;
      unsigned index = pos / 32;
      if (pos >= N || index >= kWords) break;
      unsigned offset = pos % 32;
      unsigned chunk = std::min(32 - offset, width - done);
      uint32_t mask = (chunk == 32 ? 0xFFFFFFFFu : (1u << chunk) - 1) << offset;
      uint32_t bits = static_cast<uint32_t>(value >> done) << offset;
      word[index] = (word[index] & ~mask) | (bits & mask);
      done += chunk;
    }
    if (N % 32 != 0) word[kWords - 1] &= (1u << (N % 32)) - 1;
  }

  Word128 get128(unsigned lsb) const { return {get(lsb, 64), get(lsb + 64, 64)}; }

  void put128(unsigned lsb, const Word128& value) {
    put(lsb, 64, value.lo);
    put(lsb + 64, 64, value.hi);
  }

  bool operator==(const Bits& other) const { return word == other.word; }
  bool operator!=(const Bits& other) const { return word != other.word; }
};

using KeyBits = Bits<kKeyW>;
using SlotBits = Bits<kSlotW>;
using TcamBits = Bits<kTcamEntryW>;
using CommonBits = Bits<kCommonW>;
using GatherBits = Bits<kGatherSpaceW>;

// SECDED codes, one per word class, with the columns of fa_ecc_matrix.h
enum EccStatus : unsigned { kEccClean = 0, kEccCorrected = 1, kEccUncorrectable = 2 };
enum EccCodeId : unsigned { kCodeSlot, kCodeAction, kCodeLink, kCodeDir, kCodeCntPacket, kCodeCntByte };

struct EccCode {
  unsigned data_w;
  unsigned check_w;
  const uint16_t* columns;
};

const EccCode& ecc_code(unsigned id);
unsigned ecc_worse(unsigned a, unsigned b);
const char* ecc_status_name(unsigned status);

// Data bits as 32-bit words, bit 0 first
unsigned ecc_check(const EccCode& code, const uint32_t* data);

// Outcome of a decode. A corrected word names the flipped data bit, or the flipped check bit
// with data_bit at -1.
struct EccDecode {
  unsigned status = kEccClean;
  int data_bit = -1;
  int check_bit = -1;
};

// Decodes and corrects data in place; an uncorrectable word is left as stored
EccDecode ecc_decode(const EccCode& code, uint32_t* data, unsigned check);

// Words of up to 64 data bits: stored word {check, data}
uint64_t ecc_encode64(unsigned id, uint64_t data);
// Corrected stored word (data and stored check bits) and the status
uint64_t ecc_decode64(unsigned id, uint64_t stored, unsigned* status);

// Parsed header, fa_key_t
struct Key {
  unsigned profile = kIpv4;
  uint16_t ethertype = 0;
  uint8_t pcp = 0;
  Word128 src;
  Word128 dst;
  uint16_t sport = 0;
  uint16_t dport = 0;
  uint8_t proto = 0;
  uint8_t dscp = 0;
  uint8_t tcp_flags = 0;
  uint16_t vlan = 0;
  uint8_t in_port = 0;
  uint8_t frag = 0;
  uint16_t frame_len = 0;
  std::array<uint8_t, kWindowBytes> window{};
  unsigned window_len = 0;
  unsigned l4_offset = 0;
  bool l4_valid = false;
};

KeyBits pack_key(const Key& key);
// Common lane source and destination port of a key as built: the EtherType and 0 for a MAC key
uint16_t common_sport(const Key& key);
uint16_t common_dport(const Key& key);
uint8_t common_dscp(const Key& key);
Key unpack_key(const KeyBits& bits);
std::string to_string(const Key& key);

// Lookup result, fa_result_t
struct Result {
  bool permit = false;
  bool redirect_en = false;
  unsigned redirect_port = 0;
  bool mirror_en = false;
  unsigned mirror_session = 0;
  bool cpu_copy = false;
  bool dscp_en = false;
  unsigned dscp = 0;
  unsigned color = kColorNone;
  bool hit = false;
  unsigned rule = 0;
  bool error = false;

  bool operator==(const Result& other) const;
  bool operator!=(const Result& other) const { return !(*this == other); }
};

uint64_t pack_result(const Result& result);
Result unpack_result(uint64_t bits);
Result unpack_result_words(const uint32_t* words);
std::string to_string(const Result& result);

// Action, fa_action_t
struct Action {
  unsigned policer_idx = 0;
  bool policer_en = false;
  unsigned dscp = 0;
  bool dscp_en = false;
  bool cpu_copy = false;
  unsigned mirror_session = 0;
  bool mirror_en = false;
  unsigned redirect_port = 0;
  bool redirect_en = false;
  bool permit = false;

  uint32_t pack() const;
  static Action unpack(uint32_t bits);
  bool operator==(const Action& other) const { return pack() == other.pack(); }
};

// Stored action word {check[6:0], action[30:0]}
uint64_t action_word(const Action& action);
unsigned action_word_status(uint64_t word);

// Rule slot, fa_slot_t
struct Slot {
  unsigned ecc = 0;
  unsigned rsvd_hi = 0;
  unsigned alt_bucket = 0;
  unsigned kind = kKindIpv4;
  unsigned state = kEmpty;
  unsigned action = 0;
  unsigned rule = 0;
  unsigned range_req = 0;
  unsigned rsvd_mid = 0;
  bool vlan_any = true;
  unsigned vlan = 0;
  unsigned frag_mask = 0;
  unsigned frag = 0;
  unsigned in_port_mask = 0;
  unsigned in_port = 0;
  unsigned tcp_flags_mask = 0;
  unsigned tcp_flags = 0;
  unsigned dscp_mask = 0;
  unsigned dscp = 0;
  bool proto_any = true;
  unsigned proto = 0;
  unsigned dport_len = 0;
  unsigned dport = 0;
  unsigned sport_len = 0;
  unsigned sport = 0;
  unsigned addr_len_b = 0;
  unsigned addr_len_a = 0;
  Word128 addr;

  SlotBits pack() const;
  static Slot unpack(const SlotBits& bits);
};

// Slot code over d[301:0] = {slot[307:256], slot[249:0]}, check bits in slot[319:310]
void slot_code_data(const SlotBits& bits, uint32_t* data);
SlotBits encode_slot(SlotBits bits);
// Corrected slot with the stored check bits, and the status
SlotBits decode_slot(const SlotBits& stored, unsigned* status);
unsigned slot_status(const SlotBits& stored);
// Slot bit of data bit i of the slot code
unsigned slot_code_bit(unsigned i);
// Slot bits that, inverted together, turn a clean slot into the clean slot of other data: a
// covered data bit followed by the check bits of its column. No decoder can see such an upset.
std::vector<unsigned> slot_codeword_bits(unsigned slot_bit);
Word128 slot_raw_word(const SlotBits& bits, unsigned word);
void set_slot_raw_word(SlotBits& bits, unsigned word, const Word128& value);

// UDF value and mask of a slot, {chunk 1, chunk 0}, in the bits that its kind leaves unused. An
// IPv6 half holds only its own chunk and reads 0 for the other.
uint32_t slot_udf_value(const Slot& slot);
uint32_t slot_udf_mask(const Slot& slot);
void set_slot_udf(Slot& slot, uint32_t value, uint32_t mask);

// Overflow TCAM entry, fa_tcam_entry_t. Common bits 123:90 are the UDF part, stored in
// udf_value and udf_mask above bit 463.
struct TcamEntry {
  CommonBits common_mask;
  unsigned kind = kKindIpv4;
  unsigned state = kEmpty;
  unsigned action = 0;
  unsigned rule = 0;
  CommonBits common_value;
  Word128 lane_mask;
  Word128 lane_value;

  TcamBits pack() const;
  static TcamEntry unpack(const TcamBits& bits);
};

Word128 tcam_raw_word(const TcamBits& bits, unsigned word);
void set_tcam_raw_word(TcamBits& bits, unsigned word, const Word128& value);

// Range checker and partition configuration
struct RangeCfg {
  unsigned field = kRangeOff;
  uint16_t low = 0;
  uint16_t high = 0;
  unsigned ref_count = 0;

  bool hit(const Key& key) const;
};

struct PartCfg {
  bool enable = false;
  unsigned profile = kIpv4;
  std::array<uint16_t, kGatherBits> pos{};
};

// UDF chunk configuration, fa_udf_cfg_t {offset[5:0], anchor, enable}
enum UdfAnchor : unsigned { kAnchorL3 = 0, kAnchorL4 = 1 };

struct UdfChunkCfg {
  bool enable = false;
  unsigned anchor = kAnchorL3;
  unsigned offset = 0;

  uint32_t pack() const { return (offset & 0x3F) << 2 | (anchor & 1) << 1 | unsigned{enable}; }
  static UdfChunkCfg unpack(uint32_t bits) { return {(bits & 1) != 0, (bits >> 1) & 1, (bits >> 2) & 0x3F}; }
  // UDF_CFG register layout: ENABLE bit 0, ANCHOR bit 1, OFFSET bits 13:8
  uint32_t reg() const { return (offset & 0x3F) << 8 | (anchor & 1) << 1 | unsigned{enable}; }
  bool operator==(const UdfChunkCfg& other) const { return pack() == other.pack(); }
  bool operator!=(const UdfChunkCfg& other) const { return !(*this == other); }
};

// Chunk configurations in force, [profile][chunk]; the reset value is all disabled
using UdfConfig = std::array<std::array<UdfChunkCfg, kUdfChunks>, kNumProfiles>;

// Chunks of one key: {udf1, udf0} and udf_present, as the common lane carries them
struct UdfChunks {
  std::array<uint16_t, kUdfChunks> value{};
  unsigned present = 0;

  uint32_t packed() const { return uint32_t{value[1]} << 16 | value[0]; }
  bool has(unsigned chunk) const { return (present >> chunk) & 1; }
};

// Position of a chunk in the window (0 to 126), and whether it is present for the key
unsigned udf_position(const Key& key, const UdfChunkCfg& cfg);
bool udf_chunk_present(const Key& key, const UdfChunkCfg& cfg);
UdfChunks extract_udf(const Key& key, const UdfConfig& config);

// MAC addresses: {32'b0, source, destination} of a lane, and the top len bits (48 at most) of one
constexpr uint64_t kMacMask = 0xFFFFFFFFFFFFull;
constexpr unsigned kMacPrefixMax = 48;
Word128 mac_lane(uint64_t src, uint64_t dst);
uint64_t mac_prefix_mask(unsigned len);

// Lookup key after the key builder, fa_lkey_t
struct LookupKey {
  unsigned profile = kIpv4;
  Word128 lane0;
  Word128 lane1;
  CommonBits common;
  GatherBits gather_space;
};

LookupKey build_lookup_key(const Key& key, const std::array<RangeCfg, kNumRanges>& ranges,
                           const UdfConfig& udf = UdfConfig{});
unsigned gather(const GatherBits& space, const std::array<uint16_t, kGatherBits>& pos);
unsigned gf_xtime(unsigned value);
unsigned hash_h0(unsigned gathered);
unsigned hash_h1(unsigned gathered);
unsigned slot_address(unsigned bank, unsigned bucket, unsigned slot);

// Rule as the host states it
struct Rule {
  unsigned number = 0;
  unsigned action = 0;
  unsigned profile = kIpv4;
  Word128 src;
  Word128 dst;
  unsigned src_len = 0;
  unsigned dst_len = 0;
  uint16_t sport_low = 0;
  uint16_t sport_high = 0xFFFF;
  uint16_t dport_low = 0;
  uint16_t dport_high = 0xFFFF;
  uint8_t proto = 0;
  bool proto_any = true;
  uint8_t dscp = 0;
  uint8_t dscp_mask = 0;
  uint8_t tcp_flags = 0;
  uint8_t tcp_flags_mask = 0;
  uint16_t vlan = 0;
  bool vlan_any = true;
  uint8_t in_port = 0;
  uint8_t in_port_mask = 0;
  uint8_t frag = 0;
  uint8_t frag_mask = 0;
  uint16_t frame_len_low = 0;
  uint16_t frame_len_high = 16383;
  // UDF over {chunk 1, chunk 0}, installed only when the insert sets its UDF-valid bit
  bool udf_valid = false;
  uint32_t udf_value = 0;
  uint32_t udf_mask = 0;
};

// UDF value and mask that the engine installs: 0 without the UDF-valid bit
uint32_t rule_udf_value(const Rule& rule);
uint32_t rule_udf_mask(const Rule& rule);
bool udf_matches(const Rule& rule, const UdfChunks& chunks);

bool rule_matches(const Rule& rule, const Key& key, const UdfConfig& udf = UdfConfig{});
// Give the key window bytes, count and L4 offset that meet the rule's UDF under the configuration,
// keeping the other window bytes. False when no window can (a masked chunk disabled or never
// inside the 64 bytes, or two chunks that overlap with other bits).
bool place_udf(Key& key, const Rule& rule, const UdfConfig& udf);
std::string to_string(const Rule& rule);

// Actions a rule list resolves to
struct ActionSet {
  std::vector<Action> table = std::vector<Action>(kNumActions);
  std::array<Action, kNumProfiles> default_action{};
  std::array<Action, kNumProfiles> fail_safe{};
};

// Rule-level reference, color left at NONE. A key of profile 3 gives the IPv4 fail-safe action
// with the error flag.
Result linear_search(const std::vector<Rule>& rules, const Key& key, const ActionSet& actions,
                     const UdfConfig& udf = UdfConfig{});
Result result_from_action(const Action& action);

// Port range to prefixes
struct Prefix16 {
  uint16_t value = 0;
  unsigned len = 0;
};

std::vector<Prefix16> expand_range(uint16_t low, uint16_t high);

// Host command and completion
struct Command {
  unsigned opcode = kOpNop;
  unsigned tag = 0;
  std::array<uint32_t, kCmdArgs> args{};
};

struct Completion {
  unsigned opcode = 0;
  unsigned tag = 0;
  unsigned status = kDone;
  bool sat_packets = false;
  bool sat_bytes = false;
  bool uncorrectable = false;
  bool corrected = false;
  std::array<uint32_t, 4> data{};

  // The data depends on link words that the model does not know (a link read of a slot that
  // holds no copy, or a list walk through a link never written), so only the status is compared
  bool unpredictable = false;
};

std::string to_string(const Completion& completion);
const char* opcode_name(unsigned opcode);
const char* status_name(unsigned status);

// Command builders
Command cmd_nop(unsigned tag = 0);
Command cmd_insert(const Rule& rule, unsigned tag = 0);
Command cmd_delete(unsigned rule, unsigned tag = 0);
Command cmd_modify_action(unsigned rule, unsigned action, unsigned tag = 0);
Command cmd_read_counter(unsigned rule, bool clear, unsigned tag = 0);
Command cmd_read_policer(unsigned policer, unsigned tag = 0);
Command cmd_write_policer(unsigned policer, bool color_aware, uint32_t cir, uint32_t pir, uint32_t cbs,
                          uint32_t pbs, unsigned tag = 0);
Command cmd_setup_partition(unsigned partition, const PartCfg& cfg, unsigned tag = 0);
// In raw mode the given check bits are stored as they are, otherwise they are computed
Command cmd_write_action(unsigned index, const Action& action, bool raw = false, unsigned check = 0,
                         unsigned tag = 0);
Command cmd_write_default(unsigned profile, bool fail_safe, const Action& action, unsigned tag = 0);
Command cmd_write_dscp_color(unsigned dscp, unsigned color, unsigned tag = 0);
Command cmd_write_pcp_color(unsigned pcp, unsigned color, unsigned tag = 0);
Command cmd_raw_slot_read(unsigned address, unsigned word, unsigned tag = 0);
// Word 2 carries the check bits in data bits 63:54, stored only in raw mode
Command cmd_raw_slot_write(unsigned address, unsigned word, const Word128& data, bool raw = false,
                           unsigned tag = 0);
Command cmd_raw_tcam_read(unsigned entry, unsigned word, unsigned tag = 0);
Command cmd_raw_tcam_write(unsigned entry, unsigned word, const Word128& data, unsigned tag = 0);
Command cmd_raw_range_read(unsigned checker, unsigned tag = 0);
Command cmd_raw_range_write(unsigned checker, const RangeCfg& cfg, unsigned tag = 0);
Command cmd_raw_dir_read(unsigned rule, unsigned tag = 0);
Command cmd_raw_dir_write(unsigned rule, uint64_t entry, bool raw = false, unsigned check = 0, unsigned tag = 0);
Command cmd_raw_cnt_write(unsigned rule, uint64_t packets, uint64_t bytes, bool sat_packets, bool sat_bytes,
                          bool error = false, unsigned tag = 0);
// Raw mode: the stored bits of both words as given
struct CounterWords;
Command cmd_raw_cnt_write_raw(unsigned rule, const CounterWords& stored, unsigned tag = 0);
Command cmd_raw_cnt_read(unsigned rule, bool byte_word, unsigned tag = 0);
Command cmd_read_action(unsigned index, unsigned tag = 0);
Command cmd_raw_link_read(unsigned address, bool tcam, unsigned tag = 0);
Command cmd_raw_link_write(unsigned address, bool tcam, uint32_t link, bool raw = false, unsigned check = 0,
                           unsigned tag = 0);
Command cmd_setup_udf(unsigned profile, unsigned chunk, const UdfChunkCfg& cfg, unsigned tag = 0);
// ARG15 and ARG16 take part only in an INSERT with its UDF-valid bit set
bool uses_udf_args(const Command& command);

// One corrected or uncorrectable event
struct EccEvent {
  bool valid = false;
  bool more = false;
  unsigned source = kSrcSlot;
  unsigned addr = 0;

  bool operator==(const EccEvent& other) const;
  bool operator!=(const EccEvent& other) const { return !(*this == other); }
};

std::string to_string(const EccEvent& event);

// Fix posts of one lookup or scrub read: a bucket with a bank mask, and an action word
struct FixPosts {
  bool bucket_valid = false;
  unsigned bank_mask = 0;
  unsigned bucket = 0;
  bool action_valid = false;
  unsigned action = 0;
};

// Counters and policers
struct CounterPair {
  uint64_t packets = 0;
  uint64_t bytes = 0;
  bool sat_packets = false;
  bool sat_bytes = false;
  bool error = false;

  bool operator==(const CounterPair& other) const;
};

// Stored bits of a counter pair: the packet word {sat_packets, packets} and the byte word
// {error, sat_bytes, bytes}, each with its check bits
struct CounterWords {
  uint64_t packets = 0;
  bool sat_packets = false;
  unsigned packet_check = 0;
  uint64_t bytes = 0;
  bool sat_bytes = false;
  bool error = false;
  unsigned byte_check = 0;

  bool operator==(const CounterWords& other) const;
};

CounterWords encode_counter(const CounterPair& pair);
// Corrected pair; the status of the pair is the worse of its words
CounterPair decode_counter(const CounterWords& stored, unsigned* status, unsigned* packet_status = nullptr,
                           unsigned* byte_status = nullptr);

struct Policer {
  uint32_t cir = 0;
  uint32_t pir = 0;
  uint32_t cbs = 0;
  uint32_t pbs = 0;
  bool color_aware = false;
  uint64_t tc = 0;
  uint64_t tp = 0;
  uint64_t last = 0;

  void refresh(uint64_t time);
  unsigned meter(unsigned frame_len, uint64_t time, unsigned pre_color);
};

// What one lookup gives. lookup() leaves color at NONE, process() meters and counts.
struct Outcome {
  Result result;
  EccEvent unc;
  EccEvent cor;
  FixPosts posts;
  bool policer_en = false;
  unsigned policer_idx = 0;
  EccEvent counter_unc;
  EccEvent counter_cor;
  bool counter_sat = false;
};

// One entry of the fix queue: a bucket with its banks, or an action word
struct FixEntry {
  bool action = false;
  unsigned index = 0;
  unsigned bank_mask = 0;
};

// What one scrub read finds and does
struct ScrubRead {
  unsigned index = 0;
  EccEvent unc;
  EccEvent cor;
  FixPosts posts;
  EccEvent counter_unc;
  EccEvent counter_cor;
};

// What one step of the directory and link walk finds and does
struct WalkStep {
  unsigned index = 0;
  EccEvent unc;
  EccEvent cor;
  bool dir_written = false;
  bool link_written = false;
};

// Recorded state of one event class, as ECC_STATUS and the ADDR and COUNT registers show it
struct EccRecord {
  bool valid = false;
  bool more = false;
  unsigned source = 0;
  uint32_t addr = 0;
  uint32_t count = 0;
};

// Options for builds of the design that lack the placement engine, counters or policers.
// With engine_commands off, INSERT, DELETE and MODIFY_ACTION complete with BAD_ARG. With
// counter_commands off, so do READ_CLEAR_CNT, READ_CNT and RAW_CNT_WRITE, and with
// policer_commands off, the policer and DSCP map commands. With check_engine set, every
// INSERT, DELETE and MODIFY_ACTION is followed by check_copies() and check_rules() over
// check_keys keys while engine_only() holds, and a fault throws std::logic_error.
struct ModelOptions {
  bool engine_commands = true;
  bool counter_commands = true;
  bool policer_commands = true;
  bool meter_colors = true;
  bool count_hits = true;
  bool check_engine = false;
  unsigned check_keys = 64;
};

// Where a rule copy sits: a slot address (the even slot of an IPv6 pair) or a TCAM entry
// (the even entry of a pair)
struct CopyAddr {
  bool tcam = false;
  unsigned addr = 0;

  unsigned encode() const { return uint32_t{tcam} << 13 | (addr & 0x1FFF); }
  bool operator==(const CopyAddr& other) const { return tcam == other.tcam && addr == other.addr; }
  bool operator!=(const CopyAddr& other) const { return !(*this == other); }
};

// Rule directory entry, fa_dir_entry_t, stored as {check[6:0], entry[38:0]}, and the low bit of
// each field
constexpr unsigned kDirProfileLsb = 1;
constexpr unsigned kDirHeadLsb = 3;
constexpr unsigned kDirSportRangeLsb = 17;
constexpr unsigned kDirDportRangeLsb = 22;
constexpr unsigned kDirLenRangeLsb = 27;
constexpr unsigned kDirCopiesLsb = 32;
struct DirEntry {
  unsigned copies = 0;
  unsigned len_range = 0;
  unsigned dport_range = 0;
  unsigned sport_range = 0;
  unsigned head = 0;
  unsigned profile = kIpv4;
  bool used = false;

  uint64_t pack() const;
  static DirEntry unpack(uint64_t bits);
};

// Stored directory word of 39 entry bits, and its status
uint64_t dir_word(uint64_t entry);
unsigned dir_status(uint64_t word);

// Copy link word, fa_link_t, stored as {check[6:0], link[27:0]} for a slot (no check bits for
// a TCAM entry's link)
struct Link {
  bool next_valid = false;
  unsigned next = 0;
  bool prev_valid = false;
  unsigned prev = 0;

  uint32_t pack() const;
  static Link unpack(uint32_t bits);
};

uint64_t link_word(uint32_t link);
unsigned link_status(uint64_t word);

// First error that a command of the engine met
struct EngineError {
  bool met = false;
  unsigned kind = kErrSlot;
  unsigned addr = 0;

  uint32_t data() const { return (kind & 3) << 16 | (addr & 0x1FFF); }
};

// How one INSERT went in the engine's placement
enum class InsertWhere { kNone, kPartition, kTcam };
enum class InsertCause { kNone, kNoPartition, kBucketsFull, kTcamFull, kNoRange, kEcc };

struct Move {
  unsigned rule = 0;
  unsigned from = 0;
  unsigned to = 0;
};

struct InsertTrace {
  unsigned status = kDone;
  InsertWhere where = InsertWhere::kNone;
  unsigned partition = 0;
  unsigned copies = 0;
  unsigned combinations = 0;
  // The retry moved a port range to a checker
  bool retried = false;
  unsigned max_moves = 0;
  unsigned total_moves = 0;
  // Paths given up at the check before a move
  unsigned abandoned_paths = 0;
  std::vector<Move> moves;
  std::vector<CopyAddr> copy_addresses;
  std::vector<unsigned> checkers;
  std::vector<unsigned> partitions_tried;
  std::vector<unsigned> partitions_failed;
  // Why no partition took the rule, kept when the TCAM then took it or was full
  InsertCause spill = InsertCause::kNone;
  // Why the insert was refused
  InsertCause refusal = InsertCause::kNone;
};

const char* where_name(InsertWhere where);
const char* cause_name(InsertCause cause);

class Model {
 public:
  explicit Model(const ModelOptions& options = ModelOptions());

  // Commands and lookups, time in cycles of the item's S1 slot
  void reset();
  Completion execute(const Command& command, uint64_t time = 0);
  Outcome lookup(const Key& key) const;
  Outcome process(const Key& key, uint64_t time);
  // Count a result whose lookup was checked elsewhere
  Outcome count_result(const Result& result, unsigned frame_len);

  // Scrub reads. peek_scrub gives what a read of index would find without changing anything.
  // scrub_read carries one out: the counter pair is read, corrected and written back, the
  // events are recorded and the posts are handed to post_fixes. scrub runs reads from the
  // scrub pointer on, which advances by one a read and clears the hard-error table when the
  // bucket pointer wraps.
  ScrubRead peek_scrub(unsigned index) const;
  ScrubRead scrub_read(unsigned index);
  std::vector<ScrubRead> scrub(unsigned reads);
  // Scrub reads up to the position that SCRUB_STATUS and SCRUB_POS show, for a test that stopped
  // the scrubber and read them. Returns the reads made, or none when the position is behind.
  std::vector<ScrubRead> scrub_until(uint32_t scrub_status, uint32_t scrub_pos);
  unsigned scrub_pointer() const { return scrub_pointer_; }
  uint32_t scrub_passes() const { return scrub_passes_; }

  // Repair. post_fixes applies the hard-error table's filter to the posts and carries out the
  // fix of each post that passes it at once, as an empty fix queue does. fix_bucket and
  // fix_action write back a bucket or an action word that still holds a corrected word and
  // return whether they wrote. drop_fix counts a post that a full queue dropped.
  void post_fixes(const FixPosts& posts);
  // The fix queue step by step, for a test that controls when fixes land: queue_fixes applies
  // the hard-error filter and queues the posts (a bucket already held takes the new banks, an
  // action index already held is a duplicate, a post on a full queue is dropped and counted in
  // FIX_DROPS), and run_fix carries out the oldest entry. Returns whether a fix ran.
  void queue_fixes(const FixPosts& posts);
  bool run_fix();
  const std::vector<FixEntry>& fix_queue() const { return fix_queue_; }
  bool fix_bucket(unsigned bank_mask, unsigned bucket);
  bool fix_action(unsigned index);
  void drop_fix() { fix_drops_ += fix_drops_ != 0xFFFFFFFFu; }
  // Every corrected word of the banks and the action table written back, as enough scrub
  // passes do when no post is dropped
  void repair_all();
  void clear_hard_table() { hard_table_.clear(); }

  // Directory and link walk, one step at the walk pointer
  WalkStep peek_walk(unsigned index) const;
  WalkStep walk_step();
  std::vector<WalkStep> walk(unsigned steps);
  unsigned walk_pointer() const { return walk_pointer_; }
  // Walk steps up to the position that WALK_STATUS shows
  std::vector<WalkStep> walk_until(uint32_t walk_status);

  // Corrected and uncorrectable events of a key sequence, looked up in order on this state.
  // The corrected count lies between the count with every fix landing before the next key
  // (low) and the count with none landing (high). The model is left unchanged.
  struct EventRange {
    uint32_t corrected_low = 0;
    uint32_t corrected_high = 0;
    uint32_t uncorrectable = 0;
  };
  EventRange lookup_events(const std::vector<Key>& keys) const;

  // Rule-level view: the installed rules with their actions, and the linear search over them
  // as rule number and action index. A miss gives rule 0 with hit clear.
  struct Winner {
    bool hit = false;
    unsigned rule = 0;
    unsigned action = 0;
    bool operator==(const Winner& other) const;
  };
  Winner linear_winner(const Key& key) const;
  Winner table_winner(const Key& key) const;
  // No raw table, range or directory write since the reset, so the tables hold exactly what
  // the engine placed and the slot-level lookup must equal the linear search
  bool engine_only() const { return engine_only_; }
  // Compares table_winner with linear_winner on keys drawn around the installed rules.
  // Returns the number of differences and describes the first one.
  unsigned check_rules(unsigned keys, uint64_t seed, std::string* first = nullptr) const;
  // Walks every installed rule's copy list against the tables and the directory. Returns the
  // number of faults and describes the first one.
  unsigned check_copies(std::string* first = nullptr) const;

  // Engine placement. A rule's copies are listed oldest first, so the directory head is the last.
  const InsertTrace& last_insert() const { return last_insert_; }
  const std::vector<CopyAddr>& copies_of(unsigned rule) const { return copy_lists_[rule & 0x1FFF]; }
  // Upset for the next INSERT: bit slot_bit of the copy_index-th copy written (from 0, in
  // placement order) is inverted right after the copy is written pending. Bits 320 to 639
  // fall in the second half of an IPv6 pair. The insert then sees the slot as not free and
  // immovable, and its first parity check finds it. With between_checks, the bit of the
  // copy_index-th copy of the final placement is inverted after the first check and before
  // any copy turns valid, so the second check finds it (a TCAM copy is left alone). Several
  // upsets between the checks can be armed for one insert.
  void arm_insert_upset(unsigned copy_index, unsigned slot_bit, bool between_checks = false);
  // The same at the same moment for an upset of several cells: every bit of slot_bits is inverted,
  // whatever the upset width
  void arm_insert_upset(unsigned copy_index, const std::vector<unsigned>& slot_bits);
  // Upset for the next relocation path that an INSERT carries out: bit slot_bit of the slot at
  // address is inverted once moves_written moves of the path are written, before the check of
  // the next move. With 0 it falls between the search and the first move.
  void arm_move_upset(unsigned moves_written, unsigned address, unsigned slot_bit);
  // Upset for the next INSERT: bit entry_bit of the rule's own directory entry is inverted once
  // the entry counts copies_linked copies. The insert meets it when it links the next copy,
  // which is then left pending off the list.
  void arm_directory_upset(unsigned copies_linked, unsigned entry_bit);
  // Upset for the next INSERT, DELETE or MODIFY_ACTION: bit entry_bit of the rule's own directory
  // entry is inverted just before the walk-th walk over the rule's copy list (from 0, in the order
  // the command starts them) reads the entry, so that walk does not start. Delete and modify action
  // walk twice, the check pass and the write pass. An insert walks once for the clean-up of each
  // partition that failed, then for the first check, then for the walk that turns the copies valid
  // or the clean-up after a failed first check, and last for a roll-back.
  void arm_walk_upset(unsigned walk, unsigned entry_bit);
  // Upset for the next INSERT that retries with a range moved to a checker: bit entry_bit of the
  // rule's own directory entry is inverted just before the retry writes the entry anew, which
  // writes over it, or with after_write just after, so the next read of the entry finds it
  void arm_retry_upset(bool after_write, unsigned entry_bit);
  // Walks over a copy list that the last INSERT, DELETE or MODIFY_ACTION started or found its entry
  // failing at
  unsigned last_walks() const { return walks_; }
  // Upset for the next INSERT: bit link_bit of the link word of the copy_index-th copy written is
  // inverted once the entry counts copies_linked copies. With between_checks, it is inverted
  // after the first check and before any copy turns valid instead.
  void arm_link_upset(unsigned copies_linked, unsigned copy_index, unsigned link_bit, bool between_checks = false);
  // Upset for the next DELETE or MODIFY_ACTION: bit slot_bit of the copy_index-th copy in list
  // order is inverted after the check pass and before the write pass, which then stops at that
  // copy when it no longer passes the check. Bits 320 to 639 fall in the second half of a pair.
  // With link set, bit slot_bit of the copy's link word is inverted instead.
  void arm_pass_upset(unsigned copy_index, unsigned slot_bit, bool link = false);
  // Stored bits that each upset inverts: the bit given and the covered bits after it. One bit
  // gives a corrected word, two an uncorrectable one, as release 1.0's parity errors.
  void set_upset_bits(unsigned bits) { upset_bits_ = std::max(1u, bits); }
  // Upset width of the models made from then on
  static void set_default_upset_bits(unsigned bits);
  unsigned upset_bits() const { return upset_bits_; }
  // Upsets that land outside any command: one stored bit of a slot, a directory entry or a slot's
  // link word inverted
  void upset_slot(unsigned address, unsigned slot_bit);
  // Upset of a stored action word bit (38 bits) or counter word bit (packet word 0 to 72, byte
  // word 73 to 146, data bits first and check bits last in each)
  void upset_action(unsigned index, unsigned word_bit);
  void upset_counter(unsigned rule, unsigned bit);
  void upset_directory(unsigned rule, unsigned entry_bit);
  void upset_link(unsigned address, unsigned link_bit);
  // Stored directory word {check, entry}, and the entry as the engine reads it, corrected
  uint64_t directory(unsigned rule) const { return directory_[rule & 0x1FFF]; }
  uint64_t directory_entry(unsigned rule) const;
  // Stored link word of a slot address or TCAM entry, and whether a command has written it
  uint64_t link(const CopyAddr& copy) const;
  // Link as the engine reads it, corrected, and its status
  uint32_t link_data(const CopyAddr& copy, unsigned* status = nullptr) const;
  bool link_known(const CopyAddr& copy) const;
  // A raw link read of the address is predictable: the word is known
  bool link_readable(const CopyAddr& copy) const;
  // The copies that a delete of the rule would visit, from the head, as its check pass finds
  // them; error tells where the check pass stops
  std::vector<CopyAddr> linked_copies(unsigned rule, EngineError* error = nullptr) const;

  // Registers
  void set_range_limit(unsigned limit) { range_limit_ = limit; }
  unsigned range_limit() const { return range_limit_; }
  // Event recording, as the ECC registers show it. A clear acts before an event of its cycle.
  void record_uncorrectable(const EccEvent& event);
  void record_corrected(const EccEvent& event);
  void clear_ecc_status(bool uncorrectable, bool corrected);
  void record_hard_error(uint32_t address);
  const EccRecord& uncorrectable_record() const { return unc_; }
  const EccRecord& corrected_record() const { return cor_; }
  uint32_t ecc_status() const;
  uint32_t unc_addr() const { return unc_.addr; }
  uint32_t unc_count() const { return unc_.count; }
  uint32_t cor_addr() const { return cor_.addr; }
  uint32_t cor_count() const { return cor_.count; }
  uint32_t hard_addr() const { return hard_addr_; }
  uint32_t hard_count() const { return hard_count_; }
  uint32_t fix_drops() const { return fix_drops_; }
  // RSVD_COUNT and IRQ_STATUS.RESERVED_KEY, for a key of profile 3 whose result enters the FIFO
  uint32_t rsvd_count() const { return rsvd_count_; }
  void count_reserved_key() {
    rsvd_count_ += rsvd_count_ != 0xFFFFFFFFu;
    irq_events_ |= kIrqEventReservedKey;
  }
  unsigned dscp_color(unsigned dscp) const { return dscp_color_[dscp & 0x3F]; }
  unsigned pcp_color(unsigned pcp) const { return pcp_color_[pcp & 7]; }
  uint32_t scrub_status() const { return (scrub_pointer_ & 0xFF) | (scrub_passes_ & 0xFFFF) << 16; }
  uint32_t scrub_pos() const { return (scrub_pointer_ & 0x7FF) | (scrub_pointer_ & 0x1FFF) << 16; }
  uint32_t walk_status() const { return (walk_pointer_ & 0x1FFF) | (walk_passes_ & 0xFFFF) << 16; }
  // IRQ_STATUS bits that events set since the last take: UNCORRECTABLE, COUNTER_SAT, CORRECTED,
  // HARD_ERROR, RESERVED_KEY
  uint32_t irq_events() const { return irq_events_; }
  void clear_irq_events(uint32_t mask) { irq_events_ &= ~mask; }
  unsigned bank_occupancy(unsigned bank) const { return bank_occ_[bank & 7]; }
  unsigned tcam_occupancy() const { return tcam_occ_; }
  uint32_t part_cfg_register(unsigned partition) const;
  uint32_t part_pos_register(unsigned partition, unsigned k) const;
  const UdfConfig& udf_config() const { return udf_; }
  uint32_t udf_cfg_register(unsigned profile, unsigned chunk) const {
    return profile < kNumProfiles && chunk < kUdfChunks ? udf_[profile][chunk].reg() : 0;
  }

  // State
  const SlotBits& slot(unsigned bank, unsigned bucket, unsigned slot) const;
  const SlotBits& slot_at(unsigned address) const { return banks_[address & 0x1FFF]; }
  // Corrected slot (stored bits when uncorrectable) with the stored check bits, and its status
  const SlotBits& slot_data(unsigned address) const { return slot_data_[address & 0x1FFF]; }
  unsigned slot_status_at(unsigned address) const { return slot_status_[address & 0x1FFF]; }
  const TcamBits& tcam(unsigned entry) const { return tcam_[entry]; }
  const RangeCfg& range(unsigned checker) const { return ranges_[checker]; }
  const std::array<RangeCfg, kNumRanges>& ranges() const { return ranges_; }
  const PartCfg& partition(unsigned p) const { return parts_[p]; }
  uint64_t action_word_at(unsigned index) const { return actions_[index & 0x7FF]; }
  const Action& default_action(unsigned profile) const { return default_[profile % kNumProfiles]; }
  const Action& fail_safe_action(unsigned profile) const { return fail_safe_[profile % kNumProfiles]; }
  // Counter pair as a read decodes it, its status and its stored bits
  CounterPair counter(unsigned rule, unsigned* status = nullptr) const;
  const CounterWords& counter_words(unsigned rule) const { return counters_[rule & 0x1FFF]; }
  const Policer& policer(unsigned index) const { return policers_[index]; }
  const std::map<unsigned, Rule>& installed_rules() const { return installed_; }

 private:
  struct Candidate {
    bool valid = false;
    unsigned rule = 0;
    unsigned action = 0;
  };

  struct InsertJob;
  struct Resident;

  // Engine placement, in fa_engine.cpp
  Completion do_insert(const Command& command);
  Completion do_delete(const Command& command);
  Completion do_modify_action(const Command& command);
  bool take_checker(unsigned field, uint16_t low, uint16_t high, unsigned* index);
  void release_checker(unsigned index);
  void build_combinations(InsertJob& job) const;
  bool try_partitions(InsertJob& job);
  bool place_in_partition(InsertJob& job, unsigned partition);
  bool place_copy(InsertJob& job, unsigned partition, unsigned gathered, const Slot& first, const Slot& second);
  bool place_in_tcam(InsertJob& job);
  unsigned free_mask(unsigned bank, unsigned bucket) const;
  std::vector<Resident> residents(unsigned bank, unsigned bucket) const;
  void put_copy(unsigned bank, unsigned bucket, unsigned free_slots, const SlotBits& first, const SlotBits* second,
                unsigned* slot);
  void move_resident(const Resident& resident, unsigned to_bucket, InsertJob& job);
  bool find_path(unsigned bank_a, unsigned bucket_a, unsigned bank_b, unsigned bucket_b, bool pair,
                 std::vector<Resident>& path) const;
  bool search_level(unsigned level, const std::vector<Resident>& candidates,
                    std::vector<std::pair<unsigned, unsigned>>& buckets, std::vector<Resident>& path) const;
  bool resident_intact(const Resident& resident) const;
  bool carry_out_path(const std::vector<Resident>& path, InsertJob& job);
  void follow_move(unsigned rule, const CopyAddr& from, const CopyAddr& to);
  void clear_copy(const CopyAddr& copy, bool pair);
  void after_engine_command() const;

  // Directory, copy links and list walks, in fa_links.cpp
  struct ListWalk {
    std::vector<CopyAddr> copies;
    EngineError error;
    bool unknown_link = false;
  };
  ListWalk walk_list(unsigned rule, const DirEntry& entry, unsigned states) const;
  EngineError check_copy_again(unsigned rule, unsigned profile, const ListWalk& walk, size_t index) const;
  void apply_pass_upset(const ListWalk& walk, bool pair);
  bool copy_of_rule(unsigned rule, unsigned profile, const CopyAddr& copy, unsigned states) const;
  void store_directory(unsigned rule, const DirEntry& entry);
  void store_link(const CopyAddr& copy, uint64_t bits, bool known = true);
  void open_directory(unsigned rule, unsigned profile);
  void link_new_copy(unsigned rule, const CopyAddr& copy);
  bool start_walk(unsigned rule, DirEntry* entry);
  EngineError clean_up_copies(unsigned rule, bool pair, unsigned states);
  EngineError check_placed(unsigned rule, bool pair, std::vector<CopyAddr>* order);
  bool checker_available(unsigned field, uint16_t low, uint16_t high) const;
  Completion do_raw_dir_write(const Command& command);
  Completion do_raw_link_read(const Command& command) const;
  Completion do_raw_link_write(const Command& command);

  Completion do_read_counter(const Command& command, bool clear);
  Completion do_write_policer(const Command& command, uint64_t time);
  Completion do_setup_partition(const Command& command);
  Completion do_setup_udf(const Command& command);
  Completion do_raw_slot_write(const Command& command);
  bool count_hit(unsigned rule, unsigned frame_len, EccEvent* unc, EccEvent* cor);
  // Read-modify-write of a counter pair: the corrected pair and its events
  CounterPair read_counter(unsigned rule, EccEvent* unc, EccEvent* cor, unsigned* status);
  Completion do_raw_cnt_write(const Command& command);
  Completion do_raw_cnt_read(const Command& command) const;
  Candidate probe(const LookupKey& lkey, std::vector<unsigned>* uncorrectable, std::vector<unsigned>* corrected) const;
  void store_slot(unsigned address, const SlotBits& bits);
  void flip_slot_bits(SlotBits& bits, unsigned slot_bit) const;
  static void flip_counter_bit(CounterWords& stored, unsigned bit);
  // A bucket write of the engine: the slot encoded, and every corrected slot of the bucket
  // written back re-encoded
  void write_slot(unsigned address, const SlotBits& bits);
  void repair_bucket_slots(unsigned address);
  struct HardEntry {
    bool action = false;
    unsigned index = 0;
    unsigned bank_mask = 0;
    bool reported = false;
  };
  void store_tcam(unsigned entry, const TcamBits& bits);
  bool slot_matches(unsigned address, unsigned slot_index, const LookupKey& lkey) const;
  bool tcam_matches(unsigned entry, const LookupKey& lkey, const Word128& lane) const;

  ModelOptions options_;
  std::vector<SlotBits> banks_;
  std::vector<SlotBits> slot_data_;
  std::vector<Slot> slot_fields_;
  std::vector<uint8_t> slot_status_;
  std::array<TcamBits, kNumTcamEntries> tcam_{};
  std::array<TcamEntry, kNumTcamEntries> tcam_fields_{};
  std::array<RangeCfg, kNumRanges> ranges_{};
  std::array<PartCfg, kNumPartitions> parts_{};
  UdfConfig udf_{};
  std::vector<uint64_t> actions_;
  std::array<Action, kNumProfiles> default_{};
  std::array<Action, kNumProfiles> fail_safe_{};
  std::array<unsigned, 64> dscp_color_{};
  std::array<unsigned, 8> pcp_color_{};
  uint32_t rsvd_count_ = 0;
  std::vector<uint64_t> directory_;
  std::vector<uint64_t> slot_links_;
  std::vector<uint8_t> slot_link_known_;
  std::array<uint32_t, kNumTcamEntries> tcam_links_{};
  std::array<uint8_t, kNumTcamEntries> tcam_link_known_{};
  EngineError walk_error_;
  std::vector<CounterWords> counters_;
  std::vector<Policer> policers_;
  std::map<unsigned, Rule> installed_;
  std::vector<std::vector<CopyAddr>> copy_lists_;
  std::array<unsigned, kNumBanks> bank_occ_{};
  unsigned tcam_occ_ = 0;
  InsertTrace last_insert_;
  bool engine_only_ = true;
  bool upset_armed_ = false;
  std::vector<std::pair<unsigned, unsigned>> between_upsets_;
  unsigned upset_copy_ = 0;
  unsigned upset_bit_ = 0;
  std::vector<unsigned> upset_cells_;
  unsigned copies_written_ = 0;
  bool move_upset_armed_ = false;
  unsigned move_upset_after_ = 0;
  unsigned move_upset_address_ = 0;
  unsigned move_upset_bit_ = 0;
  bool dir_upset_armed_ = false;
  unsigned dir_upset_after_ = 0;
  unsigned dir_upset_bit_ = 0;
  bool link_upset_armed_ = false;
  unsigned link_upset_after_ = 0;
  unsigned link_upset_copy_ = 0;
  unsigned link_upset_bit_ = 0;
  std::vector<std::pair<unsigned, unsigned>> between_link_upsets_;
  bool dir_failed_ = false;
  bool retry_upset_armed_ = false;
  bool retry_upset_after_ = false;
  unsigned retry_upset_bit_ = 0;
  bool walk_upset_armed_ = false;
  unsigned walk_upset_index_ = 0;
  unsigned walk_upset_bit_ = 0;
  unsigned walks_ = 0;
  unsigned upset_bits_ = 1;
  bool pass_upset_armed_ = false;
  unsigned pass_upset_copy_ = 0;
  unsigned pass_upset_bit_ = 0;
  bool pass_upset_link_ = false;
  unsigned range_limit_ = kRangeLimitDefault;
  EccRecord unc_;
  EccRecord cor_;
  uint32_t hard_addr_ = 0;
  uint32_t hard_count_ = 0;
  uint32_t fix_drops_ = 0;
  uint32_t irq_events_ = 0;
  std::vector<HardEntry> hard_table_;
  std::vector<FixEntry> fix_queue_;
  bool hard_filtered(bool action, unsigned index, unsigned bank_mask);
  void carry_out_fix(const FixEntry& entry);
  unsigned scrub_pointer_ = 0;
  uint32_t scrub_passes_ = 0;
  unsigned walk_pointer_ = 0;
  uint32_t walk_passes_ = 0;
};

// Sequential forward selection of one mask vector, after "DBS: A Bit-level Heuristic Packet
// Classification Algorithm for High Speed Network", section 3.2 (Preparation phase)
std::array<uint16_t, kGatherBits> select_positions(const std::vector<Rule>& rules,
                                                     unsigned range_limit = kRangeLimitDefault);

// Partition plan for a rule list
std::array<PartCfg, kNumPartitions> plan_partitions(const std::vector<Rule>& rules,
                                                    unsigned range_limit = kRangeLimitDefault);

// Software placement
struct Placement {
  std::vector<Command> commands;
  std::vector<unsigned> unplaced;
  unsigned rules_placed = 0;
  unsigned slots_used = 0;
  unsigned slot_rules = 0;
  unsigned tcam_entries = 0;
  unsigned tcam_rules = 0;
  unsigned ranges_used = 0;
  unsigned no_partition = 0;
  unsigned buckets_full = 0;
  unsigned copies = 0;
  unsigned first_refused = 0;
  unsigned slots_at_first_refusal = 0;
};

Placement place_rules(const std::vector<Rule>& rules, const std::array<PartCfg, kNumPartitions>& parts,
                      const ActionSet& actions, unsigned range_limit = kRangeLimitDefault);

}  // namespace fa
