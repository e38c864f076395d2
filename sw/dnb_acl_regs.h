/* =============================================================================
 * dnb_acl_regs.h : Danube-ACL register map for software
 * ============================================================================= */

#ifndef DNB_ACL_REGS_H
#define DNB_ACL_REGS_H

/* Offsets */
#define DNB_REG_ID                  0x000u
#define DNB_REG_VERSION             0x004u
#define DNB_REG_CTRL                0x008u
#define DNB_REG_STATUS              0x00Cu
#define DNB_REG_PROFILE_EN          0x010u
#define DNB_REG_BANK_BIND           0x014u
#define DNB_REG_FAILSAFE            0x018u
#define DNB_REG_MISS_ACTION0        0x020u
#define DNB_REG_MISS_ACTION1        0x024u
#define DNB_REG_MISS_ACTION2        0x028u
#define DNB_REG_INT_STATUS          0x030u
#define DNB_REG_INT_ENABLE          0x034u
#define DNB_REG_ENTRY_VALUE0        0x100u  /* five words, 0x100 to 0x110 */
#define DNB_REG_ENTRY_MASK0         0x120u  /* five words, 0x120 to 0x130 */
#define DNB_REG_ENTRY_META          0x140u
#define DNB_REG_ENTRY_CMD           0x144u
#define DNB_REG_ENTRY_STATUS        0x148u
#define DNB_REG_ACTION_DATA         0x150u
#define DNB_REG_ACTION_CMD          0x154u
#define DNB_REG_ACTION_STATUS       0x158u
#define DNB_REG_CODE_BOUNDS         0x160u
#define DNB_REG_CODE_CMD            0x164u
#define DNB_REG_CODE_STATUS         0x168u
#define DNB_REG_PHASE_CTRL          0x16Cu

#define DNB_REG_CMD_BASE_LO         0x200u
#define DNB_REG_CMD_BASE_HI         0x204u
#define DNB_REG_CMD_SIZE            0x208u
#define DNB_REG_CMD_PROD            0x20Cu
#define DNB_REG_CMD_CONS            0x210u
#define DNB_REG_CPL_BASE_LO         0x220u
#define DNB_REG_CPL_BASE_HI         0x224u
#define DNB_REG_CPL_SIZE            0x228u
#define DNB_REG_CPL_PROD            0x22Cu
#define DNB_REG_CPL_CONS            0x230u
#define DNB_REG_RING_STATUS         0x240u
#define DNB_REG_RING_CTRL           0x244u
#define DNB_REG_RING_ERR_INFO       0x248u
#define DNB_REG_RING_ERR_ADDR_LO    0x24Cu
#define DNB_REG_RING_ERR_ADDR_HI    0x250u

#define DNB_REG_CNT_CMD             0x300u
#define DNB_REG_CNT_PKT_LO          0x304u
#define DNB_REG_CNT_PKT_HI          0x308u
#define DNB_REG_CNT_BYTE_LO         0x30Cu
#define DNB_REG_CNT_BYTE_HI         0x310u
#define DNB_REG_CNT_STATUS          0x314u

#define DNB_REG_ERRQ_STATUS         0x380u
#define DNB_REG_ERRQ_DATA0          0x384u
#define DNB_REG_ERRQ_DATA1          0x388u
#define DNB_REG_ERRQ_POP            0x38Cu

#define DNB_REG_ENTRY_VALUE(i)      (DNB_REG_ENTRY_VALUE0 + 4u * (i))
#define DNB_REG_ENTRY_MASK(i)       (DNB_REG_ENTRY_MASK0 + 4u * (i))
#define DNB_REG_MISS_ACTION(p)      (DNB_REG_MISS_ACTION0 + 4u * (p))

/* Identification */
#define DNB_ID_VALUE                0x444E4241u
#define DNB_VERSION_VALUE           0x00010000u

/* CTRL */
#define DNB_CTRL_PAUSE              0u
#define DNB_CTRL_PAUSE_MASK         (1u << DNB_CTRL_PAUSE)

/* STATUS */
#define DNB_STATUS_INIT_DONE        0u
#define DNB_STATUS_PAUSED           1u
#define DNB_STATUS_PHASE            2u
#define DNB_STATUS_INIT_DONE_MASK   (1u << DNB_STATUS_INIT_DONE)
#define DNB_STATUS_PAUSED_MASK      (1u << DNB_STATUS_PAUSED)
#define DNB_STATUS_PHASE_MASK       (1u << DNB_STATUS_PHASE)

/* INT_STATUS and INT_ENABLE */
#define DNB_INT_INIT_DONE           0u
#define DNB_INT_ROW_ERROR           1u
#define DNB_INT_ACT_CORRECTED       2u
#define DNB_INT_ACT_UNCORRECTABLE   3u
#define DNB_INT_CODE_ERROR          4u
#define DNB_INT_SHADOW_ERROR        5u
#define DNB_INT_CPL                 6u
#define DNB_INT_RING_ERROR          7u
#define DNB_INT_ERR_UNCORRECTABLE   8u
#define DNB_INT_ERRQ_OVERFLOW       9u
#define DNB_INT_W                   10u
#define DNB_INT_ALL_MASK            ((1u << DNB_INT_W) - 1u)

/* ENTRY_META */
#define DNB_META_PRIORITY           0u
#define DNB_META_RULE_ID            16u
#define DNB_META_VERSION            26u
#define DNB_META_POISON             27u
#define DNB_META_STATE              28u
#define DNB_META_PRIORITY_MASK      (0xFFFFu << DNB_META_PRIORITY)
#define DNB_META_RULE_ID_MASK       (0x3FFu << DNB_META_RULE_ID)
#define DNB_META_VERSION_MASK       (1u << DNB_META_VERSION)
#define DNB_META_POISON_MASK        (1u << DNB_META_POISON)
#define DNB_META_STATE_MASK         (0x3u << DNB_META_STATE)

/* ENTRY_CMD */
#define DNB_ECMD_ROW                0u
#define DNB_ECMD_OP                 16u
#define DNB_ECMD_ROW_MASK           (0x3FFu << DNB_ECMD_ROW)
#define DNB_ECMD_OP_MASK            (0x3u << DNB_ECMD_OP)
#define DNB_ECMD_READ_ROW           0u
#define DNB_ECMD_WRITE              1u
#define DNB_ECMD_READ_SHADOW        2u

/* ENTRY_STATUS */
#define DNB_ESTAT_PARITY_ERR        0u
#define DNB_ESTAT_ECC_CORRECTED     1u
#define DNB_ESTAT_ECC_UNCORRECTABLE 2u
#define DNB_ESTAT_STATE_CODE        4u
#define DNB_ESTAT_STATE_CODE_MASK   (0x7u << DNB_ESTAT_STATE_CODE)

/* ACTION_CMD and ACTION_STATUS */
#define DNB_ACMD_ADDR               0u
#define DNB_ACMD_WRITE              16u
#define DNB_ACMD_ADDR_MASK          (0x7FFu << DNB_ACMD_ADDR)
#define DNB_ASTAT_CORRECTED         0u
#define DNB_ASTAT_UNCORRECTABLE     1u

/* CODE_BOUNDS, CODE_CMD and CODE_STATUS */
#define DNB_CODE_LO                 0u
#define DNB_CODE_HI                 16u
#define DNB_CODE_LO_MASK            (0xFFFFu << DNB_CODE_LO)
#define DNB_CODE_HI_MASK            (0xFFFFu << DNB_CODE_HI)
#define DNB_CCMD_SLOT               0u
#define DNB_CCMD_LAYER              8u
#define DNB_CCMD_FIELD              9u      /* 0 source port, 1 destination port */
#define DNB_CCMD_VALID              12u
#define DNB_CCMD_WRITE              16u
#define DNB_CCMD_ACTIVE             17u     /* read the active bank */
#define DNB_CCMD_SLOT_MASK          (0x3Fu << DNB_CCMD_SLOT)
#define DNB_CSTAT_VALID             0u
#define DNB_CSTAT_PARITY_ERR        1u

/* PHASE_CTRL */
#define DNB_PHASE_FLIP              0u

/* Ring registers */
#define DNB_CMD_BASE_LO_MASK        0xFFFFFF80u     /* 128-byte records */
#define DNB_CPL_BASE_LO_MASK        0xFFFFFFF0u     /* 16-byte records */
#define DNB_RING_BASE_HI_MASK       0x000000FFu     /* address bits 39:32 */
#define DNB_RING_SIZE_MASK          0x000007FFu
#define DNB_RING_SIZE_MAX           1024u
#define DNB_RING_INDEX_MASK         0x000003FFu
#define DNB_CPL_PROD_PHASE          16u
#define DNB_CPL_PROD_PHASE_MASK     (1u << DNB_CPL_PROD_PHASE)
#define DNB_RSTAT_HALTED            0u
#define DNB_RSTAT_FETCHING          1u
#define DNB_RSTAT_CPL_WAIT          2u
#define DNB_RCTRL_RESTART           0u
#define DNB_RERR_CHANNEL            0u      /* 0 fetch or hard fault, 1 completion */
#define DNB_RERR_RESP               2u
#define DNB_RERR_INDEX              16u
#define DNB_RERR_RESP_MASK          (0x3u << DNB_RERR_RESP)
#define DNB_RERR_INDEX_MASK         (0x3FFu << DNB_RERR_INDEX)

/* Counter registers */
#define DNB_CCNT_RULE_ID            0u
#define DNB_CCNT_CLEAR              16u
#define DNB_CCNT_RULE_ID_MASK       (0x3FFu << DNB_CCNT_RULE_ID)
#define DNB_CNTSTAT_CORRECTED       0u
#define DNB_CNTSTAT_UNCORRECTABLE   1u

/* Error queue registers and record */
#define DNB_ERRQ_DEPTH              32u
#define DNB_EQSTAT_COUNT            0u
#define DNB_EQSTAT_OVERFLOW         8u
#define DNB_EQSTAT_DROPPED          16u
#define DNB_EQSTAT_COUNT_MASK       (0x3Fu << DNB_EQSTAT_COUNT)
#define DNB_EQSTAT_DROPPED_MASK     (0xFFFFu << DNB_EQSTAT_DROPPED)
#define DNB_EQPOP_POP               0u
#define DNB_EQPOP_CLEAR_OVERFLOW    1u
#define DNB_EQREC_SOURCE            0u
#define DNB_EQREC_KIND              4u
#define DNB_EQREC_VALID             7u
#define DNB_EQREC_LOCATION          16u
#define DNB_EQREC_SOURCE_MASK       (0xFu << DNB_EQREC_SOURCE)
#define DNB_EQREC_KIND_MASK         (0x3u << DNB_EQREC_KIND)
#define DNB_EQREC_LOCATION_MASK     (0xFFFFu << DNB_EQREC_LOCATION)
#define DNB_ES_ARRAY                0u
#define DNB_ES_SHADOW               1u
#define DNB_ES_ACTION               2u
#define DNB_ES_RULE_TABLE           3u
#define DNB_ES_COUNTER              4u
#define DNB_ES_CODE_TABLE           5u
#define DNB_ES_MIRROR               6u
#define DNB_EK_CORRECTED            0u
#define DNB_EK_UNCORRECTABLE        1u
#define DNB_EK_POISONED             2u
#define DNB_EK_HARD_FAULT           3u

/* Reset values */
#define DNB_CTRL_RESET              0x00000001u
#define DNB_FAILSAFE_RESET          0x00000015u
#define DNB_MISS_ACTION_RESET       0x00000001u
#define DNB_STATUS_RESET            0x00000002u
#define DNB_CPL_PROD_RESET          0x00010000u

/* Row state as stored (ENTRY_STATUS.STATE_CODE) */
#define DNB_ST_FREE                 0x0u
#define DNB_ST_PENDING              0x3u
#define DNB_ST_VALID                0x5u

/* Row state as software sees it (ENTRY_META.STATE) */
#define DNB_SW_FREE                 0u
#define DNB_SW_PENDING              1u
#define DNB_SW_VALID                2u
#define DNB_SW_ILLEGAL              3u

/* Profiles and bank binding codes (BANK_BIND bits 2b+1:2b) */
#define DNB_PROF_IPV4               0u
#define DNB_PROF_IPV6               1u
#define DNB_PROF_EGRESS             2u
#define DNB_BIND_NONE               0u
#define DNB_BIND_IPV4               1u
#define DNB_BIND_IPV6               2u
#define DNB_BIND_EGRESS             3u
#define DNB_BIND_SHIFT(bank)        (2u * (bank))

/* Verdicts, action word bits 1:0 and FAILSAFE bits 2p+1:2p */
#define DNB_VERDICT_PERMIT          0u
#define DNB_VERDICT_DENY            1u
#define DNB_VERDICT_PUNT            2u
#define DNB_FAILSAFE_SHIFT(p)       (2u * (p))

/* Command record, 128 bytes in sixteen little-endian 64-bit words */
#define DNB_CMD_BYTES               128u
#define DNB_CMD_WORDS               16u
#define DNB_CMD_W0_OPCODE           0u      /* 4 bits */
#define DNB_CMD_W0_PROFILE          8u      /* 2 bits */
#define DNB_CMD_W0_RULE_ID          16u     /* 10 bits */
#define DNB_CMD_W0_PRIORITY         32u     /* 16 bits */
#define DNB_CMD_W0_TAG              48u     /* 16 bits */
#define DNB_CMD_W0_RSVD_MASK        0x00000000FC00FCF0ull
#define DNB_CMD_WORD_ACTION         1u      /* action word in bits 31:0 */
#define DNB_CMD_WORD_SRC_FIELD      2u
#define DNB_CMD_WORD_DST_FIELD      3u
#define DNB_CMD_WORD_VALUE          4u      /* five words, 320 bits */
#define DNB_CMD_WORD_MASK           9u      /* five words, 320 bits */

/* Opcodes */
#define DNB_CMD_INSERT              1u
#define DNB_CMD_DELETE              2u
#define DNB_CMD_MODIFY              3u
#define DNB_CMD_REENCODE            4u

/* Port field word (words 2 and 3) */
#define DNB_PF_LO                   0u      /* 16 bits */
#define DNB_PF_HI                   16u     /* 16 bits */
#define DNB_PF_MODE                 32u     /* 2 bits */
#define DNB_PF_LAYER                36u
#define DNB_PF_CODE                 40u     /* 7 bits, 1 to 64 */
#define DNB_PF_RSVD_MASK            0xFFFF80EC00000000ull
#define DNB_PM_ANY                  0u
#define DNB_PM_RANGE                1u
#define DNB_PM_CODED                2u

/* Completion record, 16 bytes in two little-endian 64-bit words */
#define DNB_CPL_BYTES               16u
#define DNB_CPL_W0_TAG              0u      /* 16 bits */
#define DNB_CPL_W0_INDEX            16u     /* 10 bits, command ring index */
#define DNB_CPL_W0_STATUS           32u     /* 4 bits */
#define DNB_CPL_W0_REASON           40u     /* 8 bits */
#define DNB_CPL_W1_RULE_ID          0u      /* 10 bits */
#define DNB_CPL_W1_ENTRIES          16u     /* 10 bits */
#define DNB_CPL_W1_MOVES            32u     /* 16 bits */
#define DNB_CPL_W1_PHASE            63u

/* Completion status */
#define DNB_CS_OK                   0u
#define DNB_CS_MALFORMED            1u
#define DNB_CS_TABLE_FULL           2u
#define DNB_CS_NO_SLOT              3u
#define DNB_CS_NOT_FOUND            4u
#define DNB_CS_EXISTS               5u
#define DNB_CS_UNCORRECTABLE        6u
#define DNB_CS_BUS_ERROR            7u      /* re-encode buffer read failed */

/* MALFORMED reasons */
#define DNB_CR_NONE                 0u
#define DNB_CR_OPCODE               1u
#define DNB_CR_RESERVED             2u
#define DNB_CR_PROFILE              3u
#define DNB_CR_FIELD_MODE           4u
#define DNB_CR_RANGE_ORDER          5u
#define DNB_CR_LAYER                6u
#define DNB_CR_CODE                 7u
#define DNB_CR_VALUE_MASK           8u
#define DNB_CR_CODE_TABLE           9u
#define DNB_CR_PROFILE_CHANGE       10u
#define DNB_CR_SIZE                 11u     /* re-encode layer count or list length */
#define DNB_CR_TABLE_ORDER          12u
#define DNB_CR_LIST_UNKNOWN         13u
#define DNB_CR_LIST_REPEAT          14u
#define DNB_CR_LIST_MISSING         15u
#define DNB_CR_LIST_CHANGED         16u     /* re-encode list differs between its two reads */

#endif /* DNB_ACL_REGS_H */
