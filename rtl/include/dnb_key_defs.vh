// =============================================================================
// dnb_key_defs.vh : key formats and lookup sideband
// =============================================================================

// Profiles
localparam [1:0] DNB_PROF_IPV4    = 2'd0;
localparam [1:0] DNB_PROF_IPV6    = 2'd1;
localparam [1:0] DNB_PROF_EGRESS  = 2'd2;

// Bank binding codes (BANK_BIND register)
localparam [1:0] DNB_BIND_NONE    = 2'd0;
localparam [1:0] DNB_BIND_IPV4    = 2'd1;
localparam [1:0] DNB_BIND_IPV6    = 2'd2;
localparam [1:0] DNB_BIND_EGRESS  = 2'd3;

// IPv4 and egress key, 160 bits
localparam DNB_K4_PHASE       = 0;
localparam DNB_K4_SRC_ADDR    = 1;    // 32 bits
localparam DNB_K4_DST_ADDR    = 33;   // 32 bits
localparam DNB_K4_SRC_PORT    = 65;   // 16 bits
localparam DNB_K4_DST_PORT    = 81;   // 16 bits
localparam DNB_K4_PROTO       = 97;   // 8 bits
localparam DNB_K4_SRC_CODE0   = 105;  // 7 bits
localparam DNB_K4_SRC_CODE1   = 112;  // 7 bits
localparam DNB_K4_DST_CODE0   = 119;  // 7 bits
localparam DNB_K4_DST_CODE1   = 126;  // 7 bits
localparam DNB_K4_TCP_FLAGS   = 133;  // 6 bits
localparam DNB_K4_FRAG        = 139;  // 2 bits
localparam DNB_K4_PORT_ID     = 141;  // 4 bits, ingress (IPv4) or egress (egress key)
localparam DNB_K4_VLAN_ID     = 145;  // 12 bits
localparam DNB_K4_VLAN_PRI    = 157;  // 3 bits, IPv4 key only
localparam DNB_KE_IP_VERSION  = 157;  // 1 bit, egress key only
localparam DNB_KE_RESERVED    = 158;  // 2 bits, egress key only, zero

// IPv6 key, 320 bits (bits 159:0 to the even bank, 319:160 to the odd bank)
localparam DNB_K6_PHASE       = 0;
localparam DNB_K6_SRC_ADDR    = 1;    // 128 bits
localparam DNB_K6_DST_ADDR    = 129;  // 128 bits
localparam DNB_K6_SRC_PORT    = 257;  // 16 bits
localparam DNB_K6_DST_PORT    = 273;  // 16 bits
localparam DNB_K6_NEXT_HDR    = 289;  // 8 bits
localparam DNB_K6_SRC_CODE0   = 297;  // 7 bits
localparam DNB_K6_DST_CODE0   = 304;  // 7 bits
localparam DNB_K6_PORT_ID     = 311;  // 4 bits, ingress port
localparam DNB_K6_SYN         = 315;
localparam DNB_K6_ACK         = 316;
localparam DNB_K6_RST         = 317;
localparam DNB_K6_FRAG        = 318;  // 2 bits

// TCP flag positions in the parser bundle (header order)
localparam DNB_TCP_FIN        = 0;
localparam DNB_TCP_SYN        = 1;
localparam DNB_TCP_RST        = 2;
localparam DNB_TCP_PSH        = 3;
localparam DNB_TCP_ACK        = 4;
localparam DNB_TCP_URG        = 5;

// Lookup sideband carried from S2 to S9
localparam DNB_SIDE_VALID     = 0;
localparam DNB_SIDE_LOOKUP    = 1;    // profile enabled with at least one bank
localparam DNB_SIDE_CODE_ERR  = 2;    // a used code layer had a parity error
localparam DNB_SIDE_PROF      = 3;    // 2 bits
localparam DNB_SIDE_TAG       = 5;    // 16 bits
localparam DNB_SIDE_LEN       = 21;   // 16 bits, frame length for the counters
localparam DNB_SIDE_W         = 37;
