// =============================================================================
// dnb_hu_ring.v : command and completion rings with their registers
// =============================================================================

module dnb_hu_ring (
    clk,
    rst_n,
    axi_awid,
    axi_awaddr,
    axi_awlen,
    axi_awsize,
    axi_awburst,
    axi_awvalid,
    axi_awready,
    axi_wdata,
    axi_wstrb,
    axi_wlast,
    axi_wvalid,
    axi_wready,
    axi_bid,
    axi_bresp,
    axi_bvalid,
    axi_bready,
    axi_arid,
    axi_araddr,
    axi_arlen,
    axi_arsize,
    axi_arburst,
    axi_arvalid,
    axi_arready,
    axi_rid,
    axi_rdata,
    axi_rresp,
    axi_rlast,
    axi_rvalid,
    axi_rready,
    hu_rb_ring_valid,
    hu_rb_write,
    hu_rb_addr,
    hu_rb_wdata,
    hu_rb_strb,
    ring_hu_rb_ready,
    ring_hu_rb_rdata,
    ring_hu_rb_err,
    ms_init_done,
    hu_pause,
    hu_paused,
    ring_hu_idle,
    ring_evt_cpl,
    ring_evt_error,
    hu_ue_cmd_valid,
    hu_ue_cmd,
    ue_hu_cmd_ready,
    ue_hu_cpl_valid,
    ue_hu_cpl_status,
    ue_hu_cpl_reason,
    ue_hu_cpl_rule_id,
    ue_hu_cpl_entries,
    ue_hu_cpl_moves,
    hu_ue_cpl_ready,
    ue_hu_hard_fault,
    rs_hu_rd_req,
    rs_hu_rd_addr,
    hu_rs_rd_done,
    hu_rs_rd_data,
    hu_rs_rd_err
);

  `include "dnb_params.vh"
  `include "dnb_regs.vh"
  `include "dnb_cmd_defs.vh"

  localparam IDX_W = DNB_RING_IDX_W;
  localparam SIZE_W = DNB_RING_SIZE_W;
  localparam CMD_BASE_W = DNB_AXI_AW - DNB_CMD_BASE_LO_LSB;
  localparam CPL_BASE_W = DNB_AXI_AW - DNB_CPL_BASE_LO_LSB;
  localparam HI_W = DNB_AXI_AW - 32;
  localparam [SIZE_W-1:0] MAX_SIZE = 1 << IDX_W;
  localparam STATUS_W = 4;
  localparam REASON_W = 8;
  localparam MOVES_W = 16;
  localparam [1:0] CHANNEL_FETCH = 2'd0;
  localparam [1:0] CHANNEL_CPL = 2'd1;
  localparam [1:0] CHANNEL_BUFFER = 2'd2;

  // Held completion, fields from bit 0 up
  localparam HELD_COUNT_W = 2;
  localparam HELD_TAG = 0;
  localparam HELD_INDEX = HELD_TAG + DNB_TAG_W;
  localparam HELD_STATUS = HELD_INDEX + IDX_W;
  localparam HELD_REASON = HELD_STATUS + STATUS_W;
  localparam HELD_RULE_ID = HELD_REASON + REASON_W;
  localparam HELD_ENTRIES = HELD_RULE_ID + DNB_RID_W;
  localparam HELD_MOVES = HELD_ENTRIES + DNB_ENTRY_AW;
  localparam HELD_FAULT = HELD_MOVES + MOVES_W;
  localparam HELD_W = HELD_FAULT + 1;

  input wire clk;
  input wire rst_n;

  // AXI4 manager
  output wire [DNB_AXI_IDW-1:0] axi_awid;
  output wire [DNB_AXI_AW-1:0] axi_awaddr;
  output wire [7:0] axi_awlen;
  output wire [2:0] axi_awsize;
  output wire [1:0] axi_awburst;
  output wire axi_awvalid;
  input wire axi_awready;
  output wire [DNB_AXI_DW-1:0] axi_wdata;
  output wire [DNB_AXI_DW/8-1:0] axi_wstrb;
  output wire axi_wlast;
  output wire axi_wvalid;
  input wire axi_wready;
  input wire [DNB_AXI_IDW-1:0] axi_bid;
  input wire [1:0] axi_bresp;
  input wire axi_bvalid;
  output wire axi_bready;
  output wire [DNB_AXI_IDW-1:0] axi_arid;
  output wire [DNB_AXI_AW-1:0] axi_araddr;
  output wire [7:0] axi_arlen;
  output wire [2:0] axi_arsize;
  output wire [1:0] axi_arburst;
  output wire axi_arvalid;
  input wire axi_arready;
  input wire [DNB_AXI_IDW-1:0] axi_rid;
  input wire [DNB_AXI_DW-1:0] axi_rdata;
  input wire [1:0] axi_rresp;
  input wire axi_rlast;
  input wire axi_rvalid;
  output wire axi_rready;

  // Register window
  input wire hu_rb_ring_valid;
  input wire hu_rb_write;
  input wire [DNB_APB_AW-1:0] hu_rb_addr;
  input wire [DNB_APB_DW-1:0] hu_rb_wdata;
  input wire [DNB_APB_DW/8-1:0] hu_rb_strb;
  output wire ring_hu_rb_ready;
  output reg [DNB_APB_DW-1:0] ring_hu_rb_rdata;
  output wire ring_hu_rb_err;

  // Block control
  input wire ms_init_done;
  input wire hu_pause;
  input wire hu_paused;
  output wire ring_hu_idle;
  output reg ring_evt_cpl;
  output reg ring_evt_error;

  // Update engine
  output wire hu_ue_cmd_valid;
  output wire [DNB_CMD_W-1:0] hu_ue_cmd;
  input wire ue_hu_cmd_ready;
  input wire ue_hu_cpl_valid;
  input wire [STATUS_W-1:0] ue_hu_cpl_status;
  input wire [REASON_W-1:0] ue_hu_cpl_reason;
  input wire [DNB_RID_W-1:0] ue_hu_cpl_rule_id;
  input wire [DNB_ENTRY_AW-1:0] ue_hu_cpl_entries;
  input wire [MOVES_W-1:0] ue_hu_cpl_moves;
  output wire hu_ue_cpl_ready;
  input wire ue_hu_hard_fault;

  // Re-encode buffer read
  input wire rs_hu_rd_req;
  input wire [DNB_RE_BUF_W-1:0] rs_hu_rd_addr;
  output wire hu_rs_rd_done;
  output wire [DNB_CMD_W-1:0] hu_rs_rd_data;
  output wire hu_rs_rd_err;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function [DNB_APB_DW-1:0] merge_bytes;
    input [DNB_APB_DW-1:0] old_value;
    input [DNB_APB_DW-1:0] new_value;
    input [DNB_APB_DW/8-1:0] strobe;
    integer byte_index;
    begin
      merge_bytes = old_value;
      for (byte_index = 0; byte_index < DNB_APB_DW / 8; byte_index = byte_index + 1) begin
        if (strobe[byte_index]) begin
          merge_bytes[byte_index*8+:8] = new_value[byte_index*8+:8];
        end
      end
    end
  endfunction

  function [IDX_W-1:0] next_index;
    input [IDX_W-1:0] index;
    input [SIZE_W-1:0] size;
    begin
      if ({1'b0, index} + 1'b1 == size) next_index = {IDX_W{1'b0}};
      else next_index = index + 1'b1;
    end
  endfunction

  function size_legal;
    input [SIZE_W-1:0] size;
    begin
      size_legal = (size == {SIZE_W{1'b0}}) || ((size >= 2) && (size <= MAX_SIZE));
    end
  endfunction

  // ===========================================================================
  // Ring state
  // ===========================================================================

  reg [31:DNB_CMD_BASE_LO_LSB] cmd_base_lo;
  reg [HI_W-1:0] cmd_base_hi;
  reg [SIZE_W-1:0] cmd_size;
  reg [IDX_W-1:0] cmd_prod;
  reg [IDX_W-1:0] cmd_cons;
  reg [31:DNB_CPL_BASE_LO_LSB] cpl_base_lo;
  reg [HI_W-1:0] cpl_base_hi;
  reg [SIZE_W-1:0] cpl_size;
  reg [IDX_W-1:0] cpl_prod;
  reg cpl_phase;
  reg [IDX_W-1:0] cpl_cons;

  reg halted;
  reg [HELD_COUNT_W-1:0] resume_count;
  wire resume_cpl = (resume_count != {HELD_COUNT_W{1'b0}});
  reg cpl_wait;
  reg [1:0] err_channel;
  reg [1:0] err_resp;
  reg [IDX_W-1:0] err_index;
  reg [DNB_AXI_AW-1:0] err_addr;

  wire [CMD_BASE_W-1:0] cmd_base = {cmd_base_hi, cmd_base_lo};
  wire [CPL_BASE_W-1:0] cpl_base = {cpl_base_hi, cpl_base_lo};

  // ===========================================================================
  // Register window decode
  // ===========================================================================

  wire sel_cmd_base_lo = (hu_rb_addr == DNB_REG_CMD_BASE_LO);
  wire sel_cmd_base_hi = (hu_rb_addr == DNB_REG_CMD_BASE_HI);
  wire sel_cmd_size = (hu_rb_addr == DNB_REG_CMD_SIZE);
  wire sel_cmd_prod = (hu_rb_addr == DNB_REG_CMD_PROD);
  wire sel_cmd_cons = (hu_rb_addr == DNB_REG_CMD_CONS);
  wire sel_cpl_base_lo = (hu_rb_addr == DNB_REG_CPL_BASE_LO);
  wire sel_cpl_base_hi = (hu_rb_addr == DNB_REG_CPL_BASE_HI);
  wire sel_cpl_size = (hu_rb_addr == DNB_REG_CPL_SIZE);
  wire sel_cpl_prod = (hu_rb_addr == DNB_REG_CPL_PROD);
  wire sel_cpl_cons = (hu_rb_addr == DNB_REG_CPL_CONS);
  wire sel_ring_status = (hu_rb_addr == DNB_REG_RING_STATUS);
  wire sel_ring_ctrl = (hu_rb_addr == DNB_REG_RING_CTRL);
  wire sel_err_info = (hu_rb_addr == DNB_REG_RING_ERR_INFO);
  wire sel_err_addr_lo = (hu_rb_addr == DNB_REG_RING_ERR_ADDR_LO);
  wire sel_err_addr_hi = (hu_rb_addr == DNB_REG_RING_ERR_ADDR_HI);

  wire sel_base = sel_cmd_base_lo || sel_cmd_base_hi || sel_cpl_base_lo || sel_cpl_base_hi;
  wire sel_checked = sel_cmd_size || sel_cpl_size || sel_cmd_prod || sel_cpl_cons;
  wire sel_read_only = sel_cmd_cons || sel_cpl_prod || sel_ring_status || sel_err_info
                     || sel_err_addr_lo || sel_err_addr_hi;
  wire sel_mapped = sel_base || sel_checked || sel_read_only || sel_ring_ctrl;

  // ===========================================================================
  // Register access
  // ===========================================================================

  // Sizes and indices are checked against the merged write data. The check is
  // registered and the write answered from the second access cycle on, so
  // that no write data reaches the response in the same cycle.
  wire [DNB_APB_DW-1:0] merged_cmd_size = merge_bytes(
      {{(DNB_APB_DW - SIZE_W) {1'b0}}, cmd_size}, hu_rb_wdata, hu_rb_strb
  );
  wire [DNB_APB_DW-1:0] merged_cpl_size = merge_bytes(
      {{(DNB_APB_DW - SIZE_W) {1'b0}}, cpl_size}, hu_rb_wdata, hu_rb_strb
  );
  wire [DNB_APB_DW-1:0] merged_cmd_prod = merge_bytes(
      {{(DNB_APB_DW - IDX_W) {1'b0}}, cmd_prod}, hu_rb_wdata, hu_rb_strb
  );
  wire [DNB_APB_DW-1:0] merged_cpl_cons = merge_bytes(
      {{(DNB_APB_DW - IDX_W) {1'b0}}, cpl_cons}, hu_rb_wdata, hu_rb_strb
  );

  wire [DNB_APB_DW-1:0] merged_cmd_base_lo = merge_bytes(
      {cmd_base_lo, {DNB_CMD_BASE_LO_LSB{1'b0}}}, hu_rb_wdata, hu_rb_strb
  );
  wire [DNB_APB_DW-1:0] merged_cmd_base_hi = merge_bytes(
      {{(DNB_APB_DW - HI_W) {1'b0}}, cmd_base_hi}, hu_rb_wdata, hu_rb_strb
  );
  wire [DNB_APB_DW-1:0] merged_cpl_base_lo = merge_bytes(
      {cpl_base_lo, {DNB_CPL_BASE_LO_LSB{1'b0}}}, hu_rb_wdata, hu_rb_strb
  );
  wire [DNB_APB_DW-1:0] merged_cpl_base_hi = merge_bytes(
      {{(DNB_APB_DW - HI_W) {1'b0}}, cpl_base_hi}, hu_rb_wdata, hu_rb_strb
  );

  wire cmd_size_legal = size_legal(merged_cmd_size[SIZE_W-1:0]);
  wire cpl_size_legal = size_legal(merged_cpl_size[SIZE_W-1:0]);
  wire cmd_prod_legal = ({1'b0, merged_cmd_prod[IDX_W-1:0]} < cmd_size);
  wire cpl_cons_legal = ({1'b0, merged_cpl_cons[IDX_W-1:0]} < cpl_size);

  wire checked_refused = (sel_cmd_size && !(hu_paused && cmd_size_legal))
                       || (sel_cpl_size && !(hu_paused && cpl_size_legal))
                       || (sel_cmd_prod && !cmd_prod_legal) || (sel_cpl_cons && !cpl_cons_legal);

  wire checked_write = hu_rb_ring_valid && hu_rb_write && sel_checked;

  reg checked_seen;
  reg checked_refused_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checked_seen      <= 1'b0;
      checked_refused_q <= 1'b0;
    end else begin
      checked_seen      <= checked_write && !checked_seen;
      checked_refused_q <= checked_refused;
    end
  end

  assign ring_hu_rb_ready = hu_rb_ring_valid && (!checked_write || checked_seen);

  assign ring_hu_rb_err = ring_hu_rb_ready && (!sel_mapped || (hu_rb_write && (sel_read_only
                        || (sel_base && !hu_paused) || (sel_checked && checked_refused_q))));

  wire reg_write = ring_hu_rb_ready && hu_rb_write && !ring_hu_rb_err;
  wire cmd_ring_reset = reg_write && (sel_cmd_base_lo || sel_cmd_base_hi || sel_cmd_size);
  wire cpl_ring_reset = reg_write && (sel_cpl_base_lo || sel_cpl_base_hi || sel_cpl_size);
  wire restart = reg_write && sel_ring_ctrl && hu_rb_strb[0]
               && hu_rb_wdata[DNB_RCTRL_RESTART] && halted;

  // Read data
  always @(*) begin
    ring_hu_rb_rdata = {DNB_APB_DW{1'b0}};
    if (sel_cmd_base_lo) ring_hu_rb_rdata[31:DNB_CMD_BASE_LO_LSB] = cmd_base_lo;
    if (sel_cmd_base_hi) ring_hu_rb_rdata[HI_W-1:0] = cmd_base_hi;
    if (sel_cmd_size) ring_hu_rb_rdata[SIZE_W-1:0] = cmd_size;
    if (sel_cmd_prod) ring_hu_rb_rdata[IDX_W-1:0] = cmd_prod;
    if (sel_cmd_cons) ring_hu_rb_rdata[IDX_W-1:0] = cmd_cons;
    if (sel_cpl_base_lo) ring_hu_rb_rdata[31:DNB_CPL_BASE_LO_LSB] = cpl_base_lo;
    if (sel_cpl_base_hi) ring_hu_rb_rdata[HI_W-1:0] = cpl_base_hi;
    if (sel_cpl_size) ring_hu_rb_rdata[SIZE_W-1:0] = cpl_size;
    if (sel_cpl_prod) begin
      ring_hu_rb_rdata[IDX_W-1:0]          = cpl_prod;
      ring_hu_rb_rdata[DNB_CPL_PROD_PHASE] = cpl_phase;
    end
    if (sel_cpl_cons) ring_hu_rb_rdata[IDX_W-1:0] = cpl_cons;
    if (sel_ring_status) begin
      ring_hu_rb_rdata[DNB_RSTAT_HALTED]   = halted;
      ring_hu_rb_rdata[DNB_RSTAT_FETCHING] = axi_rready;
      ring_hu_rb_rdata[DNB_RSTAT_CPL_WAIT] = cpl_wait;
    end
    if (sel_err_info) begin
      ring_hu_rb_rdata[DNB_RERR_CHANNEL+:2]   = err_channel;
      ring_hu_rb_rdata[DNB_RERR_RESP+:2]      = err_resp;
      ring_hu_rb_rdata[DNB_RERR_INDEX+:IDX_W] = err_index;
    end
    if (sel_err_addr_lo) ring_hu_rb_rdata = err_addr[31:0];
    if (sel_err_addr_hi) ring_hu_rb_rdata[HI_W-1:0] = err_addr[DNB_AXI_AW-1:32];
  end

  // ===========================================================================
  // Command fetch
  // ===========================================================================

  wire fetch_busy;
  wire fetch_beat_error;
  wire fetch_ok;
  wire reencode_beat_error;
  reg buffer_valid;
  reg [IDX_W-1:0] buffer_index;

  wire fetch_start = !fetch_busy && !buffer_valid && (cmd_size != {SIZE_W{1'b0}})
                   && (cmd_cons != cmd_prod) && !hu_pause && ms_init_done && !halted
                   && !resume_cpl;

  wire [CMD_BASE_W-1:0] fetch_record_base = cmd_base + {{(CMD_BASE_W - IDX_W) {1'b0}}, cmd_cons};

  dnb_hu_ring_fetch u_fetch (
      .clk                (clk),
      .rst_n              (rst_n),
      .fetch_start        (fetch_start),
      .fetch_addr         ({fetch_record_base, {DNB_CMD_BASE_LO_LSB{1'b0}}}),
      .fetch_busy         (fetch_busy),
      .fetch_beat_error   (fetch_beat_error),
      .fetch_ok           (fetch_ok),
      .fetch_record       (hu_ue_cmd),
      .halted             (halted),
      .rs_hu_rd_req       (rs_hu_rd_req),
      .rs_hu_rd_addr      (rs_hu_rd_addr),
      .hu_rs_rd_done      (hu_rs_rd_done),
      .hu_rs_rd_data      (hu_rs_rd_data),
      .hu_rs_rd_err       (hu_rs_rd_err),
      .reencode_beat_error(reencode_beat_error),
      .axi_arid           (axi_arid),
      .axi_araddr         (axi_araddr),
      .axi_arlen          (axi_arlen),
      .axi_arsize         (axi_arsize),
      .axi_arburst        (axi_arburst),
      .axi_arvalid        (axi_arvalid),
      .axi_arready        (axi_arready),
      .axi_rid            (axi_rid),
      .axi_rdata          (axi_rdata),
      .axi_rresp          (axi_rresp),
      .axi_rlast          (axi_rlast),
      .axi_rvalid         (axi_rvalid),
      .axi_rready         (axi_rready)
  );

  // ===========================================================================
  // Command hand-off and completion slots
  // ===========================================================================

  reg exec_busy;
  reg [DNB_TAG_W-1:0] exec_tag;
  reg [IDX_W-1:0] exec_index;

  // Up to two completions are held. The one at the head is written next, and
  // the one behind it can only be there while the head waits or is written.
  reg cpl_pending;
  reg cpl_behind;
  reg [HELD_W-1:0] pending_fields;
  reg [HELD_W-1:0] behind_fields;

  wire [HELD_COUNT_W-1:0] held_count = {1'b0, cpl_pending} + {1'b0, cpl_behind};

  // Distance from CPL_PROD to CPL_CONS, the whole ring when they are equal.
  // The slot before CPL_CONS is never written, so a span of n frees n - 1.
  wire [SIZE_W-1:0] cpl_span = (cpl_cons > cpl_prod) ? {1'b0, cpl_cons} - {1'b0, cpl_prod}
                             : cpl_size + {1'b0, cpl_cons} - {1'b0, cpl_prod};
  wire cpl_ring_on = (cpl_size != {SIZE_W{1'b0}});
  wire slot_free = cpl_ring_on && (cpl_span > 1);
  wire slot_guaranteed = cpl_ring_on
                      && (cpl_span > {{(SIZE_W - HELD_COUNT_W) {1'b0}}, held_count} + 1'b1);

  wire offer_open = !hu_pause && !halted && !resume_cpl && !exec_busy && !cpl_behind;

  assign hu_ue_cmd_valid = buffer_valid && offer_open && slot_guaranteed;
  assign hu_ue_cpl_ready = exec_busy && !cpl_behind;

  wire cmd_taken = hu_ue_cmd_valid && ue_hu_cmd_ready;
  wire cpl_taken = ue_hu_cpl_valid && hu_ue_cpl_ready;

  // ===========================================================================
  // Completion write
  // ===========================================================================

  wire [DNB_TAG_W-1:0] cpl_tag = pending_fields[HELD_TAG+:DNB_TAG_W];
  wire [IDX_W-1:0] cpl_index = pending_fields[HELD_INDEX+:IDX_W];
  wire [STATUS_W-1:0] cpl_status = pending_fields[HELD_STATUS+:STATUS_W];
  wire [REASON_W-1:0] cpl_reason = pending_fields[HELD_REASON+:REASON_W];
  wire [DNB_RID_W-1:0] cpl_rule_id = pending_fields[HELD_RULE_ID+:DNB_RID_W];
  wire [DNB_ENTRY_AW-1:0] cpl_entries = pending_fields[HELD_ENTRIES+:DNB_ENTRY_AW];
  wire [MOVES_W-1:0] cpl_moves = pending_fields[HELD_MOVES+:MOVES_W];
  wire cpl_hard_fault = pending_fields[HELD_FAULT];

  reg [DNB_CPL_W-1:0] cpl_record;
  always @(*) begin
    cpl_record                                 = {DNB_CPL_W{1'b0}};
    cpl_record[DNB_CPLF_TAG+:DNB_TAG_W]        = cpl_tag;
    cpl_record[DNB_CPLF_INDEX+:IDX_W]          = cpl_index;
    cpl_record[DNB_CPLF_STATUS+:STATUS_W]      = cpl_status;
    cpl_record[DNB_CPLF_REASON+:REASON_W]      = cpl_reason;
    cpl_record[DNB_CPLF_RULE_ID+:DNB_RID_W]    = cpl_rule_id;
    cpl_record[DNB_CPLF_ENTRIES+:DNB_ENTRY_AW] = cpl_entries;
    cpl_record[DNB_CPLF_MOVES+:MOVES_W]        = cpl_moves;
    cpl_record[DNB_CPLF_PHASE]                 = cpl_phase;
  end

  wire cpl_busy;
  wire cpl_done;
  wire [1:0] cpl_resp;

  wire cpl_start = cpl_pending && !cpl_busy && !halted && slot_free;

  wire [CPL_BASE_W-1:0] cpl_record_base = cpl_base + {{(CPL_BASE_W - IDX_W) {1'b0}}, cpl_prod};

  dnb_hu_ring_cpl u_cpl (
      .clk        (clk),
      .rst_n      (rst_n),
      .cpl_start  (cpl_start),
      .cpl_addr   ({cpl_record_base, {DNB_CPL_BASE_LO_LSB{1'b0}}}),
      .cpl_record (cpl_record),
      .cpl_busy   (cpl_busy),
      .cpl_done   (cpl_done),
      .cpl_resp   (cpl_resp),
      .axi_awid   (axi_awid),
      .axi_awaddr (axi_awaddr),
      .axi_awlen  (axi_awlen),
      .axi_awsize (axi_awsize),
      .axi_awburst(axi_awburst),
      .axi_awvalid(axi_awvalid),
      .axi_awready(axi_awready),
      .axi_wdata  (axi_wdata),
      .axi_wstrb  (axi_wstrb),
      .axi_wlast  (axi_wlast),
      .axi_wvalid (axi_wvalid),
      .axi_wready (axi_wready),
      .axi_bid    (axi_bid),
      .axi_bresp  (axi_bresp),
      .axi_bvalid (axi_bvalid),
      .axi_bready (axi_bready)
  );

  wire cpl_ok = cpl_done && !cpl_resp[1];
  wire cpl_failed = cpl_done && cpl_resp[1];
  wire fault_halt = cpl_ok && cpl_hard_fault;

  // Address of the record whose command met the hard fault
  wire [CMD_BASE_W-1:0] fault_record_base = cmd_base + {{(CMD_BASE_W - IDX_W) {1'b0}}, cpl_index};

  // ===========================================================================
  // Ring indices and record buffer
  // ===========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_base_lo  <= {(32 - DNB_CMD_BASE_LO_LSB) {1'b0}};
      cmd_base_hi  <= {HI_W{1'b0}};
      cmd_size     <= {SIZE_W{1'b0}};
      cmd_prod     <= {IDX_W{1'b0}};
      cmd_cons     <= {IDX_W{1'b0}};
      buffer_valid <= 1'b0;
      buffer_index <= {IDX_W{1'b0}};
    end else begin

      // Host writes
      if (reg_write && sel_cmd_base_lo) cmd_base_lo <= merged_cmd_base_lo[31:DNB_CMD_BASE_LO_LSB];
      if (reg_write && sel_cmd_base_hi) cmd_base_hi <= merged_cmd_base_hi[HI_W-1:0];
      if (reg_write && sel_cmd_size) cmd_size <= merged_cmd_size[SIZE_W-1:0];
      if (reg_write && sel_cmd_prod) cmd_prod <= merged_cmd_prod[IDX_W-1:0];

      // Fetch and hand-off
      if (fetch_ok) begin
        cmd_cons     <= next_index(cmd_cons, cmd_size);
        buffer_valid <= 1'b1;
        buffer_index <= cmd_cons;
      end
      if (cmd_taken) buffer_valid <= 1'b0;

      // Base and size writes start the ring afresh
      if (cmd_ring_reset) begin
        cmd_prod     <= {IDX_W{1'b0}};
        cmd_cons     <= {IDX_W{1'b0}};
        buffer_valid <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Command in execution and its completion
  // ===========================================================================

  wire [HELD_W-1:0] taken_fields = {
    ue_hu_hard_fault,
    ue_hu_cpl_moves,
    ue_hu_cpl_entries,
    ue_hu_cpl_rule_id,
    ue_hu_cpl_reason,
    ue_hu_cpl_status,
    exec_index,
    exec_tag
  };

  // A completion taken on the edge that writes the head takes its place
  wire take_behind = cpl_pending && !cpl_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exec_busy      <= 1'b0;
      exec_tag       <= {DNB_TAG_W{1'b0}};
      exec_index     <= {IDX_W{1'b0}};
      cpl_pending    <= 1'b0;
      cpl_behind     <= 1'b0;
      pending_fields <= {HELD_W{1'b0}};
      behind_fields  <= {HELD_W{1'b0}};
    end else begin
      if (cmd_taken) begin
        exec_busy  <= 1'b1;
        exec_tag   <= hu_ue_cmd[DNB_CMDF_TAG+:DNB_TAG_W];
        exec_index <= buffer_index;
      end

      // Shift on an OKAY write
      if (cpl_ok) {cpl_pending, cpl_behind} <= {cpl_behind, 1'b0};
      if (cpl_ok && cpl_behind) pending_fields <= behind_fields;

      if (cpl_taken) begin
        exec_busy <= 1'b0;
        if (take_behind) begin
          cpl_behind    <= 1'b1;
          behind_fields <= taken_fields;
        end else begin
          cpl_pending    <= 1'b1;
          pending_fields <= taken_fields;
        end
      end

      // Completions held by a halt go with the ring they were meant for
      if (cpl_ring_reset) begin
        cpl_pending <= 1'b0;
        cpl_behind  <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Completion ring indices
  // ===========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_base_lo <= {(32 - DNB_CPL_BASE_LO_LSB) {1'b0}};
      cpl_base_hi <= {HI_W{1'b0}};
      cpl_size    <= {SIZE_W{1'b0}};
      cpl_prod    <= {IDX_W{1'b0}};
      cpl_phase   <= 1'b1;
      cpl_cons    <= {IDX_W{1'b0}};
    end else begin
      if (reg_write && sel_cpl_base_lo) cpl_base_lo <= merged_cpl_base_lo[31:DNB_CPL_BASE_LO_LSB];
      if (reg_write && sel_cpl_base_hi) cpl_base_hi <= merged_cpl_base_hi[HI_W-1:0];
      if (reg_write && sel_cpl_size) cpl_size <= merged_cpl_size[SIZE_W-1:0];
      if (reg_write && sel_cpl_cons) cpl_cons <= merged_cpl_cons[IDX_W-1:0];

      if (cpl_ok) begin
        cpl_prod <= next_index(cpl_prod, cpl_size);
        if ({1'b0, cpl_prod} + 1'b1 == cpl_size) cpl_phase <= !cpl_phase;
      end

      if (cpl_ring_reset) begin
        cpl_prod  <= {IDX_W{1'b0}};
        cpl_cons  <= {IDX_W{1'b0}};
        cpl_phase <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Halt, restart and error record
  // ===========================================================================

  // When two errors meet in one cycle the completion's is recorded, because
  // its statement comes last.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halted         <= 1'b0;
      resume_count   <= {HELD_COUNT_W{1'b0}};
      cpl_wait       <= 1'b0;
      err_channel    <= CHANNEL_FETCH;
      err_resp       <= 2'b00;
      err_index      <= {IDX_W{1'b0}};
      err_addr       <= {DNB_AXI_AW{1'b0}};
      ring_evt_cpl   <= 1'b0;
      ring_evt_error <= 1'b0;
    end else begin
      ring_evt_cpl <= cpl_ok;
      ring_evt_error <= fetch_beat_error || reencode_beat_error || cpl_failed || fault_halt;
      cpl_wait <= !halted && !resume_cpl && ((buffer_valid && !hu_pause && !exec_busy
                                              && !slot_guaranteed)
                                             || (cpl_pending && !cpl_busy && !slot_free));

      // Completions held by the halt are written before fetching resumes
      if (restart) begin
        halted       <= 1'b0;
        resume_count <= held_count - {{(HELD_COUNT_W - 1) {1'b0}}, cpl_ok};
      end
      if (cpl_ok && resume_cpl) resume_count <= resume_count - 1'b1;
      if (cpl_ring_reset) resume_count <= {HELD_COUNT_W{1'b0}};

      if (fetch_beat_error) begin
        halted       <= 1'b1;
        resume_count <= {HELD_COUNT_W{1'b0}};
        err_channel  <= CHANNEL_FETCH;
        err_resp     <= axi_rresp;
        err_index    <= cmd_cons;
        err_addr     <= axi_araddr;
      end
      if (reencode_beat_error) begin
        halted       <= 1'b1;
        resume_count <= {HELD_COUNT_W{1'b0}};
        err_channel  <= CHANNEL_BUFFER;
        err_resp     <= axi_rresp;
        err_index    <= exec_index;
        err_addr     <= axi_araddr;
      end
      if (cpl_failed) begin
        halted       <= 1'b1;
        resume_count <= {HELD_COUNT_W{1'b0}};
        err_channel  <= CHANNEL_CPL;
        err_resp     <= cpl_resp;
        err_index    <= cpl_prod;
        err_addr     <= axi_awaddr;
      end
      if (fault_halt) begin
        halted       <= 1'b1;
        resume_count <= {HELD_COUNT_W{1'b0}};
        err_channel  <= CHANNEL_FETCH;
        err_resp     <= 2'b00;
        err_index    <= cpl_index;
        err_addr     <= {fault_record_base, {DNB_CMD_BASE_LO_LSB{1'b0}}};
      end
    end
  end

  assign ring_hu_idle = !fetch_busy && !cpl_busy && !(cpl_pending && !halted);

  wire unused_bits = ^{
    merged_cmd_base_lo[DNB_CMD_BASE_LO_LSB-1:0],
    merged_cmd_base_hi[DNB_APB_DW-1:HI_W],
    merged_cpl_base_lo[DNB_CPL_BASE_LO_LSB-1:0],
    merged_cpl_base_hi[DNB_APB_DW-1:HI_W],
    merged_cmd_size[DNB_APB_DW-1:SIZE_W],
    merged_cpl_size[DNB_APB_DW-1:SIZE_W],
    merged_cmd_prod[DNB_APB_DW-1:IDX_W],
    merged_cpl_cons[DNB_APB_DW-1:IDX_W]
  };

endmodule
