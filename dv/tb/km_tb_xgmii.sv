// Behavioural XGMII PHY of one channel (64 bits per 156.25 MHz cycle, SDR): network frames onto
// rxd/rxc with /S/ on lane 0 or 4, and the block's txd/txc back into frames with start-of-frame times.
module km_tb_xgmii #(
    parameter int CH = 0
) (
    input  logic        rst_n,
    input  logic        tx_clk,
    input  logic [63:0] txd,
    input  logic [ 7:0] txc,
    input  logic        rx_clk,
    output logic [63:0] rxd,
    output logic [ 7:0] rxc
);
  timeunit 1ns; timeprecision 1fs;
  import km_tb_dpi_pkg::*;

  localparam int RATE = 0;
  localparam real PHY_NS = 6.4;
  localparam real BYTE_NS = 0.8;
  localparam int PREAMBLE_55 = 6;  // after /S/
  localparam int IFG_LANES = 12;
  localparam logic [7:0] IDLE = 8'h07;
  localparam logic [7:0] START = 8'hFB;
  localparam logic [7:0] TERM = 8'hFD;
  localparam logic [7:0] ERROR = 8'hFE;

  // ---------------------------------------------------------------- transmit monitor
  typedef enum int {
    MON_IDLE,
    MON_PREAMBLE,
    MON_DATA
  } mon_state_e;

  mon_state_e mon_state;
  int mon_len;
  int mon_pre;
  int mon_err;
  real mon_sof_sim;
  real mon_sof_dut;
  real tx_edge_ns = 0.0;
  real tx_period_ns = 0.0;
  int gap_lanes = -1;  // lanes from the last /T/ (the IFG's first byte) on; -1: no frame yet

  // A symbol sampled at this edge was launched by the block at the previous one: that is when
  // it is on the pins, the convention of the dispatch times and of the documented latencies.
  // (the first edge after a stopped clock keeps the last period)
  always @(posedge tx_clk) begin
    if ($realtime - tx_edge_ns < 4.0 * PHY_NS) tx_period_ns = $realtime - tx_edge_ns;
    tx_edge_ns = $realtime;
  end

  always @(posedge tx_clk) begin
    if (!rst_n) begin
      mon_state = MON_IDLE;
      gap_lanes = -1;
    end else begin
      for (int lane = 0; lane < 8; lane++) begin
        logic [7:0] d;
        logic c;
        d = txd[8*lane+:8];
        c = txc[lane];
        case (mon_state)
          MON_IDLE: begin
            if (c && d == START) begin
              if (lane != 0 && lane != 4) $error("xgmii ch%0d: /S/ on lane %0d", CH, lane);
              mon_state = MON_PREAMBLE;
              mon_pre = 0;
              mon_len = 0;
              mon_err = 0;
              mon_sof_sim = $realtime - tx_period_ns + lane * BYTE_NS;
              mon_sof_dut = dut_now() - tx_period_ns + lane * BYTE_NS;
              km_tb_phy_tx_gap(CH, RATE, gap_lanes, lane, mon_sof_sim);
              gap_lanes = -1;
            end else begin
              if (!(c && d == IDLE))
                $error("xgmii ch%0d: lane %0d is %s 0x%02x between frames", CH, lane,
                       c ? "control" : "data", d);
              if (gap_lanes >= 0) gap_lanes++;
            end
          end
          MON_PREAMBLE: begin
            if (!c && d == 8'h55 && mon_pre < PREAMBLE_55) begin
              mon_pre++;
            end else if (!c && d == 8'hD5 && mon_pre == PREAMBLE_55) begin
              mon_state = MON_DATA;
            end else begin
              $error("xgmii ch%0d: bad preamble byte 0x%02x (c=%0d) after %0d", CH, d, c, mon_pre);
              mon_state = MON_IDLE;
            end
          end
          default: begin
            if (!c) begin
              km_tb_phy_tx_byte(CH, RATE, mon_len, int'(d));
              mon_len++;
            end else if (d == TERM) begin
              km_tb_phy_tx_frame(CH, RATE, mon_sof_sim, mon_sof_dut, mon_err, mon_len);
              mon_state = MON_IDLE;
              gap_lanes = 1;
            end else if (d == IDLE && km_tb_phy_tx_dead(CH, RATE) != 0) begin
              // a frame cut by a stopped clock may end in idle: the C side judges it
              km_tb_phy_tx_frame(CH, RATE, mon_sof_sim, mon_sof_dut, 1, mon_len);
              mon_state = MON_IDLE;
              gap_lanes = 1;
            end else begin
              mon_err = 1;  // /E/ marks an aborted frame; the /T/ follows
            end
          end
        endcase
      end
    end
  end

  // a parked transmit clock (km_tb_clk): the monitor saw idle up to the last edge, and the pins
  // still hold it (a flop output changes only on an edge or a reset)
  final
    if (clk_parked[phy_clk_id(CH, RATE, 0)] && (mon_state != MON_IDLE || txc != 8'hFF ||
                                                txd != {8{IDLE}}))
      $error("xgmii ch%0d: transmit pins left idle on a parked clock", CH);

  // ---------------------------------------------------------------- receive driver
  logic [7:0] lane_d[$];
  logic lane_c[$];
  logic lane_sfd[$];
  int sfd_lane = -1;
  int frame_open = 0;

  task automatic push_lane(input logic c, input logic [7:0] d, input logic sfd = 1'b0);
    lane_c.push_back(c);
    lane_d.push_back(d);
    lane_sfd.push_back(sfd);
  endtask

  task automatic load_frame();
    int len;
    int lane4;
    int err_at;
    len = km_tb_phy_rx_poll(CH, RATE, dut_now(), $realtime + PHY_NS / 2.0, lane4, err_at);
    if (len == 0) return;
    frame_open = 1;
    if (lane4 != 0) for (int i = 0; i < 4; i++) push_lane(1'b1, IDLE);
    push_lane(1'b1, START);
    for (int i = 0; i < PREAMBLE_55; i++) push_lane(1'b0, 8'h55);
    push_lane(1'b0, 8'hD5, 1'b1);
    for (int i = 0; i < len; i++) begin
      if (i == err_at) push_lane(1'b1, ERROR);
      else push_lane(1'b0, 8'(km_tb_phy_rx_byte(CH, i)));
    end
    push_lane(1'b1, TERM);
    for (int i = 0; i < IFG_LANES; i++) push_lane(1'b1, IDLE);
    while (lane_c.size() % 8 != 0) push_lane(1'b1, IDLE);
  endtask

  // drive on the falling edge so the block samples stable data on the rising one
  real rx_edge_ns = 0.0;

  always @(negedge rx_clk) begin
    sfd_lane = -1;
    if (rst_n && rx_edge_ns > 0.0 && $realtime - rx_edge_ns > 4.0 * PHY_NS) begin
      // back from a stopped clock: the cut frame has left the cable, start clean
      lane_c.delete();
      lane_d.delete();
      lane_sfd.delete();
      frame_open = 0;
    end
    rx_edge_ns = $realtime;
    if (!rst_n) begin
      lane_c.delete();
      lane_d.delete();
      lane_sfd.delete();
      if (frame_open != 0) km_tb_phy_rx_end(CH);
      frame_open = 0;
    end else if (lane_c.size() == 0) begin
      if (frame_open != 0) km_tb_phy_rx_end(CH);
      frame_open = 0;
      load_frame();
    end
    for (int lane = 0; lane < 8; lane++) begin
      if (lane_c.size() > 0) begin
        if (lane_sfd.pop_front()) sfd_lane = lane;
        rxc[lane] <= lane_c.pop_front();
        rxd[8*lane+:8] <= lane_d.pop_front();
      end else begin
        rxc[lane] <= 1'b1;
        rxd[8*lane+:8] <= IDLE;
      end
    end
  end

  // the SFD's time at the pins: the sampling edge plus its lane
  always @(posedge rx_clk) begin
    if (sfd_lane >= 0) begin
      km_tb_phy_rx_sfd(CH, RATE, $realtime + sfd_lane * BYTE_NS, dut_now() + sfd_lane * BYTE_NS);
      sfd_lane = -1;
    end
  end
endmodule
