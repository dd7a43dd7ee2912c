// PHY interface local types: FIFO depths, byte formats of the narrow GMII/MII FIFOs and XGMII
// lane helpers shared by the adapters.
package km_phy_pkg;
  import km_pkg::*;

  localparam int LANES = 8;  // XGMII lanes per 64-bit word
  localparam int LANE_W = $clog2(LANES);
  localparam int BYTE_CNT_W = LANE_W + 1;  // 0..8 bytes
  localparam int XGMII_W = 9 * LANES;  // {c, d}
  localparam int START_LANE_HI = 4;  // second /S/ position at 10G

  // FIFO depths (log2 of entries)
  localparam int TX_XGMII_FIFO_LOG2 = 3;  // 8 words, 51.2 ns at 10G
  localparam int TX_BYTE_FIFO_LOG2 = 3;  // 8 bytes
  localparam int RX_XGMII_FIFO_LOG2 = 3;  // core drains one word per cycle
  localparam int RX_BYTE_FIFO_LOG2 = 3;

  // Held frames outstanding at a PHY adapter: one can sit in the FIFO (8 entries < one minimum
  // frame plus IFG) and one launch may arrive before its frame does.
  localparam int LAUNCH_AHEAD_MAX = 2;
  // A held frame discarded before its launch arrives leaves the count behind by at most the
  // scheduler's launch queue.
  localparam int LAUNCH_BEHIND_MAX = 4;

  // Stopped PHY clock: no edge for CLK_DEAD_NS, 6.4 MII periods, under a 64-byte frame at 1G.
  localparam int CORE_PERIOD_NS = 2;
  localparam int CLK_DEAD_NS = 256;
  localparam int CLK_DEAD_CYCLES = CLK_DEAD_NS / CORE_PERIOD_NS;

  // A start word waiting behind another adapter's frame is dropped at this receive FIFO fill
  // (read-side view), so the FIFO never fills.
  localparam int RX_WAIT_FILL_MAX = 4;

  // One transmit byte: an XGMII lane plus the launch hold of its word (lane 0 only)
  typedef struct packed {
    logic       hold;
    logic       ctrl;
    logic [7:0] data;
  } km_phy_tx_byte_t;

  localparam int TX_BYTE_W = $bits(km_phy_tx_byte_t);

  // One receive FIFO entry from the GMII/MII collectors: frame bytes only, after the SFD
  typedef enum logic [1:0] {
    KM_RXB_START = 2'd0,  // SFD seen: a frame begins
    KM_RXB_DATA  = 2'd1,
    KM_RXB_ERROR = 2'd2,  // byte received with rx_er
    KM_RXB_END   = 2'd3   // rx_dv fell
  } km_phy_rxb_kind_e;

  typedef struct packed {
    km_phy_rxb_kind_e kind;
    logic [7:0]       data;
  } km_phy_rx_byte_t;

  localparam int RX_BYTE_W = $bits(km_phy_rx_byte_t);

  // Line symbol of a GMII/MII transmitter, one byte
  typedef struct packed {
    logic       en;
    logic       er;
    logic [7:0] data;
  } km_phy_line_t;

  localparam km_phy_line_t LINE_IDLE = '{en: 1'b0, er: 1'b0, data: 8'h00};

  function automatic logic km_phy_is_ctrl(logic c, logic [7:0] d, logic [7:0] code);
    return c && (d == code);
  endfunction

  // /S/ on lane 0 or lane 4 (the only positions XGMII allows); takes whole words for the callers
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic km_phy_has_start(logic [LANES-1:0] c, logic [8*LANES-1:0] d);
    return km_phy_is_ctrl(c[0], d[7:0], XGMII_START) ||
        km_phy_is_ctrl(c[START_LANE_HI], d[8*START_LANE_HI+:8], XGMII_START);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic km_phy_has_term(logic [LANES-1:0] c, logic [8*LANES-1:0] d);
    logic term;
    term = 1'b0;
    for (int i = 0; i < LANES; i++) begin
      term |= km_phy_is_ctrl(c[i], d[8*i+:8], XGMII_TERM);
    end
    return term;
  endfunction

endpackage
