// =============================================================================
// dnb_fv_table.sv : table invariants from any legal table
// =============================================================================

// FROM_RESET starts the proof from reset and the sweep instead
module dnb_fv_table #(
    parameter int STIM_W     = 96,
`ifdef FROM_RESET
    parameter bit FREE_START = 1'b0
`else
    parameter bit FREE_START = 1'b1
`endif
) (
    input logic              clk,
    input logic              rst_n,
    input logic [STIM_W-1:0] stim
);

  dnb_fv_env #(
      .STIM_W      (STIM_W),
      .FREE_START  (FREE_START),
      .SHADOW_MODEL(1'b1)
  ) u_env (
      .clk  (clk),
      .rst_n(rst_n),
      .stim (stim)
  );

  `include "dnb_params.vh"
  `include "dnb_entry_defs.vh"
  `include "dnb_cmd_defs.vh"

  // Proof size as in the environment
  localparam int ENTRIES = 8;
  localparam int ROW_VIEW_W = 2 * 48 + DNB_PRI_W + DNB_RID_W + 3 + DNB_STATE_W;
  localparam int SHADOW_W = 2 * 48 + DNB_PRI_W + DNB_RID_W + 1;

  wire ready = u_env.ms_init_done && u_env.bind_set_q;
  wire idle = ready && u_env.ue_hu_idle;

`ifdef FORMAL

  // Clock and inputs
  // The row clock gates make clk one of several clocks to the prover, so each
  // prover step is half a period. The stimulus changes only with the rising
  // edge, as a register would drive it.
  logic         prover_clock;
  logic [127:0] stim_held;

  dnb_fv_clock u_clock (.clock(prover_clock));

  dnb_fv_hold u_hold (
      .value({{(128 - STIM_W) {1'b0}}, stim}),
      .held (stim_held)
  );

  always @(*) assume (clk == prover_clock);

  always @(*) if (!clk) assume (stim == stim_held[STIM_W-1:0]);

  // Reset in the first cycle only
  logic first_q;

  initial first_q = 1'b1;

  always @(posedge clk) first_q <= 1'b0;

  always @(*) assume (rst_n == !first_q);

  // Start table
  // Rows, rule table words and shadow words keep the values that the prover
  // picked until the engine takes its first command, and those values must
  // meet every invariant.
  logic started_q;

  initial started_q = 1'b0;

  always @(posedge clk) begin
    if (u_env.cmd_take) started_q <= 1'b1;
  end

  always @(*) begin
    if (!started_q && u_env.bind_set_q) assume (u_env.table_ok);
  end

  // Lemmas
  // A check whose inputs did not change since the last cycle keeps its
  // result, the inputs of a pair of rows including the other halves of
  // IPv6 entries. In the order task the order also held in the last cycle, either
  // by the start assumption or because its check passed there, which a
  // shortest counterexample never contradicts. These are facts about the
  // harness and the array rather than the engine, and they spare the solver
  // from proving two copies of a check equal.
  localparam int RULES = 4;

  logic [       ROW_VIEW_W-1:0] row_last_q      [ENTRIES];
  logic [          ENTRIES-1:0] pair_last_q     [ENTRIES];
  logic [DNB_RT_DATA_W-1:0]     rt_last_q       [RULES];
  logic [         SHADOW_W-1:0] shadow_last_q   [ENTRIES];
  logic [            RULES-1:0] count_last_q;
  logic [          ENTRIES-1:0] partition_last_q;
  logic [          ENTRIES-1:0] shadow_ok_last_q;
  logic [          ENTRIES-1:0] error_last_q;
  logic [                  3:0] bind_last_q;
  logic                         last_valid_q;
  logic                         last_held_q;

  initial last_valid_q = 1'b0;

  always @(posedge clk) begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      row_last_q[entry]    <= u_env.row_view[entry];
      pair_last_q[entry]   <= u_env.pair_ok[entry];
      shadow_last_q[entry] <= u_env.shadow_word[entry];
    end
    for (int rule = 0; rule < RULES; rule++) rt_last_q[rule] <= u_env.rt_word_q[rule];
    count_last_q     <= u_env.count_ok;
    partition_last_q <= u_env.partition_ok;
    shadow_ok_last_q <= u_env.shadow_row_ok;
    error_last_q     <= u_env.ta_row_error;
    bind_last_q      <= u_env.bind_q;
    last_valid_q     <= 1'b1;
    last_held_q      <= u_env.bind_set_q && (!started_q || ready);
  end

  logic [ENTRIES-1:0] row_same;
  logic [  RULES-1:0] rt_same;
  logic               bind_same;

  always @(*) begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      row_same[entry] = row_last_q[entry] == u_env.row_view[entry];
    end
    for (int rule = 0; rule < RULES; rule++) rt_same[rule] = rt_last_q[rule] == u_env.rt_word_q[rule];
    bind_same = bind_last_q == u_env.bind_q;
  end

  always @(*) begin
    if (last_valid_q) begin
      for (int upper = 0; upper < ENTRIES; upper++) begin
`ifndef COUNT_ONLY
        if (last_held_q) assume (&pair_last_q[upper]);
`endif
        for (int lower = upper + 1; lower < ENTRIES; lower++) begin
          if (bind_same && row_same[upper] && row_same[lower]
              && row_same[(upper+ENTRIES/2)%ENTRIES] && row_same[(lower+ENTRIES/2)%ENTRIES]) begin
            assume (u_env.pair_ok[upper][lower] == pair_last_q[upper][lower]);
          end
        end
      end
      for (int rule = 0; rule < RULES; rule++) begin
        if (bind_same && &row_same && rt_same[rule]) assume (u_env.count_ok[rule] == count_last_q[rule]);
      end
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (bind_same && row_same[entry] && row_same[(entry+ENTRIES/2)%ENTRIES] && &rt_same) begin
          assume (u_env.partition_ok[entry] == partition_last_q[entry]);
        end
        if (row_same[entry] && shadow_last_q[entry] == u_env.shadow_word[entry]) begin
          assume (u_env.shadow_row_ok[entry] == shadow_ok_last_q[entry]);
        end
        if (row_same[entry]) assume (u_env.ta_row_error[entry] == error_last_q[entry]);
      end
    end
  end

  // The start table meets every invariant by assumption, so the checks begin
  // with the first command. ORDER_ONLY and COUNT_ONLY split the checks
  // between two proof tasks, and SLOT_ONLY keeps the slot rule alone. The
  // checks are combinational, because a clocked check is seen a cycle late,
  // where the order lemma already assumes its result.
  always @(*) begin
`ifndef COUNT_ONLY
    if (rst_n && ready && started_q) begin
      f_order : assert (u_env.order_ok);
    end
`endif
`ifndef ORDER_ONLY
    if (rst_n && ready && started_q) begin
      f_slot : assert (u_env.slot_ok);
    end
`ifndef SLOT_ONLY
    if (rst_n && idle && started_q) begin
      f_count : assert (&u_env.count_ok);
      f_partition : assert (&u_env.partition_ok);
      f_shadow : assert (u_env.shadow_ok);
      f_health : assert (u_env.health_ok);
    end
`endif
`endif
  end

`else

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) ready |-> u_env.order_ok);

  a_slot :
  assert property (@(posedge clk) disable iff (!rst_n) ready |-> u_env.slot_ok);

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> &u_env.count_ok);

  a_partition :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> &u_env.partition_ok);

  a_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> u_env.shadow_ok);

  a_health :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> u_env.health_ok);

`endif

endmodule
