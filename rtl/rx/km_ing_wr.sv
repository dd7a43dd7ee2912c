// Ingress buffer writer: beat FIFO, reservation, beat writes, fin with the verdict, descriptor
// FIFO to the redundancy manager, and the per-frame VL events.
module km_ing_wr
  import km_pkg::*;
  import km_ing_pkg::*;
#(
    parameter int CH = 0,
    parameter int BEAT_DEPTH = 32,
    parameter int FRAME_DEPTH = 4,
    localparam int BEAT_CNT_W = $clog2(BEAT_DEPTH + 1),
    localparam int FRAME_CNT_W = $clog2(FRAME_DEPTH + 1)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    // frame stage
    input  logic                             admit_i,        // sop of a frame that enters the FIFO
    input  logic                             beat_push_i,
    input  ing_fbeat_t                       beat_i,
    output logic            [BEAT_CNT_W-1:0] beat_free_o,
    output logic                             frame_room_o,
    input  logic                             verdict_vld_i,
    input  ing_verdict_t                     verdict_i,
    // buffer RX writer
    output logic                             rsv_vld_o,
    output km_rxw_rsv_t                      rsv_o,
    input  logic                             rsv_ack_i,
    input  km_rxw_rsv_rsp_t                  rsv_rsp_i,
    output logic                             wr_vld_o,
    output km_beat_t                         wr_o,
    output logic                             fin_vld_o,
    output km_rxw_fin_t                      fin_o,
    // redundancy manager
    output logic                             red_vld_o,
    input  logic                             red_rdy_i,
    output km_rxdesc_t                       red_o,
    // statistics
    output logic                             no_buffer_o,
    output km_vl_evt_t                       vlevt_o
);

  localparam int DESC_DEPTH = 4;

  // ---------------------------------------------------------------- FIFOs
  logic beat_pop;
  logic beat_not_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  logic beat_full;  // checker only: admission keeps the FIFO from overflowing
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BEAT_CNT_W-1:0] beat_count;
  ing_fbeat_t beat_head;

  km_fifo_sync #(
      .WIDTH($bits(ing_fbeat_t)),
      .DEPTH(BEAT_DEPTH)
  ) u_beat_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (beat_push_i),
      .push_data(beat_i),
      .pop      (beat_pop),
      .not_empty(beat_not_empty),
      .full     (beat_full),
      .count    (beat_count),
      .head     (beat_head)
  );

  assign beat_free_o = BEAT_CNT_W'(BEAT_DEPTH) - beat_count;

  // FIFO status read only by the checker (overflow assertions)
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [$clog2(FRAME_DEPTH+1)-1:0] verdict_count;
  logic         [ $clog2(DESC_DEPTH+1)-1:0] desc_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                     verdict_pop;
  logic                                     verdict_not_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                     verdict_full;  // checker only
  /* verilator lint_on UNUSEDSIGNAL */
  ing_verdict_t                             verdict_head;

  km_fifo_sync #(
      .WIDTH($bits(ing_verdict_t)),
      .DEPTH(FRAME_DEPTH)
  ) u_verdict_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (verdict_vld_i),
      .push_data(verdict_i),
      .pop      (verdict_pop),
      .not_empty(verdict_not_empty),
      .full     (verdict_full),
      .count    (verdict_count),
      .head     (verdict_head)
  );

  logic       desc_push;
  logic       desc_full;
  km_rxdesc_t desc_new;

  km_fifo_sync #(
      .WIDTH($bits(km_rxdesc_t)),
      .DEPTH(DESC_DEPTH)
  ) u_desc_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (desc_push),
      .push_data(desc_new),
      .pop      (red_vld_o && red_rdy_i),
      .not_empty(red_vld_o),
      .full     (desc_full),
      .count    (desc_count),
      .head     (red_o)
  );

  // Frames admitted and not yet finished: bounds the verdict FIFO
  logic [FRAME_CNT_W-1:0] frames_q;
  logic                   frame_done;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) frames_q <= '0;
    else if (admit_i != frame_done) frames_q <= admit_i ? frames_q + 1'b1 : frames_q - 1'b1;
  end
  assign frame_room_o = frames_q < FRAME_CNT_W'(FRAME_DEPTH);

  // ---------------------------------------------------------------- writer
  typedef enum logic [2:0] {
    WR_IDLE,
    WR_ACK,
    WR_DATA,
    WR_SKIP,  // no reservation: discard the beats
    WR_FIN
  } wr_state_e;

  wr_state_e state_q;
  wr_state_e state_nxt;
  logic      reserved_q;
  km_cell_t  head_cell_q;
  logic      fin_ready;
  logic      verdict_keep;

  assign verdict_keep = verdict_head.reason == ING_OK;
  assign fin_ready = verdict_not_empty && !(reserved_q && verdict_keep && desc_full);

  // the frame's first beat moves in the cycle the reservation answer arrives
  logic ack_now;
  logic beat_move;
  assign ack_now   = (state_q == WR_ACK) && rsv_ack_i;
  assign beat_move = beat_not_empty && (ack_now || (state_q == WR_DATA) || (state_q == WR_SKIP));

  always_comb begin
    state_nxt = state_q;
    unique case (state_q)
      WR_IDLE: if (beat_not_empty) state_nxt = WR_ACK;
      WR_ACK: begin
        if (rsv_ack_i) begin
          if (beat_head.beat.eop) state_nxt = WR_FIN;
          else state_nxt = rsv_rsp_i.ok ? WR_DATA : WR_SKIP;
        end
      end
      WR_DATA, WR_SKIP: if (beat_not_empty && beat_head.beat.eop) state_nxt = WR_FIN;
      WR_FIN: if (fin_ready) state_nxt = WR_IDLE;
      default: state_nxt = WR_IDLE;
    endcase
  end

  assign beat_pop = beat_move;
  assign frame_done = (state_q == WR_FIN) && fin_ready;
  assign verdict_pop = frame_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= WR_IDLE;
      reserved_q  <= 1'b0;
      head_cell_q <= '0;
    end else begin
      state_q <= state_nxt;
      if (state_q == WR_ACK && rsv_ack_i) begin
        reserved_q  <= rsv_rsp_i.ok;
        head_cell_q <= rsv_rsp_i.head;
      end
    end
  end

  // the reservation request is a one-cycle pulse, like a table-bus request
  assign rsv_vld_o = (state_q == WR_IDLE) && beat_not_empty;
  assign rsv_o = '{cls: beat_head.cls};
  assign wr_vld_o = beat_move && (ack_now ? rsv_rsp_i.ok : (state_q == WR_DATA));
  assign wr_o = beat_head.beat;
  assign fin_vld_o = frame_done && reserved_q;
  assign fin_o = '{keep: verdict_keep, len: verdict_head.len};

  assign desc_push = frame_done && reserved_q && verdict_keep;
  assign desc_new = '{
          head: head_cell_q,
          len: verdict_head.len,
          cls: verdict_head.is_vl ? verdict_head.cls : KM_CLS_BE,
          vl: verdict_head.is_vl ? verdict_head.vl : '0,
          vl_id: verdict_head.is_vl ? verdict_head.vl_id : '0,
          ch: km_ch_t'(CH),
          sn: verdict_head.is_vl ? verdict_head.sn : '0,
          sfd_ns: verdict_head.sfd_ns,
          fresh: verdict_head.is_vl && verdict_head.fresh
      };

  // ---------------------------------------------------------------- events at the end of a frame
  // no buffer: the beat FIFO overflowed inside the frame, or the checks passed it and the
  // reservation was refused; a frame the checks refuse counts their reason instead
  assign no_buffer_o = frame_done && ((verdict_head.reason == ING_NOBUF)
      || (!reserved_q && (verdict_head.reason == ING_OK)));

  km_vl_evt_t evt_now;
  logic       tt_rx_pend_q;
  km_vl_idx_t tt_rx_vl_q;

  always_comb begin
    evt_now = '{vld: 1'b0, ctr: KM_VC_RX_OK, vl: verdict_head.vl};
    if (frame_done && verdict_head.is_vl) begin
      evt_now.vld = 1'b1;
      unique case (verdict_head.reason)
        ING_OK: begin
          evt_now.ctr = KM_VC_RX_OK;
          evt_now.vld = reserved_q;  // refused by the buffer: no_buffer only
        end
        ING_MFS: evt_now.ctr = KM_VC_MFS_DROP;
        ING_TT:  evt_now.ctr = KM_VC_TT_DROP;
        ING_BAG: evt_now.ctr = KM_VC_BAG_VIOL;
        ING_SN:  evt_now.ctr = KM_VC_INTEGRITY;
        default: evt_now.vld = 1'b0;  // MAC error or no buffer: port counters only
      endcase
    end
  end

  // An accepted TT frame also counts KM_VC_TT_RX, one cycle later: frames finish at least three
  // cycles apart, so one pending event is enough.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tt_rx_pend_q <= 1'b0;
      tt_rx_vl_q   <= '0;
      vlevt_o      <= '0;
    end else begin
      tt_rx_pend_q <= evt_now.vld && (evt_now.ctr == KM_VC_RX_OK)
          && (verdict_head.cls == KM_CLS_TT);
      tt_rx_vl_q <= verdict_head.vl;
      if (evt_now.vld) vlevt_o <= evt_now;
      else if (tt_rx_pend_q) vlevt_o <= '{vld: 1'b1, ctr: KM_VC_TT_RX, vl: tt_rx_vl_q};
      else vlevt_o <= '0;
    end
  end

endmodule
