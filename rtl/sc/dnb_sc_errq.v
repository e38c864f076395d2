// =============================================================================
// dnb_sc_errq.v : error queue, event filter and registers
// =============================================================================

module dnb_sc_errq #(
    parameter FILTER_ENTRIES = 4,
    parameter EPOCH_W        = 19
) (
    clk,
    rst_n,
    hu_rb_errq_valid,
    hu_rb_write,
    hu_rb_addr,
    hu_rb_wdata,
    hu_rb_strb,
    sc_hu_rb_ready,
    sc_hu_rb_rdata,
    sc_hu_rb_err,
    sc_err_valid,
    sc_err_source,
    sc_err_kind,
    sc_err_location,
    sc_err_info,
    rt_err_valid,
    rt_err_uncorrectable,
    rt_err_addr,
    hc_err_valid,
    hc_err_uncorrectable,
    hc_err_addr,
    as_err_valid,
    as_err_uncorrectable,
    as_err_addr,
    as_err_scrub,
    ss_err_valid,
    ss_err_uncorrectable,
    ss_err_addr,
    ss_err_lanes,
    re_err_valid,
    re_err_uncorrectable,
    re_err_addr,
    re_err_info,
    sc_evt_uncorrectable,
    sc_evt_overflow
);

  `include "dnb_params.vh"
  `include "dnb_regs.vh"

  // Event ports
  localparam PORTS = 6;
  localparam PORT_ARRAY = 0;
  localparam PORT_RULE_TABLE = 1;
  localparam PORT_COUNTER = 2;
  localparam PORT_ACTION = 3;
  localparam PORT_SHADOW = 4;
  localparam PORT_CODE_TABLE = 5;

  // Record {time, info, location, kind, source}
  localparam SOURCE_W = 4;
  localparam KIND_W = 2;
  localparam LOCATION_W = 16;
  localparam INFO_W = 16;
  localparam TIME_W = 16;
  localparam KEY_W = SOURCE_W + KIND_W + LOCATION_W;
  localparam EVENT_W = KEY_W + INFO_W;
  localparam RECORD_W = EVENT_W + TIME_W;
  localparam KEY_LSB = 0;
  localparam INFO_LSB = KEY_W;
  localparam TIME_LSB = EVENT_W;

  // Queue and counters
  localparam DEPTH = DNB_ERRQ_DEPTH;
  localparam QUEUE_AW = $clog2(DEPTH);
  localparam CLOCK_W = (EPOCH_W > 19) ? EPOCH_W : 19;
  localparam TIME_SHIFT = 3;
  localparam DROPPED_W = 16;
  localparam FILTER_AW = (FILTER_ENTRIES > 1) ? $clog2(FILTER_ENTRIES) : 1;
  localparam [31:0] LAST_FILTER = FILTER_ENTRIES - 1;
  localparam [PORTS-1:0] ONE_PORT = 1;

  // ===========================================================================
  // Ports
  // ===========================================================================
  input wire clk;
  input wire rst_n;

  // Register window
  input wire hu_rb_errq_valid;
  input wire hu_rb_write;
  input wire [DNB_APB_AW-1:0] hu_rb_addr;
  input wire [DNB_APB_DW-1:0] hu_rb_wdata;
  // ERRQ_POP uses byte 0 only
  // verilator lint_off UNUSEDSIGNAL
  input wire [3:0] hu_rb_strb;
  // verilator lint_on UNUSEDSIGNAL
  output wire sc_hu_rb_ready;
  output reg [DNB_APB_DW-1:0] sc_hu_rb_rdata;
  output reg sc_hu_rb_err;

  // Array scrubber, which names its own source
  input wire sc_err_valid;
  input wire [SOURCE_W-1:0] sc_err_source;
  input wire [KIND_W-1:0] sc_err_kind;
  input wire [LOCATION_W-1:0] sc_err_location;
  input wire [INFO_W-1:0] sc_err_info;

  // Rule table and counters
  input wire rt_err_valid;
  input wire rt_err_uncorrectable;
  input wire [DNB_RID_W-1:0] rt_err_addr;
  input wire hc_err_valid;
  input wire hc_err_uncorrectable;
  input wire [DNB_RID_W-1:0] hc_err_addr;

  // Action store, shadow store and code table backing copy
  input wire as_err_valid;
  input wire as_err_uncorrectable;
  input wire [DNB_ACT_AW-1:0] as_err_addr;
  input wire as_err_scrub;
  input wire ss_err_valid;
  input wire ss_err_uncorrectable;
  input wire [DNB_ENTRY_AW-1:0] ss_err_addr;
  input wire [DNB_SHADOW_LANES-1:0] ss_err_lanes;
  input wire re_err_valid;
  input wire re_err_uncorrectable;
  input wire [DNB_SLOT_AW+2:0] re_err_addr;
  input wire [3:0] re_err_info;

  // Interrupt causes
  output reg sc_evt_uncorrectable;
  output reg sc_evt_overflow;

  // ===========================================================================
  // Event records
  // ===========================================================================
  function [EVENT_W-1:0] event_record;
    input [SOURCE_W-1:0] source;
    input [KIND_W-1:0] kind;
    input [LOCATION_W-1:0] location;
    input [INFO_W-1:0] info;
    begin
      event_record = {info, location, kind, source};
    end
  endfunction

  function [KIND_W-1:0] ecc_kind;
    input uncorrectable;
    begin
      ecc_kind = uncorrectable ? DNB_EK_UNCORRECTABLE : DNB_EK_CORRECTED;
    end
  endfunction

  wire [PORTS-1:0] event_valid;
  wire [PORTS*EVENT_W-1:0] event_data;

  assign event_valid = {
    re_err_valid, ss_err_valid, as_err_valid, hc_err_valid, rt_err_valid, sc_err_valid
  };

  assign event_data[PORT_ARRAY*EVENT_W+:EVENT_W] =
      event_record(sc_err_source, sc_err_kind, sc_err_location, sc_err_info);
  assign event_data[PORT_RULE_TABLE*EVENT_W+:EVENT_W] = event_record(
      DNB_ES_RULE_TABLE, ecc_kind(rt_err_uncorrectable), {6'd0, rt_err_addr}, 16'd0);
  assign event_data[PORT_COUNTER*EVENT_W+:EVENT_W] = event_record(
      DNB_ES_COUNTER, ecc_kind(hc_err_uncorrectable), {6'd0, hc_err_addr}, 16'd0);
  assign event_data[PORT_ACTION*EVENT_W+:EVENT_W] = event_record(
      DNB_ES_ACTION, ecc_kind(as_err_uncorrectable), {5'd0, as_err_addr}, {15'd0, as_err_scrub});
  assign event_data[PORT_SHADOW*EVENT_W+:EVENT_W] = event_record(
      DNB_ES_SHADOW, ecc_kind(ss_err_uncorrectable), {6'd0, ss_err_addr}, {9'd0, ss_err_lanes});
  assign event_data[PORT_CODE_TABLE*EVENT_W+:EVENT_W] = event_record(
      DNB_ES_CODE_TABLE, ecc_kind(re_err_uncorrectable), {7'd0, re_err_addr}, {12'd0, re_err_info});

  // ===========================================================================
  // Free-running clock for time stamps and filter epochs
  // ===========================================================================
  reg [CLOCK_W-1:0] errq_clock;
  wire epoch_end = &errq_clock[EPOCH_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      errq_clock <= {CLOCK_W{1'b0}};
    end else begin
      errq_clock <= errq_clock + 1'b1;
    end
  end

  // ===========================================================================
  // Repeat filter, the last locations logged from each port
  // ===========================================================================

  // An event equal in source, kind and location to one that its port logged
  // in the current epoch is a repeat. A persistent error, such as a
  // double-bit action word that every lookup reads, is therefore logged again
  // at most once per epoch instead of once per lookup.
  wire [PORTS-1:0] repeat_event;
  wire [PORTS-1:0] accept;
  wire [PORTS-1:0] drop;
  wire [PORTS-1:0] drain;
  wire [PORTS-1:0] hold_valid;
  wire [PORTS*RECORD_W-1:0] hold_record;

  genvar port;
  genvar entry;
  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_port
      wire [KEY_W-1:0] key = event_data[port*EVENT_W+KEY_LSB+:KEY_W];
      wire [FILTER_ENTRIES-1:0] hit;
      reg [FILTER_ENTRIES-1:0] filter_valid;
      reg [FILTER_ENTRIES*KEY_W-1:0] filter_key;
      reg [FILTER_AW-1:0] filter_ptr;
      reg port_hold_valid;
      reg [RECORD_W-1:0] port_hold_record;

      for (entry = 0; entry < FILTER_ENTRIES; entry = entry + 1) begin : g_entry
        assign hit[entry] = filter_valid[entry] & (filter_key[entry*KEY_W+:KEY_W] == key);
      end

      assign repeat_event[port] = |hit;
      assign accept[port] = event_valid[port] & ~repeat_event[port] &
          (~port_hold_valid | drain[port]);
      assign drop[port] = event_valid[port] & ~repeat_event[port] & port_hold_valid &
          ~drain[port];
      assign hold_valid[port] = port_hold_valid;
      assign hold_record[port*RECORD_W+:RECORD_W] = port_hold_record;

      // Filter entries, replaced in turn
      integer slot;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          filter_valid <= {FILTER_ENTRIES{1'b0}};
          filter_key   <= {FILTER_ENTRIES * KEY_W{1'b0}};
          filter_ptr   <= {FILTER_AW{1'b0}};
        end else begin
          if (epoch_end) begin
            filter_valid <= {FILTER_ENTRIES{1'b0}};
          end
          if (accept[port]) begin
            for (slot = 0; slot < FILTER_ENTRIES; slot = slot + 1) begin
              if (filter_ptr == slot[FILTER_AW-1:0]) begin
                filter_valid[slot]             <= 1'b1;
                filter_key[slot*KEY_W+:KEY_W] <= key;
              end
            end
            filter_ptr <= (filter_ptr == LAST_FILTER[FILTER_AW-1:0]) ? {FILTER_AW{1'b0}} : filter_ptr + 1'b1;
          end
        end
      end

      // Holding register, one record per port
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          port_hold_valid  <= 1'b0;
          port_hold_record <= {RECORD_W{1'b0}};
        end else if (accept[port]) begin
          port_hold_valid  <= 1'b1;
          port_hold_record <= {errq_clock[TIME_SHIFT+:TIME_W], event_data[port*EVENT_W+:EVENT_W]};
        end else if (drain[port]) begin
          port_hold_valid <= 1'b0;
        end
      end
    end
  endgenerate

  // ===========================================================================
  // Round-robin drain into the queue
  // ===========================================================================
  reg [PORTS-1:0] arb_last;
  reg [PORTS-1:0] arb_grant;
  wire queue_full;
  wire [RECORD_W-1:0] push_record;

  // The port after the last one granted comes first
  integer step;
  integer pick;
  always @(*) begin
    arb_grant = {PORTS{1'b0}};
    for (step = PORTS; step >= 1; step = step - 1) begin
      for (pick = 0; pick < PORTS; pick = pick + 1) begin
        if (arb_last[(pick+PORTS-step)%PORTS] && hold_valid[pick]) begin
          arb_grant = ONE_PORT << pick;
        end
      end
    end
  end

  assign drain = arb_grant & {PORTS{~queue_full}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_last <= ONE_PORT << (PORTS - 1);
    end else if (|drain) begin
      arb_last <= drain;
    end
  end

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < RECORD_W; bit_index = bit_index + 1) begin : g_push
      wire [PORTS-1:0] column;
      for (port = 0; port < PORTS; port = port + 1) begin : g_column
        assign column[port] = hold_record[port*RECORD_W+bit_index];
      end
      assign push_record[bit_index] = |(column & arb_grant);
    end
  endgenerate

  // ===========================================================================
  // Queue
  // ===========================================================================
  wire pop;
  wire queue_empty;
  wire [RECORD_W-1:0] head;
  wire [QUEUE_AW:0] queue_count;

  dnb_fifo #(
      .WIDTH(RECORD_W),
      .DEPTH(DEPTH),
      .AW   (QUEUE_AW)
  ) u_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_i     (|drain),
      .push_data_i(push_record),
      .full_o     (queue_full),
      .pop_i      (pop),
      .pop_data_o (head),
      .empty_o    (queue_empty),
      .count_o    (queue_count)
  );

  // ===========================================================================
  // Overflow and interrupt causes
  // ===========================================================================
  reg errq_overflow;
  reg [DROPPED_W-1:0] errq_dropped;
  wire clear_overflow;
  wire [2:0] drop_count;
  wire [DROPPED_W:0] dropped_sum;
  wire [PORTS-1:0] accept_severe;

  assign drop_count = {2'b00, drop[0]} + {2'b00, drop[1]} + {2'b00, drop[2]} +
                      {2'b00, drop[3]} + {2'b00, drop[4]} + {2'b00, drop[5]};

  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_severe
      assign accept_severe[port] = accept[port] &
          (event_data[port*EVENT_W+SOURCE_W+:KIND_W] != DNB_EK_CORRECTED);
    end
  endgenerate

  // A drop in the cycle of the clear is kept
  assign dropped_sum = (clear_overflow ? {(DROPPED_W + 1) {1'b0}} : {1'b0, errq_dropped}) +
                       {{(DROPPED_W - 2) {1'b0}}, drop_count};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      errq_overflow        <= 1'b0;
      errq_dropped         <= {DROPPED_W{1'b0}};
      sc_evt_overflow      <= 1'b0;
      sc_evt_uncorrectable <= 1'b0;
    end else begin
      errq_overflow        <= (errq_overflow & ~clear_overflow) | (|drop);
      errq_dropped         <= dropped_sum[DROPPED_W] ? {DROPPED_W{1'b1}} :
          dropped_sum[DROPPED_W-1:0];
      sc_evt_overflow      <= |drop;
      sc_evt_uncorrectable <= |accept_severe;
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  wire is_status = (hu_rb_addr == DNB_REG_ERRQ_STATUS);
  wire is_data0 = (hu_rb_addr == DNB_REG_ERRQ_DATA0);
  wire is_data1 = (hu_rb_addr == DNB_REG_ERRQ_DATA1);
  wire is_pop = (hu_rb_addr == DNB_REG_ERRQ_POP);
  wire write_pop = hu_rb_errq_valid & hu_rb_write & is_pop & hu_rb_strb[0];

  assign sc_hu_rb_ready = hu_rb_errq_valid;
  assign pop = write_pop & hu_rb_wdata[DNB_EQPOP_POP] & ~queue_empty;
  assign clear_overflow = write_pop & hu_rb_wdata[DNB_EQPOP_CLEAR_OVERFLOW];

  always @(*) begin
    sc_hu_rb_rdata = {DNB_APB_DW{1'b0}};
    sc_hu_rb_err   = 1'b0;
    if (hu_rb_errq_valid) begin
      if (is_pop) begin
        sc_hu_rb_err = 1'b0;
      end else if (is_status || is_data0 || is_data1) begin
        sc_hu_rb_err = hu_rb_write;
        if (!hu_rb_write && is_status) begin
          sc_hu_rb_rdata[DNB_EQSTAT_COUNT+:QUEUE_AW+1]   = queue_count;
          sc_hu_rb_rdata[DNB_EQSTAT_OVERFLOW]            = errq_overflow;
          sc_hu_rb_rdata[DNB_EQSTAT_DROPPED+:DROPPED_W] = errq_dropped;
        end else if (!hu_rb_write && is_data0 && !queue_empty) begin
          sc_hu_rb_rdata[DNB_EQREC_SOURCE+:SOURCE_W]     = head[0+:SOURCE_W];
          sc_hu_rb_rdata[DNB_EQREC_KIND+:KIND_W]         = head[SOURCE_W+:KIND_W];
          sc_hu_rb_rdata[DNB_EQREC_VALID]                = 1'b1;
          sc_hu_rb_rdata[DNB_EQREC_LOCATION+:LOCATION_W] = head[SOURCE_W+KIND_W+:LOCATION_W];
        end else if (!hu_rb_write && is_data1 && !queue_empty) begin
          sc_hu_rb_rdata = {head[TIME_LSB+:TIME_W], head[INFO_LSB+:INFO_W]};
        end
      end else begin
        sc_hu_rb_err = 1'b1;
      end
    end
  end

endmodule
