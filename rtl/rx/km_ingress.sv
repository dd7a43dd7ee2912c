// Per-channel ingress filter: buffer write with reservation, parse to PCF, VL or BE, VL lookup in
// the shared table, MFS, acceptance windows, GCRA policing, SN integrity, station filter, verdict.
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
    // shared VL table: lookup at s0, answer within VLT_LAT cycles
    output km_vlt_req_t     ing_vlt_req_o,
    input  km_vlt_rsp_t     vlt_ing_rsp_i,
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
  localparam int PCF_STAGE = 2;  // PCF fields at s2, no lookup
  localparam int FRAME_STAGE = VLT_LAT;  // s0 + VLT_LAT: the lookup's answer is in the result FIFO
  localparam int RSP_DEPTH = 3;  // a third answer can land on the edge the first is popped

  // destination as a 48-bit number, first byte on the wire most significant
  function automatic logic [47:0] dest_of(logic [63:0] data);
    logic [47:0] d;
    for (int i = 0; i < 6; i++) d[8*(5-i)+:8] = data[8*i+:8];
    return d;
  endfunction

  // VL ID: the low two bytes of the destination, bytes 4-5 of the sop beat
  function automatic km_vl_id_t vl_id_of(logic [15:0] bytes_4_5);
    return {bytes_4_5[7:0], bytes_4_5[15:8]};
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

  // the lookup leaves at s0 with the bank state it saw; its fields return by the frame stage
  always_comb begin
    ing_vlt_req_o.vld        = lookup_vld_s0;
    ing_vlt_req_o.idx        = dest_s0[VL_W-1:0];
    ing_vlt_req_o.active     = host_all_bank_i.active;
    ing_vlt_req_o.transition = host_all_bank_i.transition;
  end

  // ---------------------------------------------------------------- s1 .. frame stage
  // Delay line of the beats: the frame stage waits VLT_LAT cycles for the shared table.
  logic       [FRAME_STAGE:1] stage_vld_q;
  ing_stage_t                 stage_q     [1:FRAME_STAGE];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_vld_q <= '0;
    end else begin
      stage_vld_q[1] <= s0_vld_q;
      for (int k = 2; k <= FRAME_STAGE; k++) stage_vld_q[k] <= stage_vld_q[k-1];
    end
  end

  always_ff @(posedge clk) begin
    if (s0_vld_q) begin
      stage_q[1] <= '{mac: s0_q, is_ct: is_ct_s0, is_pcf: is_pcf_s0, be_pass: be_pass_s0};
    end
    for (int k = 2; k <= FRAME_STAGE; k++) begin
      if (stage_vld_q[k-1]) stage_q[k] <= stage_q[k-1];
    end
  end

  // ---------------------------------------------------------------- PCF fields at s2
  // PCF frames need no VL lookup: their fields leave at s2 as before the shared table.
  logic                        pcf_vld_s2;
  ing_stage_t                  pcf_st_s2;
  logic                        pcf_sop_s2;
  logic                        pcf_is_pcf_q;
  logic                        pcf_is_pcf_s2;
  km_len_t                     pcf_len_q;
  km_len_t                     pcf_len_s2;
  logic       [BEAT_IDX_W-1:0] pcf_beat_idx_q;
  logic       [BEAT_IDX_W-1:0] pcf_beat_idx_s2;
  km_ns_t                      pcf_sfd_q;
  km_ns_t                      pcf_sfd_s2;
  km_rate_e                    pcf_rate_q;
  logic                        pcf_mac_err_s2;

  assign pcf_vld_s2 = stage_vld_q[PCF_STAGE];
  assign pcf_st_s2 = stage_q[PCF_STAGE];
  assign pcf_sop_s2 = pcf_vld_s2 && pcf_st_s2.mac.beat.sop;
  assign pcf_is_pcf_s2 = pcf_sop_s2 ? pcf_st_s2.is_pcf : pcf_is_pcf_q;
  assign pcf_len_s2 = (pcf_sop_s2 ? '0 : pcf_len_q) + beat_bytes(
      pcf_st_s2.mac.beat.eop, pcf_st_s2.mac.beat.empty
  );
  assign pcf_beat_idx_s2 = pcf_sop_s2 ? '0 : pcf_beat_idx_q;
  assign pcf_sfd_s2 = pcf_sop_s2 ? pcf_st_s2.mac.sfd_ns : pcf_sfd_q;
  assign pcf_mac_err_s2 = pcf_st_s2.mac.fcs_err || pcf_st_s2.mac.runt || pcf_st_s2.mac.oversize
      || pcf_st_s2.mac.phy_err;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pcf_is_pcf_q   <= 1'b0;
      pcf_len_q      <= '0;
      pcf_beat_idx_q <= '0;
      pcf_rate_q     <= KM_RATE_10G;
    end else if (pcf_vld_s2) begin
      pcf_is_pcf_q   <= pcf_is_pcf_s2 && !pcf_st_s2.mac.beat.eop;
      pcf_len_q      <= pcf_len_s2;
      pcf_beat_idx_q <= (pcf_beat_idx_s2 == '1) ? pcf_beat_idx_s2 : pcf_beat_idx_s2 + 1'b1;
      // rate rides beside sop only; the PCF check takes the frame's own rate
      if (pcf_sop_s2) pcf_rate_q <= pcf_st_s2.mac.rate;
    end
  end

  always_ff @(posedge clk) begin
    if (pcf_sop_s2) pcf_sfd_q <= pcf_st_s2.mac.sfd_ns;
  end

  logic pcf_drop;

  km_ing_pcf #(
      .CH(CH)
  ) u_pcf (
      .clk        (clk),
      .rst_n      (rst_n),
      .beat_vld_i (pcf_vld_s2),
      .beat_data_i(pcf_st_s2.mac.beat.data),
      .beat_eop_i (pcf_st_s2.mac.beat.eop),
      .beat_idx_i (pcf_beat_idx_s2),
      .is_pcf_i   (pcf_is_pcf_s2),
      .len_i      (pcf_len_s2),
      .mac_err_i  (pcf_mac_err_s2),
      .sfd_ns_i   (pcf_sfd_s2),
      .rate_i     (pcf_rate_q),
      .pcf_vld_o  (ing_sync_pcf_vld_o),
      .pcf_o      (ing_sync_pcf_o),
      .pcf_drop_o (pcf_drop)
  );

  // ---------------------------------------------------------------- VL fields: result FIFO
  // The table answers each lookup within VLT_LAT cycles; the VL sop pops its answer at the frame
  // stage (checker: never empty there). An answer that is not there reads as an unknown VL.
  localparam int RSP_W = 2 * $bits(km_vl_rx_t);

  logic                              rsp_pop;
  logic                              rsp_not_empty;
  logic                              rsp_full;
  logic    [$clog2(RSP_DEPTH+1)-1:0] rsp_count;
  logic    [              RSP_W-1:0] rsp_head;
  ing_vl_t                           vl_fs;
  ing_vl_t                           vl_old_fs;

  km_fifo_sync #(
      .WIDTH(RSP_W),
      .DEPTH(RSP_DEPTH)
  ) u_vlt_rsp (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (vlt_ing_rsp_i.vld),
      .push_data({vlt_ing_rsp_i.act, vlt_ing_rsp_i.old}),
      .pop      (rsp_pop),
      .not_empty(rsp_not_empty),
      .full     (rsp_full),
      .count    (rsp_count),
      .head     (rsp_head)
  );

  assign {vl_fs, vl_old_fs} = rsp_not_empty ? rsp_head : '0;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_rsp_count;
  assign unused_rsp_count = ^rsp_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------- frame stage
  logic       fs_vld;
  ing_stage_t fs_st;
  km_vl_id_t  vl_id_fs;
  logic       win_hit_fs;

  assign fs_vld = stage_vld_q[FRAME_STAGE];
  assign fs_st = stage_q[FRAME_STAGE];
  assign vl_id_fs = vl_id_of(fs_st.mac.beat.data[47:32]);

  logic sop_fs;
  logic eop_fs;
  assign sop_fs  = fs_vld && fs_st.mac.beat.sop;
  assign eop_fs  = fs_vld && fs_st.mac.beat.eop;
  // the sop that made the s0 lookup takes its answer
  assign rsp_pop = sop_fs && fs_st.is_ct && !fs_st.is_pcf;

  // classification at sop; during transition the old bank's entry is looked up too [S1]
  ing_vl_t [  NUM_RULE-1:0] bank_vl_fs;
  logic    [  NUM_RULE-1:0] rule_ok_fs;
  logic    [  NUM_RULE-1:0] rule_tt_fs;
  logic                     vl_ok_fs;
  logic                     unknown_vl_fs;
  logic                     be_ok_fs;
  logic                     addr_drop_fs;
  logic                     want_buf_fs;
  logic                     admit_fs;
  logic                     nobuf_sop_fs;
  logic                     win_take_fs;
  logic    [BEAT_CNT_W-1:0] beat_free;
  logic                     frame_room;

  assign bank_vl_fs[RULE_ACT] = vl_fs;
  assign bank_vl_fs[RULE_OLD] = vl_old_fs;

  for (genvar r = 0; r < NUM_RULE; r++) begin : g_rule
    assign rule_ok_fs[r] = fs_st.is_ct && !fs_st.is_pcf && bank_vl_fs[r].valid
        && bank_vl_fs[r].rx_en && (bank_vl_fs[r].vl_id == vl_id_fs)
        && ((bank_vl_fs[r].cls == KM_CLS_TT) || (bank_vl_fs[r].cls == KM_CLS_RC));
    assign rule_tt_fs[r] = rule_ok_fs[r] && (bank_vl_fs[r].cls == KM_CLS_TT);
  end

  assign vl_ok_fs = |rule_ok_fs;
  assign unknown_vl_fs = sop_fs && fs_st.is_ct && !fs_st.is_pcf && !vl_ok_fs;
  assign be_ok_fs = !fs_st.is_ct && fs_st.be_pass;
  assign addr_drop_fs = sop_fs && !fs_st.is_ct && !fs_st.be_pass;
  assign want_buf_fs = sop_fs && (vl_ok_fs || be_ok_fs);
  // room for this beat and the eop beat, and for the verdict
  assign admit_fs = want_buf_fs && (beat_free >= BEAT_CNT_W'(2)) && frame_room;
  assign nobuf_sop_fs = want_buf_fs && !admit_fs;
  assign win_take_fs = sop_fs && (|rule_tt_fs) && time_all_time_i.cc_valid;

  // frame context, held from sop to eop
  ing_ctx_t                 ctx_sop;
  ing_ctx_t                 ctx_q;
  ing_ctx_t                 ctx_fs;
  logic                     buffered_q;
  logic                     trunc_q;
  logic                     buffered_fs;
  logic                     trunc_fs;

  ing_rule_t [NUM_RULE-1:0] rule_fs;
  km_class_e                cls_fs;

  always_comb begin
    for (int r = 0; r < NUM_RULE; r++) begin
      rule_fs[r] = '{
          ok: rule_ok_fs[r],
          cls: bank_vl_fs[r].cls,
          integrity: bank_vl_fs[r].integrity,
          mfs: bank_vl_fs[r].mfs,
          mcfl: bank_vl_fs[r].mcfl,
          bag: bank_vl_fs[r].bag,
          t_plus_jit: fs_st.mac.sfd_ns[TCMP_W-1:0] + ing_tcmp_t'(bank_vl_fs[r].jitter_tol)
      };
    end
  end

  always_comb begin
    if (rule_ok_fs[RULE_ACT]) cls_fs = vl_fs.cls;
    else if (rule_ok_fs[RULE_OLD]) cls_fs = vl_old_fs.cls;
    else cls_fs = KM_CLS_BE;
  end

  assign ctx_sop = '{
          is_vl: vl_ok_fs,
          cls: cls_fs,
          vl: vl_id_fs[VL_W-1:0],
          vl_id: vl_id_fs,
          rule: rule_fs,
          win_ok: win_take_fs && win_hit_fs,
          sfd_ns: fs_st.mac.sfd_ns
      };
  assign ctx_fs = sop_fs ? ctx_sop : ctx_q;
  assign buffered_fs = sop_fs ? admit_fs : buffered_q;

  // beat FIFO push: keep a slot for the eop beat so a frame always ends in the FIFO
  logic beat_push;
  logic beat_lost;
  assign beat_push = fs_vld && buffered_fs
      && (fs_st.mac.beat.sop || fs_st.mac.beat.eop || (beat_free >= BEAT_CNT_W'(2)));
  assign beat_lost = fs_vld && buffered_fs && !beat_push;
  assign trunc_fs = (sop_fs ? 1'b0 : trunc_q) || beat_lost;

  // byte count
  km_len_t len_q;
  km_len_t len_fs;
  assign len_fs = (sop_fs ? '0 : len_q) + beat_bytes(fs_st.mac.beat.eop, fs_st.mac.beat.empty);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffered_q <= 1'b0;
      trunc_q    <= 1'b0;
      len_q      <= '0;
    end else if (fs_vld) begin
      buffered_q <= buffered_fs && !eop_fs;
      trunc_q    <= trunc_fs;
      len_q      <= len_fs;
    end
  end

  always_ff @(posedge clk) begin
    if (sop_fs) ctx_q <= ctx_sop;
  end

  // SN: last stored byte of the frame
  logic [7:0] sn_fs;
  assign sn_fs = fs_st.mac.beat.data[8*(BEAT_BYTES-1-int'(fs_st.mac.beat.empty))+:8];

  logic mac_err_fs;
  assign mac_err_fs = fs_st.mac.fcs_err || fs_st.mac.runt || fs_st.mac.oversize
      || fs_st.mac.phy_err;

  ing_eof_t eof_fs;
  logic     eof_vld_fs;
  assign eof_vld_fs = eop_fs && buffered_fs;
  assign eof_fs = '{ctx: ctx_fs, len: len_fs, sn: sn_fs, mac_err: mac_err_fs, trunc: trunc_fs};

  // ---------------------------------------------------------------- acceptance windows
  // compare in the stage before the frame stage, take in the frame stage
  logic       win_chk_vld;
  ing_stage_t win_chk_st;
  km_vl_id_t  win_chk_vl_id;
  assign win_chk_vld = stage_vld_q[FRAME_STAGE-1] && stage_q[FRAME_STAGE-1].mac.beat.sop;
  assign win_chk_st = stage_q[FRAME_STAGE-1];
  assign win_chk_vl_id = vl_id_of(win_chk_st.mac.beat.data[47:32]);

  km_tbus_rsp_t acc_rsp;
  logic         nxt_vld;
  ing_win_t     nxt_win;
  logic         nxt_rdy;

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
      .chk_vld_s1_i(win_chk_vld),
      .chk_sfd_s1_i(win_chk_st.mac.sfd_ns[TCMP_W-1:0]),
      .chk_vl_s1_i (win_chk_vl_id[VL_W-1:0]),
      .take_s2_i   (win_take_fs),
      .hit_s2_o    (win_hit_fs)
  );

  assign ing_host_tbus_o = acc_rsp;

  // ---------------------------------------------------------------- verdict and buffer writer
  logic         verdict_vld;
  ing_verdict_t verdict;

  km_ing_check u_check (
      .clk          (clk),
      .rst_n        (rst_n),
      .now_i        (time_all_time_i.ns[TCMP_W-1:0]),
      .eof_vld_i    (eof_vld_fs),
      .eof_i        (eof_fs),
      .verdict_vld_o(verdict_vld),
      .verdict_o    (verdict)
  );

  logic       wr_no_buffer;
  ing_fbeat_t fbeat_fs;
  assign fbeat_fs = '{beat: fs_st.mac.beat, cls: ctx_fs.cls};

  km_ing_wr #(
      .CH         (CH),
      .BEAT_DEPTH (BEAT_DEPTH),
      .FRAME_DEPTH(FRAME_DEPTH)
  ) u_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .admit_i      (admit_fs),
      .beat_push_i  (beat_push),
      .beat_i       (fbeat_fs),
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
  // the PCF stage and the window compare look at part of a stage's classification
  logic unused_stage;
  assign unused_stage = ^{pcf_st_s2.is_ct, pcf_st_s2.be_pass, win_chk_st, win_chk_vl_id};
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
    end else if (sop_fs || eop_fs) begin
      unknown_vl_q <= unknown_vl_fs && !eop_fs;
      addr_drop_q  <= addr_drop_fs && !eop_fs;
      nobuf_sop_q  <= nobuf_sop_fs && !eop_fs;
    end
  end

  assign unknown_vl_eop = eop_fs && !mac_err_fs && (sop_fs ? unknown_vl_fs : unknown_vl_q);
  assign addr_drop_eop  = eop_fs && !mac_err_fs && (sop_fs ? addr_drop_fs : addr_drop_q);
  assign nobuf_sop_eop  = eop_fs && !mac_err_fs && (sop_fs ? nobuf_sop_fs : nobuf_sop_q);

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
