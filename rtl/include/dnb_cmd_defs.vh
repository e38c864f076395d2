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
localparam [3:0] DNB_CS_BUS_ERROR     = 4'd7;   // re-encode buffer read failed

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
localparam [7:0] DNB_CR_SIZE          = 8'd11;  // re-encode layer count or list length
localparam [7:0] DNB_CR_TABLE_ORDER   = 8'd12;
localparam [7:0] DNB_CR_LIST_UNKNOWN  = 8'd13;
localparam [7:0] DNB_CR_LIST_REPEAT   = 8'd14;
localparam [7:0] DNB_CR_LIST_MISSING  = 8'd15;
localparam [7:0] DNB_CR_LIST_CHANGED  = 8'd16;  // re-encode list differs between its two reads

// Completion record, bit positions in the 128-bit record
localparam DNB_CPLF_TAG           = 0;      // 16 bits
localparam DNB_CPLF_INDEX         = 16;     // 10 bits, command ring index
localparam DNB_CPLF_STATUS        = 32;     // 4 bits
localparam DNB_CPLF_REASON        = 40;     // 8 bits
localparam DNB_CPLF_RULE_ID       = 64;     // 10 bits
localparam DNB_CPLF_ENTRIES       = 80;     // 10 bits
localparam DNB_CPLF_MOVES         = 96;     // 16 bits
localparam DNB_CPLF_PHASE         = 127;

// Rule table word, 120 data bits and 8 check bits. A port field is kept as
// its encoding {code, layer, mode}; the range of a coded field is the entry
// that its code names in the active bank.
localparam DNB_RT_DATA_W          = 120;
localparam DNB_RT_CHECK_W         = 8;
localparam DNB_RT_WORD_W          = 128;
localparam DNB_RT_IN_USE          = 0;
localparam DNB_RT_VERSION         = 1;
localparam DNB_RT_PROFILE         = 2;      // 2 bits
localparam DNB_RT_ENTRIES         = 4;      // 10 bits, entries (pairs for IPv6)
localparam DNB_RT_SRC             = 14;     // 10 bits, port field encoding
localparam DNB_RT_DST             = 24;     // 10 bits
localparam DNB_RT_PEND_VERSION    = 34;
localparam DNB_RT_PEND_SRC        = 35;     // 10 bits
localparam DNB_RT_PEND_DST        = 45;     // 10 bits
localparam DNB_RT_PEND_ENTRIES    = 55;     // 10 bits
localparam DNB_RT_USED_W          = 65;     // bits 119:65 are zero

// Port field encoding inside a rule table word
localparam DNB_RTF_MODE           = 0;      // 2 bits
localparam DNB_RTF_LAYER          = 2;
localparam DNB_RTF_CODE           = 3;      // 7 bits
localparam DNB_RTF_W              = 10;

// Entries of a rule (pairs for IPv6), as counted by the engine
localparam DNB_UE_COUNT_W         = 10;

// Re-encode record: W0 holds OPCODE and TAG only, W3 to W15 are zero
localparam DNB_CMDF_RE_BUF        = 64;     // W1[39:0], byte address
localparam DNB_RE_BUF_W           = 40;
localparam DNB_RE_BUF_ALIGN       = 7;      // 128-byte aligned
localparam DNB_CMDF_RE_COUNT      = 128;    // W2, four 8-bit layer counts
localparam DNB_RE_COUNT_W         = 7;      // 0 to 64, at 8-bit pitch
localparam DNB_CMDF_RE_LIST_LEN   = 160;    // W2[42:32], 0 to 1,024
localparam DNB_RE_LIST_LEN_W      = 11;
localparam [63:0] DNB_RE_W0_RSVD  = 64'h0000_FFFF_FFFF_FFF0;
localparam [63:0] DNB_RE_W1_RSVD  = 64'hFFFF_FF00_0000_007F;
localparam [63:0] DNB_RE_W2_RSVD  = 64'hFFFF_F800_8080_8080;

// Re-encode buffer: code tables in records 0 to 7, then the list, four
// 32-byte entries to a record
localparam DNB_RE_TABLE_RECORDS   = 8;
localparam DNB_RE_TABLES          = 4;      // source L0, L1, destination L0, L1
localparam DNB_RE_SLOT_BITS       = 32;     // LO 15:0, HI 31:16
localparam DNB_RE_LIST_PER_RECORD = 4;
localparam DNB_RE_ENTRY_W         = 256;
localparam DNB_REL_RULE_ID        = 0;      // E0[9:0]
localparam DNB_REL_SRC            = 64;     // E1, port field word
localparam DNB_REL_DST            = 128;    // E2, port field word
localparam [63:0] DNB_REL_E0_RSVD = 64'hFFFF_FFFF_FFFF_FC00;

// Re-encode service operations of the update engine
localparam [1:0] DNB_RS_OP_PLACE  = 2'd0;
localparam [1:0] DNB_RS_OP_RETIRE = 2'd1;
localparam [1:0] DNB_RS_OP_UNPIN  = 2'd2;
localparam [1:0] DNB_RS_OP_SETTLE = 2'd3;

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
