// Behavioural GMII PHY of one channel (one byte per 125 MHz cycle): network frames onto
// rxd/rx_dv/rx_er, and the block's txd/tx_en/tx_er back into frames with start-of-frame times.
module km_tb_gmii #(
    parameter int CH = 0
) (
    input  logic       rst_n,
    input  logic       tx_clk,
    input  logic [7:0] txd,
    input  logic       tx_en,
    input  logic       tx_er,
    input  logic       rx_clk,
    output logic [7:0] rxd,
    output logic       rx_dv,
    output logic       rx_er
);
  timeunit 1ns; timeprecision 1fs;
  import km_tb_dpi_pkg::*;

  localparam int RATE = 1;
  localparam real PHY_NS = 8.0;
  localparam int PREAMBLE_55 = 7;
  localparam int IFG_BYTES = 12;

  // ---------------------------------------------------------------- transmit monitor
  int  mon_active;
  int  mon_pre;
  int  mon_len;
  int  mon_err;
  real mon_sof_sim;
  real mon_sof_dut;
  real tx_edge_ns = 0.0;
  real tx_period_ns = 0.0;
  int gap_bytes = -1;  // tx_en-low bytes since the last frame; -1: no frame yet

  // A symbol sampled at this edge was launched by the block at the previous one: that is when
  // it is on the pins, the convention of the dispatch times and of the documented latencies.
  // (the first edge after a stopped clock keeps the last period)
  always @(posedge tx_clk) begin
    if ($realtime - tx_edge_ns < 4.0 * PHY_NS) tx_period_ns = $realtime - tx_edge_ns;
    tx_edge_ns = $realtime;
  end

  always @(posedge tx_clk) begin
    if (!rst_n) begin
      mon_active = 0;
      gap_bytes = -1;
    end else if (tx_en) begin
      if (mon_active == 0) begin
        km_tb_phy_tx_gap(CH, RATE, gap_bytes, 0, $realtime - tx_period_ns);
        gap_bytes = -1;
        mon_active = 1;
        mon_pre = 0;
        mon_len = 0;
        mon_err = 0;
        mon_sof_sim = $realtime - tx_period_ns;
        mon_sof_dut = dut_now() - tx_period_ns;
      end
      if (tx_er) mon_err = 1;
      if (mon_pre <= PREAMBLE_55) begin
        if (mon_pre < PREAMBLE_55 && txd != 8'h55 || mon_pre == PREAMBLE_55 && txd != 8'hD5) begin
          $error("gmii ch%0d: bad preamble byte 0x%02x at %0d", CH, txd, mon_pre);
          mon_err = 1;
        end
        mon_pre++;
      end else begin
        km_tb_phy_tx_byte(CH, RATE, mon_len, int'(txd));
        mon_len++;
      end
    end else if (mon_active != 0) begin
      if (tx_er && km_tb_phy_tx_dead(CH, RATE) == 0) $error("gmii ch%0d: tx_er without tx_en", CH);
      km_tb_phy_tx_frame(CH, RATE, mon_sof_sim, mon_sof_dut, mon_err, mon_len);
      mon_active = 0;
      gap_bytes = 1;
    end else if (gap_bytes >= 0) begin
      gap_bytes++;
    end
  end

  // a parked transmit clock (km_tb_clk): the monitor saw idle up to the last edge, and the pins
  // still hold it (a flop output changes only on an edge or a reset)
  final
    if (clk_parked[phy_clk_id(CH, RATE, 0)] && (mon_active != 0 || tx_en || tx_er))
      $error("gmii ch%0d: transmit pins left idle on a parked clock", CH);

  // ---------------------------------------------------------------- receive driver
  logic [7:0] byte_d[$];
  logic byte_dv[$];
  logic byte_er[$];
  logic byte_sfd[$];
  int frame_open = 0;
  int sfd_now = 0;

  task automatic push_byte(input logic dv, input logic [7:0] d, input logic er = 1'b0,
                           input logic sfd = 1'b0);
    byte_dv.push_back(dv);
    byte_d.push_back(d);
    byte_er.push_back(er);
    byte_sfd.push_back(sfd);
  endtask

  task automatic load_frame();
    int len;
    int lane4;
    int err_at;
    len = km_tb_phy_rx_poll(CH, RATE, dut_now(), $realtime + PHY_NS / 2.0, lane4, err_at);
    if (len == 0) return;
    frame_open = 1;
    // lane4 on GMII: 2 sends a wrong SFD, 3 raises rx_er in the preamble (dropped, sfd_drop)
    for (int i = 0; i < PREAMBLE_55; i++) push_byte(1'b1, 8'h55, 1'(lane4 == 3 && i == 3));
    push_byte(1'b1, lane4 == 2 ? 8'h5D : 8'hD5, 1'b0, 1'(lane4 < 2));
    for (int i = 0; i < len; i++) push_byte(1'b1, 8'(km_tb_phy_rx_byte(CH, i)), 1'(i == err_at));
    for (int i = 0; i < IFG_BYTES; i++) push_byte(1'b0, 8'h00);
  endtask

  real rx_edge_ns = 0.0;

  always @(negedge rx_clk) begin
    sfd_now = 0;
    if (rst_n && rx_edge_ns > 0.0 && $realtime - rx_edge_ns > 4.0 * PHY_NS) begin
      // back from a stopped clock: the cut frame has left the cable, start clean
      byte_d.delete();
      byte_dv.delete();
      byte_er.delete();
      byte_sfd.delete();
      frame_open = 0;
    end
    rx_edge_ns = $realtime;
    if (!rst_n) begin
      byte_d.delete();
      byte_dv.delete();
      byte_er.delete();
      byte_sfd.delete();
      if (frame_open != 0) km_tb_phy_rx_end(CH);
      frame_open = 0;
    end else if (byte_d.size() == 0) begin
      if (frame_open != 0) km_tb_phy_rx_end(CH);
      frame_open = 0;
      load_frame();
    end
    if (byte_d.size() > 0) begin
      rx_dv <= byte_dv.pop_front();
      rxd   <= byte_d.pop_front();
      rx_er <= byte_er.pop_front();
      sfd_now = int'(byte_sfd.pop_front());
    end else begin
      rx_dv <= 1'b0;
      rxd   <= 8'h00;
      rx_er <= 1'b0;
    end
  end

  always @(posedge rx_clk) begin
    if (sfd_now != 0) begin
      km_tb_phy_rx_sfd(CH, RATE, $realtime, dut_now());
      sfd_now = 0;
    end
  end
endmodule
