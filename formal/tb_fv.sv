// =============================================================================
// tb_fv.sv : random commands through the proof harnesses
// =============================================================================

module tb_fv;

  `include "dnb_cmd_defs.vh"

  localparam int STIM_W = 96;

  logic              clk = 1'b0;
  logic              rst_n = 1'b0;
  logic [STIM_W-1:0] stim = '0;
  logic [      63:0] place_stim = '0;
  logic [      47:0] decide_stim = '0;
  logic [      63:0] exec_stim = '0;

  int                cycles = 20000;

  always #5 clk = ~clk;

  // ===========================================================================
  // Harnesses, one stimulus
  // ===========================================================================
  // The table harness starts from reset here, and from a free table only in
  // the proofs.
  dnb_fv_table #(
      .STIM_W    (STIM_W),
      .FREE_START(1'b0)
  ) u_table (
      .clk  (clk),
      .rst_n(rst_n),
      .stim (stim)
  );

  dnb_fv_place_table #(
      .STIM_W    (64),
      .FREE_START(1'b0)
  ) u_place (
      .clk  (clk),
      .rst_n(rst_n),
      .stim (place_stim)
  );

  dnb_fv_decide #(
      .STIM_W    (48),
      .FREE_START(1'b0)
  ) u_decide (
      .clk        (clk),
      .rst_n      (rst_n),
      .stim       (decide_stim),
      .start_table('0)
  );

  dnb_fv_exec #(
      .STIM_W(64)
  ) u_exec (
      .clk  (clk),
      .rst_n(rst_n),
      .stim (exec_stim)
  );

  dnb_fv_free #(
      .STIM_W(STIM_W)
  ) u_free (
      .clk  (clk),
      .rst_n(rst_n),
      .stim (stim)
  );

  dnb_fv_grant #(
      .STIM_W(STIM_W)
  ) u_grant (
      .clk  (clk),
      .rst_n(rst_n),
      .stim (stim)
  );

  dnb_fv_progress #(
      .STIM_W(STIM_W)
  ) u_progress (
      .clk  (clk),
      .rst_n(rst_n),
      .stim (stim)
  );

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  // Narrow ranges near a few centres make overlaps and moves common.
  function automatic logic [20:0] port_pick();
    logic [7:0] low;
    logic [7:0] high;
    logic [1:0] mode;
    int         roll;
    roll = $urandom_range(99);
    mode = (roll < 55) ? DNB_PM_RANGE : (roll < 90) ? DNB_PM_ANY : (roll < 96) ? DNB_PM_CODED : DNB_PM_BAD;
    low  = 8'($urandom_range(3) * 64 + $urandom_range(40));
    high = 8'(int'(low) + $urandom_range(20) > 255 ? 255 : int'(low) + $urandom_range(20));
    if ($urandom_range(19) == 0) high = low - 8'd1;
    return {2'($urandom_range(1, 2)), 1'($urandom_range(1)), mode, high, low};
  endfunction

  function automatic logic [STIM_W-1:0] next_stim(input logic [3:0] binding);
    logic [STIM_W-1:0] pick;
    int                roll;
    pick        = '0;
    pick[0]     = $urandom_range(99) < 30;
    roll        = $urandom_range(99);
    pick[2:1]   = (roll < 50) ? 2'd0 : (roll < 75) ? 2'd1 : (roll < 97) ? 2'd2 : 2'd3;
    roll        = $urandom_range(99);
    pick[4:3]   = (roll < 45) ? 2'd0 : (roll < 70) ? 2'd1 : (roll < 97) ? 2'd2 : 2'd3;
    pick[6:5]   = 2'($urandom_range(3));
    pick[8:7]   = 2'($urandom_range(3));
    pick[29:9]  = port_pick();
    pick[50:30] = port_pick();
    pick[56:51] = 6'($urandom_range(63)) & 6'($urandom_range(63));
    pick[62:57] = ~pick[56:51] & 6'($urandom_range(63));
    if (pick[4:3] != 2'd1 && $urandom_range(9) != 0) begin
      pick[56:54] = 3'd0;
      pick[62:60] = 3'd0;
    end
    pick[70:63] = pick[16:9];
    pick[78:71] = pick[24:17];
    pick[79]    = $urandom_range(9) != 0;
    pick[80]    = $urandom_range(19) == 0;
    pick[81]    = $urandom_range(9) != 0;
    pick[82]    = $urandom_range(3) == 0;
    pick[83]    = $urandom_range(9) < 7;
    pick[87:84] = binding;
    pick[95:88] = 8'($urandom);
    return pick;
  endfunction

  // Placement harness: ternary entries of 8 bits a half with about five
  // don't-care bits, so that most pairs overlap and moves are common
  // With +PLACE_FAST every request is granted at once and the driver never
  // waits, which gives the shortest commands.
  bit place_fast;

  function automatic logic [63:0] next_place_stim(input logic [3:0] binding);
    logic [63:0] pick;
    logic [15:0] mask;
    int          roll;
    pick       = '0;
    pick[0]    = $urandom_range(99) < 40;
    roll       = $urandom_range(99);
    pick[2:1]  = (roll < 50) ? 2'd0 : (roll < 75) ? 2'd1 : 2'd2;
    pick[4:3]  = 2'($urandom_range(3));
    pick[6:5]  = 2'($urandom_range(2));
    pick[8:7]  = 2'($urandom_range(3));
    pick[10:9] = ($urandom_range(3) == 0) ? 2'($urandom_range(3)) : 2'($urandom_range(1));
    for (int bit_index = 0; bit_index < 16; bit_index++) mask[bit_index] = $urandom_range(99) < 65;
    pick[26:11] = 16'($urandom) & ~mask;
    pick[42:27] = mask;
    pick[43]    = place_fast || $urandom_range(1);
    pick[44]    = place_fast || $urandom_range(9) < 7;
    pick[48:45] = binding;
    pick[49]    = place_fast || $urandom_range(9) < 8;
    pick[63:50] = 14'($urandom);
    return pick;
  endfunction

  // Decision harness: commands of any rule with placements, broadcasts and
  // ends in random order, entries with about two thirds don't-care bits
  function automatic logic [47:0] next_decide_stim(input logic [3:0] binding);
    logic [47:0] pick;
    int          roll;
    pick       = 48'({$urandom, $urandom});
    pick[0]    = $urandom_range(99) < 30;
    pick[4:3]  = 2'($urandom_range(2));
    pick[8]    = $urandom_range(9) < 7;
    roll       = $urandom_range(99);
    pick[10:9] = (roll < 60) ? 2'd0 : (roll < 85) ? 2'd1 : 2'd2;
    for (int bit_index = 19; bit_index < 25; bit_index++) pick[bit_index] = $urandom_range(99) < 65;
    pick[25]    = $urandom_range(1);
    pick[26]    = $urandom_range(9) < 8;
    pick[30:27] = binding;
    return pick;
  endfunction

  // Execution harness: requests of every kind, rows and sources at random
  function automatic logic [63:0] next_exec_stim(input logic [3:0] binding);
    logic [63:0] pick;
    int          roll;
    pick        = {$urandom, $urandom};
    pick[3:0]   = binding;
    pick[4]     = $urandom_range(99) < 30;
    roll        = $urandom_range(99);
    pick[6:5]   = (roll < 50) ? 2'd0 : (roll < 75) ? 2'd1 : 2'd2;
    pick[10:9]  = 2'($urandom_range(2));
    pick[15]    = $urandom_range(9) < 7;
    roll        = $urandom_range(99);
    pick[17:16] = (roll < 25) ? 2'd0 : (roll < 60) ? 2'd1 : (roll < 97) ? 2'd2 : 2'd3;
    return pick;
  endfunction

  // ===========================================================================
  // Completion counts
  // ===========================================================================
  int done[16];
  int inserts_ok;
  int deletes_ok;
  int modifies_ok;
  int moves;
  int longest;
  int shortest_moved = 0;
  int commands;

  logic [3:0] cmd_opcode_q;

  always @(posedge clk) begin
    if (rst_n && u_table.u_env.cmd_take) cmd_opcode_q <= u_table.u_env.cmd_record[3:0];
    if (rst_n && u_table.u_env.cmd_busy_q && int'(u_table.u_env.cmd_age_q) > longest) begin
      longest = int'(u_table.u_env.cmd_age_q);
    end
    if (rst_n && u_table.u_env.ue_hu_cpl_valid && u_table.u_env.pick_cpl_ready) begin
      commands++;
      done[u_table.u_env.ue_hu_cpl_status]++;
      moves += int'(u_table.u_env.ue_hu_cpl_moves);
      if (u_table.u_env.ue_hu_cpl_moves != 0
          && (shortest_moved == 0 || int'(u_table.u_env.cmd_age_q) < shortest_moved)) begin
        shortest_moved = int'(u_table.u_env.cmd_age_q);
      end
      if (u_table.u_env.ue_hu_cpl_status == DNB_CS_OK) begin
        if (cmd_opcode_q == DNB_CMD_INSERT) inserts_ok++;
        if (cmd_opcode_q == DNB_CMD_DELETE) deletes_ok++;
        if (cmd_opcode_q == DNB_CMD_MODIFY) modifies_ok++;
      end
    end
  end

  int place_commands;
  int place_ok;
  int place_refused;
  int place_moves;
  int place_moved_commands;
  int place_age;
  int place_shortest_moved;
  int place_first_move;
  bit place_moved;

  always @(posedge clk) begin
    if (rst_n && u_place.u_env.cmd_take) begin
      place_age   = 0;
      place_moved = 1'b0;
    end else begin
      place_age++;
    end
    if (rst_n && u_place.u_env.ms_ta_op == 4'd7 && !place_moved) begin
      place_moved = 1'b1;
      if (place_first_move == 0 || place_age < place_first_move) place_first_move = place_age;
    end
  end

  always @(posedge clk) begin
    if (rst_n && u_place.u_env.cmd_end) begin
      place_commands++;
      if (u_place.u_env.cmd_failed_q) place_refused++;
      else place_ok++;
      if (u_place.u_env.cmd_op_q != 2'd1) begin
        place_moves += int'(u_place.u_env.pl_moves);
        if (!u_place.u_env.cmd_failed_q && u_place.u_env.pl_moves != 0) begin
          place_moved_commands++;
          if (place_shortest_moved == 0 || place_age < place_shortest_moved) place_shortest_moved = place_age;
        end
      end
    end
  end

  int decide_writes;
  int decide_moves;
  int exec_commands;
  int exec_moves;
  int exec_writes;

  always @(posedge clk) begin
    if (rst_n && u_decide.op_write) decide_writes++;
    if (rst_n && u_decide.op_move) decide_moves++;
    if (rst_n && u_exec.bcast_at_array) exec_commands++;
    if (rst_n && u_exec.ms_ta_op == 4'd7) exec_moves++;
    if (rst_n && u_exec.write_at_array) exec_writes++;
  end

  // ===========================================================================
  // Run
  // ===========================================================================
  initial begin
    logic [3:0] binding;
    logic [3:0] place_binding;
    int         place_roll;
    void'($value$plusargs("CYCLES=%d", cycles));
    place_fast = $test$plusargs("PLACE_FAST");
    case ($urandom_range(4))
      0: binding = 4'b0101;
      1: binding = 4'b1010;
      2: binding = 4'b1101;
      3: binding = 4'b0111;
      default: binding = 4'b0001;
    endcase

    place_roll = $urandom_range(3);
    case (place_roll)
      0: place_binding = 4'b0101;
      1: place_binding = 4'b1010;
      2: place_binding = 4'b1101;
      default: place_binding = 4'b0001;
    endcase

    repeat (3) @(posedge clk);
    stim <= next_stim(binding);
    place_stim <= next_place_stim(place_binding);
    decide_stim <= next_decide_stim(place_binding);
    exec_stim <= next_exec_stim(place_binding);
    @(posedge clk);
    rst_n <= 1'b1;
    repeat (cycles) begin
      @(posedge clk);
      stim <= next_stim(binding);
      place_stim <= next_place_stim(place_binding);
      decide_stim <= next_decide_stim(place_binding);
      exec_stim <= next_exec_stim(place_binding);
    end

    $display("binding %b, %0d commands: %0d OK (%0d INSERT, %0d DELETE, %0d MODIFY), %0d MALFORMED,",
             u_table.u_env.bind_q, commands, done[DNB_CS_OK], inserts_ok, deletes_ok, modifies_ok,
             done[DNB_CS_MALFORMED]);
    $display("  %0d TABLE_FULL, %0d NO_SLOT, %0d NOT_FOUND, %0d EXISTS, %0d moves, longest command %0d cycles,",
             done[DNB_CS_TABLE_FULL], done[DNB_CS_NO_SLOT], done[DNB_CS_NOT_FOUND],
             done[DNB_CS_EXISTS], moves, longest);
    $display("  shortest command with a move %0d cycles", shortest_moved);
    $display("placement binding %b, %0d commands: %0d OK, %0d NO_SLOT, %0d moves, %0d commands with moves,",
             u_place.u_env.bind_q, place_commands, place_ok, place_refused, place_moves,
             place_moved_commands);
    $display("  shortest command with a move %0d cycles, earliest MOVE at the array %0d cycles after a hand-off",
             place_shortest_moved, place_first_move);
    $display("decision binding %b: %0d entry writes and %0d moves checked against their windows",
             u_decide.bind_q, decide_writes, decide_moves);
    $display("execution binding %b: %0d commands, %0d writes and %0d moves checked at the array",
             u_exec.bind_q, exec_commands, exec_writes, exec_moves);
    if (decide_moves == 0 || decide_writes == 0) begin
      $error("the decision harness placed or moved no entry, so its properties were not exercised");
    end
    if (exec_commands == 0 || exec_moves == 0 || exec_writes == 0) begin
      $error("the execution harness ran no command, write or move, so its properties were not exercised");
    end
    if (place_moved_commands == 0) begin
      $error("no placement command moved an entry, so the placement properties were not exercised");
    end
    if (inserts_ok == 0 || deletes_ok == 0) begin
      $error("no rule was inserted and deleted, so the properties were not exercised");
    end
    if (done[DNB_CS_UNCORRECTABLE] != 0) $error("UNCORRECTABLE completion without an injected error");
    $finish;
  end

endmodule
