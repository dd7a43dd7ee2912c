// Held-frame list of km_tt_sched: staged TT frames and PCF slots, kept sorted on insert by
// dispatch time with TT before PCF on equal times [T4]; summaries of the earliest TT guards.
module km_sch_held
  import km_pkg::*;
#(
    parameter int HELD_N = 4
) (
    input logic clk,
    input logic rst_n,
    input logic ins_vld_i,
    input km_sch_pkg::held_t ins_i,
    input logic pop_i,  // the head leaves for the MAC
    output logic [$clog2(HELD_N+1)-1:0] cnt_o,
    output logic head_vld_o,
    output km_sch_pkg::held_t head_o,
    // earliest free-by time per guard kind, one cycle behind the list; PCFs guard nothing
    output logic g_res_vld_o,  // reservation guard: next TT RESERVE
    output km_sch_pkg::tcmp_t g_res_t_o,
    output logic g_pre_vld_o,  // preemption: next TT PREEMPT
    output km_sch_pkg::tcmp_t g_pre_t_o,
    output logic g_all_vld_o,  // any TT: guard of a restarting frame [T8]
    output km_sch_pkg::tcmp_t g_all_t_o,
    // PCF entries, one cycle behind the list: their line time comes before a later guard
    output logic [HELD_N-1:0] pcf_vld_o,
    output km_sch_pkg::tcmp_t [HELD_N-1:0] pcf_t_o,
    // per bank: a TT entry of that bank is held (the release of a retired bank waits for it)
    output logic [1:0] tt_bank_o
);

  import km_sch_pkg::*;

  localparam int CNT_W = $clog2(HELD_N + 1);

  held_t [HELD_N-1:0] ent_q;
  logic  [HELD_N-1:0] vld_q;
  held_t [  HELD_N:0] ent_sh;  // after the pop, one spare slot on top
  logic  [  HELD_N:0] vld_sh;
  logic  [  HELD_N:0] ahead_sh;  // entry goes out before the new one
  logic  [HELD_N-1:0] ahead;
  held_t [HELD_N-1:0] ent_nxt;
  logic  [HELD_N-1:0] vld_nxt;
  logic  [ CNT_W-1:0] cnt_q;

  // Compares run on the list before the pop and are shifted with it, so they do not wait for it.
  for (genvar i = 0; i < HELD_N; i++) begin : g_cmp
    assign ahead[i] = vld_q[i] && !held_precedes(ins_i, ent_q[i]);
  end

  always_comb begin
    ent_sh   = '0;
    vld_sh   = '0;
    ahead_sh = '0;
    for (int i = 0; i < HELD_N; i++) begin
      if (pop_i) begin
        if (i + 1 < HELD_N) begin
          ent_sh[i]   = ent_q[i+1];
          vld_sh[i]   = vld_q[i+1];
          ahead_sh[i] = ahead[i+1];
        end
      end else begin
        ent_sh[i]   = ent_q[i];
        vld_sh[i]   = vld_q[i];
        ahead_sh[i] = ahead[i];
      end
    end
    for (int i = 0; i < HELD_N; i++) begin
      if (!ins_vld_i || ahead_sh[i]) begin
        ent_nxt[i] = ent_sh[i];
        vld_nxt[i] = vld_sh[i];
      end else if (i == 0 || ahead_sh[i-1]) begin
        ent_nxt[i] = ins_i;
        vld_nxt[i] = 1'b1;
      end else begin
        ent_nxt[i] = ent_sh[i-1];
        vld_nxt[i] = vld_sh[i-1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_q <= '0;
      vld_q <= '0;
      cnt_q <= '0;
    end else if (ins_vld_i || pop_i) begin
      ent_q <= ent_nxt;
      vld_q <= vld_nxt;
      cnt_q <= cnt_q + CNT_W'(ins_vld_i) - CNT_W'(pop_i && vld_q[0]);
    end
  end

  assign cnt_o      = cnt_q;
  assign head_vld_o = vld_q[0];
  assign head_o     = ent_q[0];

  // ---------------------------------------------------------------- guard summaries
  logic  g_res_vld;
  logic  g_pre_vld;
  logic  g_all_vld;
  tcmp_t g_res_t;
  tcmp_t g_pre_t;
  tcmp_t g_all_t;
  logic  g_res_vld_q;
  logic  g_pre_vld_q;
  logic  g_all_vld_q;
  tcmp_t g_res_t_q;
  tcmp_t g_pre_t_q;
  tcmp_t g_all_t_q;

  // The list is sorted and free-by times rise along a table, so the first TT entry's is the
  // earliest; at a commit the old bank's entries are due and leave before the new cycle.
  always_comb begin
    g_res_vld = 1'b0;
    g_pre_vld = 1'b0;
    g_res_t   = '0;
    g_pre_t   = '0;
    g_all_vld = 1'b0;
    g_all_t   = '0;
    for (int i = HELD_N - 1; i >= 0; i--) begin
      if (vld_q[i] && !ent_q[i].is_pcf) begin
        g_all_vld = 1'b1;
        g_all_t   = ent_q[i].t;
      end
      if (vld_q[i] && !ent_q[i].is_pcf && ent_q[i].res.vld) begin
        g_res_vld = 1'b1;
        g_res_t   = ent_q[i].res.t;
      end
      if (vld_q[i] && !ent_q[i].is_pcf && ent_q[i].pre.vld) begin
        g_pre_vld = 1'b1;
        g_pre_t   = ent_q[i].pre.t;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g_res_vld_q <= 1'b0;
      g_pre_vld_q <= 1'b0;
      g_all_vld_q <= 1'b0;
      g_res_t_q   <= '0;
      g_pre_t_q   <= '0;
      g_all_t_q   <= '0;
    end else begin
      g_res_vld_q <= g_res_vld;
      g_pre_vld_q <= g_pre_vld;
      g_all_vld_q <= g_all_vld;
      g_res_t_q   <= g_res_t;
      g_pre_t_q   <= g_pre_t;
      g_all_t_q   <= g_all_t;
    end
  end

  assign g_res_vld_o = g_res_vld_q;
  assign g_res_t_o   = g_res_t_q;
  assign g_pre_vld_o = g_pre_vld_q;
  assign g_pre_t_o   = g_pre_t_q;
  assign g_all_vld_o = g_all_vld_q;
  assign g_all_t_o   = g_all_t_q;

  logic  [HELD_N-1:0] pcf_vld_q;
  tcmp_t [HELD_N-1:0] pcf_t_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pcf_vld_q <= '0;
      pcf_t_q   <= '0;
    end else begin
      for (int i = 0; i < HELD_N; i++) begin
        pcf_vld_q[i] <= vld_q[i] && ent_q[i].is_pcf;
        pcf_t_q[i]   <= ent_q[i].t;
      end
    end
  end

  assign pcf_vld_o = pcf_vld_q;
  assign pcf_t_o   = pcf_t_q;

  always_comb begin
    tt_bank_o = '0;
    for (int i = 0; i < HELD_N; i++) begin
      if (vld_q[i] && !ent_q[i].is_pcf) begin
        tt_bank_o[ent_q[i].bank] = 1'b1;
      end
    end
  end

endmodule
