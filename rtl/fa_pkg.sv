// Futtsu-ACL shared definitions

package fa_pkg;

  // Table geometry
  localparam int unsigned NumBanks = 8;
  localparam int unsigned NumBuckets = 256;
  localparam int unsigned BucketIdxW = 8;
  localparam int unsigned SlotsPerBucket = 4;
  localparam int unsigned SlotW = 320;
  localparam int unsigned BucketW = SlotW * SlotsPerBucket;
  localparam int unsigned NumSlotsProbed = NumBanks * SlotsPerBucket;
  localparam int unsigned BankIdxW = 3;
  localparam int unsigned SlotIdxW = 2;
  localparam int unsigned SlotAddrW = BankIdxW + BucketIdxW + SlotIdxW;
  localparam int unsigned NumPartitions = 4;
  localparam int unsigned PartIdxW = 2;
  localparam int unsigned GatherBits = 16;
  localparam int unsigned PosW = 9;
  localparam int unsigned NumTcamEntries = 128;
  localparam int unsigned TcamIdxW = 7;
  localparam int unsigned NumRanges = 16;
  localparam int unsigned RangeIdxW = 4;

  // Rules, actions, counters and policers
  localparam int unsigned NumRules = 8192;
  localparam int unsigned RuleW = 13;
  localparam int unsigned NumActions = 2048;
  localparam int unsigned ActionIdxW = 11;
  localparam int unsigned ActionW = 31;
  localparam int unsigned NumPolicers = 1024;
  localparam int unsigned PolicerIdxW = 10;
  localparam int unsigned NumMirrorSessions = 8;
  localparam int unsigned CounterW = 64;

  // Key fields
  localparam int unsigned AddrW = 128;
  localparam int unsigned LaneW = 128;
  localparam int unsigned PortW = 16;
  localparam int unsigned ProtoW = 8;
  localparam int unsigned DscpW = 6;
  localparam int unsigned TcpFlagsW = 8;
  localparam int unsigned VlanW = 12;
  localparam int unsigned InPortW = 6;
  localparam int unsigned FragW = 2;
  localparam int unsigned FrameLenW = 14;
  localparam int unsigned EtherTypeW = 16;
  localparam int unsigned PcpW = 3;
  localparam int unsigned MacW = 48;
  localparam int unsigned MacPrefixMax = 48;
  localparam int unsigned CommonBaseW = 90;

  // User-defined fields
  localparam int unsigned UdfWindowBytes = 64;
  localparam int unsigned UdfWindowLenW = 7;
  localparam int unsigned UdfOffsetW = 6;
  localparam int unsigned UdfPosW = 7;
  localparam int unsigned UdfChunks = 2;
  localparam int unsigned UdfChunkW = 16;
  localparam int unsigned UdfW = UdfChunks * UdfChunkW;
  localparam int unsigned UdfLaneW = UdfW + UdfChunks;

  localparam int unsigned CommonW = CommonBaseW + UdfLaneW;
  localparam int unsigned GatherSpaceW = 2 * LaneW + CommonW;

  // Pipeline and queues
  localparam int unsigned Latency = 21;
  localparam int unsigned ResultFifoDepth = Latency + 4;
  localparam int unsigned GuardWait = 63;
  localparam int unsigned CmdQueueDepth = 16;
  localparam int unsigned CplQueueDepth = 16;
  localparam int unsigned CmdArgs = 17;
  localparam int unsigned CmdArgsLow = 15;
  localparam int unsigned OpSettleCycles = 8;
  localparam int unsigned PolicerLatency = 11;
  localparam int unsigned RangeLimitDefault = 8;

  // Host port
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;

  // SECDED code widths, data bits and check bits of each word class
  localparam int unsigned SlotDataW = 302;
  localparam int unsigned SlotCheckW = 10;
  localparam int unsigned ActionCheckW = 7;
  localparam int unsigned LinkDataW = 28;
  localparam int unsigned LinkCheckW = 7;
  localparam int unsigned DirDataW = 39;
  localparam int unsigned DirCheckW = 7;
  localparam int unsigned CntPacketDataW = 65;
  localparam int unsigned CntByteDataW = 66;
  localparam int unsigned CntCheckW = 8;
  localparam int unsigned EccMaxCheckW = SlotCheckW;

  // Check matrix columns of every code
  `include "fa_ecc_matrix.svh"

  typedef enum logic [1:0] {
    ECC_CLEAN         = 2'd0,
    ECC_CORRECTED     = 2'd1,
    ECC_UNCORRECTABLE = 2'd2
  } fa_ecc_status_e;

  // Worse of two decoder outcomes
  function automatic fa_ecc_status_e ecc_worse(fa_ecc_status_e a, fa_ecc_status_e b);
    return (a > b) ? a : b;
  endfunction

  typedef enum logic [1:0] {
    PROFILE_IPV4     = 2'd0,
    PROFILE_IPV6     = 2'd1,
    PROFILE_MAC      = 2'd2,
    PROFILE_RESERVED = 2'd3
  } fa_profile_e;

  localparam int unsigned NumProfiles = 3;

  // Parsed header from the parser. A MAC key carries its addresses in bits 47:0. Byte i of the
  // window is window[i], counted from the start of the L3 header.
  typedef struct packed {
    logic [UdfWindowBytes-1:0][7:0] window;
    logic [UdfWindowLenW-1:0] window_len;
    logic [UdfOffsetW-1:0]    l4_offset;
    logic                     l4_valid;
    fa_profile_e          profile;
    logic [EtherTypeW-1:0] ethertype;
    logic [PcpW-1:0]      pcp;
    logic [AddrW-1:0]     src_addr;
    logic [AddrW-1:0]     dst_addr;
    logic [PortW-1:0]     sport;
    logic [PortW-1:0]     dport;
    logic [ProtoW-1:0]    proto;
    logic [DscpW-1:0]     dscp;
    logic [TcpFlagsW-1:0] tcp_flags;
    logic [VlanW-1:0]     vlan;
    logic [InPortW-1:0]   in_port;
    logic [FragW-1:0]     frag;
    logic [FrameLenW-1:0] frame_len;
  } fa_key_t;

  // Common lane of the lookup key, sport in bits 15:0. A MAC key carries its EtherType in
  // sport and its PCP in dscp[2:0]. The UDF chunks sit above the 90 bits of the first release.
  typedef struct packed {
    logic [UdfChunks-1:0] udf_present;
    logic [UdfChunkW-1:0] udf1;
    logic [UdfChunkW-1:0] udf0;
    logic [NumRanges-1:0] range_hit;
    logic [FragW-1:0]     frag;
    logic [InPortW-1:0]   in_port;
    logic [VlanW-1:0]     vlan;
    logic [TcpFlagsW-1:0] tcp_flags;
    logic [DscpW-1:0]     dscp;
    logic [ProtoW-1:0]    proto;
    logic [PortW-1:0]     dport;
    logic [PortW-1:0]     sport;
  } fa_common_t;

  // Lookup key after the key builder; {common, lane1, lane0} is the gather space
  typedef struct packed {
    fa_profile_e          profile;
    logic [FrameLenW-1:0] frame_len;
    fa_common_t           common;
    logic [LaneW-1:0]     lane1;
    logic [LaneW-1:0]     lane0;
  } fa_lkey_t;

  typedef enum logic [1:0] {
    SLOT_EMPTY   = 2'd0,
    SLOT_PENDING = 2'd1,
    SLOT_VALID   = 2'd2,
    SLOT_BAD     = 2'd3
  } fa_slot_state_e;

  typedef enum logic [1:0] {
    KIND_IPV4        = 2'd0,
    KIND_IPV6_FIRST  = 2'd1,
    KIND_IPV6_SECOND = 2'd2,
    KIND_MAC         = 2'd3
  } fa_slot_kind_e;

  // One rule slot, 320 bits, read and written as three 128-bit words
  typedef struct packed {
    logic [SlotCheckW-1:0] ecc;
    logic [1:0]            rsvd_hi;
    logic [BucketIdxW-1:0] alt_bucket;
    fa_slot_kind_e         kind;
    fa_slot_state_e        state;
    logic [ActionIdxW-1:0] action;
    logic [RuleW-1:0]      rule;
    logic [NumRanges-1:0]  range_req;
    logic [5:0]            rsvd_mid;
    logic                  vlan_any;
    logic [VlanW-1:0]      vlan;
    logic [FragW-1:0]      frag_mask;
    logic [FragW-1:0]      frag;
    logic [InPortW-1:0]    in_port_mask;
    logic [InPortW-1:0]    in_port;
    logic [TcpFlagsW-1:0]  tcp_flags_mask;
    logic [TcpFlagsW-1:0]  tcp_flags;
    logic [DscpW-1:0]      dscp_mask;
    logic [DscpW-1:0]      dscp;
    logic                  proto_any;
    logic [ProtoW-1:0]     proto;
    logic [4:0]            dport_len;
    logic [PortW-1:0]      dport;
    logic [4:0]            sport_len;
    logic [PortW-1:0]      sport;
    logic [5:0]            addr_len_b;
    logic [7:0]            addr_len_a;
    logic [LaneW-1:0]      addr;
  } fa_slot_t;

  typedef fa_slot_t [SlotsPerBucket-1:0] fa_bucket_t;

  // Overflow TCAM entry, 532 stored bits, read and written as five 128-bit words. The UDF
  // value and mask, {udf_present, udf1, udf0} of the common lane, sit above bit 463.
  typedef struct packed {
    logic [UdfLaneW-1:0]    udf_mask;
    logic [UdfLaneW-1:0]    udf_value;
    logic [CommonBaseW-1:0] common_mask;
    fa_slot_kind_e          kind;
    fa_slot_state_e         state;
    logic [ActionIdxW-1:0]  action;
    logic [RuleW-1:0]       rule;
    logic [CommonBaseW-1:0] common_value;
    logic [LaneW-1:0]      lane_mask;
    logic [LaneW-1:0]      lane_value;
  } fa_tcam_entry_t;

  localparam int unsigned TcamEntryW = $bits(fa_tcam_entry_t);

  // Action word, bit 0 is permit
  typedef struct packed {
    logic [PolicerIdxW-1:0] policer_idx;
    logic                   policer_en;
    logic [DscpW-1:0]       dscp;
    logic                   dscp_en;
    logic                   cpu_copy;
    logic [2:0]             mirror_session;
    logic                   mirror_en;
    logic [InPortW-1:0]     redirect_port;
    logic                   redirect_en;
    logic                   permit;
  } fa_action_t;

  // Stored action word
  typedef struct packed {
    logic [ActionCheckW-1:0] ecc;
    fa_action_t              action;
  } fa_action_word_t;

  localparam int unsigned ActionWordW = $bits(fa_action_word_t);

  typedef enum logic [1:0] {
    COLOR_NONE   = 2'd0,
    COLOR_GREEN  = 2'd1,
    COLOR_YELLOW = 2'd2,
    COLOR_RED    = 2'd3
  } fa_color_e;

  typedef struct packed {
    logic               permit;
    logic               redirect_en;
    logic [InPortW-1:0] redirect_port;
    logic               mirror_en;
    logic [2:0]         mirror_session;
    logic               cpu_copy;
    logic               dscp_en;
    logic [DscpW-1:0]   dscp;
    fa_color_e          color;
    logic               hit;
    logic [RuleW-1:0]   rule;
    logic               error;
  } fa_result_t;

  // Range checker configuration
  typedef enum logic [1:0] {
    RANGE_OFF       = 2'd0,
    RANGE_SPORT     = 2'd1,
    RANGE_DPORT     = 2'd2,
    RANGE_FRAME_LEN = 2'd3
  } fa_range_field_e;

  typedef struct packed {
    logic [PortW-1:0] high;
    logic [PortW-1:0] low;
    fa_range_field_e  field;
  } fa_range_cfg_t;

  // UDF chunk configuration, one per profile and chunk
  typedef enum logic {
    UDF_ANCHOR_L3 = 1'b0,
    UDF_ANCHOR_L4 = 1'b1
  } fa_udf_anchor_e;

  typedef struct packed {
    logic [UdfOffsetW-1:0] offset;
    fa_udf_anchor_e        anchor;
    logic                  enable;
  } fa_udf_cfg_t;

  // Chunk configurations of the IPv4, IPv6 and MAC profiles, [profile][chunk]
  typedef fa_udf_cfg_t [NumProfiles-1:0][UdfChunks-1:0] fa_udf_cfg_set_t;

  // Partition configuration
  typedef struct packed {
    logic [GatherBits-1:0][PosW-1:0] pos;
    fa_profile_e                     profile;
    logic                            enable;
  } fa_part_cfg_t;

  // Lookup candidate from a slot, a slot pair or the TCAM
  typedef struct packed {
    logic                  valid;
    logic [RuleW-1:0]      rule;
    logic [ActionIdxW-1:0] action;
  } fa_cand_t;

  // ECC events to the status registers, one record per class
  typedef enum logic [2:0] {
    ECC_SRC_SLOT         = 3'd0,
    ECC_SRC_ACTION       = 3'd1,
    ECC_SRC_COUNTER      = 3'd2,
    ECC_SRC_SCRUB_SLOT   = 3'd3,
    ECC_SRC_SCRUB_ACTION = 3'd4,
    ECC_SRC_DIRECTORY    = 3'd5,
    ECC_SRC_LINK         = 3'd6
  } fa_ecc_src_e;

  typedef struct packed {
    logic                 valid;
    logic                 more;
    fa_ecc_src_e          source;
    logic [SlotAddrW-1:0] addr;
  } fa_ecc_event_t;

  // Repair requests to the fix queue
  typedef struct packed {
    logic                  valid;
    logic [NumBanks-1:0]   bank_mask;
    logic [BucketIdxW-1:0] bucket;
  } fa_fix_bucket_t;

  typedef struct packed {
    logic                  valid;
    logic [ActionIdxW-1:0] index;
  } fa_fix_action_t;

  // Hard error, a repaired address that failed again in the same scrub pass
  typedef struct packed {
    logic                  valid;
    logic                  is_action;
    logic [NumBanks-1:0]   bank_mask;
    logic [ActionIdxW-1:0] index;
  } fa_hard_event_t;

  // Host commands
  typedef enum logic [7:0] {
    OPC_NOP              = 8'h00,
    OPC_INSERT           = 8'h01,
    OPC_DELETE           = 8'h02,
    OPC_MODIFY_ACTION    = 8'h03,
    OPC_READ_CLEAR_CNT   = 8'h04,
    OPC_READ_CNT         = 8'h05,
    OPC_READ_POLICER     = 8'h06,
    OPC_WRITE_POLICER    = 8'h07,
    OPC_SETUP_PARTITION  = 8'h08,
    OPC_WRITE_ACTION     = 8'h09,
    OPC_WRITE_DEFAULT    = 8'h0A,
    OPC_WRITE_DSCP_COLOR = 8'h0B,
    OPC_RAW_SLOT_READ    = 8'h0C,
    OPC_RAW_SLOT_WRITE   = 8'h0D,
    OPC_RAW_TCAM_READ    = 8'h0E,
    OPC_RAW_TCAM_WRITE   = 8'h0F,
    OPC_RAW_RANGE_READ   = 8'h10,
    OPC_RAW_RANGE_WRITE  = 8'h11,
    OPC_RAW_DIR_READ     = 8'h12,
    OPC_RAW_DIR_WRITE    = 8'h13,
    OPC_RAW_CNT_WRITE    = 8'h14,
    OPC_READ_ACTION      = 8'h15,
    OPC_RAW_LINK_READ    = 8'h16,
    OPC_RAW_LINK_WRITE   = 8'h17,
    OPC_RAW_CNT_READ     = 8'h18,
    OPC_SETUP_UDF        = 8'h19
  } fa_opcode_e;

  typedef enum logic [3:0] {
    STATUS_DONE           = 4'd0,
    STATUS_RULE_EXISTS    = 4'd1,
    STATUS_RULE_NOT_FOUND = 4'd2,
    STATUS_TABLE_FULL     = 4'd3,
    STATUS_NO_RANGE       = 4'd4,
    STATUS_PART_NOT_EMPTY = 4'd5,
    STATUS_BAD_ARG        = 4'd6,
    STATUS_ECC            = 4'd7
  } fa_status_e;

  typedef struct packed {
    logic [CmdArgs-1:0][ApbDataW-1:0] args;
    logic [7:0]                       tag;
    fa_opcode_e                       opcode;
  } fa_cmd_t;

  typedef struct packed {
    logic corrected;
    logic uncorrectable;
    logic sat_bytes;
    logic sat_packets;
  } fa_cpl_flags_t;

  typedef struct packed {
    logic [127:0]  data;
    fa_cpl_flags_t flags;
    fa_status_e    status;
    logic [7:0]    tag;
    fa_opcode_e    opcode;
  } fa_cpl_t;

  // Placement limits and counts
  localparam int unsigned MaxWildcards = 2;
  localparam int unsigned MaxMoves = 4;
  localparam int unsigned MaxCombos = 16;
  localparam int unsigned CopyCountW = 7;
  localparam int unsigned PrefixCountW = 5;
  localparam int unsigned RangeLimitW = $clog2(MaxCombos + 1);
  localparam int unsigned RefCountW = RuleW + 1;
  localparam int unsigned OccW = $clog2(NumBuckets * SlotsPerBucket + 1);
  localparam int unsigned TcamOccW = $clog2(NumTcamEntries + 1);
  localparam int unsigned TcamWords = 5;
  localparam int unsigned TcamRawW = TcamWords * 128;

  // Rule directory entry, private to the update engine
  // Copy address: slot address, or TCAM entry in the low bits
  typedef struct packed {
    logic                 is_tcam;
    logic [SlotAddrW-1:0] addr;
  } fa_copy_addr_t;

  // Range checker of one range of a rule
  typedef struct packed {
    logic                 valid;
    logic [RangeIdxW-1:0] index;
  } fa_range_ref_t;

  // Directory entry data, stored with its check bits in fa_dir_word_t
  typedef struct packed {
    logic [CopyCountW-1:0] copies;
    fa_range_ref_t         len_range;
    fa_range_ref_t         dport_range;
    fa_range_ref_t         sport_range;
    fa_copy_addr_t         head;
    fa_profile_e           profile;
    logic                  used;
  } fa_dir_entry_t;

  localparam int unsigned DirEntryW = $bits(fa_dir_entry_t);

  typedef struct packed {
    logic [DirCheckW-1:0] ecc;
    fa_dir_entry_t        entry;
  } fa_dir_word_t;

  localparam int unsigned DirWordW = $bits(fa_dir_word_t);

  // Copy list link of one slot or TCAM entry
  typedef struct packed {
    logic                 next_valid;
    logic [SlotAddrW-1:0] next;
    logic                 prev_valid;
    logic [SlotAddrW-1:0] prev;
  } fa_link_t;

  localparam int unsigned LinkW = $bits(fa_link_t);

  // Stored link word of a slot; TCAM links are flops without check bits
  typedef struct packed {
    logic [LinkCheckW-1:0] ecc;
    fa_link_t              link;
  } fa_link_word_t;

  localparam int unsigned LinkWordW = $bits(fa_link_word_t);

  // Errors met by the engine, reported in data0 of an ECC completion
  typedef enum logic [1:0] {
    ERR_SLOT      = 2'd0,
    ERR_DIRECTORY = 2'd1,
    ERR_LINK      = 2'd2,
    ERR_MISMATCH  = 2'd3
  } fa_err_kind_e;

  typedef struct packed {
    logic                 valid;
    fa_err_kind_e         kind;
    logic [SlotAddrW-1:0] addr;
  } fa_engine_err_t;

  localparam int unsigned ErrKindLsb = 16;

  // Keep the first list error met, else the slot error at the lowest address
  function automatic fa_engine_err_t err_merge(fa_engine_err_t kept, fa_engine_err_t met);
    if (!met.valid || (kept.valid && kept.kind != ERR_SLOT)) begin
      return kept;
    end
    if (!kept.valid || met.kind != ERR_SLOT || met.addr < kept.addr) begin
      return met;
    end
    return kept;
  endfunction

  // Walks of a rule's copy list
  typedef enum logic [2:0] {
    WALK_CHECK    = 3'd0,
    WALK_DELETE   = 3'd1,
    WALK_MODIFY   = 3'd2,
    WALK_CLEAN    = 3'd3,
    WALK_ROLLBACK = 3'd4,
    WALK_VERIFY   = 3'd5,
    WALK_VALID    = 3'd6
  } fa_walk_e;

  // Rule of an insert command, decoded from its argument words. The UDF value and mask are 0
  // unless the insert sets its UDF-valid bit.
  typedef struct packed {
    logic [UdfW-1:0]       udf_value;
    logic [UdfW-1:0]       udf_mask;
    logic [RuleW-1:0]      rule;
    logic [ActionIdxW-1:0] action;
    fa_profile_e           profile;
    logic [AddrW-1:0]      src;
    logic [AddrW-1:0]      dst;
    logic [7:0]            src_len;
    logic [7:0]            dst_len;
    logic [ProtoW-1:0]     proto;
    logic                  proto_any;
    logic [PortW-1:0]      sport_low;
    logic [PortW-1:0]      sport_high;
    logic [PortW-1:0]      dport_low;
    logic [PortW-1:0]      dport_high;
    logic [DscpW-1:0]      dscp;
    logic [DscpW-1:0]      dscp_mask;
    logic [TcpFlagsW-1:0]  tcp_flags;
    logic [TcpFlagsW-1:0]  tcp_flags_mask;
    logic [VlanW-1:0]      vlan;
    logic                  vlan_any;
    logic [FragW-1:0]      frag;
    logic [FragW-1:0]      frag_mask;
    logic [InPortW-1:0]    in_port;
    logic [InPortW-1:0]    in_port_mask;
    logic [FrameLenW-1:0]  len_low;
    logic [FrameLenW-1:0]  len_high;
  } fa_rule_t;

  // Checkers that carry a rule's ranges
  typedef struct packed {
    fa_range_ref_t len_range;
    fa_range_ref_t dport_range;
    fa_range_ref_t sport_range;
  } fa_range_plan_t;

  // One copy to place. The slots are pending, with alt_bucket and check bits left 0.
  typedef struct packed {
    fa_slot_t              second;
    fa_slot_t              first;
    logic                  pair;
    logic [BucketIdxW-1:0] bucket1;
    logic [BucketIdxW-1:0] bucket0;
    logic [PartIdxW-1:0]   part;
  } fa_copy_t;

  // Requests to the slot placer and the rule directory
  typedef enum logic [2:0] {
    PLACE_COPY       = 3'd0,
    PLACE_CLEAR      = 3'd1,
    PLACE_VERIFY     = 3'd2,
    PLACE_MAKE_VALID = 3'd3,
    PLACE_SET_ACTION = 3'd4
  } fa_place_op_e;

  // Relocation path: move m takes the resident at slot[m] of bucket m, rule number rule[m], to
  // bucket m + 1. Bucket 0 is A or B, named by first_side, and the sides alternate along the path.
  typedef struct packed {
    logic [MaxMoves:0][BucketIdxW-1:0] bucket;
    logic [MaxMoves-1:0][RuleW-1:0]    rule;
    logic [MaxMoves-1:0][SlotIdxW-1:0] slot;
    logic [MaxMoves-1:0]               pair;
    logic                              first_side;
    logic [$clog2(MaxMoves + 1)-1:0]   moves;
  } fa_place_path_t;

  typedef enum logic [2:0] {
    DIR_OP_READ       = 3'd0,
    DIR_OP_WRITE      = 3'd1,
    DIR_OP_PREPEND    = 3'd2,
    DIR_OP_MOVE       = 3'd3,
    DIR_OP_FIRST      = 3'd4,
    DIR_OP_NEXT       = 3'd5,
    DIR_OP_LINK_READ  = 3'd6,
    DIR_OP_LINK_WRITE = 3'd7
  } fa_dir_op_e;

  // Pipeline operations from the update engine, the init walker and the scrubber
  typedef enum logic [3:0] {
    OP_NONE          = 4'd0,
    OP_BANK_READ     = 4'd1,
    OP_BANK_WRITE    = 4'd2,
    OP_TCAM_READ     = 4'd3,
    OP_TCAM_WRITE    = 4'd4,
    OP_RANGE_WRITE   = 4'd5,
    OP_PART_WRITE    = 4'd6,
    OP_ACTION_READ   = 4'd7,
    OP_ACTION_WRITE  = 4'd8,
    OP_DEFAULT_WRITE = 4'd9,
    OP_INIT          = 4'd10,
    OP_SCRUB         = 4'd11,
    OP_COUNTER       = 4'd12,
    OP_POLICER       = 4'd13,
    OP_DSCP_MAP      = 4'd14,
    OP_UDF_WRITE     = 4'd15
  } fa_op_kind_e;

  typedef struct packed {
    fa_op_kind_e                         kind;
    logic [NumBanks-1:0]                 bank_mask;
    logic [NumBanks-1:0][BucketIdxW-1:0] bucket;
    logic [RuleW-1:0]                    index;
    logic [7:0]                          word_mask;
  } fa_op_t;

  // Counter operations, carried in word_mask of an OP_COUNTER operation
  typedef enum logic [2:0] {
    CNT_HIT        = 3'd0,
    CNT_READ       = 3'd1,
    CNT_READ_CLEAR = 3'd2,
    CNT_CLEAR      = 3'd3,
    CNT_WRITE      = 3'd4,
    CNT_RAW_READ   = 3'd5,
    CNT_SCRUB      = 3'd6
  } fa_cnt_op_e;

  // A raw write takes the stored word from the bus, an encoded one the pair
  typedef struct packed {
    fa_cnt_op_e           op;
    logic                 raw;
    logic [RuleW-1:0]     rule;
    logic [FrameLenW-1:0] frame_len;
  } fa_cnt_req_t;

  // Counter pair with its sticky flags, 131 data bits
  typedef struct packed {
    logic                sat_packets;
    logic                sat_bytes;
    logic                error;
    logic [CounterW-1:0] bytes;
    logic [CounterW-1:0] packets;
  } fa_cnt_pair_t;

  // Stored counter pair, a packet word and a byte word with their own check bits
  typedef struct packed {
    logic [CntCheckW-1:0] byte_ecc;
    logic                 error;
    logic                 sat_bytes;
    logic [CounterW-1:0]  bytes;
    logic [CntCheckW-1:0] packet_ecc;
    logic                 sat_packets;
    logic [CounterW-1:0]  packets;
  } fa_cnt_word_t;

  localparam int unsigned CntWordW = $bits(fa_cnt_word_t);

  // Policer configuration, also the write data of a policer write
  localparam int unsigned RateW = 32;
  localparam int unsigned BurstW = 24;
  localparam int unsigned TokenW = 48;
  localparam int unsigned TimeW = 64;
  localparam int unsigned TokenFracW = 24;

  typedef struct packed {
    logic              aware;
    logic [BurstW-1:0] pbs;
    logic [BurstW-1:0] cbs;
    logic [RateW-1:0]  pir;
    logic [RateW-1:0]  cir;
  } fa_pol_cfg_t;

  typedef struct packed {
    logic [TokenW-1:0] tp;
    logic [TokenW-1:0] tc;
  } fa_pol_tokens_t;

  // Policer operations, carried in word_mask of an OP_POLICER operation
  typedef enum logic [2:0] {
    POL_METER = 3'd0,
    POL_READ  = 3'd1,
    POL_WRITE = 3'd2,
    POL_CLEAR = 3'd3,
    POL_MAP   = 3'd4
  } fa_pol_op_e;

  // A meter takes its pre-color from the PCP map when pcp_map is set, and so does a map write
  typedef struct packed {
    fa_pol_op_e             op;
    logic [PolicerIdxW-1:0] index;
    logic [FrameLenW-1:0]   frame_len;
    logic                   pcp_map;
    logic [DscpW-1:0]       dscp;
    fa_color_e              color;
  } fa_pol_req_t;

  // What occupies a pipeline stage
  typedef enum logic [1:0] {
    SLOT_IS_BUBBLE = 2'd0,
    SLOT_IS_KEY    = 2'd1,
    SLOT_IS_OP     = 2'd2
  } fa_stage_kind_e;

  typedef struct packed {
    fa_stage_kind_e kind;
    fa_op_t         op;
    fa_lkey_t       key;
  } fa_pipe_t;

  // Data bits of a slot covered by its code, and the slot rebuilt around them.
  // The check bits and the reserved fields are left out by design.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SlotDataW-1:0] slot_data(fa_slot_t slot);
    return {slot[307:256], slot[249:0]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic fa_slot_t slot_with_data(fa_slot_t slot, logic [SlotDataW-1:0] data);
    logic [SlotW-1:0] bits;
    bits = slot;
    bits[307:256] = data[301:250];
    bits[249:0] = data[249:0];
    return fa_slot_t'(bits);
  endfunction

  // UDF value and mask of a slot, {chunk 1, chunk 0}, from the bits that its kind leaves unused.
  // An IPv6 half holds only its own chunk, and the other chunk reads as 0.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [UdfW-1:0] slot_udf_value(fa_slot_t slot);
    logic [SlotW-1:0] bits;
    bits = slot;
    unique case (slot.kind)
      KIND_IPV4:        return bits[95:64];
      KIND_IPV6_FIRST:  return {16'b0, bits[208:193]};
      KIND_IPV6_SECOND: return {bits[157:142], 16'b0};
      default:          return bits[127:96];
    endcase
  endfunction

  function automatic logic [UdfW-1:0] slot_udf_mask(fa_slot_t slot);
    logic [SlotW-1:0] bits;
    bits = slot;
    unique case (slot.kind)
      KIND_IPV4:        return bits[127:96];
      KIND_IPV6_FIRST:  return {16'b0, bits[224:209]};
      KIND_IPV6_SECOND: return {bits[173:158], 16'b0};
      default:          return {bits[220:205], bits[178:163]};
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Slot with its UDF value and mask placed by its kind. An IPv6 half takes only its own chunk.
  function automatic fa_slot_t slot_with_udf(fa_slot_t slot, logic [UdfW-1:0] value,
                                             logic [UdfW-1:0] mask);
    logic [SlotW-1:0] bits;
    bits = slot;
    unique case (slot.kind)
      KIND_IPV4: begin
        bits[95:64]  = value;
        bits[127:96] = mask;
      end
      KIND_IPV6_FIRST: begin
        bits[208:193] = value[15:0];
        bits[224:209] = mask[15:0];
      end
      KIND_IPV6_SECOND: begin
        bits[157:142] = value[31:16];
        bits[173:158] = mask[31:16];
      end
      default: begin
        bits[127:96]  = value;
        bits[178:163] = mask[15:0];
        bits[220:205] = mask[31:16];
      end
    endcase
    return fa_slot_t'(bits);
  endfunction

  // Codes with a check matrix, by data and check bits
  function automatic bit ecc_code_known(int unsigned data_w, int unsigned check_w);
    return (data_w == SlotDataW && check_w == SlotCheckW) ||
      (data_w == ActionW && check_w == ActionCheckW) ||
      (data_w == LinkDataW && check_w == LinkCheckW) ||
      (data_w == DirDataW && check_w == DirCheckW) ||
      (data_w == CntPacketDataW && check_w == CntCheckW) ||
      (data_w == CntByteDataW && check_w == CntCheckW);
  endfunction

  // Column of one data bit in the check matrix of a code, zero for an unknown code
  function automatic logic [EccMaxCheckW-1:0] ecc_column(int unsigned data_w, int unsigned check_w,
                                                         int unsigned index);
    logic [EccMaxCheckW-1:0] column;
    column = '0;
    if (data_w == SlotDataW && check_w == SlotCheckW) begin
      column = EccMaxCheckW'(EccSlotColumns[index]);
    end else if (data_w == ActionW && check_w == ActionCheckW) begin
      column = EccMaxCheckW'(EccActionColumns[index]);
    end else if (data_w == LinkDataW && check_w == LinkCheckW) begin
      column = EccMaxCheckW'(EccLinkColumns[index]);
    end else if (data_w == DirDataW && check_w == DirCheckW) begin
      column = EccMaxCheckW'(EccDirColumns[index]);
    end else if (data_w == CntPacketDataW && check_w == CntCheckW) begin
      column = EccMaxCheckW'(EccCntPacketColumns[index]);
    end else if (data_w == CntByteDataW && check_w == CntCheckW) begin
      column = EccMaxCheckW'(EccCntByteColumns[index]);
    end
    return column;
  endfunction

  // Check bits of the small words, for encoders in engine code
  function automatic logic [ActionCheckW-1:0] ecc_check_action(fa_action_t action);
    logic [ActionCheckW-1:0] check;
    check = '0;
    for (int i = 0; i < ActionW; i++) begin
      if (action[i]) check ^= EccActionColumns[i];
    end
    return check;
  endfunction

  function automatic logic [LinkCheckW-1:0] ecc_check_link(fa_link_t link);
    logic [LinkCheckW-1:0] check;
    check = '0;
    for (int i = 0; i < LinkDataW; i++) begin
      if (link[i]) check ^= EccLinkColumns[i];
    end
    return check;
  endfunction

  function automatic logic [DirCheckW-1:0] ecc_check_dir(fa_dir_entry_t entry);
    logic [DirCheckW-1:0] check;
    check = '0;
    for (int i = 0; i < DirDataW; i++) begin
      if (entry[i]) check ^= EccDirColumns[i];
    end
    return check;
  endfunction

  function automatic logic [CntCheckW-1:0] ecc_check_cnt_packets(logic [CntPacketDataW-1:0] data);
    logic [CntCheckW-1:0] check;
    check = '0;
    for (int i = 0; i < CntPacketDataW; i++) begin
      if (data[i]) check ^= EccCntPacketColumns[i];
    end
    return check;
  endfunction

  function automatic logic [CntCheckW-1:0] ecc_check_cnt_bytes(logic [CntByteDataW-1:0] data);
    logic [CntCheckW-1:0] check;
    check = '0;
    for (int i = 0; i < CntByteDataW; i++) begin
      if (data[i]) check ^= EccCntByteColumns[i];
    end
    return check;
  endfunction

  // Slot with its check bits filled in from its covered data
  function automatic fa_slot_t ecc_encode_slot(fa_slot_t slot);
    logic [SlotDataW-1:0] data;
    logic [SlotCheckW-1:0] check;
    fa_slot_t encoded;
    data  = slot_data(slot);
    check = '0;
    for (int i = 0; i < SlotDataW; i++) begin
      if (data[i]) check ^= EccSlotColumns[i];
    end
    encoded = slot;
    encoded.ecc = check;
    return encoded;
  endfunction

  // Bucket hash functions over the 16 gathered bits
  function automatic logic [7:0] gf_xtime(logic [7:0] value);
    return {value[6:0], 1'b0} ^ (value[7] ? 8'h1D : 8'h00);
  endfunction

  function automatic logic [BucketIdxW-1:0] hash_h0(logic [GatherBits-1:0] gathered);
    return gathered[7:0] ^ gathered[15:8];
  endfunction

  function automatic logic [BucketIdxW-1:0] hash_h1(logic [GatherBits-1:0] gathered);
    return gf_xtime(gathered[7:0]) ^ gathered[15:8];
  endfunction

endpackage
