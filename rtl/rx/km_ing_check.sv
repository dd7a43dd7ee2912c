// Ingress verdict pipeline: MFS, acceptance window, GCRA policing and SN integrity per VL on this
// channel; receive state (tag, PSN, policing base) in RAM, fresh after reset or on a tag
// mismatch [R2]. During transition the old bank's rules are checked beside the active ones.
module km_ing_check
  import km_pkg::*;
  import km_ing_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  ing_tcmp_t    now_i,          // local time, ns[TCMP_W-1:0]
    input  logic         eof_vld_i,      // frame stage eop of a buffered frame
    input  ing_eof_t     eof_i,
    output logic         verdict_vld_o,
    output ing_verdict_t verdict_o
);

  localparam int SN_W = 8;
  localparam int SN_CYCLE = 255;  // SN runs 1..255, then 1 again; 0 marks a sender restart
  // One sweep read per SWEEP_GAP cycles: a pass takes SWEEP_GAP * NUM_VL cycles (33 us flight)
  localparam int SWEEP_GAP = 16;

  // Policing base B: t + JIT_r >= B + BAG_r passes rule set r, so a BAG change applies at once.
  typedef struct packed {
    km_vl_id_t       tag;
    logic [SN_W-1:0] psn;
    ing_tcmp_t       base;
  } rx_state_t;

  localparam int STATE_W = $bits(rx_state_t);

  // ---------------------------------------------------------------- c0: state read
  logic       state_ren;  // frame path, has the read port
  logic       sweep_ren;  // expiry sweep, free cycles only
  km_vl_idx_t sweep_idx;
  km_vl_idx_t state_raddr;
  rx_state_t  state_rdata;
  assign state_ren   = eof_vld_i && eof_i.ctx.is_vl;
  assign state_raddr = state_ren ? eof_i.ctx.vl : sweep_idx;

  // ---------------------------------------------------------------- c1: RAM data, t - BAG terms
  logic                     c1_vld_q;
  ing_eof_t                 c1_q;
  logic      [NUM_RULE-1:0] c1_mfs_fail_q;
  logic      [  NUM_VL-1:0] state_valid_q;  // fresh after reset, RAM not trusted
  logic      [  NUM_VL-1:0] expired_q;  // base long past: compares as past
  logic                     c2_vld_q;
  ing_eof_t                 c2_q;
  logic      [NUM_RULE-1:0] c2_mfs_fail_q;
  logic                     c2_seen_q;
  logic                     c2_expired_q;
  km_vl_id_t                c2_tag_q;
  logic      [    SN_W-1:0] c2_psn_q;
  ing_tcmp_t                c2_base_q;
  ing_tcmp_t [NUM_RULE-1:0] c2_jit_bag_q;  // t + JIT_r - BAG_r: passes if >= B
  ing_tcmp_t [NUM_RULE-1:0] c2_t_bag_q;  // t - BAG_r: t is the new base if >= B

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c1_vld_q <= 1'b0;
      c2_vld_q <= 1'b0;
    end else begin
      c1_vld_q <= eof_vld_i;
      c2_vld_q <= c1_vld_q;
    end
  end

  // datapath, qualified by the valid bits
  always_ff @(posedge clk) begin
    if (eof_vld_i) begin
      c1_q <= eof_i;
      // MFS counts destination through FCS [R11]
      for (int r = 0; r < NUM_RULE; r++) begin
        c1_mfs_fail_q[r] <= ({1'b0, eof_i.len} + (LEN_W + 1)'(4)) > {1'b0, eof_i.ctx.rule[r].mfs};
      end
    end
    if (c1_vld_q) begin
      c2_q          <= c1_q;
      c2_mfs_fail_q <= c1_mfs_fail_q;
      c2_seen_q     <= state_valid_q[c1_q.ctx.vl];
      c2_expired_q  <= expired_q[c1_q.ctx.vl];
      c2_tag_q      <= state_rdata.tag;
      c2_psn_q      <= state_rdata.psn;
      c2_base_q     <= state_rdata.base;
      for (int r = 0; r < NUM_RULE; r++) begin
        c2_jit_bag_q[r] <= c1_q.ctx.rule[r].t_plus_jit - ing_tcmp_t'(c1_q.ctx.rule[r].bag);
        c2_t_bag_q[r]   <= c1_q.ctx.sfd_ns[TCMP_W-1:0] - ing_tcmp_t'(c1_q.ctx.rule[r].bag);
      end
    end
  end

  // ---------------------------------------------------------------- c2: compares per rule set
  logic                     fresh;
  logic                     history;  // policing history: not fresh, base not expired
  logic      [NUM_RULE-1:0] t_ge_due;
  logic      [NUM_RULE-1:0] bag_ok;
  logic      [NUM_RULE-1:0] sn_ok;
  logic      [      SN_W:0] sn_dist;
  ing_tcmp_t                t_sfd;
  ing_tcmp_t [NUM_RULE-1:0] due;  // B + BAG_r
  ing_tcmp_t [NUM_RULE-1:0] base_next;
  assign t_sfd = c2_q.ctx.sfd_ns[TCMP_W-1:0];
  assign fresh = !c2_seen_q || (c2_tag_q != c2_q.ctx.vl_id);
  assign history = !fresh && !c2_expired_q;
  // distance from PSN to SN in the 1..255 cycle
  assign sn_dist = (c2_q.sn > c2_psn_q) ? (SN_W + 1)'(c2_q.sn - c2_psn_q)
      : (SN_W + 1)'(c2_q.sn) + (SN_W + 1)'(SN_CYCLE) - (SN_W + 1)'(c2_psn_q);

  for (genvar r = 0; r < NUM_RULE; r++) begin : g_cmp
    // GCRA on the base: t + jitter_tol >= B + BAG [R6], BAG moved to the frame side
    assign bag_ok[r] = !history || km_time_ge(km_ns_t'(c2_jit_bag_q[r]), km_ns_t'(c2_base_q));
    assign t_ge_due[r] = km_time_ge(km_ns_t'(c2_t_bag_q[r]), km_ns_t'(c2_base_q));
    assign due[r] = c2_base_q + ing_tcmp_t'(c2_q.ctx.rule[r].bag);
    // base if this set passes: max(t, B + BAG); no history gives t
    assign base_next[r] = (!history || t_ge_due[r]) ? t_sfd : due[r];
    assign sn_ok[r] = !c2_q.ctx.rule[r].integrity || fresh || (c2_q.sn == '0)
        || ((sn_dist >= (SN_W + 1)'(1))
        && (sn_dist <= (SN_W + 1)'(c2_q.ctx.rule[r].mcfl) + 1'b1));
  end

  logic                     c3_vld_q;
  ing_eof_t                 c3_q;
  logic      [NUM_RULE-1:0] c3_mfs_fail_q;
  logic      [NUM_RULE-1:0] c3_bag_ok_q;
  logic      [NUM_RULE-1:0] c3_sn_ok_q;
  logic                     c3_fresh_q;
  ing_tcmp_t [NUM_RULE-1:0] c3_base_q;
  ing_tcmp_t                c3_base_old_q;  // kept by a refused frame

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) c3_vld_q <= 1'b0;
    else c3_vld_q <= c2_vld_q;
  end

  always_ff @(posedge clk) begin
    if (c2_vld_q) begin
      c3_q          <= c2_q;
      c3_mfs_fail_q <= c2_mfs_fail_q;
      c3_bag_ok_q   <= bag_ok;
      c3_sn_ok_q    <= sn_ok;
      c3_fresh_q    <= fresh;
      c3_base_q     <= base_next;
      c3_base_old_q <= c2_base_q;
    end
  end

  // ---------------------------------------------------------------- c3: reasons, verdict
  // A frame passes if either rule set passes; a refusal reports the active set's reason when
  // the active bank knows the VL, else the old bank's.
  ing_reason_e [NUM_RULE-1:0] rule_reason;
  logic        [NUM_RULE-1:0] rule_pass;
  ing_reason_e                reason;
  logic                       pass_act;

  always_comb begin
    for (int r = 0; r < NUM_RULE; r++) begin
      if (c3_mfs_fail_q[r]) rule_reason[r] = ING_MFS;
      else if ((c3_q.ctx.rule[r].cls == KM_CLS_TT) && !c3_q.ctx.win_ok) rule_reason[r] = ING_TT;
      else if ((c3_q.ctx.rule[r].cls == KM_CLS_RC) && !c3_bag_ok_q[r]) rule_reason[r] = ING_BAG;
      else if (!c3_sn_ok_q[r]) rule_reason[r] = ING_SN;
      else rule_reason[r] = ING_OK;
      rule_pass[r] = c3_q.ctx.rule[r].ok && (rule_reason[r] == ING_OK);
    end
  end

  assign pass_act = rule_pass[RULE_ACT];

  always_comb begin
    if (c3_q.mac_err) reason = ING_MAC_ERR;
    else if (c3_q.trunc) reason = ING_NOBUF;
    else if (!c3_q.ctx.is_vl || (|rule_pass)) reason = ING_OK;
    else if (c3_q.ctx.rule[RULE_ACT].ok) reason = rule_reason[RULE_ACT];
    else reason = rule_reason[RULE_OLD];
  end

  // ---------------------------------------------------------------- c4: verdict and state update
  logic                    c4_vld_q;
  ing_verdict_t            c4_q;
  logic                    c4_upd_q;  // accepted: tag, PSN and base
  logic                    c4_psn_upd_q;  // refused with state: PSN only, integrity resyncs
  km_vl_idx_t              c4_vl_q;
  km_vl_id_t               c4_tag_q;
  logic         [SN_W-1:0] c4_sn_q;
  ing_tcmp_t               c4_base_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c4_vld_q     <= 1'b0;
      c4_upd_q     <= 1'b0;
      c4_psn_upd_q <= 1'b0;
    end else begin
      c4_vld_q <= c3_vld_q;
      c4_upd_q <= c3_vld_q && c3_q.ctx.is_vl && (reason == ING_OK);
      c4_psn_upd_q <= c3_vld_q && c3_q.ctx.is_vl && !c3_fresh_q
          && (reason != ING_OK) && (reason != ING_MAC_ERR);
    end
  end

  always_ff @(posedge clk) begin
    if (c3_vld_q) begin
      c4_q <= '{
          reason: reason,
          is_vl: c3_q.ctx.is_vl,
          cls: c3_q.ctx.cls,
          vl: c3_q.ctx.vl,
          vl_id: c3_q.ctx.vl_id,
          len: c3_q.len,
          sn: c3_q.sn,
          sfd_ns: c3_q.ctx.sfd_ns,
          fresh: c3_fresh_q
      };
      c4_vl_q <= c3_q.ctx.vl;
      c4_tag_q <= c3_q.ctx.vl_id;
      c4_sn_q <= c3_q.sn;
      // policing state is not banked: the base advances by the BAG of the set that passed
      if (reason != ING_OK) c4_base_q <= c3_base_old_q;
      else if (pass_act) c4_base_q <= c3_base_q[RULE_ACT];
      else c4_base_q <= c3_base_q[RULE_OLD];
    end
  end

  assign verdict_vld_o = c4_vld_q;
  assign verdict_o = c4_q;

  // Write back one cycle after the verdict. Checked frames are at least 8 beats apart on the
  // frame stage, longer than this read-to-write distance, so no forwarding is needed.
  rx_state_t state_wdata;
  assign state_wdata = '{tag: c4_tag_q, psn: c4_sn_q, base: c4_base_q};

  // ---------------------------------------------------------------- expiry sweep
  // Reads in cycles the frame path leaves free (it waits at most one: frame reads are 8 cycles
  // apart). Only policing uses the flag; SN state is kept.
  logic       sweep_mark;
  km_vl_idx_t sweep_vl;
  logic       sweep_set;

  km_vl_expiry #(
      .NUM_T    (1),
      .SWEEP_GAP(SWEEP_GAP)
  ) u_expiry (
      .clk       (clk),
      .rst_n     (rst_n),
      .now_i     (now_i),
      .busy_i    (state_ren),
      .ren_o     (sweep_ren),
      .idx_o     (sweep_idx),
      .time_vld_i(1'b1),
      .time_i    (state_rdata.base),
      .wr_i      (c4_upd_q),
      .wr_vl_i   (c4_vl_q),
      .mark_o    (sweep_mark),
      .mark_vl_o (sweep_vl)
  );

  assign sweep_set = sweep_mark && state_valid_q[sweep_vl];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_valid_q <= '0;
      expired_q     <= '0;
    end else begin
      if (c4_upd_q) begin
        state_valid_q[c4_vl_q] <= 1'b1;
        expired_q[c4_vl_q]     <= 1'b0;
      end
      if (sweep_set) expired_q[sweep_vl] <= 1'b1;
    end
  end

  km_ram_1r1w #(
      .DEPTH(NUM_VL),
      .WIDTH(STATE_W)
  ) u_state_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .wen  (c4_upd_q || c4_psn_upd_q),
      .waddr(c4_vl_q),
      .wdata(state_wdata),
      .wmask('1),
      .ren  (state_ren || sweep_ren),
      .raddr(state_raddr),
      .rdata(state_rdata)
  );

endmodule
