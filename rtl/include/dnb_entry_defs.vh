// =============================================================================
// dnb_entry_defs.vh : row state codes, maintenance opcodes, verdicts
// =============================================================================

// Row state, pairwise distance two so one upset is illegal
localparam [2:0] DNB_ST_FREE      = 3'b000;
localparam [2:0] DNB_ST_PENDING   = 3'b011;
localparam [2:0] DNB_ST_VALID     = 3'b101;

// Decoded state as software sees it (ENTRY_META.STATE)
localparam [1:0] DNB_SW_FREE      = 2'd0;
localparam [1:0] DNB_SW_PENDING   = 2'd1;
localparam [1:0] DNB_SW_VALID     = 2'd2;
localparam [1:0] DNB_SW_ILLEGAL   = 2'd3;

// Array maintenance operations, one per slot
localparam [3:0] DNB_OP_NOP       = 4'd0;
localparam [3:0] DNB_OP_WRITE     = 4'd1;   // row (pair) contents and state
localparam [3:0] DNB_OP_READ      = 4'd2;   // row contents, state, parity check
localparam [3:0] DNB_OP_OVERLAP   = 4'd3;   // ternary key against ternary rows
localparam [3:0] DNB_OP_COMMIT    = 4'd4;   // PENDING -> VALID on rule ID and version
localparam [3:0] DNB_OP_RETIRE    = 4'd5;   // VALID or PENDING -> FREE on rule ID and version
localparam [3:0] DNB_OP_SWAP      = 4'd6;   // commit version, free the other version
localparam [3:0] DNB_OP_MOVE      = 4'd7;   // write destination VALID, free source
localparam [3:0] DNB_OP_STATE     = 4'd8;   // state code of one row (pair) only
localparam DNB_OP_W               = 4;

// Verdict field of an action word, bits 1:0
localparam [1:0] DNB_VERDICT_PERMIT = 2'd0;
localparam [1:0] DNB_VERDICT_DENY   = 2'd1;
localparam [1:0] DNB_VERDICT_PUNT   = 2'd2;

// Row contents as written by a full row write and kept in the shadow store
localparam DNB_CT_VALUE       = 0;      // 160 bits
localparam DNB_CT_MASK        = 160;    // 160 bits, one means don't-care
localparam DNB_CT_PRIORITY    = 320;    // 16 bits
localparam DNB_CT_RULE_ID     = 336;    // 10 bits
localparam DNB_CT_VERSION     = 346;    // 1 bit
localparam DNB_CONTENT_W      = 347;
