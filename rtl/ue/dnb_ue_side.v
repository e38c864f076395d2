// =============================================================================
// dnb_ue_side.v : free positions on either side of the boundaries
// =============================================================================

module dnb_ue_side #(
    parameter N = 1024
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire [        N-1:0] first_vec_i,
    input  wire [        N-1:0] last_vec_i,
    input  wire [        N-1:0] free_i,
    output wire                 lo_after_found_o,
    output wire [$clog2(N)-1:0] lo_after_index_o,
    output wire                 lo_before_found_o,
    output wire [$clog2(N)-1:0] lo_before_index_o,
    output wire                 hi_after_found_o,
    output wire [$clog2(N)-1:0] hi_after_index_o,
    output wire                 hi_before_found_o,
    output wire [$clog2(N)-1:0] hi_before_index_o
);

  // lo is the first one of first_vec_i and hi the last one of last_vec_i.
  // Each group resolves its own boundary bit in stage 1, so stage 2 needs
  // only the group flags and never an encoded boundary as a pivot.
  localparam IW = $clog2(N);
  localparam GROUP = (N >= 1024) ? 32 : (N >= 64) ? 16 : (N >= 8) ? N / 4 : 2;
  localparam GW = $clog2(GROUP);
  localparam GROUPS = (N + GROUP - 1) / GROUP;
  localparam SW = $clog2(GROUPS);

  // Or of every bit at or below each position, Kogge-Stone
  function [GROUP-1:0] or_up;
    input [GROUP-1:0] bits;
    integer span;
    integer i;
    begin
      or_up = bits;
      for (span = 1; span < GROUP; span = span * 2) begin
        for (i = GROUP - 1; i >= span; i = i - 1) begin
          or_up[i] = or_up[i] | or_up[i-span];
        end
      end
    end
  endfunction

  // Or of every bit at or above each position
  function [GROUP-1:0] or_down;
    input [GROUP-1:0] bits;
    integer span;
    integer i;
    begin
      or_down = bits;
      for (span = 1; span < GROUP; span = span * 2) begin
        for (i = 0; i < GROUP - span; i = i + 1) begin
          or_down[i] = or_down[i] | or_down[i+span];
        end
      end
    end
  endfunction

  // The same over the group flags
  function [GROUPS-1:0] groups_up;
    input [GROUPS-1:0] bits;
    integer span;
    integer i;
    begin
      groups_up = bits;
      for (span = 1; span < GROUPS; span = span * 2) begin
        for (i = GROUPS - 1; i >= span; i = i - 1) begin
          groups_up[i] = groups_up[i] | groups_up[i-span];
        end
      end
    end
  endfunction

  function [GROUPS-1:0] groups_down;
    input [GROUPS-1:0] bits;
    integer span;
    integer i;
    begin
      groups_down = bits;
      for (span = 1; span < GROUPS; span = span * 2) begin
        for (i = 0; i < GROUPS - span; i = i + 1) begin
          groups_down[i] = groups_down[i] | groups_down[i+span];
        end
      end
    end
  endfunction

  // ===========================================================================
  // Stage 1, per group, registered
  // ===========================================================================
  wire [GROUPS-1:0] first_any_d;
  wire [GROUPS-1:0] last_any_d;
  wire [GROUPS-1:0] free_any_d;
  wire [GROUPS*GW-1:0] free_first_d;
  wire [GROUPS*GW-1:0] free_last_d;
  wire [GROUPS-1:0] lo_after_any_d;
  wire [GROUPS*GW-1:0] lo_after_d;
  wire [GROUPS-1:0] lo_before_any_d;
  wire [GROUPS*GW-1:0] lo_before_d;
  wire [GROUPS-1:0] hi_after_any_d;
  wire [GROUPS*GW-1:0] hi_after_d;
  wire [GROUPS-1:0] hi_before_any_d;
  wire [GROUPS*GW-1:0] hi_before_d;

  genvar g;
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      wire [GROUP-1:0] first_word = first_vec_i[g*GROUP+:GROUP];
      wire [GROUP-1:0] last_word = last_vec_i[g*GROUP+:GROUP];
      wire [GROUP-1:0] free_word = free_i[g*GROUP+:GROUP];

      // Positions at or after the group's first one of first_vec_i, and at
      // or before it (no one strictly below)
      wire [GROUP-1:0] from_first = or_up(first_word);
      wire [GROUP-1:0] below_first = {from_first[GROUP-2:0], 1'b0};
      wire [GROUP-1:0] to_first = ~below_first;

      // Positions at or before the group's last one of last_vec_i, and at or
      // after it (no one strictly above)
      wire [GROUP-1:0] to_last = or_down(last_word);
      wire [GROUP-1:0] above_last = {1'b0, to_last[GROUP-1:1]};
      wire [GROUP-1:0] from_last = ~above_last;

      wire [6:0] payload_unused;

      assign first_any_d[g] = |first_word;
      assign last_any_d[g]  = |last_word;

      dnb_ue_tree #(
          .W   (GROUP),
          .PW  (1),
          .LAST(0)
      ) u_free_first (
          .vec_i    (free_word),
          .payload_i({GROUP{1'b0}}),
          .any_o    (free_any_d[g]),
          .index_o  (free_first_d[g*GW+:GW]),
          .payload_o(payload_unused[0])
      );

      dnb_ue_tree #(
          .W   (GROUP),
          .PW  (1),
          .LAST(1)
      ) u_free_last (
          .vec_i    (free_word),
          .payload_i({GROUP{1'b0}}),
          .any_o    (payload_unused[1]),
          .index_o  (free_last_d[g*GW+:GW]),
          .payload_o(payload_unused[2])
      );

      dnb_ue_tree #(
          .W   (GROUP),
          .PW  (1),
          .LAST(0)
      ) u_lo_after (
          .vec_i    (free_word & from_first),
          .payload_i({GROUP{1'b0}}),
          .any_o    (lo_after_any_d[g]),
          .index_o  (lo_after_d[g*GW+:GW]),
          .payload_o(payload_unused[3])
      );

      dnb_ue_tree #(
          .W   (GROUP),
          .PW  (1),
          .LAST(1)
      ) u_lo_before (
          .vec_i    (free_word & to_first),
          .payload_i({GROUP{1'b0}}),
          .any_o    (lo_before_any_d[g]),
          .index_o  (lo_before_d[g*GW+:GW]),
          .payload_o(payload_unused[4])
      );

      dnb_ue_tree #(
          .W   (GROUP),
          .PW  (1),
          .LAST(0)
      ) u_hi_after (
          .vec_i    (free_word & from_last),
          .payload_i({GROUP{1'b0}}),
          .any_o    (hi_after_any_d[g]),
          .index_o  (hi_after_d[g*GW+:GW]),
          .payload_o(payload_unused[5])
      );

      dnb_ue_tree #(
          .W   (GROUP),
          .PW  (1),
          .LAST(1)
      ) u_hi_before (
          .vec_i    (free_word & to_last),
          .payload_i({GROUP{1'b0}}),
          .any_o    (hi_before_any_d[g]),
          .index_o  (hi_before_d[g*GW+:GW]),
          .payload_o(payload_unused[6])
      );
    end
  endgenerate

  reg [GROUPS-1:0] first_any_q;
  reg [GROUPS-1:0] last_any_q;
  reg [GROUPS-1:0] free_any_q;
  reg [GROUPS*GW-1:0] free_first_q;
  reg [GROUPS*GW-1:0] free_last_q;
  reg [GROUPS-1:0] lo_after_any_q;
  reg [GROUPS*GW-1:0] lo_after_q;
  reg [GROUPS-1:0] lo_before_any_q;
  reg [GROUPS*GW-1:0] lo_before_q;
  reg [GROUPS-1:0] hi_after_any_q;
  reg [GROUPS*GW-1:0] hi_after_q;
  reg [GROUPS-1:0] hi_before_any_q;
  reg [GROUPS*GW-1:0] hi_before_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_any_q     <= {GROUPS{1'b0}};
      last_any_q      <= {GROUPS{1'b0}};
      free_any_q      <= {GROUPS{1'b0}};
      free_first_q    <= {(GROUPS * GW) {1'b0}};
      free_last_q     <= {(GROUPS * GW) {1'b0}};
      lo_after_any_q  <= {GROUPS{1'b0}};
      lo_after_q      <= {(GROUPS * GW) {1'b0}};
      lo_before_any_q <= {GROUPS{1'b0}};
      lo_before_q     <= {(GROUPS * GW) {1'b0}};
      hi_after_any_q  <= {GROUPS{1'b0}};
      hi_after_q      <= {(GROUPS * GW) {1'b0}};
      hi_before_any_q <= {GROUPS{1'b0}};
      hi_before_q     <= {(GROUPS * GW) {1'b0}};
    end else begin
      first_any_q     <= first_any_d;
      last_any_q      <= last_any_d;
      free_any_q      <= free_any_d;
      free_first_q    <= free_first_d;
      free_last_q     <= free_last_d;
      lo_after_any_q  <= lo_after_any_d;
      lo_after_q      <= lo_after_d;
      lo_before_any_q <= lo_before_any_d;
      lo_before_q     <= lo_before_d;
      hi_after_any_q  <= hi_after_any_d;
      hi_after_q      <= hi_after_d;
      hi_before_any_q <= hi_before_any_d;
      hi_before_q     <= hi_before_d;
    end
  end

  // ===========================================================================
  // Stage 2, the boundary group's own pick or the nearest group beyond it
  // ===========================================================================
  // Groups after the one holding lo, and groups before the one holding hi
  wire [GROUPS-1:0] first_up = groups_up(first_any_q);
  wire [GROUPS-1:0] after_lo = {first_up[GROUPS-2:0], 1'b0};
  wire [GROUPS-1:0] at_lo = first_any_q & ~after_lo;
  wire [GROUPS-1:0] before_lo = ~first_up;
  wire [GROUPS-1:0] last_down = groups_down(last_any_q);
  wire [GROUPS-1:0] before_hi = {1'b0, last_down[GROUPS-1:1]};
  wire [GROUPS-1:0] at_hi = last_any_q & ~before_hi;
  wire [GROUPS-1:0] after_hi = ~last_down;

  wire [GROUPS-1:0] lo_after_vec;
  wire [GROUPS*GW-1:0] lo_after_pick;
  wire [GROUPS-1:0] lo_before_vec;
  wire [GROUPS*GW-1:0] lo_before_pick;
  wire [GROUPS-1:0] hi_after_vec;
  wire [GROUPS*GW-1:0] hi_after_pick;
  wire [GROUPS-1:0] hi_before_vec;
  wire [GROUPS*GW-1:0] hi_before_pick;

  genvar k;
  generate
    for (k = 0; k < GROUPS; k = k + 1) begin : g_merge
      assign lo_after_vec[k] = at_lo[k] ? lo_after_any_q[k] : after_lo[k] & free_any_q[k];
      assign lo_before_vec[k] = at_lo[k] ? lo_before_any_q[k] : before_lo[k] & free_any_q[k];
      assign hi_after_vec[k] = at_hi[k] ? hi_after_any_q[k] : after_hi[k] & free_any_q[k];
      assign hi_before_vec[k] = at_hi[k] ? hi_before_any_q[k] : before_hi[k] & free_any_q[k];

      assign lo_after_pick[k*GW+:GW] = at_lo[k] ? lo_after_q[k*GW+:GW] : free_first_q[k*GW+:GW];
      assign lo_before_pick[k*GW+:GW] = at_lo[k] ? lo_before_q[k*GW+:GW] : free_last_q[k*GW+:GW];
      assign hi_after_pick[k*GW+:GW] = at_hi[k] ? hi_after_q[k*GW+:GW] : free_first_q[k*GW+:GW];
      assign hi_before_pick[k*GW+:GW] = at_hi[k] ? hi_before_q[k*GW+:GW] : free_last_q[k*GW+:GW];
    end
  endgenerate

  wire [SW-1:0] lo_after_group;
  wire [GW-1:0] lo_after_offset;
  wire [SW-1:0] lo_before_group;
  wire [GW-1:0] lo_before_offset;
  wire [SW-1:0] hi_after_group;
  wire [GW-1:0] hi_after_offset;
  wire [SW-1:0] hi_before_group;
  wire [GW-1:0] hi_before_offset;

  dnb_ue_tree #(
      .W   (GROUPS),
      .PW  (GW),
      .LAST(0)
  ) u_lo_after (
      .vec_i    (lo_after_vec),
      .payload_i(lo_after_pick),
      .any_o    (lo_after_found_o),
      .index_o  (lo_after_group),
      .payload_o(lo_after_offset)
  );

  dnb_ue_tree #(
      .W   (GROUPS),
      .PW  (GW),
      .LAST(1)
  ) u_lo_before (
      .vec_i    (lo_before_vec),
      .payload_i(lo_before_pick),
      .any_o    (lo_before_found_o),
      .index_o  (lo_before_group),
      .payload_o(lo_before_offset)
  );

  dnb_ue_tree #(
      .W   (GROUPS),
      .PW  (GW),
      .LAST(0)
  ) u_hi_after (
      .vec_i    (hi_after_vec),
      .payload_i(hi_after_pick),
      .any_o    (hi_after_found_o),
      .index_o  (hi_after_group),
      .payload_o(hi_after_offset)
  );

  dnb_ue_tree #(
      .W   (GROUPS),
      .PW  (GW),
      .LAST(1)
  ) u_hi_before (
      .vec_i    (hi_before_vec),
      .payload_i(hi_before_pick),
      .any_o    (hi_before_found_o),
      .index_o  (hi_before_group),
      .payload_o(hi_before_offset)
  );

  wire [SW+GW-1:0] lo_after_full = {lo_after_group, lo_after_offset};
  wire [SW+GW-1:0] lo_before_full = {lo_before_group, lo_before_offset};
  wire [SW+GW-1:0] hi_after_full = {hi_after_group, hi_after_offset};
  wire [SW+GW-1:0] hi_before_full = {hi_before_group, hi_before_offset};

  assign lo_after_index_o  = lo_after_full[IW-1:0];
  assign lo_before_index_o = lo_before_full[IW-1:0];
  assign hi_after_index_o  = hi_after_full[IW-1:0];
  assign hi_before_index_o = hi_before_full[IW-1:0];

endmodule
