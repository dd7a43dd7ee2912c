// SymbiYosys harness for km_host_commit: free registers, time, table-bus answers, shadow rates
// and settle_busy, under the register file's refusals.
module km_host_commit_fv_top
  import km_pkg::*;
  import km_host_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input km_regs_t              regs_i,
    input km_time_t              time_i,
    input logic                  bank_we_i,
    input logic                  bank_wdata_i,
    input km_rate_e [NUM_CH-1:0] rate_shadow_i,
    input logic                  tb_rdy_i,
    input logic                  tb_done_i,
    input logic                  tb_timeout_i,
    input logic     [      31:0] tb_rdata_i,
    input logic                  settle_busy_i,
    input logic                  old_busy_i
);

  logic              tb_vld_o;
  km_tb_rd_t         tb_o;
  km_bank_t          bank_o;
  logic              shadow_locked_o;
  km_commit_status_t status_o;
  km_irq_src_t       irq_o;

  // Reset in the first cycle; after that reset may come at any time.
  logic              init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  m_reset_first :
  assume property (@(posedge clk) !init_q || !rst_n);

  km_host_commit u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .regs_i         (regs_i),
      .time_i         (time_i),
      .bank_we_i      (bank_we_i),
      .bank_wdata_i   (bank_wdata_i),
      .rate_shadow_i  (rate_shadow_i),
      .tb_vld_o       (tb_vld_o),
      .tb_rdy_i       (tb_rdy_i),
      .tb_o           (tb_o),
      .tb_done_i      (tb_done_i),
      .tb_timeout_i   (tb_timeout_i),
      .tb_rdata_i     (tb_rdata_i),
      .settle_busy_i  (settle_busy_i),
      .old_busy_i     (old_busy_i),
      .bank_o         (bank_o),
      .shadow_locked_o(shadow_locked_o),
      .status_o       (status_o),
      .irq_o          (irq_o)
  );

  km_host_commit_fv u_fv (
      .clk            (clk),
      .rst_n          (rst_n),
      .regs_i         (regs_i),
      .time_i         (time_i),
      .bank_we_i      (bank_we_i),
      .bank_wdata_i   (bank_wdata_i),
      .settle_busy_i  (settle_busy_i),
      .old_busy_i     (old_busy_i),
      .bank_o         (bank_o),
      .shadow_locked_o(shadow_locked_o),
      .status_o       (status_o),
      .irq_o          (irq_o),
      .swap_q         (u_dut.u_seq.swap_q),
      .recheck_q      (u_dut.u_seq.recheck_q),
      .trans_end_q    (u_dut.u_seq.trans_end_q),
      .trans_over_q   (u_dut.u_seq.trans_over_q),
      .trans_state    (u_dut.u_seq.trans_i)
  );

endmodule
