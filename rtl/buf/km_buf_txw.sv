// Host TX frame writer for one class: sop reservation, admission checks, TT/RC pad and SN,
// binding at admission [T5], descriptor write, and hand-off or whole-frame drop.
module km_buf_txw
  import km_pkg::*;
  import km_buf_pkg::*;
#(
    parameter km_class_e CLS = KM_CLS_TT
) (
    input  logic                          clk,
    input  logic                          rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // marker, PCF VL and channel enables are used
    input  km_regs_t                      host_all_regs_i,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */  // active and armed are used
    input  km_bank_t                      host_all_bank_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          init_done_i,
    // host sink and the second source (diagnostic frame) taken between host frames
    input  logic                          host_vld_i,
    output logic                          host_rdy_o,
    input  km_avst_tx_t                   host_i,
    input  logic                          alt_en_i,
    input  logic                          alt_vld_i,
    output logic                          alt_rdy_o,
    input  km_avst_tx_t                   alt_i,
    // cells
    output logic                          rsv_req_o,
    input  logic                          rsv_gnt_i,
    output logic                          cell_req_o,
    input  logic                          cell_gnt_i,
    input  km_cell_t                      cell_i,
    output logic                          lw_req_o,
    output km_cell_t                      lw_addr_o,
    output km_cell_t                      lw_data_o,
    input  logic                          lw_gnt_i,
    output logic                          dw_req_o,
    output km_cell_t                      dw_addr_o,
    output km_buf_desc_t                  dw_data_o,
    input  logic                          dw_gnt_i,
    output logic                          free_vld_o,
    input  logic                          free_rdy_i,
    output km_rel_req_t                   free_o,
    // packet SRAM
    output logic                          sram_vld_o,
    output km_sram_req_t                  sram_o,
    input  logic                          sram_gnt_i,
    // VL lookup and sequence number (tt, rc)
    output logic                          lk_req_o,
    output km_vl_idx_t                    lk_vl_o,
    input  logic                          lk_gnt_i,
    input  logic                          lk_rvld_i,
    input  logic         [1:0][1:0][31:0] lk_rdata_i,
    output logic                          sn_req_o,
    output km_vl_idx_t                    sn_vl_o,
    input  logic                          sn_gnt_i,
    input  logic                          sn_rvld_i,
    input  logic         [7:0]            sn_i,
    // admitted frame
    output logic                          adm_vld_o,
    input  logic                          adm_rdy_i,
    output km_txdesc_t                    adm_o,
    // statistics
    output logic                          vlevt_vld_o,
    input  logic                          vlevt_rdy_i,
    output km_vl_evt_t                    vlevt_o,
    output km_chmask_t                    qdrop_o,
    output logic                          vl_range_drop_o   // tt/rc: VL field >= NUM_VL
);
  localparam bit IS_VL = (CLS != KM_CLS_BE);
  localparam int POS_W = LEN_W + 1;
  localparam logic [POS_W-1:0] FCS_SN_BYTES = POS_W'(5);

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_RSV,
    ST_DATA,
    ST_CHECK,
    ST_DECIDE,
    ST_SN,
    ST_CLOSE,
    ST_TAIL,
    ST_FLUSH,
    ST_DESC,
    ST_ENQ,
    ST_DROP
  } state_e;

  state_e      state_q;

  // ---------------------------------------------------------------- source select
  logic        sel_alt_q;
  logic        prefer_alt_q;
  logic        host_sop;
  logic        alt_sop;
  logic        start;
  logic        start_alt;
  logic        src_vld;
  /* verilator lint_off UNUSEDSIGNAL */  // the channel is sampled from the sources at sop
  km_avst_tx_t src;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        src_rdy;
  logic        src_acc;
  logic        idle_junk;  // a beat outside a frame: consumed, ignored

  assign host_sop = host_vld_i && host_i.beat.sop;
  assign alt_sop = alt_en_i && alt_vld_i && alt_i.beat.sop;
  assign start = (state_q == ST_IDLE) && init_done_i && (host_sop || alt_sop);
  assign start_alt = alt_sop && (!host_sop || prefer_alt_q);
  assign idle_junk = (state_q == ST_IDLE) && host_vld_i && !host_i.beat.sop;
  assign src_vld = sel_alt_q ? alt_vld_i : host_vld_i;
  assign src = sel_alt_q ? alt_i : host_i;
  assign src_acc = src_vld && src_rdy;
  assign host_rdy_o = (!sel_alt_q && src_rdy) || idle_junk;
  assign alt_rdy_o = sel_alt_q && src_rdy;

  // ---------------------------------------------------------------- engine
  logic                   eng_spare_vld;
  /* verilator lint_off UNUSEDSIGNAL */  // the engine opens in its own spare
  km_cell_t               eng_spare;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   eng_open;
  logic                   eng_vld;
  logic                   eng_rdy;
  logic      [BEAT_W-1:0] eng_data;
  logic                   eng_last;
  km_cell_t               eng_head;
  km_cell_t               eng_tail;
  km_ncell_t              eng_ncells;
  logic                   eng_done;

  km_buf_wreng u_eng (
      .clk(clk),
      .rst_n(rst_n),
      .init_done_i(init_done_i),
      .cell_req_o(cell_req_o),
      .cell_gnt_i(cell_gnt_i),
      .cell_i(cell_i),
      .spare_vld_o(eng_spare_vld),
      .spare_o(eng_spare),
      .open_i(eng_open),
      .beat_vld_i(eng_vld),
      .beat_rdy_o(eng_rdy),
      .beat_data_i(eng_data),
      .beat_last_i(eng_last),
      .head_o(eng_head),
      .tail_o(eng_tail),
      .ncells_o(eng_ncells),
      .closed_done_o(eng_done),
      .lw_req_o(lw_req_o),
      .lw_addr_o(lw_addr_o),
      .lw_data_o(lw_data_o),
      .lw_gnt_i(lw_gnt_i),
      .sram_vld_o(sram_vld_o),
      .sram_o(sram_o),
      .sram_gnt_i(sram_gnt_i)
  );

  // ---------------------------------------------------------------- frame capture
  logic    [      15:0] chan_q;
  logic    [      47:0] dest_q;
  logic    [      15:0] etype_q;
  km_len_t              len_q;
  logic                 len_ovf_q;
  logic    [       1:0] beat_cnt_q;  // saturates: only beats 0 and 1 are parsed
  logic    [BEAT_W-1:0] last_data_q;
  logic                 hold_last;
  km_len_t              beat_bytes;

  assign beat_bytes = src.beat.eop ? LEN_W'(4'd8 - {1'b0, src.beat.empty}) : LEN_W'(8);
  // TT/RC keep the eop beat back to merge pad and SN into it
  assign hold_last  = IS_VL && src.beat.eop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_alt_q <= 1'b0;
      prefer_alt_q <= 1'b0;
      chan_q <= '0;
      dest_q <= '0;
      etype_q <= '0;
      len_q <= '0;
      len_ovf_q <= 1'b0;
      beat_cnt_q <= '0;
      last_data_q <= '0;
    end else begin
      if (start) begin
        sel_alt_q <= start_alt;
        prefer_alt_q <= !start_alt;
        chan_q <= start_alt ? alt_i.channel : host_i.channel;
        len_q <= '0;
        len_ovf_q <= 1'b0;
        beat_cnt_q <= '0;
        dest_q <= '0;
        etype_q <= '0;
      end else if ((state_q == ST_DATA) && src_acc) begin
        if (beat_cnt_q != 2'd2) beat_cnt_q <= beat_cnt_q + 1'b1;
        if (beat_cnt_q == 2'd0) begin
          for (int i = 0; i < 6; i++) dest_q[47-8*i-:8] <= src.beat.data[8*i+:8];
        end
        if (beat_cnt_q == 2'd1) etype_q <= {src.beat.data[39:32], src.beat.data[47:40]};
        {len_ovf_q, len_q} <= {1'b0, len_q} + {1'b0, beat_bytes} | {len_ovf_q, {LEN_W{1'b0}}};
        if (src.beat.eop) last_data_q <= src.beat.data;
      end
    end
  end

  // ---------------------------------------------------------------- VL lookup and checks
  logic                           lk_pend_q;
  logic                           lk_done_q;
  logic         [ 1:0][1:0][31:0] lk_q;
  logic                           pass_q;
  km_chmask_t                     mask_q;
  logic         [ 1:0]            prio_q;
  km_vl_idx_t                     vl;
  km_len_t                        len_pad;  // max(len, 59)
  km_len_t                        len_store;  // bytes kept: destination through SN
  logic         [ 1:0]            vl_ok;
  km_vl_entry_t [ 1:0]            ent;
  logic                           common_ok;
  logic                           pass;
  logic                           vl_range_bad;  // no VL to count the drop on
  logic                           bind_bank;
  km_chmask_t                     be_mask;
  logic         [47:0]            pcf_dest;

  assign vl = km_vl_idx_t'(chan_q);
  assign vl_range_bad = IS_VL && ((chan_q >> VL_W) != '0);
  assign lk_req_o = IS_VL && lk_pend_q;
  assign lk_vl_o = vl;
  assign len_pad = (len_q < LEN_W'(VL_PAD_BYTES)) ? LEN_W'(VL_PAD_BYTES) : len_q;
  assign len_store = IS_VL ? (len_pad + 1'b1) : len_q;
  assign pcf_dest = {host_all_regs_i.ct_marker, host_all_regs_i.pcf_vl_id};
  assign be_mask = chan_q[NUM_CH-1:0] & host_all_regs_i.ch_en;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      logic [VL_WORDS-1:0][31:0] words;
      words = '0;
      words[KM_VLW_FLAGS] = lk_q[b][0];
      words[KM_VLW_SIZE] = lk_q[b][1];
      ent[b] = km_vl_decode(words);
      vl_ok[b] = ent[b].valid && ent[b].tx_en && (ent[b].cls == CLS) &&
          (({1'b0, len_pad} + FCS_SN_BYTES) <= {1'b0, ent[b].mfs}) &&
          (dest_q == {host_all_regs_i.ct_marker, ent[b].vl_id}) &&
          ((ent[b].mask & host_all_regs_i.ch_en) != '0);
    end
    common_ok = (etype_q != ETH_PCF) && (dest_q != pcf_dest) && !len_ovf_q &&
        (len_store <= LEN_W'(MAX_STORED));
    bind_bank = vl_ok[host_all_bank_i.active] ? host_all_bank_i.active : !host_all_bank_i.active;
    if (IS_VL) begin
      pass = common_ok && !vl_range_bad &&
          (vl_ok[host_all_bank_i.active] ||
           (host_all_bank_i.armed && vl_ok[!host_all_bank_i.active]));
    end else begin
      pass = common_ok && (be_mask != '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_pend_q <= 1'b0;
      lk_done_q <= 1'b0;
      lk_q <= '0;
      pass_q <= 1'b0;
      mask_q <= '0;
      prio_q <= '0;
    end else begin
      // looked up at eop, so a frame stalled across a table write or a swap is judged on the
      // tables of its decision
      if (start) begin
        lk_pend_q <= 1'b0;
        lk_done_q <= !IS_VL;
      end else if ((state_q == ST_DATA) && src_acc && src.beat.eop) begin
        lk_pend_q <= IS_VL;
      end else if (lk_gnt_i) begin
        lk_pend_q <= 1'b0;
      end
      if (IS_VL && lk_rvld_i) begin
        lk_q <= lk_rdata_i;
        lk_done_q <= 1'b1;
      end
      if (state_q == ST_CHECK) begin
        pass_q <= pass;
        mask_q <= IS_VL ? (ent[bind_bank].mask & host_all_regs_i.ch_en) : be_mask;
        prio_q <= IS_VL ? ent[bind_bank].prio : 2'd0;
      end
    end
  end

  // ---------------------------------------------------------------- sequence number and tail beats
  logic              sn_pend_q;
  logic [       7:0] sn_q;
  logic [ POS_W-1:0] tail_off_q;
  logic [ POS_W-1:0] last_off;
  logic [BEAT_W-1:0] tail_data;
  logic              tail_last;

  assign sn_req_o  = IS_VL && sn_pend_q;
  assign sn_vl_o   = vl;
  assign last_off  = {1'b0, (len_q - 1'b1) & ~LEN_W'(7)};
  assign tail_last = ((tail_off_q + POS_W'(BEAT_BYTES)) >= {1'b0, len_store});

  always_comb begin
    for (int j = 0; j < BEAT_BYTES; j++) begin
      logic [POS_W-1:0] pos;
      pos = tail_off_q + POS_W'(j);
      if ((tail_off_q == last_off) && (pos < {1'b0, len_q}))
        tail_data[8*j+:8] = last_data_q[8*j+:8];
      else if (pos == {1'b0, len_pad}) tail_data[8*j+:8] = sn_q;
      else tail_data[8*j+:8] = 8'h00;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sn_pend_q <= 1'b0;
      sn_q <= '0;
      tail_off_q <= '0;
    end else begin
      if ((state_q == ST_DECIDE) && pass_q && IS_VL) sn_pend_q <= 1'b1;
      else if (sn_gnt_i) sn_pend_q <= 1'b0;
      if (sn_rvld_i) sn_q <= sn_i;
      if (state_q == ST_DECIDE) tail_off_q <= last_off;
      else if ((state_q == ST_TAIL) && eng_rdy) tail_off_q <= tail_off_q + POS_W'(BEAT_BYTES);
    end
  end

  // ---------------------------------------------------------------- engine feed
  always_comb begin
    eng_vld  = 1'b0;
    eng_data = src.beat.data;
    eng_last = src.beat.eop;
    src_rdy  = 1'b0;
    unique case (state_q)
      ST_DATA: begin
        src_rdy = eng_rdy;
        eng_vld = src_vld && !hold_last;
      end
      ST_CLOSE: begin
        eng_vld  = 1'b1;
        eng_data = last_data_q;
        eng_last = 1'b1;
      end
      ST_TAIL: begin
        eng_vld  = 1'b1;
        eng_data = tail_data;
        eng_last = tail_last;
      end
      default: ;
    endcase
  end
  assign rsv_req_o = (state_q == ST_RSV) && eng_spare_vld;
  assign eng_open  = rsv_gnt_i;

  // ---------------------------------------------------------------- descriptor, hand-off, drop
  always_comb begin
    dw_data_o = '0;
    dw_data_o.tail = eng_tail;
    dw_data_o.ncells = eng_ncells;
    dw_data_o.pool = km_pool_t'(CLS);
    dw_data_o.len = pass_q ? len_store : len_q;
    dw_data_o.vl = IS_VL ? vl : '0;
    dw_data_o.refcnt = '0;
    for (int c = 0; c < NUM_CH; c++) dw_data_o.refcnt = dw_data_o.refcnt + REF_W'(mask_q[c]);
  end
  assign dw_req_o  = (state_q == ST_DESC);
  assign dw_addr_o = eng_head;

  always_comb begin
    adm_o = '0;
    adm_o.head = eng_head;
    adm_o.len = len_store;
    adm_o.cls = CLS;
    adm_o.vl = IS_VL ? vl : '0;
    adm_o.mask = mask_q;
    adm_o.prio = prio_q;
  end

  logic adm_done_q;
  logic evt_done_q;
  logic free_done_q;

  assign adm_vld_o = (state_q == ST_ENQ) && !adm_done_q;
  assign free_vld_o = (state_q == ST_DROP) && !free_done_q;
  assign free_o.free = 1'b1;
  assign free_o.head = eng_head;
  assign vlevt_vld_o = IS_VL && !vl_range_bad && ((state_q == ST_ENQ) || (state_q == ST_DROP)) &&
      !evt_done_q;
  always_comb begin
    vlevt_o.vld = vlevt_vld_o;
    vlevt_o.ctr = (state_q == ST_ENQ) ? KM_VC_TX : KM_VC_TX_DROP;
    vlevt_o.vl  = vl;
  end
  assign qdrop_o = (!IS_VL && free_vld_o && free_rdy_i) ? chan_q[NUM_CH-1:0] : '0;
  assign vl_range_drop_o = vl_range_bad && free_vld_o && free_rdy_i;

  logic adm_ok;
  logic evt_ok;
  logic free_ok;
  assign adm_ok  = adm_done_q || adm_rdy_i;
  assign evt_ok  = !IS_VL || vl_range_bad || evt_done_q || vlevt_rdy_i;
  assign free_ok = free_done_q || free_rdy_i;

  // ---------------------------------------------------------------- state machine
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      adm_done_q <= 1'b0;
      evt_done_q <= 1'b0;
      free_done_q <= 1'b0;
    end else begin
      unique case (state_q)
        ST_IDLE: if (start) state_q <= ST_RSV;
        ST_RSV: if (rsv_gnt_i) state_q <= ST_DATA;
        ST_DATA: if (src_acc && src.beat.eop) state_q <= ST_CHECK;
        ST_CHECK: if (lk_done_q) state_q <= ST_DECIDE;
        ST_DECIDE: begin
          if (!IS_VL) state_q <= ST_FLUSH;
          else if (pass_q) state_q <= ST_SN;
          else state_q <= ST_CLOSE;
        end
        ST_SN: if (sn_rvld_i) state_q <= ST_TAIL;
        ST_CLOSE: if (eng_rdy) state_q <= ST_FLUSH;
        ST_TAIL: if (eng_rdy && tail_last) state_q <= ST_FLUSH;
        ST_FLUSH: if (eng_done) state_q <= ST_DESC;
        ST_DESC: if (dw_gnt_i) state_q <= pass_q ? ST_ENQ : ST_DROP;
        ST_ENQ: begin
          adm_done_q <= adm_ok;
          evt_done_q <= evt_ok;
          if (adm_ok && evt_ok) begin
            adm_done_q <= 1'b0;
            evt_done_q <= 1'b0;
            state_q <= ST_IDLE;
          end
        end
        ST_DROP: begin
          free_done_q <= free_ok;
          evt_done_q  <= evt_ok;
          if (free_ok && evt_ok) begin
            free_done_q <= 1'b0;
            evt_done_q <= 1'b0;
            state_q <= ST_IDLE;
          end
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end
endmodule
