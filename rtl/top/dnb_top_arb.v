// =============================================================================
// dnb_top_arb.v : command dispatch and shared port selection
// =============================================================================

module dnb_top_arb (
    hu_ue_cmd_valid,
    hu_ue_cmd_opcode,
    top_cmd_ready,
    top_ue_cmd_valid,
    ue_hu_cmd_ready,
    top_rs_cmd_valid,
    rs_hu_cmd_ready,
    ue_hu_idle,
    rs_hu_idle,
    top_idle,
    ue_hu_cpl_valid,
    ue_hu_cpl_status,
    ue_hu_cpl_reason,
    ue_hu_cpl_rule_id,
    ue_hu_cpl_entries,
    ue_hu_cpl_moves,
    ue_hu_hard_fault,
    rs_hu_cpl_valid,
    rs_hu_cpl_status,
    rs_hu_cpl_reason,
    rs_hu_cpl_rule_id,
    rs_hu_cpl_entries,
    rs_hu_cpl_moves,
    rs_hu_hard_fault,
    top_cpl_valid,
    top_cpl_status,
    top_cpl_reason,
    top_cpl_rule_id,
    top_cpl_entries,
    top_cpl_moves,
    top_hard_fault,
    ue_rt_req,
    ue_rt_we,
    ue_rt_addr,
    ue_rt_wdata,
    rs_rt_req,
    rs_rt_addr,
    top_rt_req,
    top_rt_we,
    top_rt_addr,
    top_rt_wdata,
    hu_re_req,
    hu_re_we,
    hu_re_active,
    hu_re_field,
    hu_re_layer,
    hu_re_slot,
    hu_re_lo,
    hu_re_hi,
    hu_re_valid,
    hu_re_flip_req,
    rs_re_req,
    rs_re_we,
    rs_re_copy,
    rs_re_active,
    rs_re_field,
    rs_re_layer,
    rs_re_slot,
    rs_re_lo,
    rs_re_hi,
    rs_re_valid,
    rs_re_flip_req,
    top_re_req,
    top_re_we,
    top_re_copy,
    top_re_active,
    top_re_field,
    top_re_layer,
    top_re_slot,
    top_re_lo,
    top_re_hi,
    top_re_valid,
    top_re_flip_req
);

  `include "dnb_params.vh"
  `include "dnb_cmd_defs.vh"

  localparam COUNT_W = 10;

  // ===========================================================================
  // Ports
  // ===========================================================================
  // Command dispatch
  input wire hu_ue_cmd_valid;
  input wire [3:0] hu_ue_cmd_opcode;
  output wire top_cmd_ready;
  output wire top_ue_cmd_valid;
  input wire ue_hu_cmd_ready;
  output wire top_rs_cmd_valid;
  input wire rs_hu_cmd_ready;
  input wire ue_hu_idle;
  input wire rs_hu_idle;
  output wire top_idle;

  // Completions
  input wire ue_hu_cpl_valid;
  input wire [3:0] ue_hu_cpl_status;
  input wire [7:0] ue_hu_cpl_reason;
  input wire [DNB_RID_W-1:0] ue_hu_cpl_rule_id;
  input wire [COUNT_W-1:0] ue_hu_cpl_entries;
  input wire [15:0] ue_hu_cpl_moves;
  input wire ue_hu_hard_fault;
  input wire rs_hu_cpl_valid;
  input wire [3:0] rs_hu_cpl_status;
  input wire [7:0] rs_hu_cpl_reason;
  input wire [DNB_RID_W-1:0] rs_hu_cpl_rule_id;
  input wire [COUNT_W-1:0] rs_hu_cpl_entries;
  input wire [15:0] rs_hu_cpl_moves;
  input wire rs_hu_hard_fault;
  output wire top_cpl_valid;
  output wire [3:0] top_cpl_status;
  output wire [7:0] top_cpl_reason;
  output wire [DNB_RID_W-1:0] top_cpl_rule_id;
  output wire [COUNT_W-1:0] top_cpl_entries;
  output wire [15:0] top_cpl_moves;
  output wire top_hard_fault;

  // Rule table requests
  input wire ue_rt_req;
  input wire ue_rt_we;
  input wire [DNB_RID_W-1:0] ue_rt_addr;
  input wire [DNB_RT_DATA_W-1:0] ue_rt_wdata;
  input wire rs_rt_req;
  input wire [DNB_RID_W-1:0] rs_rt_addr;
  output wire top_rt_req;
  output wire top_rt_we;
  output wire [DNB_RID_W-1:0] top_rt_addr;
  output wire [DNB_RT_DATA_W-1:0] top_rt_wdata;

  // Code table port
  input wire hu_re_req;
  input wire hu_re_we;
  input wire hu_re_active;
  input wire hu_re_field;
  input wire hu_re_layer;
  input wire [DNB_SLOT_AW-1:0] hu_re_slot;
  input wire [DNB_PORT_W-1:0] hu_re_lo;
  input wire [DNB_PORT_W-1:0] hu_re_hi;
  input wire hu_re_valid;
  input wire hu_re_flip_req;
  input wire rs_re_req;
  input wire rs_re_we;
  input wire rs_re_copy;
  input wire rs_re_active;
  input wire rs_re_field;
  input wire rs_re_layer;
  input wire [DNB_SLOT_AW-1:0] rs_re_slot;
  input wire [DNB_PORT_W-1:0] rs_re_lo;
  input wire [DNB_PORT_W-1:0] rs_re_hi;
  input wire rs_re_valid;
  input wire rs_re_flip_req;
  output wire top_re_req;
  output wire top_re_we;
  output wire top_re_copy;
  output wire top_re_active;
  output wire top_re_field;
  output wire top_re_layer;
  output wire [DNB_SLOT_AW-1:0] top_re_slot;
  output wire [DNB_PORT_W-1:0] top_re_lo;
  output wire [DNB_PORT_W-1:0] top_re_hi;
  output wire top_re_valid;
  output wire top_re_flip_req;

  // ===========================================================================
  // Command dispatch
  // ===========================================================================
  // A record starts only while both executors are idle, so the block takes
  // no other command while a re-encode runs and the two never overlap.
  wire reencode = (hu_ue_cmd_opcode == DNB_CMD_REENCODE);

  assign top_ue_cmd_valid = hu_ue_cmd_valid && !reencode && rs_hu_idle;
  assign top_rs_cmd_valid = hu_ue_cmd_valid && reencode && ue_hu_idle;
  assign top_cmd_ready    = reencode ? (rs_hu_cmd_ready && ue_hu_idle)
                                     : (ue_hu_cmd_ready && rs_hu_idle);
  assign top_idle         = ue_hu_idle && rs_hu_idle;

  // ===========================================================================
  // Completions
  // ===========================================================================
  assign top_cpl_valid   = ue_hu_cpl_valid || rs_hu_cpl_valid;
  assign top_cpl_status  = rs_hu_cpl_valid ? rs_hu_cpl_status : ue_hu_cpl_status;
  assign top_cpl_reason  = rs_hu_cpl_valid ? rs_hu_cpl_reason : ue_hu_cpl_reason;
  assign top_cpl_rule_id = rs_hu_cpl_valid ? rs_hu_cpl_rule_id : ue_hu_cpl_rule_id;
  assign top_cpl_entries = rs_hu_cpl_valid ? rs_hu_cpl_entries : ue_hu_cpl_entries;
  assign top_cpl_moves   = rs_hu_cpl_valid ? rs_hu_cpl_moves : ue_hu_cpl_moves;
  assign top_hard_fault  = ue_hu_hard_fault || rs_hu_hard_fault;

  // ===========================================================================
  // Rule table
  // ===========================================================================
  // The sequencer reads only, and never while the engine serves it.
  assign top_rt_req   = ue_rt_req || rs_rt_req;
  assign top_rt_we    = rs_rt_req ? 1'b0 : ue_rt_we;
  assign top_rt_addr  = rs_rt_req ? rs_rt_addr : ue_rt_addr;
  assign top_rt_wdata = ue_rt_wdata;

  // ===========================================================================
  // Code table port
  // ===========================================================================
  // The host port is refused while a re-encode runs (STATUS.PAUSED is clear),
  // so the sequencer owns the port for the whole command.
  wire rs_owns = !rs_hu_idle;

  assign top_re_req      = rs_owns ? rs_re_req : hu_re_req;
  assign top_re_we       = rs_owns ? rs_re_we : hu_re_we;
  assign top_re_copy     = rs_owns & rs_re_copy;
  assign top_re_active   = rs_owns ? rs_re_active : hu_re_active;
  assign top_re_field    = rs_owns ? rs_re_field : hu_re_field;
  assign top_re_layer    = rs_owns ? rs_re_layer : hu_re_layer;
  assign top_re_slot     = rs_owns ? rs_re_slot : hu_re_slot;
  assign top_re_lo       = rs_owns ? rs_re_lo : hu_re_lo;
  assign top_re_hi       = rs_owns ? rs_re_hi : hu_re_hi;
  assign top_re_valid    = rs_owns ? rs_re_valid : hu_re_valid;
  assign top_re_flip_req = rs_owns ? rs_re_flip_req : hu_re_flip_req;

endmodule
