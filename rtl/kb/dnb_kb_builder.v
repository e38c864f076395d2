// =============================================================================
// dnb_kb_builder.v : key handshake, profile select, key assembly
// =============================================================================

module dnb_kb_builder #(
    parameter BANKS = 8
) (
    clk,
    rst_n,
    key_valid,
    key_ready,
    key_ip_version,
    key_direction,
    key_src_addr,
    key_dst_addr,
    key_src_port,
    key_dst_port,
    key_protocol,
    key_tcp_flags,
    key_frag_flags,
    key_ingress_port,
    key_egress_port,
    key_vlan_id,
    key_vlan_pri,
    key_frame_len,
    key_tag,
    ms_init_done,
    ms_slot_vec,
    hu_profile_en,
    hu_bank_bind,
    kb_src_port_s0,
    kb_dst_port_s0,
    kb_valid_s0,
    re_phase_s1,
    re_src_code0_s2_d,
    re_src_code1_s2_d,
    re_dst_code0_s2_d,
    re_dst_code1_s2_d,
    re_layer_err_s1,
    kb_ta_key_s2,
    kb_ta_bank_en_s2,
    kb_ta_pair_s2,
    kb_side_s3
);

  `include "dnb_params.vh"
  `include "dnb_key_defs.vh"

  localparam ADDR_W = 128;
  localparam ADDR4_W = 32;
  localparam PROTO_W = 8;
  localparam TCP_W = 6;
  localparam FRAG_W = 2;
  localparam PORT_ID_W = 4;
  localparam VLAN_ID_W = 12;
  localparam VLAN_PRI_W = 3;
  localparam LEN_W = 16;
  localparam PROFILES = 3;
  localparam BIND_W = 2;
  localparam SLOT_VEC_W = 10;
  localparam LAYER_ERR_W = DNB_FIELDS * DNB_LAYERS;

  // Layer error bits of the range encoder
  localparam ERR_SRC0 = 0;
  localparam ERR_DST0 = 2;

  // ===========================================================================
  // Ports
  // ===========================================================================

  input wire clk;
  input wire rst_n;

  // Parser bundle
  input wire key_valid;
  output wire key_ready;
  input wire key_ip_version;
  input wire key_direction;
  input wire [ADDR_W-1:0] key_src_addr;
  input wire [ADDR_W-1:0] key_dst_addr;
  input wire [DNB_PORT_W-1:0] key_src_port;
  input wire [DNB_PORT_W-1:0] key_dst_port;
  input wire [PROTO_W-1:0] key_protocol;
  input wire [TCP_W-1:0] key_tcp_flags;
  input wire [FRAG_W-1:0] key_frag_flags;
  input wire [PORT_ID_W-1:0] key_ingress_port;
  input wire [PORT_ID_W-1:0] key_egress_port;
  input wire [VLAN_ID_W-1:0] key_vlan_id;
  input wire [VLAN_PRI_W-1:0] key_vlan_pri;
  input wire [LEN_W-1:0] key_frame_len;
  input wire [DNB_TAG_W-1:0] key_tag;

  // Scheduler and host configuration
  input wire ms_init_done;
  // Only bit 0 of the bubble position concerns the key port.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [SLOT_VEC_W-1:0] ms_slot_vec;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [PROFILES-1:0] hu_profile_en;
  input wire [BANKS*BIND_W-1:0] hu_bank_bind;

  // Range encoder
  output reg [DNB_PORT_W-1:0] kb_src_port_s0;
  output reg [DNB_PORT_W-1:0] kb_dst_port_s0;
  output reg kb_valid_s0;
  input wire re_phase_s1;
  input wire [DNB_CODE_W-1:0] re_src_code0_s2_d;
  input wire [DNB_CODE_W-1:0] re_src_code1_s2_d;
  input wire [DNB_CODE_W-1:0] re_dst_code0_s2_d;
  input wire [DNB_CODE_W-1:0] re_dst_code1_s2_d;
  input wire [LAYER_ERR_W-1:0] re_layer_err_s1;

  // Ternary array and resolver
  output wire [BANKS*DNB_KEY_W-1:0] kb_ta_key_s2;
  output reg [BANKS-1:0] kb_ta_bank_en_s2;
  output reg kb_ta_pair_s2;
  output reg [DNB_SIDE_W-1:0] kb_side_s3;

  // ===========================================================================
  // Handshake and stage 0 bundle
  // ===========================================================================

  wire                  key_accept;

  reg                   kb_ip_version_s0;
  reg                   kb_direction_s0;
  reg  [    ADDR_W-1:0] kb_src_addr_s0;
  reg  [    ADDR_W-1:0] kb_dst_addr_s0;
  reg  [   PROTO_W-1:0] kb_protocol_s0;
  reg  [     TCP_W-1:0] kb_tcp_flags_s0;
  reg  [    FRAG_W-1:0] kb_frag_s0;
  reg  [ PORT_ID_W-1:0] kb_ingress_port_s0;
  reg  [ PORT_ID_W-1:0] kb_egress_port_s0;
  reg  [ VLAN_ID_W-1:0] kb_vlan_id_s0;
  reg  [VLAN_PRI_W-1:0] kb_vlan_pri_s0;
  reg  [ DNB_TAG_W-1:0] kb_tag_s0;
  reg  [     LEN_W-1:0] kb_frame_len_s0;

  // Sweep end seen one edge late, on the edge that sets the host's INIT_DONE bits
  reg kb_init_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kb_init_done <= 1'b0;
    end else begin
      kb_init_done <= ms_init_done;
    end
  end

  assign key_ready  = kb_init_done & ~ms_slot_vec[0];
  assign key_accept = key_valid & key_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kb_valid_s0 <= 1'b0;
    end else begin
      kb_valid_s0 <= key_accept;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kb_ip_version_s0   <= 1'b0;
      kb_direction_s0    <= 1'b0;
      kb_src_addr_s0     <= {ADDR_W{1'b0}};
      kb_dst_addr_s0     <= {ADDR_W{1'b0}};
      kb_src_port_s0     <= {DNB_PORT_W{1'b0}};
      kb_dst_port_s0     <= {DNB_PORT_W{1'b0}};
      kb_protocol_s0     <= {PROTO_W{1'b0}};
      kb_tcp_flags_s0    <= {TCP_W{1'b0}};
      kb_frag_s0         <= {FRAG_W{1'b0}};
      kb_ingress_port_s0 <= {PORT_ID_W{1'b0}};
      kb_egress_port_s0  <= {PORT_ID_W{1'b0}};
      kb_vlan_id_s0      <= {VLAN_ID_W{1'b0}};
      kb_vlan_pri_s0     <= {VLAN_PRI_W{1'b0}};
      kb_tag_s0          <= {DNB_TAG_W{1'b0}};
      kb_frame_len_s0    <= {LEN_W{1'b0}};
    end else if (key_accept) begin
      kb_ip_version_s0   <= key_ip_version;
      kb_direction_s0    <= key_direction;
      kb_src_addr_s0     <= key_src_addr;
      kb_dst_addr_s0     <= key_dst_addr;
      kb_src_port_s0     <= key_src_port;
      kb_dst_port_s0     <= key_dst_port;
      kb_protocol_s0     <= key_protocol;
      kb_tcp_flags_s0    <= key_tcp_flags;
      kb_frag_s0         <= key_frag_flags;
      kb_ingress_port_s0 <= key_ingress_port;
      kb_egress_port_s0  <= key_egress_port;
      kb_vlan_id_s0      <= key_vlan_id;
      kb_vlan_pri_s0     <= key_vlan_pri;
      kb_tag_s0          <= key_tag;
      kb_frame_len_s0    <= key_frame_len;
    end
  end

  // ===========================================================================
  // S1 : profile select and lookup enable
  // ===========================================================================

  reg  [DNB_PROF_W-1:0] profile_s1_d;
  reg                   profile_on_s1_d;
  wire [     BANKS-1:0] bank_bound_s1_d;
  wire                  lookup_s1_d;

  always @(*) begin
    if (kb_direction_s0) begin
      profile_s1_d    = DNB_PROF_EGRESS;
      profile_on_s1_d = hu_profile_en[DNB_PROF_EGRESS];
    end else if (kb_ip_version_s0) begin
      profile_s1_d    = DNB_PROF_IPV6;
      profile_on_s1_d = hu_profile_en[DNB_PROF_IPV6];
    end else begin
      profile_s1_d    = DNB_PROF_IPV4;
      profile_on_s1_d = hu_profile_en[DNB_PROF_IPV4];
    end
  end

  // Bind codes are the profile number plus one
  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : gen_bound
      assign bank_bound_s1_d[bank] = hu_bank_bind[bank*BIND_W+:BIND_W] == profile_s1_d + 2'd1;
    end
  endgenerate

  assign lookup_s1_d = profile_on_s1_d & (|bank_bound_s1_d);

  reg                  kb_valid_s1;
  reg [DNB_PROF_W-1:0] kb_profile_s1;
  reg                  kb_lookup_s1;
  reg [     BANKS-1:0] kb_bank_bound_s1;
  reg                  kb_ip_version_s1;
  reg [    ADDR_W-1:0] kb_src_addr_s1;
  reg [    ADDR_W-1:0] kb_dst_addr_s1;
  reg [DNB_PORT_W-1:0] kb_src_port_s1;
  reg [DNB_PORT_W-1:0] kb_dst_port_s1;
  reg [   PROTO_W-1:0] kb_protocol_s1;
  reg [     TCP_W-1:0] kb_tcp_flags_s1;
  reg [    FRAG_W-1:0] kb_frag_s1;
  reg [ PORT_ID_W-1:0] kb_ingress_port_s1;
  reg [ PORT_ID_W-1:0] kb_egress_port_s1;
  reg [ VLAN_ID_W-1:0] kb_vlan_id_s1;
  reg [VLAN_PRI_W-1:0] kb_vlan_pri_s1;
  reg [ DNB_TAG_W-1:0] kb_tag_s1;
  reg [     LEN_W-1:0] kb_frame_len_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kb_valid_s1        <= 1'b0;
      kb_profile_s1      <= DNB_PROF_IPV4;
      kb_lookup_s1       <= 1'b0;
      kb_bank_bound_s1   <= {BANKS{1'b0}};
      kb_ip_version_s1   <= 1'b0;
      kb_src_addr_s1     <= {ADDR_W{1'b0}};
      kb_dst_addr_s1     <= {ADDR_W{1'b0}};
      kb_src_port_s1     <= {DNB_PORT_W{1'b0}};
      kb_dst_port_s1     <= {DNB_PORT_W{1'b0}};
      kb_protocol_s1     <= {PROTO_W{1'b0}};
      kb_tcp_flags_s1    <= {TCP_W{1'b0}};
      kb_frag_s1         <= {FRAG_W{1'b0}};
      kb_ingress_port_s1 <= {PORT_ID_W{1'b0}};
      kb_egress_port_s1  <= {PORT_ID_W{1'b0}};
      kb_vlan_id_s1      <= {VLAN_ID_W{1'b0}};
      kb_vlan_pri_s1     <= {VLAN_PRI_W{1'b0}};
      kb_tag_s1          <= {DNB_TAG_W{1'b0}};
      kb_frame_len_s1    <= {LEN_W{1'b0}};
    end else begin
      kb_valid_s1        <= kb_valid_s0;
      kb_profile_s1      <= profile_s1_d;
      kb_lookup_s1       <= kb_valid_s0 & lookup_s1_d;
      kb_bank_bound_s1   <= bank_bound_s1_d;
      kb_ip_version_s1   <= kb_ip_version_s0;
      kb_src_addr_s1     <= kb_src_addr_s0;
      kb_dst_addr_s1     <= kb_dst_addr_s0;
      kb_src_port_s1     <= kb_src_port_s0;
      kb_dst_port_s1     <= kb_dst_port_s0;
      kb_protocol_s1     <= kb_protocol_s0;
      kb_tcp_flags_s1    <= kb_tcp_flags_s0;
      kb_frag_s1         <= kb_frag_s0;
      kb_ingress_port_s1 <= kb_ingress_port_s0;
      kb_egress_port_s1  <= kb_egress_port_s0;
      kb_vlan_id_s1      <= kb_vlan_id_s0;
      kb_vlan_pri_s1     <= kb_vlan_pri_s0;
      kb_tag_s1          <= kb_tag_s0;
      kb_frame_len_s1    <= kb_frame_len_s0;
    end
  end

  // ===========================================================================
  // S2 : key assembly
  // ===========================================================================

  wire                  ipv6_s1;
  reg  [ DNB_KEY_W-1:0] key4_s2_d;
  reg  [ DNB_KEY_W-1:0] key_egress_s2_d;
  reg  [DNB_KEY6_W-1:0] key6_s2_d;
  reg  [ DNB_KEY_W-1:0] key_even_s2_d;
  reg  [ DNB_KEY_W-1:0] key_odd_s2_d;
  wire [   ADDR4_W-1:0] egress_src_addr;
  wire [   ADDR4_W-1:0] egress_dst_addr;

  assign ipv6_s1 = kb_profile_s1 == DNB_PROF_IPV6;

  // IPv4 key
  always @(*) begin
    key4_s2_d                               = {DNB_KEY_W{1'b0}};
    key4_s2_d[DNB_K4_PHASE]                 = re_phase_s1;
    key4_s2_d[DNB_K4_SRC_ADDR+:ADDR4_W]     = kb_src_addr_s1[ADDR4_W-1:0];
    key4_s2_d[DNB_K4_DST_ADDR+:ADDR4_W]     = kb_dst_addr_s1[ADDR4_W-1:0];
    key4_s2_d[DNB_K4_SRC_PORT+:DNB_PORT_W]  = kb_src_port_s1;
    key4_s2_d[DNB_K4_DST_PORT+:DNB_PORT_W]  = kb_dst_port_s1;
    key4_s2_d[DNB_K4_PROTO+:PROTO_W]        = kb_protocol_s1;
    key4_s2_d[DNB_K4_SRC_CODE0+:DNB_CODE_W] = re_src_code0_s2_d;
    key4_s2_d[DNB_K4_SRC_CODE1+:DNB_CODE_W] = re_src_code1_s2_d;
    key4_s2_d[DNB_K4_DST_CODE0+:DNB_CODE_W] = re_dst_code0_s2_d;
    key4_s2_d[DNB_K4_DST_CODE1+:DNB_CODE_W] = re_dst_code1_s2_d;
    key4_s2_d[DNB_K4_TCP_FLAGS+:TCP_W]      = kb_tcp_flags_s1;
    key4_s2_d[DNB_K4_FRAG+:FRAG_W]          = kb_frag_s1;
    key4_s2_d[DNB_K4_PORT_ID+:PORT_ID_W]    = kb_ingress_port_s1;
    key4_s2_d[DNB_K4_VLAN_ID+:VLAN_ID_W]    = kb_vlan_id_s1;
    key4_s2_d[DNB_K4_VLAN_PRI+:VLAN_PRI_W]  = kb_vlan_pri_s1;
  end

  // Egress key, addresses cleared for IPv6 packets
  assign egress_src_addr = kb_ip_version_s1 ? {ADDR4_W{1'b0}} : kb_src_addr_s1[ADDR4_W-1:0];
  assign egress_dst_addr = kb_ip_version_s1 ? {ADDR4_W{1'b0}} : kb_dst_addr_s1[ADDR4_W-1:0];

  always @(*) begin
    key_egress_s2_d                               = {DNB_KEY_W{1'b0}};
    key_egress_s2_d[DNB_K4_PHASE]                 = re_phase_s1;
    key_egress_s2_d[DNB_K4_SRC_ADDR+:ADDR4_W]     = egress_src_addr;
    key_egress_s2_d[DNB_K4_DST_ADDR+:ADDR4_W]     = egress_dst_addr;
    key_egress_s2_d[DNB_K4_SRC_PORT+:DNB_PORT_W]  = kb_src_port_s1;
    key_egress_s2_d[DNB_K4_DST_PORT+:DNB_PORT_W]  = kb_dst_port_s1;
    key_egress_s2_d[DNB_K4_PROTO+:PROTO_W]        = kb_protocol_s1;
    key_egress_s2_d[DNB_K4_SRC_CODE0+:DNB_CODE_W] = re_src_code0_s2_d;
    key_egress_s2_d[DNB_K4_SRC_CODE1+:DNB_CODE_W] = re_src_code1_s2_d;
    key_egress_s2_d[DNB_K4_DST_CODE0+:DNB_CODE_W] = re_dst_code0_s2_d;
    key_egress_s2_d[DNB_K4_DST_CODE1+:DNB_CODE_W] = re_dst_code1_s2_d;
    key_egress_s2_d[DNB_K4_TCP_FLAGS+:TCP_W]      = kb_tcp_flags_s1;
    key_egress_s2_d[DNB_K4_FRAG+:FRAG_W]          = kb_frag_s1;
    key_egress_s2_d[DNB_K4_PORT_ID+:PORT_ID_W]    = kb_egress_port_s1;
    key_egress_s2_d[DNB_K4_VLAN_ID+:VLAN_ID_W]    = kb_vlan_id_s1;
    key_egress_s2_d[DNB_KE_IP_VERSION]            = kb_ip_version_s1;
  end

  // IPv6 key
  always @(*) begin
    key6_s2_d                               = {DNB_KEY6_W{1'b0}};
    key6_s2_d[DNB_K6_PHASE]                 = re_phase_s1;
    key6_s2_d[DNB_K6_SRC_ADDR+:ADDR_W]      = kb_src_addr_s1;
    key6_s2_d[DNB_K6_DST_ADDR+:ADDR_W]      = kb_dst_addr_s1;
    key6_s2_d[DNB_K6_SRC_PORT+:DNB_PORT_W]  = kb_src_port_s1;
    key6_s2_d[DNB_K6_DST_PORT+:DNB_PORT_W]  = kb_dst_port_s1;
    key6_s2_d[DNB_K6_NEXT_HDR+:PROTO_W]     = kb_protocol_s1;
    key6_s2_d[DNB_K6_SRC_CODE0+:DNB_CODE_W] = re_src_code0_s2_d;
    key6_s2_d[DNB_K6_DST_CODE0+:DNB_CODE_W] = re_dst_code0_s2_d;
    key6_s2_d[DNB_K6_PORT_ID+:PORT_ID_W]    = kb_ingress_port_s1;
    key6_s2_d[DNB_K6_SYN]                   = kb_tcp_flags_s1[DNB_TCP_SYN];
    key6_s2_d[DNB_K6_ACK]                   = kb_tcp_flags_s1[DNB_TCP_ACK];
    key6_s2_d[DNB_K6_RST]                   = kb_tcp_flags_s1[DNB_TCP_RST];
    key6_s2_d[DNB_K6_FRAG+:FRAG_W]          = kb_frag_s1;
  end

  // Even banks take the low half of a pair key, odd banks the high half
  always @(*) begin
    case (kb_profile_s1)
      DNB_PROF_IPV6: begin
        key_even_s2_d = key6_s2_d[DNB_KEY_W-1:0];
        key_odd_s2_d  = key6_s2_d[DNB_KEY6_W-1:DNB_KEY_W];
      end
      DNB_PROF_EGRESS: begin
        key_even_s2_d = key_egress_s2_d;
        key_odd_s2_d  = key_egress_s2_d;
      end
      default: begin
        key_even_s2_d = key4_s2_d;
        key_odd_s2_d  = key4_s2_d;
      end
    endcase
  end

  // ===========================================================================
  // S2 : per-bank key registers and bank enables
  // ===========================================================================

  // One key register per bank relieves the fan-out to the 128 rows of each
  // bank. The keep stops synthesis from joining the equal copies.
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : gen_bank_key
      (* keep = "true" *) reg [DNB_KEY_W-1:0] kb_bank_key_s2;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          kb_bank_key_s2 <= {DNB_KEY_W{1'b0}};
        end else begin
          kb_bank_key_s2 <= (bank % 2 == 1) ? key_odd_s2_d : key_even_s2_d;
        end
      end

      assign kb_ta_key_s2[bank*DNB_KEY_W+:DNB_KEY_W] = kb_bank_key_s2;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kb_ta_bank_en_s2 <= {BANKS{1'b0}};
      kb_ta_pair_s2    <= 1'b0;
    end else begin
      kb_ta_bank_en_s2 <= {BANKS{kb_lookup_s1}} & kb_bank_bound_s1;
      kb_ta_pair_s2    <= kb_valid_s1 & ipv6_s1;
    end
  end

  // ===========================================================================
  // Sideband, S2 and S3
  // ===========================================================================

  reg  [DNB_SIDE_W-1:0] side_s2_d;
  reg  [DNB_SIDE_W-1:0] kb_side_s2;
  wire                  code_err_s2_d;

  // The IPv6 key carries layer 0 only, so layer 1 errors do not concern it
  assign code_err_s2_d = kb_lookup_s1 & (ipv6_s1 ?
      (re_layer_err_s1[ERR_SRC0] | re_layer_err_s1[ERR_DST0]) : (|re_layer_err_s1));

  always @(*) begin
    side_s2_d                            = {DNB_SIDE_W{1'b0}};
    side_s2_d[DNB_SIDE_VALID]            = kb_valid_s1;
    side_s2_d[DNB_SIDE_LOOKUP]           = kb_lookup_s1;
    side_s2_d[DNB_SIDE_CODE_ERR]         = code_err_s2_d;
    side_s2_d[DNB_SIDE_PROF+:DNB_PROF_W] = kb_profile_s1;
    side_s2_d[DNB_SIDE_TAG+:DNB_TAG_W]   = kb_tag_s1;
    side_s2_d[DNB_SIDE_LEN+:LEN_W]       = kb_frame_len_s1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kb_side_s2 <= {DNB_SIDE_W{1'b0}};
      kb_side_s3 <= {DNB_SIDE_W{1'b0}};
    end else begin
      kb_side_s2 <= side_s2_d;
      kb_side_s3 <= kb_side_s2;
    end
  end

endmodule
