// =============================================================================
// dnb_rtab_chk.sv : rule table handshake and port checks
// =============================================================================

module dnb_rtab_chk #(
    parameter AW     = 10,
    parameter DATA_W = 120
) (
    input logic              clk,
    input logic              rst_n,
    input logic              ue_rt_req,
    input logic              ue_rt_we,
    input logic [    AW-1:0] ue_rt_addr,
    input logic [DATA_W-1:0] ue_rt_wdata,
    input logic              rt_ue_ack,
    input logic              rt_ue_rvalid,
    input logic              sc_rt_req,
    input logic [    AW-1:0] sc_rt_addr,
    input logic              rt_sc_ack,
    input logic              rt_sc_rvalid,
    input logic              rt_init_done,
    input logic              rt_err_valid,
    input logic              bg_go,
    input logic              access,
    input logic              write,
    input logic              bg_first,
    input logic              bg_done,
    input logic              bg_retry,
    input logic              repair,
    input logic              cancel,
    input logic              stale,
    input logic              read_s1
);

  // Requests held until ack
  a_ue_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ue_rt_req && !rt_ue_ack |=> ue_rt_req && $stable(
      {ue_rt_we, ue_rt_addr, ue_rt_wdata}
  ))
  else $error("engine request dropped or changed before ack");

  a_sc_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sc_rt_req && !rt_sc_ack |=> sc_rt_req && $stable(
      sc_rt_addr
  ))
  else $error("scrubber request dropped or changed before ack");

  // Acks only for a request, never during the sweep
  a_ue_ack_req :
  assert property (@(posedge clk) disable iff (!rst_n) rt_ue_ack |-> ue_rt_req && rt_init_done)
  else $error("engine ack without a request or before the sweep ended");

  a_sc_ack_req :
  assert property (@(posedge clk) disable iff (!rst_n) rt_sc_ack |-> sc_rt_req && rt_init_done)
  else $error("scrubber ack without a request or before the sweep ended");

  // One access per cycle
  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {rt_ue_ack, rt_sc_ack, bg_go}
  ) && (rt_ue_ack || rt_sc_ack || bg_go || !rt_init_done) == access)
  else $error("more than one RAM access in a cycle, or an access with no owner");

  a_sweep_writes :
  assert property (@(posedge clk) disable iff (!rst_n) !rt_init_done |-> access && write)
  else $error("sweep cycle without a write");

  a_sc_read_only :
  assert property (@(posedge clk) disable iff (!rst_n) rt_sc_ack |-> !write)
  else $error("scrubber access wrote the RAM");

  // Read data two cycles after the ack of a read
  a_ue_rvalid :
  assert property (@(posedge clk) disable iff (!rst_n) rt_ue_rvalid == $past(
      rt_ue_ack && !ue_rt_we, 2
  ))
  else $error("engine read data not two cycles after its ack");

  a_sc_rvalid :
  assert property (@(posedge clk) disable iff (!rst_n) rt_sc_rvalid == $past(rt_sc_ack, 2))
  else $error("scrubber read data not two cycles after its ack");

  a_no_event_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rt_init_done |-> !rt_err_valid && !rt_ue_rvalid && !rt_sc_rvalid)
  else $error("read result or error event during the sweep");

  a_init_stays :
  assert property (@(posedge clk) disable iff (!rst_n) rt_init_done |=> rt_init_done)
  else $error("rt_init_done fell without a reset");

  // Coverage
  c_repair :
  cover property (@(posedge clk) disable iff (!rst_n) repair);

  c_repair_cancelled :
  cover property (@(posedge clk) disable iff (!rst_n) cancel);

  c_write_in_decode :
  cover property (@(posedge clk) disable iff (!rst_n) read_s1 && stale);

  c_turn_over_port :
  cover property (@(posedge clk) disable iff (!rst_n) bg_first && (ue_rt_req || sc_rt_req));

  c_background_retry :
  cover property (@(posedge clk) disable iff (!rst_n) bg_done && bg_retry);

endmodule

bind dnb_ue_rtab dnb_rtab_chk #(
    .AW    (AW),
    .DATA_W(DATA_W)
) u_rtab_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .ue_rt_req   (ue_rt_req),
    .ue_rt_we    (ue_rt_we),
    .ue_rt_addr  (ue_rt_addr),
    .ue_rt_wdata (ue_rt_wdata),
    .rt_ue_ack   (rt_ue_ack),
    .rt_ue_rvalid(rt_ue_rvalid),
    .sc_rt_req   (sc_rt_req),
    .sc_rt_addr  (sc_rt_addr),
    .rt_sc_ack   (rt_sc_ack),
    .rt_sc_rvalid(rt_sc_rvalid),
    .rt_init_done(rt_init_done),
    .rt_err_valid(rt_err_valid),
    .bg_go       (bg_go),
    .access      (access),
    .write       (write),
    .bg_first    (bg_first),
    .bg_done     (bg_done),
    .bg_retry    (bg_retry),
    .repair      (repair),
    .cancel      (cancel),
    .stale       (stale),
    .read_s1     (read_s1)
);
