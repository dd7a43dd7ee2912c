// Next IN of km_tt_sched in the SM role: its dispatch is known from the integration cycle long
// before the sync engine hands its slot over, so it counts in front of the TT guards like a held
// PCF until that slot is held. Output: the held PCFs one cycle later plus the next IN on top.
module km_sch_next_in
  import km_pkg::*;
  import km_sch_pkg::*;
#(
    parameter int CH = 0,
    parameter int HELD_N = 4
) (
    input  logic                  clk,
    input  logic                  rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // broadcast structs: a few fields used here
    input  km_regs_t              host_all_regs_i,
    input  km_time_t              time_all_time_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  tcmp_t                 now_i,
    input  logic                  head_pcf_i,       // held head is a PCF
    input  tcmp_t                 head_t_i,
    input  logic                  pop_i,            // the held head leaves
    input  logic     [HELD_N-1:0] held_pcf_vld_i,
    input  tcmp_t    [HELD_N-1:0] held_pcf_t_i,
    output logic     [  HELD_N:0] pcf_vld_o,        // [HELD_N]: the next IN, not yet held
    output tcmp_t    [  HELD_N:0] pcf_t_o,
    output logic                  chg_o             // the next IN changed: guards settle
);

  // The engine sends IN in every integration cycle while synchronized as SM; counting one that is
  // not sent only holds lower frames back.
  logic  on;
  logic  on_q;
  logic  on_d_q;
  tcmp_t this_t_q;  // ic_start + sm_dispatch, as km_sync_tx computes the slot
  tcmp_t dur_q;
  tcmp_t this_d_q;
  tcmp_t next_t_q;  // the next cycle's IN
  logic  passed_q;  // this cycle's IN time has passed
  logic  head_this_q;  // the held head is this cycle's IN
  logic  popped_q;  // this cycle's IN has left the held list for the line
  logic  in_vld_q;
  tcmp_t in_t_q;

  assign on = host_all_regs_i.en && host_all_regs_i.ch_en[CH] &&
              (host_all_regs_i.role == KM_ROLE_SM) && time_all_time_i.ic_valid &&
              time_all_time_i.sync_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      on_q        <= 1'b0;
      on_d_q      <= 1'b0;
      this_t_q    <= '0;
      dur_q       <= '0;
      this_d_q    <= '0;
      next_t_q    <= '0;
      passed_q    <= 1'b0;
      head_this_q <= 1'b0;
      popped_q    <= 1'b0;
      in_vld_q    <= 1'b0;
      in_t_q      <= '0;
    end else begin
      on_q        <= on;
      this_t_q    <= time_all_time_i.ic_start[TCMP_W-1:0] + tcmp_t'(host_all_regs_i.sm_dispatch);
      dur_q       <= tcmp_t'(host_all_regs_i.ic_dur);
      // flags below refer to this_d_q
      on_d_q      <= on_q;
      this_d_q    <= this_t_q;
      next_t_q    <= this_t_q + dur_q;
      passed_q    <= t_ge(now_i, this_t_q);
      head_this_q <= head_pcf_i && (head_t_i == this_t_q);
      if (this_t_q != this_d_q) begin
        popped_q <= 1'b0;
      end else if (pop_i && head_this_q) begin
        popped_q <= 1'b1;
      end
      in_vld_q <= on_d_q;
      in_t_q   <= (passed_q || popped_q) ? next_t_q : this_d_q;
    end
  end

  // Held list and next IN leave together, so the IN is never counted twice: not while its slot
  // is held, and not after it left (popped moves it on in step with the list).
  logic             dup;
  logic  [HELD_N:0] pcf_vld_q;
  tcmp_t [HELD_N:0] pcf_t_q;
  logic             chg_q;

  always_comb begin
    dup = 1'b0;
    for (int i = 0; i < HELD_N; i++) begin
      dup = dup || (held_pcf_vld_i[i] && (held_pcf_t_i[i] == in_t_q));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pcf_vld_q <= '0;
      pcf_t_q   <= '0;
      chg_q     <= 1'b0;
    end else begin
      pcf_vld_q <= {in_vld_q && !dup, held_pcf_vld_i};
      pcf_t_q   <= {in_t_q, held_pcf_t_i};
      chg_q     <= ((in_vld_q && !dup) != pcf_vld_q[HELD_N]) || (in_t_q != pcf_t_q[HELD_N]);
    end
  end

  assign pcf_vld_o = pcf_vld_q;
  assign pcf_t_o   = pcf_t_q;
  assign chg_o     = chg_q;

endmodule
