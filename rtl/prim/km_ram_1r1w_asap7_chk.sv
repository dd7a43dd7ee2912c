// Assertions for km_ram_1r1w_asap7 (simulation and lint only), bound into every instance: read
// select known after reset, and under a fold never a read and a write of one macro row.
`ifdef KM_ASAP7_MACROS
module km_ram_1r1w_asap7_chk #(
    parameter int AW = 8,
    parameter int FOLD = 1,
    parameter int RA_W = 8,
    parameter int TILE_W = 1,
    parameter int SLOT_W = 1,
    parameter bit ONE_PORT = 1'b0
) (
    input logic              clk,
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the async reset; checker only
    input logic              rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic              wen,
    input logic [    AW-1:0] waddr,
    input logic              ren,
    input logic [    AW-1:0] raddr,
    /* verilator lint_off UNUSEDSIGNAL */  // rows are checked only under a fold
    input logic [  RA_W-1:0] wr_row,
    input logic [  RA_W-1:0] rd_row,
    input logic              mac_wen,
    input logic [  RA_W-1:0] mac_wrow,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic              buf_valid,
    input logic [  RA_W-1:0] buf_row,
    input logic              read_q,
    input logic [TILE_W-1:0] read_tile_q,
    input logic [SLOT_W-1:0] read_slot_q
);

  // From random initial state the users' reset is applied only after the first edges.
  logic [1:0] warm_q;
  initial warm_q = 2'd0;  // checker only, never synthesized
  always @(posedge clk) if (warm_q != 2'd3) warm_q <= warm_q + 2'd1;

  a_read_sel_known :
  assert property (@(posedge clk) disable iff (!rst_n || warm_q != 2'd3) !$isunknown(
      {read_q, read_tile_q, read_slot_q, buf_valid}
  ));

  a_buf_row_known :
  assert property (@(posedge clk) disable iff (!rst_n || warm_q != 2'd3) buf_valid |-> !$isunknown(
      buf_row
  ));

  if (ONE_PORT) begin : g_one_port
    a_one_access :
    assert property (@(posedge clk) disable iff (!rst_n || warm_q != 2'd3) !(wen && ren));
  end

  c_same_addr :
  cover property (@(posedge clk) disable iff (!rst_n || warm_q != 2'd3)
      wen && ren && waddr == raddr);

  if (FOLD > 1) begin : g_fold
    // The platform does not define a read and a write of one row on one edge.
    a_no_row_collision :
    assert property (@(posedge clk) disable iff (!rst_n || warm_q != 2'd3)
        !(mac_wen && ren && mac_wrow == rd_row));

    c_same_row_other_slot :
    cover property (@(posedge clk) disable iff (!rst_n || warm_q != 2'd3)
        wen && ren && waddr != raddr && wr_row == rd_row);

    c_buffer_read :
    cover property (@(posedge clk) disable iff (!rst_n || warm_q != 2'd3)
        ren && buf_valid && rd_row == buf_row);
  end

endmodule

bind km_ram_1r1w_asap7 km_ram_1r1w_asap7_chk #(
    .AW      (AW),
    .FOLD    (FOLD),
    .RA_W    (RA_W),
    .TILE_W  (TILE_W),
    .SLOT_W  (SLOT_W),
    .ONE_PORT(ONE_PORT)
) u_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .wen        (wen),
    .waddr      (waddr),
    .ren        (ren),
    .raddr      (raddr),
    .wr_row     (wr_row),
    .rd_row     (rd_row),
    .mac_wen    (mac_wen),
    .mac_wrow   (mac_wrow),
    .buf_valid  (buf_valid),
    .buf_row    (buf_row),
    .read_q     (read_q),
    .read_tile_q(read_tile_q),
    .read_slot_q(read_slot_q)
);
`endif
