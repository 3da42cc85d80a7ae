/* Futtsu-ACL register header */

#ifndef FA_ACL_REGS_H
#define FA_ACL_REGS_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Register offsets */
#define FA_ACL_ID               0x000u
#define FA_ACL_CTRL             0x004u
#define FA_ACL_STATUS           0x008u
#define FA_ACL_RANGE_LIMIT      0x00Cu
#define FA_ACL_IRQ_STATUS       0x010u
#define FA_ACL_IRQ_ENABLE       0x014u
#define FA_ACL_ECC_STATUS       0x018u
#define FA_ACL_UNC_ADDR         0x01Cu
#define FA_ACL_UNC_COUNT        0x020u
#define FA_ACL_CMD_COUNT        0x024u
#define FA_ACL_GUARD_COUNT      0x028u
#define FA_ACL_OVF_COUNT        0x02Cu
#define FA_ACL_SCRUB_STATUS     0x030u
#define FA_ACL_TCAM_OCC         0x034u
#define FA_ACL_COR_ADDR         0x038u
#define FA_ACL_COR_COUNT        0x03Cu
#define FA_ACL_BANK_OCC(b)      (0x040u + 4u * (uint32_t)(b))
#define FA_ACL_PART_CFG(p)      (0x060u + 4u * (uint32_t)(p))
#define FA_ACL_HARD_ADDR        0x070u
#define FA_ACL_HARD_COUNT       0x074u
#define FA_ACL_FIX_DROPS        0x078u
#define FA_ACL_SCRUB_POS        0x07Cu
#define FA_ACL_PART_POS(p, k)   (0x080u + 0x20u * (uint32_t)(p) + 4u * (uint32_t)(k))
#define FA_ACL_CMD              0x100u
#define FA_ACL_ARG(i)           ((uint32_t)(i) < FA_ACL_NUM_ARGS_LOW ? 0x104u + 4u * (uint32_t)(i) : \
                                 0x160u + 4u * ((uint32_t)(i) - FA_ACL_NUM_ARGS_LOW))
#define FA_ACL_CPL_HEAD         0x140u
#define FA_ACL_CPL_DATA(i)      (0x144u + 4u * (uint32_t)(i))
#define FA_ACL_CPL_POP          0x154u
#define FA_ACL_WALK_STATUS      0x158u
#define FA_ACL_RSVD_COUNT       0x15Cu
#define FA_ACL_UDF_CFG(p, c)    (0x170u + 8u * (uint32_t)(p) + 4u * (uint32_t)(c))

/* Geometry */
#define FA_ACL_ID_VALUE         0x46410100u
#define FA_ACL_NUM_BANKS        8u
#define FA_ACL_NUM_BUCKETS      256u
#define FA_ACL_SLOTS_PER_BUCKET 4u
#define FA_ACL_NUM_PARTITIONS   4u
#define FA_ACL_NUM_POSITIONS    16u
#define FA_ACL_MAX_POSITION     379u
#define FA_ACL_NUM_TCAM_ENTRIES 128u
#define FA_ACL_NUM_RANGES       16u
#define FA_ACL_NUM_RULES        8192u
#define FA_ACL_NUM_ACTIONS      2048u
#define FA_ACL_NUM_POLICERS     1024u
#define FA_ACL_NUM_ARGS         17u
#define FA_ACL_NUM_ARGS_LOW     15u
#define FA_ACL_CMDQ_DEPTH       16u
#define FA_ACL_CPLQ_DEPTH       16u
#define FA_ACL_LATENCY          21u
#define FA_ACL_RESULT_CREDITS   25u
#define FA_ACL_FIX_QUEUE_DEPTH  8u
#define FA_ACL_HARD_TABLE_DEPTH 8u

/* CTRL */
#define FA_ACL_CTRL_ENABLE_SHIFT        0u
#define FA_ACL_CTRL_ENABLE_MASK         0x00000001u
#define FA_ACL_CTRL_SCRUB_EN_SHIFT      1u
#define FA_ACL_CTRL_SCRUB_EN_MASK       0x00000002u
#define FA_ACL_CTRL_WALK_EN_SHIFT       2u
#define FA_ACL_CTRL_WALK_EN_MASK        0x00000004u

/* STATUS */
#define FA_ACL_STATUS_INIT_BUSY_SHIFT   0u
#define FA_ACL_STATUS_INIT_BUSY_MASK    0x00000001u
#define FA_ACL_STATUS_ENGINE_BUSY_SHIFT 1u
#define FA_ACL_STATUS_ENGINE_BUSY_MASK  0x00000002u
#define FA_ACL_STATUS_CMDQ_FULL_SHIFT   2u
#define FA_ACL_STATUS_CMDQ_FULL_MASK    0x00000004u
#define FA_ACL_STATUS_CMDQ_COUNT_SHIFT  8u
#define FA_ACL_STATUS_CMDQ_COUNT_MASK   0x00001F00u
#define FA_ACL_STATUS_CPLQ_COUNT_SHIFT  16u
#define FA_ACL_STATUS_CPLQ_COUNT_MASK   0x001F0000u

/* RANGE_LIMIT */
#define FA_ACL_RANGE_LIMIT_SHIFT        0u
#define FA_ACL_RANGE_LIMIT_MASK         0x0000001Fu
#define FA_ACL_RANGE_LIMIT_MIN          1u
#define FA_ACL_RANGE_LIMIT_MAX          16u
#define FA_ACL_RANGE_LIMIT_DEFAULT      8u

/* IRQ_STATUS and IRQ_ENABLE */
#define FA_ACL_IRQ_CPL_SHIFT            0u
#define FA_ACL_IRQ_CPL_MASK             0x00000001u
#define FA_ACL_IRQ_UNCORRECTABLE_SHIFT  1u
#define FA_ACL_IRQ_UNCORRECTABLE_MASK   0x00000002u
#define FA_ACL_IRQ_CMD_OVERFLOW_SHIFT   2u
#define FA_ACL_IRQ_CMD_OVERFLOW_MASK    0x00000004u
#define FA_ACL_IRQ_INIT_DONE_SHIFT      3u
#define FA_ACL_IRQ_INIT_DONE_MASK       0x00000008u
#define FA_ACL_IRQ_COUNTER_SAT_SHIFT    4u
#define FA_ACL_IRQ_COUNTER_SAT_MASK     0x00000010u
#define FA_ACL_IRQ_CORRECTED_SHIFT      5u
#define FA_ACL_IRQ_CORRECTED_MASK       0x00000020u
#define FA_ACL_IRQ_HARD_ERROR_SHIFT     6u
#define FA_ACL_IRQ_HARD_ERROR_MASK      0x00000040u
#define FA_ACL_IRQ_RESERVED_KEY_SHIFT   7u
#define FA_ACL_IRQ_RESERVED_KEY_MASK    0x00000080u
#define FA_ACL_IRQ_ALL_MASK             0x000000FFu

/* ECC_STATUS, one record per class, RW1C on bits 0 and 8 */
#define FA_ACL_ECC_UNC_VALID_SHIFT      0u
#define FA_ACL_ECC_UNC_VALID_MASK       0x00000001u
#define FA_ACL_ECC_UNC_MORE_SHIFT       1u
#define FA_ACL_ECC_UNC_MORE_MASK        0x00000002u
#define FA_ACL_ECC_UNC_SOURCE_SHIFT     2u
#define FA_ACL_ECC_UNC_SOURCE_MASK      0x0000001Cu
#define FA_ACL_ECC_COR_VALID_SHIFT      8u
#define FA_ACL_ECC_COR_VALID_MASK       0x00000100u
#define FA_ACL_ECC_COR_MORE_SHIFT       9u
#define FA_ACL_ECC_COR_MORE_MASK        0x00000200u
#define FA_ACL_ECC_COR_SOURCE_SHIFT     10u
#define FA_ACL_ECC_COR_SOURCE_MASK      0x00001C00u

/* Event sources */
#define FA_ACL_ECC_SRC_SLOT             0u
#define FA_ACL_ECC_SRC_ACTION           1u
#define FA_ACL_ECC_SRC_COUNTER          2u
#define FA_ACL_ECC_SRC_SCRUB_SLOT       3u
#define FA_ACL_ECC_SRC_SCRUB_ACTION     4u
#define FA_ACL_ECC_SRC_DIRECTORY        5u
#define FA_ACL_ECC_SRC_LINK             6u

/* UNC_ADDR and COR_ADDR: slot address, action index or rule number, by source */
#define FA_ACL_ECC_ADDR_SHIFT           0u
#define FA_ACL_ECC_ADDR_MASK            0x00001FFFu

/* HARD_ADDR */
#define FA_ACL_HARD_INDEX_SHIFT         0u
#define FA_ACL_HARD_INDEX_MASK          0x000007FFu
#define FA_ACL_HARD_BANK_MASK_SHIFT     16u
#define FA_ACL_HARD_BANK_MASK_MASK      0x00FF0000u
#define FA_ACL_HARD_IS_ACTION_SHIFT     31u
#define FA_ACL_HARD_IS_ACTION_MASK      0x80000000u

/* SCRUB_STATUS and SCRUB_POS */
#define FA_ACL_SCRUB_NEXT_BUCKET_SHIFT  0u
#define FA_ACL_SCRUB_NEXT_BUCKET_MASK   0x000000FFu
#define FA_ACL_SCRUB_PASSES_SHIFT       16u
#define FA_ACL_SCRUB_PASSES_MASK        0xFFFF0000u
#define FA_ACL_SCRUB_NEXT_ACTION_SHIFT  0u
#define FA_ACL_SCRUB_NEXT_ACTION_MASK   0x000007FFu
#define FA_ACL_SCRUB_NEXT_COUNTER_SHIFT 16u
#define FA_ACL_SCRUB_NEXT_COUNTER_MASK  0x1FFF0000u

/* WALK_STATUS */
#define FA_ACL_WALK_NEXT_SHIFT          0u
#define FA_ACL_WALK_NEXT_MASK           0x00001FFFu
#define FA_ACL_WALK_PASSES_SHIFT        16u
#define FA_ACL_WALK_PASSES_MASK         0xFFFF0000u

/* Occupancy */
#define FA_ACL_TCAM_OCC_SHIFT           0u
#define FA_ACL_TCAM_OCC_MASK            0x000000FFu
#define FA_ACL_BANK_OCC_SHIFT           0u
#define FA_ACL_BANK_OCC_MASK            0x000007FFu

/* PART_CFG and PART_POS */
#define FA_ACL_PART_CFG_ENABLE_SHIFT    0u
#define FA_ACL_PART_CFG_ENABLE_MASK     0x00000001u
#define FA_ACL_PART_CFG_PROFILE_SHIFT   1u
#define FA_ACL_PART_CFG_PROFILE_MASK    0x00000002u
#define FA_ACL_PART_CFG_PROFILE_HI_SHIFT 2u
#define FA_ACL_PART_CFG_PROFILE_HI_MASK 0x00000004u
#define FA_ACL_PART_POS_EVEN_SHIFT      0u
#define FA_ACL_PART_POS_EVEN_MASK       0x000001FFu
#define FA_ACL_PART_POS_ODD_SHIFT       16u
#define FA_ACL_PART_POS_ODD_MASK        0x01FF0000u

/* UDF_CFG */
#define FA_ACL_UDF_CFG_ENABLE_SHIFT     0u
#define FA_ACL_UDF_CFG_ENABLE_MASK      0x00000001u
#define FA_ACL_UDF_CFG_ANCHOR_SHIFT     1u
#define FA_ACL_UDF_CFG_ANCHOR_MASK      0x00000002u
#define FA_ACL_UDF_CFG_OFFSET_SHIFT     8u
#define FA_ACL_UDF_CFG_OFFSET_MASK      0x00003F00u

/* CMD */
#define FA_ACL_CMD_OPCODE_SHIFT         0u
#define FA_ACL_CMD_OPCODE_MASK          0x000000FFu
#define FA_ACL_CMD_TAG_SHIFT            8u
#define FA_ACL_CMD_TAG_MASK             0x0000FF00u

/* CPL_HEAD */
#define FA_ACL_CPL_OPCODE_SHIFT         0u
#define FA_ACL_CPL_OPCODE_MASK          0x000000FFu
#define FA_ACL_CPL_TAG_SHIFT            8u
#define FA_ACL_CPL_TAG_MASK             0x0000FF00u
#define FA_ACL_CPL_STATUS_SHIFT         16u
#define FA_ACL_CPL_STATUS_MASK          0x000F0000u
#define FA_ACL_CPL_SAT_PACKETS_SHIFT    20u
#define FA_ACL_CPL_SAT_PACKETS_MASK     0x00100000u
#define FA_ACL_CPL_SAT_BYTES_SHIFT      21u
#define FA_ACL_CPL_SAT_BYTES_MASK       0x00200000u
#define FA_ACL_CPL_UNCORRECTABLE_SHIFT  22u
#define FA_ACL_CPL_UNCORRECTABLE_MASK   0x00400000u
#define FA_ACL_CPL_CORRECTED_SHIFT      23u
#define FA_ACL_CPL_CORRECTED_MASK       0x00800000u
#define FA_ACL_CPL_VALID_SHIFT          31u
#define FA_ACL_CPL_VALID_MASK           0x80000000u

/* Opcodes */
#define FA_ACL_OPC_NOP                  0x00u
#define FA_ACL_OPC_INSERT               0x01u
#define FA_ACL_OPC_DELETE               0x02u
#define FA_ACL_OPC_MODIFY_ACTION        0x03u
#define FA_ACL_OPC_READ_CLEAR_CNT       0x04u
#define FA_ACL_OPC_READ_CNT             0x05u
#define FA_ACL_OPC_READ_POLICER         0x06u
#define FA_ACL_OPC_WRITE_POLICER        0x07u
#define FA_ACL_OPC_SETUP_PARTITION      0x08u
#define FA_ACL_OPC_WRITE_ACTION         0x09u
#define FA_ACL_OPC_WRITE_DEFAULT        0x0Au
#define FA_ACL_OPC_WRITE_DSCP_COLOR     0x0Bu
#define FA_ACL_OPC_RAW_SLOT_READ        0x0Cu
#define FA_ACL_OPC_RAW_SLOT_WRITE       0x0Du
#define FA_ACL_OPC_RAW_TCAM_READ        0x0Eu
#define FA_ACL_OPC_RAW_TCAM_WRITE       0x0Fu
#define FA_ACL_OPC_RAW_RANGE_READ       0x10u
#define FA_ACL_OPC_RAW_RANGE_WRITE      0x11u
#define FA_ACL_OPC_RAW_DIR_READ         0x12u
#define FA_ACL_OPC_RAW_DIR_WRITE        0x13u
#define FA_ACL_OPC_RAW_CNT_WRITE        0x14u
#define FA_ACL_OPC_READ_ACTION          0x15u
#define FA_ACL_OPC_RAW_LINK_READ        0x16u
#define FA_ACL_OPC_RAW_LINK_WRITE       0x17u
#define FA_ACL_OPC_RAW_CNT_READ         0x18u
#define FA_ACL_OPC_SETUP_UDF            0x19u

/* Completion status codes */
#define FA_ACL_ST_DONE                  0u
#define FA_ACL_ST_RULE_EXISTS           1u
#define FA_ACL_ST_RULE_NOT_FOUND        2u
#define FA_ACL_ST_TABLE_FULL            3u
#define FA_ACL_ST_NO_RANGE              4u
#define FA_ACL_ST_PART_NOT_EMPTY        5u
#define FA_ACL_ST_BAD_ARG               6u
#define FA_ACL_ST_ECC                   7u

/* Argument fields shared by several commands */
#define FA_ACL_ARG_RULE_SHIFT           0u
#define FA_ACL_ARG_RULE_MASK            0x00001FFFu
#define FA_ACL_ARG_ACTION_SHIFT         16u
#define FA_ACL_ARG_ACTION_MASK          0x07FF0000u
#define FA_ACL_ARG_POLICER_SHIFT        0u
#define FA_ACL_ARG_POLICER_MASK         0x000003FFu
#define FA_ACL_ARG_WORD_SHIFT           16u
#define FA_ACL_ARG_WORD_MASK            0x00030000u

/* INSERT arguments */
#define FA_ACL_INS_PROFILE_SHIFT        31u
#define FA_ACL_INS_PROFILE_MASK         0x80000000u
#define FA_ACL_INS_PROFILE_HI_SHIFT     30u
#define FA_ACL_INS_PROFILE_HI_MASK      0x40000000u
#define FA_ACL_INS_UDF_VALID_SHIFT      29u
#define FA_ACL_INS_UDF_VALID_MASK       0x20000000u
#define FA_ACL_INS_ARG_UDF_VALUE        15u
#define FA_ACL_INS_ARG_UDF_MASK         16u
#define FA_ACL_INS_UDF_CHUNK0_SHIFT     0u
#define FA_ACL_INS_UDF_CHUNK0_MASK      0x0000FFFFu
#define FA_ACL_INS_UDF_CHUNK1_SHIFT     16u
#define FA_ACL_INS_UDF_CHUNK1_MASK      0xFFFF0000u
#define FA_ACL_INS_MAC_MAX_LEN          48u
#define FA_ACL_INS_PCP_SHIFT            0u
#define FA_ACL_INS_PCP_MASK             0x00000007u
#define FA_ACL_INS_PCP_MASK_SHIFT       8u
#define FA_ACL_INS_PCP_MASK_MASK        0x00000700u
#define FA_ACL_INS_SRC_ARG              1u
#define FA_ACL_INS_DST_ARG              5u
#define FA_ACL_INS_SRC_LEN_SHIFT        0u
#define FA_ACL_INS_SRC_LEN_MASK         0x000000FFu
#define FA_ACL_INS_DST_LEN_SHIFT        8u
#define FA_ACL_INS_DST_LEN_MASK         0x0000FF00u
#define FA_ACL_INS_PROTO_SHIFT          16u
#define FA_ACL_INS_PROTO_MASK           0x00FF0000u
#define FA_ACL_INS_PROTO_ANY_SHIFT      24u
#define FA_ACL_INS_PROTO_ANY_MASK       0x01000000u
#define FA_ACL_INS_LOW_SHIFT            0u
#define FA_ACL_INS_LOW_MASK             0x0000FFFFu
#define FA_ACL_INS_HIGH_SHIFT           16u
#define FA_ACL_INS_HIGH_MASK            0xFFFF0000u
#define FA_ACL_INS_DSCP_SHIFT           0u
#define FA_ACL_INS_DSCP_MASK            0x0000003Fu
#define FA_ACL_INS_DSCP_MASK_SHIFT      8u
#define FA_ACL_INS_DSCP_MASK_MASK       0x00003F00u
#define FA_ACL_INS_TCP_FLAGS_SHIFT      16u
#define FA_ACL_INS_TCP_FLAGS_MASK       0x00FF0000u
#define FA_ACL_INS_TCP_MASK_SHIFT       24u
#define FA_ACL_INS_TCP_MASK_MASK        0xFF000000u
#define FA_ACL_INS_VLAN_SHIFT           0u
#define FA_ACL_INS_VLAN_MASK            0x00000FFFu
#define FA_ACL_INS_VLAN_ANY_SHIFT       12u
#define FA_ACL_INS_VLAN_ANY_MASK        0x00001000u
#define FA_ACL_INS_FRAG_SHIFT           14u
#define FA_ACL_INS_FRAG_MASK            0x0000C000u
#define FA_ACL_INS_IN_PORT_SHIFT        16u
#define FA_ACL_INS_IN_PORT_MASK         0x003F0000u
#define FA_ACL_INS_IN_PORT_MASK_SHIFT   22u
#define FA_ACL_INS_IN_PORT_MASK_MASK    0x0FC00000u
#define FA_ACL_INS_FRAG_MASK_SHIFT      28u
#define FA_ACL_INS_FRAG_MASK_MASK       0x30000000u
#define FA_ACL_INS_LEN_LOW_SHIFT        0u
#define FA_ACL_INS_LEN_LOW_MASK         0x00003FFFu
#define FA_ACL_INS_LEN_HIGH_SHIFT       16u
#define FA_ACL_INS_LEN_HIGH_MASK        0x3FFF0000u
#define FA_ACL_INS_ARG_LENS_PROTO       9u
#define FA_ACL_INS_ARG_SPORT            10u
#define FA_ACL_INS_ARG_DPORT            11u
#define FA_ACL_INS_ARG_DSCP_TCP         12u
#define FA_ACL_INS_ARG_VLAN_PORT_FRAG   13u
#define FA_ACL_INS_ARG_FRAME_LEN        14u

/* WRITE_POLICER arguments */
#define FA_ACL_POL_ARG_CIR              1u
#define FA_ACL_POL_ARG_PIR              2u
#define FA_ACL_POL_ARG_CBS              3u
#define FA_ACL_POL_ARG_PBS              4u
#define FA_ACL_POL_COLOR_AWARE_SHIFT    16u
#define FA_ACL_POL_COLOR_AWARE_MASK     0x00010000u
#define FA_ACL_POL_BURST_MASK           0x00FFFFFFu
#define FA_ACL_POL_FRAC_BITS            24u

/* SETUP_PARTITION arguments, positions as in PART_POS */
#define FA_ACL_SETUP_ARG_POS(k)         (1u + (uint32_t)(k))
#define FA_ACL_SETUP_PART_SHIFT         0u
#define FA_ACL_SETUP_PART_MASK          0x00000003u
#define FA_ACL_SETUP_ENABLE_SHIFT       8u
#define FA_ACL_SETUP_ENABLE_MASK        0x00000100u
#define FA_ACL_SETUP_PROFILE_SHIFT      9u
#define FA_ACL_SETUP_PROFILE_MASK       0x00000200u
#define FA_ACL_SETUP_PROFILE_HI_SHIFT   10u
#define FA_ACL_SETUP_PROFILE_HI_MASK    0x00000400u

/* SETUP_UDF arguments */
#define FA_ACL_SETUP_UDF_PROFILE_SHIFT  0u
#define FA_ACL_SETUP_UDF_PROFILE_MASK   0x00000003u
#define FA_ACL_SETUP_UDF_CHUNK_SHIFT    4u
#define FA_ACL_SETUP_UDF_CHUNK_MASK     0x00000010u
#define FA_ACL_SETUP_UDF_ENABLE_SHIFT   8u
#define FA_ACL_SETUP_UDF_ENABLE_MASK    0x00000100u
#define FA_ACL_SETUP_UDF_ANCHOR_SHIFT   9u
#define FA_ACL_SETUP_UDF_ANCHOR_MASK    0x00000200u
#define FA_ACL_SETUP_UDF_OFFSET_SHIFT   16u
#define FA_ACL_SETUP_UDF_OFFSET_MASK    0x003F0000u

/* User-defined fields */
#define FA_ACL_UDF_CHUNKS               2u
#define FA_ACL_UDF_WINDOW_BYTES         64u
#define FA_ACL_UDF_OFFSET_MAX           63u
#define FA_ACL_UDF_ANCHOR_L3            0u
#define FA_ACL_UDF_ANCHOR_L4            1u

/* WRITE_ACTION and READ_ACTION arguments */
#define FA_ACL_WACT_INDEX_SHIFT         0u
#define FA_ACL_WACT_INDEX_MASK          0x000007FFu
#define FA_ACL_WACT_RAW_SHIFT           16u
#define FA_ACL_WACT_RAW_MASK            0x00010000u
#define FA_ACL_WACT_ARG_ACTION          1u
#define FA_ACL_WACT_ARG_CHECK           2u
#define FA_ACL_RACT_DATA_ACTION         0u
#define FA_ACL_RACT_DATA_CHECK          1u

/* WRITE_DEFAULT arguments */
#define FA_ACL_WDEF_PROFILE_SHIFT       0u
#define FA_ACL_WDEF_PROFILE_MASK        0x00000001u
#define FA_ACL_WDEF_FAIL_SAFE_SHIFT     1u
#define FA_ACL_WDEF_FAIL_SAFE_MASK      0x00000002u
#define FA_ACL_WDEF_PROFILE_HI_SHIFT    2u
#define FA_ACL_WDEF_PROFILE_HI_MASK     0x00000004u

/* WRITE_DSCP_COLOR arguments */
#define FA_ACL_WDSCP_DSCP_SHIFT         0u
#define FA_ACL_WDSCP_DSCP_MASK          0x0000003Fu
#define FA_ACL_WDSCP_COLOR_SHIFT        8u
#define FA_ACL_WDSCP_COLOR_MASK         0x00000300u
#define FA_ACL_WDSCP_PCP_SHIFT          0u
#define FA_ACL_WDSCP_PCP_MASK           0x00000007u
#define FA_ACL_WDSCP_PCP_MAP_SHIFT      16u
#define FA_ACL_WDSCP_PCP_MAP_MASK       0x00010000u

/* Colors */
#define FA_ACL_COLOR_NONE               0u
#define FA_ACL_COLOR_GREEN              1u
#define FA_ACL_COLOR_YELLOW             2u
#define FA_ACL_COLOR_RED                3u

/* RAW_SLOT_READ and RAW_SLOT_WRITE arguments */
#define FA_ACL_RAW_SLOT_ADDR_SHIFT      0u
#define FA_ACL_RAW_SLOT_ADDR_MASK       0x00001FFFu
#define FA_ACL_RAW_SLOT_RAW_SHIFT       24u
#define FA_ACL_RAW_SLOT_RAW_MASK        0x01000000u
#define FA_ACL_SLOT_WORDS               3u
/* Check bits of a slot in word 2, data bits 63:54, which is ARG2 or data1 bits 31:22 */
#define FA_ACL_SLOT_WORD2_ECC_SHIFT     22u
#define FA_ACL_SLOT_WORD2_ECC_MASK      0xFFC00000u

/* Slot address */
#define FA_ACL_SLOT_ADDR_BANK_SHIFT     10u
#define FA_ACL_SLOT_ADDR_BANK_MASK      0x00001C00u
#define FA_ACL_SLOT_ADDR_BUCKET_SHIFT   2u
#define FA_ACL_SLOT_ADDR_BUCKET_MASK    0x000003FCu
#define FA_ACL_SLOT_ADDR_SLOT_SHIFT     0u
#define FA_ACL_SLOT_ADDR_SLOT_MASK      0x00000003u
#define FA_ACL_SLOT_ADDR(bank, bucket, slot) \
  ((((uint32_t)(bank) & 0x7u) << 10) | (((uint32_t)(bucket) & 0xFFu) << 2) | ((uint32_t)(slot) & 0x3u))

/* RAW_TCAM_READ and RAW_TCAM_WRITE arguments */
#define FA_ACL_RAW_TCAM_ENTRY_SHIFT     0u
#define FA_ACL_RAW_TCAM_ENTRY_MASK      0x0000007Fu
#define FA_ACL_RAW_TCAM_WORD_SHIFT      16u
#define FA_ACL_RAW_TCAM_WORD_MASK       0x00070000u
#define FA_ACL_TCAM_WORDS               5u
/* Word 4 holds entry bits 531:512 in its bits 19:0 */
#define FA_ACL_TCAM_WORD4_MASK          0x000FFFFFu

/* RAW_RANGE_READ and RAW_RANGE_WRITE */
#define FA_ACL_RAW_RANGE_INDEX_SHIFT    0u
#define FA_ACL_RAW_RANGE_INDEX_MASK     0x0000000Fu
#define FA_ACL_RANGE_FIELD_SHIFT        0u
#define FA_ACL_RANGE_FIELD_MASK         0x00000003u
#define FA_ACL_RANGE_REFCOUNT_SHIFT     16u
#define FA_ACL_RANGE_REFCOUNT_MASK      0x3FFF0000u
#define FA_ACL_RANGE_LOW_SHIFT          0u
#define FA_ACL_RANGE_LOW_MASK           0x0000FFFFu
#define FA_ACL_RANGE_HIGH_SHIFT         16u
#define FA_ACL_RANGE_HIGH_MASK          0xFFFF0000u
#define FA_ACL_RANGE_FIELD_OFF          0u
#define FA_ACL_RANGE_FIELD_SPORT        1u
#define FA_ACL_RANGE_FIELD_DPORT        2u
#define FA_ACL_RANGE_FIELD_FRAME_LEN    3u

/* RAW_CNT_WRITE arguments */
#define FA_ACL_RAW_CNT_ARG_PACKETS      1u
#define FA_ACL_RAW_CNT_ARG_BYTES        3u
#define FA_ACL_RAW_CNT_ARG_CHECK        5u
#define FA_ACL_RAW_CNT_RAW_SHIFT        16u
#define FA_ACL_RAW_CNT_RAW_MASK         0x00010000u
#define FA_ACL_RAW_CNT_SAT_PACKETS_SHIFT 17u
#define FA_ACL_RAW_CNT_SAT_PACKETS_MASK 0x00020000u
#define FA_ACL_RAW_CNT_SAT_BYTES_SHIFT  18u
#define FA_ACL_RAW_CNT_SAT_BYTES_MASK   0x00040000u
#define FA_ACL_RAW_CNT_ERROR_SHIFT      19u
#define FA_ACL_RAW_CNT_ERROR_MASK       0x00080000u
#define FA_ACL_RAW_CNT_PACKET_CHECK_SHIFT 0u
#define FA_ACL_RAW_CNT_PACKET_CHECK_MASK 0x000000FFu
#define FA_ACL_RAW_CNT_BYTE_CHECK_SHIFT 8u
#define FA_ACL_RAW_CNT_BYTE_CHECK_MASK  0x0000FF00u

/* RAW_CNT_READ arguments and data */
#define FA_ACL_RAW_CNT_WORD_SHIFT       16u
#define FA_ACL_RAW_CNT_WORD_MASK        0x00010000u
#define FA_ACL_RAW_CNT_WORD_PACKETS     0u
#define FA_ACL_RAW_CNT_WORD_BYTES       1u
#define FA_ACL_RAW_CNT_DATA_SAT_SHIFT   0u
#define FA_ACL_RAW_CNT_DATA_SAT_MASK    0x00000001u
#define FA_ACL_RAW_CNT_DATA_ERROR_SHIFT 1u
#define FA_ACL_RAW_CNT_DATA_ERROR_MASK  0x00000002u
#define FA_ACL_RAW_CNT_DATA_CHECK_SHIFT 8u
#define FA_ACL_RAW_CNT_DATA_CHECK_MASK  0x0000FF00u

/* Stored counter words: packet word {check[7:0], sat_packets, packets[63:0]} of 73 bits and
   byte word {check[7:0], error, sat_bytes, bytes[63:0]} of 74 bits */
#define FA_ACL_CNT_PACKET_DATA_BITS     65u
#define FA_ACL_CNT_BYTE_DATA_BITS       66u
#define FA_ACL_CNT_CHECK_BITS           8u
#define FA_ACL_CNT_SAT_LSB              64u
#define FA_ACL_CNT_ERROR_LSB            65u

/* Action word */
#define FA_ACL_ACT_PERMIT_SHIFT         0u
#define FA_ACL_ACT_PERMIT_MASK          0x00000001u
#define FA_ACL_ACT_REDIRECT_EN_SHIFT    1u
#define FA_ACL_ACT_REDIRECT_EN_MASK     0x00000002u
#define FA_ACL_ACT_REDIRECT_PORT_SHIFT  2u
#define FA_ACL_ACT_REDIRECT_PORT_MASK   0x000000FCu
#define FA_ACL_ACT_MIRROR_EN_SHIFT      8u
#define FA_ACL_ACT_MIRROR_EN_MASK       0x00000100u
#define FA_ACL_ACT_MIRROR_SESSION_SHIFT 9u
#define FA_ACL_ACT_MIRROR_SESSION_MASK  0x00000E00u
#define FA_ACL_ACT_CPU_COPY_SHIFT       12u
#define FA_ACL_ACT_CPU_COPY_MASK        0x00001000u
#define FA_ACL_ACT_DSCP_EN_SHIFT        13u
#define FA_ACL_ACT_DSCP_EN_MASK         0x00002000u
#define FA_ACL_ACT_DSCP_SHIFT           14u
#define FA_ACL_ACT_DSCP_MASK            0x000FC000u
#define FA_ACL_ACT_POLICER_EN_SHIFT     20u
#define FA_ACL_ACT_POLICER_EN_MASK      0x00100000u
#define FA_ACL_ACT_POLICER_IDX_SHIFT    21u
#define FA_ACL_ACT_POLICER_IDX_MASK     0x7FE00000u
#define FA_ACL_ACT_MASK                 0x7FFFFFFFu

/* Stored action word, {check[6:0], action[30:0]} */
#define FA_ACL_ACT_CHECK_BITS           7u
#define FA_ACL_ACT_CHECK_MASK           0x0000007Fu

/* Slot fields within the 320-bit slot */
#define FA_ACL_SLOT_ECC_LSB             310u
#define FA_ACL_SLOT_ECC_WIDTH           10u
#define FA_ACL_SLOT_RSVD_HI_LSB         308u
#define FA_ACL_SLOT_RSVD_HI_WIDTH       2u
#define FA_ACL_SLOT_ALT_BUCKET_LSB      300u
#define FA_ACL_SLOT_ALT_BUCKET_WIDTH    8u
#define FA_ACL_SLOT_KIND_LSB            298u
#define FA_ACL_SLOT_KIND_WIDTH          2u
#define FA_ACL_SLOT_STATE_LSB           296u
#define FA_ACL_SLOT_STATE_WIDTH         2u
#define FA_ACL_SLOT_ACTION_LSB          285u
#define FA_ACL_SLOT_ACTION_WIDTH        11u
#define FA_ACL_SLOT_RULE_LSB            272u
#define FA_ACL_SLOT_RULE_WIDTH          13u
#define FA_ACL_SLOT_RANGE_REQ_LSB       256u
#define FA_ACL_SLOT_RANGE_REQ_WIDTH     16u
#define FA_ACL_SLOT_RSVD_MID_LSB        250u
#define FA_ACL_SLOT_RSVD_MID_WIDTH      6u
#define FA_ACL_SLOT_VLAN_ANY_LSB        249u
#define FA_ACL_SLOT_VLAN_LSB            237u
#define FA_ACL_SLOT_VLAN_WIDTH          12u
#define FA_ACL_SLOT_FRAG_MASK_LSB       235u
#define FA_ACL_SLOT_FRAG_LSB            233u
#define FA_ACL_SLOT_FRAG_WIDTH          2u
#define FA_ACL_SLOT_IN_PORT_MASK_LSB    227u
#define FA_ACL_SLOT_IN_PORT_LSB         221u
#define FA_ACL_SLOT_IN_PORT_WIDTH       6u
#define FA_ACL_SLOT_TCP_FLAGS_MASK_LSB  213u
#define FA_ACL_SLOT_TCP_FLAGS_LSB       205u
#define FA_ACL_SLOT_TCP_FLAGS_WIDTH     8u
#define FA_ACL_SLOT_DSCP_MASK_LSB       199u
#define FA_ACL_SLOT_DSCP_LSB            193u
#define FA_ACL_SLOT_DSCP_WIDTH          6u
#define FA_ACL_SLOT_PROTO_ANY_LSB       192u
#define FA_ACL_SLOT_PROTO_LSB           184u
#define FA_ACL_SLOT_PROTO_WIDTH         8u
#define FA_ACL_SLOT_DPORT_LEN_LSB       179u
#define FA_ACL_SLOT_DPORT_LSB           163u
#define FA_ACL_SLOT_SPORT_LEN_LSB       158u
#define FA_ACL_SLOT_SPORT_LSB           142u
#define FA_ACL_SLOT_PORT_LEN_WIDTH      5u
#define FA_ACL_SLOT_PORT_WIDTH          16u
#define FA_ACL_SLOT_ADDR_LEN_B_LSB      136u
#define FA_ACL_SLOT_ADDR_LEN_B_WIDTH    6u
#define FA_ACL_SLOT_ADDR_LEN_A_LSB      128u
#define FA_ACL_SLOT_ADDR_LEN_A_WIDTH    8u
#define FA_ACL_SLOT_ADDR_LSB            0u
#define FA_ACL_SLOT_ADDR_WIDTH          128u

/* Key profiles */
#define FA_ACL_PROFILE_IPV4             0u
#define FA_ACL_PROFILE_IPV6             1u
#define FA_ACL_PROFILE_MAC              2u
#define FA_ACL_PROFILE_RESERVED         3u

/* Slot kind and state */
#define FA_ACL_KIND_IPV4                0u
#define FA_ACL_KIND_IPV6_FIRST          1u
#define FA_ACL_KIND_IPV6_SECOND         2u
#define FA_ACL_KIND_MAC                 3u
#define FA_ACL_STATE_EMPTY              0u
#define FA_ACL_STATE_PENDING            1u
#define FA_ACL_STATE_VALID              2u

/* TCAM entry fields within the 532-bit entry */
#define FA_ACL_TCAM_UDF_MASK_LSB        498u
#define FA_ACL_TCAM_UDF_VALUE_LSB       464u
#define FA_ACL_TCAM_UDF_WIDTH           34u
#define FA_ACL_TCAM_COMMON_MASK_LSB     374u
#define FA_ACL_TCAM_KIND_LSB            372u
#define FA_ACL_TCAM_STATE_LSB           370u
#define FA_ACL_TCAM_ACTION_LSB          359u
#define FA_ACL_TCAM_RULE_LSB            346u
#define FA_ACL_TCAM_COMMON_VALUE_LSB    256u
#define FA_ACL_TCAM_COMMON_WIDTH        90u
#define FA_ACL_TCAM_LANE_MASK_LSB       128u
#define FA_ACL_TCAM_LANE_VALUE_LSB      0u
#define FA_ACL_TCAM_LANE_WIDTH          128u

/* Common lane fields */
#define FA_ACL_COMMON_SPORT_LSB         0u
#define FA_ACL_COMMON_DPORT_LSB         16u
#define FA_ACL_COMMON_PROTO_LSB         32u
#define FA_ACL_COMMON_DSCP_LSB          40u
#define FA_ACL_COMMON_TCP_FLAGS_LSB     46u
#define FA_ACL_COMMON_VLAN_LSB          54u
#define FA_ACL_COMMON_IN_PORT_LSB       66u
#define FA_ACL_COMMON_FRAG_LSB          72u
#define FA_ACL_COMMON_RANGE_HIT_LSB     74u
#define FA_ACL_COMMON_UDF0_LSB          90u
#define FA_ACL_COMMON_UDF1_LSB          106u
#define FA_ACL_COMMON_UDF_PRESENT_LSB   122u
#define FA_ACL_GATHER_COMMON_BASE       256u

/* Rule directory entry, 39 bits: bits 31:0 in the first word, 38:32 in the second, and the
   seven check bits in the third (RAW_DIR_WRITE ARG1 to ARG3, RAW_DIR_READ data0 to data2) */
#define FA_ACL_DIR_USED_SHIFT           0u
#define FA_ACL_DIR_USED_MASK            0x00000001u
#define FA_ACL_DIR_PROFILE_SHIFT        1u
#define FA_ACL_DIR_PROFILE_MASK         0x00000006u
#define FA_ACL_DIR_HEAD_SHIFT           3u
#define FA_ACL_DIR_HEAD_MASK            0x0001FFF8u
#define FA_ACL_DIR_SPORT_RANGE_SHIFT    17u
#define FA_ACL_DIR_SPORT_RANGE_MASK     0x003E0000u
#define FA_ACL_DIR_DPORT_RANGE_SHIFT    22u
#define FA_ACL_DIR_DPORT_RANGE_MASK     0x07C00000u
#define FA_ACL_DIR_LEN_RANGE_SHIFT      27u
#define FA_ACL_DIR_LEN_RANGE_MASK       0xF8000000u
#define FA_ACL_DIR_COPIES_LSB           32u
#define FA_ACL_DIR_COPIES_WIDTH         7u
#define FA_ACL_DIR_COPIES_HI_SHIFT      0u
#define FA_ACL_DIR_COPIES_HI_MASK       0x0000007Fu
#define FA_ACL_DIR_HIGH_MASK            0x0000007Fu
#define FA_ACL_DIR_CHECK_BITS           7u
#define FA_ACL_DIR_CHECK_MASK           0x0000007Fu
#define FA_ACL_DIR_HEAD_IS_TCAM         0x2000u
#define FA_ACL_DIR_WRITE_RAW            0x01000000u

/* Copy link word, 28 bits, with seven check bits in the next word (RAW_LINK_WRITE ARG2,
   RAW_LINK_READ data1); a TCAM entry's link has no check bits */
#define FA_ACL_LINK_PREV_SHIFT          0u
#define FA_ACL_LINK_PREV_MASK           0x00001FFFu
#define FA_ACL_LINK_PREV_VALID          0x00002000u
#define FA_ACL_LINK_NEXT_SHIFT          14u
#define FA_ACL_LINK_NEXT_MASK           0x07FFC000u
#define FA_ACL_LINK_NEXT_VALID          0x08000000u
#define FA_ACL_LINK_MASK                0x0FFFFFFFu
#define FA_ACL_LINK_CHECK_BITS          7u
#define FA_ACL_LINK_CHECK_MASK          0x0000007Fu
#define FA_ACL_LINK_ARG_TCAM            0x00008000u
#define FA_ACL_LINK_WRITE_RAW           0x01000000u

/* Errors met by the engine, in data0 of an ECC completion */
#define FA_ACL_ERR_ADDR_SHIFT           0u
#define FA_ACL_ERR_ADDR_MASK            0x00001FFFu
#define FA_ACL_ERR_KIND_SHIFT           16u
#define FA_ACL_ERR_KIND_MASK            0x00030000u
#define FA_ACL_ERR_SLOT                 0u
#define FA_ACL_ERR_DIRECTORY            1u
#define FA_ACL_ERR_LINK                 2u
#define FA_ACL_ERR_MISMATCH             3u

/* Pack a field into place */
#define FA_ACL_FIELD(value, shift, mask) ((((uint32_t)(value)) << (shift)) & (mask))

/* Get a field from a register value */
#define FA_ACL_GET(reg, shift, mask) ((((uint32_t)(reg)) & (mask)) >> (shift))

/* Get the copy count of a directory entry from its two data words */
static inline uint32_t fa_acl_dir_copies(uint32_t low, uint32_t high)
{
  (void)low;
  return FA_ACL_GET(high, FA_ACL_DIR_COPIES_HI_SHIFT, FA_ACL_DIR_COPIES_HI_MASK);
}

#ifdef __cplusplus
}
#endif

#endif
