// =============================================================================
// dnb_as_chk.sv : action store latency, port and result checks
// =============================================================================

module dnb_as_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        pr_hit_s7,
    input logic        pr_error_s7,
    input logic [36:0] pr_side_s7,
    input logic        pr_hit_s7_d,
    input logic [ 9:0] ms_slot_vec,
    input logic [ 5:0] hu_failsafe,
    input logic        hu_as_req,
    input logic        hu_as_we,
    input logic        as_hu_ack,
    input logic        as_hu_corrected,
    input logic        as_hu_uncorrectable,
    input logic        as_init_done,
    input logic        res_valid,
    input logic [15:0] res_tag,
    input logic [ 1:0] res_profile,
    input logic        res_hit,
    input logic [ 9:0] res_rule_id,
    input logic [31:0] res_action,
    input logic        res_error,
    input logic        as_evt_row_error,
    input logic        as_evt_code_error,
    input logic        as_evt_act_corrected,
    input logic        as_evt_act_uncorrectable,
    input logic        ram_en,
    input logic        ram_we,
    input logic [10:0] ram_addr,
    input logic [10:0] sweep_addr,
    input logic        host_issue,
    input logic        lookup_read
);

  `include "dnb_params.vh"
  `include "dnb_key_defs.vh"

  localparam int HOST_SLOT = 7;

  int         sweep_cycles;
  logic [5:0] failsafe_s9;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_cycles <= 0;
    end else if (!as_init_done) begin
      sweep_cycles <= sweep_cycles + 1;
    end
  end

  // Fail-safe verdicts as seen by S9
  always_ff @(posedge clk) begin
    failsafe_s9 <= hu_failsafe;
  end

  // ===========================================================================
  // Result timing
  // ===========================================================================
  a_result_latency :
  assert property (@(posedge clk) disable iff (!rst_n) pr_side_s7[DNB_SIDE_VALID] |-> ##2 res_valid)
  else $error("lookup in S7 gave no result two cycles later");

  a_result_origin :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> $past(
      pr_side_s7[DNB_SIDE_VALID], 2
  ) && res_tag == $past(
      pr_side_s7[DNB_SIDE_TAG+:DNB_TAG_W], 2
  ) && res_profile == $past(
      pr_side_s7[DNB_SIDE_PROF+:DNB_PROF_W], 2
  ))
  else $error("result without a lookup, or with another tag or profile");

  a_result_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {res_valid, as_hu_ack, as_init_done}
  ) && (!res_valid || !$isunknown(
      {res_hit, res_rule_id, res_action, res_error}
  )))
  else $error("unknown result or control output");

  // ===========================================================================
  // Result contents
  // ===========================================================================
  a_miss_rule_id :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid && !res_hit |-> res_rule_id == '0)
  else $error("miss with rule ID %0d", res_rule_id);

  a_failsafe_action :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && res_error |->
          res_action == {30'b0, failsafe_s9[res_profile*DNB_VERDICT_W+:DNB_VERDICT_W]})
  else $error("flagged result with action %h", res_action);

  a_error_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && res_error |->
          |{as_evt_row_error, as_evt_code_error, as_evt_act_uncorrectable})
  else $error("flagged result without a cause");

  a_one_row_cause :
  assert property (@(posedge clk) disable iff (!rst_n) !(as_evt_row_error && as_evt_code_error))
  else $error("row and code error reported for one result");

  a_row_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      as_evt_row_error || as_evt_code_error |-> res_valid && res_error)
  else $error("error event without a flagged result");

  a_row_error_flagged :
  assert property (@(posedge clk) disable iff (!rst_n)
      pr_side_s7[DNB_SIDE_VALID] && pr_side_s7[DNB_SIDE_LOOKUP] && pr_hit_s7 && pr_error_s7
      |-> ##2 res_error)
  else $error("winner with a row error was not flagged");

  // ===========================================================================
  // SRAM port
  // ===========================================================================
  a_sweep_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
      !as_init_done |-> ram_en && ram_we && ram_addr == sweep_addr && !host_issue)
  else $error("SRAM used for something other than the sweep during the sweep");

  a_sweep_length :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      as_init_done
  ) |-> sweep_cycles == DNB_ACT_WORDS)
  else $error("sweep took %0d cycles", sweep_cycles);

  a_init_done_holds :
  assert property (@(posedge clk) disable iff (!rst_n) as_init_done |=> as_init_done)
  else $error("init done dropped");

  a_bubble_free :
  assert property (@(posedge clk) disable iff (!rst_n) ms_slot_vec[HOST_SLOT] |-> !pr_hit_s7_d)
  else $error("lookup reads the SRAM in the host cycle");

  a_one_user :
  assert property (@(posedge clk) disable iff (!rst_n) !(host_issue && lookup_read))
  else $error("host access and lookup read in one cycle");

  a_host_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_issue |-> ms_slot_vec[HOST_SLOT] && as_init_done)
  else $error("host access outside its slot");

  // ===========================================================================
  // Direct access handshake
  // ===========================================================================
  a_ack_from_slot :
  assert property (@(posedge clk) disable iff (!rst_n) as_hu_ack |-> $past(
      ms_slot_vec[HOST_SLOT] && hu_as_req, 3
  ))
  else $error("ack not three cycles after a host slot");

  a_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) as_hu_ack |=> !as_hu_ack)
  else $error("ack longer than one cycle");

  a_ack_with_request :
  assert property (@(posedge clk) disable iff (!rst_n) as_hu_ack |-> hu_as_req)
  else $error("ack without a request");

  a_ack_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      as_init_done && hu_as_req && !as_hu_ack |-> ##[1:11] as_hu_ack)
  else $error("request not acknowledged within a frame and three cycles");

  a_flags_read_only :
  assert property (@(posedge clk) disable iff (!rst_n) as_hu_ack && $past(
      hu_as_we, 3
  ) |-> $stable(
      as_hu_corrected
  ) && $stable(
      as_hu_uncorrectable
  ))
  else $error("write changed the read outcome flags");

  // ===========================================================================
  // Coverage
  // ===========================================================================
  c_hit :
  cover property (@(posedge clk) disable iff (!rst_n) res_valid && res_hit && !res_error);
  c_miss :
  cover property (@(posedge clk) disable iff (!rst_n) res_valid && !res_hit);
  c_row_error :
  cover property (@(posedge clk) disable iff (!rst_n) as_evt_row_error);
  c_code_error :
  cover property (@(posedge clk) disable iff (!rst_n) as_evt_code_error);
  c_corrected_lookup :
  cover property (@(posedge clk) disable iff (!rst_n) res_valid && as_evt_act_corrected);
  c_uncorrectable_lookup :
  cover property (@(posedge clk) disable iff (!rst_n) res_valid && as_evt_act_uncorrectable);
  c_host_read :
  cover property (@(posedge clk) disable iff (!rst_n) as_hu_ack && !hu_as_we);
  c_host_write :
  cover property (@(posedge clk) disable iff (!rst_n) as_hu_ack && hu_as_we);
  c_host_corrected :
  cover property (@(posedge clk) disable iff (!rst_n) as_hu_ack && as_hu_corrected);
  c_host_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n) as_hu_ack && as_hu_uncorrectable);
  c_init_done :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(as_init_done));

endmodule

bind dnb_as_store dnb_as_chk u_as_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .pr_hit_s7               (pr_hit_s7),
    .pr_error_s7             (pr_error_s7),
    .pr_side_s7              (pr_side_s7),
    .pr_hit_s7_d             (pr_hit_s7_d),
    .ms_slot_vec             (ms_slot_vec),
    .hu_failsafe             (hu_failsafe),
    .hu_as_req               (hu_as_req),
    .hu_as_we                (hu_as_we),
    .as_hu_ack               (as_hu_ack),
    .as_hu_corrected         (as_hu_corrected),
    .as_hu_uncorrectable     (as_hu_uncorrectable),
    .as_init_done            (as_init_done),
    .res_valid               (res_valid),
    .res_tag                 (res_tag),
    .res_profile             (res_profile),
    .res_hit                 (res_hit),
    .res_rule_id             (res_rule_id),
    .res_action              (res_action),
    .res_error               (res_error),
    .as_evt_row_error        (as_evt_row_error),
    .as_evt_code_error       (as_evt_code_error),
    .as_evt_act_corrected    (as_evt_act_corrected),
    .as_evt_act_uncorrectable(as_evt_act_uncorrectable),
    .ram_en                  (ram_en),
    .ram_we                  (ram_we),
    .ram_addr                (ram_addr),
    .sweep_addr              (sweep_addr),
    .host_issue              (host_issue),
    .lookup_read             (lookup_read)
);
