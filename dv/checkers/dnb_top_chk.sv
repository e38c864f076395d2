// =============================================================================
// dnb_top_chk.sv : top-level handshake, latency and slot checks
// =============================================================================

module dnb_top_chk #(
    parameter int LATENCY = 10
) (
    input logic        clk,
    input logic        rst_sync_n,
    input logic        key_valid,
    input logic        key_ready,
    input logic [15:0] key_tag,
    input logic        res_valid,
    input logic [15:0] res_tag,
    input logic        apb_pready,
    input logic        irq,
    input logic        axi_awvalid,
    input logic        axi_wvalid,
    input logic        axi_arvalid,
    input logic        ms_init_done,
    input logic [9:0]  ms_slot_vec,
    input logic [3:0]  ms_ta_op,
    input logic [7:0]  kb_ta_bank_en_s2
);

  wire accept = key_valid && key_ready;

  // From a random start state the simulator applies an asynchronous reset only
  // on an edge of it, so checks outside reset start once a clock edge has passed.
  logic clocked = 1'b0;
  always @(posedge clk) clocked <= 1'b1;

  // Key handshake
  a_ready_low_before_init :
  assert property (@(posedge clk) (clocked && !ms_init_done) |-> !key_ready);

  a_ready_low_in_block_cycle :
  assert property (@(posedge clk) (clocked && ms_slot_vec[0]) |-> !key_ready);

  a_ready_high_otherwise :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
                   (ms_init_done && $past(ms_init_done) && !ms_slot_vec[0]) |-> key_ready);

  // The sampled reset in the antecedent skips the releasing edge, on which the
  // frame counter was still held in reset.
  a_one_block_per_frame :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
                   (rst_sync_n && ms_slot_vec[0]) |=> !ms_slot_vec[0] [* 7] ##1 ms_slot_vec[0]);

  // Fixed latency and order
  a_result_after_latency :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
                   (rst_sync_n && accept) |-> ##LATENCY (res_valid && res_tag == $past(key_tag, LATENCY)));

  a_no_result_without_key :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
                   res_valid |-> $past(accept, LATENCY));

  // Maintenance slot
  a_no_search_in_slot :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
                   (kb_ta_bank_en_s2 != 8'd0) |-> (ms_ta_op == 4'd0));

  a_op_only_in_slot :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
                   (ms_init_done && ms_ta_op != 4'd0) |-> ms_slot_vec[3]);

  // Idle manager port and reset behaviour
  a_axi_quiet_in_reset :
  assert property (@(posedge clk) (clocked && !rst_sync_n) |-> !(axi_awvalid || axi_wvalid || axi_arvalid));

  a_quiet_in_reset :
  assert property (@(posedge clk) (clocked && !rst_sync_n) |-> !(key_ready || apb_pready || res_valid || irq));

  // Coverage
  c_back_to_back_keys : cover property (@(posedge clk) accept ##1 accept ##1 accept);
  c_key_after_init    : cover property (@(posedge clk) $rose(ms_init_done) ##[0:2] accept);

endmodule

bind dnb_acl_top dnb_top_chk u_top_chk (
    .clk              (clk),
    .rst_sync_n       (rst_sync_n),
    .key_valid        (key_valid),
    .key_ready        (key_ready),
    .key_tag          (key_tag),
    .res_valid        (res_valid),
    .res_tag          (res_tag),
    .apb_pready       (apb_pready),
    .irq              (irq),
    .axi_awvalid      (axi_awvalid),
    .axi_wvalid       (axi_wvalid),
    .axi_arvalid      (axi_arvalid),
    .ms_init_done     (ms_init_done),
    .ms_slot_vec      (ms_slot_vec),
    .ms_ta_op         (ms_ta_op),
    .kb_ta_bank_en_s2 (kb_ta_bank_en_s2)
);
