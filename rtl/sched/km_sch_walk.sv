// Dispatch table of one channel (two banks of entries and counts, table bus on the shadow bank)
// and its walk: the next entry with its dispatch time, one entry ahead of staging.
module km_sch_walk
  import km_pkg::*;
#(
    parameter int CH = 0
) (
    input  logic              clk,
    input  logic              rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // broadcast structs: a few fields used here
    input  km_regs_t          host_all_regs_i,
    input  km_bank_t          host_all_bank_i,
    input  km_time_t          time_all_time_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  km_tbus_req_t      host_all_tbus_i,
    output km_tbus_rsp_t      sch_host_tbus_o,
    input  logic              run_i,            // cc_valid, block and channel enabled
    input  logic              take_i,           // the current entry was staged or skipped
    output logic              ent_vld_o,
    output km_sch_pkg::tcmp_t ent_t_o,          // dispatch time = cycle start + offset
    output km_vl_idx_t        ent_vl_o,
    output km_ttmode_e        ent_mode_o,
    output logic              ent_bank_o
);

  import km_sch_pkg::*;

  localparam int IDX_W = SCHED_W + 1;  // entry index and count, 0..NUM_SCHED
  localparam int INFO_W = VL_W + 2;
  localparam int RAM_AW = SCHED_W + 1;  // bank bit on top
  localparam int OFF_W = 32;

  typedef enum logic [2:0] {
    W_IDLE,
    W_FETCH,   // read the entry (or go to the next cycle)
    W_DATA,    // RAM data: add the cycle start
    W_HOLD,    // entry valid, waits for staging
    W_NEXT_CC  // advance the cycle start by one cycle
  } walk_state_e;

  // ---------------------------------------------------------------- RAMs and counts
  logic              off_en;
  logic              off_we;
  logic [RAM_AW-1:0] off_addr;
  logic [ OFF_W-1:0] off_wdata;
  logic [ OFF_W-1:0] off_rdata;
  logic              info_en;
  logic              info_we;
  logic [RAM_AW-1:0] info_addr;
  logic [INFO_W-1:0] info_wdata;
  logic [INFO_W-1:0] info_rdata;
  logic [ IDX_W-1:0] cnt_q      [2];

  km_ram_1p #(
      .DEPTH(2 * NUM_SCHED),
      .WIDTH(OFF_W)
  ) u_off_ram (
      .clk  (clk),
      .en   (off_en),
      .we   (off_we),
      .addr (off_addr),
      .wdata(off_wdata),
      .rdata(off_rdata)
  );

  km_ram_1p #(
      .DEPTH(2 * NUM_SCHED),
      .WIDTH(INFO_W)
  ) u_info_ram (
      .clk  (clk),
      .en   (info_en),
      .we   (info_we),
      .addr (info_addr),
      .wdata(info_wdata),
      .rdata(info_rdata)
  );

  // ---------------------------------------------------------------- walk
  walk_state_e             state_q;
  logic        [IDX_W-1:0] idx_q;
  tcmp_t                   base_q;  // start of the walked communication cycle
  logic        [     31:0] walk_cc_q;
  tcmp_t                   cc_len_q;
  logic                    ent_bank_q;
  logic                    ent_vld_q;
  tcmp_t                   ent_t_q;
  km_vl_idx_t              ent_vl_q;
  km_ttmode_e              ent_mode_q;
  logic                    walk_bank;
  logic                    walk_rd;
  logic                    cc_may_advance;

  // The cycles from the commit target on come from the armed (shadow) bank, so a prefetch
  // of the target cycle never uses the old bank, and a prefetch made before arming is redone.
  function automatic logic bank_for(logic [31:0] cc);
    return (host_all_bank_i.armed && km_cyc_ge(cc, host_all_bank_i.target_cc)) ?
        !host_all_bank_i.active : host_all_bank_i.active;
  endfunction

  assign walk_bank      = bank_for(walk_cc_q);
  // The walk stays at most one cycle ahead of time, so an empty table does not run away.
  assign cc_may_advance = km_cyc_ge(time_all_time_i.cc_num, walk_cc_q);
  assign walk_rd        = (state_q == W_FETCH) && (idx_q < cnt_q[walk_bank]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cc_len_q <= '0;
    end else begin
      cc_len_q <= tcmp_t'({8'd0, host_all_regs_i.ic_dur} << host_all_regs_i.cc_log2);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q    <= W_IDLE;
      idx_q      <= '0;
      base_q     <= '0;
      walk_cc_q  <= '0;
      ent_bank_q <= 1'b0;
      ent_vld_q  <= 1'b0;
      ent_t_q    <= '0;
      ent_vl_q   <= '0;
      ent_mode_q <= KM_TTM_RESERVE;
    end else if (!run_i) begin
      state_q   <= W_IDLE;
      ent_vld_q <= 1'b0;
    end else begin
      case (state_q)
        W_IDLE: begin
          // start with the next communication cycle: the current one may be partly past
          base_q    <= time_all_time_i.cc_start[TCMP_W-1:0] + cc_len_q;
          walk_cc_q <= time_all_time_i.cc_num + 32'd1;
          idx_q     <= '0;
          state_q   <= W_FETCH;
        end
        W_FETCH: begin
          if (walk_rd) begin
            ent_bank_q <= walk_bank;
            state_q    <= W_DATA;
          end else if (cc_may_advance) begin
            state_q <= W_NEXT_CC;
          end
        end
        W_DATA: begin
          ent_vld_q  <= 1'b1;
          ent_t_q    <= base_q + tcmp_t'(off_rdata);
          ent_vl_q   <= info_rdata[VL_W-1:0];
          ent_mode_q <= km_ttmode_e'(info_rdata[VL_W+:2]);
          state_q    <= W_HOLD;
        end
        W_HOLD: begin
          if (take_i) begin
            ent_vld_q <= 1'b0;
            idx_q     <= idx_q + IDX_W'(1);
            state_q   <= W_FETCH;
          end else if (walk_bank != ent_bank_q) begin
            ent_vld_q <= 1'b0;
            state_q   <= W_FETCH;
          end
        end
        W_NEXT_CC: begin
          base_q    <= base_q + cc_len_q;
          walk_cc_q <= walk_cc_q + 32'd1;
          idx_q     <= '0;
          state_q   <= W_FETCH;
        end
        default: begin
          state_q <= W_IDLE;
        end
      endcase
    end
  end

  assign ent_vld_o  = ent_vld_q;
  assign ent_t_o    = ent_t_q;
  assign ent_vl_o   = ent_vl_q;
  assign ent_mode_o = ent_mode_q;
  assign ent_bank_o = ent_bank_q;

  // ---------------------------------------------------------------- table bus (shadow bank)
  /* verilator lint_off UNUSEDSIGNAL */  // tbl, ch and vld were decoded on capture
  km_tbus_req_t              tb_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      tb_pend_q;
  logic                      tb_mine;
  logic                      tb_is_cnt;
  logic                      tb_is_ent;
  logic                      tb_go;
  logic                      tb_rd_q;
  logic                      tb_word_q;
  logic                      tb_ack_q;
  logic         [      31:0] tb_rdata_q;
  logic         [RAM_AW-1:0] tb_addr;
  logic                      shadow;

  assign shadow = !host_all_bank_i.active;
  assign tb_mine   = host_all_tbus_i.vld && host_all_tbus_i.tbl == KM_TBL_DISP &&
                     host_all_tbus_i.ch == km_ch_t'(CH);
  assign tb_is_cnt = tb_q.addr == TBL_COUNT_ADDR;
  assign tb_is_ent = tb_q.addr < 16'(2 * NUM_SCHED);
  assign tb_addr = {shadow, tb_q.addr[1+:SCHED_W]};
  // the walk has the RAM port first; a walk read is one cycle in several
  assign tb_go = tb_pend_q && !walk_rd;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_q      <= '0;
      tb_pend_q <= 1'b0;
    end else if (tb_mine) begin
      tb_q      <= host_all_tbus_i;
      tb_pend_q <= 1'b1;
    end else if (tb_go) begin
      tb_pend_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_q[0] <= '0;
      cnt_q[1] <= '0;
    end else if (tb_go && tb_is_cnt && tb_q.we) begin
      cnt_q[shadow] <= (tb_q.wdata > 32'(NUM_SCHED)) ? IDX_W'(NUM_SCHED) : tb_q.wdata[IDX_W-1:0];
    end
  end

  always_comb begin
    off_en     = walk_rd || (tb_go && tb_is_ent && !tb_q.addr[0]);
    info_en    = walk_rd || (tb_go && tb_is_ent && tb_q.addr[0]);
    off_we     = !walk_rd && tb_q.we;
    info_we    = !walk_rd && tb_q.we;
    off_addr   = walk_rd ? {walk_bank, idx_q[SCHED_W-1:0]} : tb_addr;
    info_addr  = off_addr;
    off_wdata  = tb_q.wdata;
    info_wdata = {tb_q.wdata[17:16], tb_q.wdata[VL_W-1:0]};
  end

  // Words outside the entries and the count read as zero and ignore writes.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_rd_q    <= 1'b0;
      tb_word_q  <= 1'b0;
      tb_ack_q   <= 1'b0;
      tb_rdata_q <= '0;
    end else begin
      tb_rd_q    <= tb_go && tb_is_ent && !tb_q.we;
      tb_word_q  <= tb_q.addr[0];
      tb_ack_q   <= tb_go && (tb_q.we || !tb_is_ent);
      tb_rdata_q <= '0;
      if (tb_go && tb_is_cnt && !tb_q.we) begin
        tb_rdata_q <= 32'(cnt_q[shadow]);
      end
      if (tb_rd_q) begin
        tb_ack_q <= 1'b1;
        tb_rdata_q <= tb_word_q ? {14'd0, info_rdata[VL_W+:2], 16'(info_rdata[VL_W-1:0])}
                                : off_rdata;
      end
    end
  end

  assign sch_host_tbus_o = '{ack: tb_ack_q, rdata: tb_rdata_q};

endmodule
