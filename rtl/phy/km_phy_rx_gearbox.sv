// Receive gearbox for GMII/MII, clk_core: turns START/byte/END entries into km_xgmii_t words:
// a start word (/S/, 6 x 0x55, 0xD5), frame bytes from lane 0, /T/ after the last byte, idles.
module km_phy_rx_gearbox
  import km_pkg::*;
  import km_phy_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  logic            in_vld_i,    // FIFO head, first-word fall-through
    output logic            in_rdy_o,
    input  km_phy_rx_byte_t in_byte_i,
    output logic            out_vld_o,
    input  logic            out_hold_i,  // keep the output word and take no entry
    output km_xgmii_t       out_word_o
);

  localparam logic [LANE_W-1:0] LAST_LANE = LANE_W'(LANES - 1);
  localparam logic [63:0] START_D = {ETH_SFD, {(LANES - 2) {ETH_PREAMBLE}}, XGMII_START};
  localparam logic [7:0] START_C = 8'h01;

  logic      [LANE_W-1:0] lane_q;
  logic      [LANE_W-1:0] lane_nxt;
  logic                   in_frame_q;
  logic                   in_frame_nxt;
  logic      [      63:0] asm_d_q;
  logic      [       7:0] asm_c_q;
  logic      [      63:0] put_d;  // assembled word with the current entry in lane_q
  logic      [       7:0] put_c;
  logic      [      63:0] end_d;  // closing word: /T/ in lane_q, idles above
  logic      [       7:0] end_c;
  logic                   in_take;
  logic                   is_start;
  logic                   is_byte;
  logic                   is_end;
  logic                   asm_load;
  logic                   out_vld_nxt;
  km_xgmii_t              out_word_nxt;
  logic                   out_vld_q;
  km_xgmii_t              out_word_q;

  assign in_rdy_o = !out_hold_i;
  assign in_take = in_vld_i && !out_hold_i;
  assign is_start = in_take && (in_byte_i.kind == KM_RXB_START);
  assign is_byte  = in_take && in_frame_q
                 && (in_byte_i.kind == KM_RXB_DATA || in_byte_i.kind == KM_RXB_ERROR);
  assign is_end = in_take && in_frame_q && (in_byte_i.kind == KM_RXB_END);

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      if (LANE_W'(i) == lane_q) begin
        put_d[8*i+:8] = (in_byte_i.kind == KM_RXB_ERROR) ? XGMII_ERROR : in_byte_i.data;
        put_c[i]      = (in_byte_i.kind == KM_RXB_ERROR);
        end_d[8*i+:8] = XGMII_TERM;
        end_c[i]      = 1'b1;
      end else if (LANE_W'(i) < lane_q) begin
        put_d[8*i+:8] = asm_d_q[8*i+:8];
        put_c[i]      = asm_c_q[i];
        end_d[8*i+:8] = asm_d_q[8*i+:8];
        end_c[i]      = asm_c_q[i];
      end else begin
        put_d[8*i+:8] = asm_d_q[8*i+:8];
        put_c[i]      = asm_c_q[i];
        end_d[8*i+:8] = XGMII_IDLE;
        end_c[i]      = 1'b1;
      end
    end
  end

  always_comb begin
    lane_nxt          = lane_q;
    in_frame_nxt      = in_frame_q;
    asm_load          = 1'b0;
    out_vld_nxt       = 1'b0;
    out_word_nxt.hold = 1'b0;
    out_word_nxt.c    = put_c;
    out_word_nxt.d    = put_d;
    if (is_start) begin
      in_frame_nxt   = 1'b1;
      lane_nxt       = '0;
      out_vld_nxt    = 1'b1;
      out_word_nxt.c = START_C;
      out_word_nxt.d = START_D;
    end else if (is_byte) begin
      asm_load = 1'b1;
      lane_nxt = lane_q + 1'b1;
      out_vld_nxt = (lane_q == LAST_LANE);
    end else if (is_end) begin
      in_frame_nxt   = 1'b0;
      lane_nxt       = '0;
      out_vld_nxt    = 1'b1;
      out_word_nxt.c = end_c;
      out_word_nxt.d = end_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_q     <= '0;
      in_frame_q <= 1'b0;
    end else if (is_start || is_byte || is_end) begin
      lane_q     <= lane_nxt;
      in_frame_q <= in_frame_nxt;
    end
  end

  // datapath: lanes below lane_q were written in this frame
  always_ff @(posedge clk) begin
    if (asm_load) begin
      asm_d_q <= put_d;
      asm_c_q <= put_c;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_vld_q <= 1'b0;
    end else if (!out_hold_i) begin
      out_vld_q <= out_vld_nxt;
    end
  end

  // datapath: qualified by out_vld_q
  always_ff @(posedge clk) begin
    if (out_vld_nxt && !out_hold_i) begin
      out_word_q <= out_word_nxt;
    end
  end

  assign out_vld_o  = out_vld_q;
  assign out_word_o = out_word_q;

endmodule
