// Assertions for km_sync_engine: permanence queue sorted with one entry per channel and type,
// no overflow, held PCFs not overwritten, slot valid/ready stability. Simulation and lint only.
/* verilator lint_off UNUSEDSIGNAL */  // a checker looks at parts of the structs it is given
module km_sync_engine_chk
  import km_pkg::*;
  import km_sync_pkg::*;
#(
    localparam int DEPTH = 3 * NUM_CH
) (
    input logic                      clk,
    input logic                      rst_n,
    input km_regs_t                  regs,
    input logic         [NUM_CH-1:0] slot_vld,
    input logic         [NUM_CH-1:0] slot_rdy,
    input km_pcf_slot_t [NUM_CH-1:0] slot,
    input km_tbus_rsp_t              tbus_rsp,
    input logic         [ DEPTH-1:0] q_vld,
    input sync_pcf_t    [ DEPTH-1:0] q_ent,
    input logic                      q_insert,
    input logic         [NUM_CH-1:0] acc_vld,
    input logic         [NUM_CH-1:0] acc_rdy,
    input logic         [NUM_CH-1:0] pcf_rx
);

  logic chk_rst;
  assign chk_rst = !rst_n;

  logic sorted;
  logic unique_key;
  logic compact;
  always_comb begin
    sorted = 1'b1;
    unique_key = 1'b1;
    compact = 1'b1;
    for (int i = 0; i + 1 < DEPTH; i++) begin
      if (q_vld[i+1] && !q_vld[i]) compact = 1'b0;
      if (q_vld[i+1] && q_vld[i] && !km_time_ge(q_ent[i+1].perm_ns, q_ent[i].perm_ns)) begin
        sorted = 1'b0;
      end
    end
    for (int i = 0; i < DEPTH; i++) begin
      for (int j = i + 1; j < DEPTH; j++) begin
        if (q_vld[i] && q_vld[j] && (q_ent[i].ch == q_ent[j].ch)
            && (q_ent[i].pcf_type == q_ent[j].pcf_type)) begin
          unique_key = 1'b0;
        end
      end
    end
  end

  a_q_sorted :
  assert property (@(posedge clk) disable iff (chk_rst) sorted && compact);
  a_q_unique :
  assert property (@(posedge clk) disable iff (chk_rst) unique_key);
  a_q_room :
  assert property (@(posedge clk) disable iff (chk_rst) q_insert |-> !q_vld[DEPTH-1]);
  a_tbus_zero :
  assert property (@(posedge clk) disable iff (chk_rst) (tbus_rsp.ack == '0) |-> tbus_rsp.rdata == '0);

  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
    // an accepted PCF waits at most until the queue takes it, never overwritten
    // accepted at a2, loaded into the held register two cycles later
    a_acc_hold :
    assert property (@(posedge clk) disable iff (chk_rst)
        pcf_rx[c] |-> ##2 (!acc_vld[c] || acc_rdy[c]));
    a_slot_stable :
    assert property (@(posedge clk) disable iff (chk_rst)
        slot_vld[c] && !slot_rdy[c] && regs.ch_en[c] |=> slot_vld[c] && $stable(
        slot[c]
    ));
  end

  c_q_full :
  cover property (@(posedge clk) q_vld == '1);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind km_sync_engine km_sync_engine_chk u_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .regs    (host_all_regs_i),
    .slot_vld(sync_sch_slot_vld_o),
    .slot_rdy(sch_sync_slot_rdy_i),
    .slot    (sync_sch_slot_o),
    .tbus_rsp(sync_host_tbus_o),
    .q_vld   (u_perm.vld_q),
    .q_ent   (u_perm.ent_q),
    .q_insert(u_perm.do_insert),
    .acc_vld (acc_vld),
    .acc_rdy (acc_rdy),
    .pcf_rx  (pcf_rx)
);
