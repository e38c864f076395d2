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

// Rings, served by the ring unit (window 0x200 to 0x2FF)
localparam [11:0] DNB_REG_CMD_BASE_LO    = 12'h200;
localparam [11:0] DNB_REG_CMD_BASE_HI    = 12'h204;
localparam [11:0] DNB_REG_CMD_SIZE       = 12'h208;
localparam [11:0] DNB_REG_CMD_PROD       = 12'h20C;
localparam [11:0] DNB_REG_CMD_CONS       = 12'h210;
localparam [11:0] DNB_REG_CPL_BASE_LO    = 12'h220;
localparam [11:0] DNB_REG_CPL_BASE_HI    = 12'h224;
localparam [11:0] DNB_REG_CPL_SIZE       = 12'h228;
localparam [11:0] DNB_REG_CPL_PROD       = 12'h22C;
localparam [11:0] DNB_REG_CPL_CONS       = 12'h230;
localparam [11:0] DNB_REG_RING_STATUS    = 12'h240;
localparam [11:0] DNB_REG_RING_CTRL      = 12'h244;
localparam [11:0] DNB_REG_RING_ERR_INFO  = 12'h248;
localparam [11:0] DNB_REG_RING_ERR_ADDR_LO = 12'h24C;
localparam [11:0] DNB_REG_RING_ERR_ADDR_HI = 12'h250;

// Hit counters, served by the counter unit (window 0x300 to 0x37F)
localparam [11:0] DNB_REG_CNT_CMD        = 12'h300;
localparam [11:0] DNB_REG_CNT_PKT_LO     = 12'h304;
localparam [11:0] DNB_REG_CNT_PKT_HI     = 12'h308;
localparam [11:0] DNB_REG_CNT_BYTE_LO    = 12'h30C;
localparam [11:0] DNB_REG_CNT_BYTE_HI    = 12'h310;
localparam [11:0] DNB_REG_CNT_STATUS     = 12'h314;

// Error queue, served by the error manager (window 0x380 to 0x3FF)
localparam [11:0] DNB_REG_ERRQ_STATUS    = 12'h380;
localparam [11:0] DNB_REG_ERRQ_DATA0     = 12'h384;
localparam [11:0] DNB_REG_ERRQ_DATA1     = 12'h388;
localparam [11:0] DNB_REG_ERRQ_POP       = 12'h38C;

// Register windows of other units, decoded on address bits 11:7
localparam [4:0] DNB_WIN_RING_0          = 5'b00100;   // 0x200 to 0x27F
localparam [4:0] DNB_WIN_RING_1          = 5'b00101;   // 0x280 to 0x2FF
localparam [4:0] DNB_WIN_CNT             = 5'b00110;   // 0x300 to 0x37F
localparam [4:0] DNB_WIN_ERRQ            = 5'b00111;   // 0x380 to 0x3FF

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
localparam DNB_INT_CPL                   = 6;
localparam DNB_INT_RING_ERROR            = 7;
localparam DNB_INT_ERR_UNCORRECTABLE     = 8;
localparam DNB_INT_ERRQ_OVERFLOW         = 9;
localparam DNB_INT_W                     = 10;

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

// Ring registers
localparam DNB_CMD_BASE_LO_LSB           = 7;    // 128-byte records
localparam DNB_CPL_BASE_LO_LSB           = 4;    // 16-byte records
localparam DNB_CPL_PROD_PHASE            = 16;
localparam DNB_RSTAT_HALTED              = 0;
localparam DNB_RSTAT_FETCHING            = 1;
localparam DNB_RSTAT_CPL_WAIT            = 2;    // completion ring full
localparam DNB_RCTRL_RESTART             = 0;
localparam DNB_RERR_CHANNEL              = 0;    // 2 bits: 0 fetch (R), 1 completion (B), 2 re-encode buffer (R)
localparam DNB_RERR_RESP                 = 2;    // 2 bits
localparam DNB_RERR_INDEX                = 16;   // 10 bits

// Counter registers
localparam DNB_CCNT_RULE_ID              = 0;    // 10 bits
localparam DNB_CCNT_CLEAR                = 16;
localparam DNB_CNTSTAT_CORRECTED         = 0;
localparam DNB_CNTSTAT_UNCORRECTABLE     = 1;

// Error queue registers and record
localparam DNB_ERRQ_DEPTH                = 32;
localparam DNB_EQSTAT_COUNT              = 0;    // 6 bits
localparam DNB_EQSTAT_OVERFLOW           = 8;
localparam DNB_EQSTAT_DROPPED            = 16;   // 16 bits, saturating
localparam DNB_EQPOP_POP                 = 0;
localparam DNB_EQPOP_CLEAR_OVERFLOW      = 1;
localparam DNB_EQREC_SOURCE              = 0;    // 4 bits
localparam DNB_EQREC_KIND                = 4;    // 2 bits
localparam DNB_EQREC_VALID               = 7;
localparam DNB_EQREC_LOCATION            = 16;   // 16 bits
localparam DNB_EQREC_INFO                = 0;    // word 1, 16 bits
localparam DNB_EQREC_TIME                = 16;   // word 1, 16 bits, cycles / 8
localparam [3:0] DNB_ES_ARRAY            = 4'd0;
localparam [3:0] DNB_ES_SHADOW           = 4'd1;
localparam [3:0] DNB_ES_ACTION           = 4'd2;
localparam [3:0] DNB_ES_RULE_TABLE       = 4'd3;
localparam [3:0] DNB_ES_COUNTER          = 4'd4;
localparam [3:0] DNB_ES_CODE_TABLE       = 4'd5;
localparam [3:0] DNB_ES_MIRROR           = 4'd6;
localparam [1:0] DNB_EK_CORRECTED        = 2'd0;
localparam [1:0] DNB_EK_UNCORRECTABLE    = 2'd1;
localparam [1:0] DNB_EK_POISONED         = 2'd2;
localparam [1:0] DNB_EK_HARD_FAULT       = 2'd3;

// Reset values
localparam [31:0] DNB_CTRL_RESET         = 32'h0000_0001;
localparam [31:0] DNB_FAILSAFE_RESET     = 32'h0000_0015;
localparam [31:0] DNB_MISS_ACTION_RESET  = 32'h0000_0001;
