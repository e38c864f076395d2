// =============================================================================
// tb_rs.sv : re-encode sequencer against models of its neighbours
// =============================================================================

module tb_rs;

  `include "dnb_params.vh"
  `include "dnb_key_defs.vh"
  `include "dnb_cmd_defs.vh"

  localparam int RULES = 1 << DNB_RID_W;
  localparam int WATCHDOG = 400000;
  localparam longint BUF_BASE = 40'h12_3456_7000;
  localparam int FLIP_CYCLES = 66;

  // ===========================================================================
  // Clock, reset and the sequencer
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic          ms_init_done;
  logic [  15:0] hu_bank_bind;
  logic          re_phase;
  logic          hu_rs_cmd_valid;
  logic [1023:0] hu_ue_cmd;
  logic          rs_hu_cmd_ready;
  logic          rs_hu_cpl_valid;
  logic          hu_ue_cpl_ready;
  logic [   3:0] rs_hu_cpl_status;
  logic [   7:0] rs_hu_cpl_reason;
  logic [   9:0] rs_hu_cpl_rule_id;
  logic [   9:0] rs_hu_cpl_entries;
  logic [  15:0] rs_hu_cpl_moves;
  logic          rs_hu_hard_fault;
  logic          rs_hu_idle;
  logic          rs_ue_req;
  logic [   1:0] rs_ue_op;
  logic          rs_ue_first;
  logic [   9:0] rs_ue_rule_id;
  logic          rs_ue_version;
  logic          rs_ue_phase;
  logic [  63:0] rs_ue_src;
  logic [  63:0] rs_ue_dst;
  logic          ue_rs_done;
  logic [   3:0] ue_rs_status;
  logic          ue_rs_hard_fault;
  logic [   9:0] ue_rs_entries;
  logic [  15:0] ue_rs_moves;
  logic [  10:0] ue_rs_free_ipv4;
  logic [  10:0] ue_rs_free_ipv6;
  logic [  10:0] ue_rs_free_egress;
  logic          ue_rs_rule_upd;
  logic [   9:0] ue_rs_rule_upd_id;
  logic          ue_rs_rule_upd_coded;
  logic          rs_hu_rd_req;
  logic [  39:0] rs_hu_rd_addr;
  logic          hu_rs_rd_done;
  logic [1023:0] hu_rs_rd_data;
  logic          hu_rs_rd_err;
  logic          rs_re_req;
  logic          rs_re_we;
  logic          rs_re_copy;
  logic          rs_re_active;
  logic          rs_re_field;
  logic          rs_re_layer;
  logic [   5:0] rs_re_slot;
  logic [  15:0] rs_re_lo;
  logic [  15:0] rs_re_hi;
  logic          rs_re_valid;
  logic          re_hu_ack;
  logic [  15:0] re_hu_lo;
  logic [  15:0] re_hu_hi;
  logic          re_hu_valid;
  logic          re_hu_parity_err;
  logic          rs_re_flip_req;
  logic          re_hu_flip_done;
  logic          re_hu_flip_ok;
  logic          rs_rt_req;
  logic [   9:0] rs_rt_addr;
  logic          rt_ue_ack;
  logic          rt_ue_rvalid;
  logic [ 119:0] rt_ue_rdata;
  logic          rt_ue_uncorrectable;
  logic [   9:0] sc_rs_rule_id;
  logic          rs_sc_listed;
  logic          rs_sc_version;

  dnb_rs_seq u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ms_init_done        (ms_init_done),
      .hu_bank_bind        (hu_bank_bind),
      .re_phase            (re_phase),
      .hu_rs_cmd_valid     (hu_rs_cmd_valid),
      .hu_ue_cmd           (hu_ue_cmd),
      .rs_hu_cmd_ready     (rs_hu_cmd_ready),
      .rs_hu_cpl_valid     (rs_hu_cpl_valid),
      .hu_ue_cpl_ready     (hu_ue_cpl_ready),
      .rs_hu_cpl_status    (rs_hu_cpl_status),
      .rs_hu_cpl_reason    (rs_hu_cpl_reason),
      .rs_hu_cpl_rule_id   (rs_hu_cpl_rule_id),
      .rs_hu_cpl_entries   (rs_hu_cpl_entries),
      .rs_hu_cpl_moves     (rs_hu_cpl_moves),
      .rs_hu_hard_fault    (rs_hu_hard_fault),
      .rs_hu_idle          (rs_hu_idle),
      .rs_ue_req           (rs_ue_req),
      .rs_ue_op            (rs_ue_op),
      .rs_ue_first         (rs_ue_first),
      .rs_ue_rule_id       (rs_ue_rule_id),
      .rs_ue_version       (rs_ue_version),
      .rs_ue_phase         (rs_ue_phase),
      .rs_ue_src           (rs_ue_src),
      .rs_ue_dst           (rs_ue_dst),
      .ue_rs_done          (ue_rs_done),
      .ue_rs_status        (ue_rs_status),
      .ue_rs_hard_fault    (ue_rs_hard_fault),
      .ue_rs_entries       (ue_rs_entries),
      .ue_rs_moves         (ue_rs_moves),
      .ue_rs_free_ipv4     (ue_rs_free_ipv4),
      .ue_rs_free_ipv6     (ue_rs_free_ipv6),
      .ue_rs_free_egress   (ue_rs_free_egress),
      .ue_rs_rule_upd      (ue_rs_rule_upd),
      .ue_rs_rule_upd_id   (ue_rs_rule_upd_id),
      .ue_rs_rule_upd_coded(ue_rs_rule_upd_coded),
      .rs_hu_rd_req        (rs_hu_rd_req),
      .rs_hu_rd_addr       (rs_hu_rd_addr),
      .hu_rs_rd_done       (hu_rs_rd_done),
      .hu_rs_rd_data       (hu_rs_rd_data),
      .hu_rs_rd_err        (hu_rs_rd_err),
      .rs_re_req           (rs_re_req),
      .rs_re_we            (rs_re_we),
      .rs_re_copy          (rs_re_copy),
      .rs_re_active        (rs_re_active),
      .rs_re_field         (rs_re_field),
      .rs_re_layer         (rs_re_layer),
      .rs_re_slot          (rs_re_slot),
      .rs_re_lo            (rs_re_lo),
      .rs_re_hi            (rs_re_hi),
      .rs_re_valid         (rs_re_valid),
      .re_hu_ack           (re_hu_ack),
      .re_hu_lo            (re_hu_lo),
      .re_hu_hi            (re_hu_hi),
      .re_hu_valid         (re_hu_valid),
      .re_hu_parity_err    (re_hu_parity_err),
      .rs_re_flip_req      (rs_re_flip_req),
      .re_hu_flip_done     (re_hu_flip_done),
      .re_hu_flip_ok       (re_hu_flip_ok),
      .rs_rt_req           (rs_rt_req),
      .rs_rt_addr          (rs_rt_addr),
      .rt_ue_ack           (rt_ue_ack),
      .rt_ue_rvalid        (rt_ue_rvalid),
      .rt_ue_rdata         (rt_ue_rdata),
      .rt_ue_uncorrectable (rt_ue_uncorrectable),
      .sc_rs_rule_id       (sc_rs_rule_id),
      .rs_sc_listed        (rs_sc_listed),
      .rs_sc_version       (rs_sc_version)
  );

  int errors = 0;
  int cases = 0;

  task automatic fail(input string what);
    errors++;
    $error("%s", what);
  endtask

  // ===========================================================================
  // Shared state of the models
  // ===========================================================================
  // Rule table
  logic [DNB_RT_DATA_W-1:0] rt_word[RULES];
  bit rt_bad[RULES];

  // Code tables, bank, table {field, layer}, slot
  bit tab_valid[2][4][64];
  logic [15:0] tab_lo[2][4][64];
  logic [15:0] tab_hi[2][4][64];
  logic model_phase;
  bit flip_ok_plan;
  int table_writes;

  // Faulty code table cells: an entry marked in flop_bad reads back with a
  // flipped LO bit and a parity error, whatever was written to it, and one
  // marked in copy_bad has a double-bit error in its backing copy.
  bit flop_bad[2][4][64];
  bit copy_bad[2][4][64];
  int copy_reads;

  // Buffer memory by record address, and planned read errors. A record in
  // mem_second is what every read after the first returns, as if the host had
  // rewritten it just after the first read.
  logic [1023:0] mem[longint];
  logic [1023:0] mem_second[longint];
  int read_count[longint];
  int read_fail_at[longint];
  longint reads[$];

  // Engine plans: the PLACE that fails (1-based), and failures by operation
  int place_fail_at;
  logic [3:0] place_fail_status;
  bit place_fail_hard;
  logic [3:0] op_fail[string];
  int places_seen;

  // Operations and flips as seen, in order
  string oplog[$];

  // ===========================================================================
  // Field and word helpers
  // ===========================================================================
  function automatic logic [63:0] pf(input int mode, input int lo = 0, input int hi = 0,
                                     input int layer = 0, input int code = 0);
    logic [63:0] word;
    word = '0;
    word[DNB_PF_LO+:16] = 16'(lo);
    word[DNB_PF_HI+:16] = 16'(hi);
    word[DNB_PF_MODE+:2] = 2'(mode);
    word[DNB_PF_LAYER] = 1'(layer);
    word[DNB_PF_CODE+:7] = 7'(code);
    return word;
  endfunction

  function automatic logic [9:0] encoding(input logic [63:0] field);
    logic [9:0] code;
    code = '0;
    code[DNB_RTF_MODE+:2] = field[DNB_PF_MODE+:2];
    code[DNB_RTF_LAYER] = field[DNB_PF_LAYER];
    code[DNB_RTF_CODE+:7] = field[DNB_PF_CODE+:7];
    return code;
  endfunction

  // Prefixes of the minimal cover of [lo, hi] inside the aligned node
  function automatic int prefixes(longint lo, longint hi, longint node_lo, int node_bits);
    longint node_hi;
    node_hi = node_lo + (64'd1 << node_bits) - 1;
    if (node_hi < lo || node_lo > hi) return 0;
    if (node_lo >= lo && node_hi <= hi) return 1;
    return prefixes(
        lo, hi, node_lo, node_bits - 1
    ) + prefixes(
        lo, hi, node_lo + (64'd1 << (node_bits - 1)), node_bits - 1
    );
  endfunction

  function automatic int field_count(input logic [63:0] field);
    if (field[DNB_PF_MODE+:2] != DNB_PM_RANGE) return 1;
    return prefixes(field[DNB_PF_LO+:16], field[DNB_PF_HI+:16], 0, 16);
  endfunction

  function automatic int moves_of(input int rule);
    return rule % 4;
  endfunction

  function automatic bit word_coded(input logic [DNB_RT_DATA_W-1:0] word);
    return word[DNB_RT_IN_USE] && (word[DNB_RT_SRC+DNB_RTF_MODE+:2] == DNB_PM_CODED ||
                                   word[DNB_RT_DST+DNB_RTF_MODE+:2] == DNB_PM_CODED);
  endfunction

  // ===========================================================================
  // Rule table model, ack in the request cycle and data two cycles later
  // ===========================================================================
  logic rt_stall;
  logic rt_read_s1;
  logic [9:0] rt_addr_s1;

  assign rt_ue_ack = rs_rt_req & ~rt_stall;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rt_stall            <= 1'b0;
      rt_read_s1          <= 1'b0;
      rt_addr_s1          <= '0;
      rt_ue_rvalid        <= 1'b0;
      rt_ue_rdata         <= '0;
      rt_ue_uncorrectable <= 1'b0;
    end else begin
      rt_stall     <= ($urandom_range(0, 3) == 0);
      rt_read_s1   <= rt_ue_ack;
      rt_addr_s1   <= rs_rt_addr;
      rt_ue_rvalid <= rt_read_s1;
      if (rt_read_s1) begin
        rt_ue_rdata         <= rt_word[rt_addr_s1];
        rt_ue_uncorrectable <= rt_bad[rt_addr_s1];
      end
    end
  end

  // ===========================================================================
  // Encoder model, host port and flip
  // ===========================================================================
  logic re_stall;
  logic flip_busy;
  int   flip_wait;
  int   copy_wait;
  logic copy_bank;
  int   copy_table;
  int   copy_slot;

  assign re_phase = model_phase;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      re_stall         <= 1'b0;
      re_hu_ack        <= 1'b0;
      re_hu_lo         <= '0;
      re_hu_hi         <= '0;
      re_hu_valid      <= 1'b0;
      re_hu_parity_err <= 1'b0;
      re_hu_flip_done  <= 1'b0;
      re_hu_flip_ok    <= 1'b0;
      flip_busy        <= 1'b0;
      flip_wait        <= 0;
      copy_wait        <= 0;
      model_phase      <= 1'b0;
    end else begin
      int   table_id;
      logic bank;
      re_stall  <= ($urandom_range(0, 3) == 0);
      re_hu_ack <= 1'b0;
      table_id = {rs_re_field, rs_re_layer};
      // A backing copy read answers three cycles after it starts
      if (copy_wait > 1) begin
        copy_wait <= copy_wait - 1;
      end else if (copy_wait == 1) begin
        copy_wait        <= 0;
        re_hu_ack        <= 1'b1;
        re_hu_valid      <= tab_valid[copy_bank][copy_table][copy_slot];
        re_hu_lo         <= tab_lo[copy_bank][copy_table][copy_slot];
        re_hu_hi         <= tab_hi[copy_bank][copy_table][copy_slot];
        re_hu_parity_err <= copy_bad[copy_bank][copy_table][copy_slot];
        copy_reads++;
      end else if (rs_re_req && rs_re_copy && !rs_re_we && !re_hu_ack && !re_stall) begin
        copy_wait  <= 3;
        copy_bank  <= rs_re_active ? model_phase : !model_phase;
        copy_table <= table_id;
        copy_slot  <= rs_re_slot;
      end else if (rs_re_req && !re_hu_ack && !re_stall) begin
        re_hu_ack <= 1'b1;
        if (rs_re_we) begin
          tab_valid[!model_phase][table_id][rs_re_slot] = rs_re_valid;
          tab_lo[!model_phase][table_id][rs_re_slot]    = rs_re_lo;
          tab_hi[!model_phase][table_id][rs_re_slot]    = rs_re_hi;
          table_writes++;
        end else begin
          bank = rs_re_active ? model_phase : !model_phase;
          re_hu_valid      <= tab_valid[bank][table_id][rs_re_slot];
          re_hu_lo         <= tab_lo[bank][table_id][rs_re_slot] ^
              {15'd0, flop_bad[bank][table_id][rs_re_slot]};
          re_hu_hi         <= tab_hi[bank][table_id][rs_re_slot];
          re_hu_parity_err <= flop_bad[bank][table_id][rs_re_slot];
        end
      end

      re_hu_flip_done <= 1'b0;
      if (rs_re_flip_req && !flip_busy && !re_hu_flip_done) begin
        flip_busy <= 1'b1;
        flip_wait <= FLIP_CYCLES;
      end else if (flip_busy) begin
        if (flip_wait > 1) begin
          flip_wait <= flip_wait - 1;
        end else begin
          flip_busy       <= 1'b0;
          re_hu_flip_done <= 1'b1;
          re_hu_flip_ok   <= flip_ok_plan;
          if (flip_ok_plan) model_phase <= !model_phase;
          oplog.push_back(flip_ok_plan ? "FLIP" : "FLIP FAILED");
        end
      end
    end
  end

  // ===========================================================================
  // Ring buffer read port model
  // ===========================================================================
  logic   rd_busy;
  int     rd_wait;
  longint rd_addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_busy       <= 1'b0;
      rd_wait       <= 0;
      rd_addr_q     <= 0;
      hu_rs_rd_done <= 1'b0;
      hu_rs_rd_data <= '0;
      hu_rs_rd_err  <= 1'b0;
    end else begin
      hu_rs_rd_done <= 1'b0;
      if (rs_hu_rd_req && !rd_busy && !hu_rs_rd_done) begin
        rd_busy   <= 1'b1;
        rd_wait   <= $urandom_range(2, 20);
        rd_addr_q <= rs_hu_rd_addr;
        reads.push_back(rs_hu_rd_addr);
      end else if (rd_busy) begin
        if (rd_wait > 1) begin
          rd_wait <= rd_wait - 1;
        end else begin
          bit error;
          read_count[rd_addr_q] = read_count.exists(rd_addr_q) ? read_count[rd_addr_q] + 1 : 1;
          error = read_fail_at.exists(rd_addr_q) &&
              read_fail_at[rd_addr_q] == read_count[rd_addr_q];
          rd_busy       <= 1'b0;
          hu_rs_rd_done <= 1'b1;
          hu_rs_rd_err  <= error;
          if (read_count[rd_addr_q] > 1 && mem_second.exists(rd_addr_q)) begin
            hu_rs_rd_data <= mem_second[rd_addr_q];
          end else begin
            hu_rs_rd_data <= mem.exists(rd_addr_q) ? mem[rd_addr_q] : '0;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Engine service port model
  // ===========================================================================
  logic        eng_busy;
  int          eng_wait;
  logic [ 1:0] eng_op;
  logic [ 9:0] eng_rule;
  logic        eng_version;
  logic [63:0] eng_src;
  logic [63:0] eng_dst;
  logic        eng_upd;
  logic [ 9:0] eng_upd_id;
  logic        eng_upd_coded;
  logic        setup_upd = 1'b0;
  logic [ 9:0] setup_upd_id = '0;
  logic        setup_upd_coded = 1'b0;

  assign ue_rs_rule_upd       = eng_upd | setup_upd;
  assign ue_rs_rule_upd_id    = setup_upd ? setup_upd_id : eng_upd_id;
  assign ue_rs_rule_upd_coded = setup_upd ? setup_upd_coded : eng_upd_coded;

  function automatic string op_name(input logic [1:0] op);
    case (op)
      DNB_RS_OP_PLACE:  return "PLACE";
      DNB_RS_OP_RETIRE: return "RETIRE";
      DNB_RS_OP_UNPIN:  return "UNPIN";
      default:          return "SETTLE";
    endcase
  endfunction

  // The first PLACE of a command is marked, since it starts the move budget
  function automatic string op_text(input logic [1:0] op, input int rule, input bit version,
                                    input bit phase, input logic [63:0] src,
                                    input logic [63:0] dst, input bit first = 1'b0);
    case (op)
      DNB_RS_OP_PLACE:
      return $sformatf("PLACE %0d phase %0d src %h dst %h%s", rule, phase, src, dst,
                       first ? " first" : "");
      DNB_RS_OP_SETTLE: return $sformatf("SETTLE %0d", rule);
      default: return $sformatf("%s %0d v%0d", op_name(op), rule, version);
    endcase
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_busy         <= 1'b0;
      eng_wait         <= 0;
      eng_op           <= '0;
      eng_rule         <= '0;
      eng_version      <= 1'b0;
      eng_src          <= '0;
      eng_dst          <= '0;
      eng_upd          <= 1'b0;
      eng_upd_id       <= '0;
      eng_upd_coded    <= 1'b0;
      ue_rs_done       <= 1'b0;
      ue_rs_status     <= '0;
      ue_rs_hard_fault <= 1'b0;
      ue_rs_entries    <= '0;
      ue_rs_moves      <= '0;
    end else begin
      ue_rs_done       <= 1'b0;
      ue_rs_hard_fault <= 1'b0;
      eng_upd          <= 1'b0;
      if (rs_ue_req && !eng_busy && !ue_rs_done) begin
        eng_busy    <= 1'b1;
        eng_wait    <= $urandom_range(1, 12);
        eng_op      <= rs_ue_op;
        eng_rule    <= rs_ue_rule_id;
        eng_version <= rs_ue_version;
        eng_src     <= rs_ue_src;
        eng_dst     <= rs_ue_dst;
        oplog.push_back(op_text(
                        rs_ue_op, rs_ue_rule_id, rs_ue_version, rs_ue_phase, rs_ue_src, rs_ue_dst,
                        rs_ue_first));
        if (rs_ue_op == DNB_RS_OP_PLACE && rs_ue_phase !== model_phase) begin
          fail($sformatf(
               "PLACE of rule %0d pins to phase %0d, active phase %0d",
               rs_ue_rule_id,
               rs_ue_phase,
               model_phase
               ));
        end
      end else if (eng_busy) begin
        if (eng_wait > 1) begin
          eng_wait <= eng_wait - 1;
        end else begin
          string key;
          logic [3:0] status;
          logic [DNB_RT_DATA_W-1:0] word;
          bit hard;
          key    = $sformatf("%s %0d", op_name(eng_op), eng_rule);
          status = op_fail.exists(key) ? op_fail[key] : DNB_CS_OK;
          hard   = 1'b0;
          word   = rt_word[eng_rule];
          ue_rs_entries <= '0;
          ue_rs_moves   <= '0;
          case (eng_op)
            DNB_RS_OP_PLACE: begin
              int count;
              places_seen++;
              if (places_seen == place_fail_at) begin
                status = place_fail_status;
                hard   = place_fail_hard;
              end
              count = field_count(eng_src) * field_count(eng_dst);
              ue_rs_moves <= 16'(moves_of(eng_rule));
              if (status == DNB_CS_OK) begin
                ue_rs_entries <= 10'(count);
                word[DNB_RT_PEND_VERSION] = !word[DNB_RT_VERSION];
                word[DNB_RT_PEND_SRC+:10] = encoding(eng_src);
                word[DNB_RT_PEND_DST+:10] = encoding(eng_dst);
                word[DNB_RT_PEND_ENTRIES+:10] = 10'(count);
                rt_word[eng_rule] = word;
              end
            end
            DNB_RS_OP_SETTLE: begin
              if (rt_bad[eng_rule]) status = DNB_CS_UNCORRECTABLE;
              if (status == DNB_CS_OK) begin
                word[DNB_RT_VERSION] = word[DNB_RT_PEND_VERSION];
                word[DNB_RT_SRC+:10] = word[DNB_RT_PEND_SRC+:10];
                word[DNB_RT_DST+:10] = word[DNB_RT_PEND_DST+:10];
                word[DNB_RT_ENTRIES+:10] = word[DNB_RT_PEND_ENTRIES+:10];
                word[DNB_RT_PEND_VERSION] = 1'b0;
                word[DNB_RT_PEND_SRC+:10] = '0;
                word[DNB_RT_PEND_DST+:10] = '0;
                word[DNB_RT_PEND_ENTRIES+:10] = '0;
                rt_word[eng_rule] = word;
                eng_upd       <= 1'b1;
                eng_upd_id    <= eng_rule;
                eng_upd_coded <= word_coded(word);
              end
            end
            default: ;
          endcase
          eng_busy         <= 1'b0;
          ue_rs_done       <= 1'b1;
          ue_rs_status     <= status;
          ue_rs_hard_fault <= hard;
        end
      end
    end
  end

  // ===========================================================================
  // Scrubber read of the vectors, checked against the expected marks
  // ===========================================================================
  bit sc_check_en;
  bit expect_listed[int];
  bit expect_version[int];
  int sc_ids[$];

  always @(posedge clk) begin
    if (sc_ids.size() > 0) sc_rs_rule_id <= 10'(sc_ids[$urandom_range(0, sc_ids.size()-1)]);
    else sc_rs_rule_id <= 10'($urandom_range(0, RULES - 1));
  end

  always @(negedge clk) begin
    if (rst_n && sc_check_en && rs_ue_req) begin
      int rule;
      bit listed;
      rule   = sc_rs_rule_id;
      listed = expect_listed.exists(rule);
      if (rs_sc_listed !== listed) begin
        fail($sformatf(
             "scrubber read of rule %0d: listed %b, expected %b", rule, rs_sc_listed, listed));
      end else if (listed && rs_sc_version !== expect_version[rule]) begin
        fail($sformatf(
             "scrubber read of rule %0d: version %b, expected %b",
             rule,
             rs_sc_version,
             expect_version[rule]
             ));
      end
    end
  end

  // ===========================================================================
  // World set-up
  // ===========================================================================
  typedef struct {
    int          rule;
    logic [63:0] e0;
    logic [63:0] src;
    logic [63:0] dst;
    logic [63:0] e3;
  } entry_t;

  // New tables of a command, {field, layer} order
  int new_count[4];
  logic [15:0] new_lo[4][64];
  logic [15:0] new_hi[4][64];

  task automatic pulse_upd(input int rule, input bit coded);
    @(negedge clk);
    setup_upd       = 1'b1;
    setup_upd_id    = 10'(rule);
    setup_upd_coded = coded;
    @(negedge clk);
    setup_upd = 1'b0;
  endtask

  task automatic add_rule(input int rule, input int profile, input logic [63:0] src,
                          input logic [63:0] dst, input bit version = 1'b0);
    logic [DNB_RT_DATA_W-1:0] word;
    word = '0;
    word[DNB_RT_IN_USE] = 1'b1;
    word[DNB_RT_VERSION] = version;
    word[DNB_RT_PROFILE+:2] = 2'(profile);
    word[DNB_RT_ENTRIES+:10] = 10'(field_count(src) * field_count(dst));
    word[DNB_RT_SRC+:10] = encoding(src);
    word[DNB_RT_DST+:10] = encoding(dst);
    rt_word[rule] = word;
    pulse_upd(rule, word_coded(word));
  endtask

  // Active bank: source layer 0 four ranges, source layer 1 one, destination
  // layer 0 two. The new tables start as a copy of it.
  task automatic set_bank(input logic bank);
    for (int table_id = 0; table_id < 4; table_id++) begin
      for (int slot = 0; slot < 64; slot++) begin
        tab_valid[bank][table_id][slot] = 1'b0;
        tab_lo[bank][table_id][slot]    = '0;
        tab_hi[bank][table_id][slot]    = '0;
      end
    end
    for (int slot = 0; slot < 4; slot++) begin
      tab_valid[bank][0][slot] = 1'b1;
      tab_lo[bank][0][slot]    = 16'(100 * slot);
      tab_hi[bank][0][slot]    = 16'(100 * slot + 99);
    end
    tab_valid[bank][1][0] = 1'b1;
    tab_lo[bank][1][0]    = 16'd5000;
    tab_hi[bank][1][0]    = 16'd5999;
    for (int slot = 0; slot < 2; slot++) begin
      tab_valid[bank][2][slot] = 1'b1;
      tab_lo[bank][2][slot]    = 16'(1000 * slot + 1000);
      tab_hi[bank][2][slot]    = 16'(1000 * slot + 1999);
    end
  endtask

  task automatic new_tables_from_active();
    for (int table_id = 0; table_id < 4; table_id++) begin
      new_count[table_id] = 0;
      for (int slot = 0; slot < 64; slot++) begin
        new_lo[table_id][slot] = tab_lo[model_phase][table_id][slot];
        new_hi[table_id][slot] = tab_hi[model_phase][table_id][slot];
        if (tab_valid[model_phase][table_id][slot]) new_count[table_id] = slot + 1;
      end
    end
  endtask

  task automatic setup_world();
    foreach (rt_word[rule]) begin
      rt_word[rule] = '0;
      rt_bad[rule]  = 1'b0;
    end
    set_bank(model_phase);
    set_bank(!model_phase);
    for (int bank = 0; bank < 2; bank++) begin
      for (int table_id = 0; table_id < 4; table_id++) begin
        for (int slot = 0; slot < 64; slot++) begin
          flop_bad[bank][table_id][slot] = 1'b0;
          copy_bad[bank][table_id][slot] = 1'b0;
        end
      end
    end
    for (int table_id = 0; table_id < 4; table_id++) begin
      for (int slot = 0; slot < 64; slot++) begin
        tab_valid[!model_phase][table_id][slot] = 1'b0;
      end
    end
    mem.delete();
    mem_second.delete();
    read_count.delete();
    read_fail_at.delete();
    op_fail.delete();
    place_fail_at     = 0;
    place_fail_status = DNB_CS_OK;
    place_fail_hard   = 1'b0;
    flip_ok_plan      = 1'b1;
    ue_rs_free_ipv4   = 11'd500;
    ue_rs_free_ipv6   = 11'd200;
    ue_rs_free_egress = 11'd300;

    // Rules in use
    add_rule(10, DNB_PROF_IPV4, pf(DNB_PM_CODED, 100, 199, 0, 2), pf(DNB_PM_ANY));
    add_rule(11, DNB_PROF_IPV4, pf(DNB_PM_RANGE, 1, 6), pf(DNB_PM_CODED, 1000, 1999, 0, 1), 1'b1);
    add_rule(20, DNB_PROF_IPV6, pf(DNB_PM_CODED, 0, 99, 0, 1), pf(DNB_PM_ANY));
    add_rule(30, DNB_PROF_EGRESS, pf(DNB_PM_ANY), pf(DNB_PM_RANGE, 80, 80));
    add_rule(40, DNB_PROF_IPV4, pf(DNB_PM_CODED, 5000, 5999, 1, 1), pf(DNB_PM_ANY));
    for (int rule = 50; rule < 54; rule++) begin
      add_rule(rule, DNB_PROF_IPV4, pf(DNB_PM_RANGE, 10 * rule, 10 * rule + 5), pf(DNB_PM_ANY));
    end
    new_tables_from_active();

    // Source layer 0 slot 1 narrows, so rule 10 must be listed
    new_hi[0][1] = 16'd149;
    new_lo[0][2] = 16'd150;
  endtask

  // The buffer image: tables in records 0 to 7, the list from record 8
  task automatic write_buffer(input entry_t list[$]);
    logic [1023:0] record;
    for (int record_index = 0; record_index < 8; record_index++) begin
      record = '0;
      for (int slot = 0; slot < 32; slot++) begin
        int table_id;
        int table_slot;
        table_id   = record_index / 2;
        table_slot = (record_index % 2) * 32 + slot;
        record[32*slot+:16]    = new_lo[table_id][table_slot];
        record[32*slot+16+:16] = new_hi[table_id][table_slot];
      end
      mem[BUF_BASE+128*record_index] = record;
    end
    for (int index = 0; index < (list.size() + 3) / 4 * 4; index++) begin
      longint address;
      address = BUF_BASE + 1024 + 128 * (index / 4);
      if (!mem.exists(address)) mem[address] = '0;
      if (index < list.size()) begin
        record                        = mem[address];
        record[256*(index%4)+:64]     = list[index].e0 | 64'(list[index].rule);
        record[256*(index%4)+64+:64]  = list[index].src;
        record[256*(index%4)+128+:64] = list[index].dst;
        record[256*(index%4)+192+:64] = list[index].e3;
        mem[address]                  = record;
      end else begin
        // Entries past LIST_LEN in the last record are ignored
        record = mem[address];
        record[256*(index%4)+:256] = {4{64'hDEAD_BEEF_0BAD_F00D}};
        mem[address] = record;
      end
    end
  endtask

  function automatic entry_t entry(input int rule, input logic [63:0] src, input logic [63:0] dst);
    entry_t item;
    item.rule = rule;
    item.e0   = '0;
    item.src  = src;
    item.dst  = dst;
    item.e3   = '0;
    return item;
  endfunction

  function automatic logic [1023:0] record_of(input int list_len, input logic [63:0] w0_extra = '0,
                                              input int count_override = -1,
                                              input logic [1023:0] extra = '0);
    logic [1023:0] cmd;
    cmd = extra;
    cmd[DNB_CMDF_OPCODE+:4] = DNB_CMD_REENCODE;
    cmd[DNB_CMDF_TAG+:16] = 16'hA5C3;
    cmd[0+:64] = cmd[0+:64] | w0_extra;
    cmd[DNB_CMDF_RE_BUF+:40] = 40'(BUF_BASE);
    for (int table_id = 0; table_id < 4; table_id++) begin
      cmd[DNB_CMDF_RE_COUNT+8*table_id+:7] = 7'(new_count[table_id]);
    end
    if (count_override >= 0) cmd[DNB_CMDF_RE_COUNT+:7] = 7'(count_override);
    cmd[DNB_CMDF_RE_LIST_LEN+:11] = 11'(list_len);
    return cmd;
  endfunction

  // ===========================================================================
  // Reference: the command as section 8.7 gives it
  // ===========================================================================
  typedef struct {
    logic [3:0] status;
    logic [7:0] reason;
    int         entries;
    int         moves;
    bit         hard;
    bit         flipped;
    bit         loaded;
    string      ops[$];
  } result_t;

  function automatic bit read_fails(input longint address, inout int counts[longint]);
    counts[address] = counts.exists(address) ? counts[address] + 1 : 1;
    return read_fail_at.exists(address) && read_fail_at[address] == counts[address];
  endfunction

  // An entry read by checks 9 and 10 whose copy cannot stand in for it
  function automatic bit both_bad(input logic bank, input int table_id, input int slot);
    return flop_bad[bank][table_id][slot] && copy_bad[bank][table_id][slot];
  endfunction

  function automatic result_t predict(input logic [1023:0] cmd);
    result_t result;
    int counts[longint];
    bit listed[int];
    bit new_version[int];
    bit placed[int];
    bit committed[int];
    int list_len;
    int sums[3];
    int places;
    logic [15:0] load_lo[4][64];
    logic [15:0] load_hi[4][64];
    bit load_valid[4][64];
    bit failed;

    result.status  = DNB_CS_OK;
    result.reason  = DNB_CR_NONE;
    result.entries = 0;
    result.moves   = 0;
    result.hard    = 1'b0;
    result.flipped = 1'b0;
    result.loaded  = 1'b0;
    sums           = '{0, 0, 0};
    places         = 0;
    failed         = 1'b0;
    list_len       = cmd[DNB_CMDF_RE_LIST_LEN+:11];

    // Check 1
    if ((cmd[0+:64] & DNB_RE_W0_RSVD) != 0 || (cmd[64+:64] & DNB_RE_W1_RSVD) != 0 ||
        (cmd[128+:64] & DNB_RE_W2_RSVD) != 0 || cmd[1023:192] != 0) begin
      result.status = DNB_CS_MALFORMED;
      result.reason = DNB_CR_RESERVED;
      return result;
    end
    for (int table_id = 0; table_id < 4; table_id++) begin
      if (cmd[DNB_CMDF_RE_COUNT+8*table_id+:7] > 64) result.reason = DNB_CR_SIZE;
    end
    if (list_len > 1024) result.reason = DNB_CR_SIZE;
    if (result.reason != DNB_CR_NONE) begin
      result.status = DNB_CS_MALFORMED;
      return result;
    end

    // Check 2 while the tables load, record by record
    for (int record_index = 0; record_index < 8; record_index++) begin
      longint address;
      address = BUF_BASE + 128 * record_index;
      if (read_fails(address, counts)) begin
        result.status = DNB_CS_BUS_ERROR;
        return result;
      end
      for (int slot = 0; slot < 32; slot++) begin
        int table_id;
        int table_slot;
        logic [31:0] word;
        bit valid;
        table_id                         = record_index / 2;
        table_slot                       = (record_index % 2) * 32 + slot;
        word                             = mem[address][32*slot+:32];
        valid                            = table_slot < cmd[DNB_CMDF_RE_COUNT+8*table_id+:7];
        load_valid[table_id][table_slot] = valid;
        load_lo[table_id][table_slot]    = valid ? word[15:0] : '0;
        load_hi[table_id][table_slot]    = valid ? word[31:16] : '0;
        if (valid && (word[15:0] > word[31:16] ||
                      (table_slot > 0 && word[15:0] <= load_hi[table_id][table_slot-1]))) begin
          result.status = DNB_CS_MALFORMED;
          result.reason = DNB_CR_TABLE_ORDER;
          return result;
        end
      end
    end
    result.loaded = 1'b1;

    // Checks 3 to 9, entry by entry
    for (int index = 0; index < list_len; index++) begin
      longint address;
      logic [255:0] item;
      logic [63:0] fields[2];
      logic [DNB_RT_DATA_W-1:0] word;
      int rule;
      int profile;
      address = BUF_BASE + 1024 + 128 * (index / 4);
      if (index % 4 == 0 && read_fails(address, counts)) begin
        result.status = DNB_CS_BUS_ERROR;
        return result;
      end
      item      = mem[address][256*(index%4)+:256];
      fields[0] = item[64+:64];
      fields[1] = item[128+:64];
      rule      = item[9:0];
      if ((item[0+:64] & DNB_REL_E0_RSVD) != 0 || (fields[0] & DNB_PF_RSVD) != 0 ||
          (fields[1] & DNB_PF_RSVD) != 0 || item[192+:64] != 0) begin
        result.status = DNB_CS_MALFORMED;
        result.reason = DNB_CR_RESERVED;
        return result;
      end
      if (rt_bad[rule]) begin
        result.status = DNB_CS_UNCORRECTABLE;
        return result;
      end
      word    = rt_word[rule];
      profile = word[DNB_RT_PROFILE+:2];
      if (!word[DNB_RT_IN_USE]) result.reason = DNB_CR_LIST_UNKNOWN;
      else if (listed.exists(rule)) result.reason = DNB_CR_LIST_REPEAT;
      else if (fields[0][33:32] == 3 || fields[1][33:32] == 3) result.reason = DNB_CR_FIELD_MODE;
      else begin
        foreach (fields[side]) begin
          if (result.reason == DNB_CR_NONE && fields[side][33:32] != DNB_PM_ANY &&
              fields[side][15:0] > fields[side][31:16]) begin
            result.reason = DNB_CR_RANGE_ORDER;
          end
        end
        foreach (fields[side]) begin
          if (result.reason == DNB_CR_NONE && fields[side][33:32] == DNB_PM_CODED &&
              profile == DNB_PROF_IPV6 && fields[side][36]) begin
            result.reason = DNB_CR_LAYER;
          end
        end
        foreach (fields[side]) begin
          if (result.reason == DNB_CR_NONE && fields[side][33:32] == DNB_PM_CODED &&
              (fields[side][46:40] == 0 || fields[side][46:40] > 64)) begin
            result.reason = DNB_CR_CODE;
          end
        end
        foreach (fields[side]) begin
          int table_id;
          int slot;
          table_id = 2 * side + fields[side][36];
          slot     = fields[side][46:40] - 1;
          if (result.reason == DNB_CR_NONE && fields[side][33:32] == DNB_PM_CODED &&
              both_bad(!model_phase, table_id, slot)) begin
            result.status = DNB_CS_UNCORRECTABLE;
            return result;
          end
          if (result.reason == DNB_CR_NONE && fields[side][33:32] == DNB_PM_CODED &&
              !(load_valid[table_id][slot] && load_lo[table_id][slot] == fields[side][15:0] &&
                load_hi[table_id][slot] == fields[side][31:16])) begin
            result.reason = DNB_CR_CODE_TABLE;
          end
        end
      end
      if (result.reason != DNB_CR_NONE) begin
        result.status = DNB_CS_MALFORMED;
        return result;
      end
      listed[rule]      = 1'b1;
      new_version[rule] = !word[DNB_RT_VERSION];
      if (profile < 3) sums[profile] += field_count(fields[0]) * field_count(fields[1]);
    end

    // Check 10, rules that must be listed, in rule ID order
    for (int rule = 0; rule < RULES; rule++) begin
      logic [DNB_RT_DATA_W-1:0] word;
      if (listed.exists(rule) || !word_coded(rt_word[rule])) continue;
      if (rt_bad[rule]) begin
        result.status = DNB_CS_UNCORRECTABLE;
        return result;
      end
      word = rt_word[rule];
      for (int side = 0; side < 2; side++) begin
        logic [9:0] code;
        int table_id;
        int slot;
        code = word[(side?DNB_RT_DST : DNB_RT_SRC)+:10];
        if (code[1:0] != DNB_PM_CODED) continue;
        table_id = 2 * side + code[DNB_RTF_LAYER];
        slot     = code[DNB_RTF_CODE+:7] - 1;
        if (both_bad(model_phase, table_id, slot) || both_bad(!model_phase, table_id, slot)) begin
          result.status = DNB_CS_UNCORRECTABLE;
          return result;
        end
        if (tab_valid[model_phase][table_id][slot] != load_valid[table_id][slot] ||
            tab_lo[model_phase][table_id][slot] != load_lo[table_id][slot] ||
            tab_hi[model_phase][table_id][slot] != load_hi[table_id][slot]) begin
          result.status = DNB_CS_MALFORMED;
          result.reason = DNB_CR_LIST_MISSING;
          return result;
        end
      end
    end

    // Check 11
    if (sums[0] > ue_rs_free_ipv4 || sums[1] > ue_rs_free_ipv6 || sums[2] > ue_rs_free_egress) begin
      result.status = DNB_CS_TABLE_FULL;
      return result;
    end

    // Step 4 on the list as read the second time, with check 15 on each
    // entry before its PLACE and on the whole list after the last
    for (int index = 0; index < list_len && !failed; index++) begin
      longint address;
      logic [255:0] item;
      int rule;
      logic [3:0] status;
      string key;
      address = BUF_BASE + 1024 + 128 * (index / 4);
      if (index % 4 == 0 && read_fails(address, counts)) begin
        result.status = DNB_CS_BUS_ERROR;
        failed = 1'b1;
        break;
      end
      item = mem_second.exists(address) ? mem_second[address][256*(index%4)+:256] :
          mem[address][256*(index%4)+:256];
      rule = item[9:0];
      if (!listed.exists(rule) || placed.exists(rule)) begin
        result.status = DNB_CS_MALFORMED;
        result.reason = DNB_CR_LIST_CHANGED;
        failed = 1'b1;
        break;
      end
      places++;
      placed[rule] = 1'b1;
      result.ops.push_back(op_text(
                           DNB_RS_OP_PLACE, rule, 1'b0, model_phase, item[64+:64], item[128+:64],
                           places == 1));
      result.moves += moves_of(rule);
      key = $sformatf("PLACE %0d", rule);
      status = op_fail.exists(key) ? op_fail[key] : DNB_CS_OK;
      if (places == place_fail_at) begin
        status      = place_fail_status;
        result.hard = place_fail_hard;
      end
      if (status != DNB_CS_OK) begin
        result.status = status;
        failed = 1'b1;
      end else begin
        committed[rule] = 1'b1;
        result.entries += field_count(item[64+:64]) * field_count(item[128+:64]);
      end
    end

    if (!failed) begin
      for (int index = 0; index < list_len; index++) begin
        longint address;
        address = BUF_BASE + 1024 + 128 * (index / 4);
        if (mem_second.exists(address) &&
            mem_second[address][256*(index%4)+:256] !== mem[address][256*(index%4)+:256]) begin
          result.status = DNB_CS_MALFORMED;
          result.reason = DNB_CR_LIST_CHANGED;
          failed = 1'b1;
        end
      end
    end

    // Step 5
    if (!failed) begin
      result.ops.push_back(flip_ok_plan ? "FLIP" : "FLIP FAILED");
      if (!flip_ok_plan) begin
        result.status = DNB_CS_UNCORRECTABLE;
        failed = 1'b1;
      end
    end

    // Rollback, or step 6
    if (failed) begin
      result.entries = 0;
      foreach (committed[rule]) begin
        result.ops.push_back(op_text(DNB_RS_OP_RETIRE, rule, new_version[rule], 0, 0, 0));
      end
      foreach (placed[rule]) begin
        result.ops.push_back(op_text(DNB_RS_OP_UNPIN, rule, !new_version[rule], 0, 0, 0));
      end
    end else begin
      result.flipped = 1'b1;
      foreach (listed[rule]) begin
        result.ops.push_back(op_text(DNB_RS_OP_RETIRE, rule, !new_version[rule], 0, 0, 0));
        if (op_fail.exists($sformatf("RETIRE %0d", rule))) result.status = DNB_CS_UNCORRECTABLE;
      end
      foreach (listed[rule]) begin
        result.ops.push_back(op_text(DNB_RS_OP_UNPIN, rule, new_version[rule], 0, 0, 0));
        result.ops.push_back(op_text(DNB_RS_OP_SETTLE, rule, 0, 0, 0, 0));
        if (op_fail.exists(
                $sformatf("UNPIN %0d", rule)
            ) || op_fail.exists(
                $sformatf("SETTLE %0d", rule)
            ) || rt_bad[rule]) begin
          result.status = DNB_CS_UNCORRECTABLE;
        end
      end
    end

    // Marks that the scrubber reads while operations run
    expect_listed.delete();
    expect_version.delete();
    sc_ids.delete();
    foreach (listed[rule]) begin
      expect_listed[rule]  = 1'b1;
      expect_version[rule] = new_version[rule];
      sc_ids.push_back(rule);
    end
    sc_ids.push_back(40);
    sc_ids.push_back(53);
    return result;
  endfunction

  // ===========================================================================
  // Operation order, with the order inside a pass left free
  // ===========================================================================
  // A run of RETIREs, of UNPINs, or of UNPIN and SETTLE pairs of one rule is
  // compared as a sorted set, because a pass may walk its rules in any order.
  function automatic void normalize(input string ops[$], output string out[$]);
    string run[$];
    string run_kind;
    string kind;
    string item;
    out.delete();
    run_kind = "";
    for (int index = 0; index <= ops.size(); index++) begin
      if (index == ops.size()) begin
        kind = "END";
      end else begin
        string first;
        string rule;
        int space;
        item  = ops[index];
        space = 0;
        while (space < item.len() && item[space] != " ") space++;
        first = item.substr(0, space - 1);
        kind  = first;
        if (first == "UNPIN" && index + 1 < ops.size()) begin
          string next;
          next = ops[index+1];
          rule = item.substr(space + 1, item.len() - 1);
          // "UNPIN r vN" followed by "SETTLE r"
          for (int at = 0; at < rule.len(); at++) begin
            if (rule[at] == " ") begin
              if (next == $sformatf("SETTLE %s", rule.substr(0, at - 1))) begin
                kind = "PAIR";
                item = $sformatf("PAIR %s", rule);
                index++;
              end
              break;
            end
          end
        end
      end
      if (kind != run_kind || kind == "PLACE" || kind == "FLIP" || kind == "END") begin
        if (run.size() > 0) begin
          string joined;
          run.sort();
          joined = run_kind;
          foreach (run[at]) joined = {joined, " | ", run[at]};
          out.push_back(joined);
          run.delete();
        end
        run_kind = kind;
      end
      if (kind != "END") run.push_back(item);
    end
  endfunction

  // ===========================================================================
  // One command
  // ===========================================================================
  logic [3:0] seen_status;
  logic [7:0] seen_reason;
  int seen_entries;
  int seen_moves;
  bit seen_hard;

  // A sequencer that hangs ends the run at the cycle watchdog, so that the
  // hang counts as a failure and not as a wall-clock time-out
  task automatic watchdog_fatal(input string what);
    $fatal(1, "TEST FAILED: tb_rs watchdog, %s within %0d cycles", what, WATCHDOG);
  endtask

  task automatic issue(input logic [1023:0] cmd);
    int cycles;
    @(negedge clk);
    hu_ue_cmd       = cmd;
    hu_rs_cmd_valid = 1'b1;
    cycles          = 0;
    do begin
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG) watchdog_fatal("command not taken");
    end while (!rs_hu_cmd_ready);
    @(negedge clk);
    hu_rs_cmd_valid = 1'b0;
    hu_ue_cmd       = {16{64'hFFFF_FFFF_FFFF_FFFF}};
  endtask

  task automatic complete();
    int cycles;
    cycles = 0;
    while (!rs_hu_cpl_valid) begin
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG) watchdog_fatal("no completion");
    end
    repeat ($urandom_range(0, 3)) @(negedge clk);
    @(negedge clk);
    hu_ue_cpl_ready = 1'b1;
    @(posedge clk);
    seen_status  = rs_hu_cpl_status;
    seen_reason  = rs_hu_cpl_reason;
    seen_entries = rs_hu_cpl_entries;
    seen_moves   = rs_hu_cpl_moves;
    seen_hard    = rs_hu_hard_fault;
    @(negedge clk);
    hu_ue_cpl_ready = 1'b0;
    if (rs_hu_hard_fault) fail("hard fault pulse after the completion handshake");
  endtask

  task automatic run_case(input string name, input logic [1023:0] cmd);
    result_t want;
    string want_ops[$];
    string seen_ops[$];
    logic start_phase;
    int errors_before;

    cases++;
    errors_before = errors;
    start_phase   = model_phase;
    want          = predict(cmd);
    oplog.delete();
    reads.delete();
    read_count.delete();
    table_writes = 0;
    places_seen  = 0;
    sc_check_en  = 1'b1;

    issue(cmd);
    complete();
    sc_check_en = 1'b0;

    if (seen_status !== want.status || seen_reason !== want.reason) begin
      fail($sformatf(
           "%s: status %0d reason %0d, expected %0d reason %0d",
           name,
           seen_status,
           seen_reason,
           want.status,
           want.reason
           ));
    end
    if (seen_entries != want.entries || seen_moves != want.moves) begin
      fail($sformatf(
           "%s: entries %0d moves %0d, expected %0d and %0d",
           name,
           seen_entries,
           seen_moves,
           want.entries,
           want.moves
           ));
    end
    if (seen_hard != want.hard) begin
      fail($sformatf("%s: hard fault %0d, expected %0d", name, seen_hard, want.hard));
    end
    if (model_phase !== (start_phase ^ want.flipped)) begin
      fail($sformatf(
           "%s: phase %0d after the command, started in %0d", name, model_phase, start_phase));
    end

    normalize(want.ops, want_ops);
    normalize(oplog, seen_ops);
    if (want_ops != seen_ops) begin
      fail($sformatf("%s: operations differ", name));
      foreach (want_ops[index]) $display("  expected %s", want_ops[index]);
      foreach (seen_ops[index]) $display("  seen     %s", seen_ops[index]);
    end

    // The new tables sit in the bank that was idle, whole once loaded
    if (want.loaded) begin
      for (int table_id = 0; table_id < 4; table_id++) begin
        for (int slot = 0; slot < 64; slot++) begin
          bit valid;
          valid = slot < cmd[DNB_CMDF_RE_COUNT+8*table_id+:7];
          if (tab_valid[!start_phase][table_id][slot] !== valid ||
              tab_lo[!start_phase][table_id][slot] !== (valid ? new_lo[table_id][slot] : 16'd0) ||
              tab_hi[!start_phase][table_id][slot] !== (valid ? new_hi[table_id][slot] : 16'd0)) begin
            fail($sformatf("%s: new table %0d slot %0d not loaded", name, table_id, slot));
          end
        end
      end
    end
    if (want.status == DNB_CS_MALFORMED &&
        (want.reason == DNB_CR_RESERVED || want.reason == DNB_CR_SIZE) && !want.loaded) begin
      if (reads.size() != 0 || table_writes != 0) begin
        fail($sformatf(
             "%s: refused record read %0d records and wrote %0d slots",
             name,
             reads.size(),
             table_writes
             ));
      end
    end

    $display("%s: %s, status %0d reason %0d entries %0d moves %0d, %0d operations", name,
             errors == errors_before ? "passed" : "FAILED", seen_status, seen_reason, seen_entries,
             seen_moves, oplog.size());
  endtask

  // ===========================================================================
  // Cases
  // ===========================================================================
  entry_t list[$];

  function automatic entry_t r10_new();
    return entry(10, pf(DNB_PM_CODED, 100, 149, 0, 2), pf(DNB_PM_ANY));
  endfunction

  function automatic entry_t r11_new();
    return entry(11, pf(DNB_PM_RANGE, 1, 6), pf(DNB_PM_CODED, 1000, 1999, 0, 1));
  endfunction

  function automatic entry_t r30_new();
    return entry(30, pf(DNB_PM_RANGE, 1, 65534), pf(DNB_PM_ANY));
  endfunction

  task automatic base_list();
    list.delete();
    list.push_back(r10_new());
    list.push_back(r11_new());
    list.push_back(r30_new());
  endtask

  task automatic fresh();
    setup_world();
    base_list();
  endtask

  task automatic case_ok();
    fresh();
    write_buffer(list);
    run_case("ok_three_rules", record_of(list.size()));

    fresh();
    list.push_back(entry(20, pf(DNB_PM_CODED, 0, 99, 0, 1), pf(DNB_PM_RANGE, 443, 443)));
    write_buffer(list);
    run_case("ok_four_rules", record_of(list.size()));

    fresh();
    list.delete();
    list.push_back(r30_new());
    list.push_back(r10_new());
    write_buffer(list);
    run_case("ok_two_rules", record_of(list.size()));

    // Six entries, so the list takes two records
    fresh();
    for (int rule = 50; rule < 53; rule++) begin
      list.push_back(entry(rule, pf(DNB_PM_RANGE, rule, 2 * rule), pf(DNB_PM_RANGE, 7, 9)));
    end
    write_buffer(list);
    run_case("ok_two_records", record_of(list.size()));

    // No list: the tables change no coded rule
    setup_world();
    new_tables_from_active();
    new_lo[3][0] = 16'd7;
    new_hi[3][0] = 16'd9;
    new_count[3] = 1;
    list.delete();
    write_buffer(list);
    run_case("ok_empty_list", record_of(0));
  endtask

  task automatic case_record();
    fresh();
    write_buffer(list);
    run_case("record_reserved", record_of(list.size(), 64'h0000_0000_0000_0100));
    run_case("record_tail_reserved", record_of(list.size(), '0, -1, {1'b1, 1023'd0}));
    run_case("layer_count_size", record_of(list.size(), '0, 65));
    run_case("list_len_size", record_of(1025));
  endtask

  task automatic case_table_order();
    fresh();
    new_lo[2][1] = 16'd1999;
    write_buffer(list);
    run_case("table_order_overlap", record_of(list.size()));

    fresh();
    new_lo[1][0] = 16'd6000;
    new_hi[1][0] = 16'd5999;
    write_buffer(list);
    run_case("table_order_bounds", record_of(list.size()));
  endtask

  task automatic case_entries();
    entry_t item;

    fresh();
    list[1].e3 = 64'd1;
    write_buffer(list);
    run_case("entry_reserved", record_of(list.size()));

    fresh();
    list[2].e0 = 64'h400;
    write_buffer(list);
    run_case("entry_rule_reserved", record_of(list.size()));

    fresh();
    list[0].src[47] = 1'b1;
    write_buffer(list);
    run_case("entry_field_reserved", record_of(list.size()));

    fresh();
    rt_bad[11] = 1'b1;
    write_buffer(list);
    run_case("entry_uncorrectable", record_of(list.size()));

    fresh();
    list.push_back(entry(500, pf(DNB_PM_ANY), pf(DNB_PM_ANY)));
    write_buffer(list);
    run_case("list_unknown", record_of(list.size()));

    fresh();
    list.push_back(r11_new());
    write_buffer(list);
    run_case("list_repeat", record_of(list.size()));

    fresh();
    list[1].dst = pf(3);
    write_buffer(list);
    run_case("field_mode", record_of(list.size()));

    fresh();
    list[2].src = pf(DNB_PM_RANGE, 9, 8);
    write_buffer(list);
    run_case("range_order", record_of(list.size()));

    fresh();
    list.push_back(entry(20, pf(DNB_PM_CODED, 5000, 5999, 1, 1), pf(DNB_PM_ANY)));
    write_buffer(list);
    run_case("layer", record_of(list.size()));

    fresh();
    list[0].src = pf(DNB_PM_CODED, 100, 149, 0, 65);
    write_buffer(list);
    run_case("code_above", record_of(list.size()));

    fresh();
    list[0].src = pf(DNB_PM_CODED, 100, 149, 0, 0);
    write_buffer(list);
    run_case("code_zero", record_of(list.size()));

    fresh();
    list[0].src = pf(DNB_PM_CODED, 100, 150, 0, 2);
    write_buffer(list);
    run_case("code_table", record_of(list.size()));

    fresh();
    list[1].dst = pf(DNB_PM_CODED, 1000, 1999, 0, 5);
    write_buffer(list);
    run_case("code_table_invalid", record_of(list.size()));

    // Rule 10 changes and is left out
    fresh();
    list.delete(0);
    write_buffer(list);
    run_case("list_missing", record_of(list.size()));

    // Rule 40, coded in source layer 1, changes with its slot
    fresh();
    new_hi[1][0] = 16'd5998;
    write_buffer(list);
    run_case("list_missing_layer1", record_of(list.size()));

    fresh();
    rt_bad[40] = 1'b1;
    write_buffer(list);
    run_case("sweep_uncorrectable", record_of(list.size()));
  endtask

  // Code table entries with a parity error, read by checks 9 and 10. A good
  // backing copy stands in for the entry, and two bad copies refuse the
  // command before anything is placed.
  task automatic run_upset_case(input string name, input bit expect_copy);
    int reads_before;
    reads_before = copy_reads;
    write_buffer(list);
    run_case(name, record_of(list.size()));
    if (expect_copy && copy_reads == reads_before) begin
      fail($sformatf("%s: no backing copy read", name));
    end
  endtask

  task automatic case_code_upsets();
    // Rule 40 is coded in source layer 1 and not listed
    fresh();
    flop_bad[model_phase][1][0] = 1'b1;
    run_upset_case("sweep_active_upset", 1'b1);

    fresh();
    flop_bad[model_phase][1][0] = 1'b1;
    copy_bad[model_phase][1][0] = 1'b1;
    run_upset_case("sweep_active_both_bad", 1'b1);

    // A copy with a double-bit error is not read while the entry is good
    fresh();
    copy_bad[model_phase][1][0] = 1'b1;
    run_upset_case("sweep_active_copy_bad_only", 1'b0);

    // Rule 20 is coded in source layer 0 slot 0, which the idle bank also holds
    fresh();
    flop_bad[!model_phase][0][0] = 1'b1;
    run_upset_case("sweep_idle_upset", 1'b1);

    fresh();
    flop_bad[!model_phase][0][0] = 1'b1;
    copy_bad[!model_phase][0][0] = 1'b1;
    run_upset_case("sweep_idle_both_bad", 1'b1);

    // Rule 10 is listed with code 2 in source layer 0
    fresh();
    flop_bad[!model_phase][0][1] = 1'b1;
    run_upset_case("list_idle_upset", 1'b1);

    fresh();
    flop_bad[!model_phase][0][1] = 1'b1;
    copy_bad[!model_phase][0][1] = 1'b1;
    run_upset_case("list_idle_both_bad", 1'b1);

    // Rule 11 is listed with code 1 in destination layer 0, after rule 10's
    // source field, which now fails CODE_TABLE first
    fresh();
    flop_bad[!model_phase][2][0] = 1'b1;
    copy_bad[!model_phase][2][0] = 1'b1;
    list[0].src = pf(DNB_PM_CODED, 100, 150, 0, 2);
    run_upset_case("list_code_table_first", 1'b0);

    // Rule 60 is coded in both fields. Its source field changes, and its
    // destination entry is bad in both copies, so LIST_MISSING comes first.
    fresh();
    add_rule(60, DNB_PROF_IPV4, pf(DNB_PM_CODED, 200, 299, 0, 3), pf(DNB_PM_CODED, 2000, 2999, 0, 2));
    flop_bad[model_phase][2][1] = 1'b1;
    copy_bad[model_phase][2][1] = 1'b1;
    run_upset_case("sweep_missing_first", 1'b0);

    // Source entry bad in both copies, destination changed
    fresh();
    add_rule(60, DNB_PROF_IPV4, pf(DNB_PM_CODED, 300, 399, 0, 4), pf(DNB_PM_CODED, 2000, 2999, 0, 2));
    new_hi[2][1] = 16'd2998;
    flop_bad[model_phase][0][3] = 1'b1;
    copy_bad[model_phase][0][3] = 1'b1;
    run_upset_case("sweep_uncorrectable_first", 1'b1);

    // Upsets in every entry that the checks read, all with good copies
    fresh();
    add_rule(60, DNB_PROF_IPV4, pf(DNB_PM_CODED, 300, 399, 0, 4), pf(DNB_PM_CODED, 2000, 2999, 0, 2));
    for (int bank = 0; bank < 2; bank++) begin
      for (int table_id = 0; table_id < 4; table_id++) begin
        for (int slot = 0; slot < 64; slot++) begin
          flop_bad[bank][table_id][slot] = 1'b1;
        end
      end
    end
    run_upset_case("every_entry_upset", 1'b1);
  endtask

  task automatic case_failures();
    fresh();
    ue_rs_free_egress = 11'd29;
    write_buffer(list);
    run_case("table_full", record_of(list.size()));

    fresh();
    place_fail_at     = 2;
    place_fail_status = DNB_CS_NO_SLOT;
    write_buffer(list);
    run_case("no_slot_second", record_of(list.size()));

    fresh();
    place_fail_at     = 1;
    place_fail_status = DNB_CS_UNCORRECTABLE;
    place_fail_hard   = 1'b1;
    write_buffer(list);
    run_case("place_hard_fault", record_of(list.size()));

    // The second list record fails on its second read, in step 4
    fresh();
    list.push_back(entry(50, pf(DNB_PM_RANGE, 3, 3), pf(DNB_PM_ANY)));
    list.push_back(entry(51, pf(DNB_PM_RANGE, 0, 1023), pf(DNB_PM_ANY)));
    write_buffer(list);
    read_fail_at[BUF_BASE+1024+128] = 2;
    run_case("bus_error_place_list", record_of(list.size()));

    fresh();
    write_buffer(list);
    read_fail_at[BUF_BASE+1024] = 1;
    run_case("bus_error_check_list", record_of(list.size()));

    fresh();
    write_buffer(list);
    read_fail_at[BUF_BASE+128*5] = 1;
    run_case("bus_error_table", record_of(list.size()));

    fresh();
    flip_ok_plan = 1'b0;
    write_buffer(list);
    run_case("flip_failed", record_of(list.size()));

    fresh();
    op_fail["SETTLE 11"] = DNB_CS_UNCORRECTABLE;
    write_buffer(list);
    run_case("settle_uncorrectable", record_of(list.size()));

    fresh();
    op_fail["RETIRE 30"] = DNB_CS_UNCORRECTABLE;
    op_fail["UNPIN 10"]  = DNB_CS_UNCORRECTABLE;
    write_buffer(list);
    run_case("retire_unpin_uncorrectable", record_of(list.size()));
  endtask

  // The list rewritten between its two reads. The entry words of list index
  // i within its record are replaced in the second image.
  task automatic rewrite_entry(input int index, input entry_t item);
    longint address;
    logic [1023:0] record;
    address = BUF_BASE + 1024 + 128 * (index / 4);
    record = mem_second.exists(address) ? mem_second[address] : mem[address];
    record[256*(index%4)+:64] = item.e0 | 64'(item.rule);
    record[256*(index%4)+64+:64] = item.src;
    record[256*(index%4)+128+:64] = item.dst;
    record[256*(index%4)+192+:64] = item.e3;
    mem_second[address] = record;
  endtask

  task automatic case_list_changed();
    entry_t item;

    // A field of the second entry, found by the CRC after the last PLACE
    fresh();
    write_buffer(list);
    item = list[1];
    item.dst = pf(DNB_PM_RANGE, 1000, 1999);
    rewrite_entry(1, item);
    run_case("list_changed_field", record_of(list.size()));

    // The rule of the second entry turned into a rule that is not listed,
    // refused before its PLACE
    fresh();
    write_buffer(list);
    item = list[1];
    item.rule = 20;
    rewrite_entry(1, item);
    run_case("list_changed_unlisted", record_of(list.size()));

    // The first entry named again by the last
    fresh();
    write_buffer(list);
    rewrite_entry(2, list[0]);
    run_case("list_changed_repeat", record_of(list.size()));

    // The first entry's rule changed on its first record, so nothing is placed
    fresh();
    write_buffer(list);
    item = list[0];
    item.rule = 53;
    rewrite_entry(0, item);
    run_case("list_changed_first", record_of(list.size()));

    // Two entries swapped: every PLACE is of a listed rule, the CRC differs
    fresh();
    write_buffer(list);
    rewrite_entry(0, list[1]);
    rewrite_entry(1, list[0]);
    run_case("list_changed_swap", record_of(list.size()));

    // E3, checked as zero by the first read, set in the second
    fresh();
    write_buffer(list);
    item = list[2];
    item.e3 = 64'h8000_0000_0000_0000;
    rewrite_entry(2, item);
    run_case("list_changed_e3", record_of(list.size()));

    // One bit of the second list record
    fresh();
    for (int rule = 50; rule < 53; rule++) begin
      list.push_back(entry(rule, pf(DNB_PM_RANGE, rule, 2 * rule), pf(DNB_PM_ANY)));
    end
    write_buffer(list);
    item = list[4];
    item.src[DNB_PF_HI] = ~item.src[DNB_PF_HI];
    rewrite_entry(4, item);
    run_case("list_changed_second_record", record_of(list.size()));

    // Rewritten with the same bytes: not a change
    fresh();
    write_buffer(list);
    rewrite_entry(1, list[1]);
    run_case("list_rewritten_same", record_of(list.size()));

    // An entry past LIST_LEN in the last record: not part of the list
    fresh();
    write_buffer(list);
    item = entry(20, pf(DNB_PM_ANY), pf(DNB_PM_ANY));
    rewrite_entry(3, item);
    run_case("list_changed_past_len", record_of(list.size()));
  endtask

  // Reset while the second PLACE runs, with a command offered in the first
  // cycle after the reset
  task automatic case_reset();
    int cycles;
    result_t want;

    cases++;
    fresh();
    write_buffer(list);
    void'(predict(record_of(list.size())));
    oplog.delete();
    places_seen = 0;
    issue(record_of(list.size()));
    cycles = 0;
    while (!(rs_ue_req && places_seen == 1) && cycles < WATCHDOG) begin
      @(negedge clk);
      cycles++;
    end
    if (!rs_ue_req) fail("reset: the second PLACE is not in execution");
    rst_n        = 1'b0;
    ms_init_done = 1'b0;
    repeat (3) @(negedge clk);
    if (rs_hu_cmd_ready || !rs_hu_idle || rs_ue_req || rs_hu_rd_req || rs_re_req || rs_rt_req ||
        rs_re_flip_req || rs_hu_cpl_valid) begin
      fail("reset: a request or ready while in reset");
    end

    // First cycle after the reset: a command is offered before the sweep ends
    hu_ue_cmd       = record_of(list.size());
    hu_rs_cmd_valid = 1'b1;
    rst_n           = 1'b1;
    @(posedge clk);
    #1;
    if (rs_hu_cmd_ready || !rs_hu_idle || rs_ue_req || rs_hu_rd_req || rs_re_req || rs_rt_req ||
        rs_re_flip_req || rs_hu_cpl_valid) begin
      fail("reset: the sequencer moved in the first cycle after the reset");
    end

    // The models' state went with the reset, so the world is built again
    setup_world();
    write_buffer(list);
    want = predict(record_of(list.size()));
    oplog.delete();
    reads.delete();
    places_seen = 0;
    sc_check_en = 1'b1;
    repeat (5) begin
      @(posedge clk);
      if (rs_hu_cmd_ready || !rs_hu_idle) fail("reset: command taken before the sweep ended");
    end
    @(negedge clk);
    ms_init_done = 1'b1;
    cycles       = 0;
    do begin
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG) watchdog_fatal("command not taken after the reset");
    end while (!rs_hu_cmd_ready);
    @(negedge clk);
    hu_rs_cmd_valid = 1'b0;
    complete();
    sc_check_en = 1'b0;
    if (seen_status !== want.status || seen_entries != want.entries || seen_moves != want.moves) begin
      fail($sformatf(
           "reset: status %0d entries %0d moves %0d, expected %0d, %0d and %0d",
           seen_status,
           seen_entries,
           seen_moves,
           want.status,
           want.entries,
           want.moves
           ));
    end else begin
      $display("reset_mid_place: passed, status %0d entries %0d moves %0d", seen_status,
               seen_entries, seen_moves);
    end
  endtask

  // ===========================================================================
  // Sequence of cases
  // ===========================================================================
  initial begin
    ms_init_done    = 1'b0;
    hu_bank_bind    = 16'h9A45;
    hu_rs_cmd_valid = 1'b0;
    hu_ue_cmd       = '0;
    hu_ue_cpl_ready = 1'b0;
    sc_check_en     = 1'b0;
    model_phase     = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    ms_init_done = 1'b1;

    case_ok();
    case_record();
    case_table_order();
    case_entries();
    case_code_upsets();
    case_failures();
    case_list_changed();
    case_reset();

    // Both phases are exercised once more after the reset
    case_ok();

    $display("%0d cases, %0d errors", cases, errors);
    if (errors == 0) $display("TEST PASSED: tb_rs");
    else $fatal(1, "TEST FAILED: tb_rs");
    $finish;
  end

  initial begin
    #(64'd200_000_000);
    $fatal(1, "TEST FAILED: tb_rs watchdog");
  end

endmodule
