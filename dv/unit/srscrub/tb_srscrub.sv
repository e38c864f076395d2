// =============================================================================
// tb_srscrub.sv : action and shadow store scrub unit testbench
// =============================================================================

// =============================================================================
// Reference SECDED code, written from the code definition
// =============================================================================
package tb_srscrub_pkg;

  // Data bit d sits at the d-th code position from 3 that is not a power of
  // two. The Hamming bits are the XOR of the positions of the set data bits,
  // and the top check bit makes the parity of the whole word even.
  function automatic logic [7:0] ref_check(input logic [63:0] data, input int data_w,
                                           input int check_w);
    int position;
    int index;
    logic [7:0] hamming;
    logic parity;
    hamming  = '0;
    parity   = 1'b0;
    index    = 0;
    position = 2;
    while (index < data_w) begin
      position++;
      if ((position & (position - 1)) != 0) begin
        if (data[index]) begin
          hamming ^= position[7:0];
          parity ^= 1'b1;
        end
        index++;
      end
    end
    hamming &= (8'h1 << (check_w - 1)) - 1;
    parity ^= ^hamming;
    return hamming | (8'(parity) << (check_w - 1));
  endfunction

  // The 2 ms limit of the specification at 64 MHz
  localparam int LIMIT_CYCLES = 128000;

endpackage

// =============================================================================
// Action store
// =============================================================================
module tb_srscrub_action #(
    parameter int STEPS = 90000
) (
    output logic done,
    output int   errors,
    output int   checks
);

  import tb_srscrub_pkg::*;

  `include "dnb_params.vh"
  `include "dnb_key_defs.vh"

  localparam int WORDS = DNB_ACT_WORDS;
  localparam int CHECK_W = DNB_ACT_ECC_W - DNB_ACT_W;
  localparam int WATCHDOG = 2 * STEPS + 4 * LIMIT_CYCLES;
  localparam int MAX_REPORT = 30;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic pr_hit_s7;
  logic [DNB_ENTRY_AW-1:0] pr_entry_s7;
  logic [DNB_RID_W-1:0] pr_rule_id_s7;
  logic pr_version_s7;
  logic pr_error_s7;
  logic [DNB_SIDE_W-1:0] pr_side_s7;
  logic pr_hit_s7_d;
  logic [DNB_RID_W-1:0] pr_rule_id_s7_d;
  logic pr_version_s7_d;
  logic [9:0] ms_slot_vec;
  logic [3*DNB_ACT_W-1:0] hu_miss_action;
  logic [5:0] hu_failsafe;
  logic hu_as_req;
  logic hu_as_we;
  logic [DNB_ACT_AW-1:0] hu_as_addr;
  logic [DNB_ACT_W-1:0] hu_as_wdata;
  logic as_hu_ack;
  logic [DNB_ACT_W-1:0] as_hu_rdata;
  logic as_hu_corrected;
  logic as_hu_uncorrectable;
  logic as_init_done;
  logic res_valid;
  logic [DNB_TAG_W-1:0] res_tag;
  logic [DNB_PROF_W-1:0] res_profile;
  logic res_hit;
  logic [DNB_RID_W-1:0] res_rule_id;
  logic [DNB_ACT_W-1:0] res_action;
  logic res_error;
  logic as_evt_row_error;
  logic as_evt_code_error;
  logic as_evt_act_corrected;
  logic as_evt_act_uncorrectable;
  logic sc_scrub_en;
  logic as_err_valid;
  logic as_err_uncorrectable;
  logic [DNB_ACT_AW-1:0] as_err_addr;
  logic as_err_scrub;

  dnb_as_store u_as (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .pr_hit_s7               (pr_hit_s7),
      .pr_entry_s7             (pr_entry_s7),
      .pr_rule_id_s7           (pr_rule_id_s7),
      .pr_version_s7           (pr_version_s7),
      .pr_error_s7             (pr_error_s7),
      .pr_side_s7              (pr_side_s7),
      .pr_hit_s7_d             (pr_hit_s7_d),
      .pr_rule_id_s7_d         (pr_rule_id_s7_d),
      .pr_version_s7_d         (pr_version_s7_d),
      .ms_slot_vec             (ms_slot_vec),
      .hu_miss_action          (hu_miss_action),
      .hu_failsafe             (hu_failsafe),
      .hu_as_req               (hu_as_req),
      .hu_as_we                (hu_as_we),
      .hu_as_addr              (hu_as_addr),
      .hu_as_wdata             (hu_as_wdata),
      .as_hu_ack               (as_hu_ack),
      .as_hu_rdata             (as_hu_rdata),
      .as_hu_corrected         (as_hu_corrected),
      .as_hu_uncorrectable     (as_hu_uncorrectable),
      .ue_as_req               (1'b0),
      .ue_as_we                (1'b0),
      .ue_as_addr              (11'd0),
      .ue_as_wdata             (32'd0),
      .as_ue_ack               (),
      .as_ue_rdata             (),
      .as_ue_corrected         (),
      .as_ue_uncorrectable     (),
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
      .sc_scrub_en             (sc_scrub_en),
      .as_err_valid            (as_err_valid),
      .as_err_uncorrectable    (as_err_uncorrectable),
      .as_err_addr             (as_err_addr),
      .as_err_scrub            (as_err_scrub)
  );

  // ===========================================================================
  // Bench state
  // ===========================================================================
  logic [DNB_ACT_W-1:0] golden[WORDS];
  int upset_kind[WORDS];  // 0 none, 1 single, 2 double
  longint upset_cycle[WORDS];
  bit event_seen[WORDS];
  int clean_cycle[WORDS];
  int cycle = 0;
  int frame_phase = 0;
  int load_percent = 100;
  int single_upsets = 0;
  int double_upsets = 0;
  int repaired = 0;
  int max_repair = 0;
  int scrub_events = 0;
  int lookup_events = 0;
  int lookups = 0;
  int races = 0;
  int passes = 0;
  longint pass_start = -1;
  int pass_max = 0;
  int pass_min = 0;

  task automatic fail(string what);
    errors++;
    if (errors <= MAX_REPORT) $error("tb_srscrub action cycle %0d: %s", cycle, what);
  endtask

  function automatic logic [DNB_ACT_ECC_W-1:0] encode(logic [DNB_ACT_W-1:0] data);
    return {CHECK_W'(ref_check(64'(data), DNB_ACT_W, CHECK_W)), data};
  endfunction

  // ===========================================================================
  // Frame, lookups and results
  // ===========================================================================
  typedef struct {
    logic [DNB_ACT_AW-1:0] addr;
    logic [DNB_ACT_W-1:0] data;
    bit double_at_issue;
  } lookup_t;
  lookup_t in_flight[int];
  int next_tag = 0;
  logic prev_hit_d;
  logic [DNB_RID_W-1:0] prev_rule;
  logic prev_version;
  logic [DNB_SIDE_W-1:0] prev_side;

  always @(negedge clk) begin
    if (rst_n) begin
      cycle++;
      frame_phase = (frame_phase + 1) % DNB_FRAME;
    end
    for (int k = 0; k < 10; k++) ms_slot_vec[k] = rst_n && (frame_phase == k % DNB_FRAME);

    // The registered S7 winner follows its _d value by one cycle
    pr_hit_s7       = prev_hit_d;
    pr_rule_id_s7   = prev_rule;
    pr_version_s7   = prev_version;
    pr_side_s7      = prev_side;
    pr_error_s7     = 1'b0;
    pr_entry_s7     = '0;

    prev_hit_d = 1'b0;
    prev_side  = '0;
    if (rst_n && as_init_done && !ms_slot_vec[7] && $urandom_range(99) < load_percent) begin
      logic [DNB_ACT_AW-1:0] addr;
      do addr = DNB_ACT_AW'($urandom); while (hu_as_req && addr == hu_as_addr);
      prev_hit_d                       = 1'b1;
      prev_rule                        = addr[DNB_RID_W-1:0];
      prev_version                     = addr[DNB_ACT_AW-1];
      prev_side[DNB_SIDE_VALID]        = 1'b1;
      prev_side[DNB_SIDE_LOOKUP]       = 1'b1;
      prev_side[DNB_SIDE_TAG+:16]      = 16'(next_tag);
      in_flight[next_tag % 65536]      = '{addr, golden[addr], upset_kind[addr] == 2};
      next_tag++;
      lookups++;
    end
    pr_hit_s7_d     = prev_hit_d;
    pr_rule_id_s7_d = prev_rule;
    pr_version_s7_d = prev_version;
  end

  // A hit returns the golden word unless the word holds a double-bit error
  always @(posedge clk) begin
    if (rst_n && res_valid) begin
      automatic int tag = int'(res_tag);
      checks++;
      if (!in_flight.exists(tag)) begin
        fail($sformatf("result with unknown tag %0d", tag));
      end else begin
        automatic lookup_t l = in_flight[tag];
        in_flight.delete(tag);
        if (!res_hit) fail($sformatf("tag %0d: hit lost", tag));
        else if (!res_error && res_action !== l.data)
          fail($sformatf("tag %0d addr %h: action %h, expected %h", tag, l.addr, res_action,
                         l.data));
        else if (res_error && !l.double_at_issue && upset_kind[l.addr] != 2)
          fail($sformatf("tag %0d addr %h: flagged without a double-bit error", tag, l.addr));
      end
    end
  end

  // ===========================================================================
  // Events, repairs and pass time
  // ===========================================================================
  always @(posedge clk) begin
    if (rst_n && as_err_valid) begin
      checks++;
      // An event read just before a repair or a rewrite may follow it
      if (upset_kind[as_err_addr] == 0) begin
        if (cycle - clean_cycle[as_err_addr] > 8)
          fail($sformatf("event for clean word %h", as_err_addr));
      end else if (as_err_uncorrectable != (upset_kind[as_err_addr] == 2)) begin
        fail($sformatf("event for word %h with uncorrectable %b, upset kind %0d", as_err_addr,
                       as_err_uncorrectable, upset_kind[as_err_addr]));
      end else begin
        event_seen[as_err_addr] = 1'b1;
      end
      if (as_err_scrub) scrub_events++;
      else lookup_events++;
    end
  end

  // A pass ends when the scrub address wraps to zero. Passes that start and
  // end with the direct port saturated are counted apart, and passes that
  // are saturated in part are left out of both counts.
  logic [DNB_ACT_AW-1:0] last_scrub_addr;
  bit saturate = 1'b0;
  longint sat_start = -1;
  bit pass_saturated = 1'b0;
  int sat_passes = 0;
  int sat_pass_max = 0;
  int claims = 0;
  int sat_accesses = 0;

  always @(posedge clk) begin
    if (rst_n && as_init_done) begin
      if (u_as.scrub_first && u_as.scrub_issue && hu_as_req) claims++;
      if (u_as.u_scrub.sc_addr_q == '0 && last_scrub_addr == DNB_ACT_AW'(WORDS - 1)) begin
        if (pass_start >= 0) begin
          automatic int length = int'(cycle - pass_start);
          passes++;
          if (saturate && sat_start >= 0 && pass_start >= sat_start) begin
            sat_passes++;
            if (length > sat_pass_max) sat_pass_max = length;
          end else if (!pass_saturated) begin
            if (length > pass_max) pass_max = length;
            if (pass_min == 0 || length < pass_min) pass_min = length;
          end
        end
        pass_start = cycle;
        pass_saturated = 1'b0;
      end
      if (saturate) pass_saturated = 1'b1;
      last_scrub_addr = u_as.u_scrub.sc_addr_q;
    end
  end

  // Single-bit upsets must be written back within the limit
  bit repair_watch = 1'b0;

  initial begin
    forever begin
      repeat (32) @(negedge clk);
      if (repair_watch) check_repairs(1'b0);
    end
  end

  task automatic check_repairs(bit final_check);
    for (int a = 0; a < WORDS; a++) begin
      if (upset_kind[a] == 1) begin
        if (u_as.u_ram.mem[a] === encode(golden[a])) begin
          int latency = int'(cycle - upset_cycle[a]);
          checks++;
          if (!event_seen[a]) fail($sformatf("word %h repaired without an event", a));
          if (latency > max_repair) max_repair = latency;
          upset_kind[a] = 0;
          clean_cycle[a] = cycle;
          event_seen[a] = 1'b0;
          repaired++;
        end else if (cycle - upset_cycle[a] > LIMIT_CYCLES || final_check) begin
          checks++;
          fail($sformatf("word %h not repaired %0d cycles after its upset", a,
                         cycle - upset_cycle[a]));
          upset_kind[a] = 0;
          clean_cycle[a] = cycle;
        end
      end
    end
  endtask

  // ===========================================================================
  // Host access and upsets
  // ===========================================================================
  task automatic host_access(logic we, logic [DNB_ACT_AW-1:0] addr, logic [DNB_ACT_W-1:0] data,
                             output logic [DNB_ACT_W-1:0] rdata, output logic uncorrectable);
    @(negedge clk);
    hu_as_req   = 1'b1;
    hu_as_we    = we;
    hu_as_addr  = addr;
    hu_as_wdata = data;
    do @(posedge clk); while (!as_hu_ack);
    rdata         = as_hu_rdata;
    uncorrectable = as_hu_uncorrectable;
    @(negedge clk);
    hu_as_req = 1'b0;
  endtask

  task automatic host_write(logic [DNB_ACT_AW-1:0] addr, logic [DNB_ACT_W-1:0] data);
    logic [DNB_ACT_W-1:0] unused_data;
    logic unused_flag;
    host_access(1'b1, addr, data, unused_data, unused_flag);
    golden[addr]     = data;
    upset_kind[addr] = 0;
    clean_cycle[addr] = cycle;
    event_seen[addr] = 1'b0;
  endtask

  task automatic host_read_check(logic [DNB_ACT_AW-1:0] addr);
    logic [DNB_ACT_W-1:0] rdata;
    logic uncorrectable;
    host_access(1'b0, addr, '0, rdata, uncorrectable);
    checks++;
    if (upset_kind[addr] != 2 && (uncorrectable || rdata !== golden[addr]))
      fail($sformatf("direct read %h: %h uncorrectable %b, expected %h", addr, rdata,
                     uncorrectable, golden[addr]));
  endtask

  function automatic int clean_word();
    int a;
    do a = $urandom_range(WORDS - 1); while (upset_kind[a] != 0);
    return a;
  endfunction

  task automatic upset(int addr, int bits);
    int bit_a = $urandom_range(DNB_ACT_ECC_W - 1);
    int bit_b;
    logic [DNB_ACT_ECC_W-1:0] word = u_as.u_ram.mem[addr];
    word[bit_a] = ~word[bit_a];
    if (bits == 2) begin
      do bit_b = $urandom_range(DNB_ACT_ECC_W - 1); while (bit_b == bit_a);
      word[bit_b] = ~word[bit_b];
      double_upsets++;
    end else begin
      single_upsets++;
    end
    u_as.u_ram.mem[addr] = word;
    upset_kind[addr]  = bits;
    upset_cycle[addr] = cycle;
    event_seen[addr]  = 1'b0;
  endtask

  // The host writes a word that the scrub has just read, before its
  // write-back. The write-back must be dropped and the host's word kept.
  task automatic race(int addr);
    logic [DNB_ACT_W-1:0] data = $urandom;
    upset(addr, 1);
    single_upsets--;
    wait (u_as.scrub_issue && !u_as.scrub_we && u_as.scrub_addr == DNB_ACT_AW'(addr));
    @(posedge clk);
    host_write(DNB_ACT_AW'(addr), data);
    repeat (4 * DNB_FRAME) @(negedge clk);
    checks++;
    if (u_as.u_ram.mem[addr] !== encode(data))
      fail($sformatf("race on %h: word %h, expected the host's %h", addr, u_as.u_ram.mem[addr],
                     encode(data)));
    races++;
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    logic [DNB_ACT_W-1:0] data;
    done           = 1'b0;
    errors         = 0;
    checks         = 0;
    hu_as_req      = 1'b0;
    hu_as_we       = 1'b0;
    hu_as_addr     = '0;
    hu_as_wdata    = '0;
    hu_miss_action = '0;
    hu_failsafe    = 6'h15;
    sc_scrub_en    = 1'b1;
    ms_slot_vec    = '0;
    prev_hit_d     = 1'b0;
    prev_side      = '0;
    for (int a = 0; a < WORDS; a++) begin
      golden[a]      = '0;
      upset_kind[a]  = 0;
      event_seen[a]  = 1'b0;
      clean_cycle[a] = -100;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    wait (as_init_done === 1'b1);
    repair_watch = 1'b1;

    // Fill some words through the direct port
    for (int i = 0; i < 64; i++) host_write(DNB_ACT_AW'($urandom), $urandom);

    // Full lookup load, single and double upsets, direct traffic
    load_percent = 100;
    for (int i = 0; i < STEPS; i += 100) begin
      automatic int pick = $urandom_range(99);
      if (pick < 12) upset(clean_word(), 1);
      else if (pick < 14) upset(clean_word(), 2);
      else if (pick < 20) host_write(DNB_ACT_AW'(clean_word()), $urandom);
      else if (pick < 24) host_read_check(DNB_ACT_AW'($urandom));
      repeat (100) @(negedge clk);
      check_repairs(1'b0);
    end

    // Direct port requesting in every bubble for three passes, with upsets
    saturate  = 1'b1;
    sat_start = cycle;
    fork
      while (saturate) begin
        if ($urandom_range(3) == 0) host_write(DNB_ACT_AW'(clean_word()), $urandom);
        else host_read_check(DNB_ACT_AW'($urandom));
        sat_accesses++;
      end
      while (sat_passes < 3 && cycle - sat_start < 4 * LIMIT_CYCLES) begin
        if ($urandom_range(9) == 0) upset(clean_word(), 1);
        repeat (100) @(negedge clk);
      end
    join_any
    saturate = 1'b0;
    wait fork;
    checks++;
    if (sat_passes < 3 || sat_pass_max > LIMIT_CYCLES)
      fail($sformatf("%0d saturated passes, longest %0d cycles, limit %0d", sat_passes,
                     sat_pass_max, LIMIT_CYCLES));
    $display("tb_srscrub action: saturated pass %0d cycles (%0.3f ms at 64 MHz), %0d claimed bubbles, %0d direct accesses",
             sat_pass_max, sat_pass_max / 64000.0, claims, sat_accesses);

    // Races between the write-back and direct writes
    for (int i = 0; i < 3; i++) race(clean_word());

    // Idle lookups, every upset repaired within the limit
    load_percent = 30;
    repeat (LIMIT_CYCLES / 4) @(negedge clk);
    check_repairs(1'b0);

    // Double-bit words stay, each reported, until the host rewrites them
    for (int a = 0; a < WORDS; a++) begin
      if (upset_kind[a] == 2) begin
        checks++;
        if (!event_seen[a]) fail($sformatf("double-bit word %h never reported", a));
        if (u_as.u_ram.mem[a] === encode(golden[a])) fail($sformatf("double-bit word %h changed", a));
        host_write(DNB_ACT_AW'(a), $urandom);
      end
    end
    repeat (2 * DNB_FRAME) @(negedge clk);
    check_repairs(1'b1);
    for (int a = 0; a < WORDS; a++) begin
      checks++;
      if (u_as.u_ram.mem[a] !== encode(golden[a])) fail($sformatf("word %h left wrong", a));
    end

    $display("tb_srscrub action: %0d lookups, %0d single and %0d double upsets, %0d repaired",
             lookups, single_upsets, double_upsets, repaired);
    $display("tb_srscrub action: %0d scrub and %0d lookup or direct events, %0d races", scrub_events,
             lookup_events, races);
    $display("tb_srscrub action: pass %0d to %0d cycles unsaturated, %0d passes, repair within %0d cycles",
             pass_min, pass_max, passes, max_repair);
    checks++;
    if (passes < 2 || pass_max > LIMIT_CYCLES) fail("pass time above the limit or not measured");
    if (single_upsets == 0 || double_upsets == 0 || races != 3) fail("a case was not exercised");
    done = 1'b1;
  end

  initial begin
    wait (cycle > WATCHDOG);
    $fatal(1, "tb_srscrub action: watchdog at cycle %0d", cycle);
  end

endmodule

// =============================================================================
// Shadow store
// =============================================================================
module tb_srscrub_shadow #(
    parameter int STEPS = 60000
) (
    output logic done,
    output int   errors,
    output int   checks
);

  import tb_srscrub_pkg::*;

  `include "dnb_params.vh"
  `include "dnb_entry_defs.vh"

  localparam int WORDS = DNB_SHADOW_WORDS;
  localparam int LANES = DNB_SHADOW_LANES;
  localparam int LANE_D = DNB_SHADOW_LANE_D;
  localparam int LANE_W = DNB_SHADOW_LANE_W;
  localparam int CHECK_W = LANE_W - LANE_D;
  localparam int WATCHDOG = 2 * STEPS + 4 * LIMIT_CYCLES;
  localparam int MAX_REPORT = 30;

  typedef logic [DNB_CONTENT_W-1:0] content_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic req[3];
  logic we[3];
  logic [DNB_ENTRY_AW-1:0] addr[3];
  content_t wdata[3];
  logic ack[3];
  logic rvalid[3];
  content_t rdata[3];
  logic corrected[3];
  logic uncorrectable[3];
  logic ss_init_done;
  logic sc_scrub_en;
  logic ss_err_valid;
  logic ss_err_uncorrectable;
  logic [DNB_ENTRY_AW-1:0] ss_err_addr;
  logic [LANES-1:0] ss_err_lanes;

  // Port order: engine, scrubber, host
  dnb_ss_store #(
      .WORDS(WORDS)
  ) u_ss (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ue_ss_req           (req[0]),
      .ue_ss_we            (we[0]),
      .ue_ss_addr          (addr[0]),
      .ue_ss_wdata         (wdata[0]),
      .ss_ue_ack           (ack[0]),
      .ss_ue_rvalid        (rvalid[0]),
      .ss_ue_rdata         (rdata[0]),
      .ss_ue_corrected     (corrected[0]),
      .ss_ue_uncorrectable (uncorrectable[0]),
      .sc_ss_req           (req[1]),
      .sc_ss_we            (we[1]),
      .sc_ss_addr          (addr[1]),
      .sc_ss_wdata         (wdata[1]),
      .ss_sc_ack           (ack[1]),
      .ss_sc_rvalid        (rvalid[1]),
      .ss_sc_rdata         (rdata[1]),
      .ss_sc_corrected     (corrected[1]),
      .ss_sc_uncorrectable (uncorrectable[1]),
      .hu_ss_req           (req[2]),
      .hu_ss_we            (we[2]),
      .hu_ss_addr          (addr[2]),
      .hu_ss_wdata         (wdata[2]),
      .ss_hu_ack           (ack[2]),
      .ss_hu_rvalid        (rvalid[2]),
      .ss_hu_rdata         (rdata[2]),
      .ss_hu_corrected     (corrected[2]),
      .ss_hu_uncorrectable (uncorrectable[2]),
      .ss_init_done        (ss_init_done),
      .sc_scrub_en         (sc_scrub_en),
      .ss_err_valid        (ss_err_valid),
      .ss_err_uncorrectable(ss_err_uncorrectable),
      .ss_err_addr         (ss_err_addr),
      .ss_err_lanes        (ss_err_lanes)
  );

  // ===========================================================================
  // Bench state
  // ===========================================================================
  content_t golden[WORDS];
  int upset_kind[WORDS];
  int upset_lane[WORDS];
  longint upset_cycle[WORDS];
  bit event_seen[WORDS];
  int clean_cycle[WORDS];
  int cycle = 0;
  int traffic_percent = 0;
  int single_upsets = 0;
  int double_upsets = 0;
  int repaired = 0;
  int max_repair = 0;
  int port_reads = 0;
  int races = 0;
  int passes = 0;
  longint pass_start = -1;
  int pass_max = 0;
  int pass_min = 0;
  bit port_busy[3];

  task automatic fail(string what);
    errors++;
    if (errors <= MAX_REPORT) $error("tb_srscrub shadow cycle %0d: %s", cycle, what);
  endtask

  function automatic logic [LANE_W-1:0] lane_word(content_t c, int lane);
    logic [LANES*LANE_D-1:0] padded = '0;
    logic [LANE_D-1:0] data;
    padded[DNB_CONTENT_W-1:0] = c;
    data = padded[lane*LANE_D+:LANE_D];
    return {CHECK_W'(ref_check(64'(data), LANE_D, CHECK_W)), data};
  endfunction

  function automatic content_t random_content();
    content_t c;
    for (int i = 0; i < DNB_CONTENT_W; i += 32) c = (c << 32) | content_t'($urandom);
    return c;
  endfunction

  function automatic bit word_clean(int a);
    return (u_ss.g_lane[0].u_ram.mem[a] === lane_word(golden[a], 0)) &&
        (u_ss.g_lane[1].u_ram.mem[a] === lane_word(golden[a], 1)) &&
        (u_ss.g_lane[2].u_ram.mem[a] === lane_word(golden[a], 2)) &&
        (u_ss.g_lane[3].u_ram.mem[a] === lane_word(golden[a], 3)) &&
        (u_ss.g_lane[4].u_ram.mem[a] === lane_word(golden[a], 4)) &&
        (u_ss.g_lane[5].u_ram.mem[a] === lane_word(golden[a], 5)) &&
        (u_ss.g_lane[6].u_ram.mem[a] === lane_word(golden[a], 6));
  endfunction

  always @(negedge clk) begin
    if (rst_n) cycle++;
  end

  // ===========================================================================
  // Port traffic, each request held until its ack
  // ===========================================================================
  task automatic port_access(int port, logic write, int a, content_t data);
    content_t expect_data;
    int expect_kind;
    port_busy[port] = 1'b1;
    @(negedge clk);
    req[port]   = 1'b1;
    we[port]    = write;
    addr[port]  = DNB_ENTRY_AW'(a);
    wdata[port] = data;
    do @(posedge clk); while (!ack[port]);
    if (write) begin
      golden[a]     = data;
      upset_kind[a] = 0;
      clean_cycle[a] = cycle;
      event_seen[a] = 1'b0;
    end
    expect_data = golden[a];
    expect_kind = upset_kind[a];
    @(negedge clk);
    req[port] = 1'b0;
    if (!write) begin
      while (!rvalid[port]) @(negedge clk);
      checks++;
      port_reads++;
      if (expect_kind != 2 && (uncorrectable[port] || rdata[port] !== expect_data))
        fail($sformatf("port %0d read %0d: uncorrectable %b or data wrong", port, a,
                       uncorrectable[port]));
    end
    port_busy[port] = 1'b0;
  endtask

  for (genvar port = 0; port < 3; port++) begin : g_traffic
    initial begin
      req[port] = 1'b0;
      we[port] = 1'b0;
      addr[port] = '0;
      wdata[port] = '0;
      port_busy[port] = 1'b0;
      wait (ss_init_done === 1'b1);
      forever begin
        @(negedge clk);
        if ($urandom_range(999) < traffic_percent) begin
          automatic int a = $urandom_range(WORDS - 1);
          // Only the engine port writes, so golden words change in one place
          if (port == 0 && $urandom_range(3) == 0 && upset_kind[a] == 0)
            port_access(port, 1'b1, a, random_content());
          else port_access(port, 1'b0, a, '0);
        end
      end
    end
  end

  // ===========================================================================
  // Saturated ports
  // ===========================================================================
  // Every port requests in every cycle, a new access after each ack, and
  // checks its reads in order as they return. At the end of the phase each
  // port drops its request after the ack of the last one.
  typedef struct {
    int a;
    content_t data;
    int kind;
  } sat_read_t;
  sat_read_t sat_reads[3][$];
  bit saturate = 1'b0;
  bit sat_driving[3];
  bit sat_served[3];
  int sat_accesses = 0;
  int claims = 0;

  always @(posedge clk) begin
    if (rst_n && ss_init_done) begin
      for (int port = 0; port < 3; port++) begin
        if (rvalid[port] && sat_reads[port].size() != 0) begin
          automatic sat_read_t r = sat_reads[port].pop_front();
          checks++;
          port_reads++;
          if (r.kind != 2 && (uncorrectable[port] || rdata[port] !== r.data))
            fail($sformatf("saturated port %0d read %0d: uncorrectable %b or data wrong", port, r.a,
                           uncorrectable[port]));
        end
        if (sat_driving[port] && req[port] && ack[port]) begin
          automatic int a = int'(addr[port]);
          sat_served[port] = 1'b1;
          sat_accesses++;
          if (we[port]) begin
            golden[a]      = wdata[port];
            upset_kind[a]  = 0;
            clean_cycle[a] = cycle;
            event_seen[a]  = 1'b0;
          end else begin
            sat_reads[port].push_back('{a, golden[a], upset_kind[a]});
          end
        end
      end
      if (u_ss.scrub_first && (req[0] || req[1] || req[2])) claims++;
    end
  end

  always @(negedge clk) begin
    for (int port = 0; port < 3; port++) begin
      if (saturate && (!req[port] || sat_served[port])) begin
        automatic int a = $urandom_range(WORDS - 1);
        req[port]   = 1'b1;
        we[port]    = (port == 0) && ($urandom_range(3) == 0) && (upset_kind[a] == 0);
        addr[port]  = DNB_ENTRY_AW'(a);
        wdata[port] = random_content();
        sat_driving[port] = 1'b1;
      end else if (!saturate && sat_driving[port] && sat_served[port]) begin
        req[port] = 1'b0;
        sat_driving[port] = 1'b0;
      end
      sat_served[port] = 1'b0;
    end
  end

  // ===========================================================================
  // Events, repairs and pass time
  // ===========================================================================
  always @(posedge clk) begin
    if (rst_n && ss_err_valid) begin
      checks++;
      // An event read just before a repair or a rewrite may follow it
      if (upset_kind[ss_err_addr] == 0) begin
        if (cycle - clean_cycle[ss_err_addr] > 8)
          fail($sformatf("event for clean word %0d", ss_err_addr));
      end else if (ss_err_uncorrectable != (upset_kind[ss_err_addr] == 2) ||
                   ss_err_lanes != (7'h1 << upset_lane[ss_err_addr])) begin
        fail($sformatf("event for word %0d: uncorrectable %b lanes %b, upset kind %0d lane %0d",
                       ss_err_addr, ss_err_uncorrectable, ss_err_lanes,
                       upset_kind[ss_err_addr], upset_lane[ss_err_addr]));
      end else begin
        event_seen[ss_err_addr] = 1'b1;
      end
    end
  end

  // Passes that start and end with the ports saturated are counted apart,
  // and passes that are saturated in part are left out of both counts
  logic [DNB_ENTRY_AW-1:0] last_scrub_addr;
  longint sat_start = -1;
  bit pass_saturated = 1'b0;
  int sat_passes = 0;
  int sat_pass_max = 0;

  always @(posedge clk) begin
    if (rst_n && ss_init_done) begin
      if (u_ss.u_scrub.sc_addr_q == '0 && last_scrub_addr == DNB_ENTRY_AW'(WORDS - 1)) begin
        if (pass_start >= 0) begin
          automatic int length = int'(cycle - pass_start);
          passes++;
          if (saturate && sat_start >= 0 && pass_start >= sat_start) begin
            sat_passes++;
            if (length > sat_pass_max) sat_pass_max = length;
          end else if (!pass_saturated) begin
            if (length > pass_max) pass_max = length;
            if (pass_min == 0 || length < pass_min) pass_min = length;
          end
        end
        pass_start = cycle;
        pass_saturated = 1'b0;
      end
      if (saturate) pass_saturated = 1'b1;
      last_scrub_addr = u_ss.u_scrub.sc_addr_q;
    end
  end

  bit repair_watch = 1'b0;

  initial begin
    forever begin
      repeat (32) @(negedge clk);
      if (repair_watch) check_repairs(1'b0);
    end
  end

  task automatic check_repairs(bit final_check);
    for (int a = 0; a < WORDS; a++) begin
      if (upset_kind[a] == 1) begin
        if (word_clean(a)) begin
          int latency = int'(cycle - upset_cycle[a]);
          checks++;
          if (!event_seen[a]) fail($sformatf("word %0d repaired without an event", a));
          if (latency > max_repair) max_repair = latency;
          upset_kind[a] = 0;
          clean_cycle[a] = cycle;
          event_seen[a] = 1'b0;
          repaired++;
        end else if (cycle - upset_cycle[a] > LIMIT_CYCLES || final_check) begin
          checks++;
          fail($sformatf("word %0d not repaired %0d cycles after its upset", a,
                         cycle - upset_cycle[a]));
          upset_kind[a] = 0;
          clean_cycle[a] = cycle;
        end
      end
    end
  endtask

  // ===========================================================================
  // Upsets
  // ===========================================================================
  event flip_event;
  int flip_lane;
  int flip_row;
  logic [LANE_W-1:0] flip_bits;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_flip
    always @(flip_event) begin
      if (flip_lane == lane)
        u_ss.g_lane[lane].u_ram.mem[flip_row] = u_ss.g_lane[lane].u_ram.mem[flip_row] ^ flip_bits;
    end
  end

  function automatic int clean_word();
    int a;
    do a = $urandom_range(WORDS - 1); while (upset_kind[a] != 0);
    return a;
  endfunction

  task automatic upset(int a, int bits);
    int bit_a = $urandom_range(LANE_W - 1);
    int bit_b;
    flip_bits = '0;
    flip_bits[bit_a] = 1'b1;
    if (bits == 2) begin
      do bit_b = $urandom_range(LANE_W - 1); while (bit_b == bit_a);
      flip_bits[bit_b] = 1'b1;
      double_upsets++;
    end else begin
      single_upsets++;
    end
    flip_lane = $urandom_range(LANES - 1);
    flip_row  = a;
    ->flip_event;
    #0;
    upset_kind[a]  = bits;
    upset_lane[a]  = flip_lane;
    upset_cycle[a] = cycle;
    event_seen[a]  = 1'b0;
  endtask

  // The engine writes a word that the scrub has just read, in the wait for
  // the read data or while the write-back waits for the port
  task automatic race(int a, int delay);
    content_t data = random_content();
    upset(a, 1);
    single_upsets--;
    wait (!port_busy[0]);
    traffic_percent = 0;
    wait (u_ss.scrub_gnt && !u_ss.scrub_we && u_ss.scrub_addr == DNB_ENTRY_AW'(a));
    repeat (delay + 1) @(posedge clk);
    port_access(0, 1'b1, a, data);
    repeat (4 * DNB_FRAME) @(negedge clk);
    checks++;
    if (!word_clean(a)) fail($sformatf("race on %0d with delay %0d: engine's word lost", a, delay));
    races++;
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    done        = 1'b0;
    errors      = 0;
    checks      = 0;
    sc_scrub_en = 1'b1;
    for (int a = 0; a < WORDS; a++) begin
      golden[a]      = '0;
      upset_kind[a]  = 0;
      event_seen[a]  = 1'b0;
      clean_cycle[a] = -100;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    wait (ss_init_done === 1'b1);
    repair_watch = 1'b1;

    // Busy ports, single and double upsets
    traffic_percent = 150;
    for (int i = 0; i < STEPS; i += 100) begin
      automatic int pick = $urandom_range(99);
      if (pick < 15) upset(clean_word(), 1);
      else if (pick < 18) upset(clean_word(), 2);
      repeat (100) @(negedge clk);
      check_repairs(1'b0);
    end

    // Every port saturated for three passes, with upsets
    traffic_percent = 0;
    wait (!port_busy[0] && !port_busy[1] && !port_busy[2]);
    saturate  = 1'b1;
    sat_start = cycle;
    while (sat_passes < 3 && cycle - sat_start < 4 * LIMIT_CYCLES) begin
      if ($urandom_range(9) == 0) upset(clean_word(), 1);
      repeat (100) @(negedge clk);
    end
    saturate = 1'b0;
    wait (!sat_driving[0] && !sat_driving[1] && !sat_driving[2]);
    repeat (4) @(negedge clk);
    checks++;
    if (sat_passes < 3 || sat_pass_max > LIMIT_CYCLES)
      fail($sformatf("%0d saturated passes, longest %0d cycles, limit %0d", sat_passes,
                     sat_pass_max, LIMIT_CYCLES));
    $display("tb_srscrub shadow: saturated pass %0d cycles (%0.3f ms at 64 MHz), %0d claimed cycles, %0d port accesses",
             sat_pass_max, sat_pass_max / 64000.0, claims, sat_accesses);

    // Races in each cycle of the window
    for (int i = 0; i < 6; i++) race(clean_word(), i % 4);

    // Quiet ports, every upset repaired within the limit
    traffic_percent = 0;
    repeat (LIMIT_CYCLES / 8) @(negedge clk);
    check_repairs(1'b0);
    for (int a = 0; a < WORDS; a++) begin
      if (upset_kind[a] == 2) begin
        checks++;
        if (!event_seen[a]) fail($sformatf("double-bit word %0d never reported", a));
        if (word_clean(a)) fail($sformatf("double-bit word %0d changed", a));
        port_access(0, 1'b1, a, random_content());
      end
    end
    repeat (4) @(negedge clk);
    check_repairs(1'b1);
    for (int a = 0; a < WORDS; a++) begin
      checks++;
      if (!word_clean(a)) fail($sformatf("word %0d left wrong", a));
    end

    $display("tb_srscrub shadow: %0d port reads, %0d single and %0d double upsets, %0d repaired",
             port_reads, single_upsets, double_upsets, repaired);
    $display("tb_srscrub shadow: pass %0d to %0d cycles unsaturated, %0d passes, repair within %0d cycles, %0d races",
             pass_min, pass_max, passes, max_repair, races);
    checks++;
    if (passes < 2 || pass_max > LIMIT_CYCLES) fail("pass time above the limit or not measured");
    if (single_upsets == 0 || double_upsets == 0 || races != 6) fail("a case was not exercised");
    done = 1'b1;
  end

  initial begin
    wait (cycle > WATCHDOG);
    $fatal(1, "tb_srscrub shadow: watchdog at cycle %0d", cycle);
  end

endmodule

// =============================================================================
// Both stores side by side
// =============================================================================
module tb_srscrub;

  logic action_done;
  logic shadow_done;
  int   action_errors;
  int   action_checks;
  int   shadow_errors;
  int   shadow_checks;

  tb_srscrub_action u_action (
      .done  (action_done),
      .errors(action_errors),
      .checks(action_checks)
  );

  tb_srscrub_shadow u_shadow (
      .done  (shadow_done),
      .errors(shadow_errors),
      .checks(shadow_checks)
  );

  initial begin
    wait (action_done === 1'b1 && shadow_done === 1'b1);
    $display("tb_srscrub: %0d checks, %0d errors", action_checks + shadow_checks,
             action_errors + shadow_errors);
    if (action_errors + shadow_errors != 0)
      $fatal(1, "tb_srscrub: %0d mismatches against the bench model", action_errors + shadow_errors);
    $finish;
  end

endmodule
