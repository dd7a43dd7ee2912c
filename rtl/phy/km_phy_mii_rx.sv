// MII receive collector, PHY side: pairs nibbles (low first) from the SFD on, writes START, the
// frame bytes and END into the narrow FIFO and flips the SFD toggle on the SFD's second nibble.
module km_phy_mii_rx
  import km_pkg::*;
  import km_phy_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic            [3:0] rxd_i,
    input  logic                  rx_dv_i,
    input  logic                  rx_er_i,
    output logic                  fifo_wvalid_o,
    output km_phy_rx_byte_t       fifo_wdata_o,
    output logic                  sfd_tgl_o,
    output logic                  sfd_drop_tgl_o  // flips per frame dropped before its SFD
);

  localparam logic [3:0] PREAMBLE_NIB = ETH_PREAMBLE[3:0];
  localparam logic [3:0] SFD_HI_NIB = ETH_SFD[7:4];  // SFD 0xD5 arrives as 5, then D

  typedef enum logic [2:0] {
    ST_IDLE     = 3'd0,
    ST_PREAMBLE = 3'd1,
    ST_LOW      = 3'd2,  // next nibble is a byte's low half
    ST_HIGH     = 3'd3,  // low half held
    ST_DROP     = 3'd4   // no SFD or an error before it: ignore until rx_dv falls
  } rx_state_e;

  logic            [3:0] rxd_s0;
  logic                  rx_dv_s0;
  logic                  rx_er_s0;
  rx_state_e             state_q;
  rx_state_e             state_nxt;
  logic            [3:0] low_nib_q;
  logic                  low_er_q;
  logic                  low_load;
  logic                  entry_vld_nxt;
  km_phy_rx_byte_t       entry_nxt;
  logic                  entry_vld_s1;
  km_phy_rx_byte_t       entry_s1;
  logic                  sfd_s0;
  logic                  sfd_tgl_q;
  logic                  sfd_drop_s0;
  logic                  sfd_drop_tgl_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxd_s0   <= '0;
      rx_dv_s0 <= 1'b0;
      rx_er_s0 <= 1'b0;
    end else begin
      rxd_s0   <= rxd_i;
      rx_dv_s0 <= rx_dv_i;
      rx_er_s0 <= rx_er_i;
    end
  end

  always_comb begin
    state_nxt      = state_q;
    low_load       = 1'b0;
    entry_vld_nxt  = 1'b0;
    entry_nxt.kind = KM_RXB_DATA;
    entry_nxt.data = {rxd_s0, low_nib_q};
    sfd_s0         = 1'b0;
    sfd_drop_s0    = 1'b0;
    unique case (state_q)
      ST_IDLE, ST_PREAMBLE: begin
        if (!rx_dv_s0) begin
          state_nxt   = ST_IDLE;  // carrier without SFD: nothing was written
          sfd_drop_s0 = (state_q == ST_PREAMBLE);
        end else if (rx_er_s0) begin
          state_nxt   = ST_DROP;
          sfd_drop_s0 = 1'b1;
        end else if (state_q == ST_PREAMBLE && rxd_s0 == SFD_HI_NIB) begin
          sfd_s0         = 1'b1;
          entry_vld_nxt  = 1'b1;
          entry_nxt.kind = KM_RXB_START;
          state_nxt      = ST_LOW;
        end else if (rxd_s0 == PREAMBLE_NIB) begin
          state_nxt = ST_PREAMBLE;
        end else begin
          state_nxt   = ST_DROP;
          sfd_drop_s0 = 1'b1;
        end
      end
      ST_LOW: begin
        if (!rx_dv_s0) begin
          entry_vld_nxt  = 1'b1;
          entry_nxt.kind = KM_RXB_END;
          state_nxt      = ST_IDLE;
        end else begin
          low_load  = 1'b1;
          state_nxt = ST_HIGH;
        end
      end
      ST_HIGH: begin
        entry_vld_nxt = 1'b1;
        if (!rx_dv_s0) begin
          entry_nxt.kind = KM_RXB_END;  // a dribble nibble is dropped
          state_nxt      = ST_IDLE;
        end else begin
          if (rx_er_s0 || low_er_q) begin
            entry_nxt.kind = KM_RXB_ERROR;
          end
          state_nxt = ST_LOW;
        end
      end
      ST_DROP: begin
        if (!rx_dv_s0) begin
          state_nxt = ST_IDLE;
        end
      end
      default: state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
    end else begin
      state_q <= state_nxt;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_nib_q <= '0;
      low_er_q  <= 1'b0;
    end else if (low_load) begin
      low_nib_q <= rxd_s0;
      low_er_q  <= rx_er_s0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_vld_s1 <= 1'b0;
    end else begin
      entry_vld_s1 <= entry_vld_nxt;
    end
  end

  // datapath: qualified by entry_vld_s1
  always_ff @(posedge clk) begin
    if (entry_vld_nxt) begin
      entry_s1 <= entry_nxt;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfd_tgl_q <= 1'b0;
    end else if (sfd_s0) begin
      sfd_tgl_q <= ~sfd_tgl_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfd_drop_tgl_q <= 1'b0;
    end else if (sfd_drop_s0) begin
      sfd_drop_tgl_q <= ~sfd_drop_tgl_q;
    end
  end

  assign fifo_wvalid_o  = entry_vld_s1;
  assign fifo_wdata_o   = entry_s1;
  assign sfd_tgl_o      = sfd_tgl_q;
  assign sfd_drop_tgl_o = sfd_drop_tgl_q;

endmodule
