// Transmit MAC, 64-bit: preamble and SFD, padding, FCS, IFG with DIC, abort, PAUSE timer.
module km_tx_mac
  import km_pkg::*;
#(
    parameter int CH = 0
) (
    input  logic         clk,
    input  logic         rst_n,
    input  km_regs_t     host_all_regs_i,
    input  km_rate_e     host_txm_rate_i,
    input  km_time_t     time_all_time_i,
    // frame stream from the scheduler
    input  logic         sch_txm_beat_vld_i,
    output logic         txm_sch_beat_rdy_o,
    input  km_beat_t     sch_txm_beat_i,
    input  km_txmeta_t   sch_txm_meta_i,
    input  logic         sch_txm_abort_i,
    output logic         txm_sch_paused_o,
    output logic         txm_sch_held_sop_o,   // a held frame's /S/ chunk formed
    output logic         txm_sch_sop_lane4_o,  // with it: that /S/ is on lane 4
    output logic         txm_sch_ahead_ok_o,   // a lower-class frame may be decided
    // PAUSE from the receive MAC of the same port
    input  logic         rxm_txm_pause_vld_i,
    input  km_pause_t    rxm_txm_pause_i,
    // per-frame status
    output logic         txm_all_done_vld_o,
    output km_txdone_t   txm_all_done_o,
    // PHY interface, core side
    output logic         txm_phy_vld_o,
    input  logic         phy_txm_rdy_i,
    output km_xgmii_t    txm_phy_xgmii_o,
    output km_rate_e     txm_phy_rate_o,
    output km_port_evt_t txm_sta_evt_o,
    output logic         txm_sta_diag_sent_o   // a diagnostic frame's copy has been sent
);

  import km_mac_pkg::*;

  // CH: one instance per channel, the body is the same for all;
  // host_all_regs_i: path_lat and station_mac only; time_all_time_i: ns only
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDPARAM */
  localparam int UNUSED_CH = CH;
  logic unused_inputs;
  /* verilator lint_on UNUSEDPARAM */
  assign unused_inputs = ^{host_all_regs_i, time_all_time_i};
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int SKID_DEPTH = 2;
  localparam int FRAME_CNT_W = 3;  // frames from sop accepted to framing end: at most 3
  localparam int TAIL1_IDLES = LANES - FCS_BYTES - 1;  // FCS, /T/, idles
  localparam int ABORT_IDLES = LANES - 2;  // /E/, /T/, idles

  typedef struct packed {
    km_beat_t   beat;
    km_txmeta_t meta;
  } skid_entry_t;

  // ---------------------------------------------------------------- input skid buffer
  skid_entry_t [SKID_DEPTH-1:0] skid_q;
  logic skid_wr_ptr_q;
  logic skid_rd_ptr_q;
  logic [1:0] skid_cnt_q;
  logic skid_push;
  logic skid_pop;
  logic head_vld;
  km_beat_t head_beat;
  km_txmeta_t head_meta;

  assign txm_sch_beat_rdy_o = (skid_cnt_q != 2'(SKID_DEPTH));
  assign skid_push = sch_txm_beat_vld_i && txm_sch_beat_rdy_o;
  assign head_vld = (skid_cnt_q != '0);
  assign head_beat = skid_q[skid_rd_ptr_q].beat;
  assign head_meta = skid_q[skid_rd_ptr_q].meta;

  always_ff @(posedge clk) begin
    if (skid_push) begin
      skid_q[skid_wr_ptr_q] <= '{beat: sch_txm_beat_i, meta: sch_txm_meta_i};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_wr_ptr_q <= 1'b0;
      skid_rd_ptr_q <= 1'b0;
      skid_cnt_q <= '0;
    end else begin
      if (skid_push) skid_wr_ptr_q <= !skid_wr_ptr_q;
      if (skid_pop) skid_rd_ptr_q <= !skid_rd_ptr_q;
      if (skid_push != skid_pop) skid_cnt_q <= skid_push ? skid_cnt_q + 2'd1 : skid_cnt_q - 2'd1;
    end
  end

  // ---------------------------------------------------------------- framer
  km_txfr_e fr_state_q;
  km_txfr_e fr_state_nxt;
  /* verilator lint_off UNUSEDSIGNAL */  // vl is not reported
  km_txmeta_t meta_q;
  /* verilator lint_on UNUSEDSIGNAL */
  km_len_t count_q;
  km_len_t count_nxt;
  logic [LANE_W-1:0] lane_q;
  logic [DIC_W-1:0] dic_q;
  logic [DIC_W-1:0] dic_nxt;
  km_rate_e last_rate_q;
  logic [NBYTES_W-1:0] tail2_len_q;
  logic [NBYTES_W-1:0] tail2_len_nxt;
  logic discard_q;
  logic discard_set;
  logic abort_pend_q;
  logic abort_fire;
  logic [FRAME_CNT_W-1:0] in_cnt_q;  // sops accepted
  logic [FRAME_CNT_W-1:0] in_cnt_now;  // including this cycle's
  logic [FRAME_CNT_W-1:0] fin_cnt_q;  // frames whose framing has ended (FCS or abort chunk)
  logic [FRAME_CNT_W-1:0] abort_target_q;
  logic lower_vld_q;  // the newest frame that is not held has not ended framing
  logic [FRAME_CNT_W-1:0] lower_num_q;
  logic lower_new;
  logic lower_vld_now;
  logic lower_end;
  logic [FRAME_CNT_W-1:0] lower_num_now;
  logic sop_acc;
  logic diag_q;  // the frame being framed is a diagnostic frame
  logic diag_beat0;
  logic diag_beat1;
  logic [47:0] station;
  logic fr_end;

  logic chunk_vld_q;
  km_txchunk_t chunk_q;
  km_txchunk_t chunk_nxt;
  logic chunk_load;
  logic chunk_take;
  logic slot_free;
  logic fr_pop;
  logic drop_pop;
  logic discard_pop;
  logic meta_load;
  logic rec_push;
  km_txrec_t rec_nxt;

  // data and pad chunk sizes
  logic [NBYTES_W-1:0] beat_bytes;
  logic [NBYTES_W-1:0] pad_room;
  logic [NBYTES_W-1:0] data_n;
  logic [LEN_W:0] count_plus_beat;
  logic [LEN_W:0] count_plus_lanes;
  logic short_frame;
  logic count_sat;
  logic [LANES-1:0] beat_mask;

  // start lane and deficit idle count
  logic to_lane0;
  logic [LANE_W-1:0] pre_skip;
  logic [LANE_W-1:0] pre_lane;
  logic [1:0] misalign;
  logic [NBYTES_W-1:0] dic_delete;

  km_txchunk_t pre_chunk;
  km_txchunk_t data_chunk;
  km_txchunk_t pad_chunk;
  km_txchunk_t fcs_chunk;
  km_txchunk_t abort_chunk;
  km_txchunk_t idle_chunk;
  km_txchunk_t gap_chunk;
  logic gap_flush;

  assign slot_free = !chunk_vld_q || chunk_take;

  assign beat_bytes = head_beat.eop ? NBYTES_W'(LANES) - NBYTES_W'(head_beat.empty)
                                    : NBYTES_W'(LANES);
  assign beat_mask = km_lane_mask(beat_bytes);
  assign count_plus_beat = {1'b0, count_q} + (LEN_W + 1)'(beat_bytes);
  assign count_plus_lanes = {1'b0, count_q} + (LEN_W + 1)'(LANES);
  assign pad_room = (count_plus_lanes <= (LEN_W + 1)'(MIN_PADDED)) ? NBYTES_W'(LANES)
                  : NBYTES_W'(MIN_PADDED - count_q);  // used only while count_q < MIN_PADDED
  assign short_frame = head_beat.eop && (count_plus_beat < (LEN_W + 1)'(MIN_PADDED));
  assign data_n = short_frame ? pad_room : beat_bytes;
  assign count_sat = count_plus_lanes[LEN_W];  // a frame beyond the length field stops counting

  // 10G: /S/ on lane 0 or 4, held frames too (the scheduler steps a lane-4 launch earlier);
  // rate changes and held frames at 1G/100M: lane 0; other 1G/100M frames: any lane
  assign to_lane0 = (head_meta.hold && (head_meta.rate != KM_RATE_10G))
                 || (head_meta.rate != last_rate_q);
  always_comb begin
    if (to_lane0) begin
      pre_skip = LANE_W'(0) - lane_q;
    end else if (head_meta.rate == KM_RATE_10G) begin
      pre_skip = {1'b0, 2'd0 - lane_q[1:0]};
    end else begin
      pre_skip = '0;
    end
  end

  assign pre_lane = lane_q + pre_skip;

  // DIC: delete up to 3 idles while the deficit allows, else the next /S/ inserts them
  assign misalign = lane_q[1:0] + tail2_len_q[1:0];  // lane of the ideal /S/, modulo 4
  assign dic_delete = ((meta_q.rate == KM_RATE_10G) && (misalign != 2'd0)
                       && (({1'b0, dic_q} + {1'b0, misalign}) <= 3'(DIC_MAX)))
                    ? NBYTES_W'(misalign) : '0;

  always_comb begin
    pre_chunk = '0;
    pre_chunk.kind = CK_PRE;
    pre_chunk.rate = head_meta.rate;
    pre_chunk.skip = pre_skip;
    pre_chunk.n = NBYTES_W'(LANES);
    pre_chunk.lane[0] = '{hold: head_meta.hold, sof: 1'b1, eof: 1'b0, c: 1'b1, d: XGMII_START};
    for (int i = 1; i < LANES - 1; i++) begin
      pre_chunk.lane[i] = '{hold: 1'b0, sof: 1'b0, eof: 1'b0, c: 1'b0, d: ETH_PREAMBLE};
    end
    pre_chunk.lane[LANES-1] = '{hold: 1'b0, sof: 1'b0, eof: 1'b0, c: 1'b0, d: ETH_SFD};

    data_chunk = '0;
    data_chunk.kind = CK_DATA;
    data_chunk.rate = meta_q.rate;
    data_chunk.n = data_n;
    for (int i = 0; i < LANES; i++) begin
      data_chunk.lane[i].d = beat_mask[i] ? head_beat.data[8*i+:8] : 8'h00;  // pad bytes are zero
    end

    pad_chunk = '0;
    pad_chunk.kind = CK_DATA;
    pad_chunk.rate = meta_q.rate;
    pad_chunk.n = pad_room;

    fcs_chunk = '0;
    fcs_chunk.kind = CK_FCS;
    fcs_chunk.rate = meta_q.rate;
    fcs_chunk.n = NBYTES_W'(LANES);
    for (int i = FCS_BYTES + 1; i < LANES; i++) begin
      fcs_chunk.lane[i] = TXLANE_IDLE;
    end
    fcs_chunk.lane[FCS_BYTES] = '{hold: 1'b0, sof: 1'b0, eof: 1'b1, c: 1'b1, d: XGMII_TERM};

    abort_chunk = '0;
    abort_chunk.kind = CK_ABORT;
    abort_chunk.rate = meta_q.rate;
    abort_chunk.n = NBYTES_W'(LANES);
    for (int i = 2; i < LANES; i++) begin
      abort_chunk.lane[i] = TXLANE_IDLE;
    end
    abort_chunk.lane[0] = '{hold: 1'b0, sof: 1'b0, eof: 1'b0, c: 1'b1, d: XGMII_ERROR};
    abort_chunk.lane[1] = '{hold: 1'b0, sof: 1'b0, eof: 1'b1, c: 1'b1, d: XGMII_TERM};

    idle_chunk = '0;
    idle_chunk.kind = CK_IDLE;
    idle_chunk.rate = meta_q.rate;
    idle_chunk.n = tail2_len_q - dic_delete;
    for (int i = 0; i < LANES; i++) begin
      idle_chunk.lane[i] = TXLANE_IDLE;
    end

    gap_chunk = idle_chunk;  // idles to the end of the last IFG word, at that word's rate
    gap_chunk.rate = last_rate_q;
    gap_chunk.n = NBYTES_W'(LANES) - NBYTES_W'(lane_q);
  end

  // Once the port rate differs from the last frame's, the partly idle last IFG word goes to its
  // adapter at once (the decision gate waits for it), unless a frame of that rate is next.
  assign gap_flush = (lane_q != '0) && (last_rate_q != host_txm_rate_i)
                  && !(head_vld && !discard_q && head_beat.sop && (head_meta.rate == last_rate_q));

  // Abort targets the newest frame that is not held and whose framing has not ended (its sop
  // may be accepted in the pulse cycle); it fires when the framer reaches that frame's data or
  // pad. Held frames queued behind it are not affected.
  assign sop_acc = skid_push && sch_txm_beat_i.sop;
  assign in_cnt_now = in_cnt_q + FRAME_CNT_W'(sop_acc);
  assign lower_new = sop_acc && !sch_txm_meta_i.hold;
  assign lower_end = fr_end && (fin_cnt_q + FRAME_CNT_W'(1) == lower_num_q);
  assign lower_vld_now = lower_new || (lower_vld_q && !lower_end);  // an abort as it ends: late
  assign lower_num_now = lower_new ? in_cnt_now : lower_num_q;
  assign abort_fire = abort_pend_q && ((fr_state_q == FR_DATA) || (fr_state_q == FR_PAD))
                    && (fin_cnt_q + FRAME_CNT_W'(1) == abort_target_q) && slot_free;
  assign fr_end = rec_push;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_cnt_q  <= '0;
      fin_cnt_q <= '0;
    end else begin
      in_cnt_q <= in_cnt_now;
      if (fr_end) fin_cnt_q <= fin_cnt_q + FRAME_CNT_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lower_vld_q <= 1'b0;
      lower_num_q <= '0;
    end else if (lower_new) begin
      lower_vld_q <= 1'b1;
      lower_num_q <= in_cnt_now;
    end else if (lower_end) begin
      lower_vld_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_pend_q   <= 1'b0;
      abort_target_q <= '0;
    end else if (sch_txm_abort_i && lower_vld_now) begin
      abort_pend_q   <= 1'b1;
      abort_target_q <= lower_num_now;
    end else if (abort_fire || (fr_end && (fin_cnt_q + FRAME_CNT_W'(1) == abort_target_q))) begin
      abort_pend_q <= 1'b0;  // fired, or the frame ended before it reached data
    end
  end

  always_comb begin
    fr_state_nxt = fr_state_q;
    chunk_load = 1'b0;
    chunk_nxt = pre_chunk;
    fr_pop = 1'b0;
    drop_pop = 1'b0;
    meta_load = 1'b0;
    count_nxt = count_q;
    dic_nxt = dic_q;
    tail2_len_nxt = tail2_len_q;
    discard_set = 1'b0;
    rec_push = 1'b0;
    rec_nxt = '{
        aborted: 1'b0,
        diag: diag_q,
        src: meta_q.src,
        head: meta_q.head,
        len: meta_q.len,
        octets: count_q + LEN_W'(FCS_BYTES)
    };
    if (abort_fire) begin
      chunk_load = 1'b1;
      chunk_nxt = abort_chunk;
      discard_set = (fr_state_q == FR_DATA);
      rec_push = 1'b1;
      rec_nxt.aborted = 1'b1;
      rec_nxt.octets = '0;
      tail2_len_nxt = NBYTES_W'(IFG_AFTER_T - ABORT_IDLES);
      fr_state_nxt = FR_TAIL2;
    end else begin
      unique case (fr_state_q)
        FR_IDLE: begin
          if (gap_flush) begin
            if (slot_free) begin
              chunk_load = 1'b1;
              chunk_nxt  = gap_chunk;
            end
          end else if (head_vld && !discard_q) begin
            if (!head_beat.sop) begin
              drop_pop = 1'b1;  // stray beat outside a frame
            end else if (slot_free) begin
              chunk_load = 1'b1;
              chunk_nxt  = pre_chunk;
              meta_load  = 1'b1;
              count_nxt  = '0;
              // idles inserted before /S/ repay the deficit, held frames included; only a rate
              // change starts afresh
              if ((head_meta.rate == KM_RATE_10G) && (head_meta.rate == last_rate_q)) begin
                dic_nxt = (dic_q > DIC_W'(pre_skip)) ? dic_q - DIC_W'(pre_skip) : '0;
              end else begin
                dic_nxt = '0;
              end
              fr_state_nxt = FR_DATA;
            end
          end
        end
        FR_DATA: begin
          if (head_vld && slot_free) begin
            chunk_load = 1'b1;
            chunk_nxt = data_chunk;
            fr_pop = 1'b1;
            count_nxt = count_sat ? count_q : count_q + LEN_W'(data_n);
            if (head_beat.eop) begin
              fr_state_nxt = ((count_q + LEN_W'(data_n)) < LEN_W'(MIN_PADDED)) ? FR_PAD : FR_TAIL1;
            end
          end
        end
        FR_PAD: begin
          if (slot_free) begin
            chunk_load = 1'b1;
            chunk_nxt  = pad_chunk;
            count_nxt  = count_q + LEN_W'(pad_room);
            if ((count_q + LEN_W'(pad_room)) >= LEN_W'(MIN_PADDED)) begin
              fr_state_nxt = FR_TAIL1;
            end
          end
        end
        FR_TAIL1: begin
          if (slot_free) begin
            chunk_load = 1'b1;
            chunk_nxt = fcs_chunk;
            rec_push = 1'b1;
            tail2_len_nxt = NBYTES_W'(IFG_AFTER_T - TAIL1_IDLES);
            fr_state_nxt = FR_TAIL2;
          end
        end
        FR_TAIL2: begin
          if (slot_free) begin
            chunk_load = 1'b1;
            chunk_nxt = idle_chunk;
            dic_nxt = dic_q + DIC_W'(dic_delete);
            fr_state_nxt = FR_IDLE;
          end
        end
        default: fr_state_nxt = FR_IDLE;
      endcase
    end
  end

  assign discard_pop = discard_q && head_vld;
  assign skid_pop = fr_pop || drop_pop || discard_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fr_state_q <= FR_IDLE;
      count_q <= '0;
      dic_q <= '0;
      tail2_len_q <= '0;
      lane_q <= '0;
    end else begin
      fr_state_q <= fr_state_nxt;
      count_q <= count_nxt;
      dic_q <= dic_nxt;
      tail2_len_q <= tail2_len_nxt;
      if (chunk_load) lane_q <= lane_q + chunk_nxt.skip + LANE_W'(chunk_nxt.n);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_q <= '0;
      last_rate_q <= KM_RATE_10G;
    end else if (meta_load) begin
      meta_q <= head_meta;
      last_rate_q <= head_meta.rate;
    end
  end

  // A diagnostic frame is recognized by its header: source = station address, Ethertype 0x88B5,
  // format byte 1 (bytes 6-14, in beats 0 and 1).
  assign station = host_all_regs_i.station_mac;
  assign diag_beat0 = (head_beat.data[55:48] == station[47:40])
      && (head_beat.data[63:56] == station[39:32]);
  assign diag_beat1 = (head_beat.data[31:0] == {station[7:0], station[15:8], station[23:16],
                                                station[31:24]})
      && (head_beat.data[47:32] == {ETH_DIAG[7:0], ETH_DIAG[15:8]})
      && (head_beat.data[55:48] == DIAG_FORMAT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diag_q <= 1'b0;
    end else if (fr_pop && (count_q == '0)) begin
      diag_q <= diag_beat0 && !head_beat.eop;
    end else if (fr_pop && (count_q == LEN_W'(LANES))) begin
      diag_q <= diag_q && diag_beat1;
    end
  end

  // the scheduler's launch queue takes the lane of each held frame's /S/ in order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txm_sch_held_sop_o  <= 1'b0;
      txm_sch_sop_lane4_o <= 1'b0;
    end else begin
      txm_sch_held_sop_o  <= meta_load && head_meta.hold;
      txm_sch_sop_lane4_o <= meta_load && head_meta.hold && (pre_lane == LANE_W'(HALF_LANES));
    end
  end

  // drop the rest of an aborted frame up to its eop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discard_q <= 1'b0;
    end else if (discard_set) begin
      discard_q <= 1'b1;
    end else if (discard_pop && head_beat.eop) begin
      discard_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------- chunk register, CRC
  logic [31:0] crc_q;
  logic [31:0] crc_next;
  logic [31:0] fcs;
  km_txchunk_t pack_chunk;
  logic [63:0] chunk_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_vld_q <= 1'b0;
    end else if (slot_free) begin
      chunk_vld_q <= chunk_load;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_q <= '0;
    end else if (chunk_load) begin
      chunk_q <= chunk_nxt;
    end
  end

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      chunk_data[8*i+:8] = chunk_q.lane[i].d;
    end
  end

  km_crc32_64 u_crc (
      .crc_i (crc_q),
      .data_i(chunk_data),
      .be_i  (km_lane_mask(chunk_q.n)),
      .crc_o (crc_next)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q <= CRC_INIT;
    end else if (chunk_take && (chunk_q.kind == CK_PRE)) begin
      crc_q <= CRC_INIT;
    end else if (chunk_take && (chunk_q.kind == CK_DATA)) begin
      crc_q <= crc_next;
    end
  end

  assign fcs = ~crc_q;

  always_comb begin
    pack_chunk = chunk_q;
    if (chunk_q.kind == CK_FCS) begin
      for (int i = 0; i < FCS_BYTES; i++) begin
        pack_chunk.lane[i].d = fcs[8*i+:8];
      end
    end
  end

  // ---------------------------------------------------------------- packer and output
  logic word_vld;
  km_txword_t word;
  logic [PACK_FILL_W-1:0] pack_fill;
  km_rate_e pack_rate;

  km_tx_mac_pack u_pack (
      .clk         (clk),
      .rst_n       (rst_n),
      .chunk_vld_i (chunk_vld_q),
      .chunk_i     (pack_chunk),
      .chunk_take_o(chunk_take),
      .word_vld_o  (word_vld),
      .word_rdy_i  (phy_txm_rdy_i),
      .word_o      (word),
      .fill_o      (pack_fill),
      .rate_o      (pack_rate)
  );

  assign txm_phy_vld_o   = word_vld;
  assign txm_phy_xgmii_o = word.word;
  assign txm_phy_rate_o  = word.rate;

  // ---------------------------------------------------------------- bytes ahead of a new frame
  km_tx_mac_ahead u_ahead (
      .clk         (clk),
      .rst_n       (rst_n),
      .rate_i      (host_txm_rate_i),
      .sop_acc_i   (sop_acc),
      .pre_load_i  (meta_load),
      .fr_state_i  (fr_state_q),
      .count_i     (count_q),
      .len_i       (meta_q.len),
      .frame_rate_i(meta_q.rate),
      .tail2_len_i (tail2_len_q),
      .chunk_vld_i (chunk_vld_q),
      .chunk_skip_i(chunk_q.skip),
      .chunk_n_i   (chunk_q.n),
      .chunk_rate_i(chunk_q.rate),
      .pack_fill_i (pack_fill),
      .pack_rate_i (pack_rate),
      .word_vld_i  (word_vld),
      .word_rate_i (word.rate),
      .ahead_ok_o  (txm_sch_ahead_ok_o)
  );

  // ---------------------------------------------------------------- frame records and done
  km_tx_mac_done u_done (
      .clk        (clk),
      .rst_n      (rst_n),
      .path_lat_i (host_all_regs_i.path_lat),
      .now_ns_i   (time_all_time_i.ns),
      .rec_push_i (rec_push),
      .rec_i      (rec_nxt),
      .word_acc_i (txm_phy_vld_o && phy_txm_rdy_i),
      .word_sof_i (word.has_sof),
      .word_eof_i (word.has_eof),
      .word_rate_i(word.rate),
      .done_vld_o (txm_all_done_vld_o),
      .done_o     (txm_all_done_o),
      .evt_o      (txm_sta_evt_o),
      .diag_sent_o(txm_sta_diag_sent_o)
  );

  // ---------------------------------------------------------------- PAUSE
  km_tx_mac_pause u_pause (
      .clk     (clk),
      .rst_n   (rst_n),
      .rate_i  (host_txm_rate_i),
      .load_i  (rxm_txm_pause_vld_i),
      .pause_i (rxm_txm_pause_i),
      .paused_o(txm_sch_paused_o)
  );

endmodule
