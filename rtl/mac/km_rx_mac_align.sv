// Receive lane aligner: moves a frame that starts with /S/ on lane 4 (10G) to lane 0, one word
// out per word in, and classifies each aligned word for the frame checker.
module km_rx_mac_align
  import km_pkg::*;
  import km_mac_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             vld_i,
    input  km_xgmii_t        xgmii_i,
    input  km_rate_e         rate_i,
    input  logic      [47:0] station_i,  // the port's own address, also a PAUSE destination
    output logic             aw_vld_o,
    output km_rxaw_t         aw_o
);

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_hold;
  assign unused_hold = xgmii_i.hold;
  /* verilator lint_on UNUSEDSIGNAL */

  localparam logic [HALF_LANES*8-1:0] IDLE_HALF_D = {HALF_LANES{XGMII_IDLE}};
  localparam logic [15:0] PAUSE_TYPE = ETH_PAUSE;
  localparam logic [15:0] PAUSE_OP = PAUSE_OPCODE;
  localparam int DA_BYTES = 6;

  // ---------------------------------------------------------------- input register
  typedef struct packed {
    logic [LANES-1:0] c;
    logic [63:0]      d;
  } rx_word_t;  // hold is transmit only

  logic in_vld_q;
  rx_word_t in_q;
  km_rate_e in_rate_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_vld_q <= 1'b0;
    end else begin
      in_vld_q <= vld_i;
    end
  end

  // datapath register qualified by in_vld_q
  always_ff @(posedge clk) begin
    if (vld_i) begin
      in_q <= '{c: xgmii_i.c, d: xgmii_i.d};
      in_rate_q <= rate_i;
    end
  end

  // ---------------------------------------------------------------- realign
  logic [LANES-1:0] in_start;
  logic [LANES-1:0] in_term;
  logic start_lo;
  logic start_hi;
  logic term_lo;
  logic term_hi;

  logic shift_q;
  logic shift_nxt;
  logic [HALF_LANES*8-1:0] prev_d_q;
  logic [HALF_LANES-1:0] prev_c_q;
  logic prev_term_q;  // prev half holds a /T/: it can go out without waiting for the next word
  logic prev_load;
  km_rate_e prev_rate_q;

  logic out_vld;
  logic [63:0] out_d;
  logic [LANES-1:0] out_c;
  logic out_odd;
  km_rate_e out_rate;

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      in_start[i] = in_q.c[i] && (in_q.d[8*i+:8] == XGMII_START);
      in_term[i]  = in_q.c[i] && (in_q.d[8*i+:8] == XGMII_TERM);
    end
  end

  assign start_lo = in_start[0];
  assign start_hi = in_start[HALF_LANES] && !start_lo && (in_rate_q == KM_RATE_10G);
  assign term_lo  = |in_term[HALF_LANES-1:0];
  assign term_hi  = |in_term[LANES-1:HALF_LANES];

  // Shifted (shift_q): aligned word = {this word's low half, previous word's high half}.
  // Between frames the alignment is free, so after a /T/ the next word starts unshifted.
  always_comb begin
    out_vld = 1'b0;
    out_d = in_q.d;
    out_c = in_q.c;
    out_odd = 1'b0;
    out_rate = in_rate_q;
    shift_nxt = shift_q;
    prev_load = 1'b0;
    if (in_vld_q) begin
      out_vld = 1'b1;
      if (!shift_q) begin
        if (start_hi) begin
          out_d = {IDLE_HALF_D, in_q.d[HALF_LANES*8-1:0]};
          out_c = {{HALF_LANES{1'b1}}, in_q.c[HALF_LANES-1:0]};
          prev_load = 1'b1;
          shift_nxt = 1'b1;
        end
      end else if (start_lo) begin
        shift_nxt = 1'b0;  // a lane-0 start ends the shifted frame (the old half is dropped)
      end else begin
        out_d = {in_q.d[HALF_LANES*8-1:0], prev_d_q};
        out_c = {in_q.c[HALF_LANES-1:0], prev_c_q};
        out_odd = 1'b1;
        out_rate = prev_rate_q;
        if (start_hi) begin
          prev_load = 1'b1;
        end else if (prev_term_q || term_lo) begin
          shift_nxt = 1'b0;
        end else begin
          prev_load = 1'b1;
        end
      end
    end else if (shift_q && prev_term_q) begin
      out_vld = 1'b1;  // flush the frame end while the line is quiet
      out_d = {IDLE_HALF_D, prev_d_q};
      out_c = {{HALF_LANES{1'b1}}, prev_c_q};
      out_odd = 1'b1;
      out_rate = prev_rate_q;
      shift_nxt = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_q <= 1'b0;
    end else begin
      shift_q <= shift_nxt;
    end
  end

  // held half-word, qualified by shift_q
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_d_q <= IDLE_HALF_D;
      prev_c_q <= '1;
      prev_term_q <= 1'b0;
      prev_rate_q <= KM_RATE_10G;
    end else if (prev_load) begin
      prev_d_q <= in_q.d[63-:HALF_LANES*8];
      prev_c_q <= in_q.c[LANES-1-:HALF_LANES];
      prev_term_q <= term_hi;
      prev_rate_q <= in_rate_q;
    end
  end

  // ---------------------------------------------------------------- classify
  km_rxaw_t aw_nxt;
  logic [LANES-1:0] out_term;
  logic [LANES-1:0] below_term;
  logic da_mcast;
  logic da_station;
  logic [7:0] out_byte[LANES];

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      out_byte[i] = out_d[8*i+:8];
      out_term[i] = out_c[i] && (out_byte[i] != XGMII_ERROR);  // /E/ does not end a frame
    end
  end

  always_comb begin
    aw_nxt = '0;
    aw_nxt.d = out_d;
    aw_nxt.rate = out_rate;
    aw_nxt.odd = out_odd;
    aw_nxt.start = out_c[0] && (out_byte[0] == XGMII_START);
    aw_nxt.pre_ok = aw_nxt.start && !out_c[LANES-1] && (out_byte[LANES-1] == ETH_SFD);
    for (int i = 1; i < LANES - 1; i++) begin
      aw_nxt.pre_ok = aw_nxt.pre_ok && !out_c[i] && (out_byte[i] == ETH_PREAMBLE);
    end
    aw_nxt.term = NBYTES_W'(LANES);
    for (int i = LANES - 1; i >= 0; i--) begin
      if (out_term[i]) aw_nxt.term = NBYTES_W'(i);
    end
    below_term = km_lane_mask(aw_nxt.term);
    aw_nxt.ctl_err = |(out_c & below_term);
    aw_nxt.bad_end = 1'b0;
    for (int i = 0; i < LANES; i++) begin
      if (NBYTES_W'(i) == aw_nxt.term) aw_nxt.bad_end = (out_byte[i] != XGMII_TERM);
    end
    // PAUSE goes to the reserved multicast address or to the port's own (802.3 Annex 31B)
    da_mcast   = 1'b1;
    da_station = 1'b1;
    for (int i = 0; i < DA_BYTES; i++) begin
      da_mcast   = da_mcast && (out_byte[i] == PAUSE_DA[8*(DA_BYTES-1-i)+:8]);
      da_station = da_station && (out_byte[i] == station_i[8*(DA_BYTES-1-i)+:8]);
    end
    aw_nxt.da_hit = (out_c[DA_BYTES-1:0] == '0) && (da_mcast || da_station);
    // bytes 12-15 of the frame sit in lanes 4-7 of its second word, network order
    aw_nxt.typeop_hit = (out_c[LANES-1:HALF_LANES] == '0)
                      && (out_byte[4] == PAUSE_TYPE[15:8]) && (out_byte[5] == PAUSE_TYPE[7:0])
                      && (out_byte[6] == PAUSE_OP[15:8]) && (out_byte[7] == PAUSE_OP[7:0]);
  end

  logic aw_vld_q;
  km_rxaw_t aw_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_vld_q <= 1'b0;
    end else begin
      aw_vld_q <= out_vld;
    end
  end

  // datapath register qualified by aw_vld_q
  always_ff @(posedge clk) begin
    if (out_vld) begin
      aw_q <= aw_nxt;
    end
  end

  assign aw_vld_o = aw_vld_q;
  assign aw_o = aw_q;

endmodule
