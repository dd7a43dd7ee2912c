// Unit bench of km_buf_mgr: behavioural host, shaper, schedulers, MACs, ingress, redundancy and
// table bus around the buffer alone, checked against tb_buf_mgr_model_pkg; directed and random.
`timescale 1ps / 1ps
module tb_buf_mgr;
  import km_pkg::*;
  import tb_buf_mgr_model_pkg::*;

  localparam int CLK_HALF = 1000;  // 500 MHz core clock
  localparam int NUM_SRC = 4;  // host tt, rc, be, diagnostic frame
  localparam int SRC_DIAG = 3;
  localparam int ROOM_WAIT = 300;  // cycles a TX sink may hold ready low while its pool has room
  localparam int RSV_ACK_MAX = 8;
  localparam int INIT_CYCLES = NUM_CELLS + NUM_VL + 100;  // RAM clear after reset
  localparam int SWEEP_CYCLES = 8 * NUM_VL + 300;
  localparam int PASS_CYCLES = 128 + 16 * NUM_VL + 300;  // post-swap settle pass, with margin
  localparam int CFG_VLS = NUM_VL < 64 ? NUM_VL : 64;  // VLs the bench configures
  localparam int NUM_MASKS = (1 << NUM_CH) - 1;
  localparam km_chmask_t ALL_CH = '1;
  localparam logic [31:0] CT_MARKER = 32'hAB01_CDE5;
  localparam int VL_SN_TT = 2;  // fresh VLs for the SN sequence check
  localparam int VL_SN_RC = 22;
  localparam int VL_RC_ALL = 18;  // an RC VL on every channel
  localparam int VL_DIAG = 40;
  localparam int SN_FRAMES = 300;
  localparam int VL_CM_FIRST = 48;  // VLs of the commit phase (variant 3 is the new bank)
  localparam int VL_CM_LAST = 56;

  typedef struct {
    int vl;
    bit nb;  // staged for the armed bank
  } pop_req_t;

  // ---------------------------------------------------------------- DUT ports
  logic                              clk = 1'b0;
  logic                              rst_n;
  km_regs_t                          regs;
  km_bank_t                          bank;
  km_time_t                          tm;
  km_tbus_req_t                      tbus_req;
  km_tbus_rsp_t                      tbus_rsp;
  logic            [       2:0]      htx_vld;
  logic            [       2:0]      htx_rdy;
  km_avst_tx_t     [       2:0]      htx;
  logic                              diag_vld;
  logic                              diag_rdy;
  km_avst_tx_t                       diag;
  logic                              shp_desc_vld;
  logic                              shp_desc_rdy;
  km_txdesc_t                        shp_desc;
  logic                              shp_rel_vld;
  logic                              shp_rel_rdy;
  km_txdesc_t                        shp_rel;
  logic                              shp_rel_drop;
  km_qhead_t       [NUM_CH-1:0][4:0] qhead;
  logic            [NUM_CH-1:0]      ttpop_vld;
  logic            [NUM_CH-1:0]      ttpop_rdy;
  km_tt_pop_t      [NUM_CH-1:0]      ttpop;
  logic            [NUM_CH-1:0]      ttpop_rsp_vld;
  km_tt_pop_rsp_t  [NUM_CH-1:0]      ttpop_rsp;
  logic            [NUM_CH-1:0]      cmd_vld;
  logic            [NUM_CH-1:0]      cmd_rdy;
  km_rd_cmd_t      [NUM_CH-1:0]      cmd;
  logic            [NUM_CH-1:0]      beat_vld;
  logic            [NUM_CH-1:0]      beat_rdy;
  km_beat_t        [NUM_CH-1:0]      beat;
  km_txmeta_t      [NUM_CH-1:0]      meta;
  logic            [NUM_CH-1:0]      done_vld;
  km_txdone_t      [NUM_CH-1:0]      done;
  logic            [NUM_CH-1:0]      rsv_vld;
  km_rxw_rsv_t     [NUM_CH-1:0]      rsv;
  logic            [NUM_CH-1:0]      rsv_ack;
  km_rxw_rsv_rsp_t [NUM_CH-1:0]      rsv_rsp;
  logic            [NUM_CH-1:0]      wr_vld;
  km_beat_t        [NUM_CH-1:0]      wr;
  logic            [NUM_CH-1:0]      fin_vld;
  km_rxw_fin_t     [NUM_CH-1:0]      fin;
  logic                              red_vld;
  logic                              red_rdy;
  km_rxdeliv_t                       red;
  logic            [       2:0]      hrx_vld;
  logic            [       2:0]      hrx_rdy;
  km_avst_rx_t     [       2:0]      hrx;
  km_port_evt_t    [NUM_CH-1:0]      evt;
  km_vl_evt_t                        vlevt;

  always #(CLK_HALF) clk = ~clk;

  km_buf_mgr u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .host_all_regs_i        (regs),
      .host_all_bank_i        (bank),
      .time_all_time_i        (tm),
      .host_all_tbus_i        (tbus_req),
      .buf_host_tbus_o        (tbus_rsp),
      .host_buf_tx_vld_i      (htx_vld),
      .buf_host_tx_rdy_o      (htx_rdy),
      .host_buf_tx_i          (htx),
      .sta_buf_diag_vld_i     (diag_vld),
      .buf_sta_diag_rdy_o     (diag_rdy),
      .sta_buf_diag_i         (diag),
      .buf_shp_desc_vld_o     (shp_desc_vld),
      .shp_buf_desc_rdy_i     (shp_desc_rdy),
      .buf_shp_desc_o         (shp_desc),
      .shp_buf_rel_vld_i      (shp_rel_vld),
      .buf_shp_rel_rdy_o      (shp_rel_rdy),
      .shp_buf_rel_i          (shp_rel),
      .shp_buf_rel_drop_i     (shp_rel_drop),
      .buf_sch_qhead_o        (qhead),
      .sch_buf_ttpop_vld_i    (ttpop_vld),
      .buf_sch_ttpop_rdy_o    (ttpop_rdy),
      .sch_buf_ttpop_i        (ttpop),
      .buf_sch_ttpop_rsp_vld_o(ttpop_rsp_vld),
      .buf_sch_ttpop_rsp_o    (ttpop_rsp),
      .sch_buf_cmd_vld_i      (cmd_vld),
      .buf_sch_cmd_rdy_o      (cmd_rdy),
      .sch_buf_cmd_i          (cmd),
      .buf_sch_beat_vld_o     (beat_vld),
      .sch_buf_beat_rdy_i     (beat_rdy),
      .buf_sch_beat_o         (beat),
      .buf_sch_meta_o         (meta),
      .txm_buf_done_vld_i     (done_vld),
      .txm_buf_done_i         (done),
      .ing_buf_rsv_vld_i      (rsv_vld),
      .ing_buf_rsv_i          (rsv),
      .buf_ing_rsv_ack_o      (rsv_ack),
      .buf_ing_rsv_rsp_o      (rsv_rsp),
      .ing_buf_wr_vld_i       (wr_vld),
      .ing_buf_wr_i           (wr),
      .ing_buf_fin_vld_i      (fin_vld),
      .ing_buf_fin_i          (fin),
      .red_buf_vld_i          (red_vld),
      .buf_red_rdy_o          (red_rdy),
      .red_buf_i              (red),
      .buf_host_rx_vld_o      (hrx_vld),
      .host_buf_rx_rdy_i      (hrx_rdy),
      .buf_host_rx_o          (hrx),
      .buf_sta_evt_o          (evt),
      .buf_sta_vlevt_o        (vlevt)
  );

  buf_model m = new();
  int unsigned cyc;
  // TT pop latency from the request: a pop held for settles waits at most NUM_CH + 1 of them,
  // each at most SETTLE_MAX = 17 + NUM_CH cycles (units/buf.rst), plus the answer; requests
  // that meet a swap or an epoch step (armed or target change) are not judged
  localparam int SPEC_SETTLE_MAX = 17 + NUM_CH;
  localparam int POP_LAT_MAX = 2 + (NUM_CH + 1) * SPEC_SETTLE_MAX + 4;
  // dmin, the 92-byte time at 10G / 1G / 100M (units/sched.rst), in core cycles rounded up:
  // the scheduler pops once per dispatch entry, entries of a channel at least dmin apart
  localparam int DMIN_CYC[3] = '{37, 368, 3680};
  int unsigned pop_at[NUM_CH][$];
  int unsigned pop_lat_max, pop_lat_n, last_swap;
  bit pop_req_open[NUM_CH];
  int unsigned init_until;  // the ring RAMs clear after reset: pops until then are not judged
  int unsigned pop_req_from[NUM_CH];
  // TT pop rate: legal by default (one pop in flight, requests dmin apart per channel at
  // pop_rate[ch]); +overrate pops at tt_pop_pct per cycle with two in flight
  bit pop_overrate;
  km_rate_e pop_rate[NUM_CH];
  int unsigned pop_last[NUM_CH];
  bit pop_any[NUM_CH];
  km_bank_t bank_prev;
  int unsigned budget;
  int unsigned job_id;

  // Held pops (settle round-robin phase): a pop staged for the armed bank waits for its own
  // settle; each other channel may be served at most once meanwhile (round robin), and it sees
  // at most NUM_CH + 1 settles, counted as ring probes on ch0 (one per settle)
  bit rr_on;
  bit rr_wait[NUM_CH];
  int unsigned rr_from[NUM_CH];
  int rr_passed[NUM_CH];
  int rr_settles[NUM_CH];
  int rr_served, rr_overlap, rr_settle_max;
  int unsigned rr_wait_max;
  int rr_order[$];

  // ---------------------------------------------------------------- knobs, set by the phases
  bit gen_on[NUM_SRC];
  int len_mode;  // 0 mixed, 1 minimum, 2 maximum
  int err_pct;  // refused frames among random host frames
  int gap_pct;  // host TX valid gaps
  int shp_rdy_pct, shp_rel_pct, shp_drop_pct;
  bit sch_run[NUM_CH];
  bit sch_pipe;  // commands back to back on queued BE frames (reader rate)
  int cmd_pct, beat_rdy_pct, abort_pct, hol_pct, pcf_done_pct, tt_pop_pct, miss_pct;
  bit abort_once[NUM_CH];
  bit rx_on[NUM_CH];
  int rx_len_mode, rx_gap_pct, rx_keep_pct;
  bit rx_cls_fixed;  // each channel receives one class: RX pools never collide
  int red_pct, red_keep_pct;
  int hrx_rdy_pct[3];
  bit tb_bg;

  // ---------------------------------------------------------------- agent state
  tx_job src_cur[NUM_SRC];
  int src_beat[NUM_SRC];
  bit src_mid[NUM_SRC];
  km_class_e src_cls[NUM_SRC];
  tx_job src_jobs[NUM_SRC][$];
  int src_wait[NUM_SRC];
  int src_eops[NUM_SRC];
  bit src_acc[NUM_SRC];
  int tt_inflight[NUM_VL];
  logic [NUM_SRC-1:0] src_vld_d;
  km_avst_tx_t src_d[NUM_SRC];

  buf_frame shp_hold[$];
  buf_frame shp_cur;
  logic shp_rdy_d, shp_rel_vld_d, shp_drop_d;
  km_txdesc_t shp_rel_d;
  bit shp_desc_stall;
  km_txdesc_t shp_desc_prev;

  buf_frame pop_exp[NUM_CH][$];
  buf_frame staged[NUM_CH][$];
  stream_item strm[NUM_CH][$];
  int strm_beat[NUM_CH];
  bit strm_bad[NUM_CH];
  int wait_sop[NUM_CH];
  int unsigned quiet_until[NUM_CH];
  done_item dones[NUM_CH][$];
  buf_frame cmd_f[NUM_CH];
  int audit[NUM_CH][$];
  pop_req_t pop_reqs[NUM_CH][$];  // directed TT pops, ahead of the audit
  buf_frame strays[NUM_CH][$];  // TT frames staged the model did not expect (id -1)
  bit beat_stall[NUM_CH];
  km_beat_t beat_prev[NUM_CH];
  km_txmeta_t meta_prev[NUM_CH];
  logic [NUM_CH-1:0] ttpop_vld_d, cmd_vld_d, beat_rdy_d, done_vld_d;
  km_tt_pop_t ttpop_d[NUM_CH];
  km_rd_cmd_t cmd_d[NUM_CH];
  km_txdone_t done_d[NUM_CH];
  int sn_log_tt[$];
  int sn_log_rc[$];
  bit meas_on;
  int unsigned meas_start[NUM_CH];
  int unsigned meas_end[NUM_CH];
  int meas_beats[NUM_CH];

  typedef enum int {
    RX_IDLE,
    RX_ACK,
    RX_BEATS,
    RX_GAP
  } rx_state_e;
  rx_state_e rx_st[NUM_CH];
  rx_job rx_jobs[NUM_CH][$];
  rx_job rx_cur[NUM_CH];
  buf_frame rx_f[NUM_CH];
  int rx_wait[NUM_CH];
  bit rx_full_seen[NUM_CH];
  int rx_beat[NUM_CH];
  int rx_gap[NUM_CH];
  int rx_ok[3];
  int rx_refused[3];
  logic [NUM_CH-1:0] rsv_vld_d, wr_vld_d, fin_vld_d;
  km_rxw_rsv_t rsv_d[NUM_CH];
  km_beat_t wr_d[NUM_CH];
  km_rxw_fin_t fin_d[NUM_CH];

  buf_frame red_pend[$];
  int unsigned red_due[$];
  buf_frame red_cur;
  logic red_vld_d;
  km_rxdeliv_t red_d;

  buf_frame hrx_exp[3][$];
  int hrx_beat[3];
  bit hrx_bad[3];
  bit hrx_stall[3];
  km_avst_rx_t hrx_prev[3];
  logic [2:0] hrx_rdy_d;

  tb_req tb_q[$];
  tb_req tb_cur;
  int tb_cyc;
  km_tbus_req_t tbus_d;

  int obs_vc[NUM_VL][NUM_VC];
  int obs_qdrop[NUM_CH];
  int obs_flush[NUM_CH];
  km_chmask_t prev_ch_en;

  // ---------------------------------------------------------------- helpers
  function automatic bit pct(int p);
    return $urandom_range(99, 0) < p;
  endfunction

  function automatic int rnd(int lo, int hi);
    return int'($urandom_range(hi, lo));
  endfunction

  function automatic logic [15:0] vl_id_of(int v);
    int hi = (v * 37 + 11) % ((1 << (16 - VL_W)) - 1) + 1;
    return 16'((hi << VL_W) | v);
  endfunction

  function automatic int qi_of(km_src_e s);
    return s == KM_SRC_BE ? QI_BE : int'(s) - int'(KM_SRC_RC0);
  endfunction

  function automatic km_src_e src_of_qi(int qi);
    return qi == QI_BE ? KM_SRC_BE : km_src_e'(int'(KM_SRC_RC0) + qi);
  endfunction

  function automatic bit beat_ok(km_beat_t b, byte_frame f, int i, string where);
    string diff = f.beat_diff(b, i);
    if (diff != "") m.err({where, ": ", diff});
    return diff == "";
  endfunction

  // ---------------------------------------------------------------- configuration
  function automatic km_regs_t base_regs();
    km_regs_t r = '0;
    r.en = 1'b1;
    r.ch_en = ALL_CH;
    r.ct_marker = CT_MARKER;
    r.pcf_vl_id = vl_id_of(34);
    r.station_mac = 48'h02_00_5E_00_00_01;
    // sum of limits stays below NUM_CELLS - 1 - 4 - writers, so only the per-pool limit binds
    r.pool_limit[0] = CELL_CNT_W'(48);
    r.pool_limit[1] = CELL_CNT_W'(48);
    r.pool_limit[2] = CELL_CNT_W'(48);
    r.pool_limit[3] = CELL_CNT_W'(24);
    r.pool_limit[4] = CELL_CNT_W'(24);
    r.pool_limit[5] = CELL_CNT_W'(48);
    for (int c = 0; c < NUM_CH; c++) for (int k = 0; k < 3; k++) r.ref_limit[c][k] = NUM_CELLS;
    r.diag_vl   = km_vl_idx_t'(VL_DIAG);
    r.diag_mask = ALL_CH;
    return r;
  endfunction

  function automatic logic [31:0] flags_word(int v, bit valid, bit tx_en, int cls, int prio,
                                             int mask);
    logic [15:0] f = '0;
    f[VLF_VALID] = valid;
    f[VLF_TX_EN] = tx_en;
    f[VLF_RX_EN] = 1'b1;
    f[VLF_CLS_LO+:2] = 2'(cls);
    f[VLF_PRIO_LO+:2] = 2'(prio);
    f[VLF_MASK_LO+:NUM_CH] = NUM_CH'(mask);
    return {vl_id_of(v), f};
  endfunction

  function automatic logic [31:0] size_word(int mfs);
    return {8'd3, 8'd16, 5'd0, 11'(mfs)};
  endfunction

  // VL table: variant 0 the base, 1 the armed-commit shadow, 2 the sweep change, 3 the commit
  // phase's new bank
  function automatic void vl_cfg(int v, int variant, output logic [31:0] flags,
                                 output logic [31:0] size);
    // v % 4: 1 on ch0 only, 3 on ch1 only, else every channel
    int mask = v % 4 == 1 ? 1 : v % 4 == 3 ? 2 : int'(ALL_CH);
    int mfs = 1518;
    flags = '0;
    if (v < 16) begin
      if (v == 5) mfs = 200;
      if (v == 6) mfs = 64;
      flags = flags_word(v, 1, 1, KM_CLS_TT, 0, mask);
    end else if (v < 32) begin
      if (v == 20) mfs = 100;
      flags = flags_word(v, 1, 1, KM_CLS_RC, v % 4, mask);
    end else begin
      case (v)
        32: flags = flags_word(v, 0, 1, KM_CLS_TT, 0, ALL_CH);
        33: flags = flags_word(v, 1, 0, KM_CLS_TT, 0, ALL_CH);
        34: flags = flags_word(v, 1, 1, KM_CLS_RC, 1, ALL_CH);
        35: flags = flags_word(v, 1, 1, KM_CLS_TT, 0, 0);
        36: flags = flags_word(v, variant == 1, 1, KM_CLS_TT, 0, 2);
        37: flags = flags_word(v, variant != 1, 1, KM_CLS_TT, 0, 1);
        38: flags = flags_word(v, 1, 1, KM_CLS_TT, 0, variant == 1 ? ALL_CH : 1);
        39:
        flags = variant == 1 ? flags_word(v, 1, 1, KM_CLS_TT, 0, 2) :
            flags_word(v, 1, 1, KM_CLS_RC, 3, ALL_CH);
        40: flags = flags_word(v, 1, 1, KM_CLS_RC, 2, ALL_CH);
        41: flags = flags_word(v, variant != 2, 1, KM_CLS_TT, 0, ALL_CH);
        42: flags = flags_word(v, 1, 1, variant == 2 ? KM_CLS_RC : KM_CLS_TT, 0, ALL_CH);
        43: flags = flags_word(v, 1, 1, KM_CLS_TT, 0, variant == 2 ? 1 : ALL_CH);
        44: flags = flags_word(v, 1, variant != 2, KM_CLS_TT, 0, ALL_CH);
        45, 46: flags = flags_word(v, 1, 1, KM_CLS_TT, 0, ALL_CH);
        47: flags = flags_word(v, 1, 1, 2, 0, ALL_CH);  // class code 2 is neither TT nor RC
        // commit phase, old -> new: {0}->{1}, {0}->{0,1} twice, {0,1}->{0}, {0}->RC2 {0,1},
        // {0,1}->invalid, ->BE, ->no channel, unchanged
        48: flags = flags_word(v, 1, 1, KM_CLS_TT, 0, variant == 3 ? 2 : 1);
        49, 50: flags = flags_word(v, 1, 1, KM_CLS_TT, 0, variant == 3 ? 3 : 1);
        51: flags = flags_word(v, 1, 1, KM_CLS_TT, 0, variant == 3 ? 1 : 3);
        52:
        flags = variant == 3 ? flags_word(v, 1, 1, KM_CLS_RC, 2, 3) :
            flags_word(v, 1, 1, KM_CLS_TT, 0, 1);
        53: flags = flags_word(v, variant != 3, 1, KM_CLS_TT, 0, 3);
        54: flags = flags_word(v, 1, 1, variant == 3 ? KM_CLS_BE : KM_CLS_TT, 0, 3);
        55: flags = flags_word(v, 1, 1, KM_CLS_TT, 0, variant == 3 ? 0 : 3);
        56: flags = flags_word(v, 1, 1, KM_CLS_TT, 0, 3);
        default: flags = '0;
      endcase
    end
    size = size_word(mfs);
  endfunction

  // ---------------------------------------------------------------- host frames
  function automatic tx_job mk_job(logic [47:0] da, int len, logic [15:0] eth, int channel, int vl);
    tx_job j = new();
    job_id++;
    j.channel = channel;
    j.vl = vl;
    for (int i = 0; i < 6; i++) j.data.push_back(da[47-8*i-:8]);
    for (int i = 0; i < 6; i++) j.data.push_back(i < 2 ? 8'h02 : 8'(job_id >> (8 * (5 - i))));
    j.data.push_back(eth[15:8]);
    j.data.push_back(eth[7:0]);
    for (int i = 14; i < len; i++)
    j.data.push_back(i < 18 ? 8'(job_id >> (8 * (17 - i))) : 8'($urandom));
    return j;
  endfunction

  // variant: 0 good, 1 wrong VL ID, 2 wrong marker, 3 Ethertype 0x891D
  function automatic tx_job vl_job(int v, int len, int variant = 0);
    logic [47:0] da = {CT_MARKER, vl_id_of(v)};
    if (variant == 1) da[15:0] = da[15:0] ^ 16'h8000;
    if (variant == 2) da[16] = ~da[16];
    return mk_job(da, len, variant == 3 ? ETH_PCF : 16'h88B5, v, variant == 0 ? v : -1);
  endfunction

  // variant: 0 good, 3 Ethertype 0x891D, 4 PCF destination
  function automatic tx_job be_job(int mask, int len, int variant = 0);
    logic [47:0] da = {16'h0200, 32'($urandom)};
    if (variant == 4) da = {CT_MARKER, vl_id_of(34)};
    return mk_job(da, len, variant == 3 ? ETH_PCF : 16'h0800, mask, -1);
  endfunction

  function automatic void queue_job(int s, tx_job j);
    if (s == 0 && j.vl >= 0) tt_inflight[j.vl]++;
    src_jobs[s].push_back(j);
  endfunction

  function automatic int rand_len(int lo, int hi);
    case (len_mode)
      1: return lo;
      2: return hi;
      default: return pct(70) ? rnd(lo, lo + 150) : rnd(lo, hi);
    endcase
  endfunction

  // Room for one more TT frame of VL v on every channel, and no pop of v on the bus: a frame
  // that completes while an empty-ring pop waits would race the pop.
  function automatic bit tt_room(int v);
    km_vl_entry_t e = m.entry(bank.active, v);
    for (int c = 0; c < NUM_CH; c++) begin
      if (e.mask[c] && regs.ch_en[c] && m.ring[c][v].size() + tt_inflight[v] >= TT_RING) return 0;
      if (ttpop_vld_d[c] && int'(ttpop_d[c].vl) == v) return 0;
    end
    return 1;
  endfunction

  function automatic void gen_job(int s);
    int v;
    case (s)
      0: begin
        if (pct(err_pct)) begin
          case (rnd(
              0, 4
          ))
            0: queue_job(s, vl_job(32, rand_len(14, 1513)));
            1: queue_job(s, vl_job(16 + rnd(0, 15), rand_len(14, 1513)));
            2: queue_job(s, vl_job(5, rnd(196, 400)));
            3: queue_job(s, vl_job(rnd(0, 15), rand_len(14, 1513), rnd(1, 3)));
            default: queue_job(s, vl_job(33, rand_len(14, 1513)));
          endcase
        end else begin
          for (int tries = 0; tries < 8; tries++) begin
            v = rnd(0, 15);
            if (v != 5 && v != 6 && tt_room(v)) begin
              queue_job(s, vl_job(v, rand_len(14, 1513)));
              break;
            end
          end
        end
      end
      1: begin
        if (pct(err_pct)) begin
          case (rnd(
              0, 2
          ))
            0: queue_job(s, vl_job(34, rand_len(14, 1513)));
            1: queue_job(s, vl_job(20, rnd(96, 300)));
            default: queue_job(s, vl_job(rnd(0, 15), rand_len(14, 1513)));
          endcase
        end else begin
          v = 16 + rnd(0, 15);
          if (v == 20 || v == VL_DIAG) v = 17;
          queue_job(s, vl_job(v, rand_len(14, 1513)));
        end
      end
      2: begin
        if (pct(err_pct)) queue_job(s, be_job(rnd(1, NUM_MASKS), rand_len(60, 1514), rnd(3, 4)));
        else if (len_mode == 0 && pct(10)) queue_job(s, be_job(rnd(1, NUM_MASKS), rnd(14, 59)));
        else queue_job(s, be_job(rnd(1, NUM_MASKS), rand_len(60, 1514)));  // MAC pads, not here
      end
      default: begin
        tx_job j;
        if (!pct(10)) return;  // the diagnostic frame is occasional
        if (regs.diag_rc) j = vl_job(VL_DIAG, rand_len(14, 1513));
        else j = be_job(int'(regs.diag_mask), rand_len(60, 1514));
        j.channel = regs.diag_rc ? int'(regs.diag_vl) : int'(regs.diag_mask);
        queue_job(s, j);
      end
    endcase
  endfunction

  // the other source of a shared writer: the diagnostic frame rides on the BE or the RC writer
  function automatic int partner_of(int s);
    if (s == SRC_DIAG) return regs.diag_rc ? 1 : 2;
    if (s == 1 && regs.diag_rc) return SRC_DIAG;
    if (s == 2 && !regs.diag_rc) return SRC_DIAG;
    return -1;
  endfunction

  function automatic km_class_e cls_of(int s);
    if (s == SRC_DIAG) return regs.diag_rc ? KM_CLS_RC : KM_CLS_BE;
    return km_class_e'(s);
  endfunction

  // ---------------------------------------------------------------- host TX sinks
  function automatic void observe_host_tx();
    for (int s = 0; s < NUM_SRC; s++)
    src_acc[s] = s < 3 ? htx_vld[s] && htx_rdy[s] : diag_vld && diag_rdy;
    for (int s = 0; s < NUM_SRC; s++) begin
      int partner = partner_of(s);
      if (src_acc[s]) begin
        src_wait[s] = 0;
        if (src_beat[s] == 0) begin
          if (partner >= 0 && src_mid[partner])
            m.err($sformatf("source %0d frame started inside a frame of source %0d", s, partner));
          src_cls[s] = cls_of(s);
          m.pool_add(int'(src_cls[s]), MAX_FRAME_CELLS);  // reserved before ready rose
          src_mid[s] = 1;
        end
        if (src_beat[s] == (src_cur[s].data.size() + 7) / 8 - 1) begin
          buf_frame f = m.host_frame(src_cls[s], src_cur[s].channel, src_cur[s].data);
          if (s == 0 && src_cur[s].vl >= 0) tt_inflight[src_cur[s].vl]--;
          if (s == SRC_DIAG && f != null) m.hit(src_cls[s] == KM_CLS_RC ? "diag RC" : "diag BE");
          src_mid[s] = 0;
          src_eops[s]++;
          src_cur[s]  = null;
          src_beat[s] = 0;
        end else begin
          src_beat[s]++;
        end
      end else if (src_vld_d[s] && src_beat[s] == 0) begin
        // a sop waiting for its reservation: it must get one once its pool has room
        int p = int'(cls_of(s));
        bit skip = partner >= 0 && (src_mid[partner] || src_vld_d[partner]);
        if (p == int'(KM_CLS_RC) && m.shp_expect.size() > 0) skip = 1;
        if (m.cnt_lo[p] + MAX_FRAME_CELLS > m.limit(p)) m.hit("host sop held on a full pool");
        if (!skip) begin
          if (m.cnt_hi(p) + MAX_FRAME_CELLS <= m.limit(p)) src_wait[s]++;
          else src_wait[s] = 0;
        end
        if (src_wait[s] > ROOM_WAIT) begin
          m.err($sformatf(
                "source %0d ready low for %0d cycles while pool %0d holds at most %0d of %0d",
                s,
                ROOM_WAIT,
                p,
                m.cnt_hi(
                    p
                ),
                m.limit(
                    p
                )
                ));
          src_wait[s] = 0;
        end
      end
    end
  endfunction

  function automatic void drive_host_tx();
    for (int s = 0; s < NUM_SRC; s++) begin
      if (src_vld_d[s] && !src_acc[s]) continue;  // hold until taken
      src_vld_d[s] = 1'b0;
      if (src_cur[s] == null) begin
        if (src_jobs[s].size() == 0 && gen_on[s]) gen_job(s);
        if (src_jobs[s].size() > 0 && !pct(gap_pct)) begin
          src_cur[s]  = src_jobs[s].pop_front();
          src_beat[s] = 0;
        end
      end
      if (src_cur[s] != null && !pct(gap_pct)) begin
        src_vld_d[s] = 1'b1;
        src_d[s].beat = src_cur[s].beat(src_beat[s]);
        src_d[s].channel = 16'(src_cur[s].channel);
      end
    end
  endfunction

  // ---------------------------------------------------------------- RC shaper
  function automatic void observe_shaper();
    if (shp_desc_stall && (!shp_desc_vld || shp_desc != shp_desc_prev))
      m.err("shaper descriptor changed while not taken");
    if (shp_desc_vld && shp_desc_rdy) begin
      buf_frame f = null;
      // a TT frame a commit made RC may come before or after RC host frames
      foreach (m.shp_moved[i])
      if (int'(shp_desc.vl) == m.shp_moved[i].vl) begin
        f = m.shp_moved[i];
        m.shp_moved.delete(i);
        break;
      end
      if (f == null && m.shp_expect.size() > 0) f = m.shp_expect.pop_front();
      if (f == null) begin
        m.err("descriptor to the shaper without an admitted RC frame");
      end else begin
        if (shp_desc.len != km_len_t'(f.len()) || shp_desc.cls != KM_CLS_RC ||
            shp_desc.vl != km_vl_idx_t'(f.vl) || shp_desc.mask != f.mask ||
            shp_desc.prio != 2'(f.prio))
          m.err($sformatf(
                "shaper descriptor len %0d cls %0d vl %0d mask %b prio %0d, not %0d %0d %0d %b %0d",
                shp_desc.len,
                shp_desc.cls,
                shp_desc.vl,
                shp_desc.mask,
                shp_desc.prio,
                f.len(),
                KM_CLS_RC,
                f.vl,
                f.mask,
                f.prio
                ));
        m.learn_head(f, int'(shp_desc.head), "shaper descriptor");
        shp_hold.push_back(f);
      end
    end
    shp_desc_stall = shp_desc_vld && !shp_desc_rdy;
    shp_desc_prev  = shp_desc;
    if (shp_rel_vld && shp_rel_rdy) begin
      m.shaper_release(shp_cur, shp_rel_drop);
      shp_cur = null;
    end
  endfunction

  function automatic void drive_shaper();
    shp_rdy_d = pct(shp_rdy_pct);
    if (shp_rel_vld && !shp_rel_rdy) return;
    shp_rel_vld_d = 1'b0;
    if (shp_hold.size() > 0 && pct(shp_rel_pct)) begin
      // any VL may go next, each VL in its own order
      int i = rnd(0, shp_hold.size() - 1);
      for (int j = 0; j < i; j++)
      if (shp_hold[j].vl == shp_hold[i].vl) begin
        i = j;
        break;
      end
      shp_cur = shp_hold[i];
      shp_hold.delete(i);
      shp_rel_vld_d = 1'b1;
      shp_rel_d.head = km_cell_t'(shp_cur.head);
      shp_rel_d.len = km_len_t'(shp_cur.len());
      shp_rel_d.cls = KM_CLS_RC;
      shp_rel_d.vl = km_vl_idx_t'(shp_cur.vl);
      shp_rel_d.mask = shp_cur.mask;
      shp_rel_d.prio = 2'(shp_cur.prio);
      shp_drop_d = pct(shp_drop_pct);
    end
  endfunction

  // ---------------------------------------------------------------- schedulers and MACs
  function automatic void observe_sched(int ch);
    // pop answers first: an answer in the cycle of its own request would be too early
    if (ttpop_rsp_vld[ch]) begin
      if (pop_exp[ch].size() == 0) begin
        m.err($sformatf("ch%0d ttpop answer without a request", ch));
      end else begin
        buf_frame f = pop_exp[ch].pop_front();
        int unsigned asked = pop_at[ch].pop_front();
        if (asked > last_swap + 4 && asked > init_until) begin
          int unsigned lat = cyc - asked;
          pop_lat_n++;
          if (lat > pop_lat_max) pop_lat_max = lat;
          if (lat > POP_LAT_MAX)
            m.err($sformatf("ch%0d ttpop answered %0d cycles after its request (bound %0d)", ch,
                            lat, POP_LAT_MAX));
        end
        if (f == null) begin
          if (ttpop_rsp[ch].hit) begin
            buf_frame stray = new();
            m.err($sformatf(
                  "ch%0d ttpop hit (head %0d len %0d) on a ring that should be empty",
                  ch,
                  ttpop_rsp[ch].head,
                  ttpop_rsp[ch].len
                  ));
            // dropped, so one wrong hit does not leak its cells into later phases
            stray.id   = -1;
            stray.head = int'(ttpop_rsp[ch].head);
            strays[ch].push_back(stray);
          end else begin
            m.hit("ttpop miss");
          end
        end else if (!ttpop_rsp[ch].hit) begin
          m.err($sformatf("ch%0d ttpop miss on VL %0d, expected frame %0d", ch, f.vl, f.id));
          m.put_replica(f, ch);
        end else begin
          if (ttpop_rsp[ch].len != km_len_t'(f.len()))
            m.err($sformatf("ch%0d ttpop len %0d, expected %0d", ch, ttpop_rsp[ch].len, f.len()));
          m.learn_head(f, int'(ttpop_rsp[ch].head), $sformatf("ch%0d ttpop", ch));
          staged[ch].push_back(f);
        end
      end
    end
    if (ttpop_vld[ch] && !pop_req_open[ch]) begin
      pop_req_open[ch] = 1;
      pop_req_from[ch] = cyc;
    end
    if (ttpop_vld[ch] && ttpop_rdy[ch]) begin
      pop_exp[ch].push_back(m.tt_pop(ch, int'(ttpop[ch].vl), ttpop[ch].nb));
      pop_at[ch].push_back(pop_req_from[ch]);
      pop_req_open[ch] = 0;
    end
    if (bank.swap || bank.armed != bank_prev.armed || bank.target_cc != bank_prev.target_cc)
      last_swap = cyc;

    if (cmd_vld[ch] && cmd_rdy[ch]) begin
      buf_frame f = null;
      if (cmd[ch].src == KM_SRC_TT) begin
        f = cmd_f[ch];
      end else begin
        int qi = qi_of(cmd[ch].src);
        f = m.txq_pop(ch, qi);
        if (f == null) m.err($sformatf("ch%0d command for an empty queue %0d", ch, qi));
        else if (!sch_pipe && (!qhead[ch][qi].vld || qhead[ch][qi].len != km_len_t'(f.len())))
          m.err($sformatf(
                "ch%0d queue %0d head shows vld %0d len %0d, expected frame of %0d",
                ch,
                qi,
                qhead[ch][qi].vld,
                qhead[ch][qi].len,
                f.len()
                ));
      end
      cmd_f[ch] = null;
      if (f != null && f.id < 0) begin
        f = null;  // a stray's drop: nothing in the model to release
      end else if (f != null) begin
        if (cmd[ch].drop) begin
          m.put_replica(f, ch);
          m.hit("drop command");
          quiet_until[ch] = cyc + 16;
        end else begin
          stream_item it = new();
          it.f = f;
          it.src = cmd[ch].src;
          it.hold = cmd[ch].hold;
          strm[ch].push_back(it);
          wait_sop[ch]++;
          if (meas_on && meas_start[ch] == 0) meas_start[ch] = cyc;
        end
      end
    end

    if (beat_stall[ch] &&
        (!beat_vld[ch] || beat[ch] != beat_prev[ch] || (beat[ch].sop && meta[ch] != meta_prev[ch])))
      m.err($sformatf("ch%0d reader beat changed while not taken", ch));
    beat_stall[ch] = beat_vld[ch] && !beat_rdy[ch];
    beat_prev[ch]  = beat[ch];
    meta_prev[ch]  = meta[ch];
    if (beat_vld[ch] && beat_rdy[ch]) begin
      if (strm[ch].size() == 0) begin
        m.err($sformatf("ch%0d reader beat without a command", ch));
      end else begin
        stream_item it = strm[ch][0];
        buf_frame f = it.f;
        int i = strm_beat[ch];
        int n = (f.len() + 7) / 8;
        string where = $sformatf("ch%0d frame %0d (src %0d)", ch, f.id, it.src);
        if (i == 0) begin
          wait_sop[ch]--;
          if (meta[ch].src != it.src || meta[ch].len != km_len_t'(f.len()) ||
              meta[ch].hold != it.hold || meta[ch].rate != KM_RATE_10G ||
              (f.vl >= 0 && meta[ch].vl != km_vl_idx_t'(f.vl)))
            m.err($sformatf(
                  "%s: meta src %0d len %0d vl %0d hold %0d rate %0d",
                  where,
                  meta[ch].src,
                  meta[ch].len,
                  meta[ch].vl,
                  meta[ch].hold,
                  meta[ch].rate
                  ));
          m.learn_head(f, int'(meta[ch].head), where);
          strm_bad[ch] = 0;
        end
        if (!strm_bad[ch] && !beat_ok(beat[ch], f, i, where)) strm_bad[ch] = 1;
        if (meas_on) meas_beats[ch]++;
        if (i == n - 1 || beat[ch].eop) begin
          done_item d = new();
          d.f = f;
          d.src = it.src;
          d.aborted = it.src != KM_SRC_TT && (abort_once[ch] || pct(abort_pct));
          abort_once[ch] = abort_once[ch] && !d.aborted;
          d.due = cyc + rnd(1, 20);
          dones[ch].push_back(d);
          void'(strm[ch].pop_front());
          strm_beat[ch] = 0;
          f.reads++;
          if (meas_on) meas_end[ch] = cyc;
        end else begin
          strm_beat[ch]++;
        end
      end
    end
  endfunction

  function automatic void observe_settle_rr();
    bit probe = u_dut.stl_vld[0] && u_dut.stl_rdy[0] && u_dut.stl_req[0].probe;
    if (!rr_on) return;
    for (int ch = 0; ch < NUM_CH; ch++) if (rr_wait[ch] && probe) rr_settles[ch]++;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (!ttpop_vld[ch] || !bank.armed || !ttpop[ch].nb) continue;
      if (!rr_wait[ch]) begin
        rr_wait[ch] = 1;
        rr_from[ch] = cyc;
        rr_settles[ch] = 0;
      end
      if (!ttpop_rdy[ch]) continue;
      // served: its settle is done
      rr_wait[ch] = 0;
      rr_served++;
      rr_order.push_back(ch);
      if (cyc - rr_from[ch] > rr_wait_max) rr_wait_max = cyc - rr_from[ch];
      if (rr_settles[ch] > rr_settle_max) rr_settle_max = rr_settles[ch];
      if (rr_settles[ch] > NUM_CH + 1)
        m.err($sformatf(
              "ch%0d pop held over %0d settles (bound %0d)", ch, rr_settles[ch], NUM_CH + 1));
      rr_passed[ch] = 0;
      for (int d = 0; d < NUM_CH; d++) begin
        if (d == ch || !rr_wait[d]) continue;
        rr_overlap++;
        if (++rr_passed[d] > NUM_CH - 1)
          m.err($sformatf("ch%0d pop held while ch%0d was served twice: not round robin", d, ch));
      end
    end
  endfunction

  function automatic int pick_ring(int ch);
    int n = m.ring_busy[ch].size();
    if (n > 0) begin
      int start = rnd(0, n - 1);
      for (int k = 0; k < n; k++) begin
        int v = m.ring_busy[ch][(start+k)%n];
        if (m.ring_settled(ch, v)) return v;
      end
    end
    if (pct(miss_pct)) begin
      int v = rnd(0, CFG_VLS - 1);
      if (m.ring[ch][v].size() == 0 && m.ring_settled(ch, v) && tt_inflight[v] == 0) return v;
    end
    return -1;
  endfunction

  function automatic void choose_cmd(int ch);
    int cand[$];
    if (sch_pipe) begin
      if (m.txq[ch][QI_BE].size() > 0) begin
        cmd_vld_d[ch] = 1'b1;
        cmd_d[ch] = '0;
        cmd_d[ch].src = KM_SRC_BE;
      end
      return;
    end
    for (int qi = 0; qi < NUM_TXQ; qi++) if (qhead[ch][qi].vld) cand.push_back(qi);
    if (strays[ch].size() > 0) begin
      cmd_f[ch]      = strays[ch].pop_front();
      cmd_vld_d[ch]  = 1'b1;
      cmd_d[ch]      = '0;
      cmd_d[ch].src  = KM_SRC_TT;
      cmd_d[ch].head = km_cell_t'(cmd_f[ch].head);
      cmd_d[ch].drop = 1'b1;
    end else if (staged[ch].size() > 0 && (cand.size() == 0 || pct(60))) begin
      int i = rnd(0, staged[ch].size() - 1);
      cmd_f[ch] = staged[ch][i];
      staged[ch].delete(i);
      cmd_vld_d[ch]  = 1'b1;
      cmd_d[ch].src  = KM_SRC_TT;
      cmd_d[ch].head = km_cell_t'(cmd_f[ch].head);
      cmd_d[ch].hold = pct(50);
      cmd_d[ch].drop = pct(hol_pct);
    end else if (cand.size() > 0) begin
      int qi = pct(80) ? cand[0] : cand[rnd(0, cand.size()-1)];  // mostly strict priority
      cmd_vld_d[ch] = 1'b1;
      cmd_d[ch] = '0;
      cmd_d[ch].src = src_of_qi(qi);
      cmd_d[ch].drop = pct(hol_pct);
    end
  endfunction

  function automatic void drive_sched(int ch);
    if (!(ttpop_vld[ch] && !ttpop_rdy[ch])) begin
      ttpop_vld_d[ch] = 1'b0;
      if (pop_overrate ? pop_exp[ch].size() < 2 :
          (pop_exp[ch].size() == 0 && !(ttpop_vld[ch] && ttpop_rdy[ch]) &&
           (!pop_any[ch] || cyc - pop_last[ch] >= DMIN_CYC[pop_rate[ch]]))) begin
        int v = -1;
        bit nb = 0;
        if (pop_reqs[ch].size() > 0) begin
          pop_req_t r = pop_reqs[ch].pop_front();
          v  = r.vl;
          nb = r.nb;
        end else if (audit[ch].size() > 0) begin
          v = audit[ch].pop_front();
        end else if (sch_run[ch] && pct(tt_pop_pct)) begin
          v = pick_ring(ch);
        end
        if (v >= 0) begin
          ttpop_vld_d[ch] = 1'b1;
          ttpop_d[ch].vl  = km_vl_idx_t'(v);
          ttpop_d[ch].nb  = nb;
          pop_last[ch]    = cyc;
          pop_any[ch]     = 1;
        end
      end
    end
    done_vld_d[ch] = 1'b0;
    // an abort waits while a command is on the bus: it could pop the queue before the requeue
    if (dones[ch].size() > 0 && dones[ch][0].due <= cyc &&
        !(dones[ch][0].aborted && cmd_vld[ch] && !cmd_rdy[ch])) begin
      done_item d = dones[ch].pop_front();
      done_vld_d[ch] = 1'b1;
      done_d[ch].aborted = d.aborted;
      done_d[ch].src = d.src;
      done_d[ch].head = km_cell_t'(d.f.head);
      done_d[ch].len = km_len_t'(d.f.len());
      done_d[ch].start_ns = km_ns_t'(cyc) * 2;
      if (d.aborted) begin
        m.requeue(d.f, ch, qi_of(d.src));
        quiet_until[ch] = cyc + 32;  // requeue reaches the queue head before the next pop
        m.hit("abort");
        if ($countones(d.f.mask) > 1) m.hit("abort on one channel of a replicated frame");
      end else begin
        if (d.f.aborted_on[ch]) m.hit("aborted frame sent again");
        d.f.sent_on[ch] = 1'b1;
        if (ch == 0 && d.f.vl == VL_SN_TT && d.f.cls == KM_CLS_TT) sn_log_tt.push_back(d.f.data[$]);
        if (d.f.vl == VL_SN_RC && d.f.cls == KM_CLS_RC && ch == 0) sn_log_rc.push_back(d.f.data[$]);
        m.put_replica(d.f, ch);
      end
    end else if (pct(pcf_done_pct)) begin
      // a PCF the scheduler built: the buffer must ignore its done, whatever the head says
      done_vld_d[ch] = 1'b1;
      done_d[ch] = '0;
      done_d[ch].aborted = pct(50);
      done_d[ch].src = KM_SRC_PCF;
      done_d[ch].head = km_cell_t'($urandom);
      done_d[ch].len = km_len_t'(PCF_BYTES);
      m.hit("PCF done");
    end
    if (!(cmd_vld[ch] && !cmd_rdy[ch])) begin
      cmd_vld_d[ch] = 1'b0;
      if (sch_run[ch] && cyc >= quiet_until[ch] && (sch_pipe || wait_sop[ch] == 0) && pct(cmd_pct))
        choose_cmd(ch);
    end
    beat_rdy_d[ch] = pct(beat_rdy_pct);

  endfunction

  // ---------------------------------------------------------------- RX writers
  function automatic void rx_frame_data(int ch, buf_frame f, int len);
    int v = rnd(0, CFG_VLS - 1);
    logic [47:0] da = f.cls == KM_CLS_BE ? {16'h0200, 32'($urandom)} : {CT_MARKER, vl_id_of(v)};
    job_id++;
    for (int i = 0; i < 6; i++) f.data.push_back(da[47-8*i-:8]);
    for (int i = 6; i < len; i++)
    f.data.push_back(i < 10 ? 8'(job_id >> (8 * (9 - i))) : 8'($urandom));
    f.desc = '0;
    f.desc.head = km_cell_t'(f.head);
    f.desc.len = km_len_t'(len);
    f.desc.cls = f.cls;
    f.desc.vl = km_vl_idx_t'(v);
    f.desc.vl_id = f.cls == KM_CLS_BE ? 16'h0 : vl_id_of(v);
    f.desc.ch = km_ch_t'(ch);
    f.desc.sn = f.data[len-1];
    f.desc.sfd_ns = {32'(cyc), 32'($urandom)};
    f.desc.fresh = pct(20);
  endfunction

  function automatic void observe_rx();
    bit ok_now[NUM_CH];
    bit no_now[NUM_CH];
    for (int ch = 0; ch < NUM_CH; ch++) begin
      ok_now[ch] = 0;
      no_now[ch] = 0;
      if (rsv_ack[ch]) begin
        if (rx_st[ch] != RX_ACK) m.err($sformatf("ch%0d reservation answer without request", ch));
        else if (rsv_rsp[ch].ok) ok_now[ch] = 1;
        else no_now[ch] = 1;
      end
    end
    // grants first, then judge refusals against what the grants took
    for (int ch = 0; ch < NUM_CH; ch++)
    if (ok_now[ch]) begin
      rx_f[ch] = m.rx_reserved(ch, rx_cur[ch].cls, int'(rsv_rsp[ch].head));
      rx_frame_data(ch, rx_f[ch], rx_cur[ch].len);
      rx_ok[int'(rx_cur[ch].cls)]++;
      rx_st[ch]   = RX_BEATS;
      rx_beat[ch] = 0;
    end
    for (int ch = 0; ch < NUM_CH; ch++)
    if (rx_st[ch] == RX_ACK) begin
      int p = 3 + int'(rx_cur[ch].cls);
      int others = 0;
      for (int c = 0; c < NUM_CH; c++)
      if (c != ch && rx_st[c] == RX_ACK && int'(rx_cur[c].cls) == int'(rx_cur[ch].cls)) others++;
      if (m.cnt_hi(p) + MAX_FRAME_CELLS * others + MAX_FRAME_CELLS > m.limit(p))
        rx_full_seen[ch] = 1;
      rx_wait[ch]++;
      if (no_now[ch]) begin
        if (!rx_full_seen[ch])
          m.err($sformatf(
                "ch%0d RX reservation refused while pool %0d holds at most %0d of %0d",
                ch,
                p,
                m.cnt_hi(
                    p
                ),
                m.limit(
                    p
                )
                ));
        m.hit("RX reservation refused");
        rx_refused[int'(rx_cur[ch].cls)]++;
        rx_st[ch]  = RX_GAP;
        rx_gap[ch] = rnd(1, 4);
      end else if (rx_wait[ch] > RSV_ACK_MAX + 1) begin
        m.err($sformatf("ch%0d no reservation answer within %0d cycles", ch, RSV_ACK_MAX));
        rx_st[ch]  = RX_GAP;
        rx_gap[ch] = 1;
      end
    end
  endfunction

  function automatic void drive_rx(int ch);
    rsv_vld_d[ch] = 1'b0;
    wr_vld_d[ch]  = 1'b0;
    fin_vld_d[ch] = 1'b0;
    case (rx_st[ch])
      RX_IDLE: begin
        if (rx_jobs[ch].size() == 0 && rx_on[ch] && pct(30)) begin
          rx_job j = new();
          j.cls = km_class_e'(rx_cls_fixed ? (ch + 1) % 3 : rnd(0, 2));
          j.len = rx_len_mode == 1 ? 60 :
              rx_len_mode == 2 ? 1514 : pct(70) ? rnd(60, 200) : rnd(60, 1514);
          j.keep = pct(rx_keep_pct);
          rx_jobs[ch].push_back(j);
        end
        if (rx_jobs[ch].size() > 0) begin
          rx_cur[ch] = rx_jobs[ch].pop_front();
          rsv_vld_d[ch] = 1'b1;
          rsv_d[ch].cls = rx_cur[ch].cls;
          rx_st[ch] = RX_ACK;
          rx_wait[ch] = 0;
          rx_full_seen[ch] = 0;
        end
      end
      RX_BEATS: begin
        int n = (rx_f[ch].len() + 7) / 8;
        if (rx_beat[ch] < n) begin
          if (rx_beat[ch] == 0 || !pct(rx_gap_pct)) begin  // line rate: at most one beat a cycle
            wr_vld_d[ch] = 1'b1;
            wr_d[ch] = rx_f[ch].beat(rx_beat[ch]);
            rx_beat[ch]++;
          end
        end else begin
          fin_vld_d[ch]  = 1'b1;
          fin_d[ch].keep = rx_cur[ch].keep;
          fin_d[ch].len  = km_len_t'(rx_f[ch].len());
          m.rx_fin(rx_f[ch], rx_cur[ch].keep);
          if (rx_cur[ch].keep) begin
            red_pend.push_back(rx_f[ch]);
            red_due.push_back(cyc + rnd(2, 40));
          end else begin
            m.hit("RX freed at fin");
          end
          rx_f[ch]   = null;
          rx_st[ch]  = RX_GAP;
          rx_gap[ch] = rnd(1, 3);
        end
      end
      RX_GAP: begin
        rx_gap[ch]--;
        if (rx_gap[ch] <= 0) rx_st[ch] = RX_IDLE;
      end
      default: ;
    endcase
  endfunction

  // ---------------------------------------------------------------- redundancy manager
  function automatic void observe_red();
    if (red_vld && red_rdy) begin
      if (red.keep) begin
        hrx_exp[int'(red_cur.cls)].push_back(red_cur);
        m.hit("RX delivered");
      end else begin
        m.free(red_cur);
        m.hit("RX freed at delivery");
      end
      red_cur = null;
    end
  endfunction

  function automatic void drive_red();
    if (red_vld && !red_rdy) return;
    red_vld_d = 1'b0;
    if (red_pend.size() > 0 && pct(red_pct)) begin
      int i = pct(80) ? 0 : rnd(0, red_pend.size() < 4 ? red_pend.size() - 1 : 3);
      if (red_due[i] > cyc) return;
      red_cur = red_pend[i];
      red_pend.delete(i);
      red_due.delete(i);
      red_vld_d  = 1'b1;
      red_d.keep = pct(red_keep_pct);
      red_d.desc = red_cur.desc;
    end
  endfunction

  // ---------------------------------------------------------------- host RX sources
  function automatic void observe_hrx();
    for (int k = 0; k < 3; k++) begin
      if (hrx_stall[k] && (!hrx_vld[k] || hrx[k] != hrx_prev[k]))
        m.err($sformatf("host RX %0d beat changed while not taken", k));
      hrx_stall[k] = hrx_vld[k] && !hrx_rdy[k];
      hrx_prev[k]  = hrx[k];
      if (hrx_vld[k] && hrx_rdy[k]) begin
        if (hrx_exp[k].size() == 0) begin
          m.err($sformatf("host RX %0d beat without a delivered frame", k));
        end else begin
          buf_frame f = hrx_exp[k][0];
          int i = hrx_beat[k];
          int n = (f.len() + 7) / 8;
          string where = $sformatf("host RX %0d frame %0d", k, f.id);
          if (i == 0) begin
            hrx_bad[k] = 0;
            if (hrx[k].channel != f.desc.ch || hrx[k].vl_id != f.desc.vl_id ||
                hrx[k].ts != f.desc.sfd_ns)
              m.err($sformatf(
                    "%s: sideband ch %0d vl_id %h ts %h, expected %0d %h %h",
                    where,
                    hrx[k].channel,
                    hrx[k].vl_id,
                    hrx[k].ts,
                    f.desc.ch,
                    f.desc.vl_id,
                    f.desc.sfd_ns
                    ));
          end
          if (!hrx_bad[k] && !beat_ok(hrx[k].beat, f, i, where)) hrx_bad[k] = 1;
          if (i == n - 1 || hrx[k].beat.eop) begin
            void'(hrx_exp[k].pop_front());
            hrx_beat[k] = 0;
            m.free(f);
            m.hit("host RX frame");
          end else begin
            hrx_beat[k]++;
          end
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------- table bus
  function automatic void observe_tbus();
    if (tbus_rsp.ack) begin
      if (tb_cur == null) begin
        m.err("table bus ack without a request");
      end else begin
        if (!tb_cur.expect_ack)
          m.err(
              $sformatf(
              "table bus ack for tbl %0d word %0h the buffer does not own", tb_cur.tbl, tb_cur.addr
              ));
        else if (!tb_cur.we && tbus_rsp.rdata != tb_cur.expect_rdata)
          m.err($sformatf(
                "table bus read of word %0h gave %h, expected %h",
                tb_cur.addr,
                tbus_rsp.rdata,
                tb_cur.expect_rdata
                ));
        tb_cur = null;
      end
    end else if (tbus_rsp.rdata != '0) begin
      m.err("table bus rdata not zero without ack");
    end
    if (tb_cur != null) begin
      tb_cyc++;
      if (tb_cyc > TBUS_TIMEOUT + 1) begin
        if (tb_cur.expect_ack)
          m.err(
              $sformatf(
              "table bus request for word %0h not answered in %0d cycles", tb_cur.addr, TBUS_TIMEOUT
              ));
        tb_cur = null;
      end
    end
  endfunction

  function automatic void drive_tbus();
    tbus_d.vld = 1'b0;
    if (tb_cur == null && tb_q.size() == 0 && tb_bg && pct(2)) begin
      // background: read back an owned shadow word, or rewrite it with its own value
      tb_req r = new();
      int v = rnd(0, CFG_VLS - 1);
      int w = rnd(0, 1);
      r.tbl = KM_TBL_VL;
      r.addr = 16'(v * VL_WORDS + w);
      r.we = pct(30);
      r.wdata = m.vlw[~bank.active][v][w];
      r.expect_ack = 1;
      tb_q.push_back(r);
    end
    if (tb_cur == null && tb_q.size() > 0) begin
      int v, w;
      tb_cur = tb_q.pop_front();
      v = int'(tb_cur.addr) / VL_WORDS;
      w = int'(tb_cur.addr) % VL_WORDS;
      if (tb_cur.tbl == KM_TBL_VL && v < NUM_VL && w <= KM_VLW_SIZE) begin
        if (tb_cur.we) m.tbus_write(tb_cur.addr, tb_cur.wdata);
        else tb_cur.expect_rdata = m.vlw[~bank.active][v][w];
      end
      tbus_d.vld = 1'b1;
      tbus_d.we = tb_cur.we;
      tbus_d.tbl = tb_cur.tbl;
      tbus_d.ch = '0;
      tbus_d.addr = tb_cur.addr;
      tbus_d.wdata = tb_cur.wdata;
      tb_cyc = 0;
    end
  endfunction

  // ---------------------------------------------------------------- statistics and invariants
  function automatic void observe_stats();
    if (vlevt.vld) begin
      if (vlevt.ctr == KM_VC_TX) obs_vc[vlevt.vl][KM_VC_TX]++;
      else if (vlevt.ctr == KM_VC_TX_DROP) obs_vc[vlevt.vl][KM_VC_TX_DROP]++;
      else m.err($sformatf("VL event %0d is not a buffer counter", vlevt.ctr));
    end
    for (int ch = 0; ch < NUM_CH; ch++) begin
      km_port_evt_t e = evt[ch];
      if (e.tt_flush) obs_flush[ch]++;
      if (e.q_drop) obs_qdrop[ch]++;
      e.tt_flush = 1'b0;
      e.q_drop   = 1'b0;
      if (e != '0) m.err($sformatf("ch%0d port event field the buffer does not own: %h", ch, e));
    end
  endfunction

  function automatic void check_invariants();
    for (int p = 0; p < NUM_POOL; p++)
    if (m.cnt_lo[p] > m.limit(p))
      m.err($sformatf(
            "pool %0d holds at least %0d cells, over its limit %0d", p, m.cnt_lo[p], m.limit(p)));
    // queue heads once the model has been quiet long enough for the buffer to catch up
    for (int ch = 0; ch < NUM_CH; ch++)
    for (int qi = 0; qi < NUM_TXQ; qi++)
    if (!sch_pipe && cyc - m.txq_change[ch][qi] >= SETTLE) begin
      bit exp_vld = m.txq[ch][qi].size() > 0;
      if (qhead[ch][qi].vld != exp_vld ||
          (exp_vld && qhead[ch][qi].len != km_len_t'(m.txq[ch][qi][0].len()))) begin
        m.err($sformatf(
              "ch%0d queue %0d head vld %0d len %0d, model has %0d frames (head len %0d)",
              ch,
              qi,
              qhead[ch][qi].vld,
              qhead[ch][qi].len,
              m.txq[ch][qi].size(),
              exp_vld ? m.txq[ch][qi][0].len() : 0
              ));
        m.txq_change[ch][qi] = cyc;  // report again only after another settle time
      end
    end
  endfunction

  // ---------------------------------------------------------------- reset of the bench side
  function automatic void tb_reset();
    m.reset();
    for (int s = 0; s < NUM_SRC; s++) begin
      src_cur[s]  = null;
      src_beat[s] = 0;
      src_mid[s]  = 0;
      src_jobs[s].delete();
      src_wait[s] = 0;
    end
    for (int v = 0; v < NUM_VL; v++) tt_inflight[v] = 0;
    src_vld_d = '0;
    shp_hold.delete();
    shp_cur = null;
    shp_rdy_d = 1'b0;
    shp_rel_vld_d = 1'b0;
    shp_drop_d = 1'b0;
    shp_desc_stall = 0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      pop_exp[ch].delete();
      pop_at[ch].delete();
      pop_req_open[ch] = 0;
      pop_any[ch] = 0;
      init_until = cyc + INIT_CYCLES;
      staged[ch].delete();
      strm[ch].delete();
      strm_beat[ch] = 0;
      wait_sop[ch] = 0;
      quiet_until[ch] = 0;
      dones[ch].delete();
      cmd_f[ch] = null;
      audit[ch].delete();
      pop_reqs[ch].delete();
      strays[ch].delete();
      beat_stall[ch] = 0;
      rx_st[ch] = RX_IDLE;
      rx_jobs[ch].delete();
      rx_f[ch] = null;
      obs_qdrop[ch] = 0;
      obs_flush[ch] = 0;
    end
    ttpop_vld_d = '0;
    for (int ch = 0; ch < NUM_CH; ch++) ttpop_d[ch] = '0;
    cmd_vld_d  = '0;
    beat_rdy_d = '0;
    done_vld_d = '0;
    rsv_vld_d  = '0;
    wr_vld_d   = '0;
    fin_vld_d  = '0;
    red_pend.delete();
    red_due.delete();
    red_cur   = null;
    red_vld_d = 1'b0;
    for (int k = 0; k < 3; k++) begin
      hrx_exp[k].delete();
      hrx_beat[k]  = 0;
      hrx_stall[k] = 0;
    end
    hrx_rdy_d = '0;
    tb_q.delete();
    tb_cur = null;
    tbus_d = '0;
    for (int v = 0; v < NUM_VL; v++) for (int k = 0; k < NUM_VC; k++) obs_vc[v][k] = 0;
    prev_ch_en = regs.ch_en;
  endfunction

  // ---------------------------------------------------------------- settle monitor
  // Settle length and each ring probe's wait, with the ring operations that went ahead of it
  int unsigned settle_len, settle_len_max, settle_n, probe_wait_max;
  int unsigned probe_wait[NUM_CH];
  int probe_ops[NUM_CH][4];  // pop, push, flush, release-buffer cycles while the probe waits
  bit probe_report;

  always @(posedge clk) begin
    if (!rst_n || !u_dut.u_settle.st_busy) begin
      if (settle_len > 0) settle_n++;
      settle_len = 0;
    end else begin
      settle_len++;
      if (settle_len > settle_len_max) settle_len_max = settle_len;
    end
  end

  for (genvar c = 0; c < NUM_CH; c++) begin : g_probe_mon
    always @(posedge clk) begin
      if (!rst_n) begin
        probe_wait[c] = 0;
      end else if (u_dut.stl_vld[c] && u_dut.stl_req[c].probe) begin
        if (probe_wait[c] == 0) for (int k = 0; k < 4; k++) probe_ops[c][k] = 0;
        probe_wait[c]++;
        if (u_dut.g_ch[c].u_txq.ttpop_rdy_o) probe_ops[c][0]++;
        if (u_dut.g_ch[c].u_txq.ring_issue && u_dut.g_ch[c].u_txq.ring_push_tt &&
            !u_dut.g_ch[c].u_txq.ring_pop_req)
          probe_ops[c][1]++;
        if (u_dut.g_ch[c].u_txq.flush_rdy_o) probe_ops[c][2]++;
        if (u_dut.g_ch[c].u_txq.rrel_cnt_q != '0) probe_ops[c][3]++;
        if (u_dut.stl_rdy[c]) begin
          if (probe_wait[c] > probe_wait_max) probe_wait_max = probe_wait[c];
          if (probe_wait[c] > 4 && probe_report)
            $display("  cycle %0d ch%0d settle probe waited %0d cycles: %0d pops, %0d pushes, %0d flushes issued ahead, release buffer busy %0d cycles",
                     cyc, c, probe_wait[c], probe_ops[c][0], probe_ops[c][1], probe_ops[c][2],
                     probe_ops[c][3]);
          probe_wait[c] = 0;
        end
      end
    end
  end

  // ---------------------------------------------------------------- the cycle
  always @(posedge clk) begin
    cyc++;
    if (cyc > budget) begin
      $display("TEST FAILED: watchdog at cycle %0d", cyc);
      $finish;
    end
    tm <= '0;
    tm.ns <= km_ns_t'(cyc) * 2;
    if (!rst_n) begin
      m.tick(cyc);
      tb_reset();
    end else begin
      m.regs = regs;
      m.tick(cyc);
      m.set_bank(bank);
      for (int ch = 0; ch < NUM_CH; ch++)
      if (prev_ch_en[ch] && !regs.ch_en[ch]) m.disable_channel(ch);
      prev_ch_en = regs.ch_en;
      observe_tbus();
      observe_stats();
      observe_settle_rr();
      for (int ch = 0; ch < NUM_CH; ch++) observe_sched(ch);
      bank_prev = bank;
      observe_shaper();
      observe_host_tx();
      observe_rx();
      observe_red();
      observe_hrx();
      check_invariants();
      drive_tbus();
      drive_host_tx();
      drive_shaper();
      for (int ch = 0; ch < NUM_CH; ch++) begin
        drive_sched(ch);
        drive_rx(ch);
      end
      drive_red();
      for (int k = 0; k < 3; k++) hrx_rdy_d[k] = pct(hrx_rdy_pct[k]);
    end
    tbus_req <= tbus_d;
    htx_vld  <= src_vld_d[2:0];
    diag_vld <= src_vld_d[SRC_DIAG];
    for (int k = 0; k < 3; k++) htx[k] <= src_d[k];
    diag <= src_d[SRC_DIAG];
    shp_desc_rdy <= shp_rdy_d;
    shp_rel_vld <= shp_rel_vld_d;
    shp_rel <= shp_rel_d;
    shp_rel_drop <= shp_drop_d;
    ttpop_vld <= ttpop_vld_d;
    cmd_vld <= cmd_vld_d;
    beat_rdy <= beat_rdy_d;
    done_vld <= done_vld_d;
    rsv_vld <= rsv_vld_d;
    wr_vld <= wr_vld_d;
    fin_vld <= fin_vld_d;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      ttpop[ch] <= ttpop_d[ch];
      cmd[ch] <= cmd_d[ch];
      done[ch] <= done_d[ch];
      rsv[ch] <= rsv_d[ch];
      wr[ch] <= wr_d[ch];
      fin[ch] <= fin_d[ch];
    end
    red_vld <= red_vld_d;
    red <= red_d;
    hrx_rdy <= hrx_rdy_d;
  end

  // ---------------------------------------------------------------- phase helpers
  task automatic cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  function automatic bit all_idle();
    for (int s = 0; s < NUM_SRC; s++) if (src_cur[s] != null || src_jobs[s].size() > 0) return 0;
    if (m.shp_expect.size() > 0 || m.shp_moved.size() > 0 || shp_hold.size() > 0 || shp_cur != null)
      return 0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (pop_exp[ch].size() > 0 || staged[ch].size() > 0 || strm[ch].size() > 0) return 0;
      if (dones[ch].size() > 0 || cmd_f[ch] != null || cmd_vld_d[ch] || ttpop_vld_d[ch]) return 0;
      if (strays[ch].size() > 0) return 0;
      if (m.ring_busy[ch].size() > 0 || audit[ch].size() > 0 || pop_reqs[ch].size() > 0) return 0;
      for (int qi = 0; qi < NUM_TXQ; qi++) if (m.txq[ch][qi].size() > 0) return 0;
      if (rx_st[ch] != RX_IDLE || rx_jobs[ch].size() > 0) return 0;
    end
    if (red_pend.size() > 0 || red_cur != null) return 0;
    for (int k = 0; k < 3; k++) if (hrx_exp[k].size() > 0) return 0;
    if (tb_q.size() > 0 || tb_cur != null) return 0;
    return m.live == 0;
  endfunction

  function automatic void dump_state();
    $display("  live frames %0d, pools lo %0d %0d %0d %0d %0d %0d", m.live, m.cnt_lo[0],
             m.cnt_lo[1], m.cnt_lo[2], m.cnt_lo[3], m.cnt_lo[4], m.cnt_lo[5]);
    for (int s = 0; s < NUM_SRC; s++)
    $display(
        "  source %0d: current %0d beat %0d, %0d queued",
        s,
        src_cur[s] != null,
        src_beat[s],
        src_jobs[s].size()
    );
    $display("  shaper: expected %0d moved from TT %0d held %0d", m.shp_expect.size(),
             m.shp_moved.size(), shp_hold.size());
    for (int ch = 0; ch < NUM_CH; ch++) begin
      $display("  ch%0d: busy rings %0d, pops %0d, staged %0d, reads %0d, dones %0d, rx state %0d",
               ch, m.ring_busy[ch].size(), pop_exp[ch].size(), staged[ch].size(), strm[ch].size(),
               dones[ch].size(), rx_st[ch]);
      for (int qi = 0; qi < NUM_TXQ; qi++)
      $display(
          "    queue %0d: model %0d, qhead vld %0d", qi, m.txq[ch][qi].size(), qhead[ch][qi].vld
      );
    end
    $display("  redundancy %0d, host RX %0d %0d %0d", red_pend.size(), hrx_exp[0].size(),
             hrx_exp[1].size(), hrx_exp[2].size());
  endfunction

  task automatic wait_idle(string phase, int max_cycles);
    int t = 0;
    while (!all_idle()) begin
      @(negedge clk);
      t++;
      if (t > max_cycles) begin
        $display("TEST FAILED: watchdog: %s did not drain in %0d cycles", phase, max_cycles);
        dump_state();
        $finish;
      end
    end
  endtask

  task automatic quiet_traffic();
    for (int s = 0; s < NUM_SRC; s++) gen_on[s] = 0;
    for (int ch = 0; ch < NUM_CH; ch++) rx_on[ch] = 0;
    tb_bg = 0;
  endtask

  task automatic default_knobs();
    quiet_traffic();
    len_mode = 0;
    err_pct = 0;
    gap_pct = 10;
    shp_rdy_pct = 80;
    shp_rel_pct = 40;
    shp_drop_pct = 0;
    sch_pipe = 0;
    cmd_pct = 80;
    beat_rdy_pct = 90;
    abort_pct = 0;
    hol_pct = 0;
    pcf_done_pct = 0;
    tt_pop_pct = 50;
    miss_pct = 0;
    rx_len_mode = 0;
    rx_gap_pct = 20;
    rx_keep_pct = 80;
    rx_cls_fixed = 0;
    red_pct = 60;
    red_keep_pct = 90;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      sch_run[ch] = 1;
      abort_once[ch] = 0;
    end
    for (int k = 0; k < 3; k++) hrx_rdy_pct[k] = 80;
  endtask

  task automatic random_knobs();
    len_mode = 0;
    err_pct = 5;
    gap_pct = 30;
    shp_rdy_pct = 60;
    shp_rel_pct = 30;
    shp_drop_pct = 5;
    beat_rdy_pct = 70;
    abort_pct = 5;
    hol_pct = 3;
    pcf_done_pct = 2;
    tt_pop_pct = 30;
    miss_pct = 5;
    rx_len_mode = 0;
    rx_gap_pct = 30;
    rx_keep_pct = 85;
    red_pct = 50;
    red_keep_pct = 85;
    for (int k = 0; k < 3; k++) hrx_rdy_pct[k] = 60;
    for (int s = 0; s < NUM_SRC; s++) gen_on[s] = 1;
    for (int ch = 0; ch < NUM_CH; ch++) rx_on[ch] = 1;
    tb_bg = 1;
  endtask

  function automatic void check_counters(string phase);
    int bad = 0;
    for (int v = 0; v < NUM_VL; v++)
    for (int k = 0; k < NUM_VC; k++)
    if (obs_vc[v][k] != m.exp_vc[v][k]) begin
      m.err($sformatf(
            "%s: VL %0d counter %0d: %0d events, expected %0d",
            phase,
            v,
            k,
            obs_vc[v][k],
            m.exp_vc[v][k]
            ));
      bad++;
    end
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (obs_qdrop[ch] != m.exp_qdrop[ch]) begin
        m.err($sformatf(
              "%s: ch%0d q_drop %0d, expected %0d", phase, ch, obs_qdrop[ch], m.exp_qdrop[ch]));
        bad++;
      end
      if (obs_flush[ch] != m.exp_flush[ch]) begin
        m.err($sformatf(
              "%s: ch%0d tt_flush %0d, expected %0d", phase, ch, obs_flush[ch], m.exp_flush[ch]));
        bad++;
      end
    end
    if (bad == 0) $display("  %s: counters match the model", phase);
  endfunction

  // Everything drained: rings audited empty, counters compared.
  task automatic drain(string phase);
    quiet_traffic();
    for (int ch = 0; ch < NUM_CH; ch++) sch_run[ch] = 1;
    if (shp_rel_pct == 0) shp_rel_pct = 40;
    if (shp_rdy_pct == 0) shp_rdy_pct = 80;
    if (red_pct == 0) red_pct = 60;
    if (beat_rdy_pct == 0) beat_rdy_pct = 80;
    for (int k = 0; k < 3; k++) if (hrx_rdy_pct[k] == 0) hrx_rdy_pct[k] = 80;
    wait_idle(phase, 200000);
    for (int ch = 0; ch < NUM_CH; ch++) for (int v = 0; v < CFG_VLS; v++) audit[ch].push_back(v);
    wait_idle({phase, " ring audit"}, 20000);
    cycles(FREE_LAG + SETTLE);
    check_counters(phase);
    $display("phase %s drained at cycle %0d, %0d errors so far", phase, cyc, m.errors);
  endtask

  task automatic tbus_write(int v, int w, logic [31:0] d, km_tbl_e tbl = KM_TBL_VL, bit owned = 1);
    tb_req r = new();
    r.we = 1;
    r.tbl = tbl;
    r.addr = 16'(v * VL_WORDS + w);
    r.wdata = d;
    r.expect_ack = owned;
    tb_q.push_back(r);
  endtask

  task automatic tbus_read(int v, int w, bit owned = 1);
    tb_req r = new();
    r.we = 0;
    r.tbl = KM_TBL_VL;
    r.addr = 16'(v * VL_WORDS + w);
    r.expect_ack = owned;
    tb_q.push_back(r);
  endtask

  task automatic tbus_wait();
    while (tb_q.size() > 0 || tb_cur != null) @(negedge clk);
  endtask

  task automatic load_shadow(int variant, int first = 0, int last = CFG_VLS - 1);
    logic [31:0] flags, size;
    for (int v = first; v <= last; v++) begin
      vl_cfg(v, variant, flags, size);
      tbus_write(v, KM_VLW_FLAGS, flags);
      tbus_write(v, KM_VLW_SIZE, size);
    end
    tbus_wait();
  endtask

  // The host's direct bank select: disable, flip, one swap pulse, enable
  task automatic swap_banks();
    @(negedge clk);
    regs.en = 1'b0;
    cycles(2);
    bank.active = ~bank.active;
    bank.swap   = 1'b1;
    @(negedge clk);
    bank.swap = 1'b0;
    cycles(2);
    regs.en = 1'b1;
  endtask

  // Base tables in the active bank, the armed-commit variant in the shadow
  task automatic program_tables();
    load_shadow(0);
    for (int v = 0; v < CFG_VLS; v++) begin
      tbus_read(v, KM_VLW_FLAGS);
      tbus_read(v, KM_VLW_SIZE);
    end
    tbus_wait();
    swap_banks();
    load_shadow(1);
  endtask

  task automatic do_reset(int n);
    @(negedge clk);
    rst_n = 1'b0;
    regs  = base_regs();
    bank  = '0;
    quiet_traffic();  // traffic starts again once the tables are loaded
    cycles(n);
    rst_n = 1'b1;
    cycles(INIT_CYCLES);
  endtask

  // After draining, every pool must take a full reservation with its limit set to exactly one
  task automatic leak_check(string phase);
    km_regs_t saved = regs;
    int eops[3];
    int oks[3];
    for (int p = 0; p < NUM_POOL; p++) regs.pool_limit[p] = CELL_CNT_W'(MAX_FRAME_CELLS);
    cycles(4);
    for (int s = 0; s < 3; s++) eops[s] = src_eops[s];
    for (int k = 0; k < 3; k++) oks[k] = rx_ok[k];
    queue_job(0, vl_job(0, 1513));
    queue_job(1, vl_job(16, 1513));
    queue_job(2, be_job(ALL_CH, 1514));
    for (int k = 0; k < 3; k++) begin
      rx_job j = new();
      j.cls  = km_class_e'(k);
      j.len  = 1514;
      j.keep = k == 1;
      rx_jobs[k%NUM_CH].push_back(j);
    end
    cycles(3000);
    for (int s = 0; s < 3; s++)
      if (src_eops[s] == eops[s])
        m.err($sformatf(
              "%s: TX pool %0d refuses a full reservation after draining (cells leaked)", phase, s
              ));
    for (int k = 0; k < 3; k++)
      if (rx_ok[k] == oks[k])
        m.err(
            $sformatf(
            "%s: RX pool %0d refuses a full reservation after draining (cells leaked)", phase, 3 + k
            ));
    drain({phase, " leak check"});
    regs = saved;
    cycles(4);
  endtask

  // ---------------------------------------------------------------- phases
  task automatic phase_tables();
    // words the buffer does not own, and other tables, are left to their owners
    tbus_write(1, KM_VLW_BAG, 32'h1234, KM_TBL_VL, 0);
    tbus_write(1, KM_VLW_SKEW, 32'h55, KM_TBL_VL, 0);
    tbus_write(0, 0, 32'hFFFF_FFFF, KM_TBL_DISP, 0);
    tbus_write(0, 1, 32'hFFFF_FFFF, KM_TBL_ACC, 0);
    tbus_write(0, 0, 32'hFFFF_FFFF, KM_TBL_STAT, 0);
    tbus_read(2, KM_VLW_JIT, 0);
    tbus_wait();
    program_tables();
    for (int v = 0; v < CFG_VLS; v++) begin
      tbus_read(v, KM_VLW_FLAGS);
      tbus_read(v, KM_VLW_SIZE);
    end
    tbus_wait();
    $display("phase tables done at cycle %0d, %0d errors so far", cyc, m.errors);
  endtask

  task automatic phase_admission();
    default_knobs();
    // TT writer: every refusal reason, and the MFS boundary with and without padding
    queue_job(0, vl_job(0, 100));
    queue_job(0, vl_job(32, 100));  // invalid VL
    queue_job(0, vl_job(16, 100));  // RC VL on the TT port
    queue_job(0, vl_job(47, 100));  // class code neither TT nor RC
    queue_job(0, vl_job(33, 100));  // tx disabled
    queue_job(0, vl_job(5, 195));  // 195 + SN + FCS = MFS 200
    queue_job(0, vl_job(5, 196));
    queue_job(0, vl_job(6, 14));  // padded to 59: 64 = MFS
    queue_job(0, vl_job(6, 59));
    queue_job(0, vl_job(6, 60));
    queue_job(0, vl_job(1, 100, 1));  // wrong VL ID
    queue_job(0, vl_job(1, 100, 2));  // wrong marker
    queue_job(0, vl_job(1, 100, 3));  // Ethertype 0x891D
    queue_job(0, vl_job(35, 100));  // mask 0
    queue_job(0, vl_job(1, 60));
    // RC writer
    queue_job(1, vl_job(17, 100));
    queue_job(1, vl_job(0, 100));  // TT VL on the RC port
    queue_job(1, vl_job(34, 100));  // its VL ID is the PCF one
    queue_job(1, vl_job(20, 95));
    queue_job(1, vl_job(20, 96));
    queue_job(1, vl_job(17, 100, 3));
    // BE writer
    queue_job(2, be_job(ALL_CH, 100));
    queue_job(2, be_job(1, 100, 3));
    queue_job(2, be_job(ALL_CH, 100, 4));
    queue_job(2, be_job(0, 100));
    begin
      tx_job j = be_job(ALL_CH, 80);
      for (int i = 0; i < 6; i++) j.data[i] = 8'({CT_MARKER, vl_id_of(0)} >> (40 - 8 * i));
      queue_job(2, j);  // a VL destination on BE is not checked
    end
    drain("admission");
  endtask

  task automatic phase_armed();
    default_knobs();
    bank.armed = 1'b1;
    queue_job(0, vl_job(36, 80));  // valid only in the shadow: shadow mask binds
    queue_job(0, vl_job(37, 80));  // valid only in the active bank
    queue_job(0, vl_job(38, 80));  // valid in both: the active mask binds
    queue_job(0, vl_job(39, 80));  // TT only in the shadow
    queue_job(1, vl_job(39, 80));  // RC in the active bank
    drain("armed commit");
    bank.armed = 1'b0;
    queue_job(0, vl_job(36, 80));
    queue_job(0, vl_job(39, 80));
    queue_job(0, vl_job(37, 80));
    drain("not armed");
  endtask

  task automatic phase_sn();
    int n_tt = 0;
    int n_rc = 0;
    default_knobs();  // no aborts: a requeued frame may follow one already popped
    sn_log_tt.delete();
    sn_log_rc.delete();
    while (n_tt < SN_FRAMES || n_rc < SN_FRAMES) begin
      @(negedge clk);
      if (n_tt < SN_FRAMES && src_jobs[0].size() == 0 && tt_room(VL_SN_TT)) begin
        queue_job(0, vl_job(VL_SN_TT, rnd(14, 80)));
        n_tt++;
      end
      if (n_rc < SN_FRAMES && src_jobs[1].size() < 2) begin
        queue_job(1, vl_job(VL_SN_RC, rnd(14, 80)));
        n_rc++;
      end
    end
    drain("SN sequence");
    for (int k = 0; k < 2; k++) begin
      int log[$];
      int exp = 0;
      int bad = 0;
      if (k == 0) log = sn_log_tt;
      else log = sn_log_rc;
      if (log.size() != SN_FRAMES)
        m.err($sformatf(
              "SN log of VL %0d has %0d frames, expected %0d",
              k ? VL_SN_RC : VL_SN_TT,
              log.size(),
              SN_FRAMES
              ));
      foreach (log[i]) begin
        if (log[i] != exp && bad++ == 0)
          m.err($sformatf(
                "VL %0d frame %0d carries SN %0d, expected %0d",
                k ? VL_SN_RC : VL_SN_TT,
                i,
                log[i],
                exp
                ));
        exp = exp == 255 ? 1 : exp + 1;
      end
    end
  endtask

  task automatic phase_min_frames();
    km_regs_t saved = regs;
    int eops[NUM_SRC];
    int oks = rx_ok[0] + rx_ok[1] + rx_ok[2];
    int nos = rx_refused[0] + rx_refused[1] + rx_refused[2];
    default_knobs();
    // room for back-to-back RX reservations, still within the total the spares leave (bench:
    // ch0 receives RC, ch1 BE, so the RX TT pool gets the rest)
    for (int p = 0; p < 3; p++) regs.pool_limit[p] = CELL_CNT_W'(34);
    for (int p = 3; p < NUM_POOL; p++) regs.pool_limit[p] = CELL_CNT_W'(60);
    if (NUM_CH < 3) regs.pool_limit[3] = CELL_CNT_W'(24);
    rx_cls_fixed = 1;
    len_mode = 1;
    gap_pct = 0;
    shp_rdy_pct = 100;
    shp_rel_pct = 100;
    cmd_pct = 100;
    beat_rdy_pct = 100;
    tt_pop_pct = 100;
    rx_len_mode = 1;
    rx_gap_pct = 0;
    rx_keep_pct = 100;
    red_pct = 100;
    red_keep_pct = 100;
    for (int k = 0; k < 3; k++) hrx_rdy_pct[k] = 100;
    for (int s = 0; s < NUM_SRC; s++) eops[s] = src_eops[s];
    for (int s = 0; s < NUM_SRC; s++) gen_on[s] = 1;
    for (int ch = 0; ch < NUM_CH; ch++) rx_on[ch] = 1;
    cycles(3000);
    // the diagnostic frame moves to the RC writer between frames
    gen_on[SRC_DIAG] = 0;
    while (src_cur[SRC_DIAG] != null || src_jobs[SRC_DIAG].size() > 0) @(negedge clk);
    regs.diag_rc = 1'b1;
    gen_on[SRC_DIAG] = 1;
    cycles(3000);
    gen_on[SRC_DIAG] = 0;
    while (src_cur[SRC_DIAG] != null || src_jobs[SRC_DIAG].size() > 0) @(negedge clk);
    regs.diag_rc = 1'b0;
    $display("  minimum frames taken: tt %0d rc %0d be %0d diag %0d; RX granted %0d refused %0d",
             src_eops[0] - eops[0], src_eops[1] - eops[1], src_eops[2] - eops[2],
             src_eops[3] - eops[3], rx_ok[0] + rx_ok[1] + rx_ok[2] - oks,
             rx_refused[0] + rx_refused[1] + rx_refused[2] - nos);
    drain("minimum frames");
    regs = saved;
  endtask

  task automatic phase_reader_rate();
    km_regs_t saved = regs;
    real worst = 1.0e9;
    string target = "run_unit_buf_mgr";
    default_knobs();
    regs.pool_limit[2] = CELL_CNT_W'(96);
    for (int ch = 0; ch < NUM_CH; ch++) sch_run[ch] = 0;
    for (int i = 0; i < 32; i++) queue_job(2, be_job(ALL_CH, 60));
    while (src_jobs[2].size() > 0 || src_cur[2] != null) @(negedge clk);
    cycles(2 * SETTLE);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      meas_start[ch] = 0;
      meas_end[ch]   = 0;
      meas_beats[ch] = 0;
    end
    meas_on = 1;
    sch_pipe = 1;
    cmd_pct = 100;
    beat_rdy_pct = 100;
    for (int ch = 0; ch < NUM_CH; ch++) sch_run[ch] = 1;
    cycles(1500);
    meas_on  = 0;
    sch_pipe = 0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      real rate = meas_beats[ch] / real'(meas_end[ch] - meas_start[ch] + 1);
      if (meas_beats[ch] != 32 * 8)
        m.err($sformatf("reader ch%0d streamed %0d beats of 32 minimum frames", ch, meas_beats[ch]
              ));
      if (rate < worst) worst = rate;
    end
    if (CFG_NAME == "flight") target = "run_unit_buf_mgr_flight";
    $display("MEASURED %s reader rate, minimum frames = %0.3f beats/cycle (target 0.3125)", target,
             worst);
    if (worst < 1.0 / 3.2) m.err("reader slower than one beat per 3.2 cycles on minimum frames");
    drain("reader rate");
    regs = saved;
  endtask

  task automatic phase_max_frames();
    default_knobs();
    len_mode = 2;
    gap_pct = 20;
    shp_rdy_pct = 70;
    beat_rdy_pct = 70;
    rx_len_mode = 2;
    rx_gap_pct = 10;
    for (int k = 0; k < 3; k++) hrx_rdy_pct[k] = 70;
    for (int s = 0; s < NUM_SRC; s++) gen_on[s] = 1;
    for (int ch = 0; ch < NUM_CH; ch++) rx_on[ch] = 1;
    cycles(8000);
    drain("maximum frames");
  endtask

  // Pools full: ready low until cells free up, RX reservations refused; the other classes go on
  task automatic phase_full_pools();
    int eops[3];
    int oks, nos;
    default_knobs();
    for (int ch = 0; ch < NUM_CH; ch++) sch_run[ch] = 0;
    shp_rel_pct = 0;
    hrx_rdy_pct[0] = 0;
    red_keep_pct = 100;
    gap_pct = 0;
    for (int s = 0; s < 3; s++) eops[s] = src_eops[s];
    oks = rx_ok[0];
    nos = rx_refused[0];
    for (int i = 0; i < 4; i++) queue_job(2, be_job(ALL_CH, 1514));
    for (int i = 0; i < 3; i++) queue_job(1, vl_job(VL_RC_ALL, 1513));
    for (int i = 0; i < 30; i++) queue_job(0, vl_job(i % 15, 14));
    for (int ch = 0; ch < NUM_CH; ch++)
      for (int i = 0; i < 3; i++) begin
        rx_job j = new();
        j.cls  = KM_CLS_TT;
        j.len  = 1514;
        j.keep = 1;
        rx_jobs[ch].push_back(j);
      end
    cycles(1500);
    if (src_eops[2] - eops[2] != 2 || src_cur[2] == null)
      m.err(
          $sformatf(
          "full BE pool: %0d max frames taken, expected 2 and the next held", src_eops[2] - eops[2]
          ));
    if (src_eops[1] - eops[1] != 2 || src_cur[1] == null)
      m.err(
          $sformatf(
          "full RC pool: %0d max frames taken, expected 2 and the next held", src_eops[1] - eops[1]
          ));
    if (src_eops[0] - eops[0] != 25 || src_cur[0] == null)
      m.err($sformatf(
            "full TT pool: %0d one-cell frames taken, expected 25 and the next held",
            src_eops[0] - eops[0]
            ));
    if (rx_ok[0] - oks != 1 || rx_refused[0] - nos != 3 * NUM_CH - 1)
      m.err($sformatf(
            "full RX TT pool: %0d reservations granted, %0d refused, expected 1 and %0d",
            rx_ok[0] - oks,
            rx_refused[0] - nos,
            3 * NUM_CH - 1
            ));
    drain("full pools");
  endtask

  // A replicated frame aborted on ch0 comes again first in its queue; ch1 sent it once
  task automatic phase_abort();
    default_knobs();
    sch_run[0] = 0;
    for (int i = 0; i < 3; i++) queue_job(2, be_job(ALL_CH, 200));
    for (int i = 0; i < 2; i++) queue_job(1, vl_job(VL_RC_ALL, 200));
    cycles(1500);
    abort_once[0] = 1;
    sch_run[0] = 1;
    cycles(500);
    abort_once[0] = 1;  // and once more on whatever comes next
    drain("abort and requeue");
  endtask

  // Reference limits and the TT ring, on ch1 only while ch1 is stalled
  task automatic phase_limits();
    km_regs_t saved = regs;
    int q0 = obs_qdrop[0];
    int q1 = obs_qdrop[1];
    default_knobs();
    sch_run[1] = 0;
    regs.ref_limit[1][1] = CELL_CNT_W'(2);
    regs.ref_limit[1][2] = CELL_CNT_W'(3);
    regs.ref_limit[1][0] = CELL_CNT_W'(3);
    cycles(4);
    for (int i = 0; i < 6; i++) queue_job(2, be_job(ALL_CH, 100));
    for (int i = 0; i < 5; i++) queue_job(1, vl_job(VL_RC_ALL, 100));
    for (int i = 0; i < 3; i++) queue_job(0, vl_job(3, 100));  // ch1 only: the third overflows
    for (int i = 0; i < 2; i++) queue_job(0, vl_job(8, 100));  // ch1: the second is over the limit
    while (src_jobs[0].size() + src_jobs[1].size() + src_jobs[2].size() > 0 ||
           m.shp_expect.size() + shp_hold.size() > 0)
      @(negedge clk);
    cycles(500);
    regs = saved;
    drain("reference limits");
    if (obs_qdrop[1] - q1 != 8 || obs_qdrop[0] != q0)
      m.err($sformatf(
            "reference limits: q_drop ch0 +%0d ch1 +%0d, expected 0 and 8",
            obs_qdrop[0] - q0,
            obs_qdrop[1] - q1
            ));
  endtask

  // A frame's channels as the rule says; sent once on each
  function automatic void check_sent(buf_frame f, int exp_mask, string what);
    if (f == null) begin
      m.err($sformatf("%s: frame not admitted", what));
    end else if (f.sent_on != km_chmask_t'(exp_mask) || f.reads != $countones(exp_mask)) begin
      m.err($sformatf(
            "%s: frame %0d (VL %0d) sent on %b in %0d reads, expected on %b",
            what,
            f.id,
            f.vl,
            f.sent_on,
            f.reads,
            km_chmask_t'(exp_mask)
            ));
    end
  endfunction

  // Frame i of VL v's ring on ch, oldest first, once n frames of v are there
  function automatic buf_frame ring_frame(int ch, int v, int i, int n);
    if (i == 0 && m.ring[ch][v].size() != n)
      m.err($sformatf(
            "VL %0d: %0d frames in the ch%0d ring, expected %0d", v, m.ring[ch][v].size(), ch, n));
    return i < m.ring[ch][v].size() ? m.ring[ch][v][i] : null;
  endfunction

  // A directed TT pop; nb: staged for the armed bank
  task automatic tt_pop(int ch, int v, bit nb = 0);
    pop_req_t r;
    r.vl = v;
    r.nb = nb;
    pop_reqs[ch].push_back(r);
  endtask

  // Directed pops answered and their frames sent
  task automatic tt_pops_wait();
    int t = 0;
    bit busy = 1;
    while (busy) begin
      @(negedge clk);
      busy = 0;
      for (int ch = 0; ch < NUM_CH; ch++)
      if (pop_reqs[ch].size() > 0 || ttpop_vld_d[ch] || pop_exp[ch].size() > 0 ||
          staged[ch].size() > 0 || strays[ch].size() > 0 || cmd_f[ch] != null ||
          strm[ch].size() > 0 ||
          dones[ch].size() > 0)
        busy = 1;
      if (++t > 5000) begin
        m.err("directed TT pops not answered and sent within 5000 cycles");
        busy = 0;
      end
    end
  endtask

  // A commit's swap as km_host_commit drives it: active flips and armed falls with the pulse
  task automatic commit_swap();
    @(negedge clk);
    bank.active = ~bank.active;
    bank.armed = 1'b0;
    bank.swap = 1'b1;
    bank.transition = 1'b1;
    @(negedge clk);
    bank.swap = 1'b0;
  endtask

  // Bank swap with unstarted TT frames in the rings (no pops before it): a VL the new bank does
  // not send is flushed, a VL that becomes RC goes to the shaper, a copy on a channel the new
  // bank drops is released without count, unchanged VLs stay
  task automatic phase_sweep();
    int f0 = obs_flush[0];
    int f1 = obs_flush[1];
    buf_frame fr[47][2];
    default_knobs();
    for (int ch = 0; ch < NUM_CH; ch++) sch_run[ch] = 0;
    for (int v = 41; v <= 46; v++) queue_job(0, vl_job(v, 100));
    queue_job(0, vl_job(45, 100));
    load_shadow(0, 36, 39);
    load_shadow(2, 41, 44);
    while (src_jobs[0].size() > 0 || src_cur[0] != null) @(negedge clk);
    cycles(2 * SETTLE);
    for (int v = 41; v <= 46; v++)
      for (int i = 0; i < (v == 45 ? 2 : 1); i++) fr[v][i] = ring_frame(0, v, i, v == 45 ? 2 : 1);
    swap_banks();
    cycles(PASS_CYCLES);
    drain("bank swap sweep");
    if (obs_flush[0] - f0 != 1 || obs_flush[1] - f1 != 1)
      m.err($sformatf(
            "sweep: tt_flush ch0 +%0d ch1 +%0d, expected 1 and 1 (VL 41)",
            obs_flush[0] - f0,
            obs_flush[1] - f1
            ));
    check_sent(fr[41][0], 0, "sweep VL 41 made invalid");
    check_sent(fr[42][0], int'(ALL_CH), "sweep VL 42 made RC");
    check_sent(fr[43][0], 1, "sweep VL 43 mask to ch0");
    check_sent(fr[44][0], int'(ALL_CH), "sweep VL 44 tx disabled");
    check_sent(fr[45][0], int'(ALL_CH), "sweep VL 45 unchanged");
    check_sent(fr[45][1], int'(ALL_CH), "sweep VL 45 unchanged");
    check_sent(fr[46][0], int'(ALL_CH), "sweep VL 46 unchanged");
    swap_banks();  // back to the base bank; nothing left to flush
    cycles(PASS_CYCLES);
    load_shadow(0, 41, 44);
    drain("swap back");
  endtask

  // Commit armed with TT frames in the rings (expected channels from the commit rule):
  //   VL  old -> new         before the swap                      after it
  //   48  {0} -> {1}         nb pop ch1 takes a, ch0 pop misses   b on ch1 only
  //   49  {0} -> {0,1}       a starts on ch0; nb pop ch1 takes b  b on ch0 too, a not on ch1
  //   50  {0} -> {0,1}       a starts on ch0; b admitted armed    b on ch0 and ch1
  //   51  {0,1} -> {0}       a starts on ch0                      a ch1 flushed; b ch0 only
  //   52  {0} -> RC2 {0,1}   nb pop ch1 misses                    a, b as RC on ch0 and ch1
  //   53  {0,1} -> invalid   a starts on ch0                      every copy left flushed
  //   54  {0,1} -> BE        -                                    flushed on both
  //   55  {0,1} -> mask 0    -                                    flushed on both
  //   56  unchanged          nb pop ch0 takes a                   a on ch1 as well
  task automatic phase_commit();
    int f0 = obs_flush[0];
    int f1 = obs_flush[1];
    buf_frame fr[VL_CM_LAST+1][2];
    default_knobs();
    tt_pop_pct = 0;  // TT pops only as listed
    load_shadow(3, VL_CM_FIRST, VL_CM_LAST);
    // admitted before the commit is armed; one cell each, so all fit the TT pool unpopped
    for (int v = VL_CM_FIRST; v <= VL_CM_LAST; v++)
      for (int i = 0; i < (v <= 53 ? 2 : 1); i++)
        if (!(v == 50 && i == 1)) queue_job(0, vl_job(v, 60 + i));
    while (src_jobs[0].size() > 0 || src_cur[0] != null) @(negedge clk);
    cycles(2 * SETTLE);
    bank.armed = 1'b1;
    bank.target_cc = 32'd1;
    queue_job(0, vl_job(50, 61));  // admitted while armed: valid in both, the active bank binds
    while (src_jobs[0].size() > 0 || src_cur[0] != null) @(negedge clk);
    cycles(2 * SETTLE);
    for (int v = VL_CM_FIRST; v <= VL_CM_LAST; v++)
      for (int i = 0; i < (v <= 53 ? 2 : 1); i++) fr[v][i] = ring_frame(0, v, i, v <= 53 ? 2 : 1);
    // old-bank dispatches start the first frames of 49, 50, 51, 53 on ch0
    tt_pop(0, 49);
    tt_pop(0, 50);
    tt_pop(0, 51);
    tt_pop(0, 53);
    tt_pops_wait();
    // the new bank's first dispatches, prefetched before the swap
    tt_pop(1, 48, 1);
    tt_pop(1, 49, 1);
    tt_pop(1, 52, 1);
    tt_pop(0, 56, 1);
    tt_pops_wait();
    // old-bank dispatches meet moved frames: misses
    tt_pop(0, 48);
    tt_pop(0, 49);
    tt_pops_wait();
    commit_swap();
    // new-bank dispatches before the pass reaches the VLs, then after it
    tt_pop(1, 48);
    tt_pop(0, 49);
    tt_pop(1, 50);
    tt_pop(0, 51);
    tt_pop(1, 56);
    tt_pops_wait();
    cycles(PASS_CYCLES);
    bank.transition = 1'b0;
    tt_pop(0, 50);
    tt_pop(0, 48);
    tt_pop(1, 49);
    tt_pop(1, 51);
    tt_pops_wait();
    drain("commit with TT frames");
    if (obs_flush[0] - f0 != 3 || obs_flush[1] - f1 != 5)
      m.err($sformatf(
            "commit: tt_flush ch0 +%0d ch1 +%0d, expected 3 (53b, 54, 55) and 5 (51a, 53a, 53b, 54, 55)",
            obs_flush[0] - f0,
            obs_flush[1] - f1
            ));
    check_sent(fr[48][0], 2, "commit VL 48 {0}->{1}, nb pop");
    check_sent(fr[48][1], 2, "commit VL 48 {0}->{1}, after the swap");
    check_sent(fr[49][0], 1, "commit VL 49 {0}->{0,1}, started");
    check_sent(fr[49][1], 3, "commit VL 49 {0}->{0,1}, nb pop");
    check_sent(fr[50][0], 1, "commit VL 50 {0}->{0,1}, started");
    check_sent(fr[50][1], 3, "commit VL 50 {0}->{0,1}, admitted while armed");
    check_sent(fr[51][0], 1, "commit VL 51 {0,1}->{0}, started");
    check_sent(fr[51][1], 1, "commit VL 51 {0,1}->{0}, unstarted");
    check_sent(fr[52][0], 3, "commit VL 52 TT->RC");
    check_sent(fr[52][1], 3, "commit VL 52 TT->RC");
    check_sent(fr[53][0], 1, "commit VL 53 TT->invalid, started");
    check_sent(fr[53][1], 0, "commit VL 53 TT->invalid, unstarted");
    check_sent(fr[54][0], 0, "commit VL 54 TT->BE");
    check_sent(fr[55][0], 0, "commit VL 55 no channel");
    check_sent(fr[56][0], 3, "commit VL 56 unchanged, nb pop");
    swap_banks();  // back to the base bank
    cycles(PASS_CYCLES);
    load_shadow(0, VL_CM_FIRST, VL_CM_LAST);
    drain("commit swap back");
  endtask

  // Pops staged for an armed commit on every channel at once, each VL TT on every channel in
  // both banks: every pop waits for its own settle and the settles serve the channels round
  // robin (buffer section: a triggered pop waits at most NUM_CH + 1 settles)
  task automatic phase_settle_rr();
    int vls[$] = '{0, 2, 4, 8, 10, 12, 14, 45, 46};
    int rounds = 3 * vls.size();
    default_knobs();
    tt_pop_pct = 0;  // TT pops only as listed
    foreach (vls[i]) queue_job(0, vl_job(vls[i], 60));
    while (src_jobs[0].size() > 0 || src_cur[0] != null) @(negedge clk);
    cycles(2 * SETTLE);
    bank.armed = 1'b1;
    bank.target_cc = 32'd1;
    rr_served = 0;
    rr_overlap = 0;
    rr_order.delete();
    rr_on = 1;
    // each channel walks the VLs from its own start, so several VLs settle in turn
    for (int k = 0; k < rounds; k++)
      for (int ch = 0; ch < NUM_CH; ch++) tt_pop(ch, vls[(k+3*ch)%vls.size()], 1);
    tt_pops_wait();
    rr_on = 0;
    for (int ch = 0; ch < NUM_CH; ch++) rr_wait[ch] = 0;
    bank.armed = 1'b0;  // falls without a swap: the undo pass; these settles marked nothing
    cycles(PASS_CYCLES);
    drain("settle round robin");
    if (rr_served != rounds * NUM_CH)
      m.err($sformatf(
            "settle round robin: %0d held pops served, expected %0d", rr_served, rounds * NUM_CH));
    // with every channel asking all the time, most services pass a waiting pop
    if (rr_overlap < rr_served / 2)
      m.err($sformatf(
            "settle round robin: only %0d of %0d services with another pop held",
            rr_overlap,
            rr_served
            ));
    $display("  settle round robin: %0d pops, order %p", rr_served, rr_order[0:11]);
    $display("MEASURED settle_hold_max = %0d cycles, %0d settles (bound %0d) over %0d held pops",
             rr_wait_max, rr_settle_max, NUM_CH + 1, rr_served);
  endtask

  // ch1 disabled with replicas queued: they are released and counted, frames still go on ch0
  task automatic phase_disable();
    int q1 = obs_qdrop[1];
    int f1 = obs_flush[1];
    default_knobs();
    sch_run[1]  = 0;
    shp_rel_pct = 0;
    for (int i = 0; i < 2; i++) queue_job(1, vl_job(VL_RC_ALL, 100));
    for (int i = 0; i < 2; i++) queue_job(2, be_job(ALL_CH, 100));
    queue_job(0, vl_job(41, 100));
    while (src_jobs[0].size() + src_jobs[1].size() + src_jobs[2].size() > 0 ||
           m.shp_expect.size() > 0)
      @(negedge clk);
    cycles(500);
    regs.ch_en[1] = 1'b0;
    cycles(SWEEP_CYCLES);
    // admitted while ch1 is off: bound to the enabled channels only, or refused
    for (int i = 0; i < 2; i++) queue_job(2, be_job(ALL_CH, 100));
    queue_job(2, be_job(2, 100));  // ch1 only: refused, counted on ch1
    queue_job(0, vl_job(3, 100));  // a ch1-only VL: refused
    queue_job(0, vl_job(0, 100));
    queue_job(1, vl_job(VL_RC_ALL, 100));
    while (src_jobs[0].size() + src_jobs[1].size() + src_jobs[2].size() > 0) @(negedge clk);
    cycles(300);
    shp_rel_pct = 100;  // released into a disabled channel: dropped there
    cycles(300);
    regs.ch_en[1] = 1'b1;
    cycles(SWEEP_CYCLES);
    drain("channel disable");
    if (obs_qdrop[1] - q1 != 5 || obs_flush[1] - f1 != 1)
      m.err($sformatf(
            "disable: ch1 q_drop +%0d tt_flush +%0d, expected 5 and 1",
            obs_qdrop[1] - q1,
            obs_flush[1] - f1
            ));
  endtask

  task automatic phase_random(string name, int n);
    logic [31:0] flags, size;
    default_knobs();
    random_knobs();
    cycles(n / 2);
    // a shadow change does not touch admission while no commit is armed
    vl_cfg(1, 0, flags, size);
    tbus_write(1, KM_VLW_FLAGS, flags & ~32'(1 << VLF_VALID));
    tbus_write(4, KM_VLW_SIZE, size_word(64));
    cycles(n / 2);
    tbus_write(1, KM_VLW_FLAGS, flags);
    vl_cfg(4, 0, flags, size);
    tbus_write(4, KM_VLW_SIZE, size);
    drain(name);
  endtask

  task automatic phase_reset();
    default_knobs();
    random_knobs();
    cycles(rnd(2000, 4000));
    $display("  reset at cycle %0d with %0d frames stored, %0d host frames and %0d RX frames open",
             cyc, m.live, src_mid[0] + src_mid[1] + src_mid[2] + src_mid[3],
             int'(rx_st[0] == RX_BEATS) + int'(rx_st[NUM_CH-1] == RX_BEATS));
    do_reset(rnd(2, 8));
    // the VL words are cleared by reset
    for (int v = 0; v < 4; v++) begin
      tbus_read(v, KM_VLW_FLAGS);
      tbus_read(v, KM_VLW_SIZE);
    end
    tbus_wait();
    program_tables();
    phase_random("after reset", 15000);
    leak_check("after reset");
  endtask

  function automatic void check_coverage();
    string need[$] = '{
        "tt refused: invalid VL",
        "tt refused: class mismatch",
        "tt refused: tx disabled",
        "tt refused: MFS exceeded",
        "tt refused: wrong destination",
        "tt refused: Ethertype 0x891D",
        "tt refused: no channel",
        "rc refused: PCF destination",
        "rc refused: class mismatch",
        "rc refused: MFS exceeded",
        "be refused: PCF destination",
        "be refused: Ethertype 0x891D",
        "be refused: no channel",
        "admitted under the armed shadow bank",
        "q_drop tt ring full",
        "q_drop tt ref limit",
        "q_drop rc ref limit",
        "q_drop be ref limit",
        "q_drop channel flush",
        "q_drop disabled channel",
        "tt_flush",
        "TT frame moved before the swap",
        "TT frame added on a channel at the swap",
        "TT frame moved to RC",
        "TT frame flushed: VL not sent under the new bank",
        "started TT frame flushed on a channel the new bank drops",
        "copy released without count",
        "ttpop miss on a moved frame",
        "shaper drop",
        "abort",
        "abort on one channel of a replicated frame",
        "aborted frame sent again",
        "drop command",
        "ttpop miss",
        "PCF done",
        "host sop held on a full pool",
        "RX reservation refused",
        "RX delivered",
        "RX freed at fin",
        "RX freed at delivery",
        "host RX frame",
        "diag BE",
        "diag RC"
    };
    foreach (need[i]) if (!m.cov.exists(need[i])) m.err($sformatf("not covered: %s", need[i]));
    foreach (m.cov[name]) $display("  cover %-45s %0d", name, m.cov[name]);
  endfunction

  initial begin
    int seed = 1;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;  // an edge for the asynchronous reset flops
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("trace_ch=%d", m.trace_ch));
    if (!$value$plusargs("budget=%d", budget)) budget = 1000000;
    pop_overrate = $test$plusargs("overrate");
    probe_report = !$test$plusargs("no_probe_report");
    begin
      int r = 0;
      void'($value$plusargs("pop_rate=%d", r));
      for (int ch = 0; ch < NUM_CH; ch++) pop_rate[ch] = km_rate_e'(r);
    end
    void'($urandom(seed));
    regs = base_regs();
    bank = '0;
    default_knobs();
    $display("km_buf_mgr bench, %s configuration, seed %0d, TT pops %s", CFG_NAME, seed,
             pop_overrate ? "over the dispatch rate" : $sformatf(
             "at most one per dmin (%0d cycles)", DMIN_CYC[pop_rate[0]]));
    cycles(8);
    rst_n = 1'b1;
    cycles(INIT_CYCLES);
    phase_tables();
    phase_admission();
    phase_armed();
    phase_sn();
    phase_min_frames();
    phase_reader_rate();
    phase_max_frames();
    phase_full_pools();
    phase_abort();
    phase_limits();
    phase_sweep();
    phase_commit();
    phase_settle_rr();
    phase_disable();
    phase_random("random traffic", 50000);
    leak_check("random traffic");
    phase_reset();
    check_coverage();
    $display("MEASURED ttpop_latency_max = %0d cycles (bound %0d) over %0d pops", pop_lat_max,
             POP_LAT_MAX, pop_lat_n);
    $display("MEASURED settle_cycles_max = %0d cycles (SETTLE_MAX %0d) over %0d settles",
             settle_len_max, SPEC_SETTLE_MAX, settle_n);
    $display("MEASURED settle_probe_wait_max = %0d cycles", probe_wait_max);
    $display("%0d cycles, %0d errors", cyc, m.errors);
    if (m.errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", m.errors);
    $finish;
  end
endmodule
