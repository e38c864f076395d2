// =============================================================================
// dnb_kb_chk.sv : key handshake, stage timing and bank enable checks
// =============================================================================

module dnb_kb_chk #(
    parameter BANKS = 8
) (
    input logic               clk,
    input logic               rst_n,
    input logic               key_valid,
    input logic               key_ready,
    input logic               key_ip_version,
    input logic               key_direction,
    input logic [       15:0] key_src_port,
    input logic [       15:0] key_dst_port,
    input logic [       15:0] key_tag,
    input logic [       15:0] key_frame_len,
    input logic               ms_init_done,
    input logic               ms_bubble,
    input logic [2*BANKS-1:0] hu_bank_bind,
    input logic [       15:0] kb_src_port_s0,
    input logic [       15:0] kb_dst_port_s0,
    input logic               kb_valid_s0,
    input logic [  BANKS-1:0] kb_ta_bank_en_s2,
    input logic               kb_ta_pair_s2,
    input logic [       36:0] kb_side_s3
);

  `include "dnb_key_defs.vh"

  // Stage timing: a key accepted on edge n is in the bundle register after n,
  // in the S2 registers after n + 2 and in kb_side_s3 after n + 3. Sampled at
  // the clock, kb_side_s3 therefore shows the handshake sampled four ticks
  // earlier.
  localparam S0_TICKS = 1;
  localparam S2_TICKS = 3;
  localparam S3_TICKS = 4;

  logic       accept;
  logic [2:0] live;
  logic [1:0] expected_profile;
  logic       pair_split;
  logic       bind_split;

  assign accept = key_valid && key_ready;

  // Ticks since reset, so that $past never reaches into reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= '0;
    end else if (live != 3'd7) begin
      live <= live + 3'd1;
    end
  end

  always_comb begin
    pair_split = 1'b0;
    bind_split = 1'b0;
    for (int pair = 0; pair < BANKS / 2; pair++) begin
      pair_split |= kb_ta_bank_en_s2[2*pair] != kb_ta_bank_en_s2[2*pair+1];
      bind_split |= (hu_bank_bind[4*pair+:2] == DNB_BIND_IPV6) !=
          (hu_bank_bind[4*pair+2+:2] == DNB_BIND_IPV6);
    end
  end

  // ===========================================================================
  // Handshake
  // ===========================================================================

  a_ready_blocked :
  assert property (@(posedge clk) disable iff (!rst_n) (ms_bubble || !ms_init_done) |-> !key_ready)
  else $error("key_ready high in the bubble cycle or before the sweep ended");

  a_ready_open :
  assert property (@(posedge clk) disable iff (!rst_n) (ms_init_done && $past(ms_init_done) && !ms_bubble) |-> key_ready)
  else $error("key_ready low outside the bubble cycle");

  a_accept :
  assert property (@(posedge clk) disable iff (!rst_n) live >= S0_TICKS |-> kb_valid_s0 == $past(
      accept
  ))
  else $error("stage 0 valid does not follow the handshake");

  a_bundle_load :
  assert property (@(posedge clk) disable iff (!rst_n) live >= S0_TICKS && $past(
      accept
  ) |-> kb_src_port_s0 == $past(
      key_src_port
  ) && kb_dst_port_s0 == $past(
      key_dst_port
  ))
  else $error("bundle not loaded on the accepting edge");

  a_bundle_hold :
  assert property (@(posedge clk) disable iff (!rst_n) live >= S0_TICKS && !$past(
      accept
  ) |-> $stable(
      kb_src_port_s0
  ) && $stable(
      kb_dst_port_s0
  ))
  else $error("bundle changed without a handshake");

  // ===========================================================================
  // Stage timing and sideband
  // ===========================================================================

  a_side_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      live >= S3_TICKS |-> kb_side_s3[DNB_SIDE_VALID] == $past(
      accept, S3_TICKS
  ))
  else $error("kb_side_s3 valid not three edges after the accepting edge");

  a_side_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      live >= S3_TICKS && kb_side_s3[DNB_SIDE_VALID] |->
      kb_side_s3[DNB_SIDE_TAG+:16] == $past(
      key_tag, S3_TICKS
  ))
  else $error("sideband tag differs from the accepted key");

  a_side_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      live >= S3_TICKS && kb_side_s3[DNB_SIDE_VALID] |->
      kb_side_s3[DNB_SIDE_LEN+:16] == $past(
      key_frame_len, S3_TICKS
  ))
  else $error("sideband frame length differs from the accepted key");

  assign expected_profile = key_direction ? DNB_PROF_EGRESS :
      (key_ip_version ? DNB_PROF_IPV6 : DNB_PROF_IPV4);

  a_side_profile :
  assert property (@(posedge clk) disable iff (!rst_n)
      live >= S3_TICKS && kb_side_s3[DNB_SIDE_VALID] |->
      kb_side_s3[DNB_SIDE_PROF+:2] == $past(
      expected_profile, S3_TICKS
  ))
  else $error("sideband profile differs from the key's direction and version");

  a_side_lookup :
  assert property (@(posedge clk) disable iff (!rst_n)
      live >= 1 |-> kb_side_s3[DNB_SIDE_LOOKUP] == $past(
      |kb_ta_bank_en_s2
  ))
  else $error("sideband lookup disagrees with the bank enables");

  a_side_code_err :
  assert property (@(posedge clk) disable iff (!rst_n)
      kb_side_s3[DNB_SIDE_CODE_ERR] |-> kb_side_s3[DNB_SIDE_LOOKUP])
  else $error("code error flagged on a key without lookup");

  a_side_lookup_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      kb_side_s3[DNB_SIDE_LOOKUP] |-> kb_side_s3[DNB_SIDE_VALID])
  else $error("lookup flagged without a key");

  // ===========================================================================
  // Bank enables
  // ===========================================================================

  a_enable_needs_key :
  assert property (@(posedge clk) disable iff (!rst_n)
      live >= S2_TICKS && (|kb_ta_bank_en_s2 || kb_ta_pair_s2) |->
      $past(
      kb_valid_s0, S2_TICKS - S0_TICKS
  ) && $past(
      accept, S2_TICKS
  ))
  else $error("bank enable without a valid key");

  a_pair_profile :
  assert property (@(posedge clk) disable iff (!rst_n) live >= S2_TICKS && kb_ta_pair_s2 |-> $past(
      expected_profile, S2_TICKS
  ) == DNB_PROF_IPV6)
  else $error("pair flag on a key that is not IPv6");

  // The host refuses a binding that splits an IPv6 pair. This checks that
  // input, so that a split enable below points at the key builder.
  a_bind_pairs :
  assert property (@(posedge clk) disable iff (!rst_n) !bind_split)
  else $error("BANK_BIND splits an IPv6 bank pair");

  a_pair_enables :
  assert property (@(posedge clk) disable iff (!rst_n) kb_ta_pair_s2 |-> !pair_split)
  else $error("IPv6 bank enables not in even and odd pairs");

  // ===========================================================================
  // Coverage
  // ===========================================================================

  c_accept_after_bubble :
  cover property (@(posedge clk) disable iff (!rst_n) ms_bubble ##1 accept);

  c_seven_keys :
  cover property (@(posedge clk) disable iff (!rst_n) accept [* 7]);

  c_valid_not_ready :
  cover property (@(posedge clk) disable iff (!rst_n) key_valid && !key_ready && ms_init_done);

  c_pair_lookup :
  cover property (@(posedge clk) disable iff (!rst_n) kb_ta_pair_s2 && |kb_ta_bank_en_s2);

  c_egress_ipv6 :
  cover property (@(posedge clk) disable iff (!rst_n) accept && key_direction && key_ip_version);

  c_no_lookup :
  cover property (@(posedge clk) disable iff (!rst_n)
      kb_side_s3[DNB_SIDE_VALID] && !kb_side_s3[DNB_SIDE_LOOKUP]);

  c_code_error :
  cover property (@(posedge clk) disable iff (!rst_n) kb_side_s3[DNB_SIDE_CODE_ERR]);

endmodule

bind dnb_kb_builder dnb_kb_chk #(
    .BANKS(BANKS)
) u_kb_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .key_valid       (key_valid),
    .key_ready       (key_ready),
    .key_ip_version  (key_ip_version),
    .key_direction   (key_direction),
    .key_src_port    (key_src_port),
    .key_dst_port    (key_dst_port),
    .key_tag         (key_tag),
    .key_frame_len   (key_frame_len),
    .ms_init_done    (ms_init_done),
    .ms_bubble       (ms_slot_vec[0]),
    .hu_bank_bind    (hu_bank_bind),
    .kb_src_port_s0  (kb_src_port_s0),
    .kb_dst_port_s0  (kb_dst_port_s0),
    .kb_valid_s0     (kb_valid_s0),
    .kb_ta_bank_en_s2(kb_ta_bank_en_s2),
    .kb_ta_pair_s2   (kb_ta_pair_s2),
    .kb_side_s3      (kb_side_s3)
);
