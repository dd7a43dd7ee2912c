// BAG and rc_depth of km_rc_shaper, two banks each: the BAG words are owned here on the table
// bus (shadow bank), rc_depth is snooped from KM_VLW_SIZE writes.
module km_rcs_tbl
  import km_pkg::*;
#(
    parameter int BAG_W = 32,
    parameter int CNT_W = 8
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     active_i,         // active bank
    input  logic                     phase_odd_i,
    input  km_tbus_req_t             host_all_tbus_i,
    output km_tbus_rsp_t             shp_host_tbus_o,
    // sweep reads (even cycles) and enqueue reads (odd cycles), one-cycle latency
    input  logic                     bag_rd_i,
    input  logic         [ VL_W-1:0] bag_vl_i,
    output logic         [BAG_W-1:0] bag_o,
    input  logic                     depth_rd_i,
    input  logic         [ VL_W-1:0] depth_vl_i,
    output logic         [CNT_W-1:0] depth_o
);

  localparam int DEPTH_LSB = 16;  // rc_depth in KM_VLW_SIZE

  /* verilator lint_off UNUSEDSIGNAL */  // the VL table is not per channel; vld is tb_pend_q
  km_tbus_req_t            tb_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    tb_pend_q;
  logic         [VL_W-1:0] tb_vl;
  logic                    tb_in_range;
  logic                    tb_bag;
  logic                    tb_size;
  logic                    tb_bag_go;
  logic                    tb_size_go;
  logic                    tb_rd_q;
  km_tbus_tag_t            tb_rd_tag_q;
  km_tbus_tag_t            tb_ack_q;  // the answered request's tag (its vld)
  logic         [    31:0] tb_rdata_q;

  logic                    bag_en;
  logic                    bag_we;
  logic         [  VL_W:0] bag_addr;
  logic                    depth_en;
  logic                    depth_we;
  logic         [  VL_W:0] depth_addr;

  // BAG per VL (bank bit on top); sweep reads on even cycles, table bus on odd.
  km_ram_1p #(
      .DEPTH(2 * NUM_VL),
      .WIDTH(BAG_W)
  ) u_bag_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (bag_en),
      .we   (bag_we),
      .addr (bag_addr),
      .wdata(tb_q.wdata),
      .rdata(bag_o)
  );

  // rc_depth per VL; enqueue reads on odd cycles, snooped writes on even.
  km_ram_1p #(
      .DEPTH(2 * NUM_VL),
      .WIDTH(CNT_W)
  ) u_depth_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (depth_en),
      .we   (depth_we),
      .addr (depth_addr),
      .wdata(tb_q.wdata[DEPTH_LSB+:CNT_W]),
      .rdata(depth_o)
  );

  assign tb_vl = tb_q.addr[3+:VL_W];
  assign tb_in_range = (tb_q.addr[15:3] >> VL_W) == '0;
  assign tb_bag = tb_q.tbl == KM_TBL_VL && tb_in_range && tb_q.addr[2:0] == 3'(KM_VLW_BAG);
  assign tb_size     = tb_q.tbl == KM_TBL_VL && tb_in_range && tb_q.addr[2:0] == 3'(KM_VLW_SIZE)
                       && tb_q.we;
  assign tb_bag_go = tb_pend_q && tb_bag && phase_odd_i;
  assign tb_size_go = tb_pend_q && tb_size && !phase_odd_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_q      <= '0;
      tb_pend_q <= 1'b0;
    end else if (host_all_tbus_i.vld != '0) begin
      tb_q      <= host_all_tbus_i;
      tb_pend_q <= 1'b1;
    end else if (tb_bag_go || tb_size_go || (tb_pend_q && !tb_bag && !tb_size)) begin
      tb_pend_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_rd_q    <= 1'b0;
      tb_rd_tag_q <= '0;
      tb_ack_q   <= '0;
      tb_rdata_q <= '0;
    end else begin
      tb_rd_q    <= tb_bag_go;
      tb_rd_tag_q <= tb_q.vld;
      tb_ack_q   <= tb_rd_q ? tb_rd_tag_q : '0;
      tb_rdata_q <= (tb_rd_q && !tb_q.we) ? bag_o : '0;
    end
  end

  assign shp_host_tbus_o = '{ack: tb_ack_q, rdata: tb_rdata_q};

  always_comb begin
    bag_en     = bag_rd_i || tb_bag_go;
    bag_we     = !bag_rd_i && tb_q.we;
    bag_addr   = bag_rd_i ? {active_i, bag_vl_i} : {!active_i, tb_vl};
    depth_en   = depth_rd_i || tb_size_go;
    depth_we   = !depth_rd_i;
    depth_addr = depth_rd_i ? {active_i, depth_vl_i} : {!active_i, tb_vl};
  end

endmodule
