// Configuration checks of the sync engine (SYNC_CFG) and the integration window clamped to its
// bound, recomputed every cycle from the static registers in three stages.
module km_sync_cfg
  import km_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  km_regs_t              regs_i,
    input  km_rate_e [NUM_CH-1:0] rate_i,     // active-bank port rates
    output logic     [       4:0] cfg_err_o,  // frame, pit low, pit high, window, async
    output logic     [      31:0] win_max_o,  // ic_dur - precision - margin, 0 if below
    output logic     [      31:0] win_o       // min(int_window, win_max)
);

  localparam logic [31:0] MARGIN_NS = 32'd64;  // release and pipeline latency, as the selection
  localparam logic [17:0] RX_PIPE_NS = 18'd200;  // PCF end at the MAC to its queue entry
  localparam int CNT_W = 6;
  localparam int NIB_W = 4;
  localparam int MEMB_BYTES = 4;

  // SFD and 64 bytes of a PCF, by km_rate_e (10G, 1G, 100M)
  function automatic logic [17:0] frame_ns(km_rate_e rate);
    unique case (rate)
      KM_RATE_10G: return 18'd52;
      KM_RATE_1G:  return 18'd520;
      default:     return 18'd5200;
    endcase
  endfunction

  // ---------------------------------------------------------------- c1: partial sums
  logic [    NUM_CH-1:0][     17:0] c1_need_q;  // frame + wire + rx delay + queue latency
  logic [    NUM_CH-1:0]            c1_on_q;
  logic [          31:0]            c1_prec_q;  // precision + margin
  logic [MEMB_BYTES-1:0][NIB_W-1:0] c1_nib_q;  // counted bits per byte
  logic [MEMB_BYTES-1:0][NIB_W-1:0] nib;

  always_comb begin
    for (int b = 0; b < MEMB_BYTES; b++) begin
      nib[b] = '0;
      for (int i = 0; i < 8; i++) nib[b] = nib[b] + NIB_W'(!regs_i.memb_ignore[8*b+i]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c1_need_q <= '0;
      c1_on_q   <= '0;
      c1_prec_q <= '0;
      c1_nib_q  <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        c1_need_q[c] <= frame_ns(rate_i[c]) + 18'(regs_i.wire_delay[c]) +
            18'(regs_i.rx_delay[c][rate_i[c]]) + RX_PIPE_NS;
      end
      c1_on_q   <= regs_i.ch_en;
      c1_prec_q <= 32'(regs_i.precision) + MARGIN_NS;
      c1_nib_q  <= nib;
    end
  end

  // ---------------------------------------------------------------- c2: compares and sums
  logic             c2_frame_q;
  logic             c2_pit_low_q;
  logic [     32:0] c2_pit_sum_q;  // expected_pit + precision + margin
  logic [     32:0] c2_win_max_q;  // ic_dur - precision - margin, signed
  logic [CNT_W-1:0] c2_counted_q;
  logic             frame_bad;

  always_comb begin
    frame_bad = 1'b0;
    for (int c = 0; c < NUM_CH; c++) begin
      if (c1_on_q[c] && (regs_i.max_tx_delay < 32'(c1_need_q[c]))) frame_bad = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c2_frame_q   <= 1'b0;
      c2_pit_low_q <= 1'b0;
      c2_pit_sum_q <= '0;
      c2_win_max_q <= '0;
      c2_counted_q <= '0;
    end else begin
      c2_frame_q <= frame_bad;
      c2_pit_low_q <= regs_i.expected_pit < c1_prec_q;
      c2_pit_sum_q <= 33'(regs_i.expected_pit) + 33'(c1_prec_q);
      c2_win_max_q <= 33'(regs_i.ic_dur) - 33'(c1_prec_q);
      c2_counted_q <= (CNT_W'(c1_nib_q[0]) + CNT_W'(c1_nib_q[1]))
          + (CNT_W'(c1_nib_q[2]) + CNT_W'(c1_nib_q[3]));
    end
  end

  // ---------------------------------------------------------------- c3: results
  logic [31:0] win_max;
  assign win_max = c2_win_max_q[32] ? '0 : c2_win_max_q[31:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_err_o <= '0;
      win_max_o <= '0;
      win_o     <= '0;
    end else begin
      cfg_err_o[0] <= c2_frame_q;
      cfg_err_o[1] <= c2_pit_low_q;
      cfg_err_o[2] <= c2_pit_sum_q >= 33'(regs_i.ic_dur);
      cfg_err_o[3] <= 32'(regs_i.int_window) > win_max;
      cfg_err_o[4] <= (regs_i.async_threshold != '0)
          && ({1'b0, regs_i.async_threshold} <= {1'b0, c2_counted_q} >> 1);
      win_max_o <= win_max;
      win_o <= (32'(regs_i.int_window) > win_max) ? win_max : 32'(regs_i.int_window);
    end
  end

  // the register file is broadcast; only the sync timing fields are checked here
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_regs;
  assign unused_regs = ^regs_i;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
