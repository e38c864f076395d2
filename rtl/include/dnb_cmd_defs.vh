// =============================================================================
// dnb_cmd_defs.vh : rule command, completion and rule table formats
// =============================================================================

// Record sizes
localparam DNB_CMD_BYTES          = 128;
localparam DNB_CMD_BEATS          = 16;     // 64-bit beats
localparam DNB_CMD_W              = 1024;
localparam DNB_CPL_BYTES          = 16;
localparam DNB_CPL_BEATS          = 2;
localparam DNB_CPL_W              = 128;
localparam DNB_RING_IDX_W         = 10;     // up to 1,024 records a ring
localparam DNB_RING_SIZE_W        = 11;

// Opcodes, W0[3:0]
localparam [3:0] DNB_CMD_NOP      = 4'd0;   // refused as MALFORMED OPCODE
localparam [3:0] DNB_CMD_INSERT   = 4'd1;
localparam [3:0] DNB_CMD_DELETE   = 4'd2;
localparam [3:0] DNB_CMD_MODIFY   = 4'd3;
localparam [3:0] DNB_CMD_REENCODE = 4'd4;

// Command word 0, bit positions in the 1,024-bit record
localparam DNB_CMDF_OPCODE        = 0;      // 4 bits
localparam DNB_CMDF_PROFILE       = 8;      // 2 bits
localparam DNB_CMDF_RULE_ID       = 16;     // 10 bits
localparam DNB_CMDF_PRIORITY      = 32;     // 16 bits
localparam DNB_CMDF_TAG           = 48;     // 16 bits
localparam [63:0] DNB_CMD_W0_RSVD = 64'h0000_0000_FC00_FCF0;

// Command words 1 to 15
localparam DNB_CMDF_ACTION        = 64;     // 32 bits, W1[31:0]
localparam DNB_CMDF_SRC_FIELD     = 128;    // 64 bits, W2
localparam DNB_CMDF_DST_FIELD     = 192;    // 64 bits, W3
localparam DNB_CMDF_VALUE         = 256;    // 320 bits, W4 to W8
localparam DNB_CMDF_MASK          = 576;    // 320 bits, W9 to W13
localparam DNB_CMDF_RSVD_TAIL     = 896;    // 128 bits, W14 and W15, zero

// Port field word (W2, W3), positions inside the 64-bit word
localparam DNB_PF_LO              = 0;      // 16 bits
localparam DNB_PF_HI              = 16;     // 16 bits
localparam DNB_PF_MODE            = 32;     // 2 bits
localparam DNB_PF_LAYER           = 36;     // 1 bit
localparam DNB_PF_CODE            = 40;     // 7 bits, 1 to 64
localparam [63:0] DNB_PF_RSVD     = 64'hFFFF_80EC_0000_0000;

// Port field modes
localparam [1:0] DNB_PM_ANY       = 2'd0;   // port don't-care
localparam [1:0] DNB_PM_RANGE     = 2'd1;   // expanded to prefixes
localparam [1:0] DNB_PM_CODED     = 2'd2;   // layered code, one entry
localparam [1:0] DNB_PM_BAD       = 2'd3;

// Completion status, W0[35:32]
localparam [3:0] DNB_CS_OK            = 4'd0;
localparam [3:0] DNB_CS_MALFORMED     = 4'd1;
localparam [3:0] DNB_CS_TABLE_FULL    = 4'd2;
localparam [3:0] DNB_CS_NO_SLOT       = 4'd3;
localparam [3:0] DNB_CS_NOT_FOUND     = 4'd4;
localparam [3:0] DNB_CS_EXISTS        = 4'd5;
localparam [3:0] DNB_CS_UNCORRECTABLE = 4'd6;

// MALFORMED reasons, W0[47:40]
localparam [7:0] DNB_CR_NONE          = 8'd0;
localparam [7:0] DNB_CR_OPCODE        = 8'd1;
localparam [7:0] DNB_CR_RESERVED      = 8'd2;
localparam [7:0] DNB_CR_PROFILE       = 8'd3;
localparam [7:0] DNB_CR_FIELD_MODE    = 8'd4;
localparam [7:0] DNB_CR_RANGE_ORDER   = 8'd5;
localparam [7:0] DNB_CR_LAYER         = 8'd6;
localparam [7:0] DNB_CR_CODE          = 8'd7;
localparam [7:0] DNB_CR_VALUE_MASK    = 8'd8;
localparam [7:0] DNB_CR_CODE_TABLE    = 8'd9;
localparam [7:0] DNB_CR_PROFILE_CHANGE = 8'd10;

// Completion record, bit positions in the 128-bit record
localparam DNB_CPLF_TAG           = 0;      // 16 bits
localparam DNB_CPLF_INDEX         = 16;     // 10 bits, command ring index
localparam DNB_CPLF_STATUS        = 32;     // 4 bits
localparam DNB_CPLF_REASON        = 40;     // 8 bits
localparam DNB_CPLF_RULE_ID       = 64;     // 10 bits
localparam DNB_CPLF_ENTRIES       = 80;     // 10 bits
localparam DNB_CPLF_MOVES         = 96;     // 16 bits
localparam DNB_CPLF_PHASE         = 127;

// Rule table word, 120 data bits and 8 check bits
localparam DNB_RT_DATA_W          = 120;
localparam DNB_RT_CHECK_W         = 8;
localparam DNB_RT_WORD_W          = 128;
localparam DNB_RT_IN_USE          = 0;
localparam DNB_RT_VERSION         = 1;
localparam DNB_RT_PROFILE         = 2;      // 2 bits
localparam DNB_RT_ENTRIES         = 4;      // 10 bits, entries (pairs for IPv6)
localparam DNB_RT_SRC             = 14;     // 42 bits, port field encoding
localparam DNB_RT_DST             = 56;     // 42 bits
localparam DNB_RT_PEND_VERSION    = 98;
localparam DNB_RT_PEND_SRC        = 99;     // 10 bits, mode, layer, code
localparam DNB_RT_PEND_DST        = 109;    // 10 bits

// Port field encoding inside a rule table word
localparam DNB_RTF_LO             = 0;      // 16 bits
localparam DNB_RTF_HI             = 16;     // 16 bits
localparam DNB_RTF_MODE           = 32;     // 2 bits
localparam DNB_RTF_LAYER          = 34;
localparam DNB_RTF_CODE           = 35;     // 7 bits
localparam DNB_RTF_W              = 42;
localparam DNB_RTF_ENC_W          = 10;     // mode, layer, code

// Counter word, 88 data bits and 8 check bits
localparam DNB_HC_PKT_W           = 40;
localparam DNB_HC_BYTE_W          = 48;
localparam DNB_HC_DATA_W          = 88;
localparam DNB_HC_CHECK_W         = 8;
localparam DNB_HC_WORD_W          = 96;

// Cycles from a RETIRE slot until every lookup accepted before it has
// written its counter increment: latency, counter pipeline and margin
localparam DNB_HC_DEPTH           = 4;
localparam DNB_DRAIN_CYCLES       = 16;
