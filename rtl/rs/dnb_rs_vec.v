// =============================================================================
// dnb_rs_vec.v : re-encode rule vectors and walk encoder
// =============================================================================

module dnb_rs_vec (
    clk,
    rst_n,
    rs_vec_id,
    rs_vec_set_listed,
    rs_vec_new_version,
    rs_vec_set_placed,
    rs_vec_set_committed,
    rs_vec_clear,
    rs_vec_listed_bit,
    rs_vec_placed_bit,
    ue_rs_rule_upd,
    ue_rs_rule_upd_id,
    ue_rs_rule_upd_coded,
    rs_walk_load,
    rs_walk_source,
    rs_walk_clear,
    rs_walk_found,
    rs_walk_index,
    rs_walk_version,
    sc_rs_rule_id,
    rs_sc_listed,
    rs_sc_version
);

  // Shared constants, only a few of them used here
  // verilator lint_off UNUSEDPARAM
  `include "dnb_params.vh"
  // verilator lint_on UNUSEDPARAM

  localparam RULES = 1 << DNB_RID_W;

  // Walk sources
  localparam [1:0] WALK_UNLISTED = 2'd0;
  localparam [1:0] WALK_LISTED = 2'd1;
  localparam [1:0] WALK_COMMITTED = 2'd2;
  localparam [1:0] WALK_PLACED = 2'd3;

  // ===========================================================================
  // Ports
  // ===========================================================================
  input wire clk;
  input wire rst_n;

  // Marks of one rule
  input wire [DNB_RID_W-1:0] rs_vec_id;
  input wire rs_vec_set_listed;
  input wire rs_vec_new_version;
  input wire rs_vec_set_placed;
  input wire rs_vec_set_committed;
  input wire rs_vec_clear;
  output wire rs_vec_listed_bit;
  output wire rs_vec_placed_bit;

  // Rule table writes of the engine
  input wire ue_rs_rule_upd;
  input wire [DNB_RID_W-1:0] ue_rs_rule_upd_id;
  input wire ue_rs_rule_upd_coded;

  // Walk
  input wire rs_walk_load;
  input wire [1:0] rs_walk_source;
  input wire rs_walk_clear;
  output wire rs_walk_found;
  output wire [DNB_RID_W-1:0] rs_walk_index;
  output wire rs_walk_version;

  // Scrubber
  input wire [DNB_RID_W-1:0] sc_rs_rule_id;
  output wire rs_sc_listed;
  output wire rs_sc_version;

  // ===========================================================================
  // Vectors
  // ===========================================================================
  reg [RULES-1:0] rs_listed;
  reg [RULES-1:0] rs_version;
  reg [RULES-1:0] rs_placed;
  reg [RULES-1:0] rs_committed;
  reg [RULES-1:0] rs_coded;
  reg [RULES-1:0] rs_walk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_listed    <= {RULES{1'b0}};
      rs_version   <= {RULES{1'b0}};
      rs_placed    <= {RULES{1'b0}};
      rs_committed <= {RULES{1'b0}};
    end else if (rs_vec_clear) begin
      rs_listed    <= {RULES{1'b0}};
      rs_version   <= {RULES{1'b0}};
      rs_placed    <= {RULES{1'b0}};
      rs_committed <= {RULES{1'b0}};
    end else begin
      if (rs_vec_set_listed) begin
        rs_listed[rs_vec_id]  <= 1'b1;
        rs_version[rs_vec_id] <= rs_vec_new_version;
      end
      if (rs_vec_set_placed) begin
        rs_placed[rs_vec_id] <= 1'b1;
      end
      if (rs_vec_set_committed) begin
        rs_committed[rs_vec_id] <= 1'b1;
      end
    end
  end

  // Rules in use with a coded field, as the engine last wrote them
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_coded <= {RULES{1'b0}};
    end else if (ue_rs_rule_upd) begin
      rs_coded[ue_rs_rule_upd_id] <= ue_rs_rule_upd_coded;
    end
  end

  assign rs_vec_listed_bit = rs_listed[rs_vec_id];
  assign rs_vec_placed_bit = rs_placed[rs_vec_id];
  assign rs_sc_listed      = rs_listed[sc_rs_rule_id];
  assign rs_sc_version     = rs_version[sc_rs_rule_id];

  // ===========================================================================
  // Walk vector
  // ===========================================================================
  reg [RULES-1:0] walk_start;

  always @(*) begin
    case (rs_walk_source)
      WALK_UNLISTED:  walk_start = rs_coded & ~rs_listed;
      WALK_LISTED:    walk_start = rs_listed;
      WALK_COMMITTED: walk_start = rs_committed;
      WALK_PLACED:    walk_start = rs_placed;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_walk <= {RULES{1'b0}};
    end else if (rs_walk_load) begin
      rs_walk <= walk_start;
    end else if (rs_walk_clear) begin
      rs_walk[rs_walk_index] <= 1'b0;
    end
  end

  // The encoder's first stage is registered, so a change of the walk vector
  // shows at its outputs one cycle later.
  // verilator lint_off PINCONNECTEMPTY
  dnb_ue_find #(
      .N   (RULES),
      .LAST(0)
  ) u_find (
      .clk    (clk),
      .rst_n  (rst_n),
      .vec_i  (rs_walk),
      .flag_i ({RULES{1'b0}}),
      .found_o(rs_walk_found),
      .index_o(rs_walk_index),
      .flag_o ()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign rs_walk_version = rs_version[rs_walk_index];

endmodule
