// =============================================================================
// dnb_hu_chk.sv : APB completer, window and direct request checks
// =============================================================================

module dnb_hu_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        apb_psel,
    input logic        apb_penable,
    input logic        apb_pwrite,
    input logic        apb_pready,
    input logic        apb_pslverr,
    input logic        irq,
    input logic        ms_init_done,
    input logic        hu_ms_req,
    input logic [ 3:0] hu_ms_op,
    input logic [ 9:0] hu_ms_row,
    input logic [ 2:0] hu_ms_state,
    input logic        ms_hu_gnt,
    input logic        hu_ss_req,
    input logic        hu_ss_we,
    input logic [ 9:0] hu_ss_addr,
    input logic        ss_hu_ack,
    input logic        hu_as_req,
    input logic        hu_as_we,
    input logic [10:0] hu_as_addr,
    input logic        as_hu_ack,
    input logic        hu_re_req,
    input logic        hu_re_we,
    input logic [ 5:0] hu_re_slot,
    input logic        re_hu_ack,
    input logic        hu_re_flip_req,
    input logic        re_hu_flip_done,
    input logic        re_hu_flip_ok,
    input logic        status_paused,
    input logic        hu_rb_ring_valid,
    input logic        hu_rb_cnt_valid,
    input logic        hu_rb_errq_valid,
    input logic [ 9:0] int_status,
    input logic [ 9:0] int_enable,
    input logic [ 9:0] int_event
);

  logic past_valid;
  logic any_request;

  assign any_request = hu_ms_req || hu_ss_req || hu_as_req || hu_re_req || hu_re_flip_req;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) past_valid <= 1'b0;
    else past_valid <= 1'b1;
  end

  // APB response
  a_ready_in_access :
  assert property (@(posedge clk) apb_pready |-> apb_psel && apb_penable)
  else $error("PREADY outside the access phase");

  a_error_with_ready :
  assert property (@(posedge clk) apb_pslverr |-> apb_pready)
  else $error("PSLVERR without PREADY");

  // From a random start state the simulator applies an asynchronous reset only
  // on an edge of it, so the check starts once a clock edge has passed.
  logic clocked = 1'b0;
  always @(posedge clk) clocked <= 1'b1;

  a_reset_quiet :
  assert property (@(posedge clk) (clocked && !rst_n) |-> !apb_pready && !irq)
  else $error("PREADY or irq high in reset");

  // Register windows
  a_window_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      (hu_rb_ring_valid || hu_rb_cnt_valid || hu_rb_errq_valid) |-> apb_psel && apb_penable)
  else $error("window access outside the APB access phase");

  a_window_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {hu_rb_ring_valid, hu_rb_cnt_valid, hu_rb_errq_valid}
  ))
  else $error("two register windows selected at once");

  // Requests held until acknowledged
  a_ms_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      hu_ms_req && !ms_hu_gnt |=> hu_ms_req && $stable(
      hu_ms_op
  ) && $stable(
      hu_ms_row
  ) && $stable(
      hu_ms_state
  ))
  else $error("scheduler request dropped or changed before grant");

  a_ss_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      hu_ss_req && !ss_hu_ack |=> hu_ss_req && $stable(
      hu_ss_we
  ) && $stable(
      hu_ss_addr
  ))
  else $error("shadow request dropped or changed before ack");

  a_as_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      hu_as_req && !as_hu_ack |=> hu_as_req && $stable(
      hu_as_we
  ) && $stable(
      hu_as_addr
  ))
  else $error("action request dropped or changed before ack");

  a_re_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      hu_re_req && !re_hu_ack |=> hu_re_req && $stable(
      hu_re_we
  ) && $stable(
      hu_re_slot
  ))
  else $error("code table request dropped or changed before ack");

  a_flip_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      hu_re_flip_req && !re_hu_flip_done |=> hu_re_flip_req)
  else $error("flip request dropped before done");

  a_request_drop :
  assert property (@(posedge clk) disable iff (!rst_n) hu_ms_req && ms_hu_gnt |=> !hu_ms_req)
  else $error("scheduler request held after its grant");

  // Commands only after the sweep and while paused
  a_no_command_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) !ms_init_done |-> !any_request)
  else $error("direct request before the sweep ended");

  a_command_paused :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && any_request && !$past(
      any_request
  ) |-> $past(
      status_paused
  ))
  else $error("direct request started while not paused");

  a_one_command :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {hu_ms_req || hu_ss_req, hu_as_req, hu_re_req, hu_re_flip_req}
  ))
  else $error("requests of two commands at once");

  // Interrupts
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(int_status & int_enable))
  else $error("irq disagrees with INT_STATUS and INT_ENABLE");

  a_event_wins :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid |-> (int_status & $past(
      int_event
  )) == $past(
      int_event
  ))
  else $error("interrupt event lost");

  // Coverage
  c_wait_sweep :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_psel && apb_penable && apb_pwrite && !apb_pready && !ms_init_done);
  c_refused :
  cover property (@(posedge clk) disable iff (!rst_n) apb_pready && apb_pslverr && apb_pwrite);
  c_entry_write :
  cover property (@(posedge clk) disable iff (!rst_n) ms_hu_gnt && hu_ms_op == 4'd1);
  c_row_read :
  cover property (@(posedge clk) disable iff (!rst_n) ms_hu_gnt && hu_ms_op == 4'd2);
  c_shadow_read :
  cover property (@(posedge clk) disable iff (!rst_n) ss_hu_ack && !hu_ss_we);
  c_action :
  cover property (@(posedge clk) disable iff (!rst_n) as_hu_ack);
  c_code :
  cover property (@(posedge clk) disable iff (!rst_n) re_hu_ack);
  c_flip_fail :
  cover property (@(posedge clk) disable iff (!rst_n) re_hu_flip_done && !re_hu_flip_ok);
  c_irq :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(irq));
  c_ring_window :
  cover property (@(posedge clk) disable iff (!rst_n) hu_rb_ring_valid && apb_pready);

endmodule

bind dnb_hu_regs dnb_hu_chk u_hu_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .apb_psel        (apb_psel),
    .apb_penable     (apb_penable),
    .apb_pwrite      (apb_pwrite),
    .apb_pready      (apb_pready),
    .apb_pslverr     (apb_pslverr),
    .irq             (irq),
    .ms_init_done    (ms_init_done),
    .hu_ms_req       (hu_ms_req),
    .hu_ms_op        (hu_ms_op),
    .hu_ms_row       (hu_ms_row),
    .hu_ms_state     (hu_ms_state),
    .ms_hu_gnt       (ms_hu_gnt),
    .hu_ss_req       (hu_ss_req),
    .hu_ss_we        (hu_ss_we),
    .hu_ss_addr      (hu_ss_addr),
    .ss_hu_ack       (ss_hu_ack),
    .hu_as_req       (hu_as_req),
    .hu_as_we        (hu_as_we),
    .hu_as_addr      (hu_as_addr),
    .as_hu_ack       (as_hu_ack),
    .hu_re_req       (hu_re_req),
    .hu_re_we        (hu_re_we),
    .hu_re_slot      (hu_re_slot),
    .re_hu_ack       (re_hu_ack),
    .hu_re_flip_req  (hu_re_flip_req),
    .re_hu_flip_done (re_hu_flip_done),
    .re_hu_flip_ok   (re_hu_flip_ok),
    .status_paused   (status_paused),
    .hu_rb_ring_valid(hu_rb_ring_valid),
    .hu_rb_cnt_valid (hu_rb_cnt_valid),
    .hu_rb_errq_valid(hu_rb_errq_valid),
    .int_status      (int_status),
    .int_enable      (int_enable),
    .int_event       (int_event)
);
