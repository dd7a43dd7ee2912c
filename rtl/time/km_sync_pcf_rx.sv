// PCF acceptance for one channel: domain, type and tc <= max_tx_delay [S10]; permanence point
// = rx_ns + max_tx_delay - (tc + wire_delay + rx_delay[rate]), held until the queue takes it.
module km_sync_pcf_rx
  import km_pkg::*;
  import km_sync_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic       [         7:0]       sync_domain_i,
    input  logic       [        31:0]       max_tx_delay_i,
    input  logic       [        31:0]       memb_ignore_i,
    input  logic       [        15:0]       wire_delay_i,
    input  logic       [NUM_RATE-1:0][15:0] rx_delay_i,
    input  logic                            pcf_vld_i,
    input  km_pcf_rx_t                      pcf_i,
    output logic                            pcf_rx_o,        // accepted (one-cycle event)
    output logic                            pcf_drop_o,      // refused (one-cycle event)
    output logic                            out_vld_o,
    output sync_pcf_t                       out_o,
    input  logic                            out_rdy_i
);

  localparam int TC_FRAC_W = 16;
  localparam int DELTA_W = 34;  // max_tx_delay - tc - delays, signed
  localparam int NIB_W = 4;  // 0..8 bits of one membership byte
  localparam int MEMB_BYTES = 4;

  typedef logic signed [DELTA_W-1:0] delta_t;

  // ---------------------------------------------------------------- a1: checks
  logic       a1_vld_q;
  km_pcf_rx_t a1_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) a1_vld_q <= 1'b0;
    else a1_vld_q <= pcf_vld_i;
  end
  always_ff @(posedge clk) begin
    if (pcf_vld_i) a1_q <= pcf_i;
  end

  logic [47:0] tc_ns;
  logic        tc_ok;
  logic        type_ok;
  logic        accept_a1;
  assign tc_ns = a1_q.f.tc[63:TC_FRAC_W];
  assign tc_ok = (tc_ns[47:32] == '0) && (tc_ns[31:0] <= max_tx_delay_i);
  assign type_ok = (a1_q.f.pcf_type == PCF_IN) || (a1_q.f.pcf_type == PCF_CS)
      || (a1_q.f.pcf_type == PCF_CA);
  assign accept_a1 = (a1_q.f.domain == sync_domain_i) && type_ok && tc_ok;

  // ---------------------------------------------------------------- a2: partial sums
  logic                                   a2_vld_q;
  km_pcf_rx_t                             a2_q;
  logic       [          31:0]            a2_margin_q;  // max_tx_delay - tc, >= 0
  logic       [          16:0]            a2_delays_q;  // wire + rx delay
  logic       [MEMB_BYTES-1:0][NIB_W-1:0] a2_nib_q;  // counted membership bits per byte
  logic       [MEMB_BYTES-1:0][NIB_W-1:0] nib;

  always_comb begin
    for (int b = 0; b < MEMB_BYTES; b++) begin
      nib[b] = '0;
      for (int i = 0; i < 8; i++) begin
        nib[b] = nib[b] + NIB_W'(a1_q.f.membership[8*b+i] && !memb_ignore_i[8*b+i]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a2_vld_q   <= 1'b0;
      pcf_rx_o   <= 1'b0;
      pcf_drop_o <= 1'b0;
    end else begin
      a2_vld_q   <= a1_vld_q && accept_a1;
      pcf_rx_o   <= a1_vld_q && accept_a1;
      pcf_drop_o <= a1_vld_q && !accept_a1;
    end
  end

  always_ff @(posedge clk) begin
    if (a1_vld_q) begin
      a2_q        <= a1_q;
      a2_margin_q <= max_tx_delay_i - tc_ns[31:0];
      a2_delays_q <= 17'(wire_delay_i) + 17'(rx_delay_i[a1_q.rate]);
      a2_nib_q    <= nib;
    end
  end

  // ---------------------------------------------------------------- a3: delta
  logic                        a3_vld_q;
  km_pcf_rx_t                  a3_q;
  delta_t                      a3_delta_q;
  logic       [MEMB_CNT_W-1:0] a3_cnt_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) a3_vld_q <= 1'b0;
    else a3_vld_q <= a2_vld_q;
  end
  always_ff @(posedge clk) begin
    if (a2_vld_q) begin
      a3_q <= a2_q;
      a3_delta_q <= delta_t'({2'b00, a2_margin_q}) - delta_t'({17'd0, a2_delays_q});
      a3_cnt_q   <= (MEMB_CNT_W'(a2_nib_q[0]) + MEMB_CNT_W'(a2_nib_q[1]))
          + (MEMB_CNT_W'(a2_nib_q[2]) + MEMB_CNT_W'(a2_nib_q[3]));
    end
  end

  // ---------------------------------------------------------------- a4, a5: 64-bit add in halves
  logic                        a4_vld_q;
  km_pcf_rx_t                  a4_q;
  logic       [          31:0] a4_lo_q;
  logic                        a4_carry_q;
  logic       [          31:0] a4_delta_hi_q;  // sign extension of delta
  logic       [MEMB_CNT_W-1:0] a4_cnt_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) a4_vld_q <= 1'b0;
    else a4_vld_q <= a3_vld_q;
  end
  always_ff @(posedge clk) begin
    if (a3_vld_q) begin
      a4_q <= a3_q;
      a4_cnt_q <= a3_cnt_q;
      {a4_carry_q, a4_lo_q} <= 33'(a3_q.rx_ns[31:0]) + 33'(a3_delta_q[31:0]);
      a4_delta_hi_q <= {{(64 - DELTA_W) {a3_delta_q[DELTA_W-1]}}, a3_delta_q[DELTA_W-1:32]};
    end
  end

  // output register, held until the queue takes it
  logic out_load;
  assign out_load = a4_vld_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_vld_o <= 1'b0;
    else if (out_load) out_vld_o <= 1'b1;
    else if (out_rdy_i) out_vld_o <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      out_o <= '{
          perm_ns: {a4_q.rx_ns[63:32] + a4_delta_hi_q + 32'(a4_carry_q), a4_lo_q},
          ch: a4_q.ch,
          pcf_type: a4_q.f.pcf_type,
          prio: a4_q.f.prio,
          ic: a4_q.f.ic,
          membership: a4_q.f.membership,
          cnt: a4_cnt_q
      };
    end
  end

  // tc fraction below a ns and the other fields are not needed after acceptance
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_fields;
  assign unused_fields = ^{a4_q.f.tc, a4_q.f.domain, a4_q.rate, a2_q.f.tc, a3_q.f.tc, tc_ns};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
