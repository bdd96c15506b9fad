#ifndef ESN_ACL_REGS_H
#define ESN_ACL_REGS_H

/* Register offsets, fields and codes of the Esens-ACL host interface. */

#include <stdint.h>

/* REGISTER OFFSETS */
#define ESN_ID                  0x000u
#define ESN_VERSION             0x004u
#define ESN_CAPS                0x008u
#define ESN_BUILD               0x00Cu
#define ESN_STATUS              0x010u
#define ESN_IRQ_STATUS          0x014u
#define ESN_IRQ_ENABLE          0x018u
#define ESN_DEFAULT_ACTION      0x01Cu
#define ESN_CMD_DEQUEUED        0x020u
#define ESN_CMD_OP              0x040u
#define ESN_CMD_PRIORITY        0x044u
#define ESN_CMD_ACTION          0x048u
#define ESN_CMD_PUSH            0x04Cu
#define ESN_SPEC_POLICY         0x050u
#define ESN_SPEC_KEY_TYPE       0x054u
#define ESN_SPEC_IN_PORT        0x058u
#define ESN_SPEC_VLAN           0x05Cu
#define ESN_SPEC_PCP_DSCP       0x060u
#define ESN_SPEC_ETHERTYPE      0x064u
#define ESN_SPEC_PROTO          0x068u
#define ESN_SPEC_SPORT          0x06Cu
#define ESN_SPEC_DPORT          0x070u
#define ESN_SPEC_DMAC_VALUE_LO  0x074u
#define ESN_SPEC_DMAC_VALUE_HI  0x078u
#define ESN_SPEC_DMAC_MASK_LO   0x07Cu
#define ESN_SPEC_DMAC_MASK_HI   0x080u
#define ESN_SPEC_SMAC_VALUE_LO  0x084u
#define ESN_SPEC_SMAC_VALUE_HI  0x088u
#define ESN_SPEC_SMAC_MASK_LO   0x08Cu
#define ESN_SPEC_SMAC_MASK_HI   0x090u
#define ESN_SPEC_SIP_VALUE(n)   (0x094u + 4u * (n)) /* n = 0 holds bits 31:0 */
#define ESN_SPEC_SIP_MASK(n)    (0x0A4u + 4u * (n))
#define ESN_SPEC_DIP_VALUE(n)   (0x0B4u + 4u * (n))
#define ESN_SPEC_DIP_MASK(n)    (0x0C4u + 4u * (n))
#define ESN_CMD_TARGET          0x0D4u
#define ESN_STS_INFO            0x100u
#define ESN_STS_SEQ             0x104u
#define ESN_STS_PACKETS_LO      0x108u
#define ESN_STS_PACKETS_HI      0x10Cu
#define ESN_STS_BYTES_LO        0x110u
#define ESN_STS_BYTES_HI        0x114u
#define ESN_STS_POP             0x118u
#define ESN_STS_COLUMN          0x11Cu
#define ESN_ERR_INFO            0x120u
#define ESN_ERR_POP             0x124u
#define ESN_ERR_OVERFLOW        0x128u
#define ESN_STS_PASSES          0x12Cu
#define ESN_COLUMN_SELECT       0x130u
#define ESN_COLUMN_INFO         0x134u

/* FIXED VALUES */
#define ESN_ID_VALUE            0x45534E41u
#define ESN_VERSION_VALUE       0x00010003u

/* FIELDS */
#define ESN_FIELD(value, shift, mask) (((uint32_t)(value) & (mask)) << (shift))
#define ESN_GET(word, shift, mask)    (((uint32_t)(word) >> (shift)) & (mask))

#define ESN_CAPS_RULES_SHIFT          0
#define ESN_CAPS_RULES_MASK           0xFFFFu
#define ESN_CAPS_GROUPS_SHIFT         16
#define ESN_CAPS_GROUPS_MASK          0xFFu
#define ESN_CAPS_MAC_BLOCKS_SHIFT     24
#define ESN_CAPS_MAC_BLOCKS_MASK      0xFFu

#define ESN_BUILD_LANES_SHIFT         0
#define ESN_BUILD_LANES_MASK          0xFu

#define ESN_STATUS_INIT_DONE          (1u << 0)
#define ESN_STATUS_BUSY               (1u << 1)
#define ESN_STATUS_CMD_FULL           (1u << 2)
#define ESN_STATUS_STS_NOT_EMPTY      (1u << 3)
#define ESN_STATUS_ERR_NOT_EMPTY      (1u << 4)
#define ESN_STATUS_CMD_LEVEL_SHIFT    8
#define ESN_STATUS_CMD_LEVEL_MASK     0xFu
#define ESN_STATUS_STS_LEVEL_SHIFT    12
#define ESN_STATUS_STS_LEVEL_MASK     0xFu

#define ESN_IRQ_STS_POSTED            (1u << 0)
#define ESN_IRQ_ERR_LOGGED            (1u << 1)
#define ESN_IRQ_CMD_DROPPED           (1u << 2)
#define ESN_IRQ_LOG_OVERFLOW          (1u << 3)
#define ESN_IRQ_ALL                   0xFu

#define ESN_CMD_DEQUEUED_MASK         0xFFFFu

#define ESN_CMD_OP_OPCODE_SHIFT       0
#define ESN_CMD_OP_OPCODE_MASK        0xFu
#define ESN_CMD_OP_CLEAR              (1u << 8)
#define ESN_CMD_OP_RULE_SHIFT         16
#define ESN_CMD_OP_RULE_MASK          0x3FFu
#define ESN_CMD_PRIORITY_MASK         0xFFFFu

#define ESN_SPEC_POLICY_VALUE_SHIFT   0
#define ESN_SPEC_POLICY_MASK_SHIFT    16
#define ESN_SPEC_POLICY_BITS          0xFu
#define ESN_SPEC_KEY_TYPE_VALUE_SHIFT 0
#define ESN_SPEC_KEY_TYPE_MASK_SHIFT  16
#define ESN_SPEC_KEY_TYPE_BITS        0x1u
#define ESN_SPEC_IN_PORT_VALUE_SHIFT  0
#define ESN_SPEC_IN_PORT_MASK_SHIFT   16
#define ESN_SPEC_IN_PORT_BITS         0xFFFFu
#define ESN_SPEC_VLAN_VALUE_SHIFT     0
#define ESN_SPEC_VLAN_MASK_SHIFT      16
#define ESN_SPEC_VLAN_BITS            0xFFFu
#define ESN_SPEC_PCP_VALUE_SHIFT      0
#define ESN_SPEC_PCP_MASK_SHIFT       4
#define ESN_SPEC_PCP_BITS             0x7u
#define ESN_SPEC_DSCP_VALUE_SHIFT     16
#define ESN_SPEC_DSCP_MASK_SHIFT      24
#define ESN_SPEC_DSCP_BITS            0x3Fu
#define ESN_SPEC_ETHERTYPE_VALUE_SHIFT 0
#define ESN_SPEC_ETHERTYPE_MASK_SHIFT 16
#define ESN_SPEC_ETHERTYPE_BITS       0xFFFFu
#define ESN_SPEC_PROTO_VALUE_SHIFT    0
#define ESN_SPEC_PROTO_MASK_SHIFT     8
#define ESN_SPEC_PROTO_BITS           0xFFu
#define ESN_SPEC_PORT_LO_SHIFT        0
#define ESN_SPEC_PORT_HI_SHIFT        16
#define ESN_SPEC_PORT_BITS            0xFFFFu
#define ESN_SPEC_MAC_HI_BITS          0xFFFFu

#define ESN_STS_INFO_VALID            (1u << 31)
#define ESN_STS_INFO_OPCODE_SHIFT     16
#define ESN_STS_INFO_OPCODE_MASK      0xFu
#define ESN_STS_INFO_CODE_SHIFT       0
#define ESN_STS_INFO_CODE_MASK        0xFFu
#define ESN_STS_SEQ_SEQ_SHIFT         0
#define ESN_STS_SEQ_SEQ_MASK          0xFFFFu
#define ESN_STS_SEQ_RULE_SHIFT        16
#define ESN_STS_SEQ_RULE_MASK         0x3FFu
#define ESN_STS_PACKETS_HI_MASK       0xFu
#define ESN_STS_BYTES_HI_MASK         0xFFFFu

#define ESN_ERR_INFO_VALID            (1u << 31)
#define ESN_ERR_INFO_HEALED           (1u << 30)
#define ESN_ERR_INFO_TABLE_SHIFT      24
#define ESN_ERR_INFO_TABLE_MASK       0x3Fu
#define ESN_ERR_INFO_COPY_SHIFT       21
#define ESN_ERR_INFO_COPY_MASK        0x1u
#define ESN_ERR_INFO_PART_SHIFT       16
#define ESN_ERR_INFO_PART_MASK        0x1Fu
#define ESN_ERR_INFO_ROW_SHIFT        0
#define ESN_ERR_INFO_ROW_MASK         0xFFFu
#define ESN_ERR_OVERFLOW_COUNT_MASK   0xFFFFu
#define ESN_ERR_OVERFLOW_CLEAR        (1u << 0)
#define ESN_STS_PASSES_COUNT_MASK     0xFFFFu
#define ESN_STS_PASSES_EVICTED        (1u << 16)

#define ESN_COLUMN_SELECT_MASK        0x3FFu
#define ESN_COLUMN_INFO_VALID         (1u << 31)
#define ESN_COLUMN_INFO_RULE_SHIFT    16
#define ESN_COLUMN_INFO_RULE_MASK     0x3FFu
#define ESN_COLUMN_INFO_PRIO_SHIFT    0
#define ESN_COLUMN_INFO_PRIO_MASK     0xFFFFu

/* OPCODES */
#define ESN_OP_INSERT                 1u
#define ESN_OP_MODIFY                 2u
#define ESN_OP_DELETE                 3u
#define ESN_OP_MOVE                   4u
#define ESN_OP_COUNTERS               5u
#define ESN_OP_REPAIR_OPEN            6u
#define ESN_OP_REPAIR_RULE            7u
#define ESN_OP_REBUILD_RULE           8u
#define ESN_OP_REBUILD_LABEL          9u

/* STATUS CODES */
#define ESN_ST_OK                     0u
#define ESN_ST_BAD_OPCODE             1u
#define ESN_ST_BAD_INDEX              2u
#define ESN_ST_BAD_SPEC               3u
#define ESN_ST_EXISTS                 4u
#define ESN_ST_ABSENT                 5u
#define ESN_ST_RULES_FULL             6u
#define ESN_ST_MAC_FULL               7u
#define ESN_ST_MAP_FULL               8u
#define ESN_ST_GROUPS_FULL            9u
#define ESN_ST_LABELS_FULL            10u
#define ESN_ST_STASH_FULL             11u
#define ESN_ST_TABLE_ERROR            12u
#define ESN_ST_NO_REPAIR              13u
#define ESN_ST_REPAIR_OWED            14u
#define ESN_ST_MISMATCH               15u
#define ESN_ST_SPEC_DIFFER            16u

/* ERROR LOG TABLES */
#define ESN_TBL_CODE                  0u
#define ESN_TBL_SIP_LABEL             1u
#define ESN_TBL_DIP_LABEL             2u
#define ESN_TBL_SMALL(n)              (3u + (n)) /* strides 0 to 4 */
#define ESN_TBL_MAC(n)                (8u + (n)) /* strides 0 to 10 */
#define ESN_TBL_SPORT_HIGH            19u
#define ESN_TBL_SPORT_LOW             20u
#define ESN_TBL_DPORT_HIGH            21u
#define ESN_TBL_DPORT_LOW             22u
#define ESN_TBL_SIP_BUCKET            23u
#define ESN_TBL_DIP_BUCKET            24u
#define ESN_TBL_SIP_STASH             25u
#define ESN_TBL_DIP_STASH             26u
#define ESN_TBL_VMAP_ETHERTYPE        27u
#define ESN_TBL_VMAP_PROTO            28u
#define ESN_TBL_ACTION                29u
#define ESN_TBL_RULE                  30u
#define ESN_TBL_SIP_LABEL_TABLE       31u
#define ESN_TBL_DIP_LABEL_TABLE       32u
#define ESN_TBL_COLUMN_META           33u

/* QUEUES AND LOG */
#define ESN_CMD_QUEUE_DEPTH           2u
#define ESN_STS_QUEUE_DEPTH           4u
#define ESN_ERR_LOG_DEPTH             16u

#endif
