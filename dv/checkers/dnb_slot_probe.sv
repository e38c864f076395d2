// =============================================================================
// dnb_slot_probe.sv : maintenance slot owners to the slot watch
// =============================================================================

module dnb_slot_probe
  import dnb_tb_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       ms_ue_gnt,
    input logic [3:0] ue_ms_op,
    input logic       ms_sc_gnt,
    input logic       ms_hu_gnt,
    input logic [3:0] ms_ta_op
);

  localparam int OWNER_NONE = 0;
  localparam int OWNER_ENGINE = 1;
  localparam int OWNER_SCRUBBER = 2;
  localparam int OWNER_HOST = 3;

  longint   cycle = 0;
  int       owner = OWNER_NONE;
  bit [3:0] granted_op = TA_OP_NOP;

  initial if (slot_watch == null) slot_watch = new();

  // The grant registers the bundle, and the array takes it on the next edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n !== 1'b1) begin
      owner <= OWNER_NONE;
      granted_op <= TA_OP_NOP;
    end else begin
      case (owner)
        OWNER_ENGINE:   slot_watch.engine_slot(granted_op, ms_ta_op, cycle);
        OWNER_SCRUBBER: slot_watch.scrubber++;
        OWNER_HOST:     slot_watch.host++;
        default: ;
      endcase
      owner <= ms_ue_gnt === 1'b1 ? OWNER_ENGINE : ms_sc_gnt === 1'b1 ? OWNER_SCRUBBER :
               ms_hu_gnt === 1'b1 ? OWNER_HOST : OWNER_NONE;
      granted_op <= ue_ms_op;
    end
  end

endmodule

bind dnb_acl_top dnb_slot_probe u_slot_probe (
    .clk      (clk),
    .rst_n    (rst_sync_n),
    .ms_ue_gnt(ms_ue_gnt),
    .ue_ms_op (ue_ms_op),
    .ms_sc_gnt(ms_sc_gnt),
    .ms_hu_gnt(ms_hu_gnt),
    .ms_ta_op (ms_ta_op)
);
