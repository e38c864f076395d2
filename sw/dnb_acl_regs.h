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
#define DNB_INT_W                   6u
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

/* Reset values */
#define DNB_CTRL_RESET              0x00000001u
#define DNB_FAILSAFE_RESET          0x00000015u
#define DNB_MISS_ACTION_RESET       0x00000001u
#define DNB_STATUS_RESET            0x00000002u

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

#endif /* DNB_ACL_REGS_H */
