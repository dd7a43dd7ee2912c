// Cycle-targeted bank commit: locks the shadow bank, reads the commit image over the table bus
// (CRC and checks), then arms, swaps and holds TRANSITION through km_host_commit_seq.
module km_host_commit
  import km_pkg::*;
  import km_host_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // commit and cycle fields only
    input  km_regs_t                       regs_i,
    input  km_time_t                       time_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           bank_we_i,        // BANK write (disabled, unlocked)
    input  logic                           bank_wdata_i,
    input  km_rate_e          [NUM_CH-1:0] rate_shadow_i,
    // image reads through the host table-bus master
    output logic                           tb_vld_o,
    input  logic                           tb_rdy_i,
    output km_tb_rd_t                      tb_o,
    input  logic                           tb_done_i,        // answer of our request
    input  logic                           tb_timeout_i,
    input  logic              [      31:0] tb_rdata_i,
    // buffer settle pass: a new epoch (arm, target move) and the release wait for it
    input  logic                           settle_busy_i,
    // schedulers: a TT entry of the retired bank is still walked, staged or held
    input  logic                           old_busy_i,
    output km_bank_t                       bank_o,
    output logic                           shadow_locked_o,
    output km_commit_status_t              status_o,
    output km_irq_src_t                    irq_o
);

  localparam int IDX_W = (VL_W > IMG_ENT_W + 1) ? VL_W : IMG_ENT_W + 1;
  localparam int CNT_W = IMG_ENT_W + 1;  // 0..NUM_SCHED or 0..NUM_ACC
  localparam int WSEL_W = 3;
  localparam int DISP_LAST_WORD = 3;
  localparam int ACC_LAST_WORD = 3;  // no field: zero in the image, not read
  // wrap pass: words 0 and 1 read, then wait for the check's answer; it starts with the shift
  localparam int WRAP_WAIT = 2;
  localparam int WRAP_INIT = 3;
  localparam int VL_LAST_WORD = KM_VLW_SKEW;
  localparam int DISP_WORD_LOG2 = 2;
  localparam int ACC_WORD_LOG2 = 2;
  localparam int VL_WORD_LOG2 = $clog2(VL_WORDS);
  localparam logic [7:0] CRC_BE_WORD = 8'h0F;  // four bytes, least significant first
  localparam logic [31:0] CRC_INIT = 32'hFFFF_FFFF;
  typedef enum logic [3:0] {
    ST_IDLE     = 4'd0,
    ST_DISP_CNT = 4'd1,
    ST_DISP_ENT = 4'd2,
    ST_ACC_CNT  = 4'd3,
    ST_ACC_ENT  = 4'd4,
    ST_VL       = 4'd5,
    ST_RATE     = 4'd6,
    ST_DRAIN    = 4'd7,   // last answers and checks, then the CRC compare
    ST_ARM      = 4'd8,   // wait for the reach tracker, then arm or late
    ST_ARMED    = 4'd9,
    ST_TRANS    = 4'd10,  // TRANSITION, then until the retired bank is released
    ST_ACC_WRAP = 4'd11   // acceptance entries again, against the windows reaching the next cycle
  } state_e;

  state_e                          state_q;
  state_e                          state_nxt;
  logic                            reading;
  logic                            start;
  km_ch_t                          ch_q;
  km_ch_t                          ch_nxt;
  logic            [    IDX_W-1:0] idx_q;
  logic            [    IDX_W-1:0] idx_nxt;
  logic            [   WSEL_W-1:0] wsel_q;
  logic            [   WSEL_W-1:0] wsel_nxt;
  logic            [    CNT_W-1:0] cnt_q;
  logic            [    CNT_W-1:0] cnt_nxt;
  logic                            pos_en;
  logic                            idx_last;
  logic                            bus_word;
  logic                            insert_word;
  logic                            wrap_idle;
  logic                            wrap_start;
  logic                            wrap_vld;
  logic                            wrap_more;
  logic                            image_word_s0;
  logic                            last_ch;
  logic                            outstanding_q;
  logic                            req_wait_q;
  logic                            answer;
  logic                            word_done;
  logic            [         31:0] word_data;
  km_img_kind_e                    word_kind;
  // image word stage s0
  logic                            word_vld_s0;
  logic            [         31:0] word_s0;
  km_img_kind_e                    kind_s0;
  km_ch_t                          ch_s0;
  logic            [IMG_ENT_W-1:0] entry_s0;
  logic            [         31:0] crc_q;
  logic            [         31:0] crc_nxt;
  logic                            crc_en;
  logic            [ CC_LEN_W-1:0] cc_len_q;
  logic                            chk_err_vld;
  km_commit_code_e                 chk_err_code;
  km_ch_t                          chk_err_ch;
  logic            [IMG_ENT_W-1:0] chk_err_entry;
  logic                            chk_busy;
  // error latch
  logic                            fsm_err;
  km_commit_code_e                 fsm_err_code;
  logic                            err_q;
  km_commit_code_e                 err_code_q;
  km_ch_t                          err_ch_q;
  logic            [IMG_ENT_W-1:0] err_entry_q;
  logic                            err_set;
  km_commit_code_e                 err_code_set;
  km_ch_t                          err_ch_set;
  logic            [IMG_ENT_W-1:0] err_entry_set;
  logic                            fail_image;
  // cycle length and sync while locked
  logic            [         31:0] cmt_ic_dur_q;  // values at COMMIT
  logic            [          3:0] cmt_cc_log2_q;
  logic                            cc_len_diff_q;
  logic                            cc_len_err;  // found while the image is read or checked
  logic                            fail_cclen;  // found in the arm step or while armed
  km_commit_code_e                 late_code;
  logic                            crc_match;
  // sequencer
  logic                            target_en;
  logic                            fail_late;
  logic                            swap_hit;
  logic                            in_trans;  // TRANSITION ns; the release may come later
  logic                            trans_done;
  logic                            active;
  logic                            swap;
  logic            [         31:0] target;
  logic                            frozen;
  logic                            done_q;
  logic                            irq_done_q;
  logic                            irq_err_q;
  logic                            irq_late_q;

  assign reading = state_q inside {ST_DISP_CNT, ST_DISP_ENT, ST_ACC_CNT, ST_ACC_ENT, ST_ACC_WRAP,
                                   ST_VL, ST_RATE};
  assign start = state_q == ST_IDLE && regs_i.commit_we;

  // ---------------------------------------------------------------- image walk
  // One table-bus read at a time (the bus allows no more); word 3 of acceptance entries and the
  // port rates are inserted without a read.
  assign insert_word = (state_q == ST_ACC_ENT && wsel_q == WSEL_W'(ACC_LAST_WORD)) ||
      state_q == ST_RATE;
  assign wrap_idle = state_q == ST_ACC_WRAP && wsel_q >= WSEL_W'(WRAP_WAIT);
  assign bus_word = reading && !insert_word && !wrap_idle;
  assign last_ch = 32'(ch_q) == NUM_CH - 1;
  // the shift waits until the last window of the first pass is placed
  assign wrap_start = state_q == ST_ACC_WRAP && wsel_q == WSEL_W'(WRAP_INIT) && !chk_busy &&
      !word_vld_s0 && !err_q;
  // after an error no new read starts, but one already offered stays until it is taken
  assign tb_vld_o = bus_word && !outstanding_q && (!err_q || req_wait_q);
  assign answer = outstanding_q && tb_done_i;
  assign word_done = reading && ((answer && !tb_timeout_i) || (insert_word && !err_q));
  assign idx_last = (CNT_W + 1)'(idx_q) + (CNT_W + 1)'(1) == (CNT_W + 1)'(cnt_q);

  always_comb begin
    tb_o      = '0;
    tb_o.ch   = ch_q;
    tb_o.addr = TBL_COUNT_ADDR;
    unique case (state_q)
      ST_DISP_CNT: tb_o.tbl = KM_TBL_DISP;
      ST_DISP_ENT: begin
        tb_o.tbl  = KM_TBL_DISP;
        tb_o.addr = (16'(idx_q) << DISP_WORD_LOG2) | 16'(wsel_q);
      end
      ST_ACC_CNT:  tb_o.tbl = KM_TBL_ACC;
      ST_ACC_ENT, ST_ACC_WRAP: begin
        tb_o.tbl  = KM_TBL_ACC;
        tb_o.addr = (16'(idx_q) << ACC_WORD_LOG2) | 16'(wsel_q);
      end
      ST_VL: begin
        tb_o.tbl  = KM_TBL_VL;
        tb_o.ch   = '0;  // VL words have one owner each, whatever the channel
        tb_o.addr = (16'(idx_q) << VL_WORD_LOG2) | 16'(wsel_q);
      end
      default:     tb_o.tbl = KM_TBL_VL;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) req_wait_q <= 1'b0;
    else if (req_wait_q || tb_vld_o) req_wait_q <= tb_vld_o && !tb_rdy_i;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) outstanding_q <= 1'b0;
    else if (tb_vld_o && tb_rdy_i) outstanding_q <= 1'b1;
    else if (tb_done_i) outstanding_q <= 1'b0;
  end

  always_comb begin
    word_data = tb_rdata_i;
    word_kind = KM_IMG_PLAIN;
    unique case (state_q)
      ST_DISP_CNT: word_kind = KM_IMG_DISP_CNT;
      ST_DISP_ENT: if (wsel_q == '0) word_kind = KM_IMG_DISP_OFF;
      ST_ACC_CNT:  word_kind = KM_IMG_ACC_CNT;
      ST_ACC_ENT: begin
        if (wsel_q == '0) word_kind = KM_IMG_ACC_OPEN;
        if (wsel_q == WSEL_W'(1)) word_kind = KM_IMG_ACC_CLOSE;
        if (wsel_q == WSEL_W'(ACC_LAST_WORD)) word_data = '0;
      end
      ST_ACC_WRAP: word_kind = (wsel_q == '0) ? KM_IMG_WRAP_OPEN : KM_IMG_WRAP_CLOSE;
      ST_RATE:     word_data = 32'(rate_shadow_i[ch_q]);
      default:     ;
    endcase
  end

  // count words beyond the table size would walk past the RAM: stop there
  always_comb begin
    fsm_err      = 1'b0;
    fsm_err_code = KM_CMT_BUS;
    if (reading && answer && tb_timeout_i) begin
      fsm_err = 1'b1;
    end else if (word_done && state_q == ST_DISP_CNT && tb_rdata_i > 32'(NUM_SCHED)) begin
      fsm_err      = 1'b1;
      fsm_err_code = KM_CMT_DISP_COUNT;
    end else if (word_done && state_q == ST_ACC_CNT && tb_rdata_i > 32'(NUM_ACC)) begin
      fsm_err      = 1'b1;
      fsm_err_code = KM_CMT_ACC_COUNT;
    end
  end

  // position: state, channel, entry, word within the entry
  always_comb begin
    state_nxt = state_q;
    ch_nxt    = ch_q;
    idx_nxt   = idx_q;
    wsel_nxt  = wsel_q;
    cnt_nxt   = cnt_q;
    if (reading && err_q && !tb_vld_o) begin
      state_nxt = ST_DRAIN;
    end else if (word_done && !fsm_err) begin
      unique case (state_q)
        ST_DISP_CNT: begin
          cnt_nxt   = CNT_W'(tb_rdata_i);
          idx_nxt   = '0;
          wsel_nxt  = '0;
          state_nxt = (tb_rdata_i == '0) ? ST_ACC_CNT : ST_DISP_ENT;
        end
        ST_DISP_ENT: begin
          wsel_nxt = wsel_q + WSEL_W'(1);
          if (wsel_q == WSEL_W'(DISP_LAST_WORD)) begin
            wsel_nxt = '0;
            idx_nxt  = idx_q + IDX_W'(1);
            if (idx_last) state_nxt = ST_ACC_CNT;
          end
        end
        ST_ACC_CNT: begin
          cnt_nxt  = CNT_W'(tb_rdata_i);
          idx_nxt  = '0;
          wsel_nxt = '0;
          if (tb_rdata_i != '0) begin
            state_nxt = ST_ACC_ENT;
          end else if (last_ch) begin
            state_nxt = ST_VL;
            ch_nxt    = '0;
          end else begin
            state_nxt = ST_DISP_CNT;
            ch_nxt    = ch_q + km_ch_t'(1);
          end
        end
        ST_ACC_ENT: begin
          wsel_nxt = wsel_q + WSEL_W'(1);
          if (wsel_q == WSEL_W'(ACC_LAST_WORD)) begin
            wsel_nxt = '0;
            idx_nxt  = idx_q + IDX_W'(1);
            if (idx_last) begin
              state_nxt = ST_ACC_WRAP;
              idx_nxt   = '0;
              wsel_nxt  = WSEL_W'(WRAP_INIT);
            end
          end
        end
        ST_ACC_WRAP: wsel_nxt = wsel_q + WSEL_W'(1);  // open, then close, then wait
        ST_VL: begin
          wsel_nxt = wsel_q + WSEL_W'(1);
          if (wsel_q == WSEL_W'(VL_LAST_WORD)) begin
            wsel_nxt = '0;
            idx_nxt  = idx_q + IDX_W'(1);
            if (32'(idx_q) == NUM_VL - 1) begin
              state_nxt = ST_RATE;
              ch_nxt    = '0;
              idx_nxt   = '0;
            end
          end
        end
        ST_RATE: begin
          ch_nxt = ch_q + km_ch_t'(1);
          if (last_ch) state_nxt = ST_DRAIN;
        end
        default: ;
      endcase
    end else if (word_done || fsm_err) begin
      state_nxt = ST_DRAIN;
    end else begin
      unique case (state_q)
        ST_IDLE: begin
          if (start) begin
            state_nxt = ST_DISP_CNT;
            ch_nxt    = '0;
            idx_nxt   = '0;
            wsel_nxt  = '0;
          end
        end
        ST_ACC_WRAP: begin
          if (wrap_start) begin
            wsel_nxt = '0;
          end else if (wrap_vld) begin
            wsel_nxt = '0;
            idx_nxt  = idx_q + IDX_W'(1);
            if (!wrap_more || idx_last) begin
              idx_nxt = '0;
              if (last_ch) begin
                state_nxt = ST_VL;
                ch_nxt    = '0;
              end else begin
                state_nxt = ST_DISP_CNT;
                ch_nxt    = ch_q + km_ch_t'(1);
              end
            end
          end
        end
        ST_DRAIN: begin
          if (!outstanding_q && !chk_busy && !word_vld_s0) begin
            state_nxt = (err_q || !crc_match) ? ST_IDLE : ST_ARM;
          end
        end
        ST_ARM: begin
          if (fail_cclen || fail_late) state_nxt = ST_IDLE;
          else if (target_en) state_nxt = ST_ARMED;
        end
        ST_ARMED: begin
          if (swap_hit) state_nxt = ST_TRANS;
          else if (fail_late || fail_cclen) state_nxt = ST_IDLE;
        end
        ST_TRANS: if (trans_done) state_nxt = ST_IDLE;
        default:  ;
      endcase
    end
  end

  assign pos_en = state_nxt != state_q || ch_nxt != ch_q || idx_nxt != idx_q ||
      wsel_nxt != wsel_q || cnt_nxt != cnt_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      ch_q    <= '0;
      idx_q   <= '0;
      wsel_q  <= '0;
      cnt_q   <= '0;
    end else if (pos_en) begin
      state_q <= state_nxt;
      ch_q    <= ch_nxt;
      idx_q   <= idx_nxt;
      wsel_q  <= wsel_nxt;
      cnt_q   <= cnt_nxt;
    end
  end

  // ---------------------------------------------------------------- CRC and checks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) word_vld_s0 <= 1'b0;
    else if (word_done || word_vld_s0) word_vld_s0 <= word_done;
  end

  always_ff @(posedge clk) begin
    if (word_done) begin
      word_s0  <= word_data;
      kind_s0  <= word_kind;
      ch_s0    <= ch_q;
      entry_s0 <= IMG_ENT_W'(idx_q);
    end
  end

  km_crc32_64 u_crc (
      .crc_i (crc_q),
      .data_i({32'd0, word_s0}),
      .be_i  (CRC_BE_WORD),
      .crc_o (crc_nxt)
  );

  assign image_word_s0 = word_vld_s0 && !(kind_s0 inside {KM_IMG_WRAP_OPEN, KM_IMG_WRAP_CLOSE});
  assign crc_en        = start || image_word_s0;
  assign crc_match     = ~crc_q == regs_i.commit_crc;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) crc_q <= CRC_INIT;
    else if (crc_en) crc_q <= start ? CRC_INIT : crc_nxt;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cc_len_q <= '0;
    else cc_len_q <= CC_LEN_W'(regs_i.ic_dur) << regs_i.cc_log2;
  end

  // The checks and the target used the cycle length at COMMIT: a change before the swap fails
  // the commit. Registered compare; a change in the swap cycle itself is too late to matter.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmt_ic_dur_q  <= '0;
      cmt_cc_log2_q <= '0;
      cc_len_diff_q <= 1'b0;
    end else begin
      if (start) begin
        cmt_ic_dur_q  <= regs_i.ic_dur;
        cmt_cc_log2_q <= regs_i.cc_log2;
      end
      cc_len_diff_q  <= !start && (state_q != ST_IDLE) && (state_q != ST_TRANS) &&
          ((regs_i.ic_dur != cmt_ic_dur_q) || (regs_i.cc_log2 != cmt_cc_log2_q));
    end
  end

  assign cc_len_err = cc_len_diff_q && (reading || state_q == ST_DRAIN);

  km_host_imgchk u_imgchk (
      .clk         (clk),
      .rst_n       (rst_n),
      .start_i     (start),
      .wrap_start_i(wrap_start),
      .word_vld_i  (word_vld_s0),
      .word_i      (word_s0),
      .kind_i      (kind_s0),
      .ch_i        (ch_s0),
      .entry_i     (entry_s0),
      .cc_len_i    (cc_len_q),
      .rate_i      (rate_shadow_i),
      .lead_i      (regs_i.lead),
      .arm_lead_i  (regs_i.commit_lead),
      .err_vld_o   (chk_err_vld),
      .err_code_o  (chk_err_code),
      .err_ch_o    (chk_err_ch),
      .err_entry_o (chk_err_entry),
      .busy_o      (chk_busy),
      .wrap_vld_o  (wrap_vld),
      .wrap_more_o (wrap_more)
  );

  // ---------------------------------------------------------------- arm, swap, transition
  km_host_commit_seq u_seq (
      .clk          (clk),
      .rst_n        (rst_n),
      .regs_i       (regs_i),
      .time_i       (time_i),
      .bank_we_i    (bank_we_i),
      .bank_wdata_i (bank_wdata_i),
      .settle_busy_i(settle_busy_i),
      .old_busy_i   (old_busy_i),
      .cc_len_i     (cc_len_q[TCMP_W-1:0]),
      .cc_len_diff_i(cc_len_diff_q),
      .arm_i        (state_q == ST_ARM),
      .armed_i      (state_q == ST_ARMED),
      .trans_i      (state_q == ST_TRANS),
      .target_en_o  (target_en),
      .fail_late_o  (fail_late),
      .late_code_o  (late_code),
      .fail_cclen_o (fail_cclen),
      .swap_hit_o   (swap_hit),
      .transition_o (in_trans),
      .trans_done_o (trans_done),
      .active_o     (active),
      .swap_o       (swap),
      .target_o     (target),
      .frozen_o     (frozen)
  );

  // ---------------------------------------------------------------- status and interrupts
  assign fail_image = state_q == ST_DRAIN && state_nxt == ST_IDLE;

  always_comb begin
    err_set       = 1'b0;
    err_code_set  = chk_err_code;
    err_ch_set    = chk_err_ch;
    err_entry_set = chk_err_entry;
    if (chk_err_vld) begin
      err_set = 1'b1;
    end else if (fsm_err) begin
      err_set       = 1'b1;
      err_code_set  = fsm_err_code;
      err_ch_set    = ch_q;
      err_entry_set = IMG_ENT_W'(idx_q);
    end else if (cc_len_err || fail_cclen) begin
      err_set       = 1'b1;
      err_code_set  = KM_CMT_CC_LEN;
      err_ch_set    = '0;
      err_entry_set = '0;
    end else if (fail_image && !err_q) begin
      err_set       = 1'b1;
      err_code_set  = KM_CMT_CRC;
      err_ch_set    = '0;
      err_entry_set = '0;
    end else if (fail_late) begin
      err_set       = 1'b1;
      err_code_set  = late_code;
      err_ch_set    = '0;
      err_entry_set = '0;
    end
  end

  // the first failure of a commit is kept until the next COMMIT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q       <= 1'b0;
      err_code_q  <= KM_CMT_OK;
      err_ch_q    <= '0;
      err_entry_q <= '0;
    end else if (start) begin
      err_q       <= 1'b0;
      err_code_q  <= KM_CMT_OK;
      err_ch_q    <= '0;
      err_entry_q <= '0;
    end else if (err_set && !err_q) begin
      err_q       <= 1'b1;
      err_code_q  <= err_code_set;
      err_ch_q    <= err_ch_set;
      err_entry_q <= err_entry_set;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) done_q <= 1'b0;
    else if (start || trans_done) done_q <= trans_done;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_done_q <= 1'b0;
      irq_err_q  <= 1'b0;
      irq_late_q <= 1'b0;
    end else begin
      irq_done_q <= trans_done;
      irq_err_q  <= fail_image || fail_cclen;
      irq_late_q <= fail_late;
    end
  end

  always_comb begin
    irq_o             = '0;
    irq_o.commit_done = irq_done_q;
    irq_o.commit_err  = irq_err_q;
    irq_o.commit_late = irq_late_q;
  end

  assign shadow_locked_o = state_q != ST_IDLE;

  always_comb begin
    bank_o            = '0;
    bank_o.active     = active;
    bank_o.armed      = state_q == ST_ARMED;
    bank_o.target_cc  = target;
    bank_o.swap       = swap;
    bank_o.transition = in_trans;
  end

  always_comb begin
    status_o               = '0;
    status_o.armed         = state_q == ST_ARMED;
    status_o.locked        = shadow_locked_o;
    status_o.in_transition = in_trans;
    status_o.checking      = reading || state_q == ST_DRAIN || state_q == ST_ARM;
    status_o.frozen        = frozen;
    status_o.done          = done_q;
    status_o.failed        = err_q;
    status_o.code          = err_code_q;
    status_o.err_ch        = err_ch_q;
    status_o.err_entry     = 8'(err_entry_q);
  end

endmodule
