// =============================================================================
// dnb_regs.vh : APB register offsets, fields and reset values
// =============================================================================

// Offsets
localparam [11:0] DNB_REG_ID             = 12'h000;
localparam [11:0] DNB_REG_VERSION        = 12'h004;
localparam [11:0] DNB_REG_CTRL           = 12'h008;
localparam [11:0] DNB_REG_STATUS         = 12'h00C;
localparam [11:0] DNB_REG_PROFILE_EN     = 12'h010;
localparam [11:0] DNB_REG_BANK_BIND      = 12'h014;
localparam [11:0] DNB_REG_FAILSAFE       = 12'h018;
localparam [11:0] DNB_REG_MISS_ACTION0   = 12'h020;
localparam [11:0] DNB_REG_MISS_ACTION1   = 12'h024;
localparam [11:0] DNB_REG_MISS_ACTION2   = 12'h028;
localparam [11:0] DNB_REG_INT_STATUS     = 12'h030;
localparam [11:0] DNB_REG_INT_ENABLE     = 12'h034;
localparam [11:0] DNB_REG_ENTRY_VALUE0   = 12'h100;   // five words, 0x100 to 0x110
localparam [11:0] DNB_REG_ENTRY_MASK0    = 12'h120;   // five words, 0x120 to 0x130
localparam [11:0] DNB_REG_ENTRY_META     = 12'h140;
localparam [11:0] DNB_REG_ENTRY_CMD      = 12'h144;
localparam [11:0] DNB_REG_ENTRY_STATUS   = 12'h148;
localparam [11:0] DNB_REG_ACTION_DATA    = 12'h150;
localparam [11:0] DNB_REG_ACTION_CMD     = 12'h154;
localparam [11:0] DNB_REG_ACTION_STATUS  = 12'h158;
localparam [11:0] DNB_REG_CODE_BOUNDS    = 12'h160;
localparam [11:0] DNB_REG_CODE_CMD       = 12'h164;
localparam [11:0] DNB_REG_CODE_STATUS    = 12'h168;
localparam [11:0] DNB_REG_PHASE_CTRL     = 12'h16C;

// Identification
localparam [31:0] DNB_ID_VALUE           = 32'h444E_4241;
localparam [31:0] DNB_VERSION_VALUE      = 32'h0001_0000;

// CTRL
localparam DNB_CTRL_PAUSE                = 0;

// STATUS
localparam DNB_STATUS_INIT_DONE          = 0;
localparam DNB_STATUS_PAUSED             = 1;
localparam DNB_STATUS_PHASE              = 2;

// INT_STATUS and INT_ENABLE
localparam DNB_INT_INIT_DONE             = 0;
localparam DNB_INT_ROW_ERROR             = 1;
localparam DNB_INT_ACT_CORRECTED         = 2;
localparam DNB_INT_ACT_UNCORRECTABLE     = 3;
localparam DNB_INT_CODE_ERROR            = 4;
localparam DNB_INT_SHADOW_ERROR          = 5;
localparam DNB_INT_W                     = 6;

// ENTRY_META
localparam DNB_META_PRIORITY             = 0;    // 16 bits
localparam DNB_META_RULE_ID              = 16;   // 10 bits
localparam DNB_META_VERSION              = 26;
localparam DNB_META_POISON               = 27;
localparam DNB_META_STATE                = 28;   // 2 bits, DNB_SW_* codes

// ENTRY_CMD
localparam DNB_ECMD_ROW                  = 0;    // 10 bits
localparam DNB_ECMD_OP                   = 16;   // 2 bits
localparam [1:0] DNB_ECMD_READ_ROW       = 2'd0;
localparam [1:0] DNB_ECMD_WRITE          = 2'd1;
localparam [1:0] DNB_ECMD_READ_SHADOW    = 2'd2;

// ENTRY_STATUS
localparam DNB_ESTAT_PARITY_ERR          = 0;
localparam DNB_ESTAT_ECC_CORRECTED       = 1;
localparam DNB_ESTAT_ECC_UNCORRECTABLE   = 2;
localparam DNB_ESTAT_STATE_CODE          = 4;    // 3 bits, raw row state

// ACTION_CMD and ACTION_STATUS
localparam DNB_ACMD_ADDR                 = 0;    // 11 bits, {version, rule ID}
localparam DNB_ACMD_WRITE                = 16;
localparam DNB_ASTAT_CORRECTED           = 0;
localparam DNB_ASTAT_UNCORRECTABLE       = 1;

// CODE_BOUNDS, CODE_CMD and CODE_STATUS
localparam DNB_CODE_LO                   = 0;    // 16 bits
localparam DNB_CODE_HI                   = 16;   // 16 bits
localparam DNB_CCMD_SLOT                 = 0;    // 6 bits
localparam DNB_CCMD_LAYER                = 8;
localparam DNB_CCMD_FIELD                = 9;    // 0 source port, 1 destination port
localparam DNB_CCMD_VALID                = 12;
localparam DNB_CCMD_WRITE                = 16;
localparam DNB_CCMD_ACTIVE               = 17;   // read the active bank
localparam DNB_CSTAT_VALID               = 0;
localparam DNB_CSTAT_PARITY_ERR          = 1;

// PHASE_CTRL
localparam DNB_PHASE_FLIP                = 0;

// Reset values
localparam [31:0] DNB_CTRL_RESET         = 32'h0000_0001;
localparam [31:0] DNB_FAILSAFE_RESET     = 32'h0000_0015;
localparam [31:0] DNB_MISS_ACTION_RESET  = 32'h0000_0001;
