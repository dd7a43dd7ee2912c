// PCF serializer of km_tt_sched: builds the 60-byte frame (the MAC adds the FCS) from a slot's
// fields, adds the wait for the line to its transparent clock and streams it as eight 64-bit
// beats. Layout in km_pkg (our format).
module km_sch_pcf_tx
  import km_pkg::*;
  import km_sch_pkg::PCF_WAIT_W;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic           [          31:0] ct_marker_i,
    input  logic           [          15:0] pcf_vl_id_i,
    input  logic           [          47:0] station_mac_i,
    input  logic                            start_i,        // load a frame; only while idle
    input  km_pcf_fields_t                  fields_i,
    input  logic           [PCF_WAIT_W-1:0] wait_i,         // launch - dispatch, ns
    output logic                            busy_o,
    output logic                            beat_vld_o,
    input  logic                            beat_rdy_i,
    output km_beat_t                        beat_o
);

  localparam int FRAME_BYTES = PCF_BYTES - 4;  // no FCS
  localparam int NUM_BEATS = (FRAME_BYTES + BEAT_BYTES - 1) / BEAT_BYTES;
  localparam int LAST_EMPTY = NUM_BEATS * BEAT_BYTES - FRAME_BYTES;
  localparam int BEAT_IDX_W = $clog2(NUM_BEATS);
  localparam int HDR_BYTES = 14;
  localparam int PAYLOAD_BYTES = FRAME_BYTES - HDR_BYTES;  // 46
  localparam int TC_FRAC_W = 16;  // tc is ns x 2^16
  localparam int TC_BYTE = HDR_BYTES + 16;  // first (most significant) tc byte in the frame
  localparam int TC_BEAT = TC_BYTE / BEAT_BYTES;  // first beat that carries tc
  localparam int TC_HI_W = 64 - TC_FRAC_W - PCF_WAIT_W;

  // Byte i of the frame sits in bits [8i+7:8i], first on the wire; fields are big-endian.
  logic [NUM_BEATS*BEAT_BYTES-1:0][7:0] frame;
  logic [NUM_BEATS*BEAT_BYTES-1:0][7:0] frame_q;
  logic [          BEAT_IDX_W-1:0]      beat_idx_q;
  logic                                 busy_q;

  always_comb begin
    frame = '0;
    for (int i = 0; i < 4; i++) begin
      frame[i]             = ct_marker_i[8*(3-i)+:8];
      frame[HDR_BYTES+i]   = fields_i.ic[8*(3-i)+:8];
      frame[HDR_BYTES+4+i] = fields_i.membership[8*(3-i)+:8];
    end
    for (int i = 0; i < 2; i++) begin
      frame[4+i]  = pcf_vl_id_i[8*(1-i)+:8];
      frame[12+i] = ETH_PCF[8*(1-i)+:8];
    end
    for (int i = 0; i < 6; i++) begin
      frame[6+i] = station_mac_i[8*(5-i)+:8];
    end
    frame[HDR_BYTES+8]  = fields_i.prio;
    frame[HDR_BYTES+9]  = fields_i.domain;
    frame[HDR_BYTES+10] = {4'd0, fields_i.pcf_type};
    for (int i = 0; i < 8; i++) begin
      frame[HDR_BYTES+16+i] = fields_i.tc[8*(7-i)+:8];
    end
  end

  // tc + wait x 2^16 in two steps: the wait's width with a registered carry, then the top.
  logic [          63:0] tc_q;
  logic [PCF_WAIT_W-1:0] wait_q;
  logic [PCF_WAIT_W-1:0] tc_mid_q;
  logic                  tc_carry_q;
  logic [          63:0] tc_sum;
  logic                  tc_load_q;  // tc and wait loaded: the low step runs
  logic                  tc_lo_vld_q;  // low step done: the top is added into frame_q
  logic                  tc_done_q;  // the sum is in frame_q

  assign tc_sum = {tc_q[63-:TC_HI_W] + TC_HI_W'(tc_carry_q), tc_mid_q, tc_q[TC_FRAC_W-1:0]};

  always_ff @(posedge clk) begin
    if (start_i && !busy_q) begin
      frame_q <= frame;
      tc_q    <= fields_i.tc;
      wait_q  <= wait_i;
    end else if (tc_lo_vld_q) begin
      for (int i = 0; i < 8; i++) begin
        frame_q[TC_BYTE+i] <= tc_sum[8*(7-i)+:8];
      end
    end
    {tc_carry_q, tc_mid_q} <= (PCF_WAIT_W + 1)'(tc_q[TC_FRAC_W+:PCF_WAIT_W]) +
                              (PCF_WAIT_W + 1)'(wait_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tc_load_q   <= 1'b0;
      tc_lo_vld_q <= 1'b0;
      tc_done_q   <= 1'b0;
    end else begin
      tc_load_q   <= start_i && !busy_q;
      tc_lo_vld_q <= tc_load_q;
      if (start_i && !busy_q) begin
        tc_done_q <= 1'b0;
      end else if (tc_lo_vld_q) begin
        tc_done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q     <= 1'b0;
      beat_idx_q <= '0;
    end else if (start_i && !busy_q) begin
      busy_q     <= 1'b1;
      beat_idx_q <= '0;
    end else if (busy_q && beat_rdy_i) begin
      beat_idx_q <= beat_idx_q + BEAT_IDX_W'(1);
      if (beat_idx_q == BEAT_IDX_W'(NUM_BEATS - 1)) begin
        busy_q <= 1'b0;
      end
    end
  end

  logic last_beat;
  assign last_beat = beat_idx_q == BEAT_IDX_W'(NUM_BEATS - 1);
  assign busy_o = busy_q;
  // the beats with tc wait for the sum (two cycles, never seen at one beat per cycle)
  assign beat_vld_o = busy_q && (tc_done_q || beat_idx_q < BEAT_IDX_W'(TC_BEAT));
  assign beat_o = '{
          data: frame_q[BEAT_BYTES*beat_idx_q+:BEAT_BYTES],
          empty: last_beat ? 3'(LAST_EMPTY) : 3'd0,
          sop: beat_idx_q == '0,
          eop: last_beat
      };

  // payload bytes 11-15 and 24-45 stay zero
  if (PAYLOAD_BYTES != 46) begin : g_len_check
    $error("km_sch_pcf_tx: PCF payload must be 46 bytes");
  end

endmodule
