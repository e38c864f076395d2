// =============================================================================
// dnb_tb_if.sv : testbench interfaces of the top level
// =============================================================================

// =============================================================================
// Parser bundle
// =============================================================================
interface dnb_key_if (
    input logic clk
);
  logic          valid;
  logic          ready;
  logic          ip_version;
  logic          direction;
  logic [127:0]  src_addr;
  logic [127:0]  dst_addr;
  logic [15:0]   src_port;
  logic [15:0]   dst_port;
  logic [7:0]    protocol;
  logic [5:0]    tcp_flags;
  logic [1:0]    frag_flags;
  logic [3:0]    ingress_port;
  logic [3:0]    egress_port;
  logic [11:0]   vlan_id;
  logic [2:0]    vlan_pri;
  logic [15:0]   frame_len;
  logic [15:0]   tag;

  // Edge count, loaded with a nonblocking assignment so that every reader
  // woken by an edge sees the number of that edge
  longint        cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;
endinterface

// =============================================================================
// Results
// =============================================================================
interface dnb_res_if (
    input logic clk
);
  logic          valid;
  logic [15:0]   tag;
  logic [1:0]    profile;
  logic          hit;
  logic [9:0]    rule_id;
  logic [31:0]   action;
  logic          error;
  logic          irq;
  logic          rst_n;

  // Manager port valids, watched for idleness in tests that leave the rings off
  logic          axi_awvalid;
  logic          axi_wvalid;
  logic          axi_arvalid;
  logic          axi_bready;
  logic          axi_rready;
endinterface

// =============================================================================
// APB4 requester
// =============================================================================
interface dnb_apb_if (
    input logic clk
);
  logic          psel;
  logic          penable;
  logic          pwrite;
  logic [11:0]   paddr;
  logic [31:0]   pwdata;
  logic [3:0]    pstrb;
  logic [2:0]    pprot;
  logic [31:0]   prdata;
  logic          pready;
  logic          pslverr;
endinterface
