// Icarus X check of the km_top netlist: every flop starts X and nothing is forced; inputs idle,
// rst_n held low past the reset synchronizers, then every control output must be 0 or 1.
`timescale 1ns / 1ps
module km_gate_x #(
    parameter int NUM_CH = 2  // bench
);
  localparam real RESET_NS = 400.0;  // 10 MII cycles: two-flop synchronizers plus margin
  localparam int CHECK_FROM = 1;  // core cycles after release
  localparam int RUN_CYCLES = 800;  // core cycles after release

  // ---------------------------------------------------------------- clocks, reset
  logic clk_core = 1'b0;
  logic clk_wb = 1'b0;
  logic xgmii_clk = 1'b0;
  logic gmii_clk = 1'b0;
  logic mii_clk = 1'b0;
`ifdef KM_GATE_X_NO_RESET
  logic rst_n = 1'b1;  // negative control: reset never asserted, so flops and RAM controls stay X
`else
  logic rst_n = 1'b0;
`endif
  always #1.0 clk_core = ~clk_core;  // 500 MHz
  always #2.5 clk_wb = ~clk_wb;  // 200 MHz
  always #3.2 xgmii_clk = ~xgmii_clk;  // 156.25 MHz
  always #4.0 gmii_clk = ~gmii_clk;  // 125 MHz
  always #20.0 mii_clk = ~mii_clk;  // 25 MHz

  // ---------------------------------------------------------------- ports
  wire [         31:0] wb_dat;
  wire                 wb_ack;
  wire                 wb_err;
  wire                 wb_stall;
  wire                 irq;
  wire [          2:0] avst_tx_ready;  // tt, rc, be
  wire [          2:0] avst_rx_valid;
  wire [          2:0] avst_rx_sop;
  wire [          2:0] avst_rx_eop;
  wire [     3*64-1:0] avst_rx_data;
  wire [      3*3-1:0] avst_rx_empty;
  wire [      3*2-1:0] avst_rx_channel;
  wire [     3*16-1:0] avst_rx_vl;
  wire [     3*64-1:0] avst_rx_ts;
  wire [NUM_CH*64-1:0] xgmii_txd;
  wire [ NUM_CH*8-1:0] xgmii_txc;
  wire [ NUM_CH*8-1:0] gmii_txd;
  wire [   NUM_CH-1:0] gmii_tx_en;
  wire [   NUM_CH-1:0] gmii_tx_er;
  wire [ NUM_CH*4-1:0] mii_txd;
  wire [   NUM_CH-1:0] mii_tx_en;
  wire [   NUM_CH-1:0] mii_tx_er;
  localparam logic [63:0] XGMII_IDLE_D = {8{8'h07}};

  km_top u_dut (
      .clk_core            (clk_core),
      .rst_n               (rst_n),
      .clk_wb              (clk_wb),
      .wb_cyc_i            (1'b0),
      .wb_stb_i            (1'b0),
      .wb_we_i             (1'b0),
      .wb_adr_i            (18'd0),
      .wb_dat_i            (32'd0),
      .wb_sel_i            (4'd0),
      .wb_dat_o            (wb_dat),
      .wb_ack_o            (wb_ack),
      .wb_err_o            (wb_err),
      .wb_stall_o          (wb_stall),
      .irq_o               (irq),
      .avst_tx_tt_data_i   (64'd0),
      .avst_tx_tt_valid_i  (1'b0),
      .avst_tx_tt_ready_o  (avst_tx_ready[0]),
      .avst_tx_tt_sop_i    (1'b0),
      .avst_tx_tt_eop_i    (1'b0),
      .avst_tx_tt_empty_i  (3'd0),
      .avst_tx_tt_channel_i(16'd0),
      .avst_tx_rc_data_i   (64'd0),
      .avst_tx_rc_valid_i  (1'b0),
      .avst_tx_rc_ready_o  (avst_tx_ready[1]),
      .avst_tx_rc_sop_i    (1'b0),
      .avst_tx_rc_eop_i    (1'b0),
      .avst_tx_rc_empty_i  (3'd0),
      .avst_tx_rc_channel_i(16'd0),
      .avst_tx_be_data_i   (64'd0),
      .avst_tx_be_valid_i  (1'b0),
      .avst_tx_be_ready_o  (avst_tx_ready[2]),
      .avst_tx_be_sop_i    (1'b0),
      .avst_tx_be_eop_i    (1'b0),
      .avst_tx_be_empty_i  (3'd0),
      .avst_tx_be_channel_i(16'd0),
      .avst_rx_tt_data_o   (avst_rx_data[0+:64]),
      .avst_rx_tt_valid_o  (avst_rx_valid[0]),
      .avst_rx_tt_ready_i  (1'b1),
      .avst_rx_tt_sop_o    (avst_rx_sop[0]),
      .avst_rx_tt_eop_o    (avst_rx_eop[0]),
      .avst_rx_tt_empty_o  (avst_rx_empty[0+:3]),
      .avst_rx_tt_channel_o(avst_rx_channel[0+:2]),
      .avst_rx_tt_vl_o     (avst_rx_vl[0+:16]),
      .avst_rx_tt_ts_o     (avst_rx_ts[0+:64]),
      .avst_rx_rc_data_o   (avst_rx_data[64+:64]),
      .avst_rx_rc_valid_o  (avst_rx_valid[1]),
      .avst_rx_rc_ready_i  (1'b1),
      .avst_rx_rc_sop_o    (avst_rx_sop[1]),
      .avst_rx_rc_eop_o    (avst_rx_eop[1]),
      .avst_rx_rc_empty_o  (avst_rx_empty[3+:3]),
      .avst_rx_rc_channel_o(avst_rx_channel[2+:2]),
      .avst_rx_rc_vl_o     (avst_rx_vl[16+:16]),
      .avst_rx_rc_ts_o     (avst_rx_ts[64+:64]),
      .avst_rx_be_data_o   (avst_rx_data[128+:64]),
      .avst_rx_be_valid_o  (avst_rx_valid[2]),
      .avst_rx_be_ready_i  (1'b1),
      .avst_rx_be_sop_o    (avst_rx_sop[2]),
      .avst_rx_be_eop_o    (avst_rx_eop[2]),
      .avst_rx_be_empty_o  (avst_rx_empty[6+:3]),
      .avst_rx_be_channel_o(avst_rx_channel[4+:2]),
      .avst_rx_be_vl_o     (avst_rx_vl[32+:16]),
      .avst_rx_be_ts_o     (avst_rx_ts[128+:64]),
      .xgmii_tx_clk_i      ({NUM_CH{xgmii_clk}}),
      .xgmii_txd_o         (xgmii_txd),
      .xgmii_txc_o         (xgmii_txc),
      .xgmii_rx_clk_i      ({NUM_CH{xgmii_clk}}),
      .xgmii_rxd_i         ({NUM_CH{XGMII_IDLE_D}}),
      .xgmii_rxc_i         ({NUM_CH{8'hff}}),
      .gmii_tx_clk_i       ({NUM_CH{gmii_clk}}),
      .gmii_txd_o          (gmii_txd),
      .gmii_tx_en_o        (gmii_tx_en),
      .gmii_tx_er_o        (gmii_tx_er),
      .gmii_rx_clk_i       ({NUM_CH{gmii_clk}}),
      .gmii_rxd_i          ({NUM_CH{8'h00}}),
      .gmii_rx_dv_i        ({NUM_CH{1'b0}}),
      .gmii_rx_er_i        ({NUM_CH{1'b0}}),
      .mii_tx_clk_i        ({NUM_CH{mii_clk}}),
      .mii_txd_o           (mii_txd),
      .mii_tx_en_o         (mii_tx_en),
      .mii_tx_er_o         (mii_tx_er),
      .mii_rx_clk_i        ({NUM_CH{mii_clk}}),
      .mii_rxd_i           ({NUM_CH{4'h0}}),
      .mii_rx_dv_i         ({NUM_CH{1'b0}}),
      .mii_rx_er_i         ({NUM_CH{1'b0}})
  );

  // ---------------------------------------------------------------- checks
  // Control: handshakes, framing, interrupt, PHY enables, errors and XGMII control lanes, with
  // the byte of every lane that txc marks as control (idle, start, terminate). Data, not checked
  // (listed when unknown): wb_dat_o (qualified by ack), avst_rx data, empty, channel, vl and ts
  // (qualified by valid), XGMII data lanes (txc 0), gmii_txd and mii_txd (qualified by tx_en).
  localparam int NUM_CTRL = 11;
  string ctrl_name[NUM_CTRL] = '{
      "wb_ack_o",
      "wb_err_o",
      "wb_stall_o",
      "irq_o",
      "avst_tx_{tt,rc,be}_ready_o",
      "avst_rx_{tt,rc,be}_valid_o",
      "avst_rx_{tt,rc,be}_sop_o",
      "avst_rx_{tt,rc,be}_eop_o",
      "xgmii_txc_o and control lanes of xgmii_txd_o",
      "gmii_tx_en_o, gmii_tx_er_o",
      "mii_tx_en_o, mii_tx_er_o"
  };

  // $isunknown on whole nets only: Icarus 13 can report a known concatenation as unknown (see
  // icarus_models.py), and the same may hold for other computed values; an X reduction is exact.
  function automatic bit xgmii_ctrl_unknown();
    if ($isunknown(xgmii_txc)) return 1'b1;
    for (int lane = 0; lane < NUM_CH * 8; lane++)
    if (xgmii_txc[lane] && (^xgmii_txd[8*lane+:8]) === 1'bx) return 1'b1;
    return 1'b0;
  endfunction

  function automatic string ctrl_value(int i);
    case (i)
      0: return $sformatf("%b", wb_ack);
      1: return $sformatf("%b", wb_err);
      2: return $sformatf("%b", wb_stall);
      3: return $sformatf("%b", irq);
      4: return $sformatf("%b", avst_tx_ready);
      5: return $sformatf("%b", avst_rx_valid);
      6: return $sformatf("%b", avst_rx_sop);
      7: return $sformatf("%b", avst_rx_eop);
      8: return $sformatf("txc %b txd %h", xgmii_txc, xgmii_txd);
      9: return $sformatf("tx_en %b tx_er %b", gmii_tx_en, gmii_tx_er);
      default: return $sformatf("tx_en %b tx_er %b", mii_tx_en, mii_tx_er);
    endcase
  endfunction

  logic [NUM_CTRL-1:0] ctrl_x;
  always_comb begin
    ctrl_x     = '0;
    ctrl_x[0]  = $isunknown(wb_ack);
    ctrl_x[1]  = $isunknown(wb_err);
    ctrl_x[2]  = $isunknown(wb_stall);
    ctrl_x[3]  = $isunknown(irq);
    ctrl_x[4]  = $isunknown(avst_tx_ready);
    ctrl_x[5]  = $isunknown(avst_rx_valid);
    ctrl_x[6]  = $isunknown(avst_rx_sop);
    ctrl_x[7]  = $isunknown(avst_rx_eop);
    ctrl_x[8]  = xgmii_ctrl_unknown();
    ctrl_x[9]  = $isunknown(gmii_tx_en) || $isunknown(gmii_tx_er);
    ctrl_x[10] = $isunknown(mii_tx_en) || $isunknown(mii_tx_er);
  end

  // an X reduction, exact on a concatenation (see xgmii_ctrl_unknown)
  wire data_x = (^{
      wb_dat,
      avst_rx_data,
      avst_rx_empty,
      avst_rx_channel,
      avst_rx_vl,
      avst_rx_ts,
      gmii_txd,
      mii_txd
  }) === 1'bx;

  // sampled every core cycle, faster than every other clock, so each output value is seen
  int cycle = 0;
  int x_cycles[NUM_CTRL];
  int data_x_cycles = 0;
  always @(negedge clk_core) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if (cycle >= CHECK_FROM) begin
        for (int i = 0; i < NUM_CTRL; i++) begin
          if (ctrl_x[i]) begin
            if (x_cycles[i] == 0)
              $display(
                  "X: %s = %s at core cycle %0d after reset release",
                  ctrl_name[i],
                  ctrl_value(
                      i
                  ),
                  cycle
              );
            x_cycles[i]++;
          end
        end
        if (data_x) data_x_cycles++;
      end
    end
  end

  initial begin
    int failed;
    for (int i = 0; i < NUM_CTRL; i++) x_cycles[i] = 0;
    #(RESET_NS) rst_n = 1'b1;
    wait (cycle == RUN_CYCLES);
    @(negedge clk_core);
    failed = 0;
    for (int i = 0; i < NUM_CTRL; i++) begin
      if (x_cycles[i] != 0) begin
        $display("X: %s unknown in %0d of %0d core cycles", ctrl_name[i], x_cycles[i],
                 RUN_CYCLES - CHECK_FROM + 1);
        failed++;
      end
    end
    $display("gate_x: data outputs with an unknown bit in %0d of %0d core cycles (not checked)",
             data_x_cycles, RUN_CYCLES - CHECK_FROM + 1);
    if (failed == 0)
      $display(
          "GATE X PASS: every control output known from core cycle %0d to %0d after reset",
          CHECK_FROM,
          RUN_CYCLES
      );
    else $display("GATE X FAIL: %0d control outputs unknown", failed);
    $finish;
  end
endmodule
