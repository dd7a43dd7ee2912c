// Core-side request stage of the host interface: window decode and range checks, register access,
// one table-bus request at a time (shared with the commit image reads), and the response register.
module km_host_ctl
  import km_pkg::*;
  import km_host_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                req_vld_i,
    output logic                req_rdy_o,
    input  km_host_req_t        req_i,
    output logic                rsp_vld_o,
    input  logic                rsp_rdy_i,
    output km_host_rsp_t        rsp_o,
    // register file
    output logic                reg_vld_o,
    output logic         [15:0] reg_off_o,
    output logic                reg_we_o,
    output logic         [31:0] reg_wdata_o,
    output logic         [ 3:0] reg_sel_o,
    output logic                reg_fire_o,
    input  logic                reg_err_i,
    input  logic         [31:0] reg_rdata_i,
    input  logic                shadow_locked_i,
    // commit image reads: a second requester on the table bus
    input  logic                cmt_tb_vld_i,
    output logic                cmt_tb_rdy_o,
    input  km_tb_rd_t           cmt_tb_i,
    output logic                cmt_tb_done_o,
    output logic                cmt_tb_timeout_o,
    output logic         [31:0] cmt_tb_rdata_o,
    // table bus, opened once the owners have cleared their tables after reset
    input  logic                tbus_open_i,
    // shared VL table: a lookup still reads the bank a BANK write retired (at most VLT_LAT)
    input  logic                vlt_old_busy_i,
    output km_tbus_req_t        host_all_tbus_o,
    input  km_tbus_rsp_t        all_host_tbus_i
);

  localparam logic [3:0] SEL_WORD = 4'hF;
  localparam int VL_WORD_LOG2 = $clog2(VL_WORDS);
  localparam int DISP_WORDS = 4 * NUM_SCHED;  // four words per dispatch entry
  localparam int ACC_ENTRY_WORDS = 4;
  localparam int ACC_WORDS = ACC_ENTRY_WORDS * NUM_ACC;
  localparam int ACC_UNUSED_WORD = 3;  // word 3 of an acceptance entry has no field
  localparam int PORT_IDX_W = WIN_WORD_W - PORT_STRIDE_LOG2;
  localparam int VL_CTR_IDX_W = WIN_WORD_W - VL_CTR_STRIDE_LOG2;
  localparam logic [WIN_WORD_W-1:0] STAT_STATUS_WIN_WORD = STAT_STATUS_WORD[WIN_WORD_W-1:0];

  km_host_req_t                  req_s1;
  logic                          vld_s1;
  logic                          load_s1;
  logic                          adv_s1;
  km_win_e                       win_s1;
  logic         [WIN_WORD_W-1:0] word_s1;
  km_ch_t                        tbl_ch_s1;
  logic         [ CH_WORD_W-1:0] ch_word_s1;
  logic                          is_reg_s1;
  logic                          win_ok_s1;
  logic                          win_err_s1;
  logic                          local_s1;
  logic                          decoded_s1;  // the request has spent its decode cycle
  km_tbl_e                       tbl_s1;
  logic         [          15:0] tbl_addr_s1;
  logic                          tb_idle;
  logic                          tb_done;
  logic                          tb_timeout;
  logic         [          31:0] tb_rdata;
  logic                          tb_start;
  logic                          host_tb_want;
  logic                          vl_wr_hold;
  logic                          grant_cmt;
  logic                          owner_cmt_q;  // the bus request in flight is the commit's
  logic                          host_tb_done;
  logic                          shadow_wr_locked;
  logic                          tb_we;
  km_tbl_e                       tb_tbl;
  km_ch_t                        tb_ch;
  logic         [          15:0] tb_addr;
  logic         [          31:0] tb_wdata;
  logic                          rsp_load;
  logic                          vld_s2;
  km_host_rsp_t                  rsp_s2;
  km_host_rsp_t                  rsp_nxt;

  // ---------------------------------------------------------------- request stage
  assign load_s1   = !vld_s1 || adv_s1;
  assign req_rdy_o = load_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) vld_s1 <= 1'b0;
    else if (load_s1) vld_s1 <= req_vld_i;
  end

  always_ff @(posedge clk) begin
    if (load_s1 && req_vld_i) req_s1 <= req_i;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) decoded_s1 <= 1'b0;
    else if (load_s1 || vld_s1) decoded_s1 <= !load_s1 && vld_s1;
  end

  assign win_s1           = km_win_e'(req_s1.adr[WB_ADR_W-1-:WIN_W]);
  assign word_s1          = req_s1.adr[WIN_WORD_W-1:0];
  assign tbl_ch_s1        = word_s1[WIN_WORD_W-1-:CH_W];
  assign ch_word_s1       = word_s1[CH_WORD_W-1:0];
  assign is_reg_s1        = win_s1 == WIN_REGS;

  // shadow tables are read-only while a commit holds them
  assign shadow_wr_locked = shadow_locked_i && req_s1.we;

  // range checks, so unmapped table words answer ERR at once instead of after a bus timeout
  always_comb begin
    win_ok_s1   = 1'b0;
    tbl_s1      = KM_TBL_VL;
    tbl_addr_s1 = 16'(word_s1);
    unique case (win_s1)
      WIN_VL: begin
        tbl_s1 = KM_TBL_VL;
        win_ok_s1 = (word_s1 >> (VL_WORD_LOG2 + VL_W)) == '0 &&
            word_s1[VL_WORD_LOG2-1:0] <= VL_WORD_LOG2'(KM_VLW_SKEW) && !shadow_wr_locked;
      end
      WIN_DISP: begin
        tbl_s1 = KM_TBL_DISP;
        tbl_addr_s1 = 16'(ch_word_s1);
        win_ok_s1 = 32'(tbl_ch_s1) < NUM_CH && !shadow_wr_locked &&
            (32'(ch_word_s1) < DISP_WORDS || 16'(ch_word_s1) == TBL_COUNT_ADDR);
      end
      WIN_ACC: begin
        tbl_s1 = KM_TBL_ACC;
        tbl_addr_s1 = 16'(ch_word_s1);
        win_ok_s1 = 32'(tbl_ch_s1) < NUM_CH && !shadow_wr_locked &&
            ((32'(ch_word_s1) < ACC_WORDS && ch_word_s1[1:0] != 2'(ACC_UNUSED_WORD)) ||
             16'(ch_word_s1) == TBL_COUNT_ADDR);
      end
      WIN_VL_CTR: begin
        tbl_s1 = KM_TBL_STAT;
        win_ok_s1 = 32'(word_s1[WIN_WORD_W-1-:VL_CTR_IDX_W]) < NUM_VL &&
            32'(word_s1[VL_CTR_STRIDE_LOG2-1:0]) < NUM_VL_CTR;
      end
      WIN_PORT_CTR: begin
        tbl_s1 = KM_TBL_STAT;
        tbl_addr_s1 = 16'(word_s1) | (16'd1 << STAT_PORT_BIT);
        win_ok_s1 = (32'(word_s1[WIN_WORD_W-1-:PORT_IDX_W]) < NUM_CH &&
                     32'(word_s1[PORT_STRIDE_LOG2-1:0]) < NUM_PORT_WORDS) ||
            word_s1 == STAT_STATUS_WIN_WORD;
      end
      WIN_PERM_LOG: begin
        tbl_s1    = KM_TBL_SYNC;
        win_ok_s1 = 1'b1;  // layout is the sync engine's; an unserved word times out
      end
      default: win_ok_s1 = 1'b0;
    endcase
    // the table bus carries whole words only
    if (req_s1.we && req_s1.sel != SEL_WORD) win_ok_s1 = 1'b0;
  end

  assign win_err_s1   = !is_reg_s1 && !win_ok_s1;
  assign local_s1     = is_reg_s1 || win_err_s1;

  // register file sees the stage directly; effects only when the stage advances
  assign reg_vld_o    = vld_s1 && is_reg_s1;
  assign reg_off_o    = {word_s1, 2'b00};
  assign reg_we_o     = req_s1.we;
  assign reg_wdata_o  = req_s1.wdata;
  assign reg_sel_o    = req_s1.sel;
  assign reg_fire_o   = adv_s1 && is_reg_s1;

  // ---------------------------------------------------------------- table bus
  // Host and commit alternate when both wait, so neither starves the other. Nothing is issued
  // during the clear after reset, so no owner answers late into a later request.
  // After a BANK write the shared VL table may still serve lookups from the retired bank, now
  // the shadow: a shadow VL write waits until those have read it.
  assign vl_wr_hold   = vld_s1 && !local_s1 && req_s1.we && win_s1 == WIN_VL && vlt_old_busy_i;
  assign host_tb_want = vld_s1 && !local_s1 && !vl_wr_hold;
  assign grant_cmt    = cmt_tb_vld_i && (!host_tb_want || !owner_cmt_q);
  assign tb_start     = tb_idle && tbus_open_i && (host_tb_want || cmt_tb_vld_i);
  assign cmt_tb_rdy_o = tb_idle && tbus_open_i && grant_cmt;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) owner_cmt_q <= 1'b0;
    else if (tb_start) owner_cmt_q <= grant_cmt;
  end

  always_comb begin
    if (grant_cmt) begin
      tb_we    = 1'b0;
      tb_tbl   = cmt_tb_i.tbl;
      tb_ch    = cmt_tb_i.ch;
      tb_addr  = cmt_tb_i.addr;
      tb_wdata = '0;
    end else begin
      tb_we    = req_s1.we;
      tb_tbl   = tbl_s1;
      tb_ch    = tbl_ch_s1;
      tb_addr  = tbl_addr_s1;
      tb_wdata = req_s1.wdata;
    end
  end

  assign host_tb_done     = tb_done && !owner_cmt_q;
  assign cmt_tb_done_o    = tb_done && owner_cmt_q;
  assign cmt_tb_timeout_o = tb_timeout;
  assign cmt_tb_rdata_o   = tb_rdata;

  km_host_tbus u_tbus (
      .clk            (clk),
      .rst_n          (rst_n),
      .start_i        (tb_start),
      .we_i           (tb_we),
      .tbl_i          (tb_tbl),
      .ch_i           (tb_ch),
      .addr_i         (tb_addr),
      .wdata_i        (tb_wdata),
      .idle_o         (tb_idle),
      .done_o         (tb_done),
      .timeout_o      (tb_timeout),
      .rdata_o        (tb_rdata),
      .take_i         ((adv_s1 && !local_s1) || cmt_tb_done_o),
      .host_all_tbus_o(host_all_tbus_o),
      .all_host_tbus_i(all_host_tbus_i)
  );

  // ---------------------------------------------------------------- response stage
  assign rsp_load = !vld_s2 || rsp_rdy_i;
  assign adv_s1   = vld_s1 && ((local_s1 && decoded_s1) || host_tb_done) && rsp_load;

  always_comb begin
    if (is_reg_s1) begin
      rsp_nxt.err   = reg_err_i;
      rsp_nxt.rdata = reg_rdata_i;
    end else if (win_err_s1) begin
      rsp_nxt.err   = 1'b1;
      rsp_nxt.rdata = '0;
    end else begin
      rsp_nxt.err   = tb_timeout;
      rsp_nxt.rdata = req_s1.we ? '0 : tb_rdata;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) vld_s2 <= 1'b0;
    else if (rsp_load) vld_s2 <= adv_s1;
  end

  always_ff @(posedge clk) begin
    if (adv_s1) rsp_s2 <= rsp_nxt;
  end

  assign rsp_vld_o = vld_s2;
  assign rsp_o     = rsp_s2;

endmodule
