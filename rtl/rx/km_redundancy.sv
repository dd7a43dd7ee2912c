// Redundancy manager: merge of all channels, first-valid-wins or deliver-all per VL, delivery
// into the RX queues by class.
module km_redundancy
  import km_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  km_regs_t                  host_all_regs_i,
    input  km_bank_t                  host_all_bank_i,
    input  km_time_t                  time_all_time_i,
    input  km_tbus_req_t              host_all_tbus_i,
    output km_tbus_rsp_t              red_host_tbus_o,
    input  logic         [NUM_CH-1:0] ing_red_vld_i,
    output logic         [NUM_CH-1:0] red_ing_rdy_o,
    input  km_rxdesc_t   [NUM_CH-1:0] ing_red_i,
    output logic                      red_buf_vld_o,
    input  logic                      buf_red_rdy_i,
    output km_rxdeliv_t               red_buf_o,
    output km_vl_evt_t                red_sta_vlevt_o
);

  localparam int OUT_DEPTH = 8;
  localparam int OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int PIPE = 5;  // rs, r1..r4 between acceptance and the output FIFO
  localparam int SN_W = 8;
  localparam int SN_CYCLE = 255;  // SN runs 1..255, then 1 again
  localparam int SN_AHEAD_MAX = 127;
  // Expiry sweep: one state read per SWEEP_GAP cycles; deadlines 2^38 ns (275 s) past expire,
  // well before the wrap-safe compare aliases at 2^39.
  localparam int SWEEP_GAP = 16;

  typedef logic [TCMP_W-1:0] tcmp_t;

  typedef struct packed {
    km_vl_id_t       tag;
    logic [SN_W-1:0] last_sn;
    tcmp_t           last_deadline;  // last delivery + SKEW_MAX
    logic            zero_vld;
    tcmp_t           zero_deadline;  // last delivery of SN 0 + SKEW_MAX
  } red_state_t;

  localparam int STATE_W = $bits(red_state_t);

  // ---------------------------------------------------------------- r0: merge
  // Lowest channel first [T10]. A descriptor waits while one of its VL is in rs..r4, so the
  // state read sees every earlier update of that VL without forwarding. The granted descriptor
  // is registered (rs) before the table and state lookups.
  logic       [   NUM_CH-1:0] blocked;
  logic       [   NUM_CH-1:0] grant;
  logic                       accept;
  km_rxdesc_t                 sel_desc;
  logic                       tbus_rd_busy;
  logic       [     PIPE-1:0] pipe_vld_q;
  logic       [     PIPE-1:0] pipe_vl_state_q;  // stage holds a VL frame (touches the state)
  km_vl_idx_t [     PIPE-1:0] pipe_vl_q;
  logic       [OUT_CNT_W-1:0] out_count;
  logic                       room;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      blocked[c] = 1'b0;
      for (int p = 0; p < PIPE; p++) begin
        if (pipe_vld_q[p] && pipe_vl_state_q[p] && (pipe_vl_q[p] == ing_red_i[c].vl)
            && (ing_red_i[c].cls != KM_CLS_BE)) begin
          blocked[c] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    int in_flight;
    in_flight = 0;
    for (int p = 0; p < PIPE; p++) in_flight += int'(pipe_vld_q[p]);
    room = (int'(out_count) + in_flight) < OUT_DEPTH;
  end

  always_comb begin
    grant = '0;
    for (int c = NUM_CH - 1; c >= 0; c--) begin
      if (ing_red_vld_i[c] && !blocked[c]) grant = NUM_CH'(1) << c;
    end
    if (!room || tbus_rd_busy) grant = '0;
  end

  assign accept = |grant;
  assign red_ing_rdy_o = grant;

  always_comb begin
    sel_desc = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      if (grant[c]) sel_desc = ing_red_i[c];
    end
  end

  logic sel_is_vl;
  assign sel_is_vl = sel_desc.cls != KM_CLS_BE;

  // ---------------------------------------------------------------- rs: selected descriptor
  logic       rs_vld_q;
  km_rxdesc_t rs_desc_q;
  logic       rs_is_vl;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rs_vld_q <= 1'b0;
    else rs_vld_q <= accept;
  end

  always_ff @(posedge clk) begin
    if (accept) rs_desc_q <= sel_desc;
  end

  assign rs_is_vl = rs_vld_q && (rs_desc_q.cls != KM_CLS_BE);

  // pipeline occupancy and VL of every stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_vld_q      <= '0;
      pipe_vl_state_q <= '0;
      pipe_vl_q       <= '0;
    end else begin
      pipe_vld_q      <= {pipe_vld_q[PIPE-2:0], accept};
      pipe_vl_state_q <= {pipe_vl_state_q[PIPE-2:0], accept && sel_is_vl};
      pipe_vl_q       <= {pipe_vl_q[PIPE-2:0], sel_desc.vl};
    end
  end

  // ---------------------------------------------------------------- VL fields and state
  logic       [      31:0] skew_max_r1;
  logic       [      31:0] skew_max_old_r1;
  logic                    old_vld_r1;
  logic                    deliver_all_r1;
  red_state_t              state_rdata_r1;
  logic       [NUM_VL-1:0] state_valid_q;  // fresh after reset without relying on RAM contents
  // a deadline long past compares as past; each flag clears when its deadline is written
  logic       [NUM_VL-1:0] last_expired_q;
  logic       [NUM_VL-1:0] zero_expired_q;
  logic                    state_zero_wen;  // delivery of SN 0: zero_deadline written
  logic                    state_ren;
  logic                    sweep_ren;
  km_vl_idx_t              sweep_idx;
  logic                    state_wen;
  km_vl_idx_t              state_waddr;
  red_state_t              state_wdata;

  km_red_vltab u_vltab (
      .clk           (clk),
      .rst_n         (rst_n),
      .bank_active_i (host_all_bank_i.active),
      .transition_i  (host_all_bank_i.transition),
      .tbus_req_i    (host_all_tbus_i),
      .tbus_rsp_o    (red_host_tbus_o),
      .tbus_rd_busy_o(tbus_rd_busy),
      .lookup_vld_i  (rs_is_vl),
      .lookup_idx_i  (rs_desc_q.vl),
      .skew_max_o    (skew_max_r1),
      .skew_max_old_o(skew_max_old_r1),
      .old_vld_o     (old_vld_r1),
      .deliver_all_o (deliver_all_r1)
  );

  assign state_ren = rs_is_vl;

  km_ram_1r1w #(
      .DEPTH(NUM_VL),
      .WIDTH(STATE_W)
  ) u_state_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .wen  (state_wen),
      .waddr(state_waddr),
      .wdata(state_wdata),
      .wmask('1),
      .ren  (state_ren || sweep_ren),
      .raddr(state_ren ? rs_desc_q.vl : sweep_idx),
      .rdata(state_rdata_r1)
  );

  // ---------------------------------------------------------------- r1: RAM outputs
  km_rxdesc_t r1_desc_q;
  logic       r1_seen_q;
  logic       r1_last_expired_q;
  logic       r1_zero_expired_q;
  always_ff @(posedge clk) begin
    if (rs_vld_q) begin
      r1_desc_q         <= rs_desc_q;
      r1_seen_q         <= state_valid_q[rs_desc_q.vl];
      r1_last_expired_q <= last_expired_q[rs_desc_q.vl];
      r1_zero_expired_q <= zero_expired_q[rs_desc_q.vl];
    end
  end

  // ---------------------------------------------------------------- r2: registered RAM data
  km_rxdesc_t        r2_desc_q;
  logic              r2_seen_q;
  logic              r2_last_expired_q;
  logic              r2_zero_expired_q;
  red_state_t        r2_state_q;
  logic       [31:0] r2_skew_q;
  logic       [31:0] r2_skew_old_q;
  logic              r2_old_vld_q;
  logic              r2_deliver_all_q;
  always_ff @(posedge clk) begin
    if (pipe_vld_q[1]) begin
      r2_desc_q         <= r1_desc_q;
      r2_seen_q         <= r1_seen_q;
      r2_last_expired_q <= r1_last_expired_q;
      r2_zero_expired_q <= r1_zero_expired_q;
      r2_state_q        <= state_rdata_r1;
      r2_skew_q         <= skew_max_r1;
      r2_skew_old_q     <= skew_max_old_r1;
      r2_old_vld_q      <= old_vld_r1;
      r2_deliver_all_q  <= deliver_all_r1;
    end
  end

  // ---------------------------------------------------------------- r3: compares
  tcmp_t          t_r2;
  logic           fresh_r2;
  logic           zero_dup_r2;
  logic           late_r2;
  logic           ahead_r2;
  logic  [SN_W:0] sn_dist_r2;
  logic           old_skew_r2;

  assign t_r2 = r2_desc_q.sfd_ns[TCMP_W-1:0];
  // Fresh is this unit's own per-VL state (reset or another VL ID): the first copy of a VL is
  // delivered once, not once per channel, so the ingress per-channel fresh flag does not count.
  assign fresh_r2 = !r2_seen_q || (r2_state_q.tag != r2_desc_q.vl_id);
  // an expired deadline compares as past
  assign zero_dup_r2 = r2_state_q.zero_vld && !r2_zero_expired_q && km_time_ge(
      km_ns_t'(r2_state_q.zero_deadline), km_ns_t'(t_r2)
  );
  assign late_r2 = r2_last_expired_q || !km_time_ge(
      km_ns_t'(r2_state_q.last_deadline), km_ns_t'(t_r2)
  );
  assign sn_dist_r2 = (r2_desc_q.sn > r2_state_q.last_sn)
      ? (SN_W + 1)'(r2_desc_q.sn - r2_state_q.last_sn)
      : (SN_W + 1)'(r2_desc_q.sn) + (SN_W + 1)'(SN_CYCLE) - (SN_W + 1)'(r2_state_q.last_sn);
  assign ahead_r2 = (sn_dist_r2 >= (SN_W + 1)'(1)) && (sn_dist_r2 <= (SN_W + 1)'(SN_AHEAD_MAX));
  // During transition either bank delivers: the smaller SKEW_MAX sets the deadlines [S1]
  assign old_skew_r2 = r2_old_vld_q && (r2_skew_old_q < r2_skew_q);

  km_rxdesc_t r3_desc_q;
  red_state_t r3_state_q;
  logic       r3_fresh_q;
  logic       r3_zero_dup_q;
  logic       r3_late_q;
  logic       r3_ahead_q;
  logic       r3_deliver_all_q;
  tcmp_t      r3_deadline_act_q;
  tcmp_t      r3_deadline_old_q;
  logic       r3_old_skew_q;
  tcmp_t      r3_deadline;

  always_ff @(posedge clk) begin
    if (pipe_vld_q[2]) begin
      r3_desc_q         <= r2_desc_q;
      r3_state_q        <= r2_state_q;
      r3_fresh_q        <= fresh_r2;
      r3_zero_dup_q     <= zero_dup_r2;
      r3_late_q         <= late_r2;
      r3_ahead_q        <= ahead_r2;
      r3_deliver_all_q  <= r2_deliver_all_q;
      r3_deadline_act_q <= t_r2 + tcmp_t'(r2_skew_q);
      r3_deadline_old_q <= t_r2 + tcmp_t'(r2_skew_old_q);
      r3_old_skew_q     <= old_skew_r2;
    end
  end

  // ---------------------------------------------------------------- r4: decision, state update
  logic       r3_is_vl;
  logic       deliver_r3;
  red_state_t state_new;

  assign r3_is_vl = r3_desc_q.cls != KM_CLS_BE;
  assign r3_deadline = r3_old_skew_q ? r3_deadline_old_q : r3_deadline_act_q;

  always_comb begin
    if (!r3_is_vl || r3_deliver_all_q || r3_fresh_q) deliver_r3 = 1'b1;
    else if (r3_desc_q.sn == '0) deliver_r3 = !r3_zero_dup_q;  // SN 0: sender restart [R2]
    else deliver_r3 = r3_ahead_q || r3_late_q;
  end

  always_comb begin
    state_new = r3_state_q;
    if (deliver_r3) begin
      state_new.tag = r3_desc_q.vl_id;
      state_new.last_sn = r3_desc_q.sn;
      state_new.last_deadline = r3_deadline;
      if (r3_desc_q.sn == '0) begin
        state_new.zero_vld = 1'b1;
        state_new.zero_deadline = r3_deadline;
      end else if (r3_fresh_q) begin
        state_new.zero_vld = 1'b0;
      end
    end
  end

  assign state_wen = pipe_vld_q[3] && r3_is_vl && deliver_r3;
  assign state_waddr = r3_desc_q.vl;
  assign state_zero_wen = state_wen && (r3_desc_q.sn == '0);
  assign state_wdata = state_new;

  // ---------------------------------------------------------------- expiry sweep
  // Reads when r0 leaves the port free; time 0 is the last delivery's deadline, time 1 the SN-0
  // deadline (valid only once an SN 0 was delivered).
  logic       [1:0] sweep_mark;
  km_vl_idx_t       sweep_vl;
  logic             sweep_last_set;
  logic             sweep_zero_set;

  km_vl_expiry #(
      .NUM_T    (2),
      .SWEEP_GAP(SWEEP_GAP)
  ) u_expiry (
      .clk       (clk),
      .rst_n     (rst_n),
      .now_i     (time_all_time_i.ns[TCMP_W-1:0]),
      .busy_i    (state_ren),
      .ren_o     (sweep_ren),
      .idx_o     (sweep_idx),
      .time_vld_i({state_rdata_r1.zero_vld, 1'b1}),
      .time_i    ({state_rdata_r1.zero_deadline, state_rdata_r1.last_deadline}),
      .wr_i      ({state_zero_wen, state_wen}),
      .wr_vl_i   (state_waddr),
      .mark_o    (sweep_mark),
      .mark_vl_o (sweep_vl)
  );

  assign sweep_last_set = sweep_mark[0] && state_valid_q[sweep_vl];
  assign sweep_zero_set = sweep_mark[1] && state_valid_q[sweep_vl];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_valid_q  <= '0;
      last_expired_q <= '0;
      zero_expired_q <= '0;
    end else begin
      if (state_wen) begin
        state_valid_q[state_waddr]  <= 1'b1;
        last_expired_q[state_waddr] <= 1'b0;
      end
      if (state_zero_wen) zero_expired_q[state_waddr] <= 1'b0;
      if (sweep_last_set) last_expired_q[sweep_vl] <= 1'b1;
      if (sweep_zero_set) zero_expired_q[sweep_vl] <= 1'b1;
    end
  end

  logic        r4_vld_q;
  km_rxdeliv_t r4_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r4_vld_q        <= 1'b0;
      red_sta_vlevt_o <= '0;
    end else begin
      r4_vld_q <= pipe_vld_q[3];
      red_sta_vlevt_o <= '{
          vld: pipe_vld_q[3] && !deliver_r3,
          ctr: KM_VC_REDUNDANT,
          vl: r3_desc_q.vl
      };
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_vld_q[3]) r4_q <= '{keep: deliver_r3, desc: r3_desc_q};
  end

  // ---------------------------------------------------------------- output FIFO
  logic out_not_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  logic out_full;  // checker only: the credit check keeps the FIFO from overflowing
  /* verilator lint_on UNUSEDSIGNAL */

  km_fifo_sync #(
      .WIDTH($bits(km_rxdeliv_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (r4_vld_q),
      .push_data(r4_q),
      .pop      (red_buf_vld_o && buf_red_rdy_i),
      .not_empty(out_not_empty),
      .full     (out_full),
      .count    (out_count),
      .head     (red_buf_o)
  );

  assign red_buf_vld_o = out_not_empty;

  // Registers are not needed: skew and flags come from the VL table, frame times from the
  // descriptors; local time only ages the state.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{host_all_regs_i, time_all_time_i, host_all_bank_i};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
