// =============================================================================
// dnb_ue_expand.v : range to prefix pair generator
// =============================================================================

module dnb_ue_expand #(
    parameter PORT_W = 16
) (
    clk,
    rst_n,
    start,
    src_lo,
    src_hi,
    dst_lo,
    dst_hi,
    src_range,
    dst_range,
    count_valid,
    src_count,
    dst_count,
    count,
    pfx_valid,
    src_value,
    src_mask,
    dst_value,
    dst_mask,
    pfx_last,
    next
);

  localparam CNT_W = 5;
  localparam PRODUCT_W = 2 * CNT_W;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_PRIME = 3'd1;
  localparam [2:0] ST_COUNT = 3'd2;
  localparam [2:0] ST_PRODUCT = 3'd3;
  localparam [2:0] ST_PAIRS = 3'd4;

  // ===========================================================================
  // Ports
  // ===========================================================================
  input wire clk;
  input wire rst_n;
  input wire start;
  input wire [PORT_W-1:0] src_lo;
  input wire [PORT_W-1:0] src_hi;
  input wire [PORT_W-1:0] dst_lo;
  input wire [PORT_W-1:0] dst_hi;
  input wire src_range;
  input wire dst_range;
  output reg count_valid;
  output reg [CNT_W-1:0] src_count;
  output reg [CNT_W-1:0] dst_count;
  output reg [PRODUCT_W-1:0] count;
  output reg pfx_valid;
  output reg [PORT_W-1:0] src_value;
  output reg [PORT_W-1:0] src_mask;
  output reg [PORT_W-1:0] dst_value;
  output reg [PORT_W-1:0] dst_mask;
  output wire pfx_last;
  input wire next;

  // ===========================================================================
  // Latched ranges
  // ===========================================================================
  // A field that is not expanded is the whole port space, which gives exactly
  // one prefix of value zero and an all-ones mask.
  reg [PORT_W-1:0] src_first;
  reg [PORT_W-1:0] src_bound;
  reg [PORT_W-1:0] dst_first;
  reg [PORT_W-1:0] dst_bound;
  reg [PORT_W-1:0] src_first_mask;
  reg [PORT_W-1:0] dst_first_mask;
  reg [       2:0] state;

  // ===========================================================================
  // Prefix steps
  // ===========================================================================
  // Largest aligned block that starts at first and does not pass bound: the
  // trailing zeros of first, limited by the bit below the top one of the length
  function [PORT_W-1:0] block_mask;
    input [PORT_W-1:0] first;
    input [PORT_W-1:0] bound;
    reg [PORT_W:0] length;
    reg [PORT_W:0] smear;
    reg [PORT_W-1:0] align;
    integer bit_index;
    begin
      length        = {1'b0, bound} - {1'b0, first} + 1'b1;
      smear[PORT_W] = length[PORT_W];
      for (bit_index = PORT_W - 1; bit_index >= 0; bit_index = bit_index - 1) begin
        smear[bit_index] = smear[bit_index+1] | length[bit_index];
      end
      align      = (first - 1'b1) & ~first;
      block_mask = align & smear[PORT_W:1];
    end
  endfunction

  wire              prime;
  wire              src_last;
  wire              dst_last;
  wire [PORT_W-1:0] src_step_value;
  wire [PORT_W-1:0] src_step_mask;
  wire [PORT_W-1:0] dst_step_value;
  wire [PORT_W-1:0] dst_step_mask;

  assign prime          = (state == ST_PRIME);
  assign src_last       = ((src_value | src_mask) == src_bound);
  assign dst_last       = ((dst_value | dst_mask) == dst_bound);
  assign src_step_value = (src_value | src_mask) + 1'b1;
  assign dst_step_value = (dst_value | dst_mask) + 1'b1;
  assign src_step_mask  = block_mask(prime ? src_value : src_step_value, src_bound);
  assign dst_step_mask  = block_mask(prime ? dst_value : dst_step_value, dst_bound);

  assign pfx_last       = pfx_valid & src_last & dst_last;

  // ===========================================================================
  // Sequencer
  // ===========================================================================
  reg  src_done;
  reg  dst_done;
  wire src_ends;
  wire dst_ends;

  assign src_ends = src_done | src_last;
  assign dst_ends = dst_done | dst_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state          <= ST_IDLE;
      src_first      <= {PORT_W{1'b0}};
      src_bound      <= {PORT_W{1'b0}};
      dst_first      <= {PORT_W{1'b0}};
      dst_bound      <= {PORT_W{1'b0}};
      src_first_mask <= {PORT_W{1'b0}};
      dst_first_mask <= {PORT_W{1'b0}};
      src_value      <= {PORT_W{1'b0}};
      src_mask       <= {PORT_W{1'b0}};
      dst_value      <= {PORT_W{1'b0}};
      dst_mask       <= {PORT_W{1'b0}};
      src_done       <= 1'b0;
      dst_done       <= 1'b0;
      src_count      <= {CNT_W{1'b0}};
      dst_count      <= {CNT_W{1'b0}};
      count          <= {PRODUCT_W{1'b0}};
      count_valid    <= 1'b0;
      pfx_valid      <= 1'b0;
    end else if (start) begin
      state       <= ST_PRIME;
      src_first   <= src_range ? src_lo : {PORT_W{1'b0}};
      src_bound   <= src_range ? src_hi : {PORT_W{1'b1}};
      dst_first   <= dst_range ? dst_lo : {PORT_W{1'b0}};
      dst_bound   <= dst_range ? dst_hi : {PORT_W{1'b1}};
      src_value   <= src_range ? src_lo : {PORT_W{1'b0}};
      dst_value   <= dst_range ? dst_lo : {PORT_W{1'b0}};
      count_valid <= 1'b0;
      pfx_valid   <= 1'b0;
    end else begin
      case (state)

        // First masks, kept for the restart of each field
        ST_PRIME: begin
          state          <= ST_COUNT;
          src_mask       <= src_step_mask;
          dst_mask       <= dst_step_mask;
          src_first_mask <= src_step_mask;
          dst_first_mask <= dst_step_mask;
          src_done       <= 1'b0;
          dst_done       <= 1'b0;
          src_count      <= {{(CNT_W - 1) {1'b0}}, 1'b1};
          dst_count      <= {{(CNT_W - 1) {1'b0}}, 1'b1};
        end

        // Both fields step together until each reaches its bound
        ST_COUNT: begin
          if (src_last) begin
            src_done <= 1'b1;
          end
          if (!src_ends) begin
            src_value <= src_step_value;
            src_mask  <= src_step_mask;
            src_count <= src_count + 1'b1;
          end
          if (dst_last) begin
            dst_done <= 1'b1;
          end
          if (!dst_ends) begin
            dst_value <= dst_step_value;
            dst_mask  <= dst_step_mask;
            dst_count <= dst_count + 1'b1;
          end
          if (src_ends && dst_ends) begin
            state     <= ST_PRODUCT;
            src_value <= src_first;
            src_mask  <= src_first_mask;
            dst_value <= dst_first;
            dst_mask  <= dst_first_mask;
          end
        end

        ST_PRODUCT: begin
          state       <= ST_PAIRS;
          count       <= src_count * dst_count;
          count_valid <= 1'b1;
          pfx_valid   <= 1'b1;
        end

        // Destination inner, source outer
        ST_PAIRS: begin
          if (next) begin
            if (!dst_last) begin
              dst_value <= dst_step_value;
              dst_mask  <= dst_step_mask;
            end else if (!src_last) begin
              src_value <= src_step_value;
              src_mask  <= src_step_mask;
              dst_value <= dst_first;
              dst_mask  <= dst_first_mask;
            end else begin
              state     <= ST_IDLE;
              pfx_valid <= 1'b0;
            end
          end
        end

        default: begin
          state <= ST_IDLE;
        end

      endcase
    end
  end

endmodule
