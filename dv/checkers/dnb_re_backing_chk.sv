// =============================================================================
// dnb_re_backing_chk.sv : code table backing copy port and repair checks
// =============================================================================

module dnb_re_backing_chk #(
    parameter INDEX_W = 9,
    parameter ENTRY_W = 34
) (
    input logic               clk,
    input logic               rst_n,
    input logic               re_bk_init_done,
    input logic               re_bk_wr_en,
    input logic [INDEX_W-1:0] re_bk_wr_index,
    input logic               re_bk_rd_req,
    input logic               re_bk_rd_gnt,
    input logic               re_bk_fix_req,
    input logic [INDEX_W-1:0] re_bk_fix_index,
    input logic [ENTRY_W-1:0] re_bk_fix_entry,
    input logic               re_bk_fix_gnt,
    input logic               copy_read,
    input logic               copy_fix,
    input logic [INDEX_W-1:0] bk_index,
    input logic               re_err_valid,
    input logic               re_err_uncorrectable
);

  // Table writes of the compared index since its copy was read
  logic written_since_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_since_read <= 1'b0;
    end else if (copy_read) begin
      written_since_read <= 1'b0;
    end else if (re_bk_wr_en && re_bk_wr_index == bk_index) begin
      written_since_read <= 1'b1;
    end
  end

  // ===========================================================================
  // Ports
  // ===========================================================================

  a_no_write_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) !re_bk_init_done |-> !re_bk_wr_en)
  else $error("table write before the backing copy was swept");

  a_table_write_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      re_bk_wr_en |-> !copy_read && !copy_fix && !re_bk_fix_gnt)
  else $error("compare used a port in the cycle of a table write");

  a_rd_gnt_needs_req :
  assert property (@(posedge clk) disable iff (!rst_n) re_bk_rd_gnt |-> re_bk_rd_req)
  else $error("table read granted without a request");

  a_fix_gnt_needs_req :
  assert property (@(posedge clk) disable iff (!rst_n) re_bk_fix_gnt |-> re_bk_fix_req)
  else $error("repair granted without a request");

  // ===========================================================================
  // Repairs
  // ===========================================================================

  a_fix_parity :
  assert property (@(posedge clk) disable iff (!rst_n) re_bk_fix_gnt |-> !(^re_bk_fix_entry))
  else $error("repair written with bad parity");

  a_fix_own_index :
  assert property (@(posedge clk) disable iff (!rst_n) re_bk_fix_gnt |-> re_bk_fix_index == bk_index)
  else $error("repair of an index other than the one compared");

  a_fix_not_stale :
  assert property (@(posedge clk) disable iff (!rst_n)
      re_bk_fix_gnt || copy_fix |-> !written_since_read)
  else $error("repair of an index written after its compare read");

  a_uncorrectable_is_event :
  assert property (@(posedge clk) disable iff (!rst_n) re_err_uncorrectable |-> re_err_valid)
  else $error("uncorrectable flag without an event");

  // ===========================================================================
  // Coverage
  // ===========================================================================

  c_table_fix : cover property (@(posedge clk) disable iff (!rst_n) re_bk_fix_gnt);
  c_copy_fix : cover property (@(posedge clk) disable iff (!rst_n) copy_fix);
  c_fix_waits : cover property (@(posedge clk) disable iff (!rst_n) re_bk_fix_req && !re_bk_fix_gnt);
  c_read_waits : cover property (@(posedge clk) disable iff (!rst_n) re_bk_rd_req && !re_bk_rd_gnt);
  c_stale : cover property (@(posedge clk) disable iff (!rst_n)
      written_since_read && (re_bk_fix_req || re_bk_rd_req));
  c_uncorrectable : cover property (@(posedge clk) disable iff (!rst_n) re_err_uncorrectable);

endmodule

bind dnb_re_backing dnb_re_backing_chk #(
    .INDEX_W(INDEX_W),
    .ENTRY_W(ENTRY_W)
) u_re_backing_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .re_bk_init_done     (re_bk_init_done),
    .re_bk_wr_en         (re_bk_wr_en),
    .re_bk_wr_index      (re_bk_wr_index),
    .re_bk_rd_req        (re_bk_rd_req),
    .re_bk_rd_gnt        (re_bk_rd_gnt),
    .re_bk_fix_req       (re_bk_fix_req),
    .re_bk_fix_index     (re_bk_fix_index),
    .re_bk_fix_entry     (re_bk_fix_entry),
    .re_bk_fix_gnt       (re_bk_fix_gnt),
    .copy_read           (copy_read),
    .copy_fix            (copy_fix),
    .bk_index            (bk_index),
    .re_err_valid        (re_err_valid),
    .re_err_uncorrectable(re_err_uncorrectable)
);
