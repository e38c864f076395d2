// =============================================================================
// dnb_top_arb_chk.sv : command dispatch and shared port checks
// =============================================================================

module dnb_top_arb_chk (
    input logic clk,
    input logic rst_n,
    input logic hu_ue_cmd_valid,
    input logic top_cmd_ready,
    input logic top_ue_cmd_valid,
    input logic top_rs_cmd_valid,
    input logic ue_hu_idle,
    input logic rs_hu_idle,
    input logic ue_hu_cpl_valid,
    input logic rs_hu_cpl_valid,
    input logic ue_rt_req,
    input logic rs_rt_req,
    input logic hu_re_req,
    input logic hu_re_flip_req
);

  logic clocked = 1'b0;
  always @(posedge clk) clocked <= 1'b1;

  // Dispatch
  a_one_executor :
  assert property (@(posedge clk) disable iff (!rst_n)
                   clocked |-> !(top_ue_cmd_valid && top_rs_cmd_valid));

  a_start_only_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (clocked && hu_ue_cmd_valid && top_cmd_ready) |-> (ue_hu_idle && rs_hu_idle));

  a_one_completion :
  assert property (@(posedge clk) disable iff (!rst_n)
                   clocked |-> !(ue_hu_cpl_valid && rs_hu_cpl_valid));

  // Shared ports
  a_rule_table_one_requester :
  assert property (@(posedge clk) disable iff (!rst_n)
                   clocked |-> !(ue_rt_req && rs_rt_req));

  a_host_code_port_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (clocked && !rs_hu_idle) |-> !(hu_re_req || hu_re_flip_req));

  c_reencode_started :
  cover property (@(posedge clk) top_rs_cmd_valid && top_cmd_ready);

endmodule

bind dnb_acl_top dnb_top_arb_chk u_top_arb_chk (
    .clk             (clk),
    .rst_n           (rst_sync_n),
    .hu_ue_cmd_valid (hu_ue_cmd_valid),
    .top_cmd_ready   (top_cmd_ready),
    .top_ue_cmd_valid(top_ue_cmd_valid),
    .top_rs_cmd_valid(top_rs_cmd_valid),
    .ue_hu_idle      (ue_hu_idle),
    .rs_hu_idle      (rs_hu_idle),
    .ue_hu_cpl_valid (ue_hu_cpl_valid),
    .rs_hu_cpl_valid (rs_hu_cpl_valid),
    .ue_rt_req       (ue_rt_req),
    .rs_rt_req       (rs_rt_req),
    .hu_re_req       (hu_re_req),
    .hu_re_flip_req  (hu_re_flip_req)
);
