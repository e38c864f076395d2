// =============================================================================
// dnb_fifo_chk.sv : FIFO usage, count and order checks
// =============================================================================

module dnb_fifo_chk #(
    parameter WIDTH = 8,
    parameter DEPTH = 4,
    parameter AW    = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push_i,
    input logic [WIDTH-1:0] push_data_i,
    input logic             full_o,
    input logic             pop_i,
    input logic [WIDTH-1:0] pop_data_o,
    input logic             empty_o,
    input logic [   AW:0]   count_o
);

  // Usage
  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) full_o |-> !push_i)
  else $error("push while full");

  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) empty_o |-> !pop_i)
  else $error("pop while empty");

  // Count bounds and flags
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count_o <= DEPTH)
  else $error("count %0d above depth", count_o);

  a_full_flag :
  assert property (@(posedge clk) disable iff (!rst_n) full_o == (count_o == DEPTH))
  else $error("full flag disagrees with count");

  a_empty_flag :
  assert property (@(posedge clk) disable iff (!rst_n) empty_o == (count_o == 0))
  else $error("empty flag disagrees with count");

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_o == $past(count_o) + ($past(push_i) && !$past(full_o))
                                - ($past(pop_i) && !$past(empty_o)))
  else $error("count step wrong");

  // Order scoreboard
  logic [WIDTH-1:0] model_q[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_q.delete();
    end else begin
      if (pop_i && !empty_o) begin
        if (model_q.size() == 0) begin
          $error("pop with an empty scoreboard");
        end else begin
          if (pop_data_o !== model_q[0]) begin
            $error("pop data %h, expected %h", pop_data_o, model_q[0]);
          end
          void'(model_q.pop_front());
        end
      end
      if (push_i && !full_o) begin
        model_q.push_back(push_data_i);
      end
    end
  end

  // Coverage
  c_full : cover property (@(posedge clk) disable iff (!rst_n) full_o);
  c_push_pop : cover property (@(posedge clk) disable iff (!rst_n) push_i && pop_i && !empty_o);
  c_full_to_empty : cover property (@(posedge clk) disable iff (!rst_n) full_o ##[1:$] empty_o);

endmodule

bind dnb_fifo dnb_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .AW   (AW)
) u_fifo_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .push_i     (push_i),
    .push_data_i(push_data_i),
    .full_o     (full_o),
    .pop_i      (pop_i),
    .pop_data_o (pop_data_o),
    .empty_o    (empty_o),
    .count_o    (count_o)
);
