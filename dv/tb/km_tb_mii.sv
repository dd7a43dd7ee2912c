// Behavioural MII PHY of one channel (one nibble per 25 MHz cycle, low nibble first): network
// frames onto rxd/rx_dv/rx_er, and the block's txd/tx_en/tx_er back into frames.
module km_tb_mii #(
    parameter int CH = 0
) (
    input  logic       rst_n,
    input  logic       tx_clk,
    input  logic [3:0] txd,
    input  logic       tx_en,
    input  logic       tx_er,
    input  logic       rx_clk,
    output logic [3:0] rxd,
    output logic       rx_dv,
    output logic       rx_er
);
  timeunit 1ns; timeprecision 1fs;
  import km_tb_dpi_pkg::*;

  localparam int RATE = 2;
  localparam real PHY_NS = 40.0;
  localparam int PREAMBLE_NIBBLES = 15;  // 0x5 nibbles before the SFD's 0xD
  localparam int IFG_NIBBLES = 24;

  // ---------------------------------------------------------------- transmit monitor
  int mon_active;
  int mon_nib;
  int mon_len;
  int mon_err;
  logic [3:0] mon_low;
  real mon_sof_sim;
  real mon_sof_dut;
  real tx_edge_ns = 0.0;
  real tx_period_ns = 0.0;
  int gap_nibbles = -1;  // tx_en-low nibbles since the last frame; -1: no frame yet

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
      gap_nibbles = -1;
    end else if (tx_en) begin
      if (mon_active == 0) begin
        km_tb_phy_tx_gap(CH, RATE, gap_nibbles, 0, $realtime - tx_period_ns);
        gap_nibbles = -1;
        mon_active = 1;
        mon_nib = 0;
        mon_len = 0;
        mon_err = 0;
        mon_sof_sim = $realtime - tx_period_ns;
        mon_sof_dut = dut_now() - tx_period_ns;
      end
      if (tx_er) mon_err = 1;
      if (mon_nib < PREAMBLE_NIBBLES) begin
        if (txd != 4'h5) begin
          $error("mii ch%0d: bad preamble nibble 0x%0x at %0d", CH, txd, mon_nib);
          mon_err = 1;
        end
      end else if (mon_nib == PREAMBLE_NIBBLES) begin
        if (txd != 4'hD) begin
          $error("mii ch%0d: bad SFD nibble 0x%0x", CH, txd);
          mon_err = 1;
        end
      end else if ((mon_nib - PREAMBLE_NIBBLES) % 2 == 1) begin
        mon_low = txd;
      end else begin
        km_tb_phy_tx_byte(CH, RATE, mon_len, int'({txd, mon_low}));
        mon_len++;
      end
      mon_nib++;
    end else if (mon_active != 0) begin
      // a frame cut by a stopped clock may end anywhere: the C side judges it
      if ((mon_nib - PREAMBLE_NIBBLES) % 2 == 0 && km_tb_phy_tx_dead(CH, RATE) == 0) begin
        $error("mii ch%0d: frame ends on half a byte", CH);
        mon_err = 1;
      end
      km_tb_phy_tx_frame(CH, RATE, mon_sof_sim, mon_sof_dut, mon_err, mon_len);
      mon_active = 0;
      gap_nibbles = 1;
    end else if (gap_nibbles >= 0) begin
      gap_nibbles++;
    end
  end

  // a parked transmit clock (km_tb_clk): the monitor saw idle up to the last edge, and the pins
  // still hold it (a flop output changes only on an edge or a reset)
  final
    if (clk_parked[phy_clk_id(CH, RATE, 0)] && (mon_active != 0 || tx_en || tx_er))
      $error("mii ch%0d: transmit pins left idle on a parked clock", CH);

  // ---------------------------------------------------------------- receive driver
  logic [3:0] nib_d[$];
  logic nib_dv[$];
  logic nib_er[$];
  logic nib_sfd[$];
  int frame_open = 0;
  int sfd_now = 0;

  task automatic push_nib(input logic dv, input logic [3:0] d, input logic er = 1'b0,
                          input logic sfd = 1'b0);
    nib_dv.push_back(dv);
    nib_d.push_back(d);
    nib_er.push_back(er);
    nib_sfd.push_back(sfd);
  endtask

  task automatic load_frame();
    int len;
    int lane4;
    int err_at;
    logic [7:0] b;
    len = km_tb_phy_rx_poll(CH, RATE, dut_now(), $realtime + PHY_NS / 2.0, lane4, err_at);
    if (len == 0) return;
    frame_open = 1;
    // lane4 on MII: 2 sends a wrong SFD, 3 raises rx_er in the preamble (dropped, sfd_drop)
    for (int i = 0; i < PREAMBLE_NIBBLES; i++) push_nib(1'b1, 4'h5, 1'(lane4 == 3 && i == 6));
    push_nib(1'b1, lane4 == 2 ? 4'h5 : 4'hD, 1'b0, 1'(lane4 < 2));  // SFD's second nibble: stamp
    for (int i = 0; i < len; i++) begin
      b = 8'(km_tb_phy_rx_byte(CH, i));
      push_nib(1'b1, b[3:0], 1'(i == err_at));
      push_nib(1'b1, b[7:4], 1'(i == err_at));
    end
    for (int i = 0; i < IFG_NIBBLES; i++) push_nib(1'b0, 4'h0);
  endtask

  real rx_edge_ns = 0.0;

  always @(negedge rx_clk) begin
    sfd_now = 0;
    if (rst_n && rx_edge_ns > 0.0 && $realtime - rx_edge_ns > 4.0 * PHY_NS) begin
      // back from a stopped clock: the cut frame has left the cable, start clean
      nib_d.delete();
      nib_dv.delete();
      nib_er.delete();
      nib_sfd.delete();
      frame_open = 0;
    end
    rx_edge_ns = $realtime;
    if (!rst_n) begin
      nib_d.delete();
      nib_dv.delete();
      nib_er.delete();
      nib_sfd.delete();
      if (frame_open != 0) km_tb_phy_rx_end(CH);
      frame_open = 0;
    end else if (nib_d.size() == 0) begin
      if (frame_open != 0) km_tb_phy_rx_end(CH);
      frame_open = 0;
      load_frame();
    end
    if (nib_d.size() > 0) begin
      rx_dv <= nib_dv.pop_front();
      rxd   <= nib_d.pop_front();
      rx_er <= nib_er.pop_front();
      sfd_now = int'(nib_sfd.pop_front());
    end else begin
      rx_dv <= 1'b0;
      rxd   <= 4'h0;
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
