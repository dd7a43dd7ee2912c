// Per-port counters in flops: 32-bit saturating event counters and 64-bit octet counters (split
// add, registered carry); host read or clear one word per request, answered the next cycle.
module km_stats_port
  import km_pkg::*;
  import km_host_pkg::*;
#(
    localparam int DIAG_PORT_CTR = 4
) (
    input logic clk,
    input logic rst_n,
    input km_port_evt_t [NUM_CH-1:0] evt_i,
    input logic host_vld_i,
    input logic host_we_i,  // write clears the counter
    input km_ch_t host_ch_i,
    input logic [PORT_STRIDE_LOG2-1:0] host_word_i,
    output logic host_ack_o,
    output logic [31:0] host_rdata_o,
    // counters carried by the diagnostic frame, per channel: tx, rx, fcs_err, no_buffer
    output logic [NUM_CH-1:0][DIAG_PORT_CTR-1:0][31:0] diag_ctr_o
);

  localparam int NUM_EVT = 24;
  localparam int NUM_EVT1 = 19;  // events below the octet words; the rest from PORT_EVT2_BASE
  localparam int HALF_W = 32;

  typedef enum int {
    PC_TX         = 0,
    PC_RX         = 1,
    PC_FCS_ERR    = 2,
    PC_RUNT       = 3,
    PC_OVERSIZE   = 4,
    PC_PHY_ERR    = 5,
    PC_PAUSE_RX   = 6,
    PC_ABORT      = 7,
    PC_UNDERRUN   = 8,
    PC_NO_BUFFER  = 9,
    PC_UNKNOWN_VL = 10,
    PC_ADDR_DROP  = 11,
    PC_PCF_RX     = 12,
    PC_PCF_DROP   = 13,
    PC_HOL_DROP   = 14,
    PC_TT_EMPTY   = 15,
    PC_TT_LATE    = 16,
    PC_TT_FLUSH   = 17,
    PC_Q_DROP     = 18,
    PC_SHUF_LATE  = 19,
    PC_PHY_DEAD   = 20,
    PC_SFD_DROP   = 21,
    PC_ADPT_DROP  = 22,
    PC_TX_VL_DROP = 23
  } port_ctr_e;

  // one octet counter: low half adds the length, the carry goes into the high half a cycle later
  typedef struct packed {
    logic [HALF_W-1:0] hi;
    logic              carry;
    logic [HALF_W-1:0] lo;
  } octets_t;

  km_port_evt_t [NUM_CH-1:0]                          evt_q;
  logic         [NUM_CH-1:0][NUM_EVT-1:0]             evt_bits;
  logic         [NUM_CH-1:0][NUM_EVT-1:0][HALF_W-1:0] cnt_q;
  octets_t      [NUM_CH-1:0]                          tx_oct_q;
  octets_t      [NUM_CH-1:0]                          rx_oct_q;
  logic         [NUM_CH-1:0][ HALF_W-1:0]             tx_hi_snap_q;
  logic         [NUM_CH-1:0][ HALF_W-1:0]             rx_hi_snap_q;
  logic                                               ack_q;
  logic         [      31:0]                          rdata_q;
  logic         [      31:0]                          rdata_nxt;

  // host word of event counter k
  function automatic logic [PORT_STRIDE_LOG2-1:0] evt_word(int k);
    return PORT_STRIDE_LOG2'(k < NUM_EVT1 ? k : k - NUM_EVT1 + PORT_EVT2_BASE);
  endfunction

  function automatic logic [HALF_W-1:0] sat_inc(logic [HALF_W-1:0] v, logic inc);
    return (inc && v != '1) ? v + HALF_W'(1) : v;
  endfunction

  function automatic octets_t oct_next(octets_t o, logic add, km_len_t len, logic clear);
    octets_t            n;
    logic    [HALF_W:0] sum;
    sum     = {1'b0, o.lo} + (HALF_W + 1)'(add ? len : '0);
    n.lo    = sum[HALF_W-1:0];
    n.carry = sum[HALF_W];
    n.hi    = o.hi + HALF_W'(o.carry);
    if (clear) begin
      n.lo    = HALF_W'(add ? len : '0);
      n.carry = 1'b0;
      n.hi    = '0;
    end
    return n;
  endfunction

  // events arrive OR-ed from several units: register them before the counter adds
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) evt_q <= '0;
    else evt_q <= evt_i;
  end

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      evt_bits[c][PC_TX]         = evt_q[c].tx;
      evt_bits[c][PC_RX]         = evt_q[c].rx;
      evt_bits[c][PC_FCS_ERR]    = evt_q[c].fcs_err;
      evt_bits[c][PC_RUNT]       = evt_q[c].runt;
      evt_bits[c][PC_OVERSIZE]   = evt_q[c].oversize;
      evt_bits[c][PC_PHY_ERR]    = evt_q[c].phy_err;
      evt_bits[c][PC_PAUSE_RX]   = evt_q[c].pause_rx;
      evt_bits[c][PC_ABORT]      = evt_q[c].abort;
      evt_bits[c][PC_UNDERRUN]   = evt_q[c].underrun;
      evt_bits[c][PC_NO_BUFFER]  = evt_q[c].no_buffer;
      evt_bits[c][PC_UNKNOWN_VL] = evt_q[c].unknown_vl;
      evt_bits[c][PC_ADDR_DROP]  = evt_q[c].addr_drop;
      evt_bits[c][PC_PCF_RX]     = evt_q[c].pcf_rx;
      evt_bits[c][PC_PCF_DROP]   = evt_q[c].pcf_drop;
      evt_bits[c][PC_HOL_DROP]   = evt_q[c].hol_drop;
      evt_bits[c][PC_TT_EMPTY]   = evt_q[c].tt_empty;
      evt_bits[c][PC_TT_LATE]    = evt_q[c].tt_late;
      evt_bits[c][PC_TT_FLUSH]   = evt_q[c].tt_flush;
      evt_bits[c][PC_Q_DROP]     = evt_q[c].q_drop;
      evt_bits[c][PC_SHUF_LATE]  = evt_q[c].shuffle_late;
      evt_bits[c][PC_PHY_DEAD]   = evt_q[c].phy_dead;
      evt_bits[c][PC_SFD_DROP]   = evt_q[c].sfd_drop;
      evt_bits[c][PC_ADPT_DROP]  = evt_q[c].adapter_drop;
      evt_bits[c][PC_TX_VL_DROP] = evt_q[c].tx_vl_drop;
    end
  end

  // a clear that meets an event leaves the counter at one, so the event is not lost
  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
    logic port_sel;
    assign port_sel = host_vld_i && host_ch_i == km_ch_t'(c);

    for (genvar k = 0; k < NUM_EVT; k++) begin : g_ctr
      logic clear;
      logic cnt_en;
      assign clear  = port_sel && host_we_i && host_word_i == evt_word(k);
      assign cnt_en = evt_bits[c][k] || clear;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) cnt_q[c][k] <= '0;
        else if (cnt_en)
          cnt_q[c][k] <= clear ? HALF_W'(evt_bits[c][k]) : sat_inc(cnt_q[c][k], 1'b1);
      end
    end

    logic tx_clear;
    logic rx_clear;
    logic tx_oct_en;
    logic rx_oct_en;
    logic tx_snap_en;
    logic rx_snap_en;
    assign tx_clear = port_sel && host_we_i &&
        (host_word_i == PORT_STRIDE_LOG2'(PORT_TX_OCT_LO) ||
         host_word_i == PORT_STRIDE_LOG2'(PORT_TX_OCT_HI));
    assign rx_clear = port_sel && host_we_i &&
        (host_word_i == PORT_STRIDE_LOG2'(PORT_RX_OCT_LO) ||
         host_word_i == PORT_STRIDE_LOG2'(PORT_RX_OCT_HI));
    assign tx_oct_en = evt_q[c].tx || tx_oct_q[c].carry || tx_clear;
    assign rx_oct_en = evt_q[c].rx || rx_oct_q[c].carry || rx_clear;
    // reading LO latches the matching HI, pending carry included
    assign tx_snap_en = port_sel && !host_we_i && host_word_i == PORT_STRIDE_LOG2'(PORT_TX_OCT_LO);
    assign rx_snap_en = port_sel && !host_we_i && host_word_i == PORT_STRIDE_LOG2'(PORT_RX_OCT_LO);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) tx_oct_q[c] <= '0;
      else if (tx_oct_en)
        tx_oct_q[c] <= oct_next(tx_oct_q[c], evt_q[c].tx, evt_q[c].tx_octets, tx_clear);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) rx_oct_q[c] <= '0;
      else if (rx_oct_en)
        rx_oct_q[c] <= oct_next(rx_oct_q[c], evt_q[c].rx, evt_q[c].rx_octets, rx_clear);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) tx_hi_snap_q[c] <= '0;
      else if (tx_snap_en) tx_hi_snap_q[c] <= tx_oct_q[c].hi + HALF_W'(tx_oct_q[c].carry);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) rx_hi_snap_q[c] <= '0;
      else if (rx_snap_en) rx_hi_snap_q[c] <= rx_oct_q[c].hi + HALF_W'(rx_oct_q[c].carry);
    end

    assign diag_ctr_o[c][0] = cnt_q[c][PC_TX];
    assign diag_ctr_o[c][1] = cnt_q[c][PC_RX];
    assign diag_ctr_o[c][2] = cnt_q[c][PC_FCS_ERR];
    assign diag_ctr_o[c][3] = cnt_q[c][PC_NO_BUFFER];
  end

  // read mux; out-of-range words read 0 (the host interface already refused them)
  always_comb begin
    rdata_nxt = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      if (host_ch_i == km_ch_t'(c)) begin
        for (int k = 0; k < NUM_EVT; k++) begin
          if (host_word_i == evt_word(k)) rdata_nxt = cnt_q[c][k];
        end
        if (host_word_i == PORT_STRIDE_LOG2'(PORT_TX_OCT_LO)) rdata_nxt = tx_oct_q[c].lo;
        if (host_word_i == PORT_STRIDE_LOG2'(PORT_TX_OCT_HI)) rdata_nxt = tx_hi_snap_q[c];
        if (host_word_i == PORT_STRIDE_LOG2'(PORT_RX_OCT_LO)) rdata_nxt = rx_oct_q[c].lo;
        if (host_word_i == PORT_STRIDE_LOG2'(PORT_RX_OCT_HI)) rdata_nxt = rx_hi_snap_q[c];
      end
    end
    if (host_we_i) rdata_nxt = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_q   <= 1'b0;
      rdata_q <= '0;
    end else if (host_vld_i || ack_q) begin
      ack_q   <= host_vld_i;
      rdata_q <= host_vld_i ? rdata_nxt : '0;
    end
  end

  assign host_ack_o   = ack_q;
  assign host_rdata_o = rdata_q;

endmodule
