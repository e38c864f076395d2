// =============================================================================
// dnb_fifo.v : show-ahead FIFO in flip-flops
// =============================================================================

module dnb_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 4,
    parameter AW    = 2
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             push_i,
    input  wire [WIDTH-1:0] push_data_i,
    output wire             full_o,
    input  wire             pop_i,
    output wire [WIDTH-1:0] pop_data_o,
    output wire             empty_o,
    output wire [     AW:0] count_o
);

  localparam [31:0] LAST = DEPTH - 1;
  localparam [31:0] DEPTH_COUNT = DEPTH;

  reg  [WIDTH-1:0] mem                                              [0:DEPTH-1];
  reg  [   AW-1:0] write_ptr;
  reg  [   AW-1:0] read_ptr;
  reg  [     AW:0] count;

  wire             push_ok = push_i && (count != DEPTH_COUNT[AW:0]);
  wire             pop_ok = pop_i && (count != {(AW + 1) {1'b0}});

  // Pointers and count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= {AW{1'b0}};
      read_ptr  <= {AW{1'b0}};
      count     <= {(AW + 1) {1'b0}};
    end else begin
      if (push_ok) begin
        write_ptr <= (write_ptr == LAST[AW-1:0]) ? {AW{1'b0}} : write_ptr + 1'b1;
      end
      if (pop_ok) begin
        read_ptr <= (read_ptr == LAST[AW-1:0]) ? {AW{1'b0}} : read_ptr + 1'b1;
      end
      if (push_ok && !pop_ok) begin
        count <= count + 1'b1;
      end else if (pop_ok && !push_ok) begin
        count <= count - 1'b1;
      end
    end
  end

  // Storage, data only
  always @(posedge clk) begin
    if (push_ok) begin
      mem[write_ptr] <= push_data_i;
    end
  end

  assign pop_data_o = mem[read_ptr];
  assign full_o     = (count == DEPTH_COUNT[AW:0]);
  assign empty_o    = (count == {(AW + 1) {1'b0}});
  assign count_o    = count;

endmodule
