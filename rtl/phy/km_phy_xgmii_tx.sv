// XGMII transmit adapter, PHY side: one FIFO word per xgmii_tx_clk, idle when empty between
// frames, launch hold of held words, /E/ /T/ and discard on an underrun.
module km_phy_xgmii_tx
  import km_pkg::*;
  import km_phy_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    // FIFO read side, first-word fall-through
    input  logic                     fifo_rvalid_i,
    output logic                     fifo_rready_o,
    input  km_xgmii_t                fifo_rdata_i,
    // launch count of this adapter (Gray, clk_core)
    input  logic      [LAUNCH_W-1:0] launch_gray_i,
    // held frames the core side discarded (Gray, clk_core)
    input  logic      [LAUNCH_W-1:0] skip_gray_i,
    // flush request from the core side (registered there); asserts without a clock
    input  logic                     flush_req_n_i,
    output logic                     flush_o,
    output logic                     underrun_tgl_o,
    output logic      [        63:0] txd_o,
    output logic      [         7:0] txc_o
);

  typedef enum logic [1:0] {
    ST_GAP     = 2'd0,  // between frames
    ST_FRAME   = 2'd1,  // /S/ sent, /T/ not yet
    ST_DISCARD = 2'd2   // underrun: drop the rest of the frame up to its /T/
  } tx_state_e;

  localparam logic [63:0] IDLE_D = {LANES{XGMII_IDLE}};
  localparam logic [7:0] ALL_CTRL = '1;
  // underrun: /E/ on lane 0, /T/ on lane 1 ends the frame in the same word
  localparam logic [63:0] ERROR_D = {{(LANES - 2) {XGMII_IDLE}}, XGMII_TERM, XGMII_ERROR};

  tx_state_e                state_q;
  tx_state_e                state_nxt;
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [LAUNCH_W-1:0] launch_gray_sync;  // only the binary count is compared
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [LAUNCH_W-1:0] launch_cnt_sync;
  logic      [LAUNCH_W-1:0] launched_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [LAUNCH_W-1:0] skip_gray_sync;  // only the binary count is used
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [LAUNCH_W-1:0] skip_cnt_sync;
  logic      [LAUNCH_W-1:0] launch_ahead;
  logic                     flush_n;
  logic                     flush;
  logic                     launch_take;
  logic                     released;
  logic                     head_start;
  logic                     head_term;
  logic                     pop;
  logic                     underrun;
  logic                     underrun_tgl_q;
  logic      [        63:0] txd_nxt;
  logic      [         7:0] txc_nxt;
  logic      [        63:0] txd_q;
  logic      [         7:0] txc_q;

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

  assign flush        = !flush_n;

  // a held frame may go while the core has issued more launches than this adapter has used
  // Launches issued minus held frames sent, flushed or discarded; negative while a discarded
  // frame's launch is still to come.
  assign launch_ahead = launch_cnt_sync - launched_q - skip_cnt_sync;
  assign released     = !launch_ahead[LAUNCH_W-1] && (launch_ahead != '0);
  assign head_start   = km_phy_has_start(fifo_rdata_i.c, fifo_rdata_i.d);
  assign head_term    = km_phy_has_term(fifo_rdata_i.c, fifo_rdata_i.d);

  always_comb begin
    state_nxt   = state_q;
    pop         = 1'b0;
    launch_take = 1'b0;
    underrun    = 1'b0;
    txd_nxt     = IDLE_D;
    txc_nxt     = ALL_CTRL;
    if (flush) begin
      // empty the FIFO unsent; a frame cut by a stopped clock ends with /E/ /T/
      pop         = fifo_rvalid_i;
      launch_take = fifo_rvalid_i && fifo_rdata_i.hold;
      state_nxt   = ST_GAP;
      if (state_q == ST_FRAME) begin
        txd_nxt = ERROR_D;
      end
    end else begin
      unique case (state_q)
        ST_GAP, ST_FRAME: begin
          if (!fifo_rvalid_i) begin
            if (state_q == ST_FRAME) begin
              underrun  = 1'b1;
              txd_nxt   = ERROR_D;
              state_nxt = ST_DISCARD;
            end
          end else if (!(fifo_rdata_i.hold && !released)) begin
            pop         = 1'b1;
            launch_take = fifo_rdata_i.hold;
            txd_nxt     = fifo_rdata_i.d;
            txc_nxt     = fifo_rdata_i.c;
            if (head_start) begin
              state_nxt = ST_FRAME;
            end else if (head_term) begin
              state_nxt = ST_GAP;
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

  assign fifo_rready_o = pop;
  assign flush_o       = flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_GAP;
    end else begin
      state_q <= state_nxt;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launched_q <= '0;
    end else if (launch_take) begin
      launched_q <= launched_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      underrun_tgl_q <= 1'b0;
    end else if (underrun) begin
      underrun_tgl_q <= ~underrun_tgl_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txd_q <= IDLE_D;
      txc_q <= ALL_CTRL;
    end else begin
      txd_q <= txd_nxt;
      txc_q <= txc_nxt;
    end
  end

  assign underrun_tgl_o = underrun_tgl_q;
  assign txd_o          = txd_q;
  assign txc_o          = txc_q;

endmodule
