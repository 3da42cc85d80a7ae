// Reduced slot and bank write checks of the relocation proofs

// Include this in the body of a wrapper that imports fa_pkg and has the parameters SmallBucketW
// and SmallRuleW, because the reduced slot takes its widths from them.

// Reduced slot: the fields that placement reads or changes, one payload bit per word, and the
// decoder outcome of the slot as read
// All other slot bits are 0 in every bucket read and in the copy, the check bits included. The
// outcome is not a slot bit: an uncorrectable slot (unc = 1) reads as such on the status port, and
// a written slot reads uncorrectable again exactly when the writer kept it as stored.
typedef struct packed {
  logic                    unc;
  logic                    pay_hi;
  logic [SmallBucketW-1:0] alt;
  fa_slot_kind_e           kind;
  fa_slot_state_e          state;
  logic                    action;
  logic [SmallRuleW-1:0]   rule;
  logic                    pay_mid;
  logic                    pay_lo;
} small_t;

function automatic fa_slot_t expand(small_t reduced);
  fa_slot_t slot;
  slot            = '0;
  slot.rsvd_hi[0] = reduced.pay_hi;
  slot.alt_bucket = BucketIdxW'(reduced.alt);
  slot.kind       = reduced.kind;
  slot.state      = reduced.state;
  slot.action[0]  = reduced.action;
  slot.rule       = RuleW'(reduced.rule);
  slot.vlan[0]    = reduced.pay_mid;
  slot.addr[0]    = reduced.pay_lo;
  return slot;
endfunction

function automatic small_t compress(fa_slot_t slot, logic kept);
  small_t reduced;
  reduced.unc     = kept;
  reduced.pay_hi  = slot.rsvd_hi[0];
  reduced.alt     = slot.alt_bucket[SmallBucketW-1:0];
  reduced.kind    = slot.kind;
  reduced.state   = slot.state;
  reduced.action  = slot.action[0];
  reduced.rule    = slot.rule[SmallRuleW-1:0];
  reduced.pay_mid = slot.vlan[0];
  reduced.pay_lo  = slot.addr[0];
  return reduced;
endfunction

localparam fa_slot_t KeptMask = expand('1);

function automatic logic live(small_t reduced);
  return reduced.state inside {SLOT_PENDING, SLOT_VALID} && !reduced.unc;
endfunction

function automatic logic free(small_t reduced);
  return reduced.state == SLOT_EMPTY && !reduced.unc;
endfunction

// Decoder outcome of a slot as read: uncorrectable, or any other outcome that the wrapper picks
function automatic fa_ecc_status_e read_status(small_t reduced, logic corrected);
  return reduced.unc ? ECC_UNCORRECTABLE : (corrected ? ECC_CORRECTED : ECC_CLEAN);
endfunction

// The slot as written encoded, which reads clean again
function automatic small_t encoded(small_t reduced);
  small_t fixed;
  fixed     = reduced;
  fixed.unc = 1'b0;
  return fixed;
endfunction

// Build the copy of a request from its reduced fields, on partition 0
// A single copy takes its kind from a payload bit that only a pair uses otherwise, so the proofs
// place IPv4 and MAC copies alike.
function automatic fa_copy_t build_copy(logic pair, logic [SmallRuleW-1:0] rule,
                                        logic [5:0] payload, logic [SmallBucketW-1:0] bucket0,
                                        logic [SmallBucketW-1:0] bucket1);
  fa_copy_t copy;
  copy               = '0;
  copy.first.state   = SLOT_PENDING;
  copy.first.kind    = pair ? KIND_IPV6_FIRST : (payload[3] ? KIND_MAC : KIND_IPV4);
  copy.first.rule    = RuleW'(rule);
  copy.first.action  = ActionIdxW'(payload[0]);
  copy.first.addr[0] = payload[1];
  copy.first.vlan[0] = payload[2];
  if (pair) begin
    copy.second.state      = SLOT_PENDING;
    copy.second.kind       = KIND_IPV6_SECOND;
    copy.second.rule       = RuleW'(rule);
    copy.second.action     = ActionIdxW'(payload[0]);
    copy.second.addr[0]    = payload[3];
    copy.second.vlan[0]    = payload[4];
    copy.second.rsvd_hi[0] = payload[5];
  end
  copy.pair    = pair;
  copy.bucket0 = BucketIdxW'(bucket0);
  copy.bucket1 = BucketIdxW'(bucket1);
  return copy;
endfunction

// Slots of a single-copy request: its own slot, and the odd slot for a pair
function automatic logic [SlotsPerBucket-1:0] request_slots(logic [SlotIdxW-1:0] slot, logic pair);
  logic [SlotsPerBucket-1:0] slots;
  slots       = '0;
  slots[slot] = 1'b1;
  if (pair) begin
    slots[slot|SlotIdxW'(1)] = 1'b1;
  end
  return slots;
endfunction

// A write goes to one bank of partition 0, within the modeled buckets
function automatic logic write_in_partition(fa_op_t op);
  logic side;
  side = op.bank_mask[1];
  return op.bank_mask[NumBanks-1:2] == '0 && (op.bank_mask[0] ^ op.bank_mask[1]) &&
      op.bucket[side][BucketIdxW-1:SmallBucketW] == '0;
endfunction

// Judge one slot that a single-copy request changes, as its operation says
function automatic logic single_change_ok(fa_place_op_e op, logic action, small_t old_slot,
                                          small_t new_slot);
  small_t expected;
  expected = old_slot;
  case (op)
    PLACE_CLEAR:      expected = '0;
    PLACE_MAKE_VALID: expected.state = SLOT_VALID;
    PLACE_SET_ACTION: expected.action = action;
    default:          ;
  endcase
  return new_slot == encoded(expected) && (op == PLACE_CLEAR || !old_slot.unc);
endfunction
