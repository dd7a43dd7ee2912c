// Receive MAC, 64-bit: start on lane 0 or 4, preamble/SFD, FCS and length checks, SFD time
// stamp, PAUSE decode. Never backpressures.
module km_rx_mac
  import km_pkg::*;
#(
    parameter int CH = 0
) (
    input  logic         clk,
    input  logic         rst_n,
    input  km_regs_t     host_all_regs_i,
    input  km_time_t     time_all_time_i,
    // PHY interface, core side
    input  logic         phy_rxm_vld_i,
    input  km_xgmii_t    phy_rxm_xgmii_i,
    input  km_rate_e     phy_rxm_rate_i,
    input  logic         phy_rxm_sfd_i,
    // frame stream to ingress
    output logic         rxm_ing_vld_o,
    output km_rxmac_t    rxm_ing_o,
    // PAUSE to the transmit MAC of the same port
    output logic         rxm_txm_pause_vld_o,
    output km_pause_t    rxm_txm_pause_o,
    output km_port_evt_t rxm_sta_evt_o
);

  import km_mac_pkg::*;

  // CH: one instance per channel; host_all_regs_i: station address only; time_all_time_i: ns only
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDPARAM */
  localparam int UNUSED_CH = CH;
  logic unused_inputs;
  /* verilator lint_on UNUSEDPARAM */
  assign unused_inputs = ^{host_all_regs_i, time_all_time_i};
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int STAMP_DEPTH = 4;
  // SFD stamp = core time at the pulse + lane offset - latency from the PHY edge that samples
  // the SFD to the pulse (PHY interface figures: toggle one PHY cycle later, two synchronizer
  // flops, pulse register; mean rounded to ns). MII: from the edge of the SFD's first nibble.
  localparam int SFD_LAT_NS_10G = 11;  // 10.4 to 12.4 ns
  localparam int SFD_LAT_NS_1G = 13;  // 12 to 14 ns
  localparam int MII_NIBBLE_NS = 40;
  localparam int SFD_LAT_NS_100M = 45 + MII_NIBBLE_NS;  // 44 to 46 ns after the second nibble
  localparam int SFD_LANE_NS_S0 = 6;  // /S/ on lane 0: SFD on lane 7, 7 x 0.8 ns rounded
  localparam int SFD_LANE_NS_S4 = 2;  // /S/ on lane 4: SFD on lane 3, 3 x 0.8 ns rounded
  localparam int ADJ_W = 16;
  localparam logic signed [ADJ_W-1:0] ADJ_10G_S0 = ADJ_W'(SFD_LANE_NS_S0 - SFD_LAT_NS_10G);
  localparam logic signed [ADJ_W-1:0] ADJ_10G_S4 = ADJ_W'(SFD_LANE_NS_S4 - SFD_LAT_NS_10G);
  localparam logic signed [ADJ_W-1:0] ADJ_1G = ADJ_W'(-SFD_LAT_NS_1G);
  localparam logic signed [ADJ_W-1:0] ADJ_100M = ADJ_W'(-SFD_LAT_NS_100M);

  typedef enum logic [1:0] {
    RX_IDLE = 2'd0,  // looking for /S/ on lane 0 of an aligned word
    RX_DATA = 2'd1,  // frame bytes up to /T/
    RX_DROP = 2'd2   // oversize, cut: count the rest up to /T/
  } rx_state_e;

  // one beat held back: the FCS may straddle it and the next word
  typedef struct packed {
    logic [63:0]         data;
    logic [NBYTES_W-1:0] nbytes;
    logic                sop;
    logic                eop;
  } hold_beat_t;

  // verdict of a closed frame, reported the cycle after its last word
  typedef struct packed {
    logic        deliver;   // the held beat is the frame's eop beat
    logic        report;    // the frame has ended on the line: its event goes now
    logic        pause;
    logic        fcs_chk;   // FCS was received whole
    logic        runt;
    logic        oversize;
    logic        phy_err;
    km_len_t     octets;
    logic [15:0] quanta;
  } frame_fin_t;

  // ---------------------------------------------------------------- align
  logic aw_vld;
  km_rxaw_t aw;

  km_rx_mac_align u_align (
      .clk      (clk),
      .rst_n    (rst_n),
      .vld_i    (phy_rxm_vld_i),
      .xgmii_i  (phy_rxm_xgmii_i),
      .rate_i   (phy_rxm_rate_i),
      .station_i(host_all_regs_i.station_mac),
      .aw_vld_o (aw_vld),
      .aw_o     (aw)
  );

  // ---------------------------------------------------------------- frame checker
  rx_state_e st_q;
  rx_state_e st_nxt;
  km_len_t count_q;
  km_len_t count_nxt;
  logic [1:0] widx_q;  // word index in the frame, saturating at 3
  logic [1:0] widx_nxt;
  logic perr_q;
  logic perr_nxt;
  logic da_q;
  logic da_nxt;
  logic pause_q;
  logic pause_nxt;
  logic [15:0] quanta_q;
  logic [15:0] quanta_nxt;
  km_rate_e frame_rate_q;
  logic frame_odd_q;
  hold_beat_t h_q;
  hold_beat_t h_nxt;
  logic h_vld_q;
  logic h_vld_nxt;
  logic flush_q;
  logic flush_nxt;
  frame_fin_t fin_q;
  frame_fin_t fin_nxt;
  logic fin_load;
  logic start;
  logic emit_norm;
  logic stamp_pop;
  logic crc_upd;
  logic [NBYTES_W-1:0] crc_n;

  logic first_word;
  logic full_word;
  logic [LEN_W:0] total;
  logic over;
  logic [NBYTES_W-1:0] keep;
  logic pause_hit;
  logic [LEN_W-1:0] octets_sat;

  assign first_word = (widx_q == 2'd0);
  assign full_word = (aw.term == NBYTES_W'(LANES));
  assign total = {1'b0, count_q} + (LEN_W + 1)'(aw.term);
  assign over = (total > (LEN_W + 1)'(MAX_FRAME));
  // an oversize frame is cut at MAX_STORED, the longest good frame without FCS; when over,
  // count_q is MAX_FRAME rounded down to a word, so keep is 0..7
  assign keep = (count_q >= LEN_W'(MAX_STORED)) ? '0 : NBYTES_W'(LEN_W'(MAX_STORED) - count_q);
  assign octets_sat = total[LEN_W] ? '1 : total[LEN_W-1:0];
  assign pause_hit = da_q && (widx_q == 2'd1) && full_word && aw.typeop_hit;

  always_comb begin
    st_nxt = st_q;
    count_nxt = count_q;
    widx_nxt = widx_q;
    perr_nxt = perr_q;
    da_nxt = da_q;
    pause_nxt = pause_q;
    quanta_nxt = quanta_q;
    h_nxt = h_q;
    h_vld_nxt = h_vld_q && !flush_q;
    flush_nxt = 1'b0;
    fin_load = 1'b0;
    fin_nxt = '{
        deliver: 1'b0,
        report: 1'b1,
        pause: pause_q,
        fcs_chk: 1'b0,
        runt: 1'b0,
        oversize: 1'b0,
        phy_err: perr_q || aw.ctl_err,
        octets: octets_sat,
        quanta: quanta_q
    };
    start = 1'b0;
    emit_norm = 1'b0;
    stamp_pop = 1'b0;
    crc_upd = 1'b0;
    crc_n = full_word ? NBYTES_W'(LANES) : aw.term;
    if (aw_vld) begin
      unique case (st_q)
        RX_IDLE: begin
          start = aw.start;
        end
        RX_DROP: begin
          // the cut frame's verdict stays in fin_q; its event waits for the end on the line
          if (aw.start || !full_word) begin
            // closed by a new /S/, which carries none of its octets, or by the end word
            fin_load = 1'b1;
            flush_nxt = 1'b1;
            fin_nxt = fin_q;
            fin_nxt.deliver = 1'b0;
            fin_nxt.report = 1'b1;
            fin_nxt.octets = aw.start ? count_q : octets_sat;
            start = aw.start;
            st_nxt = RX_IDLE;  // a new /S/ goes on to RX_DATA below
          end else begin
            count_nxt = octets_sat;
          end
        end
        RX_DATA: begin
          stamp_pop = first_word;
          if (aw.start) begin
            // /S/ inside a frame: close it as it stands with phy_err, then start the next
            fin_load = 1'b1;
            flush_nxt = 1'b1;
            fin_nxt.deliver = h_vld_q && !first_word;
            fin_nxt.runt = (count_q < LEN_W'(MIN_FRAME));
            fin_nxt.phy_err = 1'b1;
            fin_nxt.octets = count_q;
            h_nxt.eop = 1'b1;
            start = 1'b1;
          end else if (over) begin
            // past MAX_FRAME: the eop comes now, the rest is dropped up to /T/ and counted
            emit_norm = !first_word && (keep != '0);
            if (keep != '0) begin
              h_nxt = '{data: aw.d, nbytes: keep, sop: first_word, eop: 1'b1};
              h_vld_nxt = 1'b1;
            end else begin
              h_nxt.eop = 1'b1;
            end
            fin_load = 1'b1;
            flush_nxt = 1'b1;
            fin_nxt.deliver = 1'b1;
            fin_nxt.oversize = 1'b1;
            fin_nxt.report = !full_word;  // this word ends the frame
            count_nxt = octets_sat;
            st_nxt = full_word ? RX_DROP : RX_IDLE;
          end else if (full_word) begin
            crc_upd = 1'b1;
            emit_norm = !first_word;
            h_nxt = '{data: aw.d, nbytes: NBYTES_W'(LANES), sop: first_word, eop: 1'b0};
            h_vld_nxt = 1'b1;
            count_nxt = total[LEN_W-1:0];
            widx_nxt = (widx_q == 2'd3) ? widx_q : widx_q + 2'd1;
            perr_nxt = perr_q || aw.ctl_err;
            if (first_word) da_nxt = aw.da_hit;
            if (widx_q == 2'd2) quanta_nxt = {aw.d[7:0], aw.d[15:8]};  // bytes 16-17
            if (pause_hit) pause_nxt = 1'b1;
          end else begin
            // end word (/T/, or idle in a frame cut short): strip the last four bytes, which may
            // reach back into the held beat
            crc_upd = 1'b1;
            if (aw.term > NBYTES_W'(FCS_BYTES)) begin
              emit_norm = !first_word;
              h_nxt = '{
                  data: aw.d,
                  nbytes: aw.term - NBYTES_W'(FCS_BYTES),
                  sop: first_word,
                  eop: 1'b1
              };
              h_vld_nxt = 1'b1;
            end else if (!first_word) begin
              h_nxt.nbytes = NBYTES_W'(LANES - FCS_BYTES) + aw.term;
              h_nxt.eop = 1'b1;
            end else begin
              h_vld_nxt = 1'b0;  // four bytes or fewer: nothing to deliver
            end
            fin_load = 1'b1;
            flush_nxt = 1'b1;
            fin_nxt.deliver = (aw.term > NBYTES_W'(FCS_BYTES)) || !first_word;
            fin_nxt.fcs_chk = 1'b1;
            fin_nxt.runt = (total < (LEN_W + 1)'(MIN_FRAME));
            fin_nxt.phy_err = perr_q || aw.ctl_err || aw.bad_end;
            st_nxt = RX_IDLE;
          end
        end
        default: st_nxt = RX_IDLE;
      endcase
      if (start) begin
        count_nxt = '0;
        widx_nxt = '0;
        da_nxt = 1'b0;
        pause_nxt = 1'b0;
        perr_nxt = !aw.pre_ok;
        if (aw.pre_ok || (st_q != RX_IDLE)) begin
          // after an unterminated frame a bad preamble is only flagged: one closure per word
          st_nxt = RX_DATA;
        end else begin
          st_nxt = RX_IDLE;  // its data words are ignored outside a frame
          stamp_pop = 1'b1;
          fin_load = 1'b1;
          flush_nxt = 1'b1;
          fin_nxt = '0;
          fin_nxt.report = 1'b1;
          fin_nxt.phy_err = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_q <= RX_IDLE;
      count_q <= '0;
      widx_q <= '0;
      perr_q <= 1'b0;
      da_q <= 1'b0;
      pause_q <= 1'b0;
      quanta_q <= '0;
      h_vld_q <= 1'b0;
      flush_q <= 1'b0;
    end else begin
      st_q <= st_nxt;
      count_q <= count_nxt;
      widx_q <= widx_nxt;
      perr_q <= perr_nxt;
      da_q <= da_nxt;
      pause_q <= pause_nxt;
      quanta_q <= quanta_nxt;
      h_vld_q <= h_vld_nxt;
      flush_q <= flush_nxt;
    end
  end

  // datapath, qualified by h_vld_q
  always_ff @(posedge clk) begin
    h_q <= h_nxt;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fin_q <= '0;
    end else if (fin_load) begin
      fin_q <= fin_nxt;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_rate_q <= KM_RATE_10G;
      frame_odd_q  <= 1'b0;
    end else if (start) begin
      frame_rate_q <= aw.rate;
      frame_odd_q  <= aw.odd;
    end
  end

  // ---------------------------------------------------------------- FCS
  logic [31:0] crc_q;
  logic [31:0] crc_in;
  logic [31:0] crc_next;

  assign crc_in = first_word ? CRC_INIT : crc_q;

  km_crc32_64 u_crc (
      .crc_i (crc_in),
      .data_i(aw.d),
      .be_i  (km_lane_mask(crc_n)),
      .crc_o (crc_next)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q <= CRC_INIT;
    end else if (aw_vld && crc_upd) begin
      crc_q <= crc_next;
    end
  end

  // ---------------------------------------------------------------- SFD stamp
  logic stamp_vld;
  km_ns_t stamp;
  km_ns_t stamp_sel;
  /* verilator lint_off UNUSEDSIGNAL */  // error flags for the bound checker
  logic stamp_ovf;
  logic stamp_unf;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [ADJ_W-1:0] adj;
  logic [32:0] ts_lo_q;
  logic [31:0] ts_hi_q;
  logic ts_neg_q;
  km_rate_e ts_rate_q;
  km_ns_t sfd_ns;

  km_rx_mac_stamp #(
      .DEPTH(STAMP_DEPTH)
  ) u_stamp (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_i     (phy_rxm_sfd_i),
      .ns_i       (time_all_time_i.ns),
      .pop_i      (stamp_pop),
      .head_vld_o (stamp_vld),
      .head_o     (stamp),
      .overflow_o (stamp_ovf),
      .underflow_o(stamp_unf)
  );

  assign stamp_sel = stamp_vld ? stamp : time_all_time_i.ns;  // missing pulse: best effort

  always_comb begin
    unique case (frame_rate_q)
      KM_RATE_1G: adj = ADJ_1G;
      KM_RATE_100M: adj = ADJ_100M;
      default: adj = frame_odd_q ? ADJ_10G_S4 : ADJ_10G_S0;
    endcase
  end

  // the low half is added at the pop, the high half when the sop beat leaves
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ts_lo_q   <= '0;
      ts_hi_q   <= '0;
      ts_neg_q  <= 1'b0;
      ts_rate_q <= KM_RATE_10G;
    end else if (stamp_pop) begin
      ts_lo_q   <= {1'b0, stamp_sel[31:0]} + {1'b0, 32'(adj)};
      ts_hi_q   <= stamp_sel[63:32];
      ts_neg_q  <= adj[ADJ_W-1];
      ts_rate_q <= frame_rate_q;
    end
  end

  assign sfd_ns = {ts_hi_q + {32{ts_neg_q}} + 32'(ts_lo_q[32]), ts_lo_q[31:0]};

  // ---------------------------------------------------------------- output, events, PAUSE
  logic emit_final;
  logic suppress;
  logic fcs_bad;
  logic pause_good;
  logic out_vld_q;
  km_rxmac_t out_q;
  km_rxmac_t out_nxt;
  km_port_evt_t evt_q;
  logic pause_vld_q;
  km_pause_t pause_out_q;

  assign emit_final = flush_q && fin_q.deliver;
  assign suppress = emit_final ? fin_q.pause : (pause_q || pause_hit);
  assign fcs_bad = fin_q.fcs_chk && (crc_q != CRC_RESIDUE);
  assign pause_good = fin_q.pause && fin_q.fcs_chk && !fcs_bad && !fin_q.runt
                    && !fin_q.oversize && !fin_q.phy_err;

  always_comb begin
    out_nxt = '0;
    out_nxt.beat.data = h_q.data;
    out_nxt.beat.empty = 3'(NBYTES_W'(LANES) - h_q.nbytes);
    out_nxt.beat.sop = h_q.sop;
    out_nxt.beat.eop = emit_final;
    out_nxt.sfd_ns = sfd_ns;
    out_nxt.rate = ts_rate_q;
    if (emit_final) begin
      out_nxt.fcs_err = fcs_bad;
      out_nxt.runt = fin_q.runt;
      out_nxt.oversize = fin_q.oversize;
      out_nxt.phy_err = fin_q.phy_err;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_vld_q <= 1'b0;
      out_q <= '0;
    end else begin
      out_vld_q <= (emit_final || emit_norm) && !suppress;
      if (emit_final || emit_norm) out_q <= out_nxt;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_q <= '0;
      pause_vld_q <= 1'b0;
      pause_out_q <= '0;
    end else begin
      evt_q <= '0;
      pause_vld_q <= flush_q && fin_q.report && pause_good;
      if (flush_q && fin_q.report) begin
        // every frame from the line counts, whatever its verdict, PAUSE included; an errored
        // frame counts one error, the first of phy_err, runt, oversize, fcs_err
        evt_q.rx <= 1'b1;
        evt_q.rx_octets <= fin_q.octets;
        evt_q.phy_err <= fin_q.phy_err;
        evt_q.runt <= fin_q.runt && !fin_q.phy_err;
        evt_q.oversize <= fin_q.oversize && !fin_q.runt && !fin_q.phy_err;
        evt_q.fcs_err <= fcs_bad && !fin_q.oversize && !fin_q.runt && !fin_q.phy_err;
        evt_q.pause_rx <= pause_good;
        pause_out_q.quanta <= fin_q.quanta;
      end
    end
  end

  assign rxm_ing_vld_o = out_vld_q;
  assign rxm_ing_o = out_q;
  assign rxm_txm_pause_vld_o = pause_vld_q;
  assign rxm_txm_pause_o = pause_out_q;
  assign rxm_sta_evt_o = evt_q;

endmodule
