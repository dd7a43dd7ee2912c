// Redundancy manager VL fields, two banks: owns KM_VLW_SKEW (ack, read-back), snoops the
// deliver-all flag. Lookup data of the active bank, and of the old bank during transition, is on
// the outputs the cycle after the request.
module km_red_vltab
  import km_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                bank_active_i,
    input  logic                transition_i,
    input  km_tbus_req_t        tbus_req_i,
    output km_tbus_rsp_t        tbus_rsp_o,
    output logic                tbus_rd_busy_o,  // the RAM read port is the host's next cycle
    input  logic                lookup_vld_i,
    input  km_vl_idx_t          lookup_idx_i,
    output logic         [31:0] skew_max_o,      // active bank
    output logic         [31:0] skew_max_old_o,  // old bank, valid with old_vld_o
    output logic                old_vld_o,       // the lookup was made during transition
    output logic                deliver_all_o    // set in the active bank, or in the old one
);

  localparam int NUM_BANK = 2;
  localparam int DEPTH = NUM_BANK * NUM_VL;  // flop vector: bank bit on top
  localparam int ADDR_W = VL_W + 1;

  logic                vl_hit;
  logic   [       2:0] vl_word;
  logic   [ADDR_W-1:0] shadow_addr;
  logic                wr_skew;
  logic                rd_skew;
  logic                wr_flags;

  // VL words are not per channel: the channel field of the request is not used
  /* verilator lint_off UNUSEDSIGNAL */
  km_ch_t              unused_ch;
  assign unused_ch = tbus_req_i.ch;
  /* verilator lint_on UNUSEDSIGNAL */

  assign vl_hit = (tbus_req_i.vld != '0) && (tbus_req_i.tbl == KM_TBL_VL)
      && ((tbus_req_i.addr >> 3) < 16'(NUM_VL));
  assign vl_word = tbus_req_i.addr[2:0];
  assign shadow_addr = {~bank_active_i, tbus_req_i.addr[3+:VL_W]};
  assign wr_skew = vl_hit && tbus_req_i.we && (vl_word == 3'(KM_VLW_SKEW));
  assign rd_skew = vl_hit && !tbus_req_i.we && (vl_word == 3'(KM_VLW_SKEW));
  assign wr_flags = vl_hit && tbus_req_i.we && (vl_word == 3'(KM_VLW_FLAGS));

  // deliver-all flag in flops: reads as first-valid-wins until written
  logic [DEPTH-1:0] deliver_all_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) deliver_all_q <= '0;
    else if (wr_flags) deliver_all_q[shadow_addr] <= tbus_req_i.wdata[VLF_DELIVER_ALL];
  end

  logic                      rd_pend_q;
  logic                      rd_go_q;  // the host read has the port
  logic         [ADDR_W-1:0] rd_addr_q;
  logic                      rd_data_q;
  km_tbus_tag_t              rd_tag_q;  // held with the address, as the read is
  km_tbus_tag_t              rsp_ack_q;  // the answered request's tag
  logic         [      31:0] rsp_rdata_q;
  logic         [      31:0] skew_rdata;

  // the host read takes the port two cycles after its request; the merge, whose lookup is a
  // cycle after its grant, holds off the cycle before
  assign tbus_rd_busy_o = rd_pend_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_pend_q   <= 1'b0;
      rd_go_q     <= 1'b0;
      rd_addr_q   <= '0;
      rd_data_q   <= 1'b0;
      rd_tag_q    <= '0;
      rsp_ack_q   <= '0;
      rsp_rdata_q <= '0;
    end else begin
      rd_pend_q <= rd_skew;
      rd_go_q   <= rd_pend_q;
      if (rd_skew) begin
        rd_addr_q <= shadow_addr;
        rd_tag_q  <= tbus_req_i.vld;
      end
      rd_data_q <= rd_go_q;
      if (rd_data_q) rsp_ack_q <= rd_tag_q;
      else if (wr_skew) rsp_ack_q <= tbus_req_i.vld;
      else rsp_ack_q <= '0;
      rsp_rdata_q <= rd_data_q ? skew_rdata : '0;
    end
  end

  assign tbus_rsp_o = '{ack: rsp_ack_q, rdata: rsp_rdata_q};

  // ---------------------------------------------------------------- SKEW RAM, both banks a word
  // Both banks in one row: during transition a lookup needs both. A write sets the shadow
  // bank's lane at the written VL, the only write of its cycle.
  logic shadow_bank;
  logic [NUM_BANK-1:0][31:0] skew_bank_rdata;
  logic [NUM_BANK-1:0][31:0] skew_wmask;
  logic skew_ren;
  logic rd_bank_q;
  logic bank_r1_q;  // active bank at the lookup: active may flip before the data
  logic old_r1_q;

  assign shadow_bank = ~bank_active_i;
  assign skew_ren = rd_go_q || lookup_vld_i;

  always_comb begin
    for (int b = 0; b < NUM_BANK; b++) begin
      skew_wmask[b] = {32{b == int'(shadow_bank)}};
    end
  end

  km_ram_1r1w #(
      .DEPTH(NUM_VL),
      .WIDTH(NUM_BANK * 32)
  ) u_skew_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .wen  (wr_skew),
      .waddr(tbus_req_i.addr[3+:VL_W]),
      .wdata({NUM_BANK{tbus_req_i.wdata}}),
      .wmask(skew_wmask),
      .ren  (skew_ren),
      .raddr(rd_go_q ? rd_addr_q[VL_W-1:0] : lookup_idx_i),
      .rdata(skew_bank_rdata)
  );

  assign skew_rdata = skew_bank_rdata[rd_bank_q];

  logic [ADDR_W-1:0] lookup_addr;
  logic [ADDR_W-1:0] lookup_old_addr;
  assign lookup_addr = {bank_active_i, lookup_idx_i};
  assign lookup_old_addr = {shadow_bank, lookup_idx_i};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_bank_q     <= 1'b0;
      bank_r1_q     <= 1'b0;
      old_r1_q      <= 1'b0;
      deliver_all_o <= 1'b0;
    end else begin
      if (rd_go_q) rd_bank_q <= rd_addr_q[VL_W];
      if (lookup_vld_i) begin
        bank_r1_q <= bank_active_i;
        old_r1_q <= transition_i;
        deliver_all_o <= deliver_all_q[lookup_addr]
            || (transition_i && deliver_all_q[lookup_old_addr]);
      end
    end
  end

  assign skew_max_o = skew_bank_rdata[bank_r1_q];
  assign skew_max_old_o = skew_bank_rdata[~bank_r1_q];
  assign old_vld_o = old_r1_q;

endmodule
