// Dispatch table of one channel (two banks of entries and counts, table bus on the shadow bank)
// and its walk: the next entry with its dispatch and free-by times, one entry ahead of staging.
module km_sch_walk
  import km_pkg::*;
#(
    parameter int CH = 0
) (
    input  logic               clk,
    input  logic               rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // broadcast structs: a few fields used here
    input  km_regs_t           host_all_regs_i,
    input  km_bank_t           host_all_bank_i,
    input  km_time_t           time_all_time_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  km_tbus_req_t       host_all_tbus_i,
    output km_tbus_rsp_t       sch_host_tbus_o,
    input  logic               run_i,            // cc_valid, block and channel enabled
    input  logic               take_i,           // the current entry was staged or skipped
    output logic               ent_vld_o,
    output km_sch_pkg::tcmp_t  ent_t_o,          // dispatch time = cycle start + offset
    output km_vl_idx_t         ent_vl_o,
    output km_ttmode_e         ent_mode_o,
    output logic               ent_bank_o,
    // free-by times of the current entry, kept from the last one between entries
    output km_sch_pkg::guard_t ent_res_o,
    output km_sch_pkg::guard_t ent_pre_o,
    output logic               grd_chg_o         // free-by times cleared, or of the other bank
);

  import km_sch_pkg::*;

  localparam int IDX_W = SCHED_W + 1;  // entry index and count, 0..NUM_SCHED
  localparam int MODE_W = 2;
  localparam int SEL_W = 2;
  localparam int INFO_W = VL_W + MODE_W + 2 * SEL_W;
  localparam int RAM_AW = SCHED_W + 1;  // bank bit on top
  localparam int OFF_W = 32;
  localparam int ENT_WORDS_LOG2 = 2;  // w0 offset, w1 info, w2 res_by, w3 pre_by
  localparam int MODE_LSB = 16;  // w1 fields

  // free-by selector: which communication cycle the offset is in
  localparam logic [SEL_W-1:0] SEL_NONE = 2'd0;
  localparam logic [SEL_W-1:0] SEL_NEXT = 2'd2;

  typedef enum logic [1:0] {
    WORD_OFF,
    WORD_INFO,
    WORD_RES,
    WORD_PRE
  } ent_word_e;

  typedef enum logic [2:0] {
    W_IDLE,
    W_FETCH,   // read the entry (or go to the next cycle)
    W_DATA,    // RAM data into registers
    W_ADD,     // add the cycle start
    W_HOLD,    // entry valid, waits for staging
    W_NEXT_CC  // advance the cycle start by one cycle
  } walk_state_e;

  // ---------------------------------------------------------------- RAM and counts
  // The four words of an entry in one RAM word, read together by the walk. Only the table bus
  // writes, one word of one entry a cycle, so a write has one address and one lane.
  typedef struct packed {
    logic [OFF_W-1:0]  off;
    logic [INFO_W-1:0] info;
    logic [OFF_W-1:0]  res;
    logic [OFF_W-1:0]  pre;
  } ent_t;

  logic              ent_wen;
  logic [RAM_AW-1:0] ent_waddr;
  ent_t              ent_wdata;
  ent_t              ent_wmask;
  logic              ent_ren;
  logic [RAM_AW-1:0] ent_raddr;
  ent_t              ent_rdata;
  logic [ OFF_W-1:0] off_rdata;
  logic [INFO_W-1:0] info_rdata;
  logic [ OFF_W-1:0] res_rdata;
  logic [ OFF_W-1:0] pre_rdata;
  logic [ IDX_W-1:0] cnt_q      [2];  // the walk's count, at most NUM_SCHED
  logic [      31:0] cnt_word_q [2];  // as the host wrote it, for the commit's count check

  km_ram_1r1w #(
      .DEPTH(2 * NUM_SCHED),
      .WIDTH($bits(ent_t))
  ) u_ent_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .wen  (ent_wen),
      .waddr(ent_waddr),
      .wdata(ent_wdata),
      .wmask(ent_wmask),
      .ren  (ent_ren),
      .raddr(ent_raddr),
      .rdata(ent_rdata)
  );

  assign off_rdata  = ent_rdata.off;
  assign info_rdata = ent_rdata.info;
  assign res_rdata  = ent_rdata.res;
  assign pre_rdata  = ent_rdata.pre;

  // ---------------------------------------------------------------- walk
  walk_state_e              state_q;
  logic        [ IDX_W-1:0] idx_q;
  tcmp_t                    base_q;  // start of the walked communication cycle
  tcmp_t                    base_next_q;  // and of the one after it
  logic        [      31:0] walk_cc_q;
  tcmp_t                    cc_len_q;
  logic                     ent_bank_q;
  logic                     ent_vld_q;
  tcmp_t                    ent_t_q;
  km_vl_idx_t               ent_vl_q;
  km_ttmode_e               ent_mode_q;
  guard_t                   ent_res_q;
  guard_t                   ent_pre_q;
  logic                     grd_chg_q;
  logic                     refetch_q;  // fetched again after a bank change
  // RAM outputs, registered before the adds
  logic        [ OFF_W-1:0] off_d_q;
  logic        [INFO_W-1:0] info_d_q;
  logic        [ OFF_W-1:0] res_d_q;
  logic        [ OFF_W-1:0] pre_d_q;
  logic        [ SEL_W-1:0] res_sel;
  logic        [ SEL_W-1:0] pre_sel;
  logic                     walk_bank;
  logic                     walk_rd;
  logic                     cc_may_advance;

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

  assign res_sel        = info_d_q[VL_W+MODE_W+:SEL_W];
  assign pre_sel        = info_d_q[VL_W+MODE_W+SEL_W+:SEL_W];

  // base changes only in W_IDLE and W_NEXT_CC, at least two cycles before W_ADD reads base_next_q
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cc_len_q    <= '0;
      base_next_q <= '0;
    end else begin
      cc_len_q    <= tcmp_t'({8'd0, host_all_regs_i.ic_dur} << host_all_regs_i.cc_log2);
      base_next_q <= base_q + cc_len_q;
    end
  end

  // the free-by offset is in the entry's cycle or in the next one
  function automatic guard_t free_by(logic [SEL_W-1:0] sel, logic [OFF_W-1:0] off, tcmp_t base,
                                     tcmp_t base_next);
    return '{vld: sel != SEL_NONE, t: ((sel == SEL_NEXT) ? base_next : base) + tcmp_t'(off)};
  endfunction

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
      ent_res_q  <= '0;
      ent_pre_q  <= '0;
      grd_chg_q  <= 1'b0;
      refetch_q  <= 1'b0;
      off_d_q    <= '0;
      info_d_q   <= '0;
      res_d_q    <= '0;
      pre_d_q    <= '0;
    end else if (!run_i) begin
      state_q   <= W_IDLE;
      ent_vld_q <= 1'b0;
      ent_res_q <= '0;
      ent_pre_q <= '0;
      grd_chg_q <= ent_res_q.vld || ent_pre_q.vld;
    end else begin
      grd_chg_q <= 1'b0;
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
          end else begin
            if (idx_q == '0 && (ent_res_q.vld || ent_pre_q.vld)) begin
              // an empty table: nothing later to guard
              ent_res_q <= '0;
              ent_pre_q <= '0;
              grd_chg_q <= 1'b1;
            end
            if (cc_may_advance) begin
              state_q <= W_NEXT_CC;
            end
          end
        end
        W_DATA: begin
          off_d_q  <= off_rdata;
          info_d_q <= info_rdata;
          res_d_q  <= res_rdata;
          pre_d_q  <= pre_rdata;
          state_q  <= W_ADD;
        end
        W_ADD: begin
          ent_vld_q  <= 1'b1;
          ent_t_q    <= base_q + tcmp_t'(off_d_q);
          ent_vl_q   <= info_d_q[VL_W-1:0];
          ent_mode_q <= km_ttmode_e'(info_d_q[VL_W+:MODE_W]);
          ent_res_q  <= free_by(res_sel, res_d_q, base_q, base_next_q);
          ent_pre_q  <= free_by(pre_sel, pre_d_q, base_q, base_next_q);
          // an entry of the other bank may guard earlier than the one it replaces
          grd_chg_q  <= refetch_q;
          refetch_q  <= 1'b0;
          state_q    <= W_HOLD;
        end
        W_HOLD: begin
          if (take_i) begin
            ent_vld_q <= 1'b0;
            idx_q     <= idx_q + IDX_W'(1);
            state_q   <= W_FETCH;
          end else if (walk_bank != ent_bank_q) begin
            ent_vld_q <= 1'b0;
            refetch_q <= 1'b1;
            state_q   <= W_FETCH;
          end
        end
        W_NEXT_CC: begin
          // the last entry's times stay until the next cycle's first entry replaces them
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
  assign ent_res_o  = ent_res_q;
  assign ent_pre_o  = ent_pre_q;
  assign grd_chg_o  = grd_chg_q;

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
  ent_word_e                 tb_word_q;
  km_tbus_tag_t              tb_rd_tag_q;
  km_tbus_tag_t              tb_ack_q;  // the answered request's tag (its vld)
  logic         [      31:0] tb_rdata_q;
  logic         [RAM_AW-1:0] tb_addr;
  logic                      shadow;
  ent_word_e                 tb_word;

  assign shadow = !host_all_bank_i.active;
  assign tb_mine   = (host_all_tbus_i.vld != '0) && host_all_tbus_i.tbl == KM_TBL_DISP &&
                     host_all_tbus_i.ch == km_ch_t'(CH);
  assign tb_is_cnt = tb_q.addr == TBL_COUNT_ADDR;
  assign tb_is_ent = tb_q.addr < 16'(NUM_SCHED << ENT_WORDS_LOG2);
  assign tb_addr = {shadow, tb_q.addr[ENT_WORDS_LOG2+:SCHED_W]};
  assign tb_word = ent_word_e'(tb_q.addr[ENT_WORDS_LOG2-1:0]);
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

  // A count past the table is refused by the commit, which reads the word back; a bank set
  // active without a commit still walks no further than the table.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_q[0]      <= '0;
      cnt_q[1]      <= '0;
      cnt_word_q[0] <= '0;
      cnt_word_q[1] <= '0;
    end else if (tb_go && tb_is_cnt && tb_q.we) begin
      cnt_q[shadow] <= (tb_q.wdata > 32'(NUM_SCHED)) ? IDX_W'(NUM_SCHED) : tb_q.wdata[IDX_W-1:0];
      cnt_word_q[shadow] <= tb_q.wdata;
    end
  end

  // The table bus goes in cycles without a walk read, as on a single port.
  always_comb begin
    ent_ren = walk_rd || (tb_go && tb_is_ent && !tb_q.we);
    ent_raddr = walk_rd ? {walk_bank, idx_q[SCHED_W-1:0]} : tb_addr;
    ent_wen = tb_go && tb_is_ent && tb_q.we;
    ent_waddr = tb_addr;
    ent_wdata = '{
        off: tb_q.wdata,
        info: {tb_q.wdata[MODE_LSB+:MODE_W+2*SEL_W], tb_q.wdata[VL_W-1:0]},
        res: tb_q.wdata,
        pre: tb_q.wdata
    };
    ent_wmask = '{
        off: {OFF_W{tb_word == WORD_OFF}},
        info: {INFO_W{tb_word == WORD_INFO}},
        res: {OFF_W{tb_word == WORD_RES}},
        pre: {OFF_W{tb_word == WORD_PRE}}
    };
  end

  // Words outside the entries and the count read as zero and ignore writes.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_rd_q    <= 1'b0;
      tb_word_q  <= WORD_OFF;
      tb_rd_tag_q <= '0;
      tb_ack_q   <= '0;
      tb_rdata_q <= '0;
    end else begin
      tb_rd_q    <= tb_go && tb_is_ent && !tb_q.we;
      tb_word_q  <= tb_word;
      tb_rd_tag_q <= tb_q.vld;
      tb_ack_q   <= (tb_go && (tb_q.we || !tb_is_ent)) ? tb_q.vld : '0;
      tb_rdata_q <= '0;
      if (tb_go && tb_is_cnt && !tb_q.we) begin
        tb_rdata_q <= cnt_word_q[shadow];
      end
      if (tb_rd_q) begin
        tb_ack_q <= tb_rd_tag_q;
        unique case (tb_word_q)
          WORD_INFO: begin
            tb_rdata_q <= {
              10'd0, info_rdata[VL_W+:MODE_W+2*SEL_W], (MODE_LSB)'(info_rdata[VL_W-1:0])
            };
          end
          WORD_RES: tb_rdata_q <= res_rdata;
          WORD_PRE: tb_rdata_q <= pre_rdata;
          default:  tb_rdata_q <= off_rdata;
        endcase
      end
    end
  end

  assign sch_host_tbus_o = '{ack: tb_ack_q, rdata: tb_rdata_q};

endmodule
