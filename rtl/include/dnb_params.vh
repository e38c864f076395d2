// =============================================================================
// dnb_params.vh : block sizes, widths and pipeline figures
// =============================================================================

// Array geometry
localparam DNB_BANKS          = 8;
localparam DNB_ROWS           = 128;
localparam DNB_ENTRIES        = DNB_BANKS * DNB_ROWS;
localparam DNB_BANK_AW        = 3;
localparam DNB_ROW_AW         = 7;
localparam DNB_ENTRY_AW       = DNB_BANK_AW + DNB_ROW_AW;

// Key and entry widths
localparam DNB_KEY_W          = 160;
localparam DNB_KEY6_W         = 2 * DNB_KEY_W;
localparam DNB_PRI_W          = 16;
localparam DNB_RID_W          = 10;
localparam DNB_STATE_W        = 3;
localparam DNB_ACT_W          = 32;
localparam DNB_ACT_AW         = DNB_RID_W + 1;
localparam DNB_TAG_W          = 16;
localparam DNB_PROF_W         = 2;
localparam DNB_VERDICT_W      = 2;

// Range encoder
localparam DNB_PORT_W         = 16;
localparam DNB_SLOTS          = 64;
localparam DNB_SLOT_AW        = 6;
localparam DNB_CODE_W         = 7;
localparam DNB_LAYERS         = 2;
localparam DNB_FIELDS         = 2;

// Pipeline and maintenance frame
localparam DNB_STAGES         = 9;    // S1 to S9
localparam DNB_LATENCY        = 10;   // accepting edge to result edge
localparam DNB_FRAME          = 8;
localparam DNB_FRAME_AW       = 3;
localparam DNB_SCRUB_PERIOD   = 12;

// SRAM geometry
localparam DNB_ACT_WORDS      = 2048;
localparam DNB_ACT_ECC_W      = 39;
localparam DNB_SHADOW_WORDS   = 1024;
localparam DNB_SHADOW_LANES   = 7;
localparam DNB_SHADOW_LANE_D  = 57;
localparam DNB_SHADOW_LANE_W  = 64;
localparam DNB_SHADOW_DATA_W  = DNB_SHADOW_LANES * DNB_SHADOW_LANE_D;

// APB
localparam DNB_APB_AW         = 12;
localparam DNB_APB_DW         = 32;

// AXI4 manager
localparam DNB_AXI_AW         = 40;
localparam DNB_AXI_DW         = 64;
localparam DNB_AXI_IDW        = 4;
