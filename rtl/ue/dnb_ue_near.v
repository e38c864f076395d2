// =============================================================================
// dnb_ue_near.v : two-stage nearest-one encoder around a pivot
// =============================================================================

module dnb_ue_near #(
    parameter N = 1024
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire [        N-1:0] vec_i,
    input  wire [$clog2(N)-1:0] after_pivot_i,
    input  wire [$clog2(N)-1:0] before_pivot_i,
    output wire                 after_found_o,
    output wire [$clog2(N)-1:0] after_index_o,
    output wire                 before_found_o,
    output wire [$clog2(N)-1:0] before_index_o,
    output wire                 first_found_o,
    output wire [$clog2(N)-1:0] first_index_o,
    output wire [$clog2(N)-1:0] last_index_o
);

  localparam IW = $clog2(N);
  localparam GROUP = (N >= 1024) ? 32 : (N >= 64) ? 16 : (N >= 8) ? N / 4 : 2;
  localparam GW = $clog2(GROUP);
  localparam GROUPS = (N + GROUP - 1) / GROUP;
  localparam SW = $clog2(GROUPS);

  // ===========================================================================
  // Stage 1, vector and per-group first and last, registered
  // ===========================================================================
  wire [GROUPS-1:0] group_any_d;
  wire [GROUPS*GW-1:0] group_first_d;
  wire [GROUPS*GW-1:0] group_last_d;
  reg [N-1:0] vec_q;
  reg [GROUPS-1:0] group_any_q;
  reg [GROUPS*GW-1:0] group_first_q;
  reg [GROUPS*GW-1:0] group_last_q;

  genvar g;
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      wire last_any_unused;
      wire first_payload_unused;
      wire last_payload_unused;

      dnb_ue_tree #(
          .W   (GROUP),
          .PW  (1),
          .LAST(0)
      ) u_first (
          .vec_i    (vec_i[g*GROUP+:GROUP]),
          .payload_i({GROUP{1'b0}}),
          .any_o    (group_any_d[g]),
          .index_o  (group_first_d[g*GW+:GW]),
          .payload_o(first_payload_unused)
      );

      dnb_ue_tree #(
          .W   (GROUP),
          .PW  (1),
          .LAST(1)
      ) u_last (
          .vec_i    (vec_i[g*GROUP+:GROUP]),
          .payload_i({GROUP{1'b0}}),
          .any_o    (last_any_unused),
          .index_o  (group_last_d[g*GW+:GW]),
          .payload_o(last_payload_unused)
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vec_q         <= {N{1'b0}};
      group_any_q   <= {GROUPS{1'b0}};
      group_first_q <= {(GROUPS * GW) {1'b0}};
      group_last_q  <= {(GROUPS * GW) {1'b0}};
    end else begin
      vec_q         <= vec_i;
      group_any_q   <= group_any_d;
      group_first_q <= group_first_d;
      group_last_q  <= group_last_d;
    end
  end

  // ===========================================================================
  // Stage 2, the pivot's own group, then the groups beyond it
  // ===========================================================================
  wire [SW-1:0] after_group = after_pivot_i[IW-1:GW];
  wire [GW-1:0] after_offset = after_pivot_i[GW-1:0];
  wire [SW-1:0] before_group = before_pivot_i[IW-1:GW];
  wire [GW-1:0] before_offset = before_pivot_i[GW-1:0];

  wire [GROUP-1:0] after_word = vec_q[after_group*GROUP+:GROUP];
  wire [GROUP-1:0] before_word = vec_q[before_group*GROUP+:GROUP];
  wire [GROUP-1:0] after_bits;
  wire [GROUP-1:0] before_bits;
  wire [GROUPS-1:0] after_groups;
  wire [GROUPS-1:0] before_groups;

  // The first and last bits compare against a constant
  // verilator lint_off UNSIGNED
  // verilator lint_off CMPCONST
  genvar k;
  generate
    for (k = 0; k < GROUP; k = k + 1) begin : g_bit
      localparam [GW-1:0] OFFSET = k;
      assign after_bits[k]  = after_word[k] & (OFFSET >= after_offset);
      assign before_bits[k] = before_word[k] & (OFFSET <= before_offset);
    end
    for (k = 0; k < GROUPS; k = k + 1) begin : g_beyond
      localparam [SW-1:0] INDEX = k;
      assign after_groups[k]  = group_any_q[k] & (INDEX > after_group);
      assign before_groups[k] = group_any_q[k] & (INDEX < before_group);
    end
  endgenerate
  // verilator lint_on CMPCONST
  // verilator lint_on UNSIGNED

  wire after_in_found;
  wire [GW-1:0] after_in_index;
  wire after_payload_unused;
  wire after_far_found;
  wire [SW-1:0] after_far_group;
  wire [GW-1:0] after_far_index;

  dnb_ue_tree #(
      .W   (GROUP),
      .PW  (1),
      .LAST(0)
  ) u_after_in (
      .vec_i    (after_bits),
      .payload_i({GROUP{1'b0}}),
      .any_o    (after_in_found),
      .index_o  (after_in_index),
      .payload_o(after_payload_unused)
  );

  dnb_ue_tree #(
      .W   (GROUPS),
      .PW  (GW),
      .LAST(0)
  ) u_after_far (
      .vec_i    (after_groups),
      .payload_i(group_first_q),
      .any_o    (after_far_found),
      .index_o  (after_far_group),
      .payload_o(after_far_index)
  );

  wire before_in_found;
  wire [GW-1:0] before_in_index;
  wire before_payload_unused;
  wire before_far_found;
  wire [SW-1:0] before_far_group;
  wire [GW-1:0] before_far_index;

  dnb_ue_tree #(
      .W   (GROUP),
      .PW  (1),
      .LAST(1)
  ) u_before_in (
      .vec_i    (before_bits),
      .payload_i({GROUP{1'b0}}),
      .any_o    (before_in_found),
      .index_o  (before_in_index),
      .payload_o(before_payload_unused)
  );

  dnb_ue_tree #(
      .W   (GROUPS),
      .PW  (GW),
      .LAST(1)
  ) u_before_far (
      .vec_i    (before_groups),
      .payload_i(group_last_q),
      .any_o    (before_far_found),
      .index_o  (before_far_group),
      .payload_o(before_far_index)
  );

  wire [IW-1:0] after_full = after_in_found ? {after_group, after_in_index}
                                            : {after_far_group, after_far_index};
  wire [IW-1:0] before_full = before_in_found ? {before_group, before_in_index}
                                              : {before_far_group, before_far_index};

  // ===========================================================================
  // First and last ones of the whole vector
  // ===========================================================================
  wire [SW-1:0] first_group;
  wire [GW-1:0] first_offset;
  wire last_any_unused;
  wire [SW-1:0] last_group;
  wire [GW-1:0] last_offset;

  dnb_ue_tree #(
      .W   (GROUPS),
      .PW  (GW),
      .LAST(0)
  ) u_whole_first (
      .vec_i    (group_any_q),
      .payload_i(group_first_q),
      .any_o    (first_found_o),
      .index_o  (first_group),
      .payload_o(first_offset)
  );

  dnb_ue_tree #(
      .W   (GROUPS),
      .PW  (GW),
      .LAST(1)
  ) u_whole_last (
      .vec_i    (group_any_q),
      .payload_i(group_last_q),
      .any_o    (last_any_unused),
      .index_o  (last_group),
      .payload_o(last_offset)
  );

  wire [IW-1:0] first_full = {first_group, first_offset};
  wire [IW-1:0] last_full = {last_group, last_offset};

  assign first_index_o  = first_full;
  assign last_index_o   = last_full;
  assign after_found_o  = after_in_found | after_far_found;
  assign after_index_o  = after_full;
  assign before_found_o = before_in_found | before_far_found;
  assign before_index_o = before_full;

endmodule
