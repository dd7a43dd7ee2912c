// Diagnostic frame: every diag_period integration cycles while enabled, snapshot status, time and
// a few port counters into a frame and stream it to the buffer (BE broadcast, or on an RC VL).
module km_stats_diag
  import km_pkg::*;
#(
    localparam int DIAG_PORT_CTR = 4
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // broadcast structures: only the diagnostic, address and time fields are used
    input km_regs_t regs_i,
    input km_time_t time_i,
    input km_sync_status_t sync_status_i,
    input km_tbus_req_t tbus_i,  // snooped for the VL ID
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NUM_CH-1:0][DIAG_PORT_CTR-1:0][31:0] port_ctr_i,
    input logic [NUM_CH-1:0] tx_sent_i,  // per channel: the MAC sent a diagnostic frame's copy
    output logic diag_vld_o,
    input logic diag_rdy_i,
    output km_avst_tx_t diag_o,
    output logic diag_sent_o
);

  localparam logic [47:0] BCAST = 48'hFFFF_FFFF_FFFF;
  localparam int HDR_BYTES = 14;
  localparam int STATUS_BYTES = 28;
  localparam int PORT_BYTES = 4 * DIAG_PORT_CTR;
  localparam int MIN_PAYLOAD = 46;
  localparam int RAW_PAYLOAD = STATUS_BYTES + PORT_BYTES * NUM_CH;
  localparam int PAYLOAD_BYTES = (RAW_PAYLOAD > MIN_PAYLOAD) ? RAW_PAYLOAD : MIN_PAYLOAD;
  localparam int FRAME_BYTES = HDR_BYTES + PAYLOAD_BYTES;
  localparam int NUM_BEATS = (FRAME_BYTES + BEAT_BYTES - 1) / BEAT_BYTES;
  localparam int PAD_BYTES = NUM_BEATS * BEAT_BYTES;
  localparam int BEAT_W = $clog2(NUM_BEATS);
  localparam logic [2:0] LAST_EMPTY = 3'(PAD_BYTES - FRAME_BYTES);
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(NUM_BEATS - 1);
  localparam int NUM_BANK = 2;
  localparam int VLW_ADDR_LOG2 = $clog2(VL_WORDS);

  typedef logic [PAD_BYTES-1:0][7:0] frame_t;

  frame_t                           frame_nxt;
  frame_t                           frame_q;
  logic        [NUM_BANK-1:0][15:0] vl_id_q;
  km_chmask_t  [NUM_BANK-1:0]       vl_mask_q;  // the diagnostic VL's transmit channels
  logic                             snoop;
  logic                             shadow;
  logic        [        15:0]       ic_left_q;
  logic        [        15:0]       ic_reload;
  logic                             ic_left_en;
  logic                             period_hit;
  logic                             trigger;
  logic                             send_q;
  logic        [  BEAT_W-1:0]       beat_idx_q;
  logic                             out_load;
  logic                             out_vld_q;
  km_avst_tx_t                      out_q;
  logic                             sent_q;
  logic                             sent_nxt;
  logic                             pend_q;  // a frame went to the buffer, not yet reported sent
  logic        [        47:0]       dest;

  // multi-byte fields most significant byte first
  function automatic frame_t put_be(frame_t f, int ofs, int len, logic [63:0] v);
    frame_t r;
    r = f;
    for (int i = 0; i < len; i++) r[ofs+i] = v[8*(len-1-i)+:8];
    return r;
  endfunction

  // ---------------------------------------------------------------- VL ID of diag_vl, banked
  // the host loads the shadow bank; units read the active one
  assign shadow = !regs_i.bank_sel;
  assign snoop = (tbus_i.vld != '0) && tbus_i.we && tbus_i.tbl == KM_TBL_VL &&
      tbus_i.addr[VLW_ADDR_LOG2-1:0] == VLW_ADDR_LOG2'(KM_VLW_FLAGS) &&
      tbus_i.addr[15:VLW_ADDR_LOG2] == (16 - VLW_ADDR_LOG2)'(regs_i.diag_vl);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vl_id_q   <= '0;
      vl_mask_q <= '0;
    end else if (snoop) begin
      vl_id_q[shadow]   <= tbus_i.wdata[31:16];
      vl_mask_q[shadow] <= tbus_i.wdata[VLF_MASK_LO+:NUM_CH];
    end
  end

  // ---------------------------------------------------------------- period
  // down-counter of integration cycles to the next frame; diag_period 0 behaves as 1, and a
  // period that ends while a frame is still going out is skipped
  assign ic_reload = regs_i.diag_period == '0 ? '0 : regs_i.diag_period - 16'd1;
  assign period_hit = ic_left_q == '0;
  assign trigger    = regs_i.en && regs_i.diag_en && time_i.ic_pulse && period_hit && !send_q &&
      !out_vld_q;
  assign ic_left_en = !regs_i.diag_en || time_i.ic_pulse;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ic_left_q <= '0;
    else if (ic_left_en)
      ic_left_q <= (!regs_i.diag_en || period_hit) ? ic_reload : ic_left_q - 16'd1;
  end

  // ---------------------------------------------------------------- frame image
  assign dest = regs_i.diag_rc ? {regs_i.ct_marker, vl_id_q[regs_i.bank_sel]} : BCAST;

  always_comb begin
    frame_nxt = '0;
    frame_nxt = put_be(frame_nxt, 0, 6, 64'(dest));
    frame_nxt = put_be(frame_nxt, 6, 6, 64'(regs_i.station_mac));
    frame_nxt = put_be(frame_nxt, 12, 2, 64'(ETH_DIAG));
    frame_nxt = put_be(frame_nxt, 14, 1, 64'(DIAG_FORMAT));
    frame_nxt = put_be(frame_nxt, 15, 1, 64'(sync_status_i.state));
    frame_nxt = put_be(frame_nxt, 16, 2, 64'(sync_status_i.clique_events));
    frame_nxt = put_be(frame_nxt, 18, 2, 64'(sync_status_i.integrations));
    frame_nxt = put_be(frame_nxt, 20, 1, 64'(NUM_CH));
    frame_nxt = put_be(frame_nxt, 22, 4, 64'(sync_status_i.membership));
    frame_nxt = put_be(frame_nxt, 26, 4, 64'(sync_status_i.last_corr));
    frame_nxt = put_be(frame_nxt, 30, 8, time_i.ns);
    frame_nxt = put_be(frame_nxt, 38, 4, 64'(time_i.ic_num));
    for (int c = 0; c < NUM_CH; c++) begin
      for (int k = 0; k < DIAG_PORT_CTR; k++) begin
        frame_nxt = put_be(frame_nxt, HDR_BYTES + STATUS_BYTES + PORT_BYTES * c + 4 * k, 4,
                           64'(port_ctr_i[c][k]));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (trigger) frame_q <= frame_nxt;
  end

  // ---------------------------------------------------------------- stream out
  assign out_load = !out_vld_q || diag_rdy_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_q     <= 1'b0;
      beat_idx_q <= '0;
    end else if (trigger || (send_q && out_load)) begin
      send_q     <= trigger || beat_idx_q != LAST_BEAT;
      beat_idx_q <= trigger ? '0 : beat_idx_q + BEAT_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_vld_q <= 1'b0;
    else if (out_load) out_vld_q <= send_q;
  end

  always_ff @(posedge clk) begin
    if (out_load && send_q) begin
      out_q.beat.data  <= frame_q[BEAT_BYTES*beat_idx_q+:BEAT_BYTES];
      out_q.beat.sop   <= beat_idx_q == '0;
      out_q.beat.eop   <= beat_idx_q == LAST_BEAT;
      out_q.beat.empty <= beat_idx_q == LAST_BEAT ? LAST_EMPTY : 3'd0;
      out_q.channel    <= regs_i.diag_rc ? 16'(regs_i.diag_vl) : 16'(regs_i.diag_mask);
    end
  end

  // sent: once the frame handed over has been reported sent on every channel it goes to
  logic [NUM_CH-1:0] need_q;
  logic [NUM_CH-1:0] got_q;
  logic [NUM_CH-1:0] got_now;
  logic [NUM_CH-1:0] need_now;

  assign need_now = NUM_CH'(regs_i.diag_rc ? vl_mask_q[regs_i.bank_sel] : regs_i.diag_mask);
  assign got_now  = got_q | tx_sent_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q <= 1'b0;
      need_q <= '0;
      got_q  <= '0;
    end else if (trigger) begin
      pend_q <= need_now != '0;
      need_q <= need_now;
      got_q  <= '0;
    end else if (pend_q) begin
      pend_q <= (got_now & need_q) != need_q;
      got_q  <= got_now;
    end
  end

  assign sent_nxt = pend_q && !trigger && ((got_now & need_q) == need_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sent_q <= 1'b0;
    else if (sent_q != sent_nxt) sent_q <= sent_nxt;
  end

  assign diag_vld_o  = out_vld_q;
  assign diag_o      = out_q;
  assign diag_sent_o = sent_q;

endmodule
