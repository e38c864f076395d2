// =============================================================================
// dnb_ss_chk.sv : shadow store port and data checks
// =============================================================================

module dnb_ss_chk #(
    parameter WORDS = 1024
) (
    input logic         clk,
    input logic         rst_n,
    input logic         ue_ss_req,
    input logic         ue_ss_we,
    input logic [  9:0] ue_ss_addr,
    input logic [346:0] ue_ss_wdata,
    input logic         ss_ue_ack,
    input logic         ss_ue_rvalid,
    input logic [346:0] ss_ue_rdata,
    input logic         ss_ue_uncorrectable,
    input logic         sc_ss_req,
    input logic         sc_ss_we,
    input logic [  9:0] sc_ss_addr,
    input logic [346:0] sc_ss_wdata,
    input logic         ss_sc_ack,
    input logic         ss_sc_rvalid,
    input logic [346:0] ss_sc_rdata,
    input logic         ss_sc_uncorrectable,
    input logic         hu_ss_req,
    input logic         hu_ss_we,
    input logic [  9:0] hu_ss_addr,
    input logic [346:0] hu_ss_wdata,
    input logic         ss_hu_ack,
    input logic         ss_hu_rvalid,
    input logic [346:0] ss_hu_rdata,
    input logic         ss_hu_corrected,
    input logic         ss_hu_uncorrectable,
    input logic         ss_init_done,
    input logic         scrub_first,
    input logic         scrub_gnt
);

  logic         past_valid;
  logic [  2:0] acks;
  logic [  2:0] reads;
  logic [346:0] model      [WORDS];
  logic [346:0] expect_s1;
  logic [346:0] expect_s2;

  assign acks  = {ss_hu_ack, ss_sc_ack, ss_ue_ack};
  assign reads = {ss_hu_ack && !hu_ss_we, ss_sc_ack && !sc_ss_we, ss_ue_ack && !ue_ss_we};

  // Reference contents, written on every acknowledged write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid <= 1'b0;
      for (int word = 0; word < WORDS; word++) begin
        model[word] <= '0;
      end
    end else begin
      past_valid <= 1'b1;
      if (ss_ue_ack && ue_ss_we) model[ue_ss_addr] <= ue_ss_wdata;
      if (ss_hu_ack && hu_ss_we) model[hu_ss_addr] <= hu_ss_wdata;
      if (ss_sc_ack && sc_ss_we) model[sc_ss_addr] <= sc_ss_wdata;
    end
  end

  always_ff @(posedge clk) begin
    expect_s1 <= ss_ue_ack ? model[ue_ss_addr] : ss_hu_ack ? model[hu_ss_addr] : model[sc_ss_addr];
    expect_s2 <= expect_s1;
  end

  // Acknowledge rules
  a_one_ack :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(acks))
  else $error("more than one port acknowledged");

  a_no_ack_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) !ss_init_done |-> acks == 0)
  else $error("access acknowledged during the sweep");

  a_ue_ack_req :
  assert property (@(posedge clk) disable iff (!rst_n) ss_ue_ack |-> ue_ss_req)
  else $error("engine acknowledged without request");
  a_sc_ack_req :
  assert property (@(posedge clk) disable iff (!rst_n) ss_sc_ack |-> sc_ss_req)
  else $error("scrubber acknowledged without request");
  a_hu_ack_req :
  assert property (@(posedge clk) disable iff (!rst_n) ss_hu_ack |-> hu_ss_req)
  else $error("host acknowledged without request");

  // Engine first, host second, except in a cycle the background scrub claims
  a_engine_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      ss_init_done && ue_ss_req && !scrub_first |-> ss_ue_ack)
  else $error("engine request not acknowledged at once");

  a_host_not_starved :
  assert property (@(posedge clk) disable iff (!rst_n)
      ss_init_done && hu_ss_req && !ue_ss_req && !scrub_first |-> ss_hu_ack)
  else $error("host request waits while the engine is idle");

  // The claimed cycle is granted, and the engine waits one cycle at most
  a_claim_granted :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_first |-> scrub_gnt && acks == 0)
  else $error("claimed scrub cycle not granted, or shared with a port");

  a_engine_waits_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      ss_init_done && ue_ss_req && !ss_ue_ack |=> ss_ue_ack)
  else $error("engine request waited more than one cycle");

  c_claim_over_engine :
  cover property (@(posedge clk) disable iff (!rst_n) scrub_first && ue_ss_req);
  c_claim_over_all :
  cover property (@(posedge clk) disable iff (!rst_n)
      scrub_first && ue_ss_req && sc_ss_req && hu_ss_req);

  // Requests held until acknowledged
  a_ue_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ue_ss_req && !ss_ue_ack |=> ue_ss_req && $stable(
      ue_ss_we
  ) && $stable(
      ue_ss_addr
  ))
  else $error("engine request dropped or changed before ack");
  a_sc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sc_ss_req && !ss_sc_ack |=> sc_ss_req && $stable(
      sc_ss_we
  ) && $stable(
      sc_ss_addr
  ))
  else $error("scrubber request dropped or changed before ack");
  a_hu_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      hu_ss_req && !ss_hu_ack |=> hu_ss_req && $stable(
      hu_ss_we
  ) && $stable(
      hu_ss_addr
  ))
  else $error("host request dropped or changed before ack");

  // Read timing
  a_ue_rvalid :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && $past(
      past_valid
  ) |-> ss_ue_rvalid == $past(
      reads[0], 2
  ))
  else $error("engine rvalid not two cycles after a read ack");
  a_sc_rvalid :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && $past(
      past_valid
  ) |-> ss_sc_rvalid == $past(
      reads[1], 2
  ))
  else $error("scrubber rvalid not two cycles after a read ack");
  a_hu_rvalid :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && $past(
      past_valid
  ) |-> ss_hu_rvalid == $past(
      reads[2], 2
  ))
  else $error("host rvalid not two cycles after a read ack");

  // Read data against the reference, unless flagged uncorrectable
  a_ue_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      ss_ue_rvalid && !ss_ue_uncorrectable |-> ss_ue_rdata == expect_s2)
  else $error("engine read data differs from the last write");
  a_sc_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      ss_sc_rvalid && !ss_sc_uncorrectable |-> ss_sc_rdata == expect_s2)
  else $error("scrubber read data differs from the last write");
  a_hu_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      ss_hu_rvalid && !ss_hu_uncorrectable |-> ss_hu_rdata == expect_s2)
  else $error("host read data differs from the last write");

  a_init_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && $past(
      ss_init_done
  ) |-> ss_init_done)
  else $error("ss_init_done fell");

  // Coverage
  c_ue_read :
  cover property (@(posedge clk) disable iff (!rst_n) reads[0]);
  c_sc_read :
  cover property (@(posedge clk) disable iff (!rst_n) reads[1]);
  c_hu_read :
  cover property (@(posedge clk) disable iff (!rst_n) reads[2]);
  c_hu_write :
  cover property (@(posedge clk) disable iff (!rst_n) ss_hu_ack && hu_ss_we);
  c_all_request :
  cover property (@(posedge clk) disable iff (!rst_n) ss_init_done && ue_ss_req && sc_ss_req && hu_ss_req);
  c_write_then_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      ss_hu_ack && hu_ss_we ##1 ss_hu_ack && !hu_ss_we && hu_ss_addr == $past(
      hu_ss_addr
  ));
  c_corrected :
  cover property (@(posedge clk) disable iff (!rst_n) ss_hu_rvalid && ss_hu_corrected);
  c_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n) ss_hu_rvalid && ss_hu_uncorrectable);

endmodule

bind dnb_ss_store dnb_ss_chk #(
    .WORDS(WORDS)
) u_ss_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .ue_ss_req          (ue_ss_req),
    .ue_ss_we           (ue_ss_we),
    .ue_ss_addr         (ue_ss_addr),
    .ue_ss_wdata        (ue_ss_wdata),
    .ss_ue_ack          (ss_ue_ack),
    .ss_ue_rvalid       (ss_ue_rvalid),
    .ss_ue_rdata        (ss_ue_rdata),
    .ss_ue_uncorrectable(ss_ue_uncorrectable),
    .sc_ss_req          (sc_ss_req),
    .sc_ss_we           (sc_ss_we),
    .sc_ss_addr         (sc_ss_addr),
    .sc_ss_wdata        (sc_ss_wdata),
    .ss_sc_ack          (ss_sc_ack),
    .ss_sc_rvalid       (ss_sc_rvalid),
    .ss_sc_rdata        (ss_sc_rdata),
    .ss_sc_uncorrectable(ss_sc_uncorrectable),
    .hu_ss_req          (hu_ss_req),
    .hu_ss_we           (hu_ss_we),
    .hu_ss_addr         (hu_ss_addr),
    .hu_ss_wdata        (hu_ss_wdata),
    .ss_hu_ack          (ss_hu_ack),
    .ss_hu_rvalid       (ss_hu_rvalid),
    .ss_hu_rdata        (ss_hu_rdata),
    .ss_hu_corrected    (ss_hu_corrected),
    .ss_hu_uncorrectable(ss_hu_uncorrectable),
    .ss_init_done       (ss_init_done),
    .scrub_first        (scrub_first),
    .scrub_gnt          (scrub_gnt)
);
