// =============================================================================
// dnb_axi_mem.sv : AXI4 subordinate memory with delays and errors
// =============================================================================

// Burst record shared with the testbench classes
package dnb_axi_pkg;
  typedef struct {
    bit          write;
    bit [39:0]   addr;
    longint      addr_cycle;
    longint      done_cycle;
    bit [1:0]    resp;
    bit [63:0]   data[$];
  } dnb_burst_t;

  typedef struct {
    bit          write;
    bit [39:0]   first;
    bit [39:0]   last;
    bit [1:0]    resp;
    int          count;
  } dnb_fault_t;

  // A word written by the memory itself after the given number of read
  // bursts at watch, as a host that changes a buffer between two reads
  typedef struct {
    bit [39:0]   watch;
    int          reads;
    bit [39:0]   addr;
    bit [63:0]   word;
  } dnb_rewrite_t;

  // Byte memory, error injection and the logs of accepted read addresses
  // and completed bursts. It is a class so that the testbench classes reach
  // it by handle rather than through the interface.
  class dnb_axi_store;
    bit [7:0]   mem[bit [39:0]];
    dnb_fault_t faults[$];
    dnb_burst_t ar_log[$];
    dnb_burst_t done_log[$];

    // Rewrites still to come, those done, and the words that they replaced,
    // until the testbench writes the address again
    dnb_rewrite_t rewrites[$];
    int           rewrites_done;
    bit [63:0]    first_word[bit [39:0]];

    function bit [7:0] read_byte(bit [39:0] addr);
      return mem.exists(addr) ? mem[addr] : 8'h00;
    endfunction

    function bit [63:0] read_word(bit [39:0] addr);
      bit [63:0] w;
      for (int b = 0; b < 8; b++) w[8*b+:8] = read_byte(addr + 40'(b));
      return w;
    endfunction

    function void write_word(bit [39:0] addr, bit [63:0] w);
      for (int b = 0; b < 8; b++) mem[addr+40'(b)] = w[8*b+:8];
      if (first_word.exists(addr)) first_word.delete(addr);
    endfunction

    function void add_rewrite(bit [39:0] watch, int reads, bit [39:0] addr, bit [63:0] word);
      dnb_rewrite_t r;
      r.watch = watch;
      r.reads = reads;
      r.addr  = addr;
      r.word  = word;
      rewrites.push_back(r);
    endfunction

    // Called once a read burst has taken its data
    function void note_read(bit [39:0] addr);
      foreach (rewrites[i]) begin
        if (rewrites[i].reads > 0 && rewrites[i].watch == addr) begin
          rewrites[i].reads--;
          if (rewrites[i].reads == 0) begin
            bit [63:0] old;
            old = read_word(rewrites[i].addr);
            write_word(rewrites[i].addr, rewrites[i].word);
            first_word[rewrites[i].addr] = old;
            rewrites_done++;
          end
        end
      end
    endfunction

    // An error response for the next count bursts that start in [first, last]
    function void add_fault(bit write, bit [39:0] first, bit [39:0] last, bit [1:0] resp,
                            int count);
      dnb_fault_t f;
      f.write = write;
      f.first = first;
      f.last  = last;
      f.resp  = resp;
      f.count = count;
      faults.push_back(f);
    endfunction

    function bit [1:0] take_fault(bit write, bit [39:0] addr);
      foreach (faults[i]) begin
        if (faults[i].write == write && faults[i].count > 0 && addr >= faults[i].first &&
            addr <= faults[i].last) begin
          faults[i].count--;
          return faults[i].resp;
        end
      end
      return 2'b00;
    endfunction
  endclass
endpackage

interface dnb_axi_mem (
    input logic clk,
    input logic rst_n
);

  import dnb_axi_pkg::*;

  // ===========================================================================
  // Channels, seen from the subordinate
  // ===========================================================================
  logic [3:0]  awid;
  logic [39:0] awaddr;
  logic [7:0]  awlen;
  logic [2:0]  awsize;
  logic [1:0]  awburst;
  logic        awvalid;
  logic        awready;
  logic [63:0] wdata;
  logic [7:0]  wstrb;
  logic        wlast;
  logic        wvalid;
  logic        wready;
  logic [3:0]  bid;
  logic [1:0]  bresp;
  logic        bvalid;
  logic        bready;
  logic [3:0]  arid;
  logic [39:0] araddr;
  logic [7:0]  arlen;
  logic [2:0]  arsize;
  logic [1:0]  arburst;
  logic        arvalid;
  logic        arready;
  logic [3:0]  rid;
  logic [63:0] rdata;
  logic [1:0]  rresp;
  logic        rlast;
  logic        rvalid;
  logic        rready;

  localparam logic [1:0] RESP_OKAY   = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // ===========================================================================
  // Knobs
  // ===========================================================================
  // Percent of cycles in which a ready or a response valid is offered, and
  // the chance per cycle of a long stall of up to stall_max cycles
  int unsigned ready_percent = 100;
  int unsigned valid_percent = 100;
  int unsigned stall_percent = 0;
  int unsigned stall_max     = 200;

  // Write responses are held back while set, as a slow memory may hold them
  bit          hold_b        = 1'b0;

  // ===========================================================================
  // Memory and cycle count
  // ===========================================================================
  dnb_axi_store store = new();

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  function automatic void add_fault(bit write, bit [39:0] first, bit [39:0] last, bit [1:0] resp,
                                    int count);
    store.add_fault(write, first, last, resp, count);
  endfunction

  // ===========================================================================
  // Delays
  // ===========================================================================
  int stall_left = 0;

  always @(posedge clk) begin
    if (stall_left > 0) stall_left <= stall_left - 1;
    else if (stall_percent > 0 && ($urandom % 1000) < stall_percent * 10)
      stall_left <= 1 + int'($urandom % stall_max);
  end

  function automatic bit offer(int unsigned percent);
    if (stall_left > 0) return 1'b0;
    return ($urandom % 100) < percent;
  endfunction

  // ===========================================================================
  // Read channel
  // ===========================================================================
  dnb_burst_t read_queue[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arready <= 1'b0;
      read_queue.delete();
    end else begin
      if (arvalid && arready) begin
        dnb_burst_t b;
        b.write      = 1'b0;
        b.addr       = araddr;
        b.addr_cycle = cycle;
        b.resp       = RESP_OKAY;
        b.data.delete();
        for (int n = 0; n <= int'(arlen); n++) b.data.push_back(store.read_word(araddr + 40'(8 * n)));
        store.note_read(araddr);
        read_queue.push_back(b);
        store.ar_log.push_back(b);
      end
      arready <= offer(ready_percent);
    end
  end

  int      read_beat = 0;
  bit [1:0] read_resp = RESP_OKAY;
  int      read_error_beat = -1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rvalid    <= 1'b0;
      rid       <= '0;
      rdata     <= '0;
      rresp     <= RESP_OKAY;
      rlast     <= 1'b0;
      read_beat = 0;
    end else begin
      bit next;
      next = !rvalid || rready;
      if (rvalid && rready) begin
        if (rlast) begin
          dnb_burst_t b;
          b = read_queue.pop_front();
          b.done_cycle = cycle;
          b.resp = read_resp;
          store.done_log.push_back(b);
          read_beat = 0;
        end else begin
          read_beat = read_beat + 1;
        end
      end
      if (next) begin
        rvalid <= 1'b0;
        if (read_queue.size() > 0 && offer(valid_percent)) begin
          if (read_beat == 0) begin
            read_resp = store.take_fault(1'b0, read_queue[0].addr);
            read_error_beat = read_resp == RESP_OKAY ? -1 :
                int'($urandom % read_queue[0].data.size());
          end
          rvalid <= 1'b1;
          rid    <= '0;
          rdata  <= read_queue[0].data[read_beat];
          rresp  <= read_beat == read_error_beat ? read_resp : RESP_OKAY;
          rlast  <= read_beat == read_queue[0].data.size() - 1;
        end
      end
    end
  end

  // ===========================================================================
  // Write channels
  // ===========================================================================
  dnb_burst_t      aw_queue[$];
  bit [63:0]   w_beats[$];
  bit [63:0]   w_bursts[$][$];
  dnb_burst_t      b_queue[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      bid     <= '0;
      bresp   <= RESP_OKAY;
      aw_queue.delete();
      w_beats.delete();
      w_bursts.delete();
      b_queue.delete();
    end else begin
      // Address
      if (awvalid && awready) begin
        dnb_burst_t b;
        b.write      = 1'b1;
        b.addr       = awaddr;
        b.addr_cycle = cycle;
        aw_queue.push_back(b);
      end
      awready <= offer(ready_percent);

      // Data
      if (wvalid && wready) begin
        w_beats.push_back(wdata);
        if (wlast) begin
          w_bursts.push_back(w_beats);
          w_beats.delete();
        end
      end
      wready <= offer(ready_percent);

      // A burst with address and data is written, unless it fails
      if (aw_queue.size() > 0 && w_bursts.size() > 0) begin
        dnb_burst_t b;
        b = aw_queue.pop_front();
        b.data = w_bursts.pop_front();
        b.resp = store.take_fault(1'b1, b.addr);
        b_queue.push_back(b);
      end

      // Response
      // The data lands with its response, so that the host never sees a
      // record whose B response is still to come
      if (bvalid && bready) begin
        dnb_burst_t b;
        b = b_queue.pop_front();
        b.done_cycle = cycle;
        if (b.resp == RESP_OKAY)
          foreach (b.data[n]) store.write_word(b.addr + 40'(8 * n), b.data[n]);
        store.done_log.push_back(b);
      end
      if (!bvalid || bready) begin
        bvalid <= 1'b0;
        if (b_queue.size() > 0 && !hold_b && offer(valid_percent)) begin
          bvalid <= 1'b1;
          bid    <= '0;
          bresp  <= b_queue[0].resp;
        end
      end
    end
  end

  // ===========================================================================
  // Manager protocol
  // ===========================================================================
  int reads_open = 0;
  int writes_open = 0;
  int w_beat = 0;
  int w_bursts_started = 0;
  int aw_accepted = 0;
  int b_accepted = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_open = 0;
      w_beat = 0;
      w_bursts_started = 0;
      aw_accepted = 0;
      b_accepted = 0;
    end else begin
      if (arvalid && arready) reads_open++;
      if (rvalid && rready && rlast) reads_open--;
      if (awvalid && awready) aw_accepted++;
      if (bvalid && bready) b_accepted++;
      if (wvalid && wready) begin
        if (w_beat == 0) w_bursts_started++;
        w_beat = wlast ? 0 : w_beat + 1;
      end
    end
  end

  // Valid held until ready, with a stable payload
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid && !arready |=> arvalid && $stable({arid, araddr, arlen, arsize, arburst}))
  else $error("AR valid or payload changed before arready");
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid && !awready |=> awvalid && $stable({awid, awaddr, awlen, awsize, awburst}))
  else $error("AW valid or payload changed before awready");
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      wvalid && !wready |=> wvalid && $stable({wdata, wstrb, wlast}))
  else $error("W valid or payload changed before wready");

  // Burst shapes of the two transactions
  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> arid == 4'h0 && arlen == 8'd15 && arsize == 3'd3 && arburst == 2'b01 &&
                  araddr[6:0] == 7'h0)
  else $error("command fetch burst 0x%010h len %0d size %0d burst %0d id %0d", araddr, arlen,
              arsize, arburst, arid);
  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> awid == 4'h0 && awlen == 8'd1 && awsize == 3'd3 && awburst == 2'b01 &&
                  awaddr[3:0] == 4'h0)
  else $error("completion burst 0x%010h len %0d size %0d burst %0d id %0d", awaddr, awlen,
              awsize, awburst, awid);
  a_ar_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> {1'b0, araddr[11:0]} + 13'(8 * (int'(arlen) + 1)) <= 13'h1000)
  else $error("read burst at 0x%010h crosses 4 KB", araddr);
  a_aw_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> {1'b0, awaddr[11:0]} + 13'(8 * (int'(awlen) + 1)) <= 13'h1000)
  else $error("write burst at 0x%010h crosses 4 KB", awaddr);
  a_w_strb :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> wstrb == 8'hff)
  else $error("completion beat with wstrb 0x%02h", wstrb);
  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> wlast == (w_beat == 1))
  else $error("wlast %b on beat %0d of a two-beat burst", wlast, w_beat);

  // At most one read and one write burst outstanding
  // A new request may be raised in the cycle of the last handshake
  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> reads_open == 0 || (reads_open == 1 && rvalid && rready && rlast))
  else $error("read burst requested with %0d outstanding", reads_open);
  a_one_write_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> aw_accepted == b_accepted || (aw_accepted == b_accepted + 1 && bvalid && bready))
  else $error("write address offered with a burst outstanding");
  a_one_write_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      wvalid && w_beat == 0 |-> w_bursts_started == b_accepted ||
          (w_bursts_started == b_accepted + 1 && bvalid && bready))
  else $error("write data offered with a burst outstanding");

  // Quiet in reset
  // From a random start the block's flip-flops keep their start values until
  // the first clock edge, because the reset was already low when the
  // simulation began and no reset edge reached them. The check starts there.
  logic clocked = 1'b0;
  always @(posedge clk) clocked <= 1'b1;

  a_reset_quiet :
  assert property (@(posedge clk) (clocked && !rst_n) |-> !arvalid && !awvalid && !wvalid)
  else $error("AXI valid high in reset");

  // Known values on the manager's valids and readies
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({arvalid, awvalid, wvalid, rready, bready}))
  else $error("AXI valid or ready unknown");

endinterface
