// Frame start and stream of km_tt_sched: the read command of a decided frame, buffer beats or the
// PCF serializer's beats to the MAC with the frame's meta.
module km_sch_tx
  import km_pkg::*;
  import km_sch_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // broadcast struct: the PCF fields only
    input  km_regs_t                    host_all_regs_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  km_rate_e                    rate_i,
    input  logic                        go_held_i,
    input  logic                        go_drop_i,
    input  logic                        go_lower_i,
    input  logic       [   LOWER_W-1:0] pick_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the head fields of a TT frame and a PCF's fields
    input  held_t                       held_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  km_rate_e                    held_rate_i,
    input  logic       [PCF_WAIT_W-1:0] pcf_wait_i,
    output logic                        idle_o,              // a frame start may be decided
    output logic                        tx_pcf_o,
    output logic                        pcf_busy_o,
    output logic                        lower_sop_o,         // a lower frame's sop to the MAC
    // buffer reader
    output logic                        sch_buf_cmd_vld_o,
    input  logic                        buf_sch_cmd_rdy_i,
    output km_rd_cmd_t                  sch_buf_cmd_o,
    input  logic                        buf_sch_beat_vld_i,
    output logic                        sch_buf_beat_rdy_o,
    input  km_beat_t                    buf_sch_beat_i,
    input  km_txmeta_t                  buf_sch_meta_i,
    // transmit MAC
    output logic                        sch_txm_beat_vld_o,
    input  logic                        txm_sch_beat_rdy_i,
    output km_beat_t                    sch_txm_beat_o,
    output km_txmeta_t                  sch_txm_meta_o
);

  localparam int PCF_LEN = PCF_BYTES - 4;

  typedef enum logic [1:0] {
    TX_IDLE,    // a frame start may be decided
    TX_CMD,     // read command to the buffer
    TX_STREAM,  // buffer beats to the MAC
    TX_PCF      // PCF beats to the MAC
  } tx_state_e;

  tx_state_e  tx_state_q;

  km_rd_cmd_t cmd_q;
  logic       cmd_vld_q;
  km_rate_e   frame_rate_q;
  logic       frame_hold_q;
  logic       frame_lower_q;
  logic       pcf_start;
  logic       pcf_busy;
  logic       pcf_vld;
  logic       pcf_rdy;
  km_beat_t   pcf_beat;
  logic       buf_xfer;
  logic       frame_end;
  logic       lower_sop;

  assign pcf_start         = go_held_i && held_i.is_pcf;
  assign sch_buf_cmd_vld_o = cmd_vld_q;
  assign sch_buf_cmd_o     = cmd_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_state_q    <= TX_IDLE;
      cmd_q         <= '0;
      cmd_vld_q     <= 1'b0;
      frame_rate_q  <= KM_RATE_10G;
      frame_hold_q  <= 1'b0;
      frame_lower_q <= 1'b0;
    end else begin
      case (tx_state_q)
        TX_IDLE: begin
          if (go_held_i || go_drop_i || go_lower_i) begin
            // rate changes only at frame boundaries; a held frame keeps its bank's rate
            frame_rate_q  <= go_held_i ? held_rate_i : rate_i;
            frame_hold_q  <= go_held_i;
            frame_lower_q <= go_lower_i;
          end
          if (go_held_i) begin
            if (held_i.is_pcf) begin
              tx_state_q <= TX_PCF;
            end else begin
              cmd_q      <= '{src: KM_SRC_TT, head: held_i.head, hold: 1'b1, drop: 1'b0};
              cmd_vld_q  <= 1'b1;
              tx_state_q <= TX_CMD;
            end
          end else if (go_drop_i || go_lower_i) begin
            cmd_q <= '{
                src: km_src_e'(KM_SRC_RC0 + 3'(pick_i)),
                head: '0,
                hold: 1'b0,
                drop: go_drop_i
            };
            cmd_vld_q <= 1'b1;
            tx_state_q <= TX_CMD;
          end
        end
        TX_CMD: begin
          if (buf_sch_cmd_rdy_i) begin
            cmd_vld_q  <= 1'b0;
            tx_state_q <= cmd_q.drop ? TX_IDLE : TX_STREAM;
          end
        end
        TX_STREAM: begin
          if (frame_end) begin
            tx_state_q <= TX_IDLE;
          end
        end
        default: begin
          if (frame_end) begin
            tx_state_q <= TX_IDLE;
          end
        end
      endcase
    end
  end

  km_sch_pcf_tx u_pcf_tx (
      .clk          (clk),
      .rst_n        (rst_n),
      .ct_marker_i  (host_all_regs_i.ct_marker),
      .pcf_vl_id_i  (host_all_regs_i.pcf_vl_id),
      .station_mac_i(host_all_regs_i.station_mac),
      .start_i      (pcf_start),
      .fields_i     (held_i.pcf),
      .wait_i       (pcf_wait_i),
      .busy_o       (pcf_busy),
      .beat_vld_o   (pcf_vld),
      .beat_rdy_i   (pcf_rdy),
      .beat_o       (pcf_beat)
  );

  // An aborted frame's remaining beats still go to the MAC, which discards them up to the eop, so
  // every frame on the MAC stream is complete from sop to eop.
  assign pcf_rdy = (tx_state_q == TX_PCF) && txm_sch_beat_rdy_i;
  assign sch_buf_beat_rdy_o = (tx_state_q == TX_STREAM) && txm_sch_beat_rdy_i;
  assign buf_xfer = buf_sch_beat_vld_i && sch_buf_beat_rdy_o;
  assign frame_end = (buf_xfer && buf_sch_beat_i.eop) || (pcf_vld && pcf_rdy && pcf_beat.eop);
  assign lower_sop = (tx_state_q == TX_STREAM) && frame_lower_q && buf_xfer && buf_sch_beat_i.sop;

  always_comb begin
    if (tx_state_q == TX_PCF) begin
      sch_txm_beat_vld_o = pcf_vld;
      sch_txm_beat_o = pcf_beat;
      sch_txm_meta_o = '{
          src: KM_SRC_PCF,
          head: '0,
          len: km_len_t'(PCF_LEN),
          vl: '0,
          hold: 1'b1,
          rate: frame_rate_q
      };
    end else begin
      sch_txm_beat_vld_o  = (tx_state_q == TX_STREAM) && buf_sch_beat_vld_i;
      sch_txm_beat_o      = buf_sch_beat_i;
      sch_txm_meta_o      = buf_sch_meta_i;
      sch_txm_meta_o.hold = frame_hold_q;
      sch_txm_meta_o.rate = frame_rate_q;
    end
  end

  assign idle_o      = tx_state_q == TX_IDLE;
  assign tx_pcf_o    = tx_state_q == TX_PCF;
  assign pcf_busy_o  = pcf_busy;
  assign lower_sop_o = lower_sop;

endmodule
