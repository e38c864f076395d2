// =============================================================================
// dnb_ms_chk.sv : maintenance slot and grant checks
// =============================================================================

module dnb_ms_chk #(
    parameter BANKS = 8,
    parameter ROWS  = 128
) (
    input logic       clk,
    input logic       rst_n,
    input logic       ue_ms_req,
    input logic       sc_ms_req,
    input logic       hu_ms_req,
    input logic [3:0] ue_ms_op,
    input logic [3:0] sc_ms_op,
    input logic [3:0] hu_ms_op,
    input logic       ms_ue_gnt,
    input logic       ms_sc_gnt,
    input logic       ms_hu_gnt,
    input logic       ms_ue_rsp_valid,
    input logic       ms_sc_rsp_valid,
    input logic       ms_hu_rsp_valid,
    input logic [3:0] ms_ta_op,
    input logic [9:0] ms_ta_row,
    input logic [2:0] ms_ta_state,
    input logic [9:0] ms_slot_vec,
    input logic       as_init_done,
    input logic       ss_init_done,
    input logic       ms_init_done
);

  localparam logic [3:0] OP_NOP = 4'd0;
  localparam logic [3:0] OP_WRITE = 4'd1;
  localparam int SCRUB_WAIT = 12 * 8;
  localparam int HOST_WAIT = 2 * 8;

  logic        past_valid;
  logic [ 2:0] grants;
  logic [10:0] sweep_expect;

  assign grants = {ms_hu_gnt, ms_sc_gnt, ms_ue_gnt};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid   <= 1'b0;
      sweep_expect <= '0;
    end else begin
      past_valid <= 1'b1;
      if (!ms_init_done && ms_ta_op == OP_WRITE) begin
        sweep_expect <= sweep_expect + 1'b1;
      end
    end
  end

  // Slot strobes
  a_slot_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(ms_slot_vec[7:0]))
  else $error("slot strobes 7:0 not one-hot");

  a_slot_chain :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid |-> ms_slot_vec[9:1] == $past(
      ms_slot_vec[8:0]
  ))
  else $error("slot strobe k is not strobe k-1 delayed");

  a_slot_period :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && ms_slot_vec[0] |=> !ms_slot_vec[0] [* 7] ##1 ms_slot_vec[0])
  else $error("slot 0 not one cycle in eight");

  // Array operations
  a_op_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      ms_init_done && ms_ta_op != OP_NOP |-> ms_slot_vec[3])
  else $error("array operation outside the maintenance slot");

  a_op_has_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && ms_init_done && ms_ta_op != OP_NOP |-> $onehot(
      $past(grants)
  ))
  else $error("array operation without exactly one grant");

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grants))
  else $error("more than one grant in a slot");

  a_grant_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n) grants != 0 |-> ms_slot_vec[2])
  else $error("grant outside the cycle before the maintenance slot");

  a_no_grant_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) !ms_init_done |-> grants == 0)
  else $error("grant before initialization ended");

  // The operation reaches the array from a register, one cycle after its grant
  a_op_of_winner :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && $past(ms_init_done) |-> ms_ta_op == $past(
      ms_ue_gnt ? ue_ms_op : ms_sc_gnt ? sc_ms_op : ms_hu_gnt ? hu_ms_op : OP_NOP
  ))
  else $error("array opcode is not the granted requester's");

  // Grants and responses
  a_ue_gnt_req :
  assert property (@(posedge clk) disable iff (!rst_n) ms_ue_gnt |-> ue_ms_req)
  else $error("engine granted without request");
  a_sc_gnt_req :
  assert property (@(posedge clk) disable iff (!rst_n) ms_sc_gnt |-> sc_ms_req)
  else $error("scrubber granted without request");
  a_hu_gnt_req :
  assert property (@(posedge clk) disable iff (!rst_n) ms_hu_gnt |-> hu_ms_req)
  else $error("host granted without request");

  a_ue_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid |-> ms_ue_rsp_valid == $past(
      ms_ue_gnt, 2
  ))
  else $error("engine response not two cycles after grant");
  a_sc_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid |-> ms_sc_rsp_valid == $past(
      ms_sc_gnt, 2
  ))
  else $error("scrubber response not two cycles after grant");
  a_hu_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid |-> ms_hu_rsp_valid == $past(
      ms_hu_gnt, 2
  ))
  else $error("host response not two cycles after grant");

  // Progress, with requests held until granted
  a_host_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      ms_init_done && hu_ms_req |-> ##[0:HOST_WAIT] ms_hu_gnt)
  else $error("host request not granted within two slots");

  a_scrub_share :
  assert property (@(posedge clk) disable iff (!rst_n)
      ms_init_done && sc_ms_req |-> ##[0:SCRUB_WAIT] ms_sc_gnt)
  else $error("scrubber request not granted within twelve slots");

  // Initialization
  a_sweep_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ms_init_done && ms_ta_op != OP_NOP |->
      ms_ta_op == OP_WRITE && ms_ta_state == 3'b000 && ms_ta_row == sweep_expect[9:0])
  else $error("sweep write out of order or not FREE");

  a_sweep_complete :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      ms_init_done
  ) |-> sweep_expect == 11'(BANKS * ROWS))
  else $error("initialization ended after %0d sweep writes", sweep_expect);

  a_init_needs_srams :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      ms_init_done
  ) |-> $past(
      as_init_done && ss_init_done
  ))
  else $error("initialization ended before both SRAM sweeps");

  a_init_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && $past(
      ms_init_done
  ) |-> ms_init_done)
  else $error("ms_init_done fell");

  // Coverage
  c_ue_gnt :
  cover property (@(posedge clk) disable iff (!rst_n) ms_ue_gnt);
  c_sc_gnt :
  cover property (@(posedge clk) disable iff (!rst_n) ms_sc_gnt);
  c_hu_gnt :
  cover property (@(posedge clk) disable iff (!rst_n) ms_hu_gnt);
  c_scrub_over_host :
  cover property (@(posedge clk) disable iff (!rst_n) ms_sc_gnt && hu_ms_req);
  c_host_over_engine :
  cover property (@(posedge clk) disable iff (!rst_n) ms_hu_gnt && ue_ms_req);
  c_all_request :
  cover property (@(posedge clk) disable iff (!rst_n) ms_slot_vec[3] && ms_init_done && ue_ms_req && sc_ms_req && hu_ms_req);
  c_init_done :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(ms_init_done));

endmodule

bind dnb_ms_sched dnb_ms_chk #(
    .BANKS(BANKS),
    .ROWS (ROWS)
) u_ms_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .ue_ms_req      (ue_ms_req),
    .sc_ms_req      (sc_ms_req),
    .hu_ms_req      (hu_ms_req),
    .ue_ms_op       (ue_ms_op),
    .sc_ms_op       (sc_ms_op),
    .hu_ms_op       (hu_ms_op),
    .ms_ue_gnt      (ms_ue_gnt),
    .ms_sc_gnt      (ms_sc_gnt),
    .ms_hu_gnt      (ms_hu_gnt),
    .ms_ue_rsp_valid(ms_ue_rsp_valid),
    .ms_sc_rsp_valid(ms_sc_rsp_valid),
    .ms_hu_rsp_valid(ms_hu_rsp_valid),
    .ms_ta_op       (ms_ta_op),
    .ms_ta_row      (ms_ta_row),
    .ms_ta_state    (ms_ta_state),
    .ms_slot_vec    (ms_slot_vec),
    .as_init_done   (as_init_done),
    .ss_init_done   (ss_init_done),
    .ms_init_done   (ms_init_done)
);
