// Assertions for km_host_wb: one Wishbone response per accepted request, in order, and the
// stability of both FIFO interfaces on the core side.
module km_host_wb_chk
  import km_host_pkg::*;
(
    input logic         clk_wb,
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the async reset; checker only
    input logic         rst_wb_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic         wb_cyc_i,
    input logic         wb_stb_i,
    input logic         wb_stall_o,
    input logic         wb_ack_o,
    input logic         wb_err_o,
    input logic         clk,
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the async reset; checker only
    input logic         rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic         req_vld_o,
    input logic         req_rdy_i,
    input km_host_req_t req_o,
    input logic         rsp_vld_i,
    input logic         rsp_rdy_o,
    input km_host_rsp_t rsp_i
);

  localparam int CNT_W = 8;

  logic [CNT_W-1:0] open_q;  // requests of the current cycle not yet answered
  logic             accept;
  logic             answer;

  assign accept = wb_cyc_i && wb_stb_i && !wb_stall_o;
  assign answer = wb_ack_o || wb_err_o;

  always_ff @(posedge clk_wb or negedge rst_wb_n) begin
    if (!rst_wb_n) open_q <= '0;
    else if (!wb_cyc_i) open_q <= '0;
    else open_q <= open_q + CNT_W'(accept) - CNT_W'(answer);
  end

  // no request is taken while the Wishbone side is in reset
  a_stall_in_reset :
  assert property (@(posedge clk_wb) !rst_wb_n |-> wb_stall_o);

  a_ack_xor_err :
  assert property (@(posedge clk_wb) disable iff (!rst_wb_n) !(wb_ack_o && wb_err_o));

  // an answer while cyc is high always belongs to a request of this cycle
  a_no_unrequested_answer :
  assert property (@(posedge clk_wb) disable iff (!rst_wb_n) (wb_cyc_i && answer) |-> open_q != '0);

  a_req_fifo_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (req_vld_o && !req_rdy_i) |=> (req_vld_o && $stable(
      req_o
  )));

  a_rsp_fifo_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rsp_vld_i && !rsp_rdy_o) |=> (rsp_vld_i && $stable(
      rsp_i
  )));

endmodule

bind km_host_wb km_host_wb_chk u_km_host_wb_chk (
    .clk_wb    (clk_wb),
    .rst_wb_n  (rst_wb_n),
    .wb_cyc_i  (wb_cyc_i),
    .wb_stb_i  (wb_stb_i),
    .wb_stall_o(wb_stall_o),
    .wb_ack_o  (wb_ack_o),
    .wb_err_o  (wb_err_o),
    .clk       (clk),
    .rst_n     (rst_n),
    .req_vld_o (req_vld_o),
    .req_rdy_i (req_rdy_i),
    .req_o     (req_o),
    .rsp_vld_i (rsp_vld_i),
    .rsp_rdy_o (rsp_rdy_o),
    .rsp_i     (rsp_i)
);
