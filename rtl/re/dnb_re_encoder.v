// =============================================================================
// dnb_re_encoder.v : port range code tables, compare and encode
// =============================================================================

module dnb_re_encoder (
    clk,
    rst_n,
    kb_src_port_s0,
    kb_dst_port_s0,
    kb_valid_s0,
    re_phase,
    re_phase_s1,
    re_src_code0_s2_d,
    re_src_code1_s2_d,
    re_dst_code0_s2_d,
    re_dst_code1_s2_d,
    re_layer_err_s1,
    hu_re_req,
    hu_re_copy,
    hu_re_we,
    hu_re_active,
    hu_re_field,
    hu_re_layer,
    hu_re_slot,
    hu_re_lo,
    hu_re_hi,
    hu_re_valid,
    re_hu_ack,
    re_hu_lo,
    re_hu_hi,
    re_hu_valid,
    re_hu_parity_err,
    hu_re_flip_req,
    re_hu_flip_done,
    re_hu_flip_ok,
    sc_scrub_en,
    re_err_valid,
    re_err_uncorrectable,
    re_err_addr,
    re_err_info,
    ue_re_field,
    ue_re_layer,
    ue_re_slot,
    re_ue_lo,
    re_ue_hi,
    re_ue_valid,
    re_ue_parity_err
);

  `include "dnb_params.vh"

  // Table entry {parity, valid, hi, lo}, even parity over all 34 bits
  localparam ENTRY_LO = 0;
  localparam ENTRY_HI = DNB_PORT_W;
  localparam ENTRY_VALID = 2 * DNB_PORT_W;
  localparam ENTRY_PARITY = 2 * DNB_PORT_W + 1;
  localparam ENTRY_W = 2 * DNB_PORT_W + 2;

  // Table index {bank, field, layer, slot}
  localparam TABLES = DNB_FIELDS * DNB_LAYERS;
  localparam TABLE_AW = 2;
  localparam INDEX_W = 1 + TABLE_AW + DNB_SLOT_AW;
  localparam ENTRIES = 2 * TABLES * DNB_SLOTS;
  localparam BANK_ENTRIES = TABLES * DNB_SLOTS;

  localparam [DNB_SLOT_AW-1:0] LAST_SLOT = {DNB_SLOT_AW{1'b1}};

  // Layer order of the match and error vectors
  localparam SRC0 = 0;
  localparam SRC1 = 1;
  localparam DST0 = 2;
  localparam DST1 = 3;

  // ===========================================================================
  // Ports
  // ===========================================================================

  input wire clk;
  input wire rst_n;

  // Key builder
  input wire [DNB_PORT_W-1:0] kb_src_port_s0;
  input wire [DNB_PORT_W-1:0] kb_dst_port_s0;
  input wire kb_valid_s0;
  output reg re_phase;
  output reg re_phase_s1;
  output wire [DNB_CODE_W-1:0] re_src_code0_s2_d;
  output wire [DNB_CODE_W-1:0] re_src_code1_s2_d;
  output wire [DNB_CODE_W-1:0] re_dst_code0_s2_d;
  output wire [DNB_CODE_W-1:0] re_dst_code1_s2_d;
  output reg [TABLES-1:0] re_layer_err_s1;

  // Host table access
  input wire hu_re_req;
  input wire hu_re_copy;
  input wire hu_re_we;
  input wire hu_re_active;
  input wire hu_re_field;
  input wire hu_re_layer;
  input wire [DNB_SLOT_AW-1:0] hu_re_slot;
  input wire [DNB_PORT_W-1:0] hu_re_lo;
  input wire [DNB_PORT_W-1:0] hu_re_hi;
  input wire hu_re_valid;
  output reg re_hu_ack;
  output reg [DNB_PORT_W-1:0] re_hu_lo;
  output reg [DNB_PORT_W-1:0] re_hu_hi;
  output reg re_hu_valid;
  output reg re_hu_parity_err;

  // Phase flip
  input wire hu_re_flip_req;
  output reg re_hu_flip_done;
  output reg re_hu_flip_ok;

  // Backing copy compare and error queue events
  input wire sc_scrub_en;
  output wire re_err_valid;
  output wire re_err_uncorrectable;
  output wire [INDEX_W-1:0] re_err_addr;
  output wire [3:0] re_err_info;

  // Engine read of the active bank
  input wire ue_re_field;
  input wire ue_re_layer;
  input wire [DNB_SLOT_AW-1:0] ue_re_slot;
  output wire [DNB_PORT_W-1:0] re_ue_lo;
  output wire [DNB_PORT_W-1:0] re_ue_hi;
  output wire re_ue_valid;
  output wire re_ue_parity_err;

  // ===========================================================================
  // Code tables
  // ===========================================================================

  reg [ENTRY_W-1:0] re_code_table[0:ENTRIES-1];

  wire access_go;
  wire host_copy;
  wire host_table;
  wire copy_req;
  wire [INDEX_W-1:0] copy_index;
  reg copy_busy;
  wire write_en;
  wire [INDEX_W-1:0] write_index;
  reg [ENTRY_W-1:0] write_entry;

  // Flip check state
  reg re_flip_busy;
  reg re_flip_read;
  reg [DNB_SLOT_AW-1:0] re_flip_slot;
  reg re_flip_err;
  reg [TABLES-1:0] re_flip_prev_valid;
  reg [TABLES*DNB_PORT_W-1:0] re_flip_prev_hi;

  // Backing copy repair port and host read
  wire re_bk_init_done;
  wire re_bk_host_gnt;
  wire re_bk_host_valid;
  wire [2*DNB_PORT_W:0] re_bk_host_data;
  wire re_bk_host_double;
  wire re_bk_fix_req;
  wire re_bk_fix_gnt;
  wire [INDEX_W-1:0] re_bk_fix_index;
  wire [ENTRY_W-1:0] re_bk_fix_entry;

  // Host accesses wait while the flip check walks the idle bank, so the check
  // never reads a bank that is changing under it. They also wait for the
  // backing copy's own sweep, which ends long before the block's. A copy read
  // goes to the backing SRAM and leaves the table read port to the compare.
  assign host_copy = hu_re_req & hu_re_copy & ~hu_re_we;
  assign host_table = hu_re_req & ~host_copy;
  assign access_go = host_table & ~re_hu_ack & ~copy_busy & ~re_flip_busy & re_bk_init_done;
  assign copy_req = host_copy & ~re_hu_ack & ~copy_busy & ~re_flip_busy & re_bk_init_done;
  assign copy_index = {hu_re_active ? re_phase : ~re_phase, hu_re_field, hu_re_layer, hu_re_slot};
  assign write_en = access_go & hu_re_we;
  assign write_index = {~re_phase, hu_re_field, hu_re_layer, hu_re_slot};

  always @(*) begin
    write_entry                       = {ENTRY_W{1'b0}};
    write_entry[ENTRY_LO+:DNB_PORT_W] = hu_re_lo;
    write_entry[ENTRY_HI+:DNB_PORT_W] = hu_re_hi;
    write_entry[ENTRY_VALID]          = hu_re_valid;
    write_entry[ENTRY_PARITY]         = ^{hu_re_valid, hu_re_hi, hu_re_lo};
  end

  integer entry;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        re_code_table[entry] <= {ENTRY_W{1'b0}};
      end
    end else if (write_en) begin
      re_code_table[write_index] <= write_entry;
    end else if (re_bk_fix_gnt) begin
      re_code_table[re_bk_fix_index] <= re_bk_fix_entry;
    end
  end

  // ===========================================================================
  // S1 : compare against the active bank
  // ===========================================================================

  wire [BANK_ENTRIES*ENTRY_W-1:0] re_active_entries;
  wire [BANK_ENTRIES-1:0] match_s1_d;
  wire [BANK_ENTRIES-1:0] parity_bad;
  wire [TABLES-1:0] layer_err_s1_d;

  genvar table_id;
  genvar slot;
  generate
    for (table_id = 0; table_id < TABLES; table_id = table_id + 1) begin : gen_table
      wire [DNB_PORT_W-1:0] port = (table_id >= DST0) ? kb_dst_port_s0 : kb_src_port_s0;

      for (slot = 0; slot < DNB_SLOTS; slot = slot + 1) begin : gen_slot
        localparam LOCAL = table_id * DNB_SLOTS + slot;
        wire [ENTRY_W-1:0] active;

        assign re_active_entries[LOCAL*ENTRY_W+:ENTRY_W] =
            re_phase ? re_code_table[BANK_ENTRIES+LOCAL] : re_code_table[LOCAL];
        assign active = re_active_entries[LOCAL*ENTRY_W+:ENTRY_W];

        assign match_s1_d[LOCAL] = active[ENTRY_VALID] &
            (active[ENTRY_LO+:DNB_PORT_W] <= port) & (port <= active[ENTRY_HI+:DNB_PORT_W]);
        assign parity_bad[LOCAL] = ^active;
      end

      assign layer_err_s1_d[table_id] = |parity_bad[table_id*DNB_SLOTS+:DNB_SLOTS];
    end
  endgenerate

  reg [BANK_ENTRIES-1:0] re_match_s1;

  // Bubbles carry no match, so their codes are zero
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      re_phase_s1     <= 1'b0;
      re_match_s1     <= {BANK_ENTRIES{1'b0}};
      re_layer_err_s1 <= {TABLES{1'b0}};
    end else begin
      re_phase_s1     <= re_phase;
      re_match_s1     <= match_s1_d & {BANK_ENTRIES{kb_valid_s0}};
      re_layer_err_s1 <= layer_err_s1_d;
    end
  end

  // ===========================================================================
  // S2 : first matching slot to code
  // ===========================================================================

  // Tree of pairwise first-one choices, six levels for 64 slots. The node
  // vectors are updated in place, which is safe because node n reads nodes 2n
  // and 2n + 1 and is written after them.
  function [DNB_CODE_W-1:0] first_code;
    input [DNB_SLOTS-1:0] match;
    reg [DNB_SLOTS-1:0] found;
    reg [DNB_SLOTS*DNB_SLOT_AW-1:0] index;
    reg [DNB_SLOT_AW-1:0] high_index;
    integer level;
    integer node;
    begin
      found = match;
      index = {DNB_SLOTS * DNB_SLOT_AW{1'b0}};
      for (level = 0; level < DNB_SLOT_AW; level = level + 1) begin
        for (node = 0; node < (DNB_SLOTS >> (level + 1)); node = node + 1) begin
          high_index = index[(2*node+1)*DNB_SLOT_AW+:DNB_SLOT_AW];
          high_index[level] = 1'b1;
          index[node*DNB_SLOT_AW+:DNB_SLOT_AW] = found[2*node] ?
              index[(2*node)*DNB_SLOT_AW+:DNB_SLOT_AW] : high_index;
          found[node] = found[2*node] | found[2*node+1];
        end
      end
      first_code = found[0] ? {1'b0, index[DNB_SLOT_AW-1:0]} + 1'b1 : {DNB_CODE_W{1'b0}};
    end
  endfunction

  assign re_src_code0_s2_d = first_code(re_match_s1[SRC0*DNB_SLOTS+:DNB_SLOTS]);
  assign re_src_code1_s2_d = first_code(re_match_s1[SRC1*DNB_SLOTS+:DNB_SLOTS]);
  assign re_dst_code0_s2_d = first_code(re_match_s1[DST0*DNB_SLOTS+:DNB_SLOTS]);
  assign re_dst_code1_s2_d = first_code(re_match_s1[DST1*DNB_SLOTS+:DNB_SLOTS]);

  // ===========================================================================
  // Table read ports, shared by the host and the flip check
  // ===========================================================================

  wire [DNB_SLOT_AW-1:0] read_slot;
  wire read_bank;
  wire [TABLES*ENTRY_W-1:0] read_entries;
  wire [ENTRY_W-1:0] host_entry;
  wire re_bk_rd_req;
  wire re_bk_rd_gnt;
  wire [INDEX_W-1:0] re_bk_rd_index;

  // The backing compare reads whenever the host and the flip check do not
  assign re_bk_rd_gnt = re_bk_rd_req & ~re_flip_busy & ~host_table;

  assign read_slot = re_flip_busy ? re_flip_slot :
      (host_table ? hu_re_slot : re_bk_rd_index[DNB_SLOT_AW-1:0]);
  assign read_bank = re_flip_busy ? ~re_phase :
      (host_table ? (hu_re_active ? re_phase : ~re_phase) : re_bk_rd_index[INDEX_W-1]);

  generate
    for (table_id = 0; table_id < TABLES; table_id = table_id + 1) begin : gen_read
      localparam [TABLE_AW-1:0] TABLE_CODE = table_id;
      wire [INDEX_W-1:0] read_index = {read_bank, TABLE_CODE, read_slot};

      assign read_entries[table_id*ENTRY_W+:ENTRY_W] = re_code_table[read_index];
    end
  endgenerate

  assign host_entry = read_entries[{hu_re_field, hu_re_layer}*ENTRY_W+:ENTRY_W];

  // ===========================================================================
  // Backing copy
  // ===========================================================================

  // Repairs wait for host writes and for the flip check
  assign re_bk_fix_gnt = re_bk_fix_req & ~write_en & ~re_flip_busy;

  dnb_re_backing #(
      .GAP(DNB_FRAME)
  ) u_backing (
      .clk                 (clk),
      .rst_n               (rst_n),
      .sc_scrub_en         (sc_scrub_en),
      .re_bk_init_done     (re_bk_init_done),
      .re_bk_wr_en         (write_en),
      .re_bk_wr_index      (write_index),
      .re_bk_wr_data       (write_entry[ENTRY_VALID:0]),
      .re_bk_rd_req        (re_bk_rd_req),
      .re_bk_rd_index      (re_bk_rd_index),
      .re_bk_rd_gnt        (re_bk_rd_gnt),
      .re_bk_rd_entry      (read_entries[re_bk_rd_index[INDEX_W-2:DNB_SLOT_AW]*ENTRY_W+:ENTRY_W]),
      .re_bk_fix_req       (re_bk_fix_req),
      .re_bk_fix_index     (re_bk_fix_index),
      .re_bk_fix_entry     (re_bk_fix_entry),
      .re_bk_fix_gnt       (re_bk_fix_gnt),
      .re_bk_host_req      (copy_req),
      .re_bk_host_index    (copy_index),
      .re_bk_host_gnt      (re_bk_host_gnt),
      .re_bk_host_valid    (re_bk_host_valid),
      .re_bk_host_data     (re_bk_host_data),
      .re_bk_host_double   (re_bk_host_double),
      .re_err_valid        (re_err_valid),
      .re_err_uncorrectable(re_err_uncorrectable),
      .re_err_addr         (re_err_addr),
      .re_err_info         (re_err_info)
  );

  // A copy read reports a double-bit error of the copy as its parity error
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_busy        <= 1'b0;
      re_hu_ack        <= 1'b0;
      re_hu_lo         <= {DNB_PORT_W{1'b0}};
      re_hu_hi         <= {DNB_PORT_W{1'b0}};
      re_hu_valid      <= 1'b0;
      re_hu_parity_err <= 1'b0;
    end else begin
      re_hu_ack <= access_go | re_bk_host_valid;
      if (copy_req & re_bk_host_gnt) begin
        copy_busy <= 1'b1;
      end else if (re_bk_host_valid) begin
        copy_busy <= 1'b0;
      end

      if (access_go & ~hu_re_we) begin
        re_hu_lo         <= host_entry[ENTRY_LO+:DNB_PORT_W];
        re_hu_hi         <= host_entry[ENTRY_HI+:DNB_PORT_W];
        re_hu_valid      <= host_entry[ENTRY_VALID];
        re_hu_parity_err <= ^host_entry;
      end else if (re_bk_host_valid) begin
        re_hu_lo         <= re_bk_host_data[ENTRY_LO+:DNB_PORT_W];
        re_hu_hi         <= re_bk_host_data[ENTRY_HI+:DNB_PORT_W];
        re_hu_valid      <= re_bk_host_data[ENTRY_VALID];
        re_hu_parity_err <= re_bk_host_double;
      end
    end
  end

  // ===========================================================================
  // Engine read port, combinational from the active bank
  // ===========================================================================

  wire [TABLE_AW+DNB_SLOT_AW-1:0] engine_index;
  wire [ENTRY_W-1:0] engine_entry;

  assign engine_index     = {ue_re_field, ue_re_layer, ue_re_slot};
  assign engine_entry     = re_active_entries[engine_index*ENTRY_W+:ENTRY_W];
  assign re_ue_lo         = engine_entry[ENTRY_LO+:DNB_PORT_W];
  assign re_ue_hi         = engine_entry[ENTRY_HI+:DNB_PORT_W];
  assign re_ue_valid      = engine_entry[ENTRY_VALID];
  assign re_ue_parity_err = ^engine_entry;

  // ===========================================================================
  // Flip check, one slot of all four idle layers per cycle
  // ===========================================================================
  // The slot's entries are registered before they are checked. The table read
  // mux is shared with the host port, so without the register the host
  // address would time through the checks into the phase.
  wire flip_start;
  wire flip_last;
  wire [TABLES-1:0] slot_err;
  wire [TABLES-1:0] slot_valid;
  wire [TABLES*DNB_PORT_W-1:0] slot_hi;
  wire flip_good;

  reg check_valid_q;
  reg check_first_q;
  reg check_last_q;
  reg [TABLES*ENTRY_W-1:0] check_entries_q;

  assign flip_start = hu_re_flip_req & ~re_flip_busy & ~re_hu_flip_done;
  assign flip_last  = re_flip_slot == LAST_SLOT;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid_q   <= 1'b0;
      check_first_q   <= 1'b0;
      check_last_q    <= 1'b0;
      check_entries_q <= {(TABLES * ENTRY_W) {1'b0}};
    end else begin
      check_valid_q <= re_flip_read;
      if (re_flip_read) begin
        check_first_q   <= re_flip_slot == {DNB_SLOT_AW{1'b0}};
        check_last_q    <= flip_last;
        check_entries_q <= read_entries;
      end
    end
  end

  generate
    for (table_id = 0; table_id < TABLES; table_id = table_id + 1) begin : gen_check
      wire [ENTRY_W-1:0] check_entry = check_entries_q[table_id*ENTRY_W+:ENTRY_W];
      wire [DNB_PORT_W-1:0] lo = check_entry[ENTRY_LO+:DNB_PORT_W];
      wire [DNB_PORT_W-1:0] hi = check_entry[ENTRY_HI+:DNB_PORT_W];
      wire valid = check_entry[ENTRY_VALID];
      wire prev_valid = re_flip_prev_valid[table_id];
      wire [DNB_PORT_W-1:0] prev_hi = re_flip_prev_hi[table_id*DNB_PORT_W+:DNB_PORT_W];

      wire parity_err = ^check_entry;
      wire bounds_err = valid & (lo > hi);
      wire gap_err = valid & ~check_first_q & ~prev_valid;
      wire order_err = valid & ~check_first_q & prev_valid & ~(prev_hi < lo);

      assign slot_err[table_id] = parity_err | bounds_err | gap_err | order_err;
      assign slot_valid[table_id] = valid;
      assign slot_hi[table_id*DNB_PORT_W+:DNB_PORT_W] = hi;
    end
  endgenerate

  assign flip_good = ~re_flip_err & ~(|slot_err);

  // Walk, then one more cycle to check the last slot
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      re_flip_busy       <= 1'b0;
      re_flip_read       <= 1'b0;
      re_flip_slot       <= {DNB_SLOT_AW{1'b0}};
      re_flip_err        <= 1'b0;
      re_flip_prev_valid <= {TABLES{1'b0}};
      re_flip_prev_hi    <= {TABLES * DNB_PORT_W{1'b0}};
      re_hu_flip_done    <= 1'b0;
      re_hu_flip_ok      <= 1'b0;
      re_phase           <= 1'b0;
    end else begin
      re_hu_flip_done <= 1'b0;
      if (flip_start) begin
        re_flip_busy <= 1'b1;
        re_flip_read <= 1'b1;
        re_flip_slot <= {DNB_SLOT_AW{1'b0}};
        re_flip_err  <= 1'b0;
      end else if (re_flip_read) begin
        re_flip_slot <= re_flip_slot + 1'b1;
        if (flip_last) begin
          re_flip_read <= 1'b0;
        end
      end

      if (check_valid_q) begin
        re_flip_err        <= re_flip_err | (|slot_err);
        re_flip_prev_valid <= slot_valid;
        re_flip_prev_hi    <= slot_hi;
        if (check_last_q) begin
          re_flip_busy    <= 1'b0;
          re_hu_flip_done <= 1'b1;
          re_hu_flip_ok   <= flip_good;
          re_phase        <= re_phase ^ flip_good;
        end
      end
    end
  end

endmodule
