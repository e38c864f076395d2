// =============================================================================
// dnb_ue_bench.svh : models and helpers shared by the engine benches
// =============================================================================

// =============================================================================
// Repair model
// =============================================================================
// While the engine waits for repair, rewrite the first faulty row from its
// shadow word with its present legal state.
bit repair_enable = 1'b1;
int repairs = 0;

initial begin : p_repair
  int row;
  forever begin
    @(posedge clk);
    if (rst_n && repair_enable && ue_sc_repair_wait && |ta_row_fault) begin
      row = -1;
      for (int i = 0; i < ENTRIES; i++) begin
        if (ta_row_fault[i] && row < 0) row = i;
      end
      sc_ss_req  <= 1'b1;
      sc_ss_addr <= row[AW-1:0];
      do @(posedge clk); while (!ss_sc_ack);
      sc_ss_req <= 1'b0;
      do @(posedge clk); while (!ss_sc_rvalid);
      sc_ms_req      <= 1'b1;
      sc_ms_op       <= DNB_OP_WRITE;
      sc_ms_row      <= row[AW-1:0];
      sc_ms_value    <= {{KEY_W{1'b0}}, ss_sc_rdata[0+:KEY_W]};
      sc_ms_mask     <= {{KEY_W{1'b0}}, ss_sc_rdata[KEY_W+:KEY_W]};
      sc_ms_priority <= ss_sc_rdata[2*KEY_W+:16];
      sc_ms_rule_id  <= ss_sc_rdata[2*KEY_W+16+:10];
      sc_ms_version  <= ss_sc_rdata[2*KEY_W+26];
      sc_ms_state    <= ta_row_state[row*3+:3];
      do @(posedge clk); while (!ms_sc_gnt);
      sc_ms_req <= 1'b0;
      sc_ms_op  <= DNB_OP_NOP;
      do @(posedge clk); while (!ms_sc_rsp_valid);
      repairs++;
    end
  end
end

// Hard fault report once the engine has waited long enough
int wait_cycles = 0;
always @(posedge clk) begin
  wait_cycles <= ue_sc_repair_wait ? wait_cycles + 1 : 0;
  sc_ue_hard_fault <= !repair_enable && ue_sc_repair_wait && wait_cycles > HARD_FAULT_WAIT;
end

// =============================================================================
// Upsets and row fields
// =============================================================================
event upset_event;
int upset_row;
int upset_bit;

for (genvar b = 0; b < BANKS; b++) begin : g_upsets
  always @(upset_event) begin
    if (upset_row / ROWS == b) begin
      u_ta.g_bank[b].u_bank.ta_value_q[upset_row%ROWS][upset_bit] =
          ~u_ta.g_bank[b].u_bank.ta_value_q[upset_row%ROWS][upset_bit];
    end
  end
end

task automatic upset(int row, int bit_index);
  upset_row = row;
  upset_bit = bit_index;
  ->upset_event;
  #0;
endtask

function automatic bit [2:0] state_of(int row);
  return ta_row_state[row*3+:3];
endfunction

function automatic bit [9:0] rule_of(int row);
  return ta_row_rule_id[row*10+:10];
endfunction

// Row is a position of the profile (the even row of a pair for IPv6)
function automatic bit in_scope(bit [1:0] profile, int row);
  int b = row / ROWS;
  bit [1:0] bind_code = hu_bank_bind[2*b+:2];
  if (profile == DNB_PROF_IPV6) begin
    return b % 2 == 0 && bind_code == DNB_BIND_IPV6 && hu_bank_bind[2*(b+1)+:2] == DNB_BIND_IPV6;
  end
  return bind_code == ((profile == DNB_PROF_IPV4) ? DNB_BIND_IPV4 : DNB_BIND_EGRESS);
endfunction

// Key bits that the block fills in, by the key formats of the interface
function automatic bit filled_bit(bit [1:0] profile, int i);
  if (profile == DNB_PROF_IPV6) begin
    return i == 0 || (i >= 257 && i < 289) || (i >= 297 && i < 311);
  end
  return i == 0 || (i >= 65 && i < 97) || (i >= 105 && i < 133);
endfunction

// =============================================================================
// Host port and errors
// =============================================================================
// Read an action word through the host port
task automatic read_action(bit [10:0] addr, output bit [31:0] word);
  hu_as_req  <= 1'b1;
  hu_as_addr <= addr;
  do @(posedge clk); while (!as_hu_ack);
  word = as_hu_rdata;
  hu_as_req <= 1'b0;
  @(posedge clk);
endtask

task automatic fail(string what);
  errors++;
  $error("%s", what);
endtask
