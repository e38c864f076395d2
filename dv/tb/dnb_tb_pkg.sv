// =============================================================================
// dnb_tb_pkg.sv : testbench types, model imports and classes
// =============================================================================
package dnb_tb_pkg;

  import dnb_axi_pkg::*;

  `include "dnb_params.vh"
  `include "dnb_key_defs.vh"
  `include "dnb_regs.vh"
  `include "dnb_cmd_defs.vh"

  // ===========================================================================
  // Reference model
  // ===========================================================================
  import "DPI-C" function void dnb_model_reset();
  import "DPI-C" function void dnb_model_config(input int profile_en, input int bank_bind,
                                                input int failsafe);
  import "DPI-C" function void dnb_model_miss_action(input int profile, input int action);
  import "DPI-C" function void dnb_model_action_write(input int addr, input int action);
  import "DPI-C" function void dnb_model_action_fault(input int addr, input int fault);
  import "DPI-C" function void dnb_model_code_fault(input int field, input int layer,
                                                    input int on);
  import "DPI-C" function int dnb_model_rule_add(input int profile, input int prio,
                                                 input int rule_id, input int version);
  import "DPI-C" function void dnb_model_rule_addr(input int handle, input int dst,
                                                   input bit [127:0] addr, input int length);
  import "DPI-C" function void dnb_model_rule_ports(input int handle, input int src_lo,
                                                    input int src_hi, input int dst_lo,
                                                    input int dst_hi);
  import "DPI-C" function void dnb_model_rule_field(input int handle, input int field,
                                                    input int value, input int mask);
  import "DPI-C" function void dnb_model_rule_fault(input int handle, input int fault);
  import "DPI-C" function void dnb_model_rule_remove(input int handle);
  import "DPI-C" function int dnb_model_rule_count();
  import "DPI-C" function int dnb_model_lookup(
      input int ip_version, input int direction, input bit [127:0] src_addr,
      input bit [127:0] dst_addr, input int src_port, input int dst_port, input int protocol,
      input int tcp_flags, input int frag_flags, input int ingress_port, input int egress_port,
      input int vlan_id, input int vlan_pri, output int profile, output int hit,
      output int rule_id, output int action, output int error);
  import "DPI-C" function int dnb_range_prefixes(input int lo, input int hi, input int width,
                                                 output int value[32], output int mask[32]);
  import "DPI-C" function int dnb_prefix_cover_check(input int lo, input int hi,
                                                     input int width, input int count,
                                                     input int value[32], input int mask[32]);
  import "DPI-C" function int dnb_msis_layering(input int count, input int lo[256],
                                                input int hi[256], output int layer[256],
                                                output int slot[256]);
  import "DPI-C" function void dnb_model_code_entry(input int field, input int layer,
                                                    input int slot, input int valid,
                                                    input int lo, input int hi);
  import "DPI-C" function int dnb_model_cmd_check(input bit [1023:0] record, output int reason,
                                                  output int entries);
  import "DPI-C" function int dnb_model_cmd_apply(input bit [1023:0] record, input int no_slot,
                                                  output int status, output int reason,
                                                  output int entries);
  import "DPI-C" function int dnb_model_cmd_overlaps(input bit [1023:0] record);
  import "DPI-C" function int dnb_model_seq();
  import "DPI-C" function int dnb_model_free_rows(input int profile);
  import "DPI-C" function int dnb_model_rule_state(input int rule_id, output int profile,
                                                   output int version, output int entries);
  import "DPI-C" function int dnb_model_lookup_seq(
      input int seq, input int ip_version, input int direction, input bit [127:0] src_addr,
      input bit [127:0] dst_addr, input int src_port, input int dst_port, input int protocol,
      input int tcp_flags, input int frag_flags, input int ingress_port, input int egress_port,
      input int vlan_id, input int vlan_pri, output int profile, output int hit,
      output int rule_id, output int action, output int error);
  import "DPI-C" function void dnb_model_re_buffer(input int index, input bit [63:0] word);
  import "DPI-C" function void dnb_model_re_buffer_second(input int index, input bit [63:0] word);
  import "DPI-C" function void dnb_model_rule_table_fault(input int rule_id, input int on);
  import "DPI-C" function void dnb_model_code_entry_fault(input int field, input int layer,
                                                          input int slot, input int on);
  import "DPI-C" function int dnb_model_phase();
  import "DPI-C" function void dnb_model_code_flip();
  import "DPI-C" function int dnb_model_reencode_check(input bit [1023:0] record,
                                                       output int reason, output int entries);
  import "DPI-C" function int dnb_model_reencode_apply(input bit [1023:0] record,
                                                       input int outcome, output int status,
                                                       output int reason, output int entries);
  import "DPI-C" function int dnb_model_reencode_overlaps(input bit [1023:0] record);
  import "DPI-C" function int dnb_model_re_required(input bit [1023:0] record,
                                                    output int rule_ids[1024]);
  import "DPI-C" function int dnb_model_re_layering(input int field, input int extra,
                                                    input int extra_lo[256],
                                                    input int extra_hi[256],
                                                    output int table_words[128],
                                                    output int counts[2]);

  // Placement model
  import "DPI-C" function void dnb_pm_init(input int banks, input int rows, input int chain_depth);
  import "DPI-C" function void dnb_pm_bind(input int bank, input int binding);
  import "DPI-C" function void dnb_pm_command();
  import "DPI-C" function void dnb_pm_begin(input int binding, input int rule_id, input int version,
                                            input int prio, input int entries);
  import "DPI-C" function int dnb_pm_place(input bit [319:0] value, input bit [319:0] mask);
  import "DPI-C" function int dnb_pm_moves();
  import "DPI-C" function int dnb_pm_command_moves();
  import "DPI-C" function int dnb_pm_slots();
  import "DPI-C" function void dnb_pm_commit(input int rule_id, input int version);
  import "DPI-C" function void dnb_pm_retire(input int rule_id, input int version);
  import "DPI-C" function void dnb_pm_swap(input int rule_id, input int new_version);
  import "DPI-C" function void dnb_pm_pin(input int rule_id, input int version, input int phase);
  import "DPI-C" function void dnb_pm_unpin(input int rule_id, input int version);
  import "DPI-C" function int dnb_pm_row(input int row, output int rule_id, output int version);
  import "DPI-C" function int dnb_pm_free(input int binding);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam int FIELD_PROTOCOL   = 0;
  localparam int FIELD_TCP_FLAGS  = 1;
  localparam int FIELD_FRAG       = 2;
  localparam int FIELD_PORT_ID    = 3;
  localparam int FIELD_VLAN_ID    = 4;
  localparam int FIELD_VLAN_PRI   = 5;
  localparam int FIELD_IP_VERSION = 6;

  localparam int FAULT_NONE       = 0;
  localparam int FAULT_ROW        = 1;
  localparam int FAULT_SINGLE     = 2;
  localparam int FAULT_DOUBLE     = 3;

  localparam int MAX_MISMATCH_REPORTS = 20;

  // Accepting edge to result edge, kept apart from the design's own constant
  localparam int RESULT_LATENCY   = 10;

  // Rows per bank of the block under test. The gate-level run takes the
  // netlist of the reduced size that layout uses.
`ifdef DNB_TB_ROWS
  localparam int TB_ROWS          = `DNB_TB_ROWS;
`else
  localparam int TB_ROWS          = DNB_ROWS;
`endif

  // ===========================================================================
  // Types
  // ===========================================================================
  typedef struct {
    bit         ip_version;
    bit         direction;
    bit [127:0] src_addr;
    bit [127:0] dst_addr;
    bit [15:0]  src_port;
    bit [15:0]  dst_port;
    bit [7:0]   protocol;
    bit [5:0]   tcp_flags;
    bit [1:0]   frag_flags;
    bit [3:0]   ingress_port;
    bit [3:0]   egress_port;
    bit [11:0]  vlan_id;
    bit [2:0]   vlan_pri;
    bit [15:0]  frame_len;
    bit [15:0]  tag;
  } dnb_packet_t;

  // A port range is coded when its layer is 0 or 1, and expanded to prefixes
  // when its layer is -1. Value and mask fields use mask bit one as don't-care.
  typedef struct {
    int         handle;
    int         profile;
    bit [15:0]  prio;
    bit [9:0]   rule_id;
    bit         version;
    bit [31:0]  action;
    bit [127:0] src_addr;
    int         src_len;
    bit [127:0] dst_addr;
    int         dst_len;
    bit [15:0]  src_lo;
    bit [15:0]  src_hi;
    bit [15:0]  dst_lo;
    bit [15:0]  dst_hi;
    int         src_layer;
    int         src_code;
    int         dst_layer;
    int         dst_code;
    bit [7:0]   proto_value;
    bit [7:0]   proto_mask;
    bit [5:0]   flags_value;
    bit [5:0]   flags_mask;
    bit [1:0]   frag_value;
    bit [1:0]   frag_mask;
    bit [3:0]   port_value;
    bit [3:0]   port_mask;
    bit [11:0]  vlan_value;
    bit [11:0]  vlan_mask;
    bit [2:0]   pri_value;
    bit [2:0]   pri_mask;
    bit         ipver_value;
    bit         ipver_mask;
  } dnb_rule_t;

  typedef struct {
    bit [319:0] value;
    bit [319:0] mask;
    bit [15:0]  prio;
    bit [9:0]   rule_id;
    bit         version;
    bit         pair;
  } dnb_entry_t;

  typedef struct {
    bit [15:0]  tag;
    bit [1:0]   profile;
    bit         hit;
    bit [9:0]   rule_id;
    bit [31:0]  action;
    bit         error;
    longint     accept_cycle;
    int         handle;
  } dnb_expect_t;

  // ===========================================================================
  // Rule helpers
  // ===========================================================================

  // Catch-all rule of a profile, to be narrowed by the caller
  function automatic dnb_rule_t rule_any(int profile, int prio, int rule_id, bit version,
                                         bit [31:0] action);
    dnb_rule_t r;
    r.handle      = -1;
    r.profile     = profile;
    r.prio        = prio[15:0];
    r.rule_id     = rule_id[9:0];
    r.version     = version;
    r.action      = action;
    r.src_addr    = '0;
    r.src_len     = 0;
    r.dst_addr    = '0;
    r.dst_len     = 0;
    r.src_lo      = 16'h0000;
    r.src_hi      = 16'hffff;
    r.dst_lo      = 16'h0000;
    r.dst_hi      = 16'hffff;
    r.src_layer   = -1;
    r.src_code    = 0;
    r.dst_layer   = -1;
    r.dst_code    = 0;
    r.proto_value = '0;
    r.proto_mask  = '1;
    r.flags_value = '0;
    r.flags_mask  = '1;
    r.frag_value  = '0;
    r.frag_mask   = '1;
    r.port_value  = '0;
    r.port_mask   = '1;
    r.vlan_value  = '0;
    r.vlan_mask   = '1;
    r.pri_value   = '0;
    r.pri_mask    = '1;
    r.ipver_value = 1'b0;
    r.ipver_mask  = 1'b1;
    return r;
  endfunction

  function automatic int addr_width(int profile);
    return profile == DNB_PROF_IPV6 ? 128 : 32;
  endfunction

  // Don't-care mask of a prefix of the given length
  function automatic bit [127:0] prefix_mask(int length, int width);
    bit [128:0] ones;
    ones = (129'd1 << (width - length)) - 1;
    return ones[127:0];
  endfunction

  // Precedence, priority 0 first, then the lower rule ID
  function automatic bit precedes(dnb_rule_t a, dnb_rule_t b);
    if (a.prio != b.prio) return a.prio < b.prio;
    return a.rule_id < b.rule_id;
  endfunction

  // Prefix count of a port field, one when coded or full
  function automatic int port_expansion(bit [15:0] lo, bit [15:0] hi, int layer);
    int value[32];
    int mask[32];
    if (layer >= 0) return 1;
    return dnb_range_prefixes(int'(lo), int'(hi), 16, value, mask);
  endfunction

  function automatic int rule_expansion(dnb_rule_t r);
    return port_expansion(r.src_lo, r.src_hi, r.src_layer) *
        port_expansion(r.dst_lo, r.dst_hi, r.dst_layer);
  endfunction

  // Rule into the model, returns the handle
  function automatic int model_add_rule(dnb_rule_t r);
    int h;
    h = dnb_model_rule_add(r.profile, int'(r.prio), int'(r.rule_id), int'(r.version));
    if (h < 0) $fatal(1, "model rule table full");
    dnb_model_rule_addr(h, 0, r.src_addr, r.src_len);
    dnb_model_rule_addr(h, 1, r.dst_addr, r.dst_len);
    dnb_model_rule_ports(h, int'(r.src_lo), int'(r.src_hi), int'(r.dst_lo), int'(r.dst_hi));
    dnb_model_rule_field(h, FIELD_PROTOCOL, int'(r.proto_value), int'(r.proto_mask));
    dnb_model_rule_field(h, FIELD_TCP_FLAGS, int'(r.flags_value), int'(r.flags_mask));
    dnb_model_rule_field(h, FIELD_FRAG, int'(r.frag_value), int'(r.frag_mask));
    dnb_model_rule_field(h, FIELD_PORT_ID, int'(r.port_value), int'(r.port_mask));
    dnb_model_rule_field(h, FIELD_VLAN_ID, int'(r.vlan_value), int'(r.vlan_mask));
    dnb_model_rule_field(h, FIELD_VLAN_PRI, int'(r.pri_value), int'(r.pri_mask));
    dnb_model_rule_field(h, FIELD_IP_VERSION, int'(r.ipver_value), int'(r.ipver_mask));
    return h;
  endfunction

  // ===========================================================================
  // Entry builder
  // ===========================================================================

  // One ternary entry of a rule for one source and one destination port
  // prefix. The phase bit and unused code layers stay don't-care.
  function automatic dnb_entry_t build_entry(dnb_rule_t r, bit [15:0] sp_value,
                                             bit [15:0] sp_mask, bit [15:0] dp_value,
                                             bit [15:0] dp_mask);
    dnb_entry_t e;
    bit [127:0] am;
    e.value   = '0;
    e.mask    = '1;
    e.prio    = r.prio;
    e.rule_id = r.rule_id;
    e.version = r.version;
    e.pair    = r.profile == DNB_PROF_IPV6;

    if (r.profile == DNB_PROF_IPV6) begin
      // Addresses
      am = prefix_mask(r.src_len, 128);
      e.value[DNB_K6_SRC_ADDR+:128] = r.src_addr & ~am;
      e.mask[DNB_K6_SRC_ADDR+:128]  = am;
      am = prefix_mask(r.dst_len, 128);
      e.value[DNB_K6_DST_ADDR+:128] = r.dst_addr & ~am;
      e.mask[DNB_K6_DST_ADDR+:128]  = am;

      // Ports or codes
      if (r.src_layer >= 0) begin
        e.value[DNB_K6_SRC_CODE0+:7] = r.src_code[6:0];
        e.mask[DNB_K6_SRC_CODE0+:7]  = '0;
      end else begin
        e.value[DNB_K6_SRC_PORT+:16] = sp_value & ~sp_mask;
        e.mask[DNB_K6_SRC_PORT+:16]  = sp_mask;
      end
      if (r.dst_layer >= 0) begin
        e.value[DNB_K6_DST_CODE0+:7] = r.dst_code[6:0];
        e.mask[DNB_K6_DST_CODE0+:7]  = '0;
      end else begin
        e.value[DNB_K6_DST_PORT+:16] = dp_value & ~dp_mask;
        e.mask[DNB_K6_DST_PORT+:16]  = dp_mask;
      end

      // Remaining fields
      e.value[DNB_K6_NEXT_HDR+:8] = r.proto_value & ~r.proto_mask;
      e.mask[DNB_K6_NEXT_HDR+:8]  = r.proto_mask;
      e.value[DNB_K6_PORT_ID+:4]  = r.port_value & ~r.port_mask;
      e.mask[DNB_K6_PORT_ID+:4]   = r.port_mask;
      e.value[DNB_K6_SYN]         = r.flags_value[DNB_TCP_SYN] & ~r.flags_mask[DNB_TCP_SYN];
      e.mask[DNB_K6_SYN]          = r.flags_mask[DNB_TCP_SYN];
      e.value[DNB_K6_ACK]         = r.flags_value[DNB_TCP_ACK] & ~r.flags_mask[DNB_TCP_ACK];
      e.mask[DNB_K6_ACK]          = r.flags_mask[DNB_TCP_ACK];
      e.value[DNB_K6_RST]         = r.flags_value[DNB_TCP_RST] & ~r.flags_mask[DNB_TCP_RST];
      e.mask[DNB_K6_RST]          = r.flags_mask[DNB_TCP_RST];
      e.value[DNB_K6_FRAG+:2]     = r.frag_value & ~r.frag_mask;
      e.mask[DNB_K6_FRAG+:2]      = r.frag_mask;
    end else begin
      // Addresses
      am = prefix_mask(r.src_len, 32);
      e.value[DNB_K4_SRC_ADDR+:32] = r.src_addr[31:0] & ~am[31:0];
      e.mask[DNB_K4_SRC_ADDR+:32]  = am[31:0];
      am = prefix_mask(r.dst_len, 32);
      e.value[DNB_K4_DST_ADDR+:32] = r.dst_addr[31:0] & ~am[31:0];
      e.mask[DNB_K4_DST_ADDR+:32]  = am[31:0];

      // Ports or codes
      if (r.src_layer >= 0) begin
        e.value[(r.src_layer == 0 ? DNB_K4_SRC_CODE0 : DNB_K4_SRC_CODE1)+:7] = r.src_code[6:0];
        e.mask[(r.src_layer == 0 ? DNB_K4_SRC_CODE0 : DNB_K4_SRC_CODE1)+:7]  = '0;
      end else begin
        e.value[DNB_K4_SRC_PORT+:16] = sp_value & ~sp_mask;
        e.mask[DNB_K4_SRC_PORT+:16]  = sp_mask;
      end
      if (r.dst_layer >= 0) begin
        e.value[(r.dst_layer == 0 ? DNB_K4_DST_CODE0 : DNB_K4_DST_CODE1)+:7] = r.dst_code[6:0];
        e.mask[(r.dst_layer == 0 ? DNB_K4_DST_CODE0 : DNB_K4_DST_CODE1)+:7]  = '0;
      end else begin
        e.value[DNB_K4_DST_PORT+:16] = dp_value & ~dp_mask;
        e.mask[DNB_K4_DST_PORT+:16]  = dp_mask;
      end

      // Remaining fields
      e.value[DNB_K4_PROTO+:8]     = r.proto_value & ~r.proto_mask;
      e.mask[DNB_K4_PROTO+:8]      = r.proto_mask;
      e.value[DNB_K4_TCP_FLAGS+:6] = r.flags_value & ~r.flags_mask;
      e.mask[DNB_K4_TCP_FLAGS+:6]  = r.flags_mask;
      e.value[DNB_K4_FRAG+:2]      = r.frag_value & ~r.frag_mask;
      e.mask[DNB_K4_FRAG+:2]       = r.frag_mask;
      e.value[DNB_K4_PORT_ID+:4]   = r.port_value & ~r.port_mask;
      e.mask[DNB_K4_PORT_ID+:4]    = r.port_mask;
      e.value[DNB_K4_VLAN_ID+:12]  = r.vlan_value & ~r.vlan_mask;
      e.mask[DNB_K4_VLAN_ID+:12]   = r.vlan_mask;
      if (r.profile == DNB_PROF_IPV4) begin
        e.value[DNB_K4_VLAN_PRI+:3] = r.pri_value & ~r.pri_mask;
        e.mask[DNB_K4_VLAN_PRI+:3]  = r.pri_mask;
      end else begin
        e.value[DNB_KE_IP_VERSION] = r.ipver_value & ~r.ipver_mask;
        e.mask[DNB_KE_IP_VERSION]  = r.ipver_mask;
      end
    end
    return e;
  endfunction

  // Every entry of a rule, source prefixes outer, destination inner
  function automatic void rule_entries(dnb_rule_t r, ref dnb_entry_t entries[$]);
    int sv[32];
    int sm[32];
    int dv[32];
    int dm[32];
    int sn;
    int dn;
    if (r.src_layer >= 0) begin
      sn    = 1;
      sv[0] = 0;
      sm[0] = 32'hffff;
    end else begin
      sn = dnb_range_prefixes(int'(r.src_lo), int'(r.src_hi), 16, sv, sm);
    end
    if (r.dst_layer >= 0) begin
      dn    = 1;
      dv[0] = 0;
      dm[0] = 32'hffff;
    end else begin
      dn = dnb_range_prefixes(int'(r.dst_lo), int'(r.dst_hi), 16, dv, dm);
    end
    for (int i = 0; i < sn; i++)
      for (int j = 0; j < dn; j++)
        entries.push_back(build_entry(r, sv[i][15:0], sm[i][15:0], dv[j][15:0], dm[j][15:0]));
  endfunction

  // Sort by precedence, stable, in place
  function automatic void sort_rules(ref dnb_rule_t rules[$]);
    for (int i = 1; i < rules.size(); i++) begin
      dnb_rule_t r;
      int j;
      r = rules[i];
      j = i - 1;
      while (j >= 0 && precedes(r, rules[j])) begin
        rules[j+1] = rules[j];
        j--;
      end
      rules[j+1] = r;
    end
  endfunction

  // ===========================================================================
  // APB4 requester
  // ===========================================================================
  class dnb_apb_requester;
    virtual dnb_apb_if vif;
    int unsigned transfers;
    int unsigned refused;
    int unsigned unexpected;

    function new(virtual dnb_apb_if vif);
      this.vif = vif;
      transfers = 0;
      refused = 0;
      unexpected = 0;
    endfunction

    function void idle();
      vif.psel    <= 1'b0;
      vif.penable <= 1'b0;
      vif.pwrite  <= 1'b0;
      vif.paddr   <= '0;
      vif.pwdata  <= '0;
      vif.pstrb   <= '0;
      vif.pprot   <= '0;
    endfunction

    // One transfer, started right after a rising edge
    task transfer(bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb,
                  output bit [31:0] rdata, output bit slverr);
      vif.psel    <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite  <= write;
      vif.paddr   <= addr;
      vif.pwdata  <= write ? wdata : 32'h0;
      vif.pstrb   <= write ? strb : 4'h0;
      vif.pprot   <= 3'b000;
      @(posedge vif.clk);
      vif.penable <= 1'b1;
      do @(posedge vif.clk); while (vif.pready !== 1'b1);
      rdata  = vif.prdata;
      slverr = vif.pslverr;
      vif.psel    <= 1'b0;
      vif.penable <= 1'b0;
      transfers++;
      if (slverr) refused++;
    endtask

    task write(bit [11:0] addr, bit [31:0] data, output bit slverr);
      bit [31:0] unused;
      transfer(1'b1, addr, data, 4'hf, unused, slverr);
    endtask

    task read(bit [11:0] addr, output bit [31:0] data, output bit slverr);
      transfer(1'b0, addr, 32'h0, 4'h0, data, slverr);
    endtask

    // Accesses that must complete without PSLVERR
    task write_ok(bit [11:0] addr, bit [31:0] data);
      bit slverr;
      write(addr, data, slverr);
      if (slverr) begin
        unexpected++;
        $error("APB write 0x%03h <= 0x%08h refused with PSLVERR", addr, data);
      end
    endtask

    task read_ok(bit [11:0] addr, output bit [31:0] data);
      bit slverr;
      read(addr, data, slverr);
      if (slverr) begin
        unexpected++;
        $error("APB read 0x%03h refused with PSLVERR", addr);
      end
    endtask
  endclass

  // ===========================================================================
  // Scoreboard
  // ===========================================================================
  // A result held until the tables of the commands in flight at its key are
  // known
  typedef struct {
    dnb_packet_t packet;
    longint      accept_cycle;
    bit [1:0]    profile;
    bit          hit;
    bit [9:0]    rule_id;
    bit [31:0]   action;
    bit          error;
  } dnb_held_t;

  class dnb_scoreboard;
    dnb_expect_t pending[$];

    // Update mode: each result is compared with the model's tables after
    // the commands that may be visible to its key. Command n (from 0) has
    // the model's table n + 1, and its window runs from the fetch of its
    // record to the address handshake of its completion.
    bit          deferred;
    dnb_packet_t pending_packets[$];
    dnb_held_t   held[$];
    longint      fetch_at[$];
    longint      cpl_aw_at[$];
    int          seq_base;
    int          applied;
    int          floor;
    int unsigned old_answers;
    int unsigned new_answers;
    int unsigned window_keys;
    int unsigned keys;
    int unsigned results;
    int unsigned hits;
    int unsigned misses;
    int unsigned flagged;
    int unsigned profile_hits[3];
    int unsigned mismatches;
    int unsigned late;
    int unsigned wrong;
    int          latency;

    function new(int latency);
      this.latency = latency;
      keys = 0;
      results = 0;
      hits = 0;
      misses = 0;
      flagged = 0;
      profile_hits = '{0, 0, 0};
      mismatches = 0;
      late = 0;
      wrong = 0;
      deferred = 1'b0;
      old_answers = 0;
      new_answers = 0;
      window_keys = 0;
      reset_windows();
    endfunction

    // Keys and commands in flight are dropped by a reset
    function void reset_windows();
      pending.delete();
      pending_packets.delete();
      held.delete();
      fetch_at.delete();
      cpl_aw_at.delete();
      seq_base = dnb_model_seq();
      applied = 0;
      floor = 0;
    endfunction

    function void add_command();
      fetch_at.push_back(-1);
      cpl_aw_at.push_back(-1);
    endfunction

    function automatic dnb_expect_t answer_at(dnb_packet_t p, int table_index);
      dnb_expect_t x;
      int profile;
      int hit;
      int rule_id;
      int action;
      int error;
      void'(dnb_model_lookup_seq(
          seq_base + table_index, int'(p.ip_version), int'(p.direction), p.src_addr, p.dst_addr,
          int'(p.src_port), int'(p.dst_port), int'(p.protocol), int'(p.tcp_flags),
          int'(p.frag_flags), int'(p.ingress_port), int'(p.egress_port), int'(p.vlan_id),
          int'(p.vlan_pri), profile, hit, rule_id, action, error));
      x.profile = profile[1:0];
      x.hit     = hit[0];
      x.rule_id = rule_id[9:0];
      x.action  = action;
      x.error   = error[0];
      return x;
    endfunction

    // Check every held result whose commands have completed
    function void settle();
      while (held.size() > 0) begin
        dnb_held_t h;
        dnb_expect_t x;
        int lo;
        int hi;
        int found;
        h = held[0];
        lo = 0;
        hi = 0;
        foreach (fetch_at[n]) if (fetch_at[n] >= 0 && fetch_at[n] <= h.accept_cycle) hi = n + 1;
        foreach (cpl_aw_at[n]) if (cpl_aw_at[n] >= 0 && cpl_aw_at[n] < h.accept_cycle) lo = n + 1;
        if (hi > applied) break;
        void'(held.pop_front());
        if (lo < floor) lo = floor;
        if (hi < lo) hi = lo;
        if (hi > lo) window_keys++;
        found = -1;
        for (int j = lo; j <= hi && found < 0; j++) begin
          x = answer_at(h.packet, j);
          if (x.profile == h.profile && x.hit == h.hit && x.rule_id == h.rule_id &&
              x.action == h.action && x.error == h.error)
            found = j;
        end
        if (found < 0) begin
          wrong++;
          x = answer_at(h.packet, hi);
          mismatch($sformatf(
                   "key accepted on edge %0d: got profile %0d hit %0b rule %0d action 0x%08h error %0b, none of the tables %0d to %0d gives it (table %0d: hit %0b rule %0d action 0x%08h error %0b)",
                   h.accept_cycle, h.profile, h.hit, h.rule_id, h.action, h.error, lo, hi, hi,
                   x.hit, x.rule_id, x.action, x.error));
        end else begin
          // Inside a window, a result that differs from the oldest table's
          // answer shows the new table, and one that differs from the
          // newest table's answer shows the old one
          if (hi > lo) begin
            x = answer_at(h.packet, lo);
            if (!(x.profile == h.profile && x.hit == h.hit && x.rule_id == h.rule_id &&
                  x.action == h.action && x.error == h.error))
              new_answers++;
            x = answer_at(h.packet, hi);
            if (!(x.profile == h.profile && x.hit == h.hit && x.rule_id == h.rule_id &&
                  x.action == h.action && x.error == h.error))
              old_answers++;
          end
          floor = found;
        end
        if (h.hit) hits++;
        else misses++;
        if (h.error) flagged++;
      end
    endfunction

    function int held_count();
      return held.size();
    endfunction

    // Expected result of a key accepted on the given edge
    function void expect_key(dnb_packet_t p, longint cycle);
      dnb_expect_t x;
      int profile;
      int hit;
      int rule_id;
      int action;
      int error;
      if (deferred) begin
        x.tag          = p.tag;
        x.accept_cycle = cycle;
        pending.push_back(x);
        pending_packets.push_back(p);
        keys++;
        return;
      end
      x.handle = dnb_model_lookup(
          int'(p.ip_version), int'(p.direction), p.src_addr, p.dst_addr, int'(p.src_port),
          int'(p.dst_port), int'(p.protocol), int'(p.tcp_flags), int'(p.frag_flags),
          int'(p.ingress_port), int'(p.egress_port), int'(p.vlan_id), int'(p.vlan_pri),
          profile, hit, rule_id, action, error);
      x.tag          = p.tag;
      x.profile      = profile[1:0];
      x.hit          = hit[0];
      x.rule_id      = rule_id[9:0];
      x.action       = action;
      x.error        = error[0];
      x.accept_cycle = cycle;
      pending.push_back(x);
      keys++;
    endfunction

    function void mismatch(string what);
      mismatches++;
      if (mismatches <= MAX_MISMATCH_REPORTS) $error("%s", what);
      else if (mismatches == MAX_MISMATCH_REPORTS + 1)
        $error("further mismatches are counted, not printed");
    endfunction

    function void check_result(bit [15:0] tag, bit [1:0] profile, bit hit, bit [9:0] rule_id,
                               bit [31:0] action, bit error, longint cycle);
      dnb_expect_t x;
      results++;
      if (pending.size() == 0) begin
        mismatch($sformatf("edge %0d: result tag 0x%04h with no key in flight", cycle, tag));
        return;
      end
      x = pending.pop_front();
      if (cycle - x.accept_cycle != latency) begin
        late++;
        mismatch($sformatf("tag 0x%04h accepted on edge %0d, result on edge %0d (L=%0d)", x.tag,
                           x.accept_cycle, cycle, latency));
      end
      if (deferred) begin
        dnb_held_t h;
        h.packet       = pending_packets.pop_front();
        h.accept_cycle = x.accept_cycle;
        h.profile      = profile;
        h.hit          = hit;
        h.rule_id      = rule_id;
        h.action       = action;
        h.error        = error;
        if (tag !== x.tag) begin
          wrong++;
          mismatch($sformatf("edge %0d: result tag 0x%04h, key tag 0x%04h", cycle, tag, x.tag));
        end
        held.push_back(h);
        settle();
        return;
      end
      if (tag !== x.tag || profile !== x.profile || hit !== x.hit || rule_id !== x.rule_id ||
          action !== x.action || error !== x.error) begin
        wrong++;
        mismatch($sformatf(
                 "edge %0d tag 0x%04h: got profile %0d hit %0b rule %0d action 0x%08h error %0b, model tag 0x%04h profile %0d hit %0b rule %0d action 0x%08h error %0b",
                 cycle, tag, profile, hit, rule_id, action, error, x.tag, x.profile, x.hit,
                 x.rule_id, x.action, x.error));
      end
      if (x.hit) begin
        hits++;
        if (x.profile < 3) profile_hits[x.profile]++;
      end else misses++;
      if (x.error) flagged++;
    endfunction

    function void report(string name);
      $display("%s: %0d keys, %0d results, %0d hits, %0d misses, %0d flagged, %0d mismatches (%0d at the wrong edge, %0d with wrong contents)",
               name, keys, results, hits, misses, flagged, mismatches, late, wrong);
    endfunction
  endclass

  // ===========================================================================
  // Parser driver
  // ===========================================================================
  class dnb_key_driver;
    virtual dnb_key_if vif;
    dnb_scoreboard sb;
    bit [15:0] next_tag;
    int unsigned accepted;
    int unsigned offered_cycles;
    int unsigned ready_low_cycles;
    longint ready_low_edges[$];
    longint first_accept;
    longint last_accept;
    bit     log_accepts;
    longint accept_log[$];

    function new(virtual dnb_key_if vif, dnb_scoreboard sb);
      this.vif = vif;
      this.sb = sb;
      next_tag = 16'h0;
      accepted = 0;
      log_accepts = 1'b0;
    endfunction

    // Accepted keys between two edges, both included, from the log
    function int accepted_between(longint first, longint last);
      int n;
      n = 0;
      foreach (accept_log[i]) if (accept_log[i] >= first && accept_log[i] <= last) n++;
      return n;
    endfunction

    function void idle();
      vif.valid <= 1'b0;
    endfunction

    // Bundle on the port, with noise on the fields when not valid
    function void put(dnb_packet_t p, bit valid);
      if (!valid) begin
        p.src_addr = {$urandom, $urandom, $urandom, $urandom};
        p.dst_addr = {$urandom, $urandom, $urandom, $urandom};
        p.src_port = $urandom;
        p.dst_port = $urandom;
        p.tag      = $urandom;
      end
      vif.valid        <= valid;
      vif.ip_version   <= p.ip_version;
      vif.direction    <= p.direction;
      vif.src_addr     <= p.src_addr;
      vif.dst_addr     <= p.dst_addr;
      vif.src_port     <= p.src_port;
      vif.dst_port     <= p.dst_port;
      vif.protocol     <= p.protocol;
      vif.tcp_flags    <= p.tcp_flags;
      vif.frag_flags   <= p.frag_flags;
      vif.ingress_port <= p.ingress_port;
      vif.egress_port  <= p.egress_port;
      vif.vlan_id      <= p.vlan_id;
      vif.vlan_pri     <= p.vlan_pri;
      vif.frame_len    <= p.frame_len;
      vif.tag          <= p.tag;
    endfunction

    // Drive every packet once, started right after a rising edge. With
    // valid_percent at 100 the port is offered a key in every cycle.
    // Otherwise bursts of up to max_burst keys alternate with gaps of up to
    // max_gap cycles, and valid may drop while ready is low.
    task drive(dnb_packet_t packets[$], int valid_percent, int max_burst, int max_gap);
      int index;
      int burst;
      int gap;
      bit valid;
      dnb_packet_t p;
      index = 0;
      burst = 0;
      gap = 0;
      offered_cycles = 0;
      ready_low_cycles = 0;
      ready_low_edges.delete();
      first_accept = -1;
      last_accept = -1;
      while (index < packets.size()) begin
        // Next bundle
        if (valid_percent >= 100) begin
          valid = 1'b1;
        end else if (gap > 0) begin
          valid = 1'b0;
          gap--;
        end else begin
          if (burst == 0) burst = 1 + ($urandom % max_burst);
          valid = ($urandom % 100) < valid_percent;
        end
        p = packets[index];
        p.tag = next_tag;
        put(p, valid);

        // Handshake on the next edge
        @(posedge vif.clk);
        if (vif.valid === 1'b1) begin
          offered_cycles++;
          if (vif.ready !== 1'b1) begin
            ready_low_cycles++;
            ready_low_edges.push_back(vif.cycle);
          end
        end
        if (vif.valid === 1'b1 && vif.ready === 1'b1) begin
          sb.expect_key(p, vif.cycle);
          if (log_accepts) accept_log.push_back(vif.cycle);
          if (first_accept < 0) first_accept = vif.cycle;
          last_accept = vif.cycle;
          accepted++;
          next_tag++;
          index++;
          if (valid_percent < 100 && burst > 0) begin
            burst--;
            if (burst == 0) gap = $urandom % (max_gap + 1);
          end
        end
      end
      put(p, 1'b0);
    endtask
  endclass

  // ===========================================================================
  // Result monitor
  // ===========================================================================
  class dnb_result_monitor;
    virtual dnb_res_if rif;
    virtual dnb_key_if kif;
    dnb_scoreboard sb;
    int unsigned axi_violations;
    bit axi_idle;
    bit reset_edge_seen;

    function new(virtual dnb_res_if rif, virtual dnb_key_if kif, dnb_scoreboard sb);
      this.rif = rif;
      this.kif = kif;
      this.sb = sb;
      axi_violations = 0;
      axi_idle = 1'b1;
      reset_edge_seen = 1'b0;
    endfunction

    task run();
      forever begin
        @(posedge rif.clk);
        // This check starts at the first edge in reset. The memory model's
        // a_reset_quiet checks the valids while rst_n is low from its fall.
        if (axi_idle && reset_edge_seen &&
            (rif.axi_awvalid !== 1'b0 || rif.axi_wvalid !== 1'b0 || rif.axi_arvalid !== 1'b0)) begin
          axi_violations++;
          if (axi_violations <= MAX_MISMATCH_REPORTS)
            $error("edge %0d: AXI valid not low (aw %b w %b ar %b)", kif.cycle, rif.axi_awvalid,
                   rif.axi_wvalid, rif.axi_arvalid);
        end
        if (rif.rst_n === 1'b1 && rif.valid === 1'b1 &&
            $isunknown({rif.tag, rif.profile, rif.hit, rif.rule_id, rif.action, rif.error}))
          sb.mismatch($sformatf("edge %0d: result with unknown bits", kif.cycle));
        if (rif.rst_n === 1'b1 && rif.valid === 1'b1)
          sb.check_result(rif.tag, rif.profile, rif.hit, rif.rule_id, rif.action, rif.error,
                          kif.cycle);
        else if (rif.rst_n === 1'b1 && rif.valid !== 1'b0)
          sb.mismatch($sformatf("edge %0d: res_valid is %b", kif.cycle, rif.valid));
        if (rif.rst_n === 1'b0) reset_edge_seen = 1'b1;
      end
    endtask
  endclass

  // ===========================================================================
  // Entry writer
  // ===========================================================================
  class dnb_entry_writer;
    dnb_apb_requester apb;
    bit [31:0] staged_value[5];
    bit [31:0] staged_mask[5];
    bit [31:0] staged_meta;
    bit staged_known;
    int unsigned rows_written;

    function new(dnb_apb_requester apb);
      this.apb = apb;
      staged_known = 1'b0;
      rows_written = 0;
    endfunction

    // Staging registers are written only where they change
    task stage(bit [159:0] value, bit [159:0] mask, bit [31:0] meta);
      for (int w = 0; w < 5; w++) begin
        if (!staged_known || staged_value[w] != value[32*w+:32])
          apb.write_ok(DNB_REG_ENTRY_VALUE0 + 12'(4 * w), value[32*w+:32]);
        if (!staged_known || staged_mask[w] != mask[32*w+:32])
          apb.write_ok(DNB_REG_ENTRY_MASK0 + 12'(4 * w), mask[32*w+:32]);
        staged_value[w] = value[32*w+:32];
        staged_mask[w]  = mask[32*w+:32];
      end
      if (!staged_known || staged_meta != meta) apb.write_ok(DNB_REG_ENTRY_META, meta);
      staged_meta  = meta;
      staged_known = 1'b1;
    endtask

    static function bit [31:0] meta_word(bit [15:0] prio, bit [9:0] rule_id, bit version,
                                         bit poison, bit [1:0] state);
      bit [31:0] m;
      m = '0;
      m[DNB_META_PRIORITY+:16] = prio;
      m[DNB_META_RULE_ID+:10]  = rule_id;
      m[DNB_META_VERSION]      = version;
      m[DNB_META_POISON]       = poison;
      m[DNB_META_STATE+:2]     = state;
      return m;
    endfunction

    task write_row(int bank, int row, bit [159:0] value, bit [159:0] mask, bit [31:0] meta);
      bit [31:0] cmd;
      stage(value, mask, meta);
      cmd = '0;
      cmd[DNB_ECMD_ROW+:10] = 10'(bank * TB_ROWS + row);
      cmd[DNB_ECMD_OP+:2]   = DNB_ECMD_WRITE;
      apb.write_ok(DNB_REG_ENTRY_CMD, cmd);
      rows_written++;
    endtask

    // Row contents through the staging registers, which it overwrites
    task read_row(int bank, int row, output bit [159:0] value, output bit [159:0] mask,
                  output bit [31:0] meta, output bit [31:0] status);
      bit [31:0] cmd;
      bit [31:0] word;
      cmd = '0;
      cmd[DNB_ECMD_ROW+:10] = 10'(bank * TB_ROWS + row);
      cmd[DNB_ECMD_OP+:2]   = DNB_ECMD_READ_ROW;
      apb.write_ok(DNB_REG_ENTRY_CMD, cmd);
      for (int w = 0; w < 5; w++) begin
        apb.read_ok(DNB_REG_ENTRY_VALUE0 + 12'(4 * w), word);
        value[32*w+:32] = word;
        apb.read_ok(DNB_REG_ENTRY_MASK0 + 12'(4 * w), word);
        mask[32*w+:32] = word;
      end
      apb.read_ok(DNB_REG_ENTRY_META, meta);
      apb.read_ok(DNB_REG_ENTRY_STATUS, status);
      staged_known = 1'b0;
    endtask

    // A pair entry goes to the even bank first, then the odd bank
    task write_entry(dnb_entry_t e, int bank, int row);
      bit [31:0] meta;
      meta = meta_word(e.prio, e.rule_id, e.version, 1'b0, 2'd2);
      write_row(bank, row, e.value[159:0], e.mask[159:0], meta);
      if (e.pair) write_row(bank + 1, row, e.value[319:160], e.mask[319:160], meta);
    endtask

    task write_action(bit [10:0] addr, bit [31:0] data);
      bit [31:0] cmd;
      apb.write_ok(DNB_REG_ACTION_DATA, data);
      cmd = '0;
      cmd[DNB_ACMD_ADDR+:11] = addr;
      cmd[DNB_ACMD_WRITE]    = 1'b1;
      apb.write_ok(DNB_REG_ACTION_CMD, cmd);
      dnb_model_action_write(int'(addr), int'(data));
    endtask

    // Rules of one profile in precedence order, written to consecutive
    // positions of the banks in the mask, and added to the model. Returns the
    // number of entries written, or -1 when they do not fit.
    task place_rules(ref dnb_rule_t rules[$], input bit [7:0] banks, output int written);
      dnb_entry_t entries[$];
      int positions[$];
      int profile;
      written = 0;
      if (rules.size() == 0) return;
      profile = rules[0].profile;
      sort_rules(rules);

      // Positions in bank order, then row order
      for (int b = 0; b < DNB_BANKS; b++) begin
        if (!banks[b]) continue;
        if (profile == DNB_PROF_IPV6 && (b % 2) != 0) continue;
        for (int r = 0; r < TB_ROWS; r++) positions.push_back(b * TB_ROWS + r);
      end

      foreach (rules[i]) rule_entries(rules[i], entries);
      if (entries.size() > positions.size()) begin
        $error("%0d entries do not fit in %0d positions", entries.size(), positions.size());
        written = -1;
        return;
      end

      foreach (rules[i]) begin
        write_action({rules[i].version, rules[i].rule_id}, rules[i].action);
        rules[i].handle = model_add_rule(rules[i]);
      end
      foreach (entries[i]) write_entry(entries[i], positions[i] / TB_ROWS, positions[i] % TB_ROWS);
      written = entries.size();
    endtask
  endclass


  // ===========================================================================
  // Rule command records
  // ===========================================================================
  typedef bit [DNB_CMD_W-1:0] dnb_record_t;

  // Port field word of a command record
  function automatic bit [63:0] port_field_word(bit [1:0] mode, bit [15:0] lo, bit [15:0] hi,
                                                bit layer, bit [6:0] code);
    bit [63:0] w;
    w = '0;
    w[DNB_PF_LO+:16]  = lo;
    w[DNB_PF_HI+:16]  = hi;
    w[DNB_PF_MODE+:2] = mode;
    w[DNB_PF_LAYER]   = layer;
    w[DNB_PF_CODE+:7] = code;
    return w;
  endfunction

  // Key bits that the block fills in, reserved in VALUE and MASK
  function automatic bit [319:0] fill_bits(int profile);
    bit [319:0] f;
    f = '0;
    f[0] = 1'b1;
    if (profile == DNB_PROF_IPV6) begin
      f[DNB_K6_SRC_PORT+:16]  = '1;
      f[DNB_K6_DST_PORT+:16]  = '1;
      f[DNB_K6_SRC_CODE0+:7]  = '1;
      f[DNB_K6_DST_CODE0+:7]  = '1;
    end else begin
      f[DNB_K4_SRC_PORT+:32]  = '1;
      f[DNB_K4_SRC_CODE0+:28] = '1;
      f[319:160]              = '1;
    end
    return f;
  endfunction

  // Port field of a rule: CODED with a layer, ANY over the whole range,
  // RANGE otherwise
  function automatic bit [63:0] rule_port_field(bit [15:0] lo, bit [15:0] hi, int layer,
                                                int code);
    if (layer >= 0) return port_field_word(DNB_PM_CODED, lo, hi, 1'(layer), 7'(code));
    if (lo == 16'h0000 && hi == 16'hffff) return port_field_word(DNB_PM_ANY, '0, '0, 1'b0, '0);
    return port_field_word(DNB_PM_RANGE, lo, hi, 1'b0, '0);
  endfunction

  // INSERT or MODIFY of a rule, or DELETE of its ID
  function automatic dnb_record_t rule_record(bit [3:0] opcode, dnb_rule_t r);
    dnb_record_t rec;
    dnb_entry_t e;
    bit [319:0] fill;
    rec = '0;
    rec[DNB_CMDF_OPCODE+:4]   = opcode;
    rec[DNB_CMDF_RULE_ID+:10] = r.rule_id;
    if (opcode == DNB_CMD_DELETE) return rec;
    rec[DNB_CMDF_PROFILE+:2]   = 2'(r.profile);
    rec[DNB_CMDF_PRIORITY+:16] = r.prio;
    rec[DNB_CMDF_ACTION+:32]   = r.action;
    rec[DNB_CMDF_SRC_FIELD+:64] = rule_port_field(r.src_lo, r.src_hi, r.src_layer, r.src_code);
    rec[DNB_CMDF_DST_FIELD+:64] = rule_port_field(r.dst_lo, r.dst_hi, r.dst_layer, r.dst_code);
    e = build_entry(r, 16'h0, 16'hffff, 16'h0, 16'hffff);
    fill = fill_bits(r.profile);
    rec[DNB_CMDF_VALUE+:320] = e.value & ~fill;
    rec[DNB_CMDF_MASK+:320]  = e.mask & ~fill;
    return rec;
  endfunction

  // Expected completion fields
  typedef struct {
    bit [15:0] tag;
    bit [9:0]  index;
    bit [3:0]  status;
    bit [7:0]  reason;
    bit [9:0]  rule_id;
    bit [9:0]  entries;
    bit [15:0] moves;
    bit        phase;
  } dnb_cpl_t;

  function automatic dnb_cpl_t cpl_fields(bit [127:0] w);
    dnb_cpl_t c;
    c.tag     = w[DNB_CPLF_TAG+:16];
    c.index   = w[DNB_CPLF_INDEX+:10];
    c.status  = w[DNB_CPLF_STATUS+:4];
    c.reason  = w[DNB_CPLF_REASON+:8];
    c.rule_id = w[DNB_CPLF_RULE_ID+:10];
    c.entries = w[DNB_CPLF_ENTRIES+:10];
    c.moves   = w[DNB_CPLF_MOVES+:16];
    c.phase   = w[DNB_CPLF_PHASE];
    return c;
  endfunction

  // Bits of a completion record that must be zero
  localparam bit [127:0] CPL_ZERO_BITS = ~(128'hffff << DNB_CPLF_TAG | 128'h3ff << DNB_CPLF_INDEX |
      128'hf << DNB_CPLF_STATUS | 128'hff << DNB_CPLF_REASON | 128'h3ff << DNB_CPLF_RULE_ID |
      128'h3ff << DNB_CPLF_ENTRIES | 128'hffff << DNB_CPLF_MOVES | 128'h1 << DNB_CPLF_PHASE);

  // ===========================================================================
  // Re-encode buffer
  // ===========================================================================
  // New code tables and the list of changed rules of one REENCODE. Table t is
  // source layer 0, source layer 1, destination layer 0, destination layer 1.
  class dnb_reencode_plan;
    bit [15:0] lo[4][DNB_SLOTS];
    bit [15:0] hi[4][DNB_SLOTS];
    int        count[4];
    int        list_id[$];
    bit [63:0] list_src[$];
    bit [63:0] list_dst[$];
    bit [39:0] buf_addr;

    function new();
      clear();
    endfunction

    function void clear();
      for (int t = 0; t < 4; t++) begin
        count[t] = 0;
        for (int j = 0; j < DNB_SLOTS; j++) begin
          lo[t][j] = '0;
          hi[t][j] = '0;
        end
      end
      list_id.delete();
      list_src.delete();
      list_dst.delete();
      buf_addr = '0;
    endfunction

    // Both layers of one field from the model's layering, as slot words
    function void set_field(int field, int table_words[128], int counts[2]);
      for (int l = 0; l < 2; l++) begin
        count[2*field+l] = counts[l];
        for (int j = 0; j < DNB_SLOTS; j++) begin
          lo[2*field+l][j] = table_words[64*l+j][15:0];
          hi[2*field+l][j] = table_words[64*l+j][31:16];
        end
      end
    endfunction

    // Layer and code of a range in the new tables, layers up to max_layer
    function bit find(int field, bit [15:0] range_lo, bit [15:0] range_hi, int max_layer,
                      output int layer, output int code);
      for (int l = 0; l <= max_layer; l++)
        for (int j = 0; j < count[2*field+l]; j++)
          if (lo[2*field+l][j] == range_lo && hi[2*field+l][j] == range_hi) begin
            layer = l;
            code = j + 1;
            return 1'b1;
          end
      layer = -1;
      code = 0;
      return 1'b0;
    endfunction

    function dnb_reencode_plan copy();
      dnb_reencode_plan c;
      c = new();
      for (int t = 0; t < 4; t++) begin
        c.count[t] = count[t];
        for (int j = 0; j < DNB_SLOTS; j++) begin
          c.lo[t][j] = lo[t][j];
          c.hi[t][j] = hi[t][j];
        end
      end
      foreach (list_id[i]) c.add(list_id[i], list_src[i], list_dst[i]);
      c.buf_addr = buf_addr;
      return c;
    endfunction

    function void add(int rule_id, bit [63:0] src, bit [63:0] dst);
      list_id.push_back(rule_id);
      list_src.push_back(src);
      list_dst.push_back(dst);
    endfunction

    function bit listed(int rule_id);
      foreach (list_id[i]) if (list_id[i] == rule_id) return 1'b1;
      return 1'b0;
    endfunction

    // Tables, then the list in whole 128-byte records
    function int bytes();
      return DNB_RE_TABLE_RECORDS * DNB_CMD_BYTES +
             DNB_CMD_BYTES * ((list_id.size() + DNB_RE_LIST_PER_RECORD - 1) / DNB_RE_LIST_PER_RECORD);
    endfunction

    function dnb_record_t record();
      dnb_record_t rec;
      rec = '0;
      rec[DNB_CMDF_OPCODE+:4] = DNB_CMD_REENCODE;
      rec[DNB_CMDF_RE_BUF+:DNB_RE_BUF_W] = buf_addr;
      for (int t = 0; t < 4; t++) rec[DNB_CMDF_RE_COUNT+8*t+:DNB_RE_COUNT_W] = 7'(count[t]);
      rec[DNB_CMDF_RE_LIST_LEN+:DNB_RE_LIST_LEN_W] = 11'(list_id.size());
      return rec;
    endfunction

    // Slots past a layer's count and entries past the list's end hold
    // random words, which the block must ignore
    function void write(dnb_axi_store mem);
      int records;
      for (int t = 0; t < 4; t++)
        for (int j = 0; j < DNB_SLOTS; j += 2) begin
          bit [31:0] even;
          bit [31:0] odd;
          even = j < count[t] ? {hi[t][j], lo[t][j]} : $urandom;
          odd  = j + 1 < count[t] ? {hi[t][j+1], lo[t][j+1]} : $urandom;
          mem.write_word(buf_addr + 40'(256 * t + 4 * j), {odd, even});
        end
      records = (list_id.size() + DNB_RE_LIST_PER_RECORD - 1) / DNB_RE_LIST_PER_RECORD;
      for (int i = 0; i < records * DNB_RE_LIST_PER_RECORD; i++) begin
        bit [39:0] at;
        at = buf_addr + 40'(DNB_RE_TABLE_RECORDS * DNB_CMD_BYTES + 32 * i);
        if (i < list_id.size()) begin
          mem.write_word(at, 64'(list_id[i]));
          mem.write_word(at + 40'd8, list_src[i]);
          mem.write_word(at + 40'd16, list_dst[i]);
          mem.write_word(at + 40'd24, 64'h0);
        end else begin
          for (int w = 0; w < 4; w++) mem.write_word(at + 40'(8 * w), {$urandom, $urandom});
        end
      end
    endfunction
  endclass

  // ===========================================================================
  // Placement mirror
  // ===========================================================================
  // Every placed command is replayed into the placement model in ring order,
  // and the array's rows as the engine handed over each completion are
  // compared with the model's.
  localparam int PLACE_CHAIN_DEPTH = 32;
  localparam int PLACE_FREE        = 0;
  localparam int PLACE_PENDING     = 1;
  localparam int PLACE_VALID       = 2;
  localparam int PLACE_SHOWN       = 8;

  // Row state codes of the array
  localparam bit [2:0] ROW_FREE    = 3'b000;
  localparam bit [2:0] ROW_PENDING = 3'b011;
  localparam bit [2:0] ROW_VALID   = 3'b101;

  typedef struct {
    bit [3*DNB_ENTRIES-1:0]  state;
    bit [10*DNB_ENTRIES-1:0] rule_id;
    bit [DNB_ENTRIES-1:0]    version;
    bit [3:0]                status;
    longint                  cycle;
  } dnb_layout_t;

  class dnb_place_mirror;
    bit          enabled;
    bit [15:0]   binding;
    dnb_layout_t layouts[$];
    dnb_record_t live_record[int];

    // Outcome of the command last replayed
    bit          placed;
    bit          no_slot;
    bit          rolled_back;
    int          moves;

    // List entry of the next REENCODE before whose PLACE a test makes the
    // command fail, for a buffer read error (-1 for none)
    int          rollback_at;

    int unsigned commands;
    int unsigned placements;
    int unsigned model_no_slot;
    int unsigned rule_slots;
    int unsigned layouts_compared;
    int unsigned layout_errors;
    int unsigned errors;

    function new();
      errors = 0;
      reset();
    endfunction

    // Disagreements are kept over a reset of the block
    function void reset();
      enabled = 1'b0;
      layouts.delete();
      live_record.delete();
      placed = 1'b0;
      no_slot = 1'b0;
      rolled_back = 1'b0;
      rollback_at = -1;
      moves = 0;
      commands = 0;
      placements = 0;
      model_no_slot = 0;
      rule_slots = 0;
      layouts_compared = 0;
      layout_errors = 0;
    endfunction

    function void error(string what);
      errors++;
      $error("placement mirror: %s", what);
    endfunction

    // Empty model with the banks bound as the block has them. The array must
    // be empty as well.
    function void start(bit [15:0] binding);
      this.binding = binding;
      dnb_pm_init(DNB_BANKS, TB_ROWS, PLACE_CHAIN_DEPTH);
      for (int b = 0; b < DNB_BANKS; b++) dnb_pm_bind(b, int'(binding[2*b+:2]));
      layouts.delete();
      live_record.delete();
      enabled = 1'b1;
    endfunction

    // Rows at a completion handoff
    function void sample(bit [3*DNB_ENTRIES-1:0] state, bit [10*DNB_ENTRIES-1:0] rule_id,
                         bit [DNB_ENTRIES-1:0] version, bit [3:0] status, longint cycle);
      dnb_layout_t l;
      l.state   = state;
      l.rule_id = rule_id;
      l.version = version;
      l.status  = status;
      l.cycle   = cycle;
      layouts.push_back(l);
    endfunction

    // -------------------------------------------------------------------------
    // Entries
    // -------------------------------------------------------------------------
    // Entries of a record with the given port fields, as the engine writes
    // them: source prefixes outer, destination prefixes inner, each
    // ascending. The phase bit is pinned when phase is 0 or 1.
    static function void record_entries(dnb_record_t rec, bit [63:0] src, bit [63:0] dst,
                                        int phase, ref bit [319:0] values[$],
                                        ref bit [319:0] masks[$]);
      int profile;
      bit [319:0] fill;
      bit [319:0] base_value;
      bit [319:0] base_mask;
      bit [63:0] field[2];
      int port_at[2];
      int code_at[2][2];
      int prefix_value[2][32];
      int prefix_mask[2][32];
      int count[2];

      values.delete();
      masks.delete();
      profile = int'(rec[DNB_CMDF_PROFILE+:2]);
      fill = fill_bits(profile);
      base_value = rec[DNB_CMDF_VALUE+:320] & ~fill;
      base_mask = rec[DNB_CMDF_MASK+:320] | fill;
      field[0] = src;
      field[1] = dst;
      if (profile == DNB_PROF_IPV6) begin
        port_at = '{DNB_K6_SRC_PORT, DNB_K6_DST_PORT};
        code_at = '{'{DNB_K6_SRC_CODE0, -1}, '{DNB_K6_DST_CODE0, -1}};
      end else begin
        base_value[319:160] = '0;
        base_mask[319:160] = '0;
        port_at = '{DNB_K4_SRC_PORT, DNB_K4_DST_PORT};
        code_at = '{'{DNB_K4_SRC_CODE0, DNB_K4_SRC_CODE1}, '{DNB_K4_DST_CODE0, DNB_K4_DST_CODE1}};
      end

      // Prefixes of each field
      for (int f = 0; f < 2; f++) begin
        if (field[f][DNB_PF_MODE+:2] == DNB_PM_RANGE) begin
          count[f] = dnb_range_prefixes(int'(field[f][DNB_PF_LO+:16]), int'(field[f][DNB_PF_HI+:16]),
                                        16, prefix_value[f], prefix_mask[f]);
        end else begin
          count[f] = 1;
          prefix_value[f][0] = 0;
          prefix_mask[f][0] = 32'hffff;
        end
      end

      for (int i = 0; i < count[0]; i++)
        for (int j = 0; j < count[1]; j++) begin
          bit [319:0] value;
          bit [319:0] mask;
          value = base_value;
          mask = base_mask;
          for (int f = 0; f < 2; f++) begin
            int k;
            k = f == 0 ? i : j;
            if (field[f][DNB_PF_MODE+:2] == DNB_PM_CODED) begin
              int at;
              at = code_at[f][field[f][DNB_PF_LAYER]];
              if (at < 0) at = code_at[f][0];
              value[at+:7] = field[f][DNB_PF_CODE+:7];
              mask[at+:7] = '0;
            end else begin
              value[port_at[f]+:16] = 16'(prefix_value[f][k] & ~prefix_mask[f][k]);
              mask[port_at[f]+:16] = 16'(prefix_mask[f][k]);
            end
          end
          if (phase == 0 || phase == 1) begin
            value[0] = 1'(phase);
            mask[0] = 1'b0;
          end
          values.push_back(value);
          masks.push_back(mask);
        end
    endfunction

    // -------------------------------------------------------------------------
    // Commands
    // -------------------------------------------------------------------------
    // Entries one at a time under the new version, within the budget of the
    // command started by dnb_pm_command. A NO_SLOT is ended with the RETIRE
    // of the new version and returns 0.
    function bit place(int profile, int rule_id, int version, int prio,
                       bit [319:0] values[$], bit [319:0] masks[$], output int moved);
      placements++;
      dnb_pm_begin(profile + 1, rule_id, version, prio, values.size());
      foreach (values[i]) begin
        if (dnb_pm_place(values[i], masks[i]) != 0) begin
          moved = dnb_pm_moves();
          dnb_pm_retire(rule_id, version);
          return 1'b0;
        end
      end
      moved = dnb_pm_moves();
      return 1'b1;
    endfunction

    // An INSERT, MODIFY or DELETE before the reference model applies it.
    // Commands that the reference model refuses change nothing.
    function void rule_command(dnb_record_t rec);
      bit [319:0] values[$];
      bit [319:0] masks[$];
      int status;
      int reason;
      int entries;
      int opcode;
      int rule_id;
      int profile;
      int version;
      int count;
      int moved;

      placed = 1'b0;
      no_slot = 1'b0;
      rolled_back = 1'b0;
      moves = 0;
      if (!enabled) return;
      commands++;
      status = dnb_model_cmd_check(rec, reason, entries);
      if (status != DNB_CS_OK) return;
      opcode = int'(rec[DNB_CMDF_OPCODE+:4]);
      rule_id = int'(rec[DNB_CMDF_RULE_ID+:10]);
      void'(dnb_model_rule_state(rule_id, profile, version, count));

      // Slots of INSERT, MODIFY and DELETE as the model spends them, its
      // one broadcast included
      if (opcode == DNB_CMD_DELETE) begin
        dnb_pm_retire(rule_id, version);
        rule_slots++;
        live_record.delete(rule_id);
        return;
      end

      record_entries(rec, rec[DNB_CMDF_SRC_FIELD+:64], rec[DNB_CMDF_DST_FIELD+:64], -1, values,
                     masks);
      placed = 1'b1;
      dnb_pm_command();
      if (!place(int'(rec[DNB_CMDF_PROFILE+:2]), rule_id, 1 - version,
                 int'(rec[DNB_CMDF_PRIORITY+:16]), values, masks, moved)) begin
        no_slot = 1'b1;
        model_no_slot++;
        moves = moved;
        rule_slots += dnb_pm_slots() + 1;
        return;
      end
      moves = moved;
      rule_slots += dnb_pm_slots() + 1;
      if (opcode == DNB_CMD_INSERT) dnb_pm_commit(rule_id, 1 - version);
      else dnb_pm_swap(rule_id, 1 - version);
      live_record[rule_id] = rec;
    endfunction

    // A REENCODE that passes the reference model's checks, one PLACE per
    // listed rule in list order, then the rollback or the two passes after
    // the flip. phase is the active phase before the command. With
    // rollback_at set, the command is rolled back before that entry's PLACE.
    function void reencode(dnb_record_t rec, dnb_axi_store mem, int phase);
      bit [39:0] base;
      int list_len;
      int status;
      int reason;
      int entries;
      int ids[$];
      int old_version[$];
      bit [63:0] src[$];
      bit [63:0] dst[$];
      int pinned;
      int committed;
      int stop_at;
      bit failed;

      placed = 1'b0;
      no_slot = 1'b0;
      rolled_back = 1'b0;
      moves = 0;
      stop_at = rollback_at;
      rollback_at = -1;
      if (!enabled) return;
      commands++;
      status = dnb_model_reencode_check(rec, reason, entries);
      if (status != DNB_CS_OK) return;
      placed = 1'b1;
      base = rec[DNB_CMDF_RE_BUF+:DNB_RE_BUF_W];
      list_len = int'(rec[DNB_CMDF_RE_LIST_LEN+:DNB_RE_LIST_LEN_W]);
      for (int i = 0; i < list_len; i++) begin
        bit [63:0] word;
        int profile;
        int version;
        int count;
        word = mem.read_word(base + 40'(1024 + 32 * i));
        ids.push_back(int'(word[9:0]));
        src.push_back(mem.read_word(base + 40'(1024 + 32 * i + 8)));
        dst.push_back(mem.read_word(base + 40'(1024 + 32 * i + 16)));
        void'(dnb_model_rule_state(int'(word[9:0]), profile, version, count));
        old_version.push_back(version);
        if (!live_record.exists(int'(word[9:0]))) begin
          error($sformatf("listed rule %0d was not inserted through the mirror", word[9:0]));
          enabled = 1'b0;
          return;
        end
      end

      // PLACE of each listed rule, under one budget
      pinned = 0;
      committed = 0;
      failed = 1'b0;
      dnb_pm_command();
      foreach (ids[i]) begin
        bit [319:0] values[$];
        bit [319:0] masks[$];
        dnb_record_t old_rec;
        int moved;
        if (stop_at >= 0 && i >= stop_at) begin
          rolled_back = 1'b1;
          break;
        end
        old_rec = live_record[ids[i]];
        dnb_pm_pin(ids[i], old_version[i], phase);
        pinned++;
        record_entries(old_rec, src[i], dst[i], 1 - phase, values, masks);
        if (!place(int'(old_rec[DNB_CMDF_PROFILE+:2]), ids[i], 1 - old_version[i],
                   int'(old_rec[DNB_CMDF_PRIORITY+:16]), values, masks, moved)) begin
          moves += moved;
          failed = 1'b1;
          break;
        end
        moves += moved;
        dnb_pm_commit(ids[i], 1 - old_version[i]);
        committed++;
      end

      // Rollback before the flip, or retire and unpin after it
      if (failed || rolled_back) begin
        if (failed) begin
          no_slot = 1'b1;
          model_no_slot++;
        end
        for (int i = 0; i < committed; i++) dnb_pm_retire(ids[i], 1 - old_version[i]);
        for (int i = 0; i < pinned; i++) dnb_pm_unpin(ids[i], old_version[i]);
      end else begin
        foreach (ids[i]) dnb_pm_retire(ids[i], old_version[i]);
        foreach (ids[i]) begin
          dnb_pm_unpin(ids[i], 1 - old_version[i]);
          live_record[ids[i]][DNB_CMDF_SRC_FIELD+:64] = src[i];
          live_record[ids[i]][DNB_CMDF_DST_FIELD+:64] = dst[i];
        end
      end
    endfunction

    // -------------------------------------------------------------------------
    // Layout
    // -------------------------------------------------------------------------
    // The rows sampled at the next handoff against the model, for every row
    // of the array
    function void compare_layout(string who, bit [3:0] status);
      dnb_layout_t l;
      int differ;
      if (layouts.size() == 0) begin
        error($sformatf("%s: no rows were sampled at its completion handoff", who));
        return;
      end
      l = layouts.pop_front();
      if (l.status != status)
        error($sformatf("%s: rows sampled at a handoff of status %0d, the completion has %0d", who,
                        l.status, status));
      differ = 0;
      for (int row = 0; row < DNB_BANKS * TB_ROWS; row++) begin
        int state;
        int rule_id;
        int version;
        bit [2:0] code;
        bit [2:0] seen;
        state = dnb_pm_row(row, rule_id, version);
        code = state == PLACE_FREE ? ROW_FREE : state == PLACE_PENDING ? ROW_PENDING : ROW_VALID;
        seen = l.state[3*row+:3];
        if (seen == code && (state == PLACE_FREE ||
            (l.rule_id[10*row+:10] == 10'(rule_id) && l.version[row] == 1'(version))))
          continue;
        differ++;
        if (differ <= PLACE_SHOWN)
          $display("placement mirror: %s: bank %0d row %0d holds state %03b rule %0d version %0d, the model %03b rule %0d version %0d",
                   who, row / TB_ROWS, row % TB_ROWS, seen, l.rule_id[10*row+:10], l.version[row],
                   code, state == PLACE_FREE ? -1 : rule_id, state == PLACE_FREE ? -1 : version);
      end
      layouts_compared++;
      if (differ > 0) begin
        layout_errors++;
        error($sformatf("%s: %0d rows differ from the placement model at cycle %0d", who, differ,
                        l.cycle));
      end
    endfunction

    // -------------------------------------------------------------------------
    // Overlaps by rule semantics
    // -------------------------------------------------------------------------
    // Entries of every live rule, from its record as the host sent it
    dnb_record_t cached_record[int];
    bit [319:0]  cached_values[int][$];
    bit [319:0]  cached_masks[int][$];

    function void live_entries(int id, ref bit [319:0] values[$], ref bit [319:0] masks[$]);
      dnb_record_t rec;
      rec = live_record[id];
      if (!cached_record.exists(id) || cached_record[id] != rec) begin
        bit [319:0] v[$];
        bit [319:0] m[$];
        record_entries(rec, rec[DNB_CMDF_SRC_FIELD+:64], rec[DNB_CMDF_DST_FIELD+:64], -1, v, m);
        cached_record[id] = rec;
        cached_values[id] = v;
        cached_masks[id] = m;
      end
      values = cached_values[id];
      masks = cached_masks[id];
    endfunction

    // Entries of other live rules of the record's profile that share a key
    // with some entry of the record's rule, each counted once
    function int overlap_count(dnb_record_t rec);
      bit [319:0] fresh_values[$];
      bit [319:0] fresh_masks[$];
      int profile;
      int id;
      int total;
      profile = int'(rec[DNB_CMDF_PROFILE+:2]);
      id = int'(rec[DNB_CMDF_RULE_ID+:10]);
      record_entries(rec, rec[DNB_CMDF_SRC_FIELD+:64], rec[DNB_CMDF_DST_FIELD+:64], -1,
                     fresh_values, fresh_masks);
      total = 0;
      foreach (live_record[other]) begin
        bit [319:0] held_values[$];
        bit [319:0] held_masks[$];
        if (other == id || int'(live_record[other][DNB_CMDF_PROFILE+:2]) != profile) continue;
        live_entries(other, held_values, held_masks);
        foreach (held_values[i])
          foreach (fresh_values[j])
            if (((held_values[i] ^ fresh_values[j]) & ~held_masks[i] & ~fresh_masks[j]) == '0) begin
              total++;
              break;
            end
      end
      return total;
    endfunction

    function void report(string name);
      if (commands == 0) return;
      $display("%s: placement model: %0d commands replayed, %0d placements, %0d NO_SLOT, %0d layouts compared, %0d differed",
               name, commands, placements, model_no_slot, layouts_compared, layout_errors);
    endfunction
  endclass

  // ===========================================================================
  // Ring host
  // ===========================================================================
  localparam int RULE_IDS = 1024;

  // Plays the host software: rings over APB, records into the memory model,
  // completions found by their phase tag, each checked against the model
  class dnb_ring_host;
    virtual dnb_axi_mem bus;
    dnb_axi_store mem;
    dnb_apb_requester apb;
    dnb_scoreboard sb;

    bit [39:0] cmd_base;
    bit [39:0] cpl_base;
    int        cmd_size;
    int        cpl_size;
    int        cmd_prod;
    int        cmd_cons_seen;
    int        cpl_cons;
    bit        phase;
    bit        auto_consume;

    // Commands since the last reset, from 0
    dnb_record_t record[$];
    bit [15:0]   tag[$];
    int          index[$];
    dnb_cpl_t    result[$];
    int          model_status[$];
    int          overlap[$];
    int          slot_cmd[int];
    int          completed;
    bit [15:0]   next_tag;

    // Statistics
    int unsigned status_count[8];
    int unsigned ok_by_opcode[8];
    int unsigned no_slot;
    int unsigned moves_total;
    int unsigned moves_probed;
    int unsigned errors;
    int unsigned fetch_errors;
    int unsigned write_errors;
    int unsigned fetches;
    int unsigned cpl_writes;
    longint      move_cycles[$];
    int          handoffs;
    int          own_overlap[$];
    int unsigned own_counts;
    bit          check_moves;
    bit          usable;
    dnb_place_mirror pm;

    // Re-encode buffers in memory, and what was read of them
    bit [39:0]   buffer_first[$];
    bit [39:0]   buffer_last[$];
    int unsigned buffer_reads;
    int unsigned buffer_read_errors;
    longint      buffer_read_cycles[$];
    int unsigned reencodes;
    int unsigned reencode_flips;

    // STATUS.PHASE when each REENCODE was posted, -1 where another REENCODE
    // in flight could still flip it. The model's own phase is compared only
    // once a test has told it of every direct flip (phase_tracked).
    int          phase_at_post[$];
    bit          phase_tracked;

    // Records of the rules in use as the host sent them, a re-encoded rule
    // with its new port fields, and the move limit of every REENCODE. The
    // counts of the move limit are kept over a reset of the block.
    dnb_record_t held[int];
    int unsigned reencodes_posted;
    int unsigned reencode_limits;
    int unsigned reencode_limit_moves;
    int unsigned reencode_limit_entries;
    int unsigned reencode_limit_tight;
    int unsigned reencode_limits_skipped;

    function new(virtual dnb_axi_mem bus, dnb_axi_store mem, dnb_apb_requester apb,
                 dnb_scoreboard sb);
      this.bus = bus;
      this.mem = mem;
      this.apb = apb;
      this.sb = sb;
      check_moves = 1'b0;
      reencodes_posted = 0;
      reencode_limits = 0;
      reencode_limit_moves = 0;
      reencode_limit_entries = 0;
      reencode_limit_tight = 0;
      reencode_limits_skipped = 0;
      auto_consume = 1'b1;
      pm = new();
      reset_state();
    endfunction

    // A reset of the block empties and unconfigures the rings
    function void reset_state();
      cmd_base = '0;
      cpl_base = '0;
      cmd_size = 0;
      cpl_size = 0;
      cmd_prod = 0;
      cmd_cons_seen = 0;
      cpl_cons = 0;
      phase = 1'b1;
      record.delete();
      tag.delete();
      index.delete();
      result.delete();
      model_status.delete();
      overlap.delete();
      slot_cmd.delete();
      completed = 0;
      next_tag = 16'h0100;
      move_cycles.delete();
      handoffs = 0;
      own_overlap.delete();
      own_counts = 0;
      status_count = '{default: 0};
      ok_by_opcode = '{default: 0};
      no_slot = 0;
      moves_total = 0;
      moves_probed = 0;
      fetch_errors = 0;
      write_errors = 0;
      fetches = 0;
      cpl_writes = 0;
      mem.ar_log.delete();
      mem.done_log.delete();
      mem.rewrites.delete();
      usable = 1'b0;
      buffer_first.delete();
      buffer_last.delete();
      buffer_reads = 0;
      buffer_read_errors = 0;
      buffer_read_cycles.delete();
      reencodes = 0;
      reencode_flips = 0;
      phase_at_post.delete();
      phase_tracked = 1'b0;
      held.delete();
      pm.reset();
    endfunction

    function void error(string what);
      errors++;
      $error("ring host: %s", what);
    endfunction

    // -------------------------------------------------------------------------
    // Configuration
    // -------------------------------------------------------------------------
    task pause();
      bit [31:0] status;
      int polls;
      apb.write_ok(DNB_REG_CTRL, 32'h1 << DNB_CTRL_PAUSE);
      polls = 0;
      do begin
        apb.read_ok(DNB_REG_STATUS, status);
        polls++;
      end while (!status[DNB_STATUS_PAUSED] && polls < 20000);
      if (!status[DNB_STATUS_PAUSED]) error("STATUS.PAUSED not set after CTRL.PAUSE");
    endtask

    task resume();
      apb.write_ok(DNB_REG_CTRL, 32'h0);
    endtask

    // Both rings, written while paused, then the engine released
    task configure(bit [39:0] cmd_base, int cmd_size, bit [39:0] cpl_base, int cpl_size,
                   bit release_pause = 1'b1);
      bit [31:0] data;
      int unsigned refused;
      refused = apb.unexpected;
      pause();
      this.cmd_base = cmd_base;
      this.cmd_size = cmd_size;
      this.cpl_base = cpl_base;
      this.cpl_size = cpl_size;
      apb.write_ok(DNB_REG_CMD_BASE_LO, cmd_base[31:0]);
      apb.write_ok(DNB_REG_CMD_BASE_HI, {24'h0, cmd_base[39:32]});
      apb.write_ok(DNB_REG_CMD_SIZE, 32'(cmd_size));
      apb.write_ok(DNB_REG_CPL_BASE_LO, cpl_base[31:0]);
      apb.write_ok(DNB_REG_CPL_BASE_HI, {24'h0, cpl_base[39:32]});
      apb.write_ok(DNB_REG_CPL_SIZE, 32'(cpl_size));
      cmd_prod = 0;
      cmd_cons_seen = 0;
      cpl_cons = 0;
      phase = 1'b1;
      slot_cmd.delete();

      // Stale completions must not carry the phase that the next pass expects
      for (int i = 0; i < cpl_size; i++) begin
        mem.write_word(cpl_base + 40'(16 * i), 64'h0);
        mem.write_word(cpl_base + 40'(16 * i + 8), 64'h0);
      end
      apb.read_ok(DNB_REG_CPL_PROD, data);
      if (data != 32'h1 << DNB_CPL_PROD_PHASE)
        error($sformatf("CPL_PROD 0x%08h after configuration", data));
      apb.read_ok(DNB_REG_CMD_CONS, data);
      if (data != 0) error($sformatf("CMD_CONS %0d after configuration", data));
      usable = apb.unexpected == refused;
      if (release_pause) resume();
    endtask

    // -------------------------------------------------------------------------
    // Commands
    // -------------------------------------------------------------------------
    function int outstanding();
      return record.size() - completed;
    endfunction

    // Record into the ring at CMD_PROD without advancing it
    task write_record(dnb_record_t rec, output int cmd);
      bit [39:0] addr;
      int waited;
      waited = 0;
      while ((cmd_prod + 1) % cmd_size == cmd_cons_seen) begin
        bit [31:0] data;
        apb.read_ok(DNB_REG_CMD_CONS, data);
        cmd_cons_seen = int'(data[9:0]);
        if (++waited > 100000) begin
          error("command ring stayed full");
          cmd = -1;
          return;
        end
      end
      rec[DNB_CMDF_TAG+:16] = next_tag;
      cmd = record.size();
      record.push_back(rec);
      tag.push_back(next_tag);
      index.push_back(cmd_prod);
      result.push_back('{default: 0});
      model_status.push_back(-1);
      overlap.push_back(0);
      own_overlap.push_back(-1);
      phase_at_post.push_back(-1);
      slot_cmd[cmd_prod] = cmd;
      if (rec[DNB_CMDF_OPCODE+:4] == DNB_CMD_REENCODE) reencodes_posted++;
      sb.add_command();
      next_tag++;
      addr = cmd_base + 40'(DNB_CMD_BYTES * cmd_prod);
      for (int w = 0; w < DNB_CMD_BEATS; w++) mem.write_word(addr + 40'(8 * w), rec[64*w+:64]);
      cmd_prod = (cmd_prod + 1) % cmd_size;
    endtask

    task advance_prod();
      apb.write_ok(DNB_REG_CMD_PROD, 32'(cmd_prod));
    endtask

    task post(dnb_record_t rec, output int cmd);
      bit [31:0] data;
      bit known;
      known = 1'b0;
      if (rec[DNB_CMDF_OPCODE+:4] == DNB_CMD_REENCODE && !later_reencode(completed - 1)) begin
        apb.read_ok(DNB_REG_STATUS, data);
        known = 1'b1;
      end
      write_record(rec, cmd);
      if (known && cmd >= 0) phase_at_post[cmd] = int'(data[DNB_STATUS_PHASE]);
      advance_prod();
    endtask

    // A REENCODE: its buffer into memory, then its record into the ring
    task post_reencode(dnb_reencode_plan plan, output int cmd);
      plan.write(mem);
      buffer_first.push_back(plan.buf_addr);
      buffer_last.push_back(plan.buf_addr + 40'(plan.bytes() - 1));
      post(plan.record(), cmd);
    endtask

    function bit in_buffer(bit [39:0] addr);
      foreach (buffer_first[i]) if (addr >= buffer_first[i] && addr <= buffer_last[i]) return 1'b1;
      return 1'b0;
    endfunction

    // The buffer image that the model checks a REENCODE against, read back
    // from memory. A word that the memory rewrote after a read goes to the
    // model as the first read saw it and as the second read sees it.
    function void model_buffer(dnb_record_t rec);
      bit [39:0] base;
      int list_len;
      base = rec[DNB_CMDF_RE_BUF+:DNB_RE_BUF_W];
      list_len = int'(rec[DNB_CMDF_RE_LIST_LEN+:DNB_RE_LIST_LEN_W]);
      if (list_len > DNB_ENTRIES) list_len = DNB_ENTRIES;
      for (int i = 0; i < 128 + 4 * list_len; i++) begin
        bit [39:0] addr;
        addr = base + 40'(8 * i);
        if (mem.first_word.exists(addr)) begin
          dnb_model_re_buffer(i, mem.first_word[addr]);
          dnb_model_re_buffer_second(i, mem.read_word(addr));
        end else begin
          dnb_model_re_buffer(i, mem.read_word(addr));
        end
      end
    endfunction

    function bit later_reencode(int cmd);
      for (int n = cmd + 1; n < record.size(); n++)
        if (record[n][DNB_CMDF_OPCODE+:4] == DNB_CMD_REENCODE) return 1'b1;
      return 1'b0;
    endfunction

    // -------------------------------------------------------------------------
    // Bus events
    // -------------------------------------------------------------------------
    function void note_move(longint cycle);
      move_cycles.push_back(cycle);
    endfunction

    // Fetch starts and completion address handshakes from the memory model
    function void observe();
      while (mem.ar_log.size() > 0) begin
        dnb_burst_t b;
        int slot;
        b = mem.ar_log.pop_front();
        if (in_buffer(b.addr)) begin
          buffer_reads++;
          buffer_read_cycles.push_back(b.addr_cycle);
          if (b.addr[6:0] != 0) error($sformatf("buffer read at 0x%010h not 128-byte aligned", b.addr));
          continue;
        end
        fetches++;
        if (cmd_size == 0 || b.addr < cmd_base || b.addr >= cmd_base + 40'(DNB_CMD_BYTES * cmd_size)) begin
          error($sformatf("fetch at 0x%010h outside the command ring", b.addr));
          continue;
        end
        slot = int'((b.addr - cmd_base) / DNB_CMD_BYTES);
        if (!slot_cmd.exists(slot)) begin
          error($sformatf("fetch of command slot %0d, where nothing was posted", slot));
          continue;
        end
        if (slot_cmd[slot] >= completed && sb.fetch_at[slot_cmd[slot]] < 0)
          sb.fetch_at[slot_cmd[slot]] = b.addr_cycle;
      end
      while (mem.done_log.size() > 0) begin
        dnb_burst_t b;
        b = mem.done_log.pop_front();
        if (!b.write) begin
          if (b.resp[1] && in_buffer(b.addr)) buffer_read_errors++;
          else if (b.resp[1]) fetch_errors++;
          continue;
        end
        cpl_writes++;
        if (b.resp[1]) write_errors++;
        if (cpl_size == 0 || b.addr < cpl_base || b.addr >= cpl_base + 40'(DNB_CPL_BYTES * cpl_size)) begin
          error($sformatf("completion write at 0x%010h outside the completion ring", b.addr));
          continue;
        end
        if (b.data.size() != DNB_CPL_BEATS) begin
          error($sformatf("completion write of %0d beats", b.data.size()));
          continue;
        end
        for (int n = completed; n < record.size(); n++) begin
          if (b.data[0][DNB_CPLF_TAG+:16] == tag[n]) begin
            if (sb.cpl_aw_at[n] < 0) sb.cpl_aw_at[n] = b.addr_cycle;
            break;
          end
        end
      end
    endfunction

    // Runs beside the test, so that windows are known before results
    task monitor();
      forever begin
        @(posedge bus.clk);
        #0;
        observe();
        if (sb.deferred) sb.settle();
      end
    endtask

    // -------------------------------------------------------------------------
    // Completions
    // -------------------------------------------------------------------------
    function bit [127:0] cpl_word(int slot);
      bit [39:0] addr;
      addr = cpl_base + 40'(DNB_CPL_BYTES * slot);
      return {mem.read_word(addr + 40'd8), mem.read_word(addr)};
    endfunction

    function bit completion_ready();
      bit [127:0] w;
      if (cpl_size == 0 || completed >= record.size()) return 1'b0;
      w = cpl_word(cpl_cons);
      return w[DNB_CPLF_PHASE] == phase;
    endfunction

    // Moves probed at the array between the completions of cmd - 1 and cmd
    function int probed_moves(int cmd);
      longint from;
      longint upto;
      int n;
      from = cmd == 0 ? -1 : sb.cpl_aw_at[cmd-1];
      upto = sb.cpl_aw_at[cmd];
      n = 0;
      foreach (move_cycles[i]) if (move_cycles[i] > from && move_cycles[i] <= upto) n++;
      return n;
    endfunction

    // Check the completion at CPL_CONS, apply its command to the model and
    // consume it
    task take_completion();
      bit [127:0] w;
      dnb_cpl_t c;
      dnb_record_t rec;
      int cmd;
      int status;
      int reason;
      int entries;
      int opcode;
      string who;

      observe();
      cmd = completed;
      rec = record[cmd];
      w = cpl_word(cpl_cons);
      c = cpl_fields(w);
      opcode = int'(rec[DNB_CMDF_OPCODE+:4]);
      who = $sformatf("command %0d (tag 0x%04h, index %0d, opcode %0d, rule %0d)", cmd, tag[cmd],
                      index[cmd], opcode, rec[DNB_CMDF_RULE_ID+:10]);

      // Model outcome, overlaps counted on the table before the command
      if (opcode == DNB_CMD_REENCODE) begin
        take_reencode(cmd, rec, c, status, reason, entries);
      end else begin
        overlap[cmd] = dnb_model_cmd_overlaps(rec);
        if (pm.enabled && (opcode == DNB_CMD_INSERT || opcode == DNB_CMD_MODIFY) &&
            dnb_model_cmd_check(rec, reason, entries) == DNB_CS_OK) begin
          // The model's count of a MODIFY also takes in the rule's own old
          // entries, which the testbench leaves out, as the searches do
          own_overlap[cmd] = pm.overlap_count(rec);
          own_counts++;
          if (opcode == DNB_CMD_INSERT ? own_overlap[cmd] != overlap[cmd] : own_overlap[cmd] > overlap[cmd])
            error($sformatf("%s: the testbench counts %0d overlapped entries of other rules, the model %0d",
                            who, own_overlap[cmd], overlap[cmd]));
        end
        pm.rule_command(rec);
        void'(dnb_model_cmd_apply(rec, pm.enabled ? pm.no_slot : c.status == DNB_CS_NO_SLOT,
                                  status, reason, entries));
        if (status == DNB_CS_OK && (opcode == DNB_CMD_INSERT || opcode == DNB_CMD_MODIFY))
          held[int'(rec[DNB_CMDF_RULE_ID+:10])] = rec;
        else if (status == DNB_CS_OK && opcode == DNB_CMD_DELETE)
          held.delete(int'(rec[DNB_CMDF_RULE_ID+:10]));
      end
      model_status[cmd] = status;
      result[cmd] = c;
      sb.applied = cmd + 1;

      if ((w & CPL_ZERO_BITS) != '0) error($sformatf("%s: reserved completion bits 0x%032h", who, w & CPL_ZERO_BITS));
      if (c.tag != tag[cmd]) error($sformatf("%s: completion tag 0x%04h", who, c.tag));
      if (c.index != 10'(index[cmd])) error($sformatf("%s: completion index %0d", who, c.index));
      if (c.rule_id != rec[DNB_CMDF_RULE_ID+:10]) error($sformatf("%s: completion rule %0d", who, c.rule_id));
      if (c.phase != phase) error($sformatf("%s: phase tag %0b", who, c.phase));
      if (opcode == DNB_CMD_REENCODE && c.status == status &&
          (status == DNB_CS_BUS_ERROR || status == DNB_CS_UNCORRECTABLE) &&
          32'(c.reason) == reason) begin
        if (c.entries != 0 && dnb_model_phase() == reencode_phase_before)
          error($sformatf("%s: status %0d before the flip with ENTRIES %0d", who, c.status, c.entries));
        if (32'(c.moves) > overlap[cmd])
          error($sformatf("%s: status %0d with %0d moves, %0d entries overlap", who, c.status,
                          c.moves, overlap[cmd]));
      end else if (opcode == DNB_CMD_REENCODE && c.status == status && 32'(c.reason) == reason &&
                   status == DNB_CS_MALFORMED && reason == DNB_CR_LIST_CHANGED) begin
        // Refused after entries were placed, so the moves made are reported
        if (c.entries != 0) error($sformatf("%s: LIST_CHANGED with ENTRIES %0d", who, c.entries));
        if (32'(c.moves) > overlap[cmd])
          error($sformatf("%s: LIST_CHANGED with %0d moves, %0d entries overlap", who, c.moves,
                          overlap[cmd]));
      end else if (c.status == DNB_CS_NO_SLOT && status == DNB_CS_NO_SLOT) begin
        no_slot++;
        if (c.entries != 0) error($sformatf("%s: NO_SLOT with ENTRIES %0d", who, c.entries));
        if (32'(c.moves) > overlap[cmd])
          error($sformatf("%s: NO_SLOT with %0d moves, %0d entries overlap", who, c.moves, overlap[cmd]));
      end else begin
        if (32'(c.status) != status || 32'(c.reason) != reason)
          error($sformatf("%s: status %0d reason %0d, model %0d reason %0d", who, c.status,
                          c.reason, status, reason));
        if (status == DNB_CS_OK && opcode != DNB_CMD_DELETE) begin
          if (32'(c.entries) != entries)
            error($sformatf("%s: ENTRIES %0d, model %0d", who, c.entries, entries));
          if (32'(c.moves) > overlap[cmd])
            error($sformatf("%s: %0d moves, only %0d entries overlap", who, c.moves, overlap[cmd]));
        end else if (c.entries != 0 || c.moves != 0) begin
          error($sformatf("%s: ENTRIES %0d MOVES %0d, both must be zero", who, c.entries, c.moves));
        end
      end
      if (opcode == DNB_CMD_REENCODE) begin
        reencode_limit(cmd, c, who);
      end else if (own_overlap[cmd] >= 0 && int'(c.moves) > own_overlap[cmd]) begin
        error($sformatf("%s: status %0d with %0d moves, the testbench counts %0d overlapped entries",
                        who, c.status, c.moves, own_overlap[cmd]));
      end
      status_count[c.status[2:0]]++;
      if (c.status == DNB_CS_OK) ok_by_opcode[opcode[2:0]]++;
      moves_total += c.moves;
      if (check_moves && sb.cpl_aw_at[cmd] >= 0) begin
        int probed;
        probed = probed_moves(cmd);
        moves_probed += probed;
        if (probed != int'(c.moves))
          error($sformatf("%s: %0d MOVE operations at the array, completion says %0d", who,
                          probed, c.moves));
        if (probed > overlap[cmd])
          error($sformatf("%s: %0d MOVE operations, only %0d entries overlap", who, probed,
                          overlap[cmd]));
      end
      if (sb.cpl_aw_at[cmd] < 0) error($sformatf("%s: completion found before its write was seen", who));

      // Placement model
      if (pm.enabled) begin
        if (pm.placed && (c.status == DNB_CS_OK || c.status == DNB_CS_NO_SLOT) &&
            32'(c.moves) != pm.moves)
          error($sformatf("%s: status %0d with MOVES %0d, the placement model moves %0d", who,
                          c.status, c.moves, pm.moves));
        if (pm.placed && c.status != status)
          $display("ring host: %s: status %0d, the placement model gives %0d", who, c.status,
                   status);
        pm.compare_layout(who, c.status);
        for (int profile = 0; profile < 3; profile++)
          if (dnb_pm_free(profile + 1) != dnb_model_free_rows(profile))
            pm.error($sformatf("%s: profile %0d has %0d free positions in the placement model, %0d in the reference model",
                               who, profile, dnb_pm_free(profile + 1), dnb_model_free_rows(profile)));
      end

      completed++;
      cpl_cons = (cpl_cons + 1) % cpl_size;
      if (cpl_cons == 0) phase = ~phase;
      if (auto_consume) apb.write_ok(DNB_REG_CPL_CONS, 32'(cpl_cons));
    endtask

    // A REENCODE completion. STATUS.PHASE tells whether the phase flipped,
    // unless a later REENCODE may have flipped it again, in which case an OK
    // completion is taken to have flipped it.
    bit reencode_phase_before;

    task take_reencode(int cmd, dnb_record_t rec, dnb_cpl_t c, output int status,
                       output int reason, output int entries);
      bit [31:0] data;
      bit phase_known;
      bit flipped;
      bit model_flipped;
      int outcome;
      model_buffer(rec);
      reencode_phase_before = 1'(dnb_model_phase());
      phase_known = !later_reencode(cmd) && phase_at_post[cmd] >= 0;
      if (phase_known) begin
        apb.read_ok(DNB_REG_STATUS, data);
        flipped = data[DNB_STATUS_PHASE] != 1'(phase_at_post[cmd]);
      end else begin
        flipped = c.status == DNB_CS_OK;
      end
      outcome = int'(c.status) | (flipped ? 32'h10 : 32'h0);
      overlap[cmd] = dnb_model_reencode_overlaps(rec);
      begin
        string why;
        own_overlap[cmd] = reencode_overlaps(rec, int'(reencode_phase_before), why);
        if (own_overlap[cmd] < 0)
          $display("ring host: command %0d (REENCODE, tag 0x%04h): move limit not checked, %s", cmd,
                   tag[cmd], why);
      end
      pm.reencode(rec, mem, int'(reencode_phase_before));
      if (pm.placed && !pm.rolled_back)
        outcome = pm.no_slot ? int'(DNB_CS_NO_SLOT) : int'(DNB_CS_OK) | 32'h10;
      void'(dnb_model_reencode_apply(rec, outcome, status, reason, entries));
      model_flipped = 1'(dnb_model_phase()) != reencode_phase_before;
      if (model_flipped) hold_reencoded(rec);
      reencodes++;
      if (flipped) reencode_flips++;
      if (phase_known && flipped != model_flipped)
        error($sformatf("command %0d (REENCODE, tag 0x%04h): STATUS.PHASE %0s, the model %0s it",
                        cmd, tag[cmd], flipped ? "toggled" : "did not toggle",
                        model_flipped ? "toggles" : "keeps"));
      if (phase_known && phase_tracked && data[DNB_STATUS_PHASE] != 1'(dnb_model_phase()))
        error($sformatf("command %0d (REENCODE, tag 0x%04h): STATUS.PHASE %0b after the completion, model phase %0d",
                        cmd, tag[cmd], data[DNB_STATUS_PHASE], dnb_model_phase()));
    endtask

    // -------------------------------------------------------------------------
    // Re-encode move limit
    // -------------------------------------------------------------------------
    // Entries of the held record of a rule, unpinned, kept until the record
    // changes
    dnb_record_t entry_record[int];
    bit [319:0]  entry_values[int][$];
    bit [319:0]  entry_masks[int][$];

    function void held_entries(int id, ref bit [319:0] values[$], ref bit [319:0] masks[$]);
      if (!entry_record.exists(id) || entry_record[id] != held[id]) begin
        bit [319:0] v[$];
        bit [319:0] m[$];
        dnb_place_mirror::record_entries(held[id], held[id][DNB_CMDF_SRC_FIELD+:64],
                                         held[id][DNB_CMDF_DST_FIELD+:64], -1, v, m);
        entry_record[id] = held[id];
        entry_values[id] = v;
        entry_masks[id] = m;
      end
      values = entry_values[id];
      masks = entry_masks[id];
    endfunction

    // A port field whose entries the specification gives: the list as read
    // the second time is placed without checks 7 and 8
    static function bit field_defined(bit [63:0] field, int profile);
      bit [1:0] mode;
      mode = field[DNB_PF_MODE+:2];
      if (mode == DNB_PM_ANY) return 1'b1;
      if (mode == DNB_PM_BAD || field[DNB_PF_LO+:16] > field[DNB_PF_HI+:16]) return 1'b0;
      if (mode == DNB_PM_CODED &&
          (field[DNB_PF_CODE+:7] == 7'd0 || field[DNB_PF_CODE+:7] > 7'd64 ||
           (profile == DNB_PROF_IPV6 && field[DNB_PF_LAYER])))
        return 1'b0;
      return 1'b1;
    endfunction

    // Marks every entry of a queue that some fresh entry overlaps, entry k
    // under the name first + k
    static function void mark_overlaps(bit [319:0] fresh_values[$], bit [319:0] fresh_masks[$],
                                       bit [319:0] values[$], bit [319:0] masks[$], int first,
                                       ref bit marked[int]);
      foreach (values[k])
        foreach (fresh_values[j])
          if (((values[k] ^ fresh_values[j]) & ~masks[k] & ~fresh_masks[j]) == '0) begin
            marked[first+k] = 1'b1;
            break;
          end
    endfunction

    // Entries that the new entries of a REENCODE overlap, each counted once
    // over the command, from the held records and the buffer in memory, on
    // the table before the command. The PLACEs are those of step 4: the list
    // as read the second time, in list order, up to an entry whose rule the
    // checks did not list or an earlier entry named. The new entries of the
    // rule of PLACE i, pinned to the new phase, are searched once the rules
    // before it are committed and its own old entries are pinned to the
    // active phase. They meet the entries of unlisted rules, the new and the
    // pinned old entries of earlier rules and the unpinned old entries of
    // later ones, in the rule's profile. An entry is named by its rule, its
    // version (old or new) and its expansion index, so a moved entry is the
    // same one. Returns -1, with the reason, where no count can be made.
    function int reencode_overlaps(dnb_record_t rec, int phase, output string why);
      bit [39:0] base;
      int list_len;
      bit in_use[int];
      bit listed[int];
      int place_at[int];
      int order[$];
      bit [63:0] new_src[$];
      bit [63:0] new_dst[$];
      bit [319:0] fresh_values[int][$];
      bit [319:0] fresh_masks[int][$];
      bit marked[int];

      why = "";
      base = rec[DNB_CMDF_RE_BUF+:DNB_RE_BUF_W];
      list_len = int'(rec[DNB_CMDF_RE_LIST_LEN+:DNB_RE_LIST_LEN_W]);

      // Refused by check 1 before any PLACE
      if (list_len > RULE_IDS) return 0;
      if (dnb_model_rule_count() > 0) begin
        why = "the model holds rules written by direct access, which the held records lack";
        return -1;
      end

      // Rules in use, each with its held record
      for (int id = 0; id < RULE_IDS; id++) begin
        int profile;
        int version;
        int entries;
        if (dnb_model_rule_state(id, profile, version, entries) == 0) continue;
        if (!held.exists(id) || int'(held[id][DNB_CMDF_PROFILE+:2]) != profile) begin
          error($sformatf("rule %0d of profile %0d is in use in the model, and no record of it in that profile is held",
                          id, profile));
          why = $sformatf("no record of rule %0d is held", id);
          return -1;
        end
        in_use[id] = 1'b1;
      end

      // Rules listed by the checks, as the first read gave them. An unknown
      // or repeated rule or a refused field ends the command before step 4.
      for (int i = 0; i < list_len; i++) begin
        bit [63:0] word[3];
        int id;
        for (int w = 0; w < 3; w++) begin
          bit [39:0] addr;
          addr = base + 40'(1024 + 32 * i + 8 * w);
          word[w] = mem.first_word.exists(addr) ? mem.first_word[addr] : mem.read_word(addr);
        end
        id = int'(word[0][9:0]);
        if (!in_use.exists(id) || listed.exists(id)) return 0;
        if (!field_defined(word[1], int'(held[id][DNB_CMDF_PROFILE+:2])) ||
            !field_defined(word[2], int'(held[id][DNB_CMDF_PROFILE+:2])))
          return 0;
        listed[id] = 1'b1;
      end

      // PLACEs of step 4, from the second read
      for (int i = 0; i < list_len; i++) begin
        int id;
        bit [63:0] word;
        bit [63:0] src;
        bit [63:0] dst;
        word = mem.read_word(base + 40'(1024 + 32 * i));
        id = int'(word[9:0]);
        if (!listed.exists(id) || place_at.exists(id)) break;
        src = mem.read_word(base + 40'(1024 + 32 * i + 8));
        dst = mem.read_word(base + 40'(1024 + 32 * i + 16));
        if (!field_defined(src, int'(held[id][DNB_CMDF_PROFILE+:2])) ||
            !field_defined(dst, int'(held[id][DNB_CMDF_PROFILE+:2]))) begin
          why = $sformatf("list entry %0d of rule %0d was changed after the checks into a field that they refuse",
                          i, id);
          return -1;
        end
        place_at[id] = order.size();
        order.push_back(id);
        new_src.push_back(src);
        new_dst.push_back(dst);
      end
      foreach (order[i]) begin
        bit [319:0] v[$];
        bit [319:0] m[$];
        dnb_place_mirror::record_entries(held[order[i]], new_src[i], new_dst[i], 1 - phase, v, m);
        fresh_values[i] = v;
        fresh_masks[i] = m;
      end

      // Searches of each PLACE
      foreach (order[i]) begin
        int profile;
        profile = int'(held[order[i]][DNB_CMDF_PROFILE+:2]);
        foreach (in_use[other]) begin
          bit [319:0] values[$];
          bit [319:0] masks[$];
          int old_name;
          int new_name;
          if (other == order[i] || int'(held[other][DNB_CMDF_PROFILE+:2]) != profile) continue;
          old_name = other << 12;
          new_name = (other << 12) | (1 << 11);
          held_entries(other, values, masks);
          if (place_at.exists(other) && place_at[other] < i) begin
            foreach (values[k]) begin
              values[k][0] = 1'(phase);
              masks[k][0] = 1'b0;
            end
            mark_overlaps(fresh_values[i], fresh_masks[i], values, masks, old_name, marked);
            mark_overlaps(fresh_values[i], fresh_masks[i], fresh_values[place_at[other]],
                          fresh_masks[place_at[other]], new_name, marked);
          end else begin
            mark_overlaps(fresh_values[i], fresh_masks[i], values, masks, old_name, marked);
          end
        end
      end
      return marked.size();
    endfunction

    // The new port fields of every listed rule once the phase has flipped
    function void hold_reencoded(dnb_record_t rec);
      bit [39:0] base;
      int list_len;
      base = rec[DNB_CMDF_RE_BUF+:DNB_RE_BUF_W];
      list_len = int'(rec[DNB_CMDF_RE_LIST_LEN+:DNB_RE_LIST_LEN_W]);
      for (int i = 0; i < list_len && i < RULE_IDS; i++) begin
        bit [63:0] word;
        int id;
        word = mem.read_word(base + 40'(1024 + 32 * i));
        id = int'(word[9:0]);
        if (!held.exists(id)) continue;
        held[id][DNB_CMDF_SRC_FIELD+:64] = mem.read_word(base + 40'(1024 + 32 * i + 8));
        held[id][DNB_CMDF_DST_FIELD+:64] = mem.read_word(base + 40'(1024 + 32 * i + 16));
      end
    endfunction

    // MOVES of a REENCODE against the count above
    function void reencode_limit(int cmd, dnb_cpl_t c, string who);
      if (own_overlap[cmd] < 0) begin
        reencode_limits_skipped++;
        return;
      end
      reencode_limits++;
      reencode_limit_moves += c.moves;
      reencode_limit_entries += own_overlap[cmd];
      if (c.moves > 0 && int'(c.moves) == own_overlap[cmd]) reencode_limit_tight++;
      if (int'(c.moves) > own_overlap[cmd])
        error($sformatf("%s: REENCODE status %0d with %0d moves, its new entries overlap %0d entries as the testbench counts them",
                        who, c.status, c.moves, own_overlap[cmd]));
    endfunction

    function void report_reencode_limit(string name);
      $display("%s: REENCODE move limit: %0d of %0d posted REENCODE completions checked against the entries that their new entries overlap, %0d moves against %0d entries in all, %0d with moves equal to the count, %0d not checked",
               name, reencode_limits, reencodes_posted, reencode_limit_moves,
               reencode_limit_entries, reencode_limit_tight, reencode_limits_skipped);
    endfunction

    // Take completions until the given number of commands have completed.
    // A command that makes no progress for max_cycles ends the run, since
    // every later check would wait for it as well.
    task collect(int upto, longint max_cycles = 60000);
      longint start;
      start = bus.cycle;
      while (completed < upto) begin
        if (completion_ready()) begin
          take_completion();
          start = bus.cycle;
        end else begin
          @(posedge bus.clk);
          if (bus.cycle - start > max_cycles) begin
            error($sformatf("%0d of %0d commands completed after %0d cycles", completed, upto,
                            max_cycles));
            $fatal(1, "ring host: no completion for %0d cycles", max_cycles);
          end
        end
      end
    endtask

    task collect_all(longint max_cycles = 60000);
      collect(record.size(), max_cycles);
    endtask

    // CPL_PROD against the completions taken
    task check_cpl_prod();
      bit [31:0] data;
      apb.read_ok(DNB_REG_CPL_PROD, data);
      if (data[9:0] != 10'(cpl_cons) || data[DNB_CPL_PROD_PHASE] != phase)
        error($sformatf("CPL_PROD 0x%08h, expected index %0d phase %0b", data, cpl_cons, phase));
    endtask

    function void report(string name);
      $display("%s: %0d commands, OK %0d MALFORMED %0d TABLE_FULL %0d NO_SLOT %0d NOT_FOUND %0d EXISTS %0d UNCORRECTABLE %0d BUS_ERROR %0d, %0d moves, %0d fetches, %0d completion writes, %0d fetch errors, %0d write errors",
               name, completed, status_count[0], status_count[1], status_count[2],
               status_count[3], status_count[4], status_count[5], status_count[6],
               status_count[7], moves_total, fetches, cpl_writes, fetch_errors, write_errors);
      if (reencodes > 0)
        $display("%s: %0d REENCODE completions, %0d phase flips, %0d buffer reads, %0d buffer read errors",
                 name, reencodes, reencode_flips, buffer_reads, buffer_read_errors);
      pm.report(name);
    endfunction
  endclass

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  // Rules and keys draw addresses and ports from small pools, so that rules
  // overlap and random keys land near them.
  class dnb_stimulus;
    bit [127:0] addr_pool[8];
    bit [15:0]  port_pool[8];
    bit [7:0]   proto_pool[4];

    function new();
      foreach (addr_pool[i]) addr_pool[i] = {$urandom, $urandom, $urandom, $urandom};
      port_pool  = '{16'd22, 16'd53, 16'd80, 16'd443, 16'd1024, 16'd8080, 16'($urandom),
                     16'($urandom)};
      proto_pool = '{8'd6, 8'd17, 8'd1, 8'($urandom)};
    endfunction

    function int pick(int n);
      return $urandom % n;
    endfunction

    function bit chance(int percent);
      return ($urandom % 100) < percent;
    endfunction

    // Port range, from very narrow to nearly full
    function void random_range(output bit [15:0] lo, output bit [15:0] hi);
      int span;
      int base;
      case (pick(6))
        0: span = 1 + pick(8);
        1: span = 1 + pick(64);
        2: span = 1 + pick(1024);
        3: span = 1 + pick(16384);
        4: span = 1 + pick(65535);
        default: span = 2 + pick(300);
      endcase
      base = pick(65536 - span + 1);
      lo = 16'(base);
      hi = 16'(base + span - 1);
      if (chance(10)) begin
        lo = 16'd1024;
        hi = 16'hffff;
      end
    endfunction

    function void random_port_field(int any_percent, output bit [15:0] lo, output bit [15:0] hi);
      int p;
      p = pick(100);
      if (p < any_percent) begin
        lo = 16'h0000;
        hi = 16'hffff;
      end else if (p < any_percent + (100 - any_percent) / 3) begin
        lo = port_pool[pick(8)];
        hi = lo;
      end else begin
        random_range(lo, hi);
      end
    endfunction

    function int random_prefix_length(int profile);
      if (profile == DNB_PROF_IPV6) begin
        case (pick(6))
          0: return 32;
          1: return 48;
          2: return 64;
          3: return 96;
          4: return 128;
          default: return 1 + pick(128);
        endcase
      end
      case (pick(6))
        0: return 8;
        1: return 16;
        2: return 24;
        3: return 32;
        default: return 1 + pick(32);
      endcase
    endfunction

    function bit [127:0] pool_address(int profile);
      bit [127:0] a;
      a = addr_pool[pick(8)];
      if (profile != DNB_PROF_IPV6) a[127:32] = '0;
      return a;
    endfunction

    // Random rule over every field of the profile's key
    function dnb_rule_t random_rule(int profile, int prio, int rule_id);
      dnb_rule_t r;
      r = rule_any(profile, prio, rule_id, 1'($urandom), $urandom);
      if (chance(60)) begin
        r.src_addr = pool_address(profile);
        r.src_len  = random_prefix_length(profile);
      end
      if (chance(60)) begin
        r.dst_addr = pool_address(profile);
        r.dst_len  = random_prefix_length(profile);
      end
      random_port_field(45, r.src_lo, r.src_hi);
      random_port_field(40, r.dst_lo, r.dst_hi);
      if (chance(50)) begin
        r.proto_value = proto_pool[pick(4)];
        r.proto_mask  = chance(85) ? 8'h00 : 8'($urandom);
      end
      if (chance(20)) begin
        r.flags_value = 6'($urandom);
        r.flags_mask  = 6'($urandom) | 6'($urandom);
      end
      if (chance(10)) begin
        r.frag_value = 2'($urandom);
        r.frag_mask  = 2'($urandom);
      end
      if (chance(15)) begin
        r.port_value = 4'($urandom);
        r.port_mask  = chance(70) ? 4'h0 : 4'($urandom);
      end
      if (chance(15)) begin
        r.vlan_value = 12'($urandom);
        r.vlan_mask  = chance(60) ? 12'h000 : 12'h00f;
      end
      if (chance(10)) begin
        r.pri_value = 3'($urandom);
        r.pri_mask  = 3'h0;
      end
      if (profile == DNB_PROF_EGRESS && chance(30)) begin
        r.ipver_value = 1'($urandom);
        r.ipver_mask  = 1'b0;
        // The egress key carries no address of an IPv6 packet
        if (r.ipver_value) begin
          r.src_len = 0;
          r.dst_len = 0;
        end
      end
      return r;
    endfunction

    // Packet of a profile with every field random
    function dnb_packet_t random_packet(int profile);
      dnb_packet_t p;
      p.ip_version   = profile == DNB_PROF_IPV6 ? 1'b1 :
                       profile == DNB_PROF_EGRESS ? 1'($urandom) : 1'b0;
      p.direction    = profile == DNB_PROF_EGRESS;
      p.src_addr     = {$urandom, $urandom, $urandom, $urandom};
      p.dst_addr     = {$urandom, $urandom, $urandom, $urandom};
      if (chance(50)) p.src_addr[31:0] = pool_address(DNB_PROF_IPV4) ^ 32'($urandom % 256);
      if (chance(50)) p.dst_addr[31:0] = pool_address(DNB_PROF_IPV4) ^ 32'($urandom % 256);
      if (profile == DNB_PROF_IPV6 && chance(50)) p.src_addr = pool_address(profile);
      p.src_port     = chance(40) ? port_pool[pick(8)] : 16'($urandom);
      p.dst_port     = chance(40) ? port_pool[pick(8)] : 16'($urandom);
      p.protocol     = chance(60) ? proto_pool[pick(4)] : 8'($urandom);
      p.tcp_flags    = 6'($urandom);
      p.frag_flags   = 2'($urandom);
      p.ingress_port = 4'($urandom);
      p.egress_port  = 4'($urandom);
      p.vlan_id      = 12'($urandom);
      p.vlan_pri     = 3'($urandom);
      p.frame_len    = 16'($urandom);
      p.tag          = '0;
      return p;
    endfunction

    // Port inside [lo, hi], often at a bound
    function bit [15:0] port_in(bit [15:0] lo, bit [15:0] hi);
      int span;
      case (pick(4))
        0: return lo;
        1: return hi;
        default: begin
          span = int'(hi) - int'(lo) + 1;
          return 16'(int'(lo) + pick(span));
        end
      endcase
    endfunction

    // Value with the cared bits of the rule and random don't-care bits
    function bit [127:0] inside_prefix(bit [127:0] value, int length, int width);
      bit [127:0] m;
      bit [127:0] noise;
      m = prefix_mask(length, width);
      case (pick(4))
        0: noise = '0;
        1: noise = '1;
        default: noise = {$urandom, $urandom, $urandom, $urandom};
      endcase
      return (value & ~m) | (noise & m);
    endfunction

    // A key that the rule contains, or with near_miss set, one that misses
    // the rule in a single field by one bit or one port value
    function dnb_packet_t packet_from_rule(dnb_rule_t r, bit near_miss);
      dnb_packet_t p;
      int width;
      int choices[$];
      p = random_packet(r.profile);
      width = addr_width(r.profile);
      if (r.profile == DNB_PROF_EGRESS && !r.ipver_mask) p.ip_version = r.ipver_value;
      if (r.profile != DNB_PROF_EGRESS || !p.ip_version) begin
        if (width == 128) begin
          p.src_addr = inside_prefix(r.src_addr, r.src_len, width);
          p.dst_addr = inside_prefix(r.dst_addr, r.dst_len, width);
        end else begin
          p.src_addr[31:0] = inside_prefix(r.src_addr, r.src_len, width);
          p.dst_addr[31:0] = inside_prefix(r.dst_addr, r.dst_len, width);
        end
      end
      p.src_port     = port_in(r.src_lo, r.src_hi);
      p.dst_port     = port_in(r.dst_lo, r.dst_hi);
      p.protocol     = (r.proto_value & ~r.proto_mask) | (p.protocol & r.proto_mask);
      p.tcp_flags    = (r.flags_value & ~r.flags_mask) | (p.tcp_flags & r.flags_mask);
      p.frag_flags   = (r.frag_value & ~r.frag_mask) | (p.frag_flags & r.frag_mask);
      if (r.profile == DNB_PROF_EGRESS)
        p.egress_port = (r.port_value & ~r.port_mask) | (p.egress_port & r.port_mask);
      else p.ingress_port = (r.port_value & ~r.port_mask) | (p.ingress_port & r.port_mask);
      p.vlan_id      = (r.vlan_value & ~r.vlan_mask) | (p.vlan_id & r.vlan_mask);
      p.vlan_pri     = (r.pri_value & ~r.pri_mask) | (p.vlan_pri & r.pri_mask);
      if (!near_miss) return p;

      // Fields that the rule constrains
      if (r.src_len > 0 && !(r.profile == DNB_PROF_EGRESS && p.ip_version)) choices.push_back(0);
      if (r.dst_len > 0 && !(r.profile == DNB_PROF_EGRESS && p.ip_version)) choices.push_back(1);
      if (r.src_lo != 0 || r.src_hi != 16'hffff) choices.push_back(2);
      if (r.dst_lo != 0 || r.dst_hi != 16'hffff) choices.push_back(3);
      if (r.proto_mask != 8'hff) choices.push_back(4);
      if (r.profile == DNB_PROF_IPV6) begin
        if ((~r.flags_mask & 6'h16) != 0) choices.push_back(5);
      end else if (r.flags_mask != 6'h3f) choices.push_back(5);
      if (r.frag_mask != 2'h3) choices.push_back(6);
      if (r.port_mask != 4'hf) choices.push_back(7);
      if (r.vlan_mask != 12'hfff && r.profile != DNB_PROF_IPV6) choices.push_back(8);
      if (r.pri_mask != 3'h7 && r.profile == DNB_PROF_IPV4) choices.push_back(9);
      if (choices.size() == 0) return p;

      case (choices[pick(choices.size())])
        0: p.src_addr[width-r.src_len+(chance(50) ? 0 : pick(r.src_len))] ^= 1'b1;
        1: p.dst_addr[width-r.dst_len+(chance(50) ? 0 : pick(r.dst_len))] ^= 1'b1;
        2: p.src_port = (r.src_lo != 0 && (r.src_hi == 16'hffff || chance(50))) ?
               r.src_lo - 1 : r.src_hi + 1;
        3: p.dst_port = (r.dst_lo != 0 && (r.dst_hi == 16'hffff || chance(50))) ?
               r.dst_lo - 1 : r.dst_hi + 1;
        4: p.protocol ^= flip_cared(8, r.proto_mask);
        5: p.tcp_flags ^= 6'(flip_cared(6, r.profile == DNB_PROF_IPV6 ?
                                           (r.flags_mask | 6'h29) : r.flags_mask));
        6: p.frag_flags ^= 2'(flip_cared(2, r.frag_mask));
        7: begin
          if (r.profile == DNB_PROF_EGRESS) p.egress_port ^= 4'(flip_cared(4, r.port_mask));
          else p.ingress_port ^= 4'(flip_cared(4, r.port_mask));
        end
        8: p.vlan_id ^= 12'(flip_cared(12, r.vlan_mask));
        default: p.vlan_pri ^= 3'(flip_cared(3, r.pri_mask));
      endcase
      return p;
    endfunction

    // One bit that the mask cares about, as a single-bit word
    function bit [15:0] flip_cared(int width, bit [15:0] mask);
      int bits[$];
      for (int i = 0; i < width; i++) if (!mask[i]) bits.push_back(i);
      if (bits.size() == 0) return '0;
      return 16'd1 << bits[pick(bits.size())];
    endfunction

    // Keys against a rule set: hits, near misses and random keys of the
    // profiles given as a mask
    function void mixed_keys(dnb_rule_t rules[$], int count, bit [2:0] profiles,
                             ref dnb_packet_t packets[$]);
      int profile;
      int choice;
      for (int i = 0; i < count; i++) begin
        choice = pick(100);
        if (rules.size() > 0 && choice < 45) begin
          packets.push_back(packet_from_rule(rules[pick(rules.size())], 1'b0));
        end else if (rules.size() > 0 && choice < 75) begin
          packets.push_back(packet_from_rule(rules[pick(rules.size())], 1'b1));
        end else begin
          do profile = pick(3); while (!profiles[profile]);
          packets.push_back(random_packet(profile));
        end
      end
    endfunction
  endclass

  `include "dnb_tb_counters.svh"
  `include "dnb_tb_moves.svh"

endpackage
