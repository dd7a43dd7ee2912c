// Per-channel ingress filter: buffer write with reservation, parse to PCF, VL or BE, VL lookup,
// MFS, acceptance windows, GCRA policing, SN integrity, station filter, verdict at eop.
module km_ingress
  import km_pkg::*;
#(
    parameter int CH = 0
) (
    input  logic            clk,
    input  logic            rst_n,
    input  km_regs_t        host_all_regs_i,
    input  km_bank_t        host_all_bank_i,
    input  km_rate_e        host_ing_rate_i,     // port rate, active bank
    input  km_time_t        time_all_time_i,
    input  km_tbus_req_t    host_all_tbus_i,
    output km_tbus_rsp_t    ing_host_tbus_o,
    // from the receive MAC
    input  logic            rxm_ing_vld_i,
    input  km_rxmac_t       rxm_ing_i,
    // buffer RX writer
    output logic            ing_buf_rsv_vld_o,
    output km_rxw_rsv_t     ing_buf_rsv_o,
    input  logic            buf_ing_rsv_ack_i,
    input  km_rxw_rsv_rsp_t buf_ing_rsv_rsp_i,
    output logic            ing_buf_wr_vld_o,
    output km_beat_t        ing_buf_wr_o,
    output logic            ing_buf_fin_vld_o,
    output km_rxw_fin_t     ing_buf_fin_o,
    // to the redundancy manager
    output logic            ing_red_vld_o,
    input  logic            red_ing_rdy_i,
    output km_rxdesc_t      ing_red_o,
    // to the sync engine
    output logic            ing_sync_pcf_vld_o,
    output km_pcf_rx_t      ing_sync_pcf_o,
    // statistics
    output km_port_evt_t    ing_sta_evt_o,
    output km_vl_evt_t      ing_sta_vlevt_o
);

  import km_ing_pkg::*;

  localparam int BEAT_DEPTH = 32;  // covers the reservation wait and the verdict at 10G
  localparam int FRAME_DEPTH = 4;
  localparam int BEAT_CNT_W = $clog2(BEAT_DEPTH + 1);
  localparam int BEAT_IDX_W = 3;  // beat number, saturating: PCF fields sit in beats 1-4
  localparam logic [47:0] BROADCAST = 48'hFFFF_FFFF_FFFF;

  // destination as a 48-bit number, first byte on the wire most significant
  function automatic logic [47:0] dest_of(logic [63:0] data);
    logic [47:0] d;
    for (int i = 0; i < 6; i++) d[8*(5-i)+:8] = data[8*i+:8];
    return d;
  endfunction

  function automatic km_len_t beat_bytes(logic eop, logic [2:0] empty);
    return eop ? km_len_t'(BEAT_BYTES - int'(empty)) : km_len_t'(BEAT_BYTES);
  endfunction

  // ---------------------------------------------------------------- s0: input register, classify
  logic             s0_vld_q;
  km_rxmac_t        s0_q;
  logic      [47:0] dest_s0;
  logic             is_ct_s0;
  logic             is_pcf_s0;
  logic             be_pass_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s0_vld_q <= 1'b0;
    else s0_vld_q <= rxm_ing_vld_i;
  end

  always_ff @(posedge clk) begin
    if (rxm_ing_vld_i) s0_q <= rxm_ing_i;
  end

  assign dest_s0 = dest_of(s0_q.beat.data);
  assign is_ct_s0 = dest_s0[47:16] == host_all_regs_i.ct_marker;
  assign is_pcf_s0 = is_ct_s0 && (dest_s0[15:0] == host_all_regs_i.pcf_vl_id);
  assign be_pass_s0 = (dest_s0 == host_all_regs_i.station_mac) || (dest_s0 == BROADCAST)
      || host_all_regs_i.be_promisc;

  logic lookup_vld_s0;
  assign lookup_vld_s0 = s0_vld_q && s0_q.beat.sop && is_ct_s0 && !is_pcf_s0;

  // ---------------------------------------------------------------- s1
  logic      s1_vld_q;
  km_rxmac_t s1_q;
  logic      s1_is_ct_q;
  logic      s1_is_pcf_q;
  logic      s1_be_pass_q;
  km_vl_id_t s1_vl_id_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s1_vld_q <= 1'b0;
    else s1_vld_q <= s0_vld_q;
  end

  always_ff @(posedge clk) begin
    if (s0_vld_q) begin
      s1_q         <= s0_q;
      s1_is_ct_q   <= is_ct_s0;
      s1_is_pcf_q  <= is_pcf_s0;
      s1_be_pass_q <= be_pass_s0;
      s1_vl_id_q   <= dest_s0[15:0];
    end
  end

  // ---------------------------------------------------------------- s2: frame stage
  logic      s2_vld_q;
  km_rxmac_t s2_q;
  logic      s2_is_ct_q;
  logic      s2_is_pcf_q;
  logic      s2_be_pass_q;
  km_vl_id_t s2_vl_id_q;
  ing_vl_t   vl_s2;
  ing_vl_t   vl_old_s2;
  logic      win_hit_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s2_vld_q <= 1'b0;
    else s2_vld_q <= s1_vld_q;
  end

  always_ff @(posedge clk) begin
    if (s1_vld_q) begin
      s2_q         <= s1_q;
      s2_is_ct_q   <= s1_is_ct_q;
      s2_is_pcf_q  <= s1_is_pcf_q;
      s2_be_pass_q <= s1_be_pass_q;
      s2_vl_id_q   <= s1_vl_id_q;
    end
  end

  logic sop_s2;
  logic eop_s2;
  assign sop_s2 = s2_vld_q && s2_q.beat.sop;
  assign eop_s2 = s2_vld_q && s2_q.beat.eop;

  // classification at sop; during transition the old bank's entry is looked up too [S1]
  ing_vl_t [  NUM_RULE-1:0] bank_vl_s2;
  logic    [  NUM_RULE-1:0] rule_ok_s2;
  logic    [  NUM_RULE-1:0] rule_tt_s2;
  logic                     vl_ok_s2;
  logic                     unknown_vl_s2;
  logic                     be_ok_s2;
  logic                     addr_drop_s2;
  logic                     want_buf_s2;
  logic                     admit_s2;
  logic                     nobuf_sop_s2;
  logic                     win_take_s2;
  logic    [BEAT_CNT_W-1:0] beat_free;
  logic                     frame_room;

  assign bank_vl_s2[RULE_ACT] = vl_s2;
  assign bank_vl_s2[RULE_OLD] = vl_old_s2;

  for (genvar r = 0; r < NUM_RULE; r++) begin : g_rule
    assign rule_ok_s2[r] = s2_is_ct_q && !s2_is_pcf_q && bank_vl_s2[r].valid
        && bank_vl_s2[r].rx_en && (bank_vl_s2[r].vl_id == s2_vl_id_q)
        && ((bank_vl_s2[r].cls == KM_CLS_TT) || (bank_vl_s2[r].cls == KM_CLS_RC));
    assign rule_tt_s2[r] = rule_ok_s2[r] && (bank_vl_s2[r].cls == KM_CLS_TT);
  end

  assign vl_ok_s2 = |rule_ok_s2;
  assign unknown_vl_s2 = sop_s2 && s2_is_ct_q && !s2_is_pcf_q && !vl_ok_s2;
  assign be_ok_s2 = !s2_is_ct_q && s2_be_pass_q;
  assign addr_drop_s2 = sop_s2 && !s2_is_ct_q && !s2_be_pass_q;
  assign want_buf_s2 = sop_s2 && (vl_ok_s2 || be_ok_s2);
  // room for this beat and the eop beat, and for the verdict
  assign admit_s2 = want_buf_s2 && (beat_free >= BEAT_CNT_W'(2)) && frame_room;
  assign nobuf_sop_s2 = want_buf_s2 && !admit_s2;
  assign win_take_s2 = sop_s2 && (|rule_tt_s2) && time_all_time_i.cc_valid;

  // frame context, held from sop to eop
  ing_ctx_t                 ctx_sop;
  ing_ctx_t                 ctx_q;
  ing_ctx_t                 ctx_s2;
  logic                     buffered_q;
  logic                     is_pcf_q;
  logic                     trunc_q;
  logic                     buffered_s2;
  logic                     is_pcf_s2;
  logic                     trunc_s2;

  ing_rule_t [NUM_RULE-1:0] rule_s2;
  km_class_e                cls_s2;

  always_comb begin
    for (int r = 0; r < NUM_RULE; r++) begin
      rule_s2[r] = '{
          ok: rule_ok_s2[r],
          cls: bank_vl_s2[r].cls,
          integrity: bank_vl_s2[r].integrity,
          mfs: bank_vl_s2[r].mfs,
          mcfl: bank_vl_s2[r].mcfl,
          bag: bank_vl_s2[r].bag,
          t_plus_jit: s2_q.sfd_ns[TCMP_W-1:0] + ing_tcmp_t'(bank_vl_s2[r].jitter_tol)
      };
    end
  end

  always_comb begin
    if (rule_ok_s2[RULE_ACT]) cls_s2 = vl_s2.cls;
    else if (rule_ok_s2[RULE_OLD]) cls_s2 = vl_old_s2.cls;
    else cls_s2 = KM_CLS_BE;
  end

  assign ctx_sop = '{
          is_vl: vl_ok_s2,
          cls: cls_s2,
          vl: s2_vl_id_q[VL_W-1:0],
          vl_id: s2_vl_id_q,
          rule: rule_s2,
          win_ok: win_take_s2 && win_hit_s2,
          sfd_ns: s2_q.sfd_ns
      };
  assign ctx_s2 = sop_s2 ? ctx_sop : ctx_q;
  assign buffered_s2 = sop_s2 ? admit_s2 : buffered_q;
  assign is_pcf_s2 = sop_s2 ? s2_is_pcf_q : is_pcf_q;

  // beat FIFO push: keep a slot for the eop beat so a frame always ends in the FIFO
  logic beat_push;
  logic beat_lost;
  assign beat_push = s2_vld_q && buffered_s2
      && (s2_q.beat.sop || s2_q.beat.eop || (beat_free >= BEAT_CNT_W'(2)));
  assign beat_lost = s2_vld_q && buffered_s2 && !beat_push;
  assign trunc_s2 = (sop_s2 ? 1'b0 : trunc_q) || beat_lost;

  // byte count and beat number
  km_len_t                  len_q;
  km_len_t                  len_s2;
  logic    [BEAT_IDX_W-1:0] beat_idx_q;
  logic    [BEAT_IDX_W-1:0] beat_idx_s2;
  assign len_s2 = (sop_s2 ? '0 : len_q) + beat_bytes(s2_q.beat.eop, s2_q.beat.empty);
  assign beat_idx_s2 = sop_s2 ? '0 : beat_idx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffered_q <= 1'b0;
      is_pcf_q   <= 1'b0;
      trunc_q    <= 1'b0;
      len_q      <= '0;
      beat_idx_q <= '0;
    end else if (s2_vld_q) begin
      buffered_q <= buffered_s2 && !eop_s2;
      is_pcf_q   <= is_pcf_s2 && !eop_s2;
      trunc_q    <= trunc_s2;
      len_q      <= len_s2;
      beat_idx_q <= (beat_idx_s2 == '1) ? beat_idx_s2 : beat_idx_s2 + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (sop_s2) ctx_q <= ctx_sop;
  end

  // SN: last stored byte of the frame
  logic [7:0] sn_s2;
  assign sn_s2 = s2_q.beat.data[8*(BEAT_BYTES-1-int'(s2_q.beat.empty))+:8];

  logic mac_err_s2;
  assign mac_err_s2 = s2_q.fcs_err || s2_q.runt || s2_q.oversize || s2_q.phy_err;

  ing_eof_t eof_s2;
  logic     eof_vld_s2;
  assign eof_vld_s2 = eop_s2 && buffered_s2;
  assign eof_s2 = '{ctx: ctx_s2, len: len_s2, sn: sn_s2, mac_err: mac_err_s2, trunc: trunc_s2};

  // ---------------------------------------------------------------- VL fields
  km_tbus_rsp_t vltab_rsp;
  km_tbus_rsp_t acc_rsp;

  km_ing_vltab #(
      .CH(CH)
  ) u_vltab (
      .clk            (clk),
      .rst_n          (rst_n),
      .bank_active_i  (host_all_bank_i.active),
      .transition_i   (host_all_bank_i.transition),
      .tbus_req_i     (host_all_tbus_i),
      .tbus_rsp_o     (vltab_rsp),
      .lookup_vld_i   (lookup_vld_s0),
      .lookup_idx_i   (dest_s0[VL_W-1:0]),
      .lookup_s2_o    (vl_s2),
      .lookup_old_s2_o(vl_old_s2)
  );

  // ---------------------------------------------------------------- acceptance windows
  // rate rides beside sop only; the PCF check takes the frame's own rate
  km_rate_e rate_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rate_q <= KM_RATE_10G;
    else if (sop_s2) rate_q <= s2_q.rate;
  end

  logic     nxt_vld;
  ing_win_t nxt_win;
  logic     nxt_rdy;

  km_ing_acc #(
      .CH(CH)
  ) u_acc (
      .clk          (clk),
      .rst_n        (rst_n),
      .bank_active_i(host_all_bank_i.active),
      .bank_swap_i  (host_all_bank_i.swap),
      .cc_valid_i   (time_all_time_i.cc_valid),
      .cc_pulse_i   (time_all_time_i.cc_pulse),
      .cc_start_i   (time_all_time_i.cc_start[TCMP_W-1:0]),
      .tbus_req_i   (host_all_tbus_i),
      .tbus_rsp_o   (acc_rsp),
      .nxt_vld_o    (nxt_vld),
      .nxt_o        (nxt_win),
      .nxt_rdy_i    (nxt_rdy)
  );

  km_ing_win u_win (
      .clk         (clk),
      .rst_n       (rst_n),
      .cc_valid_i  (time_all_time_i.cc_valid),
      .now_i       (time_all_time_i.ns[TCMP_W-1:0]),
      .rate_i      (host_ing_rate_i),
      .transition_i(host_all_bank_i.transition),
      .nxt_vld_i   (nxt_vld),
      .nxt_i       (nxt_win),
      .nxt_rdy_o   (nxt_rdy),
      .chk_vld_s1_i(s1_vld_q && s1_q.beat.sop),
      .chk_sfd_s1_i(s1_q.sfd_ns[TCMP_W-1:0]),
      .chk_vl_s1_i (s1_vl_id_q[VL_W-1:0]),
      .take_s2_i   (win_take_s2),
      .hit_s2_o    (win_hit_s2)
  );

  assign ing_host_tbus_o = '{
          ack: vltab_rsp.ack | acc_rsp.ack,
          rdata: vltab_rsp.rdata | acc_rsp.rdata
      };

  // ---------------------------------------------------------------- PCF
  logic pcf_drop;

  km_ing_pcf #(
      .CH(CH)
  ) u_pcf (
      .clk        (clk),
      .rst_n      (rst_n),
      .beat_vld_i (s2_vld_q),
      .beat_data_i(s2_q.beat.data),
      .beat_eop_i (s2_q.beat.eop),
      .beat_idx_i (beat_idx_s2),
      .is_pcf_i   (is_pcf_s2),
      .len_i      (len_s2),
      .mac_err_i  (mac_err_s2),
      .sfd_ns_i   (ctx_s2.sfd_ns),
      .rate_i     (rate_q),
      .pcf_vld_o  (ing_sync_pcf_vld_o),
      .pcf_o      (ing_sync_pcf_o),
      .pcf_drop_o (pcf_drop)
  );

  // ---------------------------------------------------------------- verdict and buffer writer
  logic         verdict_vld;
  ing_verdict_t verdict;

  km_ing_check u_check (
      .clk          (clk),
      .rst_n        (rst_n),
      .now_i        (time_all_time_i.ns[TCMP_W-1:0]),
      .eof_vld_i    (eof_vld_s2),
      .eof_i        (eof_s2),
      .verdict_vld_o(verdict_vld),
      .verdict_o    (verdict)
  );

  logic       wr_no_buffer;
  ing_fbeat_t fbeat_s2;
  assign fbeat_s2 = '{beat: s2_q.beat, cls: ctx_s2.cls};

  km_ing_wr #(
      .CH         (CH),
      .BEAT_DEPTH (BEAT_DEPTH),
      .FRAME_DEPTH(FRAME_DEPTH)
  ) u_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .admit_i      (admit_s2),
      .beat_push_i  (beat_push),
      .beat_i       (fbeat_s2),
      .beat_free_o  (beat_free),
      .frame_room_o (frame_room),
      .verdict_vld_i(verdict_vld),
      .verdict_i    (verdict),
      .rsv_vld_o    (ing_buf_rsv_vld_o),
      .rsv_o        (ing_buf_rsv_o),
      .rsv_ack_i    (buf_ing_rsv_ack_i),
      .rsv_rsp_i    (buf_ing_rsv_rsp_i),
      .wr_vld_o     (ing_buf_wr_vld_o),
      .wr_o         (ing_buf_wr_o),
      .fin_vld_o    (ing_buf_fin_vld_o),
      .fin_o        (ing_buf_fin_o),
      .red_vld_o    (ing_red_vld_o),
      .red_rdy_i    (red_ing_rdy_i),
      .red_o        (ing_red_o),
      .no_buffer_o  (wr_no_buffer),
      .vlevt_o      (ing_sta_vlevt_o)
  );

  // Fields of the broadcast structs this unit does not use
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{host_all_regs_i, host_all_bank_i, time_all_time_i};
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------- port events
  // Drops decided at sop are counted at eop, and not for a frame with a MAC error: the MAC
  // counts that one [one counter per frame].
  logic unknown_vl_q;
  logic addr_drop_q;
  logic nobuf_sop_q;
  logic unknown_vl_eop;
  logic addr_drop_eop;
  logic nobuf_sop_eop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unknown_vl_q <= 1'b0;
      addr_drop_q  <= 1'b0;
      nobuf_sop_q  <= 1'b0;
    end else if (sop_s2 || eop_s2) begin
      unknown_vl_q <= unknown_vl_s2 && !eop_s2;
      addr_drop_q  <= addr_drop_s2 && !eop_s2;
      nobuf_sop_q  <= nobuf_sop_s2 && !eop_s2;
    end
  end

  assign unknown_vl_eop = eop_s2 && !mac_err_s2 && (sop_s2 ? unknown_vl_s2 : unknown_vl_q);
  assign addr_drop_eop  = eop_s2 && !mac_err_s2 && (sop_s2 ? addr_drop_s2 : addr_drop_q);
  assign nobuf_sop_eop  = eop_s2 && !mac_err_s2 && (sop_s2 ? nobuf_sop_s2 : nobuf_sop_q);

  // Two no_buffer sources can meet in one cycle: the second is sent the cycle after.
  logic [1:0] nobuf_pend_q;
  logic [1:0] nobuf_in;
  assign nobuf_in = 2'(nobuf_sop_eop) + 2'(wr_no_buffer);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nobuf_pend_q  <= '0;
      ing_sta_evt_o <= '0;
    end else begin
      nobuf_pend_q <= nobuf_pend_q + nobuf_in - 2'((nobuf_pend_q + nobuf_in) != '0);
      ing_sta_evt_o <= '0;
      ing_sta_evt_o.no_buffer <= (nobuf_pend_q + nobuf_in) != '0;
      ing_sta_evt_o.unknown_vl <= unknown_vl_eop;
      ing_sta_evt_o.addr_drop <= addr_drop_eop;
      ing_sta_evt_o.pcf_drop <= pcf_drop;
    end
  end

endmodule
