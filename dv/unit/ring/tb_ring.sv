// =============================================================================
// tb_ring.sv : command and completion ring unit testbench
// =============================================================================
module tb_ring;

  `include "dnb_params.vh"
  `include "dnb_regs.vh"

  localparam int WATCHDOG = 2_000_000;
  localparam int MAX_REPORT = 40;
  localparam int STALL_LIMIT = 20_000;

  // Cycles that a posted completion may wait while fewer than two are held
  localparam int CPL_TAKE_LIMIT = 4;

  // Cycles from CTRL.PAUSE clearing to the fetch of a posted record. This is
  // the bench's own margin, since the interface gives no figure.
  localparam int FETCH_LIMIT = 32;

  // Ring registers, offsets of the interface specification
  localparam bit [11:0] CMD_BASE_LO = 12'h200;
  localparam bit [11:0] CMD_BASE_HI = 12'h204;
  localparam bit [11:0] CMD_SIZE = 12'h208;
  localparam bit [11:0] CMD_PROD = 12'h20C;
  localparam bit [11:0] CMD_CONS = 12'h210;
  localparam bit [11:0] CPL_BASE_LO = 12'h220;
  localparam bit [11:0] CPL_BASE_HI = 12'h224;
  localparam bit [11:0] CPL_SIZE = 12'h228;
  localparam bit [11:0] CPL_PROD = 12'h22C;
  localparam bit [11:0] CPL_CONS = 12'h230;
  localparam bit [11:0] RING_STATUS = 12'h240;
  localparam bit [11:0] RING_CTRL = 12'h244;
  localparam bit [11:0] RING_ERR_INFO = 12'h248;
  localparam bit [11:0] RING_ERR_ADDR_LO = 12'h24C;
  localparam bit [11:0] RING_ERR_ADDR_HI = 12'h250;

  localparam bit [1:0] RESP_OKAY = 2'b00;
  localparam bit [1:0] RESP_SLVERR = 2'b10;
  localparam bit [1:0] RESP_DECERR = 2'b11;

  localparam bit [1:0] CHANNEL_FETCH = 2'd0;
  localparam bit [1:0] CHANNEL_CPL = 2'd1;
  localparam bit [1:0] CHANNEL_BUFFER = 2'd2;

  // Records of the re-encode buffer that the bench reads
  localparam int BUFFER_RECORDS = 40;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic [3:0] axi_awid;
  logic [39:0] axi_awaddr;
  logic [7:0] axi_awlen;
  logic [2:0] axi_awsize;
  logic [1:0] axi_awburst;
  logic axi_awvalid;
  logic axi_awready;
  logic [63:0] axi_wdata;
  logic [7:0] axi_wstrb;
  logic axi_wlast;
  logic axi_wvalid;
  logic axi_wready;
  logic [3:0] axi_bid;
  logic [1:0] axi_bresp;
  logic axi_bvalid;
  logic axi_bready;
  logic [3:0] axi_arid;
  logic [39:0] axi_araddr;
  logic [7:0] axi_arlen;
  logic [2:0] axi_arsize;
  logic [1:0] axi_arburst;
  logic axi_arvalid;
  logic axi_arready;
  logic [3:0] axi_rid;
  logic [63:0] axi_rdata;
  logic [1:0] axi_rresp;
  logic axi_rlast;
  logic axi_rvalid;
  logic axi_rready;

  logic hu_rb_ring_valid = 1'b0;
  logic hu_rb_write = 1'b0;
  logic [11:0] hu_rb_addr = '0;
  logic [31:0] hu_rb_wdata = '0;
  logic [3:0] hu_rb_strb = '0;
  logic ring_hu_rb_ready;
  logic [31:0] ring_hu_rb_rdata;
  logic ring_hu_rb_err;

  logic ms_init_done = 1'b0;
  logic hu_pause = 1'b1;
  logic hu_paused;
  logic ring_hu_idle;
  logic ring_evt_cpl;
  logic ring_evt_error;

  logic hu_ue_cmd_valid;
  logic [1023:0] hu_ue_cmd;
  logic ue_hu_cmd_ready;
  logic ue_hu_cpl_valid;
  logic [3:0] ue_hu_cpl_status;
  logic [7:0] ue_hu_cpl_reason;
  logic [9:0] ue_hu_cpl_rule_id;
  logic [9:0] ue_hu_cpl_entries;
  logic [15:0] ue_hu_cpl_moves;
  logic hu_ue_cpl_ready;
  logic ue_hu_hard_fault;

  logic rs_hu_rd_req = 1'b0;
  logic [39:0] rs_hu_rd_addr = '0;
  logic hu_rs_rd_done;
  logic [1023:0] hu_rs_rd_data;
  logic hu_rs_rd_err;

  dnb_hu_ring dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .axi_awid         (axi_awid),
      .axi_awaddr       (axi_awaddr),
      .axi_awlen        (axi_awlen),
      .axi_awsize       (axi_awsize),
      .axi_awburst      (axi_awburst),
      .axi_awvalid      (axi_awvalid),
      .axi_awready      (axi_awready),
      .axi_wdata        (axi_wdata),
      .axi_wstrb        (axi_wstrb),
      .axi_wlast        (axi_wlast),
      .axi_wvalid       (axi_wvalid),
      .axi_wready       (axi_wready),
      .axi_bid          (axi_bid),
      .axi_bresp        (axi_bresp),
      .axi_bvalid       (axi_bvalid),
      .axi_bready       (axi_bready),
      .axi_arid         (axi_arid),
      .axi_araddr       (axi_araddr),
      .axi_arlen        (axi_arlen),
      .axi_arsize       (axi_arsize),
      .axi_arburst      (axi_arburst),
      .axi_arvalid      (axi_arvalid),
      .axi_arready      (axi_arready),
      .axi_rid          (axi_rid),
      .axi_rdata        (axi_rdata),
      .axi_rresp        (axi_rresp),
      .axi_rlast        (axi_rlast),
      .axi_rvalid       (axi_rvalid),
      .axi_rready       (axi_rready),
      .hu_rb_ring_valid (hu_rb_ring_valid),
      .hu_rb_write      (hu_rb_write),
      .hu_rb_addr       (hu_rb_addr),
      .hu_rb_wdata      (hu_rb_wdata),
      .hu_rb_strb       (hu_rb_strb),
      .ring_hu_rb_ready (ring_hu_rb_ready),
      .ring_hu_rb_rdata (ring_hu_rb_rdata),
      .ring_hu_rb_err   (ring_hu_rb_err),
      .ms_init_done     (ms_init_done),
      .hu_pause         (hu_pause),
      .hu_paused        (hu_paused),
      .ring_hu_idle     (ring_hu_idle),
      .ring_evt_cpl     (ring_evt_cpl),
      .ring_evt_error   (ring_evt_error),
      .hu_ue_cmd_valid  (hu_ue_cmd_valid),
      .hu_ue_cmd        (hu_ue_cmd),
      .ue_hu_cmd_ready  (ue_hu_cmd_ready),
      .ue_hu_cpl_valid  (ue_hu_cpl_valid),
      .ue_hu_cpl_status (ue_hu_cpl_status),
      .ue_hu_cpl_reason (ue_hu_cpl_reason),
      .ue_hu_cpl_rule_id(ue_hu_cpl_rule_id),
      .ue_hu_cpl_entries(ue_hu_cpl_entries),
      .ue_hu_cpl_moves  (ue_hu_cpl_moves),
      .hu_ue_cpl_ready  (hu_ue_cpl_ready),
      .ue_hu_hard_fault (ue_hu_hard_fault),
      .rs_hu_rd_req     (rs_hu_rd_req),
      .rs_hu_rd_addr    (rs_hu_rd_addr),
      .hu_rs_rd_done    (hu_rs_rd_done),
      .hu_rs_rd_data    (hu_rs_rd_data),
      .hu_rs_rd_err     (hu_rs_rd_err)
  );

  // ===========================================================================
  // Reporting
  // ===========================================================================
  int cycle = 0;
  int errors = 0;
  int checks = 0;

  function automatic void fail(string what);
    errors++;
    if (errors <= MAX_REPORT) $error("tb_ring cycle %0d: %s", cycle, what);
  endfunction

  function automatic void check(bit condition, string what);
    checks++;
    if (!condition) fail(what);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "tb_ring: watchdog at cycle %0d", cycle);
  end

  // ===========================================================================
  // Stimulus knobs
  // ===========================================================================
  int arready_pct = 50;
  int rvalid_pct = 60;
  int awready_pct = 50;
  int wready_pct = 50;
  int bdelay_max = 6;
  int take_pct = 40;
  int exec_max = 40;
  int hard_fault_pct = 0;
  int read_error_pct = 0;
  int write_error_pct = 0;
  int reencode_pct = 0;
  int buffer_error_pct = 0;
  int read_gap_max = 12;
  int back_to_back_pct = 30;
  int error_beat = -1;

  function automatic bit chance(int pct);
    return int'($urandom_range(99)) < pct;
  endfunction

  // ===========================================================================
  // System memory
  // ===========================================================================
  logic [63:0] mem[bit [36:0]];

  function automatic logic [63:0] mem_read(bit [36:0] word);
    if (mem.exists(word)) return mem[word];
    return {27'h5EED, word};
  endfunction

  // ===========================================================================
  // Ring model of the bench
  // ===========================================================================
  typedef struct {
    int unsigned   index;
    logic [1023:0] record;
  } command_t;

  typedef struct {
    int unsigned index;
    logic [15:0] tag;
    logic [3:0] status;
    logic [7:0] reason;
    logic [9:0] rule_id;
    logic [9:0] entries;
    logic [15:0] moves;
    bit hard_fault;
  } completion_t;

  bit [39:0] cmd_base;
  bit [39:0] cpl_base;
  int unsigned cmd_size;
  int unsigned cpl_size;
  int unsigned host_prod;
  int unsigned host_cpl_cons;
  int unsigned model_cpl_prod;
  bit model_phase;

  command_t expect_cmd[$];
  completion_t expect_cpl[$];
  int unsigned written_slots[$];

  // Index and tag of every command the engine holds
  int unsigned exec_index[$];
  logic [15:0] exec_tag[$];

  // Buffer reads that the command in execution still makes, as a re-encode
  int reads_left = 0;
  bit sequencer_busy = 1'b0;
  bit engine_hold = 1'b0;

  int handed = 0;
  int completed = 0;
  int written = 0;
  int evt_cpl_seen = 0;
  int evt_error_seen = 0;
  int halts_expected = 0;
  int prefetch_overlap = 0;
  int fetch_errors = 0;
  int write_errors = 0;
  int hard_faults = 0;
  int restarts = 0;
  int pause_checks = 0;
  bit cpl_first_due = 1'b0;

  // Completions held at the last RESTART and not yet written, and the slot
  // and tag of every completion written
  int held_to_write = 0;
  int unsigned landed_slot[$];
  logic [15:0] landed_tag[$];

  // Expected error record, the latest error first
  bit bench_halted = 1'b0;
  bit [1:0] expect_channel;
  bit [1:0] expect_resp;
  int unsigned expect_index;
  bit [39:0] expect_addr;
  int expect_cycle = -1;
  bit expect_fetch_failed;

  function automatic void expect_halt(bit [1:0] channel, bit [1:0] resp, int unsigned index,
                                      bit [39:0] addr);
    // Two errors on one edge: the completion's is recorded
    if (expect_cycle == cycle && expect_channel == CHANNEL_CPL && channel != CHANNEL_CPL
        && bench_halted) begin
      halts_expected++;
      return;
    end
    bench_halted   = 1'b1;
    expect_channel = channel;
    expect_resp    = resp;
    expect_index   = index;
    expect_addr    = addr;
    expect_cycle   = cycle;
    expect_fetch_failed = channel == CHANNEL_FETCH && resp != RESP_OKAY;
    halts_expected++;
  endfunction

  // Re-encode buffer, apart from both rings
  bit [39:0] buffer_base;

  function automatic bit in_buffer(bit [39:0] addr);
    return addr >= buffer_base && addr < buffer_base + 40'(128 * BUFFER_RECORDS);
  endfunction

  function automatic int unsigned ring_next(int unsigned index, int unsigned size);
    return (index + 1 == size) ? 0 : index + 1;
  endfunction

  function automatic int unsigned cpl_free(int unsigned prod, int unsigned cons, int unsigned size);
    if (size == 0) return 0;
    return (cons + size - prod - 1) % size;
  endfunction

  // Completion record of the interface specification, section 8.6
  function automatic logic [127:0] cpl_record(completion_t c, bit phase);
    logic [127:0] r;
    r         = '0;
    r[15:0]   = c.tag;
    r[25:16]  = 10'(c.index);
    r[35:32]  = c.status;
    r[47:40]  = c.reason;
    r[73:64]  = c.rule_id;
    r[89:80]  = c.entries;
    r[111:96] = c.moves;
    r[127]    = phase;
    return r;
  endfunction

  // ===========================================================================
  // AXI4 read subordinate
  // ===========================================================================
  int read_bursts = 0;
  int buffer_bursts = 0;
  int buffer_errors = 0;
  bit buffer_issued = 1'b0;
  bit buffer_burst_failed = 1'b0;
  bit read_open = 1'b0;
  bit read_buffer = 1'b0;
  bit [39:0] read_addr;
  int read_beat;
  int read_error_beat;
  bit [1:0] read_error_resp;
  bit read_error_noted;
  int read_stall;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_arready <= 1'b0;
      axi_rvalid  <= 1'b0;
      axi_rdata   <= '0;
      axi_rresp   <= RESP_OKAY;
      axi_rlast   <= 1'b0;
      axi_rid     <= '0;
      read_open   <= 1'b0;
    end else begin
      automatic bit beat_taken = axi_rvalid && axi_rready;
      automatic int next_beat = read_beat;
      automatic bit open_now = read_open;

      // Address
      if (axi_arvalid && axi_arready) begin
        automatic bit is_buffer = in_buffer(axi_araddr);
        check(!read_open, "AR accepted while a read burst is open");
        check(axi_arlen == 8'd15 && axi_arsize == 3'd3 && axi_arburst == 2'b01 && axi_arid == 0,
              $sformatf(
              "read burst len %0d size %0d burst %0d id %0d",
              axi_arlen,
              axi_arsize,
              axi_arburst,
              axi_arid
              ));
        if (is_buffer) begin
          check(rs_hu_rd_req && !buffer_issued && axi_araddr == rs_hu_rd_addr, $sformatf(
                "buffer burst at 0x%010h, request %0b at 0x%010h, issued %0b",
                axi_araddr,
                rs_hu_rd_req,
                rs_hu_rd_addr,
                buffer_issued
                ));
          buffer_issued = 1'b1;
          buffer_burst_failed = 1'b0;
          buffer_bursts++;
        end else begin
          check(
              axi_araddr >= cmd_base && ((axi_araddr - cmd_base) % 128) == 0
                && (axi_araddr - cmd_base) / 128 < cmd_size,
              $sformatf("fetch address 0x%010h outside the command ring", axi_araddr));
          read_bursts++;
        end
        read_addr <= axi_araddr;
        read_buffer <= is_buffer;
        read_beat <= 0;
        next_beat = 0;
        open_now  = 1'b1;
        read_open        <= 1'b1;
        read_error_noted <= 1'b0;
        if (chance(is_buffer ? buffer_error_pct : read_error_pct)) begin
          read_error_beat <= (error_beat >= 0) ? error_beat : $urandom_range(15);
          read_error_resp <= chance(50) ? RESP_SLVERR : RESP_DECERR;
        end else begin
          read_error_beat <= -1;
        end
      end
      axi_arready <= chance(arready_pct);

      // Data
      if (beat_taken) begin
        if (axi_rresp != RESP_OKAY && !read_error_noted) begin
          read_error_noted <= 1'b1;
          if (read_buffer) begin
            buffer_errors++;
            buffer_burst_failed = 1'b1;
            if (exec_index.size() == 0) fail("buffer read with no command in execution");
            else expect_halt(CHANNEL_BUFFER, axi_rresp, exec_index[0], read_addr);
          end else begin
            fetch_errors++;
            expect_halt(CHANNEL_FETCH, axi_rresp, (read_addr - cmd_base) / 128, read_addr);
          end
        end
        next_beat = read_beat + 1;
        read_beat <= next_beat;
        if (axi_rlast) begin
          read_open <= 1'b0;
          open_now = 1'b0;
        end
        axi_rvalid <= 1'b0;
      end
      if (read_open && open_now && (!axi_rvalid || beat_taken) && next_beat < 16 && chance(
              rvalid_pct
          )) begin
        automatic bit [39:0] beat_addr = read_addr + 40'(8 * next_beat);
        axi_rvalid <= 1'b1;

        // Data of a failed beat is garbage, so a record kept from it shows
        axi_rdata <= (next_beat == read_error_beat) ? ~mem_read(
            beat_addr[39:3]
        ) : mem_read(
            beat_addr[39:3]
        );
        axi_rresp <= (next_beat == read_error_beat) ? read_error_resp : RESP_OKAY;
        axi_rlast <= (next_beat == 15);
      end

      // Every started beat is taken in the end
      read_stall <= (axi_rvalid && !axi_rready) ? read_stall + 1 : 0;
      if (read_stall > 1000) fail("read beat never taken");
    end
  end

  // ===========================================================================
  // AXI4 write subordinate
  // ===========================================================================
  int write_bursts = 0;
  bit [39:0] write_addr_q[$];
  logic [127:0] write_data_q[$];
  logic [63:0] write_low;
  int write_beat = 0;
  int bdelay = 0;
  bit [1:0] write_resp;
  bit [39:0] bvalid_addr;
  logic [127:0] bvalid_data;
  bit b_hold = 1'b0;

  task automatic completion_landed(bit [39:0] addr, logic [127:0] data);
    int unsigned slot;
    slot = (addr - cpl_base) / 16;
    written++;
    check(slot == model_cpl_prod, $sformatf(
          "completion written at slot %0d, expected %0d", slot, model_cpl_prod));
    check(cpl_free(model_cpl_prod, host_cpl_cons, cpl_size) >= 1, $sformatf(
          "completion written at slot %0d with CPL_CONS %0d: slot before CPL_CONS",
          slot,
          host_cpl_cons
          ));
    if (expect_cpl.size() == 0) begin
      fail("completion written with none expected");
    end else begin
      automatic completion_t c = expect_cpl.pop_front();
      automatic logic [127:0] want = cpl_record(c, model_phase);
      landed_tag.push_back(c.tag);
      check(data === want, $sformatf("completion record 0x%032h, expected 0x%032h", data, want));
      if (c.hard_fault) begin
        hard_faults++;
        expect_halt(CHANNEL_FETCH, RESP_OKAY, c.index, cmd_base + 40'(128 * c.index));
      end
    end
    mem[addr[39:3]]   = data[63:0];
    mem[addr[39:3]+1] = data[127:64];
    written_slots.push_back(slot);
    landed_slot.push_back(slot);
    if (model_cpl_prod + 1 == cpl_size) model_phase = !model_phase;
    model_cpl_prod = ring_next(model_cpl_prod, cpl_size);
    if (held_to_write > 0) held_to_write--;
    cpl_first_due = held_to_write > 0;
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_awready <= 1'b0;
      axi_wready  <= 1'b0;
      axi_bvalid  <= 1'b0;
      axi_bresp   <= RESP_OKAY;
      axi_bid     <= '0;
      write_addr_q.delete();
      write_data_q.delete();
      write_beat = 0;
    end else begin
      if (axi_awvalid && axi_awready) begin
        check(write_addr_q.size() == 0 && !axi_bvalid, "AW accepted while a write burst is open");
        check(axi_awlen == 8'd1 && axi_awsize == 3'd3 && axi_awburst == 2'b01 && axi_awid == 0,
              "completion burst shape");
        check(
            axi_awaddr >= cpl_base && ((axi_awaddr - cpl_base) % 16) == 0
              && (axi_awaddr - cpl_base) / 16 < cpl_size,
            $sformatf("completion address 0x%010h outside the completion ring", axi_awaddr));
        write_addr_q.push_back(axi_awaddr);
        write_bursts++;
      end
      axi_awready <= chance(awready_pct);

      if (axi_wvalid && axi_wready) begin
        check(axi_wstrb == 8'hFF, "completion beat strobes");
        check(axi_wlast == (write_beat == 1), "WLAST on the wrong beat");
        if (write_beat == 0) begin
          write_low  = axi_wdata;
          write_beat = 1;
        end else begin
          write_data_q.push_back({axi_wdata, write_low});
          write_beat = 0;
        end
      end
      axi_wready <= chance(wready_pct);

      // Response
      if (axi_bvalid && axi_bready) begin
        axi_bvalid <= 1'b0;
        if (axi_bresp == RESP_OKAY) begin
          completion_landed(bvalid_addr, bvalid_data);
        end else begin
          write_errors++;
          expect_halt(CHANNEL_CPL, axi_bresp, (bvalid_addr - cpl_base) / 16, bvalid_addr);
        end
      end else if (!axi_bvalid && !b_hold && write_addr_q.size() > 0 && write_data_q.size() > 0)
          begin
        if (bdelay == 0) begin
          bdelay = $urandom_range(bdelay_max);
        end else if (bdelay == 1) begin
          bdelay = 0;
          bvalid_addr = write_addr_q.pop_front();
          bvalid_data = write_data_q.pop_front();
          axi_bvalid <= 1'b1;
          if (chance(write_error_pct)) axi_bresp <= chance(50) ? RESP_SLVERR : RESP_DECERR;
          else axi_bresp <= RESP_OKAY;
        end else begin
          bdelay--;
        end
      end
    end
  end

  // ===========================================================================
  // Update engine
  // ===========================================================================
  bit engine_busy = 1'b0;
  int engine_wait = 0;
  bit engine_hard = 1'b0;
  int cpl_refused = 0;

  // A posted completion is taken at once while fewer than two are held. The
  // bench's count can be one short on the edge that writes one, so a few
  // cycles are allowed.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_refused <= 0;
    end else if (ue_hu_cpl_valid && !hu_ue_cpl_ready && expect_cpl.size() < 2) begin
      cpl_refused <= cpl_refused + 1;
      if (cpl_refused == CPL_TAKE_LIMIT) begin
        fail($sformatf("completion not taken with %0d held", expect_cpl.size()));
      end
    end else begin
      cpl_refused <= 0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ue_hu_cmd_ready   <= 1'b0;
      ue_hu_cpl_valid   <= 1'b0;
      ue_hu_hard_fault  <= 1'b0;
      ue_hu_cpl_status  <= '0;
      ue_hu_cpl_reason  <= '0;
      ue_hu_cpl_rule_id <= '0;
      ue_hu_cpl_entries <= '0;
      ue_hu_cpl_moves   <= '0;
      engine_busy       <= 1'b0;
    end else begin
      if (hu_ue_cmd_valid && ue_hu_cmd_ready) begin
        handed++;
        if (expect_cmd.size() == 0) begin
          fail("record handed over with none expected");
        end else begin
          automatic command_t want = expect_cmd.pop_front();
          check(hu_ue_cmd === want.record, $sformatf(
                "record handed over differs from ring index %0d (tag 0x%04h, expected 0x%04h)",
                want.index,
                hu_ue_cmd[63:48],
                want.record[63:48]
                ));
          exec_index.push_back(want.index);
        end
        exec_tag.push_back(hu_ue_cmd[63:48]);
        check(!hu_pause, "record handed over while paused");
        check(cpl_free(model_cpl_prod, host_cpl_cons, cpl_size) >= 1 + expect_cpl.size(),
              "record handed over without a completion slot");
        check(expect_cpl.size() <= 1, "record handed over with two completions held");
        engine_busy <= 1'b1;
        engine_wait <= $urandom_range(exec_max);
        ue_hu_cmd_ready <= 1'b0;
        if (chance(reencode_pct)) reads_left = $urandom_range(1, 4);
      end else begin
        ue_hu_cmd_ready <= !engine_busy && chance(take_pct);
      end

      if (ue_hu_cpl_valid && hu_ue_cpl_ready) begin
        automatic completion_t c;
        c.index      = exec_index.pop_front();
        c.tag        = exec_tag.pop_front();
        c.status     = ue_hu_cpl_status;
        c.reason     = ue_hu_cpl_reason;
        c.rule_id    = ue_hu_cpl_rule_id;
        c.entries    = ue_hu_cpl_entries;
        c.moves      = ue_hu_cpl_moves;
        c.hard_fault = ue_hu_hard_fault;
        expect_cpl.push_back(c);
        completed++;
        ue_hu_cpl_valid  <= 1'b0;
        ue_hu_hard_fault <= 1'b0;
        engine_busy      <= 1'b0;
      end else if (engine_busy && !ue_hu_cpl_valid && reads_left == 0 && !sequencer_busy
                   && !engine_hold) begin
        if (engine_wait == 0) begin
          engine_hard = chance(hard_fault_pct);
          ue_hu_cpl_valid   <= 1'b1;
          ue_hu_hard_fault  <= engine_hard;
          ue_hu_cpl_status  <= engine_hard ? 4'd6 : 4'($urandom_range(6));
          ue_hu_cpl_reason  <= 8'($urandom);
          ue_hu_cpl_rule_id <= 10'($urandom);
          ue_hu_cpl_entries <= 10'($urandom);
          ue_hu_cpl_moves   <= 16'($urandom);
        end else begin
          engine_wait <= engine_wait - 1;
        end
      end
    end
  end


  // ===========================================================================
  // Re-encode sequencer
  // ===========================================================================
  int buffer_reads_ok = 0;
  int buffer_reads_failed = 0;
  int buffer_refusals = 0;
  int buffer_races = 0;
  int buffer_behind = 0;
  bit buffer_ar_seen = 1'b0;

  // One buffer read from the cycle after an edge. Its data comes from the
  // memory, its error flag from the memory's error on its burst or from a
  // halt that kept the burst from starting.
  task automatic buffer_read(bit [39:0] addr, bit keep);
    logic [1023:0] want;
    bit halted_at_request;
    bit halted_seen;
    int bursts_before;
    int waited = 0;
    rs_hu_rd_addr  = addr;
    rs_hu_rd_req   = 1'b1;
    buffer_issued  = 1'b0;
    buffer_ar_seen = 1'b0;
    bursts_before  = buffer_bursts;
    for (int w = 0; w < 16; w++) want[w*64+:64] = mem_read(addr[39:3] + 37'(w));

    // A restart on this edge clears the bench's flag in the same time step
    #1;
    halted_at_request = bench_halted;
    halted_seen = bench_halted;
    forever begin
      @(negedge clk);
      waited++;
      if (hu_rs_rd_done) break;
      halted_seen = bench_halted;
      if (waited > STALL_LIMIT) begin
        fail($sformatf("buffer read at 0x%010h never done", addr));
        break;
      end
    end

    if (halted_at_request) begin
      check(waited == 2 && hu_rs_rd_err && buffer_bursts == bursts_before, $sformatf(
            "buffer read while halted: done after %0d cycles, error %0b, %0d bursts",
            waited,
            hu_rs_rd_err,
            buffer_bursts - bursts_before
            ));
    end
    if (buffer_bursts == bursts_before) begin
      buffer_refusals++;
      check(hu_rs_rd_err && halted_seen, "buffer read ended without a burst while the rings ran");
    end else begin
      check(buffer_bursts == bursts_before + 1, "more than one burst for a buffer read");
      check(hu_rs_rd_err == buffer_burst_failed, $sformatf(
            "buffer read at 0x%010h: error flag %0b, memory error %0b",
            addr,
            hu_rs_rd_err,
            buffer_burst_failed
            ));
      if (buffer_burst_failed) begin
        buffer_reads_failed++;
      end else begin
        buffer_reads_ok++;
        check(hu_rs_rd_data === want, $sformatf("buffer data at 0x%010h differs", addr));
      end
    end
    @(posedge clk);
    #1;
    if (!keep) rs_hu_rd_req = 1'b0;
  endtask

  // Reads for each command that the engine takes as a re-encode, some of
  // them right after the hand-off, when the next record's fetch wants the
  // channel as well
  task automatic sequencer();
    forever begin
      wait (reads_left > 0);
      sequencer_busy = 1'b1;
      wait_cycles(chance(30) ? 0 : $urandom_range(1, read_gap_max));
      while (reads_left > 0) begin
        automatic bit keep = reads_left > 1 && chance(back_to_back_pct);
        buffer_read(buffer_base + 40'(128 * $urandom_range(BUFFER_RECORDS - 1)), keep);
        reads_left--;
        if (reads_left > 0 && !keep) wait_cycles($urandom_range(1, read_gap_max));
      end
      sequencer_busy = 1'b0;
    end
  endtask

  // ===========================================================================
  // Block status
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) hu_paused <= 1'b1;
    else hu_paused <= hu_pause && !engine_busy && !ue_hu_cpl_valid && ring_hu_idle;
  end

  // ===========================================================================
  // Monitors
  // ===========================================================================
  logic arvalid_before = 1'b0;
  logic awvalid_before = 1'b0;
  logic pause_before = 1'b1;
  logic halted_before = 1'b0;
  logic init_before = 1'b0;
  bit   cpl_first_before = 1'b0;
  bit   buffer_waiting_before = 1'b0;
  logic done_before = 1'b0;

  always @(negedge clk) begin
    if (rst_n) begin
      automatic bit buffer_waiting = rs_hu_rd_req && !buffer_ar_seen && !hu_rs_rd_done
                                   && !bench_halted;
      if (axi_arvalid && !arvalid_before && in_buffer(axi_araddr)) begin
        check(!halted_before, "buffer read started while halted");
        buffer_ar_seen = 1'b1;
      end else if (axi_arvalid && !arvalid_before) begin
        check(!pause_before, "fetch started while paused");
        check(!halted_before, "fetch started while halted");
        check(init_before, "fetch started before the sweep ended");
        check(!cpl_first_before, "fetch started before the held completion was written");
        check(!buffer_waiting_before, "fetch started ahead of a waiting buffer read");
      end
      check(!(hu_rs_rd_done && done_before), "buffer read done longer than one cycle");
      if (buffer_waiting && dut.fetch_start) buffer_races++;
      if (buffer_waiting && axi_rready && !in_buffer(axi_araddr)) buffer_behind++;
      buffer_waiting_before = buffer_waiting;
      if (axi_awvalid && !awvalid_before) check(!halted_before, "completion write while halted");
      if (hu_ue_cmd_valid) begin
        check(!hu_pause, "record offered while paused");
        check(!bench_halted, "record offered while halted");
      end
      if (engine_busy && axi_rvalid && axi_rready) prefetch_overlap++;
      if (ring_evt_cpl) evt_cpl_seen++;
      if (ring_evt_error) evt_error_seen++;
    end else begin
      check(!axi_arvalid && !axi_awvalid && !axi_wvalid && !axi_rready && !axi_bready,
            "AXI valid or ready high in reset");
    end
    arvalid_before   = axi_arvalid;
    awvalid_before   = axi_awvalid;
    pause_before     = hu_pause;
    halted_before    = bench_halted;
    init_before      = ms_init_done;
    cpl_first_before = cpl_first_due;
    done_before      = hu_rs_rd_done;
  end

  // ===========================================================================
  // Register window driver
  // ===========================================================================
  semaphore bus = new(1);

  // Setup cycle, then access cycles until ready, sampled before each edge
  task automatic rb_access(bit write, bit [11:0] addr, bit [31:0] data, bit [3:0] strb,
                           output bit [31:0] rdata, output bit err, output int waits);
    bus.get(1);
    @(posedge clk);
    #1;
    hu_rb_write = write;
    hu_rb_addr  = addr;
    hu_rb_wdata = data;
    hu_rb_strb  = write ? strb : 4'h0;
    @(posedge clk);
    #1;
    hu_rb_ring_valid = 1'b1;
    waits = 0;
    forever begin
      @(negedge clk);
      if (ring_hu_rb_ready) break;
      waits++;
      if (waits > 100) begin
        fail($sformatf("window access to 0x%03h never answered", addr));
        break;
      end
    end
    rdata = ring_hu_rb_rdata;
    err   = ring_hu_rb_err;
    @(posedge clk);
    #1;
    hu_rb_ring_valid = 1'b0;
    hu_rb_wdata      = $urandom;
    hu_rb_strb       = 4'($urandom);
    bus.put(1);
  endtask

  task automatic rb_read(bit [11:0] addr, output bit [31:0] data, output bit err);
    int waits;
    rb_access(1'b0, addr, 32'h0, 4'h0, data, err, waits);
    check(waits == 0, $sformatf("read of 0x%03h took %0d wait cycles", addr, waits));
  endtask

  task automatic rb_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb, output bit err);
    bit [31:0] unused;
    int waits;
    bit checked_register;
    rb_access(1'b1, addr, data, strb, unused, err, waits);
    checked_register = addr == CMD_SIZE || addr == CPL_SIZE || addr == CMD_PROD || addr == CPL_CONS;
    check(waits == (checked_register ? 1 : 0), $sformatf(
          "write of 0x%03h answered after %0d wait cycles", addr, waits));
  endtask

  task automatic expect_read(bit [11:0] addr, bit [31:0] value, bit error, string what);
    bit [31:0] data;
    bit err;
    rb_read(addr, data, err);
    check(data == value && err == error, $sformatf(
          "%s: read 0x%03h gave 0x%08h err %0b, expected 0x%08h err %0b",
          what,
          addr,
          data,
          err,
          value,
          error
          ));
  endtask

  task automatic expect_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb, bit error,
                              string what);
    bit err;
    rb_write(addr, data, strb, err);
    check(err == error, $sformatf(
          "%s: write 0x%03h <= 0x%08h strobe %b gave err %0b, expected %0b",
          what,
          addr,
          data,
          strb,
          err,
          error
          ));
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
    #1;
  endtask

  task automatic wait_paused();
    int waited = 0;
    while (!hu_paused) begin
      @(posedge clk);
      #1;
      waited++;
      if (waited > STALL_LIMIT) begin
        fail("STATUS.PAUSED never set");
        return;
      end
    end
  endtask

  // ===========================================================================
  // Host software
  // ===========================================================================
  int unsigned next_tag = 1;
  int produce_left = 0;
  bit consumer_on = 1'b1;
  bit pause_toggling = 1'b0;
  int pause_max = 0;

  function automatic logic [1023:0] make_record();
    logic [1023:0] record;
    for (int w = 0; w < 16; w++) record[w*64+:64] = {$urandom, $urandom};
    record[63:48] = 16'(next_tag);
    next_tag++;
    return record;
  endfunction

  task automatic write_record(int unsigned index);
    command_t c;
    bit [39:0] addr;
    c.index  = index;
    c.record = make_record();
    addr     = cmd_base + 40'(128 * index);
    for (int w = 0; w < 16; w++) mem[addr[39:3]+37'(w)] = c.record[w*64+:64];
    expect_cmd.push_back(c);
  endtask

  // Fills the ring in batches, leaving the slot before CMD_CONS unused
  bit producer_done = 1'b1;

  task automatic producer();
    bit [31:0] data;
    bit err;
    int unsigned cons;
    producer_done = 1'b0;
    while (produce_left > 0) begin
      int batch;
      rb_read(CMD_CONS, data, err);
      cons  = data[9:0];
      batch = 0;
      while (produce_left > 0 && ring_next(
          host_prod, cmd_size
      ) != cons && batch < $urandom_range(
          1, 4
      )) begin
        write_record(host_prod);
        host_prod = ring_next(host_prod, cmd_size);
        produce_left--;
        batch++;
      end
      if (batch > 0) begin
        rb_write(CMD_PROD, host_prod, 4'hF, err);
        check(!err, "CMD_PROD write refused");
      end
      wait_cycles($urandom_range(1, 30));
    end
    producer_done = 1'b1;
  endtask

  bit consumer_busy = 1'b0;

  task automatic consumer();
    bit err;
    int unsigned cons;
    forever begin
      wait (written_slots.size() > 0 && consumer_on);
      consumer_busy = 1'b1;
      wait_cycles($urandom_range(0, 20));
      cons = host_cpl_cons;
      while (written_slots.size() > 0) begin
        void'(written_slots.pop_front());
        cons = ring_next(cons, cpl_size);
      end
      rb_write(CPL_CONS, cons, 4'hF, err);
      check(!err, "CPL_CONS write refused");
      host_cpl_cons = cons;
      consumer_busy = 1'b0;
    end
  endtask

  // Reads the error record after each halt and restarts the rings
  bit handler_on = 1'b1;

  task automatic error_handler();
    bit [31:0] data;
    bit err;
    forever begin
      wait (bench_halted && handler_on);
      wait_cycles($urandom_range(2, 40));

      // No error can follow once the bursts in flight have ended
      while (axi_rready || axi_bready) wait_cycles(1);
      rb_read(RING_STATUS, data, err);
      check(data[DNB_RSTAT_HALTED], "RING_STATUS.HALTED clear after an error pulse");
      if (!data[DNB_RSTAT_HALTED]) continue;
      expect_read(RING_ERR_INFO, {6'h0, 10'(expect_index), 12'h0, expect_resp, expect_channel},
                  1'b0, "RING_ERR_INFO");
      expect_read(RING_ERR_ADDR_LO, expect_addr[31:0], 1'b0, "RING_ERR_ADDR_LO");
      expect_read(RING_ERR_ADDR_HI, {24'h0, expect_addr[39:32]}, 1'b0, "RING_ERR_ADDR_HI");

      // The failed record or completion slot stays the next one
      if (expect_fetch_failed) begin
        expect_read(CMD_CONS, expect_index, 1'b0, "CMD_CONS after a failed fetch");
      end
      if (expect_channel == CHANNEL_CPL) begin
        expect_read(CPL_PROD, {15'h0, model_phase, 6'h0, 10'(expect_index)}, 1'b0,
                    "CPL_PROD after a failed completion write");
      end
      wait_cycles($urandom_range(0, 30));
      held_to_write = expect_cpl.size();
      cpl_first_due = held_to_write > 0;
      expect_write(RING_CTRL, 32'h1, 4'h1, 1'b0, "RING_CTRL.RESTART");
      bench_halted = 1'b0;
      restarts++;
    end
  endtask

  // Pauses now and then and checks that the unit drains
  bit pauser_done = 1'b1;

  task automatic pauser();
    pauser_done = 1'b0;
    while (pause_toggling) begin
      wait_cycles($urandom_range(50, pause_max));
      hu_pause = 1'b1;
      wait_paused();
      check(ring_hu_idle && !axi_arvalid && !axi_rready && !axi_awvalid && !axi_bready,
            "paused with a burst open");
      pause_checks++;
      wait_cycles($urandom_range(0, 60));
      hu_pause = 1'b0;
    end
    pauser_done = 1'b1;
  endtask

  // ===========================================================================
  // Ring set-up and traffic
  // ===========================================================================
  function automatic bit overlaps(bit [39:0] a, int unsigned a_bytes, bit [39:0] b,
                                  int unsigned b_bytes);
    return {1'b0, a} < {1'b0, b} + 41'(b_bytes) && {1'b0, b} < {1'b0, a} + 41'(a_bytes);
  endfunction

  task automatic configure_cmd(int unsigned commands);
    bit [39:0] base;
    base = {$urandom, $urandom} & 40'hFF_FFFF_FF80;
    cmd_base = base;
    expect_write(CMD_BASE_LO, base[31:0], 4'hF, 1'b0, "CMD_BASE_LO");
    expect_write(CMD_BASE_HI, {24'h0, base[39:32]}, 4'hF, 1'b0, "CMD_BASE_HI");
    expect_write(CMD_SIZE, commands, 4'hF, 1'b0, "CMD_SIZE");
    cmd_size  = commands;
    host_prod = 0;
  endtask

  // Keep the two rings apart
  function automatic bit [39:0] draw_cpl_base();
    bit [39:0] base;
    base = {$urandom, $urandom} & 40'hFF_FFFF_FFF0;
    if (base[39:20] == cmd_base[39:20]) base[39] = !base[39];
    return base;
  endfunction

  task automatic configure_cpl(bit [39:0] base, int unsigned completions);
    cpl_base = base;
    expect_write(CPL_BASE_LO, base[31:0], 4'hF, 1'b0, "CPL_BASE_LO");
    expect_write(CPL_BASE_HI, {24'h0, base[39:32]}, 4'hF, 1'b0, "CPL_BASE_HI");
    expect_write(CPL_SIZE, completions, 4'hF, 1'b0, "CPL_SIZE");
    cpl_size       = completions;
    host_cpl_cons  = 0;
    model_cpl_prod = 0;
    model_phase    = 1'b1;
    written_slots.delete();
  endtask

  // Buffer apart from both rings, filled with random words
  task automatic place_buffer(int unsigned commands, bit [39:0] completion_base,
                              int unsigned completions);
    bit [39:0] base;
    do begin
      base = {$urandom, $urandom} & 40'hFF_FFFF_FF80;
    end while (overlaps(
        base, 128 * BUFFER_RECORDS, cmd_base, 128 * commands
    ) || overlaps(
        base, 128 * BUFFER_RECORDS, completion_base, 16 * completions
    ) || {1'b0, base} + 41'(128 * BUFFER_RECORDS) > 41'h100_0000_0000);
    buffer_base = base;
    for (int w = 0; w < 16 * BUFFER_RECORDS; w++) mem[base[39:3]+37'(w)] = {$urandom, $urandom};
  endtask

  task automatic configure(int unsigned commands, int unsigned completions);
    hu_pause = 1'b1;
    wait_paused();
    configure_cmd(commands);
    configure_cpl(draw_cpl_base(), completions);
    place_buffer(commands, cpl_base, completions);
    expect_read(CMD_CONS, 0, 1'b0, "CMD_CONS after set-up");
    expect_read(CPL_PROD, 32'h0001_0000, 1'b0, "CPL_PROD after set-up");
  endtask

  task automatic drain(string what);
    int last_written = -1;
    int still = 0;
    while (produce_left > 0 || !producer_done || expect_cmd.size() > 0 || expect_cpl.size() > 0
           || engine_busy || written_slots.size() > 0 || consumer_busy || bench_halted) begin
      wait_cycles(50);
      if (written == last_written) still += 50;
      else still = 0;
      last_written = written;
      if (still > STALL_LIMIT) begin
        fail($sformatf(
             "%s: no progress (%0d to fetch, %0d completions waiting)",
             what,
             expect_cmd.size(),
             expect_cpl.size()
             ));
        return;
      end
    end
  endtask

  task automatic traffic(string what, int unsigned commands, int unsigned completions, int count);
    int handed_before;
    handed_before = handed;
    configure(commands, completions);
    produce_left  = count;
    producer_done = 1'b0;
    hu_pause      = 1'b0;
    fork
      producer();
    join_none
    if (pause_toggling) begin
      pauser_done = 1'b0;
      fork
        pauser();
      join_none
    end
    drain(what);
    pause_toggling = 1'b0;
    wait (pauser_done);
    drain(what);
    $display("tb_ring: %s, rings %0d and %0d, %0d commands, %0d handed over", what, commands,
             completions, count, handed - handed_before);
  endtask

  // ===========================================================================
  // Register checks
  // ===========================================================================
  task automatic register_checks();
    bit [31:0] data;
    bit err;

    // Reset values
    expect_read(CMD_BASE_LO, 0, 0, "reset CMD_BASE_LO");
    expect_read(CMD_BASE_HI, 0, 0, "reset CMD_BASE_HI");
    expect_read(CMD_SIZE, 0, 0, "reset CMD_SIZE");
    expect_read(CMD_PROD, 0, 0, "reset CMD_PROD");
    expect_read(CMD_CONS, 0, 0, "reset CMD_CONS");
    expect_read(CPL_BASE_LO, 0, 0, "reset CPL_BASE_LO");
    expect_read(CPL_BASE_HI, 0, 0, "reset CPL_BASE_HI");
    expect_read(CPL_SIZE, 0, 0, "reset CPL_SIZE");
    expect_read(CPL_PROD, 32'h0001_0000, 0, "reset CPL_PROD");
    expect_read(CPL_CONS, 0, 0, "reset CPL_CONS");
    expect_read(RING_STATUS, 0, 0, "reset RING_STATUS");
    expect_read(RING_CTRL, 0, 0, "RING_CTRL reads zero");
    expect_read(RING_ERR_INFO, 0, 0, "reset RING_ERR_INFO");
    expect_read(RING_ERR_ADDR_LO, 0, 0, "reset RING_ERR_ADDR_LO");
    expect_read(RING_ERR_ADDR_HI, 0, 0, "reset RING_ERR_ADDR_HI");

    // Unmapped offsets of the window
    for (int offset = 12'h200; offset < 12'h300; offset += 4) begin
      if (offset inside {CMD_BASE_LO, CMD_BASE_HI, CMD_SIZE, CMD_PROD, CMD_CONS, CPL_BASE_LO,
                         CPL_BASE_HI, CPL_SIZE, CPL_PROD, CPL_CONS, RING_STATUS, RING_CTRL,
                         RING_ERR_INFO, RING_ERR_ADDR_LO, RING_ERR_ADDR_HI})
        continue;
      expect_read(12'(offset), 0, 1, "unmapped read");
      expect_write(12'(offset), $urandom, 4'hF, 1, "unmapped write");
    end

    // Read-only registers
    expect_write(CMD_CONS, 1, 4'hF, 1, "CMD_CONS is read-only");
    expect_write(CPL_PROD, 1, 4'hF, 1, "CPL_PROD is read-only");
    expect_write(RING_STATUS, 7, 4'hF, 1, "RING_STATUS is read-only");
    expect_write(RING_ERR_INFO, '1, 4'hF, 1, "RING_ERR_INFO is read-only");
    expect_write(RING_ERR_ADDR_LO, '1, 4'hF, 1, "RING_ERR_ADDR_LO is read-only");
    expect_write(RING_ERR_ADDR_HI, '1, 4'hF, 1, "RING_ERR_ADDR_HI is read-only");
    expect_read(CPL_PROD, 32'h0001_0000, 0, "CPL_PROD after refused write");

    // Base and size only while paused
    hu_pause = 1'b0;
    wait_cycles(3);
    check(!hu_paused, "PAUSED follows CTRL.PAUSE");
    expect_write(CMD_BASE_LO, 32'h1000, 4'hF, 1, "CMD_BASE_LO while running");
    expect_write(CMD_BASE_HI, 32'h1, 4'hF, 1, "CMD_BASE_HI while running");
    expect_write(CMD_SIZE, 8, 4'hF, 1, "CMD_SIZE while running");
    expect_write(CPL_BASE_LO, 32'h1000, 4'hF, 1, "CPL_BASE_LO while running");
    expect_write(CPL_BASE_HI, 32'h1, 4'hF, 1, "CPL_BASE_HI while running");
    expect_write(CPL_SIZE, 8, 4'hF, 1, "CPL_SIZE while running");
    expect_read(CMD_BASE_LO, 0, 0, "CMD_BASE_LO unchanged");
    expect_read(CMD_SIZE, 0, 0, "CMD_SIZE unchanged");
    expect_read(CPL_SIZE, 0, 0, "CPL_SIZE unchanged");
    expect_write(CMD_PROD, 0, 4'hF, 1, "CMD_PROD of a ring that is off");
    expect_write(CPL_CONS, 0, 4'hF, 1, "CPL_CONS of a ring that is off");
    hu_pause = 1'b1;
    wait_paused();

    // Writable bits and strobes
    expect_write(CMD_BASE_LO, '1, 4'hF, 0, "CMD_BASE_LO all ones");
    expect_read(CMD_BASE_LO, 32'hFFFF_FF80, 0, "CMD_BASE_LO bits 31:7");
    expect_write(CMD_BASE_LO, 32'h0, 4'b0001, 0, "CMD_BASE_LO byte 0");
    expect_read(CMD_BASE_LO, 32'hFFFF_FF00, 0, "CMD_BASE_LO byte 0 cleared");
    expect_write(CMD_BASE_LO, 32'h0, 4'b0000, 0, "CMD_BASE_LO no strobe");
    expect_read(CMD_BASE_LO, 32'hFFFF_FF00, 0, "CMD_BASE_LO unchanged by no strobe");
    expect_write(CMD_BASE_HI, '1, 4'hF, 0, "CMD_BASE_HI all ones");
    expect_read(CMD_BASE_HI, 32'hFF, 0, "CMD_BASE_HI bits 7:0");
    expect_write(CPL_BASE_LO, '1, 4'hF, 0, "CPL_BASE_LO all ones");
    expect_read(CPL_BASE_LO, 32'hFFFF_FFF0, 0, "CPL_BASE_LO bits 31:4");
    expect_write(CPL_BASE_HI, 32'h1234_5678, 4'hF, 0, "CPL_BASE_HI");
    expect_read(CPL_BASE_HI, 32'h78, 0, "CPL_BASE_HI bits 7:0");

    // Sizes 0 and 2 to 1,024
    expect_write(CMD_SIZE, 1, 4'hF, 1, "CMD_SIZE 1");
    expect_write(CMD_SIZE, 1025, 4'hF, 1, "CMD_SIZE 1025");
    expect_write(CMD_SIZE, 2047, 4'hF, 1, "CMD_SIZE 2047");
    expect_read(CMD_SIZE, 0, 0, "CMD_SIZE after refusals");
    expect_write(CMD_SIZE, 2, 4'hF, 0, "CMD_SIZE 2");
    expect_read(CMD_SIZE, 2, 0, "CMD_SIZE reads 2");
    expect_write(CMD_SIZE, 1024, 4'hF, 0, "CMD_SIZE 1024");
    expect_read(CMD_SIZE, 1024, 0, "CMD_SIZE reads 1024");
    expect_write(CMD_SIZE, 32'h0000_0003, 4'b0001, 1, "CMD_SIZE merged 0x403");
    expect_write(CMD_SIZE, 32'h0000_0005, 4'b0011, 0, "CMD_SIZE 5");
    expect_write(CPL_SIZE, 32'h0000_0002, 4'b0001, 0, "CPL_SIZE merged 2");
    expect_write(CPL_SIZE, 32'h0000_0C00, 4'b0010, 1, "CPL_SIZE merged 0xC02");
    expect_read(CPL_SIZE, 2, 0, "CPL_SIZE reads 2");
    expect_write(CPL_SIZE, 7, 4'hF, 0, "CPL_SIZE 7");

    // Indices below the size
    expect_write(CMD_PROD, 5, 4'hF, 1, "CMD_PROD equal to the size");
    expect_write(CMD_PROD, 4, 4'hF, 0, "CMD_PROD 4");
    expect_read(CMD_PROD, 4, 0, "CMD_PROD reads 4");
    expect_write(CPL_CONS, 7, 4'hF, 1, "CPL_CONS equal to the size");
    expect_write(CPL_CONS, 6, 4'hF, 0, "CPL_CONS 6");
    expect_read(CPL_CONS, 6, 0, "CPL_CONS reads 6");
    expect_write(CPL_CONS, 32'h0000_0100, 4'b0010, 1, "CPL_CONS merged 0x106");
    expect_read(CPL_CONS, 6, 0, "CPL_CONS unchanged");

    // Base and size writes start the ring afresh
    expect_write(CMD_BASE_HI, 32'h0, 4'hF, 0, "CMD_BASE_HI");
    expect_read(CMD_PROD, 0, 0, "CMD_PROD after a base write");
    expect_write(CMD_PROD, 3, 4'hF, 0, "CMD_PROD 3");
    expect_write(CMD_SIZE, 5, 4'hF, 0, "CMD_SIZE rewritten");
    expect_read(CMD_PROD, 0, 0, "CMD_PROD after a size write");
    expect_write(CPL_SIZE, 7, 4'hF, 0, "CPL_SIZE rewritten");
    expect_read(CPL_CONS, 0, 0, "CPL_CONS after a size write");
    expect_read(CPL_PROD, 32'h0001_0000, 0, "CPL_PROD after a size write");
    expect_write(CPL_CONS, 4, 4'hF, 0, "CPL_CONS 4");
    expect_write(CPL_BASE_LO, 32'h40, 4'hF, 0, "CPL_BASE_LO");
    expect_read(CPL_CONS, 0, 0, "CPL_CONS after a base write");

    // RESTART while running does nothing
    expect_write(RING_CTRL, 32'h1, 4'hF, 0, "RING_CTRL.RESTART while not halted");
    expect_read(RING_STATUS, 0, 0, "RING_STATUS after a needless restart");

    // Index registers while running
    hu_pause = 1'b0;
    wait_cycles(3);
    expect_write(CMD_PROD, 0, 4'hF, 0, "CMD_PROD while running");
    expect_write(CPL_CONS, 0, 4'hF, 0, "CPL_CONS while running");
    hu_pause = 1'b1;
    wait_paused();
    expect_write(CMD_SIZE, 0, 4'hF, 0, "CMD_SIZE off");
    expect_write(CPL_SIZE, 0, 4'hF, 0, "CPL_SIZE off");
  endtask

  // ===========================================================================
  // No fetch before the sweep, CMD_PROD written during it is kept
  // ===========================================================================
  task automatic sweep_check();
    bit err;
    configure(4, 4);
    hu_pause = 1'b0;
    write_record(0);
    write_record(1);
    host_prod = 2;
    expect_write(CMD_PROD, 2, 4'hF, 0, "CMD_PROD during the sweep");
    wait_cycles(200);
    check(read_bursts == 0, "fetch before the sweep ended");
    expect_read(CMD_PROD, 2, 0, "CMD_PROD kept through the sweep");
    ms_init_done = 1'b1;
    drain("after the sweep");
    check(read_bursts == 2, $sformatf("%0d fetches after the sweep, expected 2", read_bursts));
  endtask

  // ===========================================================================
  // Pause with an empty ring and with a record buffered
  // ===========================================================================
  task automatic pause_check();
    bit [31:0] data;
    bit err;
    int bursts_before;
    int handed_before;
    configure(6, 6);
    bursts_before = read_bursts;
    handed_before = handed;
    for (int i = 0; i < 3; i++) write_record(i);
    host_prod = 3;
    expect_write(CMD_PROD, 3, 4'hF, 0, "CMD_PROD while paused");
    wait_cycles(200);
    check(read_bursts == bursts_before, "fetch while paused");
    rb_read(RING_STATUS, data, err);
    check(!data[DNB_RSTAT_FETCHING], "RING_STATUS.FETCHING while paused");

    // The engine holds back, so the second record stays buffered over the pause
    take_pct = 0;
    hu_pause = 1'b0;
    wait (read_bursts == bursts_before + 1);
    wait_cycles(60);
    take_pct = 100;
    wait (handed == handed_before + 1);
    take_pct = 0;
    wait (read_bursts == bursts_before + 2);
    hu_pause = 1'b1;
    wait_paused();
    take_pct = 100;
    wait_cycles(200);
    check(handed == handed_before + 1, "buffered record handed over while paused");
    check(read_bursts == bursts_before + 2, "fetch while paused with a record buffered");
    hu_pause = 1'b0;
    drain("pause with a record buffered");
    check(handed == handed_before + 3, "records lost over the pause");
    take_pct = 40;
  endtask

  // ===========================================================================
  // Full completion ring
  // ===========================================================================
  task automatic full_ring_check();
    bit [31:0] data;
    bit err;
    int handed_before;
    take_pct = 100;
    exec_max = 4;
    configure(8, 3);
    consumer_on   = 1'b0;
    handed_before = handed;
    produce_left  = 6;
    producer_done = 1'b0;
    hu_pause      = 1'b0;
    fork
      producer();
    join_none
    wait_cycles(1500);
    check(handed - handed_before == 2, $sformatf(
          "full completion ring: %0d commands started, expected 2", handed - handed_before));
    check(written_slots.size() == 2, $sformatf(
          "full completion ring: %0d completions written, expected 2", written_slots.size()));
    rb_read(RING_STATUS, data, err);
    check(data[DNB_RSTAT_CPL_WAIT] && !data[DNB_RSTAT_HALTED], $sformatf(
          "RING_STATUS 0x%08h with a full completion ring", data));
    hu_pause = 1'b1;
    wait_paused();
    check(hu_paused, "a command waiting for a slot does not hold PAUSED off");
    hu_pause = 1'b0;
    consumer_on = 1'b1;
    drain("full completion ring");
    rb_read(RING_STATUS, data, err);
    check(!data[DNB_RSTAT_CPL_WAIT], "RING_STATUS.CPL_WAIT after the ring drained");
    take_pct = 40;
    exec_max = 40;
  endtask

  // ===========================================================================
  // Completion ring off, then turned on under a waiting record
  // ===========================================================================
  task automatic cpl_off_check();
    bit [31:0] data;
    bit err;
    int bursts_before;
    int handed_before;
    configure(4, 0);
    bursts_before = read_bursts;
    handed_before = handed;
    for (int i = 0; i < 2; i++) write_record(i);
    host_prod = 2;
    expect_write(CMD_PROD, 2, 4'hF, 0, "CMD_PROD with the completion ring off");
    hu_pause = 1'b0;
    wait_cycles(300);
    check(handed == handed_before, "command started with the completion ring off");
    check(read_bursts == bursts_before + 1, $sformatf(
          "%0d fetches with the completion ring off, expected 1", read_bursts - bursts_before));
    rb_read(RING_STATUS, data, err);
    check(data == 32'h1 << DNB_RSTAT_CPL_WAIT, $sformatf(
          "RING_STATUS 0x%08h with the completion ring off", data));
    hu_pause = 1'b1;
    wait_paused();
    expect_write(CPL_SIZE, 3, 4'hF, 0, "CPL_SIZE with a record waiting");
    cpl_size = 3;
    hu_pause = 1'b0;
    drain("completion ring turned on");
    check(handed == handed_before + 2, "records lost while the completion ring was off");
  endtask

  // ===========================================================================
  // Base and size writes drop a buffered record and a held completion
  // ===========================================================================
  task automatic drop_check();
    bit [31:0] data;
    bit err;
    int bursts_before;
    int handed_before;
    int written_before;

    // A record buffered while the completion ring is off
    configure(4, 0);
    bursts_before = read_bursts;
    handed_before = handed;
    for (int i = 0; i < 2; i++) write_record(i);
    host_prod = 2;
    expect_write(CMD_PROD, 2, 4'hF, 0, "CMD_PROD before the drop");
    hu_pause = 1'b0;
    wait (read_bursts == bursts_before + 1);
    wait_cycles(100);
    hu_pause = 1'b1;
    wait_paused();
    expect_write(CMD_SIZE, 4, 4'hF, 0, "CMD_SIZE rewritten over a buffered record");
    expect_cmd.delete();
    host_prod = 0;
    expect_read(CMD_CONS, 0, 0, "CMD_CONS after the drop");
    expect_read(CMD_PROD, 0, 0, "CMD_PROD after the drop");
    expect_write(CPL_SIZE, 3, 4'hF, 0, "CPL_SIZE turned on");
    cpl_size = 3;
    hu_pause = 1'b0;
    wait_cycles(300);
    check(handed == handed_before, "dropped record handed over");
    check(read_bursts == bursts_before + 1, "fetch after the drop with an empty ring");
    produce_left  = 3;
    producer_done = 1'b0;
    fork
      producer();
    join_none
    drain("after a dropped record");
    check(handed == handed_before + 3, "records after the drop");

    // A completion held by a halt
    handler_on = 1'b0;
    write_error_pct = 100;
    produce_left = 1;
    producer_done = 1'b0;
    fork
      producer();
    join_none
    wait (bench_halted);
    write_error_pct = 0;
    while (axi_rready || axi_bready) wait_cycles(1);
    written_before = written;
    hu_pause = 1'b1;
    wait_paused();
    check(expect_cpl.size() == 1, "no completion held by the halt");
    expect_write(CPL_BASE_LO, cpl_base[31:0], 4'hF, 0, "CPL_BASE_LO over a held completion");
    expect_cpl.delete();
    model_cpl_prod = 0;
    model_phase = 1'b1;
    host_cpl_cons = 0;
    expect_write(RING_CTRL, 32'h1, 4'h1, 0, "RING_CTRL.RESTART after the drop");
    bench_halted = 1'b0;
    expect_read(RING_STATUS, 0, 0, "RING_STATUS after the restart");
    hu_pause = 1'b0;
    wait_cycles(300);
    check(written == written_before, "dropped completion written");
    handler_on = 1'b1;
    produce_left = 2;
    producer_done = 1'b0;
    fork
      producer();
    join_none
    drain("after a dropped completion");
  endtask

  // ===========================================================================
  // Buffer read error, a read while halted and the completion after RESTART
  // ===========================================================================
  task automatic buffer_checks();
    bit [39:0] failed_addr;
    int bursts_before;
    int written_before;
    int reads_before;
    configure(4, 4);
    handler_on  = 1'b0;
    engine_hold = 1'b1;
    take_pct    = 100;
    write_record(0);
    write_record(1);
    host_prod = 2;
    expect_write(CMD_PROD, 2, 4'hF, 0, "CMD_PROD for the buffer checks");
    hu_pause = 1'b0;
    wait (engine_busy);
    wait_cycles(3);

    // Reads go on under CTRL.PAUSE, ahead of nothing
    hu_pause = 1'b1;
    reads_before = buffer_reads_ok;
    buffer_read(buffer_base + 40'(128 * 7), 1'b0);
    check(buffer_reads_ok == reads_before + 1, "buffer read under CTRL.PAUSE failed");
    hu_pause = 1'b0;

    // Error on the last beat: both rings halt with the buffer's error record
    buffer_error_pct = 100;
    error_beat = 15;
    failed_addr = buffer_base + 40'(128 * 3);
    reads_before = buffer_reads_failed;
    buffer_read(failed_addr, 1'b0);
    buffer_error_pct = 0;
    error_beat = -1;
    check(buffer_reads_failed == reads_before + 1 && bench_halted
          && expect_channel == CHANNEL_BUFFER, "failed buffer read did not halt the rings");
    expect_read(RING_STATUS, 32'h1 << DNB_RSTAT_HALTED, 0, "RING_STATUS after a buffer error");
    expect_read(RING_ERR_INFO, {6'h0, 10'd0, 12'h0, expect_resp, CHANNEL_BUFFER}, 0,
                "RING_ERR_INFO after a buffer error");
    expect_read(RING_ERR_ADDR_LO, failed_addr[31:0], 0, "RING_ERR_ADDR_LO after a buffer error");
    expect_read(RING_ERR_ADDR_HI, {24'h0, failed_addr[39:32]}, 0,
                "RING_ERR_ADDR_HI after a buffer error");

    // A read while halted ends at once and issues nothing
    bursts_before = buffer_bursts;
    buffer_read(buffer_base, 1'b1);
    buffer_read(buffer_base + 40'(128 * 9), 1'b0);
    check(buffer_bursts == bursts_before, "buffer read while halted issued a burst");
    expect_read(RING_ERR_ADDR_LO, failed_addr[31:0], 0, "RING_ERR_ADDR_LO after a refused read");

    // The command's completion waits for the restart
    written_before = written;
    engine_hold = 1'b0;
    wait_cycles(200);
    check(written == written_before && expect_cpl.size() == 1,
          "completion of the command written while halted");
    handler_on = 1'b1;
    drain("buffer checks");
    check(written == written_before + 2, $sformatf(
          "%0d completions after the restart, expected 2", written - written_before));
    take_pct = 40;
  endtask

  // ===========================================================================
  // Two completions held while the rings run
  // ===========================================================================
  // The first completion's B response waits while the second command ends, so
  // both are held and the third record must wait for the first to be written.
  task automatic two_held_running_check();
    int handed_before;
    int completed_before;
    int written_before;
    int landed_before;
    int bursts_before;
    logic [15:0] tags[3];
    int waited;
    configure(4, 8);
    take_pct = 100;
    exec_max = 8;
    handed_before    = handed;
    completed_before = completed;
    written_before   = written;
    landed_before    = landed_slot.size();
    bursts_before    = read_bursts;
    for (int i = 0; i < 3; i++) write_record(i);
    for (int i = 0; i < 3; i++) tags[i] = expect_cmd[i].record[63:48];
    host_prod = 3;
    expect_write(CMD_PROD, 3, 4'hF, 0, "two held running: CMD_PROD");

    b_hold   = 1'b1;
    hu_pause = 1'b0;
    waited   = 0;
    while (completed != completed_before + 2 && waited < 2000) begin
      wait_cycles(1);
      waited++;
    end
    wait_cycles(200);
    check(completed == completed_before + 2 && expect_cpl.size() == 2 && written == written_before,
          $sformatf("two held running: %0d taken, %0d held, %0d written, expected 2, 2 and 0",
                    completed - completed_before, expect_cpl.size(), written - written_before));
    check(handed == handed_before + 2, "two held running: command started with two held");
    check(read_bursts == bursts_before + 3, $sformatf(
          "two held running: %0d records fetched, expected the third to wait in the buffer",
          read_bursts - bursts_before));

    b_hold = 1'b0;
    drain("two held running");
    check(handed == handed_before + 3 && landed_slot.size() == landed_before + 3, $sformatf(
          "two held running: %0d started and %0d written, expected 3 and 3",
          handed - handed_before, landed_slot.size() - landed_before));
    if (landed_slot.size() == landed_before + 3) begin
      for (int i = 0; i < 3; i++) begin
        check(landed_slot[landed_before+i] == i && landed_tag[landed_before+i] == tags[i],
              $sformatf("two held running: completion %0d at slot %0d tag 0x%04h, expected 0x%04h",
                        i, landed_slot[landed_before+i], landed_tag[landed_before+i], tags[i]));
      end
    end
    $display("tb_ring: two held running, %0d cycles until both were taken", waited);
    take_pct = 40;
    exec_max = 40;
  endtask

  // ===========================================================================
  // Failed completion write with the next command in execution
  // ===========================================================================
  // The first completion's B response waits until the second command has been
  // handed over, then fails. The second command ends while halted. Then
  // RESTART writes both, or a CPL_BASE_LO write while paused drops both.
  task automatic two_held_check(bit drop);
    string what;
    int handed_before;
    int completed_before;
    int written_before;
    int landed_before;
    int unsigned first_slot;
    logic [15:0] tags[2];
    int waited;
    what = drop ? "two held, dropped" : "two held, restart";
    configure(4, 4);
    handler_on = 1'b0;
    take_pct   = 100;
    exec_max   = 8;
    handed_before    = handed;
    completed_before = completed;
    for (int i = 0; i < 3; i++) write_record(i);
    tags[0] = expect_cmd[0].record[63:48];
    tags[1] = expect_cmd[1].record[63:48];
    host_prod = 3;
    expect_write(CMD_PROD, 3, 4'hF, 0, $sformatf("%s: CMD_PROD", what));

    // First completion written but unanswered, second command in execution
    b_hold = 1'b1;
    write_error_pct = 100;
    hu_pause = 1'b0;
    wait (completed == completed_before + 1);
    engine_hold = 1'b1;
    wait (handed == handed_before + 2);
    first_slot = model_cpl_prod;
    wait_cycles(5);
    b_hold = 1'b0;
    wait (bench_halted);
    write_error_pct = 0;
    check(expect_channel == CHANNEL_CPL && expect_index == first_slot, $sformatf(
          "%s: halt on channel %0d index %0d, expected the completion write at %0d",
          what, expect_channel, expect_index, first_slot));
    written_before = written;
    landed_before  = landed_slot.size();

    // The second command ends while halted and its completion is taken
    engine_hold = 1'b0;
    waited = 0;
    while (completed != completed_before + 2 && waited < 200) begin
      wait_cycles(1);
      waited++;
    end
    check(completed == completed_before + 2 && expect_cpl.size() == 2 && !engine_busy,
          $sformatf("%s: %0d completions taken while halted, %0d held, expected 2 and 2",
                    what, completed - completed_before - 1, expect_cpl.size()));
    wait_cycles(100);
    check(written == written_before, $sformatf("%s: completion written while halted", what));
    check(handed == handed_before + 2, $sformatf("%s: command started while halted", what));
    expect_read(RING_ERR_INFO, {6'h0, 10'(first_slot), 12'h0, expect_resp, CHANNEL_CPL}, 0,
                $sformatf("%s: RING_ERR_INFO", what));
    expect_read(CPL_PROD, {15'h0, model_phase, 6'h0, 10'(first_slot)}, 0,
                $sformatf("%s: CPL_PROD while halted", what));

    // The halt holds off no pause
    hu_pause = 1'b1;
    wait_paused();
    check(hu_paused && ring_hu_idle, $sformatf("%s: not paused with both held", what));

    if (drop) begin
      // Both go with the old ring, and a second register write finds nothing
      wait (written_slots.size() == 0 && !consumer_busy);
      expect_write(CPL_BASE_LO, cpl_base[31:0], 4'hF, 0, $sformatf("%s: CPL_BASE_LO", what));
      expect_cpl.delete();
      model_cpl_prod = 0;
      model_phase    = 1'b1;
      host_cpl_cons  = 0;
      expect_write(CPL_SIZE, cpl_size, 4'hF, 0, $sformatf("%s: CPL_SIZE", what));
      expect_read(CPL_PROD, 32'h0001_0000, 0, $sformatf("%s: CPL_PROD after the drop", what));
      held_to_write = 0;
      cpl_first_due = 1'b0;
      expect_write(RING_CTRL, 32'h1, 4'h1, 0, $sformatf("%s: RING_CTRL.RESTART", what));
      bench_halted = 1'b0;
      restarts++;
      expect_read(RING_STATUS, 0, 0, $sformatf("%s: RING_STATUS after the restart", what));
      wait_cycles(300);
      check(written == written_before, $sformatf("%s: dropped completion written", what));
      hu_pause = 1'b0;
      drain(what);
      check(landed_slot.size() == landed_before + 1 && landed_slot[landed_before] == 0,
            $sformatf("%s: %0d written after the drop, expected 1 at slot 0",
                      what, landed_slot.size() - landed_before));
    end else begin
      // Both written in order at consecutive slots before the next command
      hu_pause = 1'b0;
      held_to_write = expect_cpl.size();
      cpl_first_due = 1'b1;
      expect_write(RING_CTRL, 32'h1, 4'h1, 0, $sformatf("%s: RING_CTRL.RESTART", what));
      bench_halted = 1'b0;
      restarts++;
      drain(what);
      check(landed_slot.size() == landed_before + 3, $sformatf(
            "%s: %0d completions after the restart, expected 3",
            what, landed_slot.size() - landed_before));
      if (landed_slot.size() >= landed_before + 2) begin
        check(landed_slot[landed_before] == first_slot
              && landed_slot[landed_before+1] == ring_next(first_slot, cpl_size)
              && landed_tag[landed_before] == tags[0] && landed_tag[landed_before+1] == tags[1],
              $sformatf("%s: slots %0d and %0d, tags 0x%04h and 0x%04h, expected %0d and %0d",
                        what, landed_slot[landed_before], landed_slot[landed_before+1],
                        landed_tag[landed_before], landed_tag[landed_before+1], first_slot,
                        ring_next(first_slot, cpl_size)));
      end
    end
    check(handed == handed_before + 3, $sformatf(
          "%s: %0d commands started, expected 3", what, handed - handed_before));
    $display("tb_ring: %s, first completion at slot %0d, %0d written after the halt", what,
             first_slot, landed_slot.size() - landed_before);
    handler_on = 1'b1;
    take_pct   = 40;
    exec_max   = 40;
  endtask

  // ===========================================================================
  // Reset in mid-burst
  // ===========================================================================
  task automatic reset_check(bit in_write);
    int waited = 0;
    configure(16, 16);
    rvalid_pct    = 20;
    produce_left  = 12;
    producer_done = 1'b0;
    hu_pause      = 1'b0;
    fork
      producer();
    join_none

    // Wait for a burst in flight
    while (!(in_write ? (axi_bready && !axi_bvalid) : (axi_rready && read_beat > 3))) begin
      @(posedge clk);
      #1;
      waited++;
      if (waited > STALL_LIMIT) begin
        fail("no burst in flight to reset");
        break;
      end
    end
    disable fork;
    bus = new(1);
    hu_rb_ring_valid = 1'b0;
    #2;
    rst_n = 1'b0;
    ms_init_done = 1'b0;
    wait_cycles(3);
    check(!axi_arvalid && !axi_awvalid && !axi_wvalid && !axi_rready && !axi_bready,
          "AXI valid or ready in reset");

    // Bench state goes with the reset
    expect_cmd.delete();
    expect_cpl.delete();
    exec_index.delete();
    exec_tag.delete();
    written_slots.delete();
    reads_left     = 0;
    sequencer_busy = 1'b0;
    rs_hu_rd_req   = 1'b0;
    produce_left  = 0;
    producer_done = 1'b1;
    consumer_busy = 1'b0;
    pauser_done   = 1'b1;
    bench_halted  = 1'b0;
    cpl_first_due = 1'b0;
    held_to_write = 0;
    b_hold        = 1'b0;
    hu_pause      = 1'b1;
    rvalid_pct    = 60;
    first_access_after_reset();
    expect_read(CMD_SIZE, 0, 0, "CMD_SIZE after reset");
    expect_read(RING_STATUS, 0, 0, "RING_STATUS after reset");
    expect_read(CMD_CONS, 0, 0, "CMD_CONS after reset");
    wait_cycles(20);
    ms_init_done = 1'b1;
  endtask

  // Release the reset on a falling edge and access the window in the next cycle
  task automatic first_access_after_reset();
    @(negedge clk);
    rst_n = 1'b1;
    hu_rb_write = 1'b0;
    hu_rb_addr = CPL_PROD;
    hu_rb_ring_valid = 1'b1;
    @(negedge clk);
    check(ring_hu_rb_ready && !ring_hu_rb_err && ring_hu_rb_rdata == 32'h0001_0000,
          "read in the first cycle after reset");
    @(posedge clk);
    #1;
    hu_rb_ring_valid = 1'b0;
    checks++;
  endtask

  // ===========================================================================
  // Command ring set up alone after a reset
  // ===========================================================================
  // This must run before any completion ring register is written after the
  // reset, because such a write sets the completion side afresh and the case
  // checks the state that the reset itself leaves.
  task automatic cmd_ring_alone_check();
    bit [39:0] completion_base;
    int bursts_before;
    int handed_before;
    int landed_before;
    int waited;
    logic [15:0] tag;

    // Command ring only, completion ring at its reset values
    hu_pause = 1'b1;
    wait_paused();
    configure_cmd(4);
    completion_base = draw_cpl_base();
    place_buffer(4, completion_base, 4);
    cpl_base       = '0;
    cpl_size       = 0;
    host_cpl_cons  = 0;
    model_cpl_prod = 0;
    model_phase    = 1'b1;
    expect_read(CPL_SIZE, 0, 0, "command ring alone: CPL_SIZE");
    expect_read(RING_STATUS, 0, 0, "command ring alone: RING_STATUS before the record");

    bursts_before = read_bursts;
    handed_before = handed;
    landed_before = landed_slot.size();
    write_record(0);
    tag = expect_cmd[$].record[63:48];
    host_prod = 1;
    expect_write(CMD_PROD, 1, 4'hF, 0, "command ring alone: CMD_PROD");

    // Fetch of index 0
    hu_pause = 1'b0;
    waited = 0;
    @(negedge clk);
    while (!axi_arvalid && waited < FETCH_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    check(axi_arvalid && axi_araddr == cmd_base, $sformatf(
          "command ring alone: no fetch of index 0 within %0d cycles (ARVALID %0b at 0x%010h)",
          FETCH_LIMIT, axi_arvalid, axi_araddr));
    if (axi_arvalid) begin
      $display("tb_ring: command ring alone, fetch %0d cycles after CTRL.PAUSE cleared", waited);
    end

    // Last beat taken, then the command waits for a slot
    waited = 0;
    while ((read_bursts == bursts_before || read_open) && waited < STALL_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    check(read_bursts == bursts_before + 1 && !read_open, "command ring alone: fetch never ended");
    expect_read(CMD_CONS, 1, 0, "command ring alone: CMD_CONS after the fetch");
    expect_read(RING_STATUS, 32'h1 << DNB_RSTAT_CPL_WAIT, 0,
                "command ring alone: RING_STATUS after the fetch");
    wait_cycles(300);
    check(handed == handed_before, "command ring alone: command started with no completion ring");
    check(read_bursts == bursts_before + 1, $sformatf(
          "command ring alone: %0d fetches, expected 1", read_bursts - bursts_before));
    expect_read(RING_STATUS, 32'h1 << DNB_RSTAT_CPL_WAIT, 0,
                "command ring alone: RING_STATUS with the command waiting");

    // Completion ring set up under the waiting record
    hu_pause = 1'b1;
    wait_paused();
    configure_cpl(completion_base, 4);
    expect_read(CPL_PROD, 32'h0001_0000, 0, "command ring alone: CPL_PROD after set-up");
    expect_read(CMD_CONS, 1, 0, "command ring alone: CMD_CONS kept over the set-up");
    hu_pause = 1'b0;
    drain("command ring alone");
    check(handed == handed_before + 1 && read_bursts == bursts_before + 1, $sformatf(
          "command ring alone: %0d started and %0d fetched, expected 1 and 1",
          handed - handed_before, read_bursts - bursts_before));
    check(landed_slot.size() == landed_before + 1 && landed_slot[$] == 0 && landed_tag[$] == tag,
          "command ring alone: completion not written at slot 0 with the command's tag");
    expect_read(RING_STATUS, 0, 0, "command ring alone: RING_STATUS after the completion");
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    rst_n = 1'b0;
    wait_cycles(5);
    first_access_after_reset();
    fork
      consumer();
      error_handler();
      sequencer();
    join_none

    register_checks();
    sweep_check();
    pause_check();

    // Wrap of both rings at small sizes
    traffic("sizes 2 and 2", 2, 2, 20);
    traffic("sizes 3 and 5", 3, 5, 30);
    traffic("sizes 5 and 3", 5, 3, 30);
    traffic("sizes 5 and 2", 5, 2, 25);
    traffic("sizes 2 and 1024", 2, 1024, 15);

    // Back-pressure from every channel
    arready_pct = 10;
    rvalid_pct  = 15;
    awready_pct = 10;
    wready_pct  = 10;
    bdelay_max  = 30;
    traffic("slow memory", 4, 4, 30);
    arready_pct = 50;
    rvalid_pct  = 60;
    awready_pct = 50;
    wready_pct  = 50;
    bdelay_max  = 6;

    full_ring_check();
    cpl_off_check();
    drop_check();
    buffer_checks();
    two_held_running_check();
    two_held_check(1'b0);
    two_held_check(1'b1);

    // AXI errors and hard faults
    read_error_pct = 15;
    traffic("fetch errors", 5, 4, 40);
    read_error_pct  = 0;
    write_error_pct = 15;
    traffic("completion errors", 3, 5, 40);
    write_error_pct = 0;
    hard_fault_pct  = 15;
    traffic("hard faults", 4, 3, 40);
    read_error_pct  = 8;
    write_error_pct = 8;
    traffic("all errors", 3, 3, 60);
    read_error_pct = 0;
    write_error_pct = 0;
    hard_fault_pct = 0;

    // Buffer reads of re-encode commands, some racing the next fetch
    reencode_pct = 50;
    traffic("buffer reads", 4, 4, 60);
    arready_pct = 10;
    rvalid_pct  = 15;
    awready_pct = 10;
    wready_pct  = 10;
    bdelay_max  = 30;
    traffic("buffer reads, slow memory", 3, 3, 30);
    arready_pct = 50;
    rvalid_pct  = 60;
    awready_pct = 50;
    wready_pct  = 50;
    bdelay_max  = 6;
    buffer_error_pct = 15;
    read_error_pct = 5;
    write_error_pct = 5;
    traffic("buffer read errors", 4, 4, 60);
    buffer_error_pct = 0;
    read_error_pct = 0;
    write_error_pct = 0;

    // Pause in mid traffic
    reencode_pct = 30;
    pause_toggling = 1'b1;
    pause_max = 300;
    traffic("pause", 5, 5, 60);
    pause_toggling = 1'b0;
    reencode_pct = 0;

    // Full-size rings past their wrap
    arready_pct = 90;
    rvalid_pct = 95;
    awready_pct = 90;
    wready_pct = 90;
    bdelay_max = 2;
    take_pct = 80;
    exec_max = 6;
    traffic("sizes 1024 and 1024", 1024, 1024, 1030);
    traffic("sizes 1024 and 7", 1024, 7, 20);
    arready_pct = 50;
    rvalid_pct = 60;
    awready_pct = 50;
    wready_pct = 50;
    bdelay_max = 6;
    take_pct = 40;
    exec_max = 40;

    // Reset with bursts in flight
    reset_check(1'b0);
    fork
      consumer();
      error_handler();
      sequencer();
    join_none

    // Command ring alone, before any completion ring write since the reset
    cmd_ring_alone_check();
    traffic("after a reset in a fetch", 4, 4, 12);
    reset_check(1'b1);
    fork
      consumer();
      error_handler();
      sequencer();
    join_none
    traffic("after a reset in a completion write", 4, 4, 12);

    // Totals
    wait_cycles(20);
    check(written == evt_cpl_seen, $sformatf(
          "%0d completions written, %0d CPL pulses", written, evt_cpl_seen));
    check(halts_expected == evt_error_seen, $sformatf(
          "%0d errors, %0d RING_ERROR pulses", halts_expected, evt_error_seen));
    check(prefetch_overlap > 0, "no fetch overlapped the execution of a command");
    check(fetch_errors > 0 && write_errors > 0 && hard_faults > 0, "an error kind never occurred");
    check(restarts > 0 && pause_checks > 0, "no restart or no pause in mid traffic");
    check(buffer_reads_ok > 0 && buffer_reads_failed > 0 && buffer_refusals > 0,
          "a buffer read outcome never occurred");
    check(buffer_races > 0 && buffer_behind > 0,
          "no buffer read met a fetch in the same cycle or waited behind one");

    $display("tb_ring: %0d handed over, %0d completions, %0d fetch errors, %0d write errors,",
             handed, written, fetch_errors, write_errors);
    $display("tb_ring: %0d hard faults, %0d restarts, %0d pauses, %0d beats overlapping a command",
             hard_faults, restarts, pause_checks, prefetch_overlap);
    $display("tb_ring: %0d buffer reads, %0d failed, %0d refused while halted,", buffer_reads_ok,
             buffer_reads_failed, buffer_refusals);
    $display("tb_ring: %0d cycles racing a fetch start, %0d waiting behind a fetch", buffer_races,
             buffer_behind);
    $display("tb_ring: %0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "tb_ring: FAILED");
    $display("TEST PASSED: tb_ring");
    $finish;
  end

endmodule
