// Assertions for km_ram_1p_asap7 (simulation and lint only), bound into every instance: the
// fakeram path's read select known after reset (the regfile path has km_ram_1r1w_asap7_chk).
`ifdef KM_ASAP7_MACROS
module km_ram_1p_asap7_chk #(
    parameter int ROW_W = 1
) (
    input logic             clk,
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the async reset; checker only
    input logic             rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic             read_q,
    input logic [ROW_W-1:0] read_row_q
);

  // From random initial state the users' reset is applied only after the first edges.
  logic [1:0] warm_q;
  initial warm_q = 2'd0;  // checker only, never synthesized
  always @(posedge clk) if (warm_q != 2'd3) warm_q <= warm_q + 2'd1;

  a_read_sel_known :
  assert property (@(posedge clk) disable iff (!rst_n || warm_q != 2'd3) !$isunknown(
      {read_q, read_row_q}
  ));

endmodule

bind km_ram_1p_asap7 km_ram_1p_asap7_chk #(
    .ROW_W(ROW_W)
) u_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .read_q    (read_q),
    .read_row_q(read_row_q)
);
`endif
