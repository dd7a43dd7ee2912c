// Wishbone B4 pipelined slave front end on clk_wb: requests and responses cross to clk_core
// through two async FIFOs; responses of abandoned cycles are dropped; irq into clk_wb.
module km_host_wb
  import km_pkg::*;
  import km_host_pkg::*;
(
    input  logic                        clk_wb,
    input  logic                        rst_wb_n,
    input  logic                        wb_cyc_i,
    input  logic                        wb_stb_i,
    input  logic                        wb_we_i,
    input  logic         [WB_ADR_W-1:0] wb_adr_i,
    input  logic         [        31:0] wb_dat_i,
    input  logic         [         3:0] wb_sel_i,
    output logic         [        31:0] wb_dat_o,
    output logic                        wb_ack_o,
    output logic                        wb_err_o,
    output logic                        wb_stall_o,
    output logic                        irq_o,
    // clk_core side
    input  logic                        clk,
    input  logic                        rst_n,
    output logic                        req_vld_o,
    input  logic                        req_rdy_i,
    output km_host_req_t                req_o,
    input  logic                        rsp_vld_i,
    output logic                        rsp_rdy_o,
    input  km_host_rsp_t                rsp_i,
    input  logic                        irq_core_i
);

  localparam int FIFO_DEPTH_LOG2 = 3;
  localparam int FILL_W = FIFO_DEPTH_LOG2 + 1;
  // requests in flight: both FIFOs plus the two core-side stages
  localparam int PEND_W = FIFO_DEPTH_LOG2 + 3;
  localparam int REQ_W = $bits(km_host_req_t);
  localparam int RSP_W = $bits(km_host_rsp_t);

  logic                      req_wready;
  logic                      accept;
  km_host_req_t              req_wdata;
  logic                      rsp_rvalid;
  km_host_rsp_t              rsp_rdata;
  logic                      deliver;
  logic         [PEND_W-1:0] pending_q;
  logic         [PEND_W-1:0] pending_nxt;
  logic         [PEND_W-1:0] stale_q;
  logic         [PEND_W-1:0] stale_nxt;
  logic                      ack_q;
  logic                      err_q;
  logic         [      31:0] dat_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // fill levels are not needed: full and empty flags pace both sides
  logic         [FILL_W-1:0] req_wfill;
  logic         [FILL_W-1:0] req_rfill;
  logic         [FILL_W-1:0] rsp_wfill;
  logic         [FILL_W-1:0] rsp_rfill;
  /* verilator lint_on UNUSEDSIGNAL */

  // STALL is high while the Wishbone reset is held (and the cycle after), so no request is
  // taken by a FIFO in reset
  logic                      out_of_reset_q;

  always_ff @(posedge clk_wb or negedge rst_wb_n) begin
    if (!rst_wb_n) out_of_reset_q <= 1'b0;
    else out_of_reset_q <= 1'b1;
  end

  // the reset term keeps STALL high from the reset's first cycle, whatever the flop held before
  assign wb_stall_o      = !req_wready || !out_of_reset_q || !rst_wb_n;
  assign accept          = wb_cyc_i && wb_stb_i && req_wready && out_of_reset_q;
  assign req_wdata.we    = wb_we_i;
  assign req_wdata.adr   = wb_adr_i;
  assign req_wdata.wdata = wb_dat_i;
  assign req_wdata.sel   = wb_sel_i;

  km_async_fifo #(
      .WIDTH     (REQ_W),
      .DEPTH_LOG2(FIFO_DEPTH_LOG2)
  ) u_req_fifo (
      .wclk  (clk_wb),
      .wrst_n(rst_wb_n),
      .wvalid(accept),
      .wready(req_wready),
      .wdata (req_wdata),
      .wfill (req_wfill),
      .rclk  (clk),
      .rrst_n(rst_n),
      .rvalid(req_vld_o),
      .rready(req_rdy_i),
      .rdata (req_o),
      .rfill (req_rfill)
  );

  km_async_fifo #(
      .WIDTH     (RSP_W),
      .DEPTH_LOG2(FIFO_DEPTH_LOG2)
  ) u_rsp_fifo (
      .wclk  (clk),
      .wrst_n(rst_n),
      .wvalid(rsp_vld_i),
      .wready(rsp_rdy_o),
      .wdata (rsp_i),
      .wfill (rsp_wfill),
      .rclk  (clk_wb),
      .rrst_n(rst_wb_n),
      .rvalid(rsp_rvalid),
      .rready(1'b1),
      .rdata (rsp_rdata),
      .rfill (rsp_rfill)
  );

  // Responses come back in order. Once cyc drops, everything still in flight belongs to the
  // abandoned cycle and is drained without an ack, even if a new cycle starts meanwhile.
  assign pending_nxt = pending_q + PEND_W'(accept) - PEND_W'(rsp_rvalid);
  assign deliver     = rsp_rvalid && wb_cyc_i && stale_q == '0;

  always_comb begin
    if (!wb_cyc_i) stale_nxt = pending_nxt;
    else if (rsp_rvalid && stale_q != '0) stale_nxt = stale_q - PEND_W'(1);
    else stale_nxt = stale_q;
  end

  always_ff @(posedge clk_wb or negedge rst_wb_n) begin
    if (!rst_wb_n) pending_q <= '0;
    else if (accept || rsp_rvalid) pending_q <= pending_nxt;
  end

  always_ff @(posedge clk_wb or negedge rst_wb_n) begin
    if (!rst_wb_n) stale_q <= '0;
    else if (stale_nxt != stale_q) stale_q <= stale_nxt;
  end

  always_ff @(posedge clk_wb or negedge rst_wb_n) begin
    if (!rst_wb_n) begin
      ack_q <= 1'b0;
      err_q <= 1'b0;
    end else if (deliver || ack_q || err_q) begin
      ack_q <= deliver && !rsp_rdata.err;
      err_q <= deliver && rsp_rdata.err;
    end
  end

  always_ff @(posedge clk_wb or negedge rst_wb_n) begin
    if (!rst_wb_n) dat_q <= '0;
    else if (deliver) dat_q <= rsp_rdata.rdata;
  end

  assign wb_ack_o = ack_q;
  assign wb_err_o = err_q;
  assign wb_dat_o = dat_q;

  km_sync_2ff #(
      .WIDTH    (1),
      .RESET_VAL(1'b0)
  ) u_irq_sync (
      .clk  (clk_wb),
      .rst_n(rst_wb_n),
      .d    (irq_core_i),
      .q    (irq_o)
  );

endmodule
