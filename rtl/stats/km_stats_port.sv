// Per-port counters in RAM: each event bit and octet length lands in a small per-counter delta in
// flops; a sweep folds one delta per cycle into its RAM word, and a host access is an op of that
// sweep, so a read returns every event up to it and read-and-clear loses none.
module km_stats_port
  import km_pkg::*;
  import km_host_pkg::*;
#(
    localparam int DIAG_PORT_CTR = 4
) (
    input logic clk,
    input logic rst_n,
    input km_port_evt_t [NUM_CH-1:0] evt_i,
    input logic host_vld_i,  // one cycle; at most one outstanding
    input logic host_we_i,  // write clears the counter
    input logic read_clear_i,  // a read also clears the counter
    input km_ch_t host_ch_i,
    input logic [PORT_STRIDE_LOG2-1:0] host_word_i,
    output logic host_ack_o,
    output logic [31:0] host_rdata_o,
    // counters carried by the diagnostic frame, per channel: tx, rx, fcs_err, no_buffer; copies
    // taken as the sweep writes them, at most one pass old
    output logic [NUM_CH-1:0][DIAG_PORT_CTR-1:0][31:0] diag_ctr_o
);

  localparam int NUM_EVT = 24;
  localparam int NUM_EVT1 = 19;  // events below the octet words; the rest from PORT_EVT2_BASE
  localparam int NUM_OCT = 2;  // tx, rx
  localparam int NUM_SLOT = NUM_EVT + NUM_OCT;  // sweep slots per channel: events, then octets
  localparam int SLOT_W = $clog2(NUM_SLOT);
  localparam int CTR_W = 32;
  localparam int OCT_W = 64;
  // The sweep visits a slot every NUM_CH * NUM_SLOT cycles, plus one per host op (one op per 4
  // cycles at most): 98 cycles flight. A delta takes one event per cycle for 255 cycles.
  localparam int DELTA_W = 8;
  localparam int OCT_DELTA_W = LEN_W + DELTA_W;
  localparam int EVT_DEPTH = NUM_CH << SLOT_W;  // word {ch, slot}
  localparam int EVT_AW = $clog2(EVT_DEPTH);
  localparam int OCT_DEPTH = NUM_CH * NUM_OCT;  // word {ch, rx}
  localparam int OCT_AW = $clog2(OCT_DEPTH);
  localparam int OCT_SLOT_TX = NUM_EVT;
  localparam int OCT_SLOT_RX = NUM_EVT + 1;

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

  typedef struct packed {
    logic                   vld;
    logic                   host;     // answer the host
    logic                   clear;    // write 0 after reading
    logic                   snap_rd;  // host read of an octet HI word: the latched half
    logic                   oct;      // octet slot
    km_ch_t                 ch;
    logic [SLOT_W-1:0]      slot;
    logic [OCT_DELTA_W-1:0] delta;    // taken from the flops at issue
  } op_t;

  // host word of event counter k
  function automatic logic [PORT_STRIDE_LOG2-1:0] evt_word(int k);
    return PORT_STRIDE_LOG2'(k < NUM_EVT1 ? k : k - NUM_EVT1 + PORT_EVT2_BASE);
  endfunction

  function automatic logic [EVT_AW-1:0] evt_addr(km_ch_t ch, logic [SLOT_W-1:0] slot);
    return EVT_AW'({ch, slot});
  endfunction

  function automatic logic [OCT_AW-1:0] oct_addr(km_ch_t ch, logic [SLOT_W-1:0] slot);
    return OCT_AW'({ch, slot == SLOT_W'(OCT_SLOT_RX)});
  endfunction

  // ---------------------------------------------------------------- events in
  // events arrive OR-ed from several units: register them before the deltas
  km_port_evt_t [NUM_CH-1:0]              evt_q;
  logic         [NUM_CH-1:0][NUM_EVT-1:0] evt_bits;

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

  // ---------------------------------------------------------------- issue (s0)
  // The host op takes the cycle; otherwise the sweep visits its next slot.
  km_ch_t              sweep_ch_q;
  logic   [SLOT_W-1:0] sweep_slot_q;
  logic   [SLOT_W-1:0] host_slot;
  logic                host_word_ok;
  logic                host_oct;
  op_t                 iss;

  always_comb begin
    host_slot = '0;
    host_word_ok = 1'b0;
    for (int k = 0; k < NUM_EVT; k++) begin
      if (host_word_i == evt_word(k)) begin
        host_slot = SLOT_W'(k);
        host_word_ok = 1'b1;
      end
    end
    if (host_word_i == PORT_STRIDE_LOG2'(PORT_TX_OCT_LO) ||
        host_word_i == PORT_STRIDE_LOG2'(PORT_TX_OCT_HI)) begin
      host_slot = SLOT_W'(OCT_SLOT_TX);
      host_word_ok = 1'b1;
    end
    if (host_word_i == PORT_STRIDE_LOG2'(PORT_RX_OCT_LO) ||
        host_word_i == PORT_STRIDE_LOG2'(PORT_RX_OCT_HI)) begin
      host_slot = SLOT_W'(OCT_SLOT_RX);
      host_word_ok = 1'b1;
    end
    if (32'(host_ch_i) >= NUM_CH) host_word_ok = 1'b0;
  end

  assign host_oct = host_slot >= SLOT_W'(NUM_EVT);

  // the delta of the issued slot is taken here and restarts from this cycle's event
  logic [NUM_CH-1:0][NUM_EVT-1:0][DELTA_W-1:0] delta_q;
  logic [NUM_CH-1:0][NUM_OCT-1:0][OCT_DELTA_W-1:0] oct_delta_q;
  logic [OCT_DELTA_W-1:0] taken;

  always_comb begin
    iss = '0;
    if (host_vld_i) begin
      iss.vld = host_word_ok;
      iss.host = 1'b1;
      iss.ch = host_ch_i;
      iss.slot = host_slot;
      iss.oct = host_oct;
      // a HI word: a read answers the latched half, a write clears the whole counter
      iss.snap_rd = !host_we_i && (host_word_i == PORT_STRIDE_LOG2'(PORT_TX_OCT_HI) ||
                                   host_word_i == PORT_STRIDE_LOG2'(PORT_RX_OCT_HI));
      iss.clear = host_we_i || (read_clear_i && !iss.snap_rd);
    end else begin
      iss.vld  = 1'b1;
      iss.ch   = sweep_ch_q;
      iss.slot = sweep_slot_q;
      iss.oct  = sweep_slot_q >= SLOT_W'(NUM_EVT);
    end
    if (iss.snap_rd) iss.vld = 1'b0;  // no RAM op, nothing taken
    taken = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int k = 0; k < NUM_EVT; k++) begin
        if (iss.ch == km_ch_t'(c) && iss.slot == SLOT_W'(k)) taken = OCT_DELTA_W'(delta_q[c][k]);
      end
      for (int o = 0; o < NUM_OCT; o++) begin
        if (iss.ch == km_ch_t'(c) && iss.slot == SLOT_W'(NUM_EVT + o)) taken = oct_delta_q[c][o];
      end
    end
    iss.delta = iss.vld ? taken : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_ch_q   <= '0;
      sweep_slot_q <= '0;
    end else if (!host_vld_i) begin
      if (sweep_slot_q == SLOT_W'(NUM_SLOT - 1)) begin
        sweep_slot_q <= '0;
        sweep_ch_q   <= (sweep_ch_q == km_ch_t'(NUM_CH - 1)) ? '0 : sweep_ch_q + 1'b1;
      end else begin
        sweep_slot_q <= sweep_slot_q + 1'b1;
      end
    end
  end

  for (genvar c = 0; c < NUM_CH; c++) begin : g_delta
    for (genvar k = 0; k < NUM_EVT; k++) begin : g_evt
      logic take;
      assign take = iss.vld && iss.ch == km_ch_t'(c) && iss.slot == SLOT_W'(k);
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) delta_q[c][k] <= '0;
        else if (take || evt_bits[c][k])
          delta_q[c][k] <= (take ? '0 : delta_q[c][k]) + DELTA_W'(evt_bits[c][k]);
      end
    end
    for (genvar o = 0; o < NUM_OCT; o++) begin : g_oct
      logic    take;
      logic    add;
      km_len_t len;
      assign take = iss.vld && iss.ch == km_ch_t'(c) && iss.slot == SLOT_W'(NUM_EVT + o);
      assign add  = (o == 0) ? evt_q[c].tx : evt_q[c].rx;
      assign len  = (o == 0) ? evt_q[c].tx_octets : evt_q[c].rx_octets;
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) oct_delta_q[c][o] <= '0;
        else if (take || add)
          oct_delta_q[c][o] <= (take ? '0 : oct_delta_q[c][o]) + OCT_DELTA_W'(add ? len : '0);
      end
    end
  end

  // ---------------------------------------------------------------- RMW pipeline
  // s0 issue and RAM read -> s1 RAM data, forward compares -> s2 add -> wr RAM write. A write
  // lands three cycles after its read, so an op reads stale data if one of the three ops ahead
  // of it had its address: take the newest of those instead.
  op_t                    s1_q;
  op_t                    s2_q;
  logic                   wr_vld_q;
  logic                   wr_oct_q;
  km_ch_t                 wr_ch_q;
  logic   [   SLOT_W-1:0] wr_slot_q;
  logic   [    OCT_W-1:0] wr_data_q;
  logic                   w1_vld_q;
  logic                   w1_oct_q;
  km_ch_t                 w1_ch_q;
  logic   [   SLOT_W-1:0] w1_slot_q;
  logic   [    OCT_W-1:0] w1_data_q;
  logic   [    OCT_W-1:0] w2_data_q;
  logic   [    CTR_W-1:0] evt_rdata;
  logic   [    OCT_W-1:0] oct_rdata;
  logic   [    OCT_W-1:0] s2_rdata_q;
  logic   [          2:0] s2_fwd_q;  // newest first: wr, w1, w2 at s2
  logic                   s2_seen_q;  // the word was written since reset
  logic   [EVT_DEPTH-1:0] evt_seen_q;
  logic   [OCT_DEPTH-1:0] oct_seen_q;

  function automatic logic same_word(logic a_vld, logic a_oct, km_ch_t a_ch,
                                     logic [SLOT_W-1:0] a_slot, logic b_vld, logic b_oct,
                                     km_ch_t b_ch, logic [SLOT_W-1:0] b_slot);
    return a_vld && b_vld && a_oct == b_oct && a_ch == b_ch && a_slot == b_slot;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_q <= '0;
      s2_q <= '0;
      s2_fwd_q <= '0;
      s2_seen_q <= 1'b0;
    end else begin
      s1_q <= iss;
      s2_q <= s1_q;
      // the op now in s2 writes next cycle (wr), the one in wr moves to w1, w1 to w2
      s2_fwd_q <= {
        same_word(s2_q.vld, s2_q.oct, s2_q.ch, s2_q.slot, s1_q.vld, s1_q.oct, s1_q.ch, s1_q.slot),
        same_word(wr_vld_q, wr_oct_q, wr_ch_q, wr_slot_q, s1_q.vld, s1_q.oct, s1_q.ch, s1_q.slot),
        same_word(w1_vld_q, w1_oct_q, w1_ch_q, w1_slot_q, s1_q.vld, s1_q.oct, s1_q.ch, s1_q.slot)
      };
      s2_seen_q <= s1_q.oct ? oct_seen_q[oct_addr(
          s1_q.ch, s1_q.slot
      )] : evt_seen_q[evt_addr(
          s1_q.ch, s1_q.slot
      )];
    end
  end

  always_ff @(posedge clk) begin
    if (s1_q.vld) s2_rdata_q <= s1_q.oct ? oct_rdata : OCT_W'(evt_rdata);
  end

  // ---------------------------------------------------------------- s2: add
  logic [OCT_W-1:0] base;
  logic [OCT_W-1:0] sum;
  logic [  CTR_W:0] lo_sum;
  logic [CTR_W-1:0] hi_inc;

  always_comb begin
    if (s2_fwd_q[2]) base = wr_data_q;
    else if (s2_fwd_q[1]) base = w1_data_q;
    else if (s2_fwd_q[0]) base = w2_data_q;
    else if (s2_seen_q) base = s2_rdata_q;
    else base = '0;  // RAM word not written since reset
    // events saturate at 32 bits; octets wrap at 64, the high half as a carry select
    lo_sum = {1'b0, base[CTR_W-1:0]} + (CTR_W + 1)'(s2_q.delta);
    hi_inc = base[OCT_W-1:CTR_W] + CTR_W'(1);
    if (s2_q.oct) sum = {lo_sum[CTR_W] ? hi_inc : base[OCT_W-1:CTR_W], lo_sum[CTR_W-1:0]};
    else sum = OCT_W'(lo_sum[CTR_W] ? '1 : lo_sum[CTR_W-1:0]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_vld_q <= 1'b0;
      w1_vld_q <= 1'b0;
    end else begin
      wr_vld_q <= s2_q.vld;
      w1_vld_q <= wr_vld_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_q.vld) begin
      wr_oct_q  <= s2_q.oct;
      wr_ch_q   <= s2_q.ch;
      wr_slot_q <= s2_q.slot;
      wr_data_q <= s2_q.clear ? '0 : sum;
    end
    if (wr_vld_q) begin
      w1_oct_q  <= wr_oct_q;
      w1_ch_q   <= wr_ch_q;
      w1_slot_q <= wr_slot_q;
      w1_data_q <= wr_data_q;
    end
    if (w1_vld_q) w2_data_q <= w1_data_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_seen_q <= '0;
      oct_seen_q <= '0;
    end else if (wr_vld_q) begin
      if (wr_oct_q) oct_seen_q[oct_addr(wr_ch_q, wr_slot_q)] <= 1'b1;
      else evt_seen_q[evt_addr(wr_ch_q, wr_slot_q)] <= 1'b1;
    end
  end

  km_ram_1r1w #(
      .DEPTH(EVT_DEPTH),
      .WIDTH(CTR_W)
  ) u_evt_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .wen  (wr_vld_q && !wr_oct_q),
      .waddr(evt_addr(wr_ch_q, wr_slot_q)),
      .wdata(wr_data_q[CTR_W-1:0]),
      .wmask('1),
      .ren  (iss.vld && !iss.oct),
      .raddr(evt_addr(iss.ch, iss.slot)),
      .rdata(evt_rdata)
  );

  km_ram_1r1w #(
      .DEPTH(OCT_DEPTH),
      .WIDTH(OCT_W)
  ) u_oct_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .wen  (wr_vld_q && wr_oct_q),
      .waddr(oct_addr(wr_ch_q, wr_slot_q)),
      .wdata(wr_data_q),
      .wmask('1),
      .ren  (iss.vld && iss.oct),
      .raddr(oct_addr(iss.ch, iss.slot)),
      .rdata(oct_rdata)
  );

  // ---------------------------------------------------------------- host answer, HI latch
  // a read of LO latches the matching HI, before any clear; a HI read answers the latch
  logic [NUM_CH-1:0][NUM_OCT-1:0][CTR_W-1:0] hi_snap_q;
  logic                                      s1_host_q;
  logic                                      s1_we_q;
  logic                                      s2_host_q;
  logic                                      s2_we_q;
  logic [ CTR_W-1:0]                         snap_val;
  logic                                      ack_q;
  logic [ CTR_W-1:0]                         rdata_q;

  // a host request outside the map (already refused by the host interface) is answered 0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_host_q <= 1'b0;
      s1_we_q   <= 1'b0;
      s2_host_q <= 1'b0;
      s2_we_q   <= 1'b0;
    end else begin
      s1_host_q <= host_vld_i;
      s1_we_q   <= host_we_i;
      s2_host_q <= s1_host_q;
      s2_we_q   <= s1_we_q;
    end
  end

  always_comb begin
    snap_val = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int o = 0; o < NUM_OCT; o++) begin
        if (s2_q.ch == km_ch_t'(c) && s2_q.slot == SLOT_W'(NUM_EVT + o)) snap_val = hi_snap_q[c][o];
      end
    end
  end

  for (genvar c = 0; c < NUM_CH; c++) begin : g_snap
    for (genvar o = 0; o < NUM_OCT; o++) begin : g_dir
      logic snap_en;
      assign snap_en = s2_q.vld && s2_q.host && !s2_we_q && s2_q.oct &&
          s2_q.ch == km_ch_t'(c) && s2_q.slot == SLOT_W'(NUM_EVT + o);
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) hi_snap_q[c][o] <= '0;
        else if (snap_en) hi_snap_q[c][o] <= sum[OCT_W-1:CTR_W];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_q   <= 1'b0;
      rdata_q <= '0;
    end else if (ack_q || s2_host_q) begin
      ack_q <= s2_host_q;
      if (!s2_host_q || s2_we_q) rdata_q <= '0;  // a write reads 0
      else if (s2_q.snap_rd) rdata_q <= snap_val;
      else if (s2_q.vld) rdata_q <= sum[CTR_W-1:0];
      else rdata_q <= '0;
    end
  end

  assign host_ack_o   = ack_q;
  assign host_rdata_o = rdata_q;

  // ---------------------------------------------------------------- diagnostic copies
  logic [NUM_CH-1:0][DIAG_PORT_CTR-1:0][CTR_W-1:0] diag_q;
  localparam int DIAG_SLOT[DIAG_PORT_CTR] = '{
      int'(PC_TX),
      int'(PC_RX),
      int'(PC_FCS_ERR),
      int'(PC_NO_BUFFER)
  };

  for (genvar c = 0; c < NUM_CH; c++) begin : g_diag
    for (genvar k = 0; k < DIAG_PORT_CTR; k++) begin : g_ctr
      logic copy;
      assign copy = wr_vld_q && !wr_oct_q && wr_ch_q == km_ch_t'(c) &&
          wr_slot_q == SLOT_W'(DIAG_SLOT[k]);
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) diag_q[c][k] <= '0;
        else if (copy) diag_q[c][k] <= wr_data_q[CTR_W-1:0];
      end
    end
  end

  assign diag_ctr_o = diag_q;

endmodule
