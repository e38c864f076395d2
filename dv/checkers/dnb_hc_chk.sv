// =============================================================================
// dnb_hc_chk.sv : hit counter pipeline, clear and window checks
// =============================================================================

module dnb_hc_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        ms_init_done,
    input logic        hu_rb_cnt_valid,
    input logic        hu_rb_write,
    input logic [11:0] hu_rb_addr,
    input logic [31:0] hu_rb_wdata,
    input logic [ 3:0] hu_rb_strb,
    input logic        hc_hu_rb_ready,
    input logic [31:0] hc_hu_rb_rdata,
    input logic        hc_hu_rb_err,
    input logic        ue_hc_clear_req,
    input logic [ 9:0] ue_hc_clear_id,
    input logic        hc_ue_clear_ack,
    input logic        hc_init_done,
    input logic        hc_err_valid,
    input logic        hc_err_uncorrectable,
    input logic [ 9:0] hc_err_addr,
    input logic [ 9:0] sweep_addr,
    input logic        count_p0,
    input logic        grant_host,
    input logic        grant_engine,
    input logic        grant_scrub,
    input logic        scrub_pending,
    input logic        ram_we,
    input logic [ 9:0] ram_wr_addr,
    input logic [95:0] ram_wr_data,
    input logic        valid_p2,
    input logic [ 1:0] op_p2,
    input logic [ 9:0] addr_p2,
    input logic [15:0] len_p2,
    input logic        zero_p2,
    input logic        double_p2,
    input logic [87:0] base_data_p2,
    input logic        we_p3,
    input logic [87:0] data_p3
);

  `include "dnb_params.vh"
  `include "dnb_cmd_defs.vh"
  `include "dnb_regs.vh"

  localparam logic [1:0] OP_COUNT = 2'd0;
  localparam int CMD_LIMIT = 32;
  localparam int CLEAR_LIMIT = 32;

  int   sweep_cycles;
  logic valid_before;
  wire  cmd_write = hu_rb_cnt_valid && hu_rb_write && hu_rb_addr[11:2] == DNB_REG_CNT_CMD[11:2];
  wire  first_cycle = hu_rb_cnt_valid && !valid_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_cycles <= 0;
      valid_before <= 1'b0;
    end else begin
      if (!hc_init_done) sweep_cycles <= sweep_cycles + 1;
      valid_before <= hu_rb_cnt_valid && !hc_hu_rb_ready;
    end
  end

  // ===========================================================================
  // Sweep and SRAM write port
  // ===========================================================================
  a_sweep_owns_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      !hc_init_done |-> ram_we && ram_wr_addr == sweep_addr && ram_wr_data == '0 && !we_p3 &&
                        !count_p0 && !grant_host && !grant_engine && !grant_scrub)
  else $error("counter SRAM used for something other than the sweep during the sweep");

  a_sweep_length :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(hc_init_done) |-> sweep_cycles == DNB_ENTRIES)
  else $error("counter sweep took %0d cycles", sweep_cycles);

  a_init_done_holds :
  assert property (@(posedge clk) disable iff (!rst_n) hc_init_done |=> hc_init_done)
  else $error("counter init done dropped");

  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0({count_p0, grant_host, grant_engine, grant_scrub}))
  else $error("two counter accesses started in one cycle");

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) we_p3 |-> hc_init_done && ram_we)
  else $error("pipeline write lost or sharing the port with the sweep");

  // ===========================================================================
  // Read-modify-write ordering
  // ===========================================================================
  // An access in P2 read the SRAM at the end of its P0, two edges ago. Any
  // write presented since (in this cycle or the two before) is not in that
  // read, so the value it works on must be the newest of those writes.
  a_newest_write_now :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_p2 && ram_we && ram_wr_addr == addr_p2 |-> base_data_p2 == ram_wr_data[87:0])
  else $error("access to %0d missed the write in P3", addr_p2);

  a_newest_write_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_p2 && !(ram_we && ram_wr_addr == addr_p2) && $past(ram_we) &&
      $past(ram_wr_addr) == addr_p2 |-> base_data_p2 == $past(ram_wr_data[87:0]))
  else $error("access to %0d missed the write one cycle earlier", addr_p2);

  a_newest_write_two :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_p2 && !(ram_we && ram_wr_addr == addr_p2) &&
      !($past(ram_we) && $past(ram_wr_addr) == addr_p2) && $past(ram_we, 2) &&
      $past(ram_wr_addr, 2) == addr_p2 |-> base_data_p2 == $past(ram_wr_data[87:0], 2))
  else $error("access to %0d missed the write two cycles earlier", addr_p2);

  a_update_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_p2 && op_p2 == OP_COUNT && !double_p2 |=> we_p3 &&
      data_p3[39:0] == $past(base_data_p2[39:0] + 40'd1) &&
      data_p3[87:40] == $past(base_data_p2[87:40] + {32'd0, len_p2}))
  else $error("counted result not added once");

  a_update_other :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_p2 && op_p2 != OP_COUNT && !zero_p2 && !double_p2 |=>
          we_p3 && data_p3 == $past(base_data_p2))
  else $error("access without an increment changed the count");

  a_update_zero :
  assert property (@(posedge clk) disable iff (!rst_n) valid_p2 && zero_p2 |=> we_p3 && data_p3 == '0)
  else $error("clear did not write zero");

  a_keep_uncorrectable :
  assert property (@(posedge clk) disable iff (!rst_n) valid_p2 && double_p2 && !zero_p2 |=> !we_p3)
  else $error("uncorrectable word written without a clear");

  a_error_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      hc_err_valid |-> $past(valid_p2) && hc_err_addr == $past(addr_p2) &&
                       hc_err_uncorrectable == $past(double_p2))
  else $error("counter error event without its access");

  // ===========================================================================
  // Engine clear handshake
  // ===========================================================================
  a_clear_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ue_hc_clear_req && !hc_ue_clear_ack |=> ue_hc_clear_req && $stable(ue_hc_clear_id))
  else $error("clear request dropped or changed before its ack");

  a_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) hc_ue_clear_ack |=> !hc_ue_clear_ack)
  else $error("clear ack longer than one cycle");

  a_ack_with_request :
  assert property (@(posedge clk) disable iff (!rst_n) hc_ue_clear_ack |-> ue_hc_clear_req)
  else $error("clear ack without a request");

  a_ack_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      hc_ue_clear_ack |-> $past(ram_we && ram_wr_data == '0) && $past(ram_wr_addr) == ue_hc_clear_id)
  else $error("clear acknowledged before its zero word was written");

  a_ack_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      hc_init_done && ue_hc_clear_req && !hc_ue_clear_ack |-> ##[1:CLEAR_LIMIT] hc_ue_clear_ack)
  else $error("clear not acknowledged within %0d cycles", CLEAR_LIMIT);

  // ===========================================================================
  // Register window
  // ===========================================================================
  a_access_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      hu_rb_cnt_valid && !hc_hu_rb_ready |=> hu_rb_cnt_valid && $stable(hu_rb_write) &&
          $stable(hu_rb_addr) && $stable(hu_rb_wdata) && $stable(hu_rb_strb))
  else $error("window access changed before its ready");

  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) hc_hu_rb_ready |-> hu_rb_cnt_valid)
  else $error("counter window ready outside an access");

  a_err_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) hc_hu_rb_err |-> hc_hu_rb_ready)
  else $error("counter window error without ready");

  a_rdata_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(hu_rb_cnt_valid && !hu_rb_write && hc_hu_rb_ready) |-> hc_hu_rb_rdata == '0)
  else $error("counter window read data outside a completed read");

  a_read_first_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      hu_rb_cnt_valid && !hu_rb_write |-> hc_hu_rb_ready)
  else $error("counter window read not answered in its first cycle");

  a_plain_write_first_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      hu_rb_cnt_valid && hu_rb_write && !cmd_write |-> hc_hu_rb_ready && hc_hu_rb_err)
  else $error("write of a read-only or unmapped counter offset not refused at once");

  a_cmd_not_first :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_write && first_cycle |-> !hc_hu_rb_ready)
  else $error("CNT_CMD answered in its first access cycle");

  a_cmd_held_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_write && !ms_init_done |-> !hc_hu_rb_ready)
  else $error("CNT_CMD answered before the sweep ended");

  a_cmd_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_write && (first_cycle || $rose(ms_init_done)) && ms_init_done |->
          ##[0:CMD_LIMIT-1] hc_hu_rb_ready)
  else $error("CNT_CMD not answered within %0d cycles", CMD_LIMIT);

  // ===========================================================================
  // Scrub share
  // ===========================================================================
  // Results leave a free cycle in every frame, and the free cycles go round
  // the host, the engine and the scrub, so a pending scrub is granted within
  // three free cycles.
  localparam logic [1:0] OP_SCRUB = 2'd1;
  int count_run;
  int scrub_waited;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_run    <= 0;
      scrub_waited <= 0;
    end else begin
      count_run    <= count_p0 ? count_run + 1 : 0;
      scrub_waited <= (scrub_pending && !grant_scrub) ? scrub_waited + 1 : 0;
    end
  end

  a_free_cycle_each_frame :
  assert property (@(posedge clk) disable iff (!rst_n) count_run < DNB_FRAME)
  else $error("results in %0d cycles in a row leave no free cycle", count_run + 1);

  a_scrub_share :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_waited < 4 * DNB_FRAME)
  else $error("counter scrub pending for %0d cycles", scrub_waited);

  // A scrub that takes its word from a write ahead of it, at each distance
  c_scrub_forward_now :
  cover property (@(posedge clk) disable iff (!rst_n)
      valid_p2 && op_p2 == OP_SCRUB && ram_we && ram_wr_addr == addr_p2);
  c_scrub_forward_one :
  cover property (@(posedge clk) disable iff (!rst_n)
      valid_p2 && op_p2 == OP_SCRUB && $past(ram_we) && $past(ram_wr_addr) == addr_p2);
  c_scrub_forward_two :
  cover property (@(posedge clk) disable iff (!rst_n)
      valid_p2 && op_p2 == OP_SCRUB && $past(ram_we, 2) && $past(ram_wr_addr, 2) == addr_p2);
  c_scrub_before_count :
  cover property (@(posedge clk) disable iff (!rst_n)
      valid_p2 && op_p2 == OP_SCRUB ##1 valid_p2 && op_p2 == OP_COUNT && addr_p2 == $past(addr_p2));

  // ===========================================================================
  // Coverage
  // ===========================================================================
  c_forward_now :
  cover property (@(posedge clk) disable iff (!rst_n) valid_p2 && ram_we && ram_wr_addr == addr_p2);
  c_forward_one :
  cover property (@(posedge clk) disable iff (!rst_n)
      valid_p2 && $past(ram_we) && $past(ram_wr_addr) == addr_p2);
  c_forward_two :
  cover property (@(posedge clk) disable iff (!rst_n)
      valid_p2 && $past(ram_we, 2) && $past(ram_wr_addr, 2) == addr_p2);
  c_host_read :
  cover property (@(posedge clk) disable iff (!rst_n) grant_host);
  c_engine_clear :
  cover property (@(posedge clk) disable iff (!rst_n) hc_ue_clear_ack);
  c_scrub :
  cover property (@(posedge clk) disable iff (!rst_n) grant_scrub);
  c_corrected :
  cover property (@(posedge clk) disable iff (!rst_n) hc_err_valid && !hc_err_uncorrectable);
  c_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n) hc_err_valid && hc_err_uncorrectable);
  c_cmd_in_sweep :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_write && $rose(ms_init_done));
  c_cmd_refused :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_write && hc_hu_rb_ready && hc_hu_rb_err);

endmodule

bind dnb_hc_counters dnb_hc_chk u_hc_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ms_init_done        (ms_init_done),
    .hu_rb_cnt_valid     (hu_rb_cnt_valid),
    .hu_rb_write         (hu_rb_write),
    .hu_rb_addr          (hu_rb_addr),
    .hu_rb_wdata         (hu_rb_wdata),
    .hu_rb_strb          (hu_rb_strb),
    .hc_hu_rb_ready      (hc_hu_rb_ready),
    .hc_hu_rb_rdata      (hc_hu_rb_rdata),
    .hc_hu_rb_err        (hc_hu_rb_err),
    .ue_hc_clear_req     (ue_hc_clear_req),
    .ue_hc_clear_id      (ue_hc_clear_id),
    .hc_ue_clear_ack     (hc_ue_clear_ack),
    .hc_init_done        (hc_init_done),
    .hc_err_valid        (hc_err_valid),
    .hc_err_uncorrectable(hc_err_uncorrectable),
    .hc_err_addr         (hc_err_addr),
    .sweep_addr          (sweep_addr),
    .count_p0            (count_p0),
    .grant_host          (grant_host),
    .grant_engine        (grant_engine),
    .grant_scrub         (grant_scrub),
    .scrub_pending       (scrub_pending),
    .ram_we              (ram_we),
    .ram_wr_addr         (ram_wr_addr),
    .ram_wr_data         (ram_wr_data),
    .valid_p2            (valid_p2),
    .op_p2               (op_p2),
    .addr_p2             (addr_p2),
    .len_p2              (len_p2),
    .zero_p2             (zero_p2),
    .double_p2           (double_p2),
    .base_data_p2        (base_data_p2),
    .we_p3               (we_p3),
    .data_p3             (data_p3)
);
