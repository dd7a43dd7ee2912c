// Permanence log: the last PERM_LOG released PCFs, readable over the table bus (KM_TBL_SYNC):
// four words per entry, then the write index word.
module km_sync_log
  import km_pkg::*;
  import km_sync_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         eval_vld_i,
    input  sync_eval_t   eval_i,
    input  km_tbus_req_t tbus_req_i,
    output km_tbus_rsp_t tbus_rsp_o
);

  localparam int IDX_W = $clog2(PERM_LOG);
  localparam int WORDS_PER_ENTRY = 4;
  localparam int ENTRY_W = 32 * WORDS_PER_ENTRY;
  localparam logic [15:0] INDEX_ADDR = 16'(WORDS_PER_ENTRY * PERM_LOG);

  // word 0: type [31:28], in schedule [27], channel [25:24], integration cycle [23:0]
  localparam int IC_LOG_W = 24;

  logic [       31:0] wr_count_q;  // entries written since reset; slot = count mod PERM_LOG
  logic [ENTRY_W-1:0] entry_wdata;
  logic [       31:0] word0;

  assign word0 = {
    eval_i.pcf.pcf_type, eval_i.in_sched, 1'b0, 2'(eval_i.pcf.ch), eval_i.pcf.ic[IC_LOG_W-1:0]
  };
  assign entry_wdata = {eval_i.deviation, eval_i.position, eval_i.pcf.membership, word0};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wr_count_q <= '0;
    else if (eval_vld_i) wr_count_q <= wr_count_q + 1'b1;
  end

  // ---------------------------------------------------------------- table bus (read only)
  logic                       hit;
  logic                       entry_hit;
  logic                       rd_data_q;
  logic         [        1:0] rd_word_q;
  km_tbus_tag_t               rd_tag_q;
  km_tbus_tag_t               rsp_ack_q;  // the answered request's tag
  logic         [       31:0] rsp_rdata_q;
  logic         [ENTRY_W-1:0] entry_rdata;

  assign hit = (tbus_req_i.vld != '0) && (tbus_req_i.tbl == KM_TBL_SYNC);
  assign entry_hit = hit && !tbus_req_i.we && (tbus_req_i.addr < INDEX_ADDR);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_data_q   <= 1'b0;
      rd_word_q   <= '0;
      rd_tag_q    <= '0;
      rsp_ack_q   <= '0;
      rsp_rdata_q <= '0;
    end else begin
      rd_data_q <= entry_hit;
      if (entry_hit) begin
        rd_word_q <= tbus_req_i.addr[1:0];
        rd_tag_q  <= tbus_req_i.vld;
      end
      // writes are ignored but answered
      if (rd_data_q) rsp_ack_q <= rd_tag_q;
      else if (hit && !entry_hit) rsp_ack_q <= tbus_req_i.vld;
      else rsp_ack_q <= '0;
      if (rd_data_q) rsp_rdata_q <= entry_rdata[32*rd_word_q+:32];
      else if (hit && !tbus_req_i.we && (tbus_req_i.addr == INDEX_ADDR)) rsp_rdata_q <= wr_count_q;
      else rsp_rdata_q <= '0;
    end
  end

  assign tbus_rsp_o = '{ack: rsp_ack_q, rdata: rsp_rdata_q};

  km_ram_1r1w #(
      .DEPTH(PERM_LOG),
      .WIDTH(ENTRY_W)
  ) u_log_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .wen  (eval_vld_i),
      .waddr(wr_count_q[IDX_W-1:0]),
      .wdata(entry_wdata),
      .wmask('1),
      .ren  (entry_hit),
      .raddr(tbus_req_i.addr[2+:IDX_W]),
      .rdata(entry_rdata)
  );

  // the log is not per channel; write data is ignored
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_req;
  assign unused_req = ^{tbus_req_i.ch, tbus_req_i.wdata};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
