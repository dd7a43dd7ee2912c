// Transmit gate of one PHY adapter, clk_core: passes words while the adapter's clock runs,
// discards whole frames while it is stopped, and flushes the adapter before it carries again.
module km_phy_tx_gate
  import km_pkg::*;
  import km_phy_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     dead_i,         // this adapter's PHY clock is stopped
    // words tagged for this adapter
    input  logic                     in_vld_i,
    output logic                     in_rdy_o,
    input  km_xgmii_t                in_word_i,
    // to the FIFO (XGMII) or the gearbox (GMII/MII)
    output logic                     out_vld_o,
    input  logic                     out_rdy_i,
    output km_xgmii_t                out_word_o,
    input  logic                     fifo_empty_i,   // FIFO and gearbox empty, write-side view
    // flush handshake with the PHY side
    output logic                     flush_req_n_o,  // registered; asserts asynchronously there
    input  logic                     flush_ack_i,    // PHY-side flush level, PHY clock
    // held frames discarded here, so the adapter's launch count stays aligned [T1]
    output logic      [LAUNCH_W-1:0] skip_gray_o,
    output logic                     drop_o          // one per frame cut or dropped here
);

  typedef enum logic [1:0] {
    ST_LIVE   = 2'd0,  // words pass
    ST_DEAD   = 2'd1,  // clock stopped: frames discarded, PHY side flushing
    ST_FLUSH  = 2'd2,  // clock back: wait until the PHY side has emptied the FIFO
    ST_RESUME = 2'd3   // flush released: wait until the PHY side has seen it
  } gate_state_e;

  gate_state_e                state_q;
  gate_state_e                state_nxt;
  logic                       flush_req_n_q;
  logic                       flush_ack_sync;
  logic                       stream_open_q;  // the MAC is inside a frame for this adapter
  logic                       stream_open_nxt;
  logic                       in_take;
  logic                       in_start;
  logic                       in_term;
  logic                       discard;
  logic                       stall_keep;  // stopped with a word offered and not yet taken
  logic                       kept_vld_q;
  km_xgmii_t                  kept_word_q;
  logic                       skip_step;
  logic        [LAUNCH_W-1:0] skip_bin_q;
  logic        [LAUNCH_W-1:0] skip_gray_q;
  logic        [LAUNCH_W-1:0] skip_bin_nxt;
  logic                       drop_q;

  // reset value 1: the PHY side starts in flush, asserted with the reset
  km_sync_2ff #(
      .WIDTH    (1),
      .RESET_VAL(1'b1)
  ) u_ack_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (flush_ack_i),
      .q    (flush_ack_sync)
  );

  assign in_start = km_phy_has_start(in_word_i.c, in_word_i.d);
  assign in_term  = km_phy_has_term(in_word_i.c, in_word_i.d);

  // Pass while live. Otherwise drop the frame the MAC is in and hold back a new one. A word the
  // FIFO had not taken when the clock stopped stays offered (valid never drops) and is flushed
  // on the PHY side once the clock returns.
  always_comb begin
    unique case (state_q)
      ST_LIVE: in_rdy_o = out_rdy_i || dead_i;
      ST_DEAD: in_rdy_o = 1'b1;
      default: in_rdy_o = stream_open_q;
    endcase
  end

  assign in_take = in_vld_i && in_rdy_o;
  assign discard = in_take && (state_q != ST_LIVE);
  assign stall_keep = (state_q == ST_LIVE) && dead_i && in_vld_i && !out_rdy_i;
  assign stream_open_nxt = in_take ? (in_start || (stream_open_q && !in_term)) : stream_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_vld_q <= 1'b0;
    end else if (stall_keep || (kept_vld_q && out_rdy_i)) begin
      kept_vld_q <= stall_keep;
    end
  end

  // datapath: qualified by kept_vld_q
  always_ff @(posedge clk) begin
    if (stall_keep) begin
      kept_word_q <= in_word_i;
    end
  end

  assign out_vld_o  = (state_q == ST_LIVE) ? in_vld_i : kept_vld_q;
  assign out_word_o = (state_q == ST_LIVE) ? in_word_i : kept_word_q;

  always_comb begin
    state_nxt = state_q;
    unique case (state_q)
      ST_LIVE: begin
        // stopped while in use: offered a word, or holding words for the line
        if (dead_i && (in_vld_i || !fifo_empty_i)) begin
          state_nxt = ST_DEAD;
        end
      end
      ST_DEAD: begin
        if (!dead_i) begin
          state_nxt = ST_FLUSH;
        end
      end
      ST_FLUSH: begin
        if (dead_i && in_vld_i) begin
          state_nxt = ST_DEAD;
        end else if (!dead_i && flush_ack_sync && fifo_empty_i && !kept_vld_q) begin
          state_nxt = ST_RESUME;
        end
      end
      ST_RESUME: begin
        if (dead_i && in_vld_i) begin
          state_nxt = ST_DEAD;
        end else if (!flush_ack_sync && !stream_open_nxt) begin
          state_nxt = ST_LIVE;
        end
      end
      default: state_nxt = ST_FLUSH;
    endcase
  end

  // a held word dropped here; one the FIFO still takes is counted by the adapter's flush
  assign skip_step    = discard && in_word_i.hold;
  assign skip_bin_nxt = skip_bin_q + LAUNCH_W'(skip_step);

  // the flush request is a flop of its own: it feeds an asynchronous reset input there
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= ST_FLUSH;
      flush_req_n_q <= 1'b0;
    end else begin
      state_q       <= state_nxt;
      flush_req_n_q <= (state_nxt == ST_LIVE) || (state_nxt == ST_RESUME);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_open_q <= 1'b0;
    end else begin
      stream_open_q <= stream_open_nxt;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skip_bin_q  <= '0;
      skip_gray_q <= '0;
    end else if (skip_step) begin
      skip_bin_q  <= skip_bin_nxt;
      skip_gray_q <= skip_bin_nxt ^ (skip_bin_nxt >> 1);
    end
  end

  // A frame is lost once: cut when the clock stops inside it, or dropped from its start word on.
  // The tail of a frame already past the gate and still in the FIFO goes uncounted.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_q <= 1'b0;
    end else begin
      drop_q <= ((state_q == ST_LIVE) && (state_nxt == ST_DEAD) && (stream_open_q || stream_open_nxt))
          || (discard && in_start);
    end
  end

  assign drop_o        = drop_q;
  assign flush_req_n_o = flush_req_n_q;
  assign skip_gray_o   = skip_gray_q;

endmodule
