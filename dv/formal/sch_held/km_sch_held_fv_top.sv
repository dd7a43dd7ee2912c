// SymbiYosys harness for km_sch_held: free inserts and pops under the scheduler's contract.
module km_sch_held_fv_top
  import km_pkg::*;
  import km_sch_pkg::*;
#(
    parameter  int HELD_N = 4,
    localparam int CNT_W  = $clog2(HELD_N + 1)
) (
    input logic  clk,
    input logic  rst_n,
    input logic  ins_vld_i,
    input held_t ins_i,
    input logic  pop_i
);

  logic  [ CNT_W-1:0] cnt_o;
  logic               head_vld_o;
  held_t              head_o;
  logic               g_res_vld_o;
  tcmp_t              g_res_t_o;
  logic               g_pre_vld_o;
  tcmp_t              g_pre_t_o;
  logic               g_all_vld_o;
  tcmp_t              g_all_t_o;
  logic  [HELD_N-1:0] pcf_vld_o;
  tcmp_t [HELD_N-1:0] pcf_t_o;

  // Free constants: never reset, never written, so the solver picks them once.
  tcmp_t              win_base_q;
  held_t              watch_q;
  always_ff @(posedge clk) begin
    win_base_q <= win_base_q;
    watch_q    <= watch_q;
  end

  // Reset in the first cycle; after that reset may come at any time.
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  m_reset_first :
  assume property (@(posedge clk) !init_q || !rst_n);

  km_sch_held #(
      .HELD_N(HELD_N)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .ins_vld_i  (ins_vld_i),
      .ins_i      (ins_i),
      .pop_i      (pop_i),
      .cnt_o      (cnt_o),
      .head_vld_o (head_vld_o),
      .head_o     (head_o),
      .g_res_vld_o(g_res_vld_o),
      .g_res_t_o  (g_res_t_o),
      .g_pre_vld_o(g_pre_vld_o),
      .g_pre_t_o  (g_pre_t_o),
      .g_all_vld_o(g_all_vld_o),
      .g_all_t_o  (g_all_t_o),
      .pcf_vld_o  (pcf_vld_o),
      .pcf_t_o    (pcf_t_o)
  );

  km_sch_held_fv #(
      .HELD_N(HELD_N)
  ) u_fv (
      .clk        (clk),
      .rst_n      (rst_n),
      .win_base   (win_base_q),
      .watch      (watch_q),
      .ins_vld_i  (ins_vld_i),
      .ins_i      (ins_i),
      .pop_i      (pop_i),
      .cnt_o      (cnt_o),
      .head_vld_o (head_vld_o),
      .head_o     (head_o),
      .g_res_vld_o(g_res_vld_o),
      .g_res_t_o  (g_res_t_o),
      .g_pre_vld_o(g_pre_vld_o),
      .g_pre_t_o  (g_pre_t_o),
      .g_all_vld_o(g_all_vld_o),
      .g_all_t_o  (g_all_t_o),
      .pcf_vld_o  (pcf_vld_o),
      .pcf_t_o    (pcf_t_o),
      .ent_q      (u_dut.ent_q),
      .vld_q      (u_dut.vld_q)
  );

endmodule
