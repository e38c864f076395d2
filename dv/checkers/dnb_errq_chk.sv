// =============================================================================
// dnb_errq_chk.sv : error queue window, drain and overflow checks
// =============================================================================

module dnb_errq_chk #(
    parameter PORTS     = 6,
    parameter DEPTH     = 32,
    parameter QUEUE_AW  = 5,
    parameter DROPPED_W = 16
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 hu_rb_errq_valid,
    input logic                 sc_hu_rb_ready,
    input logic [         31:0] sc_hu_rb_rdata,
    input logic                 sc_hu_rb_err,
    input logic [    PORTS-1:0] event_valid,
    input logic [    PORTS-1:0] repeat_event,
    input logic [    PORTS-1:0] accept,
    input logic [    PORTS-1:0] drop,
    input logic [    PORTS-1:0] drain,
    input logic [    PORTS-1:0] hold_valid,
    input logic                 queue_full,
    input logic                 queue_empty,
    input logic [   QUEUE_AW:0] queue_count,
    input logic                 pop,
    input logic                 clear_overflow,
    input logic                 errq_overflow,
    input logic [DROPPED_W-1:0] errq_dropped,
    input logic                 sc_evt_overflow,
    input logic                 epoch_end
);

  // ===========================================================================
  // Window response
  // ===========================================================================

  a_ready_in_first_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) sc_hu_rb_ready == hu_rb_errq_valid)
  else $error("window ready differs from the access");

  a_quiet_outside_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      !hu_rb_errq_valid |-> sc_hu_rb_rdata == '0 && !sc_hu_rb_err)
  else $error("window response outside an access");

  // ===========================================================================
  // Every event is logged, filtered or dropped, exactly one of them
  // ===========================================================================

  a_event_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
      (accept | drop | (event_valid & repeat_event)) == event_valid)
  else $error("event with no outcome");

  a_outcome_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
      (accept & drop) == '0 && (accept & repeat_event) == '0 && (drop & repeat_event) == '0)
  else $error("event with two outcomes");

  a_drop_only_when_held :
  assert property (@(posedge clk) disable iff (!rst_n) (drop & ~hold_valid) == '0)
  else $error("event dropped while its holding register was free");

  // ===========================================================================
  // Drain
  // ===========================================================================

  a_one_drain :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(drain))
  else $error("more than one record pushed in a cycle");

  a_drain_held_only :
  assert property (@(posedge clk) disable iff (!rst_n) (drain & ~hold_valid) == '0)
  else $error("drain of an empty holding register");

  a_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_valid != '0 && !queue_full |-> drain != '0)
  else $error("queue has room and a record waits, but nothing is pushed");

  a_no_drain_full :
  assert property (@(posedge clk) disable iff (!rst_n) queue_full |-> drain == '0)
  else $error("push into a full queue");

  a_pop_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !queue_empty)
  else $error("pop of an empty queue");

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= DEPTH)
  else $error("queue count above depth");

  // Every held record is pushed within PORTS cycles of free queue space
  for (genvar port = 0; port < PORTS; port++) begin : g_fair
    a_fair :
    assert property (@(posedge clk) disable iff (!rst_n)
        (hold_valid[port] && !drain[port] && !queue_full) [* PORTS] |-> 1'b0)
    else $error("port %0d waited more than a round", port);
  end

  // ===========================================================================
  // Overflow
  // ===========================================================================

  a_overflow_set :
  assert property (@(posedge clk) disable iff (!rst_n) |drop |=> errq_overflow && sc_evt_overflow)
  else $error("drop did not set OVERFLOW");

  a_overflow_sticky :
  assert property (@(posedge clk) disable iff (!rst_n)
      errq_overflow && !clear_overflow |=> errq_overflow)
  else $error("OVERFLOW cleared without CLEAR_OVERFLOW");

  a_evt_only_on_drop :
  assert property (@(posedge clk) disable iff (!rst_n) sc_evt_overflow |-> $past(|drop))
  else $error("overflow pulse without a drop");

  a_dropped_grows :
  assert property (@(posedge clk) disable iff (!rst_n)
      !clear_overflow |=> errq_dropped >= $past(errq_dropped))
  else $error("DROPPED fell without a clear");

  a_dropped_saturates :
  assert property (@(posedge clk) disable iff (!rst_n)
      errq_dropped == '1 && !clear_overflow |=> errq_dropped == '1)
  else $error("DROPPED wrapped");

  // ===========================================================================
  // Coverage
  // ===========================================================================

  c_drop : cover property (@(posedge clk) disable iff (!rst_n) |drop);
  c_repeat : cover property (@(posedge clk) disable iff (!rst_n) |(event_valid & repeat_event));
  c_all_ports : cover property (@(posedge clk) disable iff (!rst_n) &event_valid);
  c_push_and_pop : cover property (@(posedge clk) disable iff (!rst_n) pop && drain != '0);
  c_clear_meets_drop : cover property (@(posedge clk) disable iff (!rst_n) clear_overflow && |drop);
  c_epoch_accept : cover property (@(posedge clk) disable iff (!rst_n) epoch_end && |accept);
  c_saturated : cover property (@(posedge clk) disable iff (!rst_n) errq_dropped == '1);

endmodule

bind dnb_sc_errq dnb_errq_chk #(
    .PORTS    (PORTS),
    .DEPTH    (DEPTH),
    .QUEUE_AW (QUEUE_AW),
    .DROPPED_W(DROPPED_W)
) u_errq_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .hu_rb_errq_valid(hu_rb_errq_valid),
    .sc_hu_rb_ready  (sc_hu_rb_ready),
    .sc_hu_rb_rdata  (sc_hu_rb_rdata),
    .sc_hu_rb_err    (sc_hu_rb_err),
    .event_valid     (event_valid),
    .repeat_event    (repeat_event),
    .accept          (accept),
    .drop            (drop),
    .drain           (drain),
    .hold_valid      (hold_valid),
    .queue_full      (queue_full),
    .queue_empty     (queue_empty),
    .queue_count     (queue_count),
    .pop             (pop),
    .clear_overflow  (clear_overflow),
    .errq_overflow   (errq_overflow),
    .errq_dropped    (errq_dropped),
    .sc_evt_overflow (sc_evt_overflow),
    .epoch_end       (epoch_end)
);
