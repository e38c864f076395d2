// =============================================================================
// dnb_place_defs.vh : placement controller states, slots and results
// =============================================================================

// Completion of a placement or broadcast
localparam [1:0] PL_OK             = 2'd0;
localparam [1:0] PL_NO_SLOT        = 2'd1;
localparam [1:0] PL_BAD_SHADOW     = 2'd2;
localparam [1:0] PL_HARD_FAULT     = 2'd3;

// An entry moved by a command may move again in the same command. Cleared,
// each entry moves at most once. Every move counts against the budget.
localparam         PL_MOVE_AGAIN   = 1'b1;

// Controller states
localparam [3:0] ST_IDLE           = 4'd0;
localparam [3:0] ST_REQ            = 4'd1;
localparam [3:0] ST_SLOT           = 4'd2;
localparam [3:0] ST_EVAL           = 4'd3;
localparam [3:0] ST_LOAD           = 4'd4;
localparam [3:0] ST_REPAIR         = 4'd5;
localparam [3:0] ST_PURGE_SCAN     = 4'd6;
localparam [3:0] ST_PURGE_PICK     = 4'd7;
localparam [3:0] ST_UNWIND         = 4'd8;

// Slot kinds
localparam [2:0] KIND_SEARCH_E     = 3'd0;
localparam [2:0] KIND_SEARCH_DOWN  = 3'd1;
localparam [2:0] KIND_SEARCH_UP    = 3'd2;
localparam [2:0] KIND_WRITE        = 3'd3;
localparam [2:0] KIND_MOVE         = 3'd4;
localparam [2:0] KIND_BCAST        = 3'd5;
localparam [2:0] KIND_PURGE        = 3'd6;

// Evaluation modes
localparam [1:0] MODE_ENTRY        = 2'd0;
localparam [1:0] MODE_DOWN         = 2'd1;
localparam [1:0] MODE_UP           = 2'd2;
