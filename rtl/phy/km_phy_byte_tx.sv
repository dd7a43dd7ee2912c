// GMII/MII transmit adapter, PHY side: one FIFO byte per byte slot (GMII: every cycle, MII: two
// nibbles, low first), launch hold, TX_ER and discard on an underrun.
module km_phy_byte_tx
  import km_pkg::*;
  import km_phy_pkg::*;
#(
    parameter int LINE_W = 8  // 8 GMII, 4 MII
) (
    input  logic                           clk,
    input  logic                           rst_n,
    // FIFO read side, first-word fall-through
    input  logic                           fifo_rvalid_i,
    output logic                           fifo_rready_o,
    input  km_phy_tx_byte_t                fifo_rdata_i,
    // launch count of this adapter (Gray, clk_core)
    input  logic            [LAUNCH_W-1:0] launch_gray_i,
    // held frames the core side discarded (Gray, clk_core)
    input  logic            [LAUNCH_W-1:0] skip_gray_i,
    // flush request from the core side (registered there); asserts without a clock
    input  logic                           flush_req_n_i,
    output logic                           flush_o,
    output logic                           underrun_tgl_o,
    output logic            [  LINE_W-1:0] txd_o,
    output logic                           tx_en_o,
    output logic                           tx_er_o
);

  localparam int BEATS = 8 / LINE_W;  // line cycles per byte
  localparam int PHASE_W = (BEATS > 1) ? $clog2(BEATS) : 1;
  localparam logic [PHASE_W-1:0] LAST_PHASE = PHASE_W'(BEATS - 1);

  typedef enum logic [1:0] {
    ST_GAP     = 2'd0,  // between frames
    ST_FRAME   = 2'd1,  // /S/ sent, /T/ not yet
    ST_DISCARD = 2'd2   // underrun: drop the rest of the frame up to its /T/
  } tx_state_e;

  tx_state_e                   state_q;
  tx_state_e                   state_nxt;
  logic         [ PHASE_W-1:0] phase_q;
  logic                        slot;
  logic                        phase_restart;
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [LAUNCH_W-1:0] launch_gray_sync;  // only the binary count is compared
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [LAUNCH_W-1:0] launch_cnt_sync;
  logic         [LAUNCH_W-1:0] launched_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [LAUNCH_W-1:0] skip_gray_sync;  // only the binary count is used
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [LAUNCH_W-1:0] skip_cnt_sync;
  logic         [LAUNCH_W-1:0] launch_ahead;
  logic                        flush_n;
  logic                        flush;
  logic                        launch_take;
  logic                        released;
  logic                        head_start;
  logic                        head_term;
  logic                        head_idle;
  logic                        pop;
  logic                        underrun;
  logic                        underrun_tgl_q;
  km_phy_line_t                line_nxt;
  km_phy_line_t                line_q;
  logic         [  LINE_W-1:0] txd_nxt;
  logic         [  LINE_W-1:0] txd_q;
  logic                        tx_en_q;
  logic                        tx_er_q;

  km_sync_gray #(
      .WIDTH(LAUNCH_W)
  ) u_launch_sync (
      .clk   (clk),
      .rst_n (rst_n),
      .gray_i(launch_gray_i),
      .gray_o(launch_gray_sync),
      .bin_o (launch_cnt_sync)
  );

  km_sync_gray #(
      .WIDTH(LAUNCH_W)
  ) u_skip_sync (
      .clk   (clk),
      .rst_n (rst_n),
      .gray_i(skip_gray_i),
      .gray_o(skip_gray_sync),
      .bin_o (skip_cnt_sync)
  );

  // asynchronous assert: the first edge after a stopped clock returns already sees the flush
  km_rst_sync u_flush_sync (
      .clk        (clk),
      .rst_async_n(flush_req_n_i),
      .rst_sync_n (flush_n)
  );

  assign flush = !flush_n;

  // A byte slot starts every BEATS line cycles. An idle slot that takes nothing from the FIFO
  // outside a frame lasts one line cycle, so a released held byte leaves on the next edge (MII
  // launch jitter one line cycle, not two); idle bytes taken from the FIFO keep full length.
  assign slot = (phase_q == '0);
  assign phase_restart = slot && !pop && (state_q != ST_FRAME);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= '0;
    end else begin
      phase_q <= (phase_restart || phase_q == LAST_PHASE) ? '0 : phase_q + 1'b1;
    end
  end

  // Launches issued minus held frames sent, flushed or discarded; negative while a discarded
  // frame's launch is still to come.
  assign launch_ahead = launch_cnt_sync - launched_q - skip_cnt_sync;
  assign released     = !launch_ahead[LAUNCH_W-1] && (launch_ahead != '0);
  assign head_start   = km_phy_is_ctrl(fifo_rdata_i.ctrl, fifo_rdata_i.data, XGMII_START);
  assign head_term    = km_phy_is_ctrl(fifo_rdata_i.ctrl, fifo_rdata_i.data, XGMII_TERM);
  assign head_idle    = km_phy_is_ctrl(fifo_rdata_i.ctrl, fifo_rdata_i.data, XGMII_IDLE);

  always_comb begin
    state_nxt   = state_q;
    pop         = 1'b0;
    launch_take = 1'b0;
    underrun    = 1'b0;
    line_nxt    = LINE_IDLE;
    if (flush) begin
      // empty the FIFO unsent; a frame cut by a stopped clock ends with TX_ER
      pop         = fifo_rvalid_i;
      launch_take = fifo_rvalid_i && fifo_rdata_i.hold;
      state_nxt   = ST_GAP;
      if (state_q == ST_FRAME) begin
        line_nxt = '{en: 1'b1, er: 1'b1, data: 8'h00};
      end
    end else begin
      unique case (state_q)
        ST_GAP, ST_FRAME: begin
          if (!fifo_rvalid_i) begin
            if (state_q == ST_FRAME) begin
              underrun  = 1'b1;
              line_nxt  = '{en: 1'b1, er: 1'b1, data: 8'h00};
              state_nxt = ST_DISCARD;
            end
          end else if (!(fifo_rdata_i.hold && !released)) begin
            pop         = 1'b1;
            launch_take = fifo_rdata_i.hold;
            if (head_start) begin
              line_nxt  = '{en: 1'b1, er: 1'b0, data: ETH_PREAMBLE};
              state_nxt = ST_FRAME;
            end else if (head_term) begin
              state_nxt = ST_GAP;
            end else if (state_q == ST_FRAME) begin
              if (!fifo_rdata_i.ctrl) begin
                line_nxt = '{en: 1'b1, er: 1'b0, data: fifo_rdata_i.data};
              end else if (!head_idle) begin
                // /E/, or an unknown control character inside a frame
                line_nxt = '{en: 1'b1, er: 1'b1, data: 8'h00};
              end
            end
          end
        end
        ST_DISCARD: begin
          if (fifo_rvalid_i) begin
            if (head_start) begin
              state_nxt = ST_GAP;  // /T/ never came: the next frame is sent normally
            end else begin
              pop = 1'b1;
              if (head_term) begin
                state_nxt = ST_GAP;
              end
            end
          end
        end
        default: state_nxt = ST_GAP;
      endcase
    end
  end

  assign fifo_rready_o = pop && slot;
  assign flush_o       = flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_GAP;
    end else if (slot) begin
      state_q <= state_nxt;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launched_q <= '0;
    end else if (slot && launch_take) begin
      launched_q <= launched_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      underrun_tgl_q <= 1'b0;
    end else if (slot && underrun) begin
      underrun_tgl_q <= ~underrun_tgl_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_q <= LINE_IDLE;
    end else if (slot) begin
      line_q <= line_nxt;
    end
  end

  // low nibble first: the first line cycle of a slot sends the new byte's bits [LINE_W-1:0]
  assign txd_nxt = slot ? line_nxt.data[LINE_W-1:0] : line_q.data[LINE_W*phase_q+:LINE_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txd_q   <= '0;
      tx_en_q <= 1'b0;
      tx_er_q <= 1'b0;
    end else begin
      txd_q   <= txd_nxt;
      tx_en_q <= slot ? line_nxt.en : line_q.en;
      tx_er_q <= slot ? line_nxt.er : line_q.er;
    end
  end

  assign underrun_tgl_o = underrun_tgl_q;
  assign txd_o          = txd_q;
  assign tx_en_o        = tx_en_q;
  assign tx_er_o        = tx_er_q;

endmodule
