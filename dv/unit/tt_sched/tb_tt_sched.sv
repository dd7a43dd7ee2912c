// Unit bench of km_tt_sched (bench configuration, channel 1) with behavioural neighbours: time
// source, registers and table bus, buffer, transmit MAC, PHY adapters and the sync engine's slots.
module tb_tt_sched;
  import km_pkg::*;
  import tt_sched_ref_pkg::*;

  localparam int CH = 1;
  localparam int NUM_Q = 5;  // RC0..RC3, BE
  localparam int QI_BE = 4;
  localparam km_ns_t START_NS = 64'h0000_00FF_FFFD_0000;  // phase 1 crosses 2^40 ns
  localparam longint TOL_PS = 2000;  // one core cycle
  localparam longint NEVER_PS = 64'h7fff_ffff_ffff_ffff;  // no free-by time
  localparam int PCF_TC_BYTE = 30;  // transparent clock: payload bytes 16-23
  localparam longint PCF_TC_TOL_PS = 1000;  // launch in ns, stepped on the next 2 ns core edge
  localparam longint STABLE_PS = 40000;  // a state the scheduler could have seen
  localparam longint PRIO_MARGIN_PS = 150000;  // priority check: fits with this to spare
  localparam longint PRIO_STABLE_PS = 100000;  // priority check: a head this old was seen
  localparam int DECIDE_CYCLES = 8;  // a start may be decided this many cycles before its command
  localparam int AGE_CYCLES = 32;  // age of the projection's FIFO term: 48 ns and the decision
  localparam longint DUE_TOL_PS = 4000;  // a held head due by this much at a lower start
  localparam longint EARLY_TOL_PS = 4000;  // a held frame pushed this much before it was due
  localparam longint STALL_PS = 200000;  // an idle scheduler with a fitting head starts within this
  localparam longint FIT_MARGIN_PS = 100000;  // work conservation: fits with this to spare
  localparam int CYCLE_BUDGET = 3_500_000;
  localparam int MAC_BUF_BYTES = 16;  // MAC takes a beat while it holds fewer bytes
  localparam byte K_IDLE = 0;
  localparam byte K_FIRST = 1;
  localparam byte K_DATA = 2;
  localparam byte K_LAST = 3;

  // ---------------------------------------------------------------- neighbours' line figures
  function automatic longint phy_lat_ps(int a);  // FIFO write to line, empty FIFO
    case (a)
      0: return 22000;
      1: return 28000;
      default: return 140000;
    endcase
  endfunction

  function automatic int fifo_cap(int a);  // bytes: 8 XGMII words; GMII/MII gearbox + 8 bytes
    return (a == 0) ? 64 : 16;
  endfunction

  function automatic int path_lat_ns(int a);  // programmed MAC-to-pin latency
    return int'(phy_lat_ps(a) / 1000) + 4;
  endfunction

  function automatic int launch_comp_ns(int a);  // the PHY model releases a held frame this late
    case (a)
      0: return 16;
      1: return 20;
      default: return 100;
    endcase
  endfunction

  // a late held frame leaves this soon after the line frees
  function automatic longint follow_ps(int a);
    case (a)
      0: return 100000;
      1: return 200000;
      default: return 1000000;
    endcase
  endfunction

  // ---------------------------------------------------------------- records
  class tb_frame;
    int             id;
    km_src_e        src;
    int             head;
    int             len;
    int             vl;
    byte unsigned   data                                                                   [];
    bit             held;
    bit             is_pcf;
    bit             cs_slot;
    bit             slot_late;
    longint         disp_ps;
    longint         proj_up_ps;  // latest projected start at its push
    longint         h_res_ps = NEVER_PS;  // free-by times of its entry
    longint         h_pre_ps = NEVER_PS;
    km_ttmode_e     mode;
    km_pcf_fields_t fields;
    longint         known_ps;
    longint         accept_ps;
    bit             commanded;
    bit             pushed;
    longint         push_ps;
    bit             ever_head;
    longint         first_head_ps;
    longint         last_head_ps;
    bit             restarted;
    bit             hol_flagged;
    bit             late_counted;
    bit             due_flagged;  // a lower frame started while it was the due held head
    bit             stall_flagged;
    longint         launch_lo_ps;  // PCF: earliest launch the documented projection allows
    longint         launch_hi_ps;  // PCF: latest launch the documented projection allows
    function new(int id_i);
      id = id_i;
      launch_lo_ps = 0;
      launch_hi_ps = 0;
      held = 0;
      is_pcf = 0;
      cs_slot = 0;
      slot_late = 0;
      commanded = 0;
      pushed = 0;
      ever_head = 0;
      restarted = 0;
      hol_flagged = 0;
      late_counted = 0;
      due_flagged = 0;
      stall_flagged = 0;
      disp_ps = 0;
      push_ps = 0;
      accept_ps = 0;
      known_ps = 0;
      mode = KM_TTM_RESERVE;
    endfunction
  endclass

  class tb_lstart;  // the decision to start a lower frame
    tb_frame f;
    longint  dec_ps;
    longint  proj_free_ps;
    bit      restarted;
    bit      aborted;
    bit      uncertain;
    longint  armed_b_ps;  // decided while a commit was armed: start of its target cycle, else -1
  endclass

  class tb_job;  // one read of the buffer reader
    tb_frame  f;
    bit       hold;
    int       beat;
    int       wait_cycles;
    tb_lstart ls;
    longint   dec_ps;
    km_rate_e junk_rate;
  endclass

  class tb_tx;  // one frame through the MAC onto the line
    int              id;
    tb_frame         f;
    tb_lstart        ls;
    km_rate_e        rate;
    bit              held;
    longint          dec_ps;
    bit              rel_known;
    longint          rel_ps;
    longint          step_ps;
    bit              started;
    longint          start_ps;
    bit              ended;
    longint          end_ps;
    bit              aborted;
    bit              tail_pushed;
    bit              underrun;
    int              bytes_in;
    logic     [63:0] pcf_tc;  // transparent clock as the scheduler sent it
    bit              lane4;  // held, 10G: the MAC model put its /S/ on lane 4
    longint          report_ps;  // the scheduler samples the MAC's report of its /S/
    longint          shift_lo_ps;  // its line start against dispatch, from the lane [T1]
    longint          shift_hi_ps;
    function new(int id_i);
      id = id_i;
      pcf_tc = '0;
      lane4 = 0;
      report_ps = 0;
      shift_lo_ps = 0;
      shift_hi_ps = 0;
      rel_known = 0;
      started = 0;
      ended = 0;
      aborted = 0;
      tail_pushed = 0;
      underrun = 0;
      bytes_in = 0;
      ls = null;
    endfunction
  endclass

  class tb_inst;  // one dispatch-table entry in one communication cycle
    int         n;
    int         cc;
    int         e;
    longint     d_ps;
    longint     h_res_ps;  // free-by times: the line free of lower frames by these
    longint     h_pre_ps;
    longint     tst_ps;
    int         vl;
    km_ttmode_e mode;
    int         state;  // 0 pending, 1 staged, 2 skipped, 3 missed
    int         result;  // 0 unknown, 1 hit, 2 miss
    bit         filled;
    longint     fill_ps;
  endclass

  typedef struct {
    int     txid;
    byte    kind;
    longint tav;
  } phy_byte_t;

  typedef struct {
    int  txid;
    byte kind;
    int  adapter;
    int  byte_no;
  } mac_byte_t;

  typedef struct {
    longint t;
    int     v;
  } edge_t;

  typedef struct {
    bit          we;
    km_tbl_e     tbl;
    int          ch;
    int          addr;
    logic [31:0] wdata;
  } tbus_op_t;

  typedef struct {
    bit          acked;
    logic [31:0] rdata;
  } tbus_res_t;

  typedef struct {
    longint         due;
    km_tt_pop_rsp_t rsp;
    tb_frame        f;
    tb_inst         inst;
  } pop_rsp_t;

  // ---------------------------------------------------------------- DUT connections
  logic                                           clk = 1'b0;
  logic                                           rst_n;
  km_regs_t                                       regs;
  km_bank_t                                       bank;
  km_rate_e                                       host_rate;
  km_time_t                                       tm;
  km_tbus_req_t                                   tbus_req;
  km_tbus_rsp_t                                   tbus_rsp;
  km_qhead_t      [            4:0]               qhead;
  logic                                           ttpop_vld;
  logic                                           ttpop_rdy;
  km_tt_pop_t                                     ttpop;
  logic                                           ttpop_rsp_vld;
  km_tt_pop_rsp_t                                 ttpop_rsp;
  logic                                           cmd_vld;
  logic                                           cmd_rdy;
  km_rd_cmd_t                                     cmd;
  logic                                           rd_vld;
  logic                                           rd_rdy;
  km_beat_t                                       rd_beat;
  km_txmeta_t                                     rd_meta;
  logic                                           slot_vld;
  logic                                           slot_rdy;
  km_pcf_slot_t                                   slot;
  km_ns_t                                         line_free;
  logic                                           txm_vld;
  logic                                           txm_rdy;
  km_beat_t                                       txm_beat;
  km_txmeta_t                                     txm_meta;
  logic                                           txm_abort;
  logic                                           held_sop;
  logic                                           sop_lane4;
  logic                                           paused;
  logic                                           done_vld;
  km_txdone_t                                     done;
  logic           [FIFO_FILL_W-1:0]               fill;
  logic           [NUM_ADAPTER-1:0][LAUNCH_W-1:0] launch_gray;
  km_port_evt_t                                   evt;

  always #1000 clk = ~clk;

  km_tt_sched #(
      .CH(CH)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .host_all_regs_i        (regs),
      .host_all_bank_i        (bank),
      .host_sch_rate_i        (host_rate),
      .host_sch_rate_next_i   (host_rate),  // next rate = active: the new-bank rate tag is checked at top level
      .time_all_time_i        (tm),
      .host_all_tbus_i        (tbus_req),
      .sch_host_tbus_o        (tbus_rsp),
      .buf_sch_qhead_i        (qhead),
      .sch_buf_ttpop_vld_o    (ttpop_vld),
      .buf_sch_ttpop_rdy_i    (ttpop_rdy),
      .sch_buf_ttpop_o        (ttpop),
      .buf_sch_ttpop_rsp_vld_i(ttpop_rsp_vld),
      .buf_sch_ttpop_rsp_i    (ttpop_rsp),
      .sch_buf_cmd_vld_o      (cmd_vld),
      .buf_sch_cmd_rdy_i      (cmd_rdy),
      .sch_buf_cmd_o          (cmd),
      .buf_sch_beat_vld_i     (rd_vld),
      .sch_buf_beat_rdy_o     (rd_rdy),
      .buf_sch_beat_i         (rd_beat),
      .buf_sch_meta_i         (rd_meta),
      .sync_sch_slot_vld_i    (slot_vld),
      .sch_sync_slot_rdy_o    (slot_rdy),
      .sync_sch_slot_i        (slot),
      .sch_sync_line_free_o   (line_free),
      .sch_txm_beat_vld_o     (txm_vld),
      .txm_sch_beat_rdy_i     (txm_rdy),
      .sch_txm_beat_o         (txm_beat),
      .sch_txm_meta_o         (txm_meta),
      .sch_txm_abort_o        (txm_abort),
      .txm_sch_held_sop_i     (held_sop),
      .txm_sch_sop_lane4_i    (sop_lane4),
      .txm_sch_ahead_ok_i     (1'b1),  // no MAC fill model here
      .txm_sch_paused_i       (paused),
      .txm_all_done_vld_i     (done_vld),
      .txm_all_done_i         (done),
      .phy_sch_fill_i         (fill),
      .sch_phy_launch_gray_o  (launch_gray),
      .sch_sta_evt_o          (evt)
  );

  // ---------------------------------------------------------------- bench state
  int unsigned seed;
  int unsigned seed2;  // a second pass on this seed after a reset, 0 for none
  int passes = 0;
  string pass_tag = "";
  bit trace = 0;
  longint start_ns;
  int errors = 0;
  int cycles = 0;
  longint now_ps;
  string phase_name = "reset";

  // sequencer controls (written at negedges, read at posedges)
  bit origin_req = 0;
  bit origin_clear_req = 0;
  logic [31:0] origin_ic = 0;
  bit sync_ok_ctl = 0;
  bit paused_ctl = 0;
  bit traffic_on = 0;
  bit slots_en = 0;
  bit ring_flush_req = 0;
  bit cs_req = 0;
  int arr_permille[NUM_Q];
  int max_depth = 3;
  int len_max = 1514;
  int big_pct = 10;
  int tt_len_max = 300;
  km_rate_e chain_rate = KM_RATE_10G;  // the slowest rate a table runs at: its free-by times
  int tt_fill_pct = 85;
  int sm_dispatch_ns = 0;

  // table bus
  tbus_op_t tbus_ops[$];
  tbus_res_t tbus_results[$];
  bit tbus_busy = 0;
  int tbus_wait = 0;

  // walk model
  disp_entry_t active_table[$];
  disp_entry_t shadow_table[$];  // what the shadow bank holds once written
  int walk_first_cc = 0;
  int target_idx = 0;  // armed commit: walk index of the target cycle
  longint stall_since = -1;
  edge_t run_hist[$];
  edge_t armed_hist[$];
  int run_last_v = -1;
  int armed_last = -1;
  tb_inst insts[$];
  bit walk_on = 0;
  bit run_last = 0;
  longint walk_first_ps = 0;
  longint next_cc_ps = 0;
  int next_n = 0;
  longint last_pop_ps = 0;
  edge_t ok_hist[$];
  edge_t paused_hist[$];
  edge_t rate_hist[$];
  int ok_last = -1;
  int paused_last = -1;
  int rate_last = -1;

  // buffer model
  tb_frame lq[NUM_Q][$];
  tb_frame ring[NUM_VL][$];
  tb_frame cell_owner[NUM_CELLS];
  int free_cells[$];
  int next_fid = 1;
  bit ttpop_wait = 0;
  km_tt_pop_t ttpop_held;
  tb_inst pop_inst;
  pop_rsp_t pop_rsps[$];
  bit cmd_wait = 0;
  km_rd_cmd_t cmd_held;
  tb_frame cmd_frame;
  tb_lstart cmd_ls;
  longint cmd_dec_ps;
  tb_job jobs[$];
  tb_job mac_expect[$];
  bit rd_gap_last = 0;
  bit rdy_low_last = 0;
  bit cmd_low_last = 0;

  // scheduler-facing bookkeeping
  tb_frame held_list[$];
  tb_frame slot_pending[$];
  tb_lstart lower_starts[$];
  line_proj proj;  // earliest line_free the scheduler may have projected
  line_proj proj_hi;  // latest
  line_proj proj_up;  // latest: the 48 ns, the scheduler's rounding, line times in whole ns
  line_proj proj_ns;  // as proj_up, each term rounded up to the ns of line_free: PCF launches
  tb_frame last_tt_push;
  longint fill_t[$];  // recent (time, fill) seen by the scheduler
  int fill_v[$];
  tb_lstart proj_owner;
  longint last_start_ps = 0;

  // MAC model
  mac_byte_t mb[$];
  int mb_cnt[NUM_ADAPTER];
  tb_tx txs[int];
  int next_txid = 1;
  tb_tx mac_cur;
  bit mac_in_beats = 0;
  bit mac_discard = 0;
  int mac_tag = 0;
  bit txm_wait = 0;
  km_beat_t txm_beat_held;
  km_txmeta_t txm_meta_held;
  tb_frame pcf_ident;
  tb_tx done_q[$];
  bit mac_stall_last = 0;
  bit abort_last = 0;
  bit sop_report = 0;  // a held /S/ formed this cycle: reported the next
  bit sop_report_lane4 = 0;

  // PHY model
  phy_byte_t phy_q[NUM_ADAPTER][$];
  longint cursor[NUM_ADAPTER];
  bit in_frame[NUM_ADAPTER];
  tb_tx last_wire[NUM_ADAPTER];
  longint last_held_d[NUM_ADAPTER];
  logic [LAUNCH_W-1:0] gray_prev[NUM_ADAPTER];
  longint step_q[NUM_ADAPTER][$];
  int held_push_q[NUM_ADAPTER][$];

  // per-epoch counts
  int exp_empty = 0;
  int exp_hol = 0;
  int exp_late = 0;  // RESERVE, PREEMPT frames surely late; exp_late_hi: possibly late
  int exp_late_hi = 0;
  int exp_shuf = 0;  // likewise SHUFFLE frames (shuffle_late)
  int exp_shuf_hi = 0;
  int dut_shuf = 0;
  int dut_empty = 0;
  int dut_hol = 0;
  int dut_late = 0;
  int steps[NUM_ADAPTER];
  int held_pushed[NUM_ADAPTER];

  // scenario coverage over the whole run
  int cov_held_on_time[NUM_RATE];
  longint max_start_err_ps[NUM_RATE];
  int cov_lane0_on_time = 0;  // 10G held frames on time, /S/ on lane 0
  int cov_lane4_on_time = 0;  // likewise on lane 4, reported before the earlier launch time
  int cov_lane4_late_report = 0;  // lane 4 reported after the earlier launch time
  int cov_lane4_step_at_report = 0;  // of those, stepped at the report rather than before it
  longint max_lane4_err_ps = 0;  // lane 4: start against dispatch + 0.2 ns
  int cov_pcf = 0;
  int cov_pcf_wait = 0;  // PCFs that waited for a lower frame on the line
  int cov_pcf_proj = 0;  // late PCFs whose earliest projected launch is past the real line end
  longint max_pcf_tc_err_ps = 0;
  longint max_pcf_wait_ps[NUM_RATE];  // late PCF: start - max(dispatch, real line free)
  longint min_pcf_slack_ps[NUM_RATE];  // late PCF: projected bound - start
  longint min_pcf_lo_slack_ps[NUM_RATE];  // late PCF: start - earliest projected launch
  int cov_cs = 0;
  int cov_abort = 0;
  int cov_restart = 0;
  int cov_hol = 0;
  int cov_late = 0;
  int cov_shuffle_late = 0;
  int cov_nosync_launch = 0;
  int cov_t4 = 0;
  int cov_tie = 0;
  int cov_empty = 0;
  int cov_be_paused = 0;
  int cov_rate_change = 0;
  int cov_preempt_on_time = 0;
  int cov_after_abort[NUM_RATE];  // PREEMPT TT on time right behind the frame it aborted
  int cov_before_held = 0;  // lower frame started ahead of a SHUFFLE/PREEMPT frame not yet due
  int cov_pushes_checked = 0;
  int cov_commits = 0;
  int cov_armed_starts = 0;  // lower frames decided while armed, ending within 2 us of the boundary
  int cov_armed_waits = 0;  // lower heads waiting at the boundary
  int cov_stall_checked = 0;
  longint max_push_lead_ps[NUM_RATE];  // dispatch - push of a held frame
  longint min_guard_slack_ps[NUM_RATE];  // closest projected end + IFG of a guarded lower frame
  longint armed_end_ps = -64'sd1_000_000_000;  // latest end + IFG past the boundary, armed starts
  int abort_ignored = 0;
  int frames_on_wire = 0;
  int epochs_checked = 0;

  // ---------------------------------------------------------------- helpers
  // time relative to the start of the walk, for messages
  function automatic string t_str(longint ps);
    longint rel = ps - walk_first_ps;
    longint mag = (rel < 0) ? -rel : rel;
    return $sformatf(
        "%s%0d.%03d us", pick(rel < 0, "-", ""), mag / 1000000, (mag % 1000000) / 1000
    );
  endfunction

  function automatic void fail(input string msg);
    errors++;
    if (errors <= 60) $display("ERROR [%s] @%0d ns: %s", phase_name, now_ps / 1000, msg);
  endfunction

  function automatic void tr(input string msg);
    if (trace) $display("  %s %s", t_str(now_ps), msg);
  endfunction

  function automatic string pick(bit c, string a, string b);
    return c ? a : b;
  endfunction

  function automatic string kind_of(tb_frame f);
    return f.is_pcf ? "PCF" : "TT";
  endfunction

  function automatic longint ccl_ps();
    return (longint'(regs.ic_dur) << regs.cc_log2) * 1000;
  endfunction

  function automatic longint lmax(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  function automatic int hist_at(ref edge_t h[$], input longint t);
    int v = 0;
    foreach (h[i]) if (h[i].t <= t) v = h[i].v;
    return v;
  endfunction

  // value 1 at every point of [a, b]
  function automatic bit hist_all(ref edge_t h[$], input longint a, input longint b);
    if (hist_at(h, a) == 0) return 0;
    foreach (h[i]) if (h[i].t > a && h[i].t <= b && h[i].v == 0) return 0;
    return 1;
  endfunction

  function automatic bit hist_any(ref edge_t h[$], input longint a, input longint b, input int v);
    if (hist_at(h, a) == v) return 1;
    foreach (h[i]) if (h[i].t > a && h[i].t <= b && h[i].v == v) return 1;
    return 0;
  endfunction

  task automatic hist_note(ref edge_t h[$], ref int last, input int v);
    edge_t e;
    if (v == last) return;
    last = v;
    e.t  = now_ps;
    e.v  = v;
    h.push_back(e);
    while (h.size() > 64) void'(h.pop_front());
  endtask

  function automatic int nbeats(int len);
    return (len + 7) / 8;
  endfunction

  // held order: earlier dispatch first, TT before PCF on equal times [T4]
  function automatic bit held_before(tb_frame a, tb_frame b);
    return (a.disp_ps < b.disp_ps) || (a.disp_ps == b.disp_ps && !a.is_pcf && b.is_pcf);
  endfunction

  function automatic tb_frame new_frame(km_src_e src, int len, int vl);
    tb_frame f;
    int cell_idx;
    f = new(next_fid++);
    f.src = src;
    f.len = len;
    f.vl = vl;
    f.data = new[len];
    foreach (f.data[i]) f.data[i] = 8'($urandom);
    cell_idx = free_cells.pop_front();
    f.head = cell_idx;
    cell_owner[cell_idx] = f;
    return f;
  endfunction

  task automatic free_frame(tb_frame f);
    if (cell_owner[f.head] == f) begin
      cell_owner[f.head] = null;
      free_cells.push_back(f.head);
    end
  endtask

  function automatic int rand_len(int lo, int hi);
    return int'($urandom_range(hi, lo));
  endfunction

  function automatic int lower_len(int qi);
    int lo = (qi == QI_BE) ? 20 : VL_PAD_BYTES + 1;
    if (($urandom % 100) < big_pct) return rand_len(len_max - 100, len_max);
    return rand_len(lo, (len_max < 400) ? len_max : 400);
  endfunction

  // ---------------------------------------------------------------- time source
  task automatic time_step();
    km_time_t n;
    n = tm;
    n.ns = tm.ns + 64'd2;
    n.ic_pulse = 1'b0;
    n.cc_pulse = 1'b0;
    if (origin_clear_req) begin
      n.ic_valid = 1'b0;
      n.cc_valid = 1'b0;
      origin_clear_req = 0;
    end
    if (origin_req) begin
      n.ic_valid = 1'b1;
      n.ic_num   = origin_ic;
      n.ic_start = n.ns;
      n.cc_valid = 1'b0;
      origin_req = 0;
    end else if (tm.ic_valid && n.ns == tm.ic_start + km_ns_t'(regs.ic_dur)) begin
      n.ic_start = n.ns;
      n.ic_num   = tm.ic_num + 1;
      n.ic_pulse = 1'b1;
      if ((n.ic_num & ((32'd1 << regs.cc_log2) - 1)) == 0) begin
        n.cc_start = n.ns;
        n.cc_num   = n.ic_num >> regs.cc_log2;
        n.cc_pulse = 1'b1;
        n.cc_valid = 1'b1;
      end
    end
    n.sync_ok = sync_ok_ctl;
    tm <= n;
  endtask

  // ---------------------------------------------------------------- table bus master
  task automatic tbus_step();
    tbus_res_t r;
    if (!tbus_rsp.ack && tbus_rsp.rdata !== '0) fail("table bus rdata not zero without ack");
    if (tbus_rsp.ack) begin
      if (!tbus_busy) fail("table bus ack with no request outstanding");
      else begin
        r.acked = 1;
        r.rdata = tbus_rsp.rdata;
        tbus_results.push_back(r);
        tbus_busy = 0;
      end
    end else if (tbus_busy) begin
      tbus_wait++;
      if (tbus_wait > TBUS_TIMEOUT) begin
        r.acked = 0;
        r.rdata = '0;
        tbus_results.push_back(r);
        tbus_busy = 0;
      end
    end
    tbus_req <= '0;
    if (!tbus_busy && tbus_ops.size() > 0 && !tbus_req.vld) begin
      tbus_op_t op = tbus_ops.pop_front();
      km_tbus_req_t q;
      q = '0;
      q.vld = 1'b1;
      q.we = op.we;
      q.tbl = op.tbl;
      q.ch = km_ch_t'(op.ch);
      q.addr = 16'(op.addr);
      q.wdata = op.wdata;
      tbus_req <= q;
      tbus_busy = 1;
      tbus_wait = 0;
    end
  endtask

  // ---------------------------------------------------------------- walk model
  // entries of a cycle at or after an armed commit's target come from the shadow bank
  task automatic walk_extend();
    while (walk_on && (insts.size() == 0 || insts[$].d_ps < now_ps + 2 * ccl_ps())) begin
      disp_entry_t t[$];
      t = (bank.armed && next_n >= target_idx) ? shadow_table : active_table;
      if (t.size() == 0) break;
      foreach (t[e]) begin
        tb_inst ins = new;
        ins.n = next_n;
        ins.cc = walk_first_cc + next_n;
        ins.e = e;
        ins.d_ps = next_cc_ps + longint'(t[e].offset_ns) * 1000;
        ins.h_res_ps = t[e].res_by_ns < 0 ? NEVER_PS : next_cc_ps + t[e].res_by_ns * 1000;
        ins.h_pre_ps = t[e].pre_by_ns < 0 ? NEVER_PS : next_cc_ps + t[e].pre_by_ns * 1000;
        ins.tst_ps = ins.d_ps - longint'(regs.lead) * 1000;
        ins.vl = t[e].vl;
        ins.mode = t[e].mode;
        ins.state = 0;
        ins.result = 0;
        ins.filled = 0;
        ins.fill_ps = ins.tst_ps - longint'($urandom_range(regs.lead / 2, 100)) * 1000;
        insts.push_back(ins);
      end
      next_n++;
      next_cc_ps += ccl_ps();
    end
  endtask

  task automatic walk_step();
    bit run_now;
    run_now = regs.en && regs.ch_en[CH] && tm.cc_valid;
    if (run_now && !run_last) begin
      walk_on = 1;
      next_cc_ps = (longint'(tm.cc_start) * 1000) + ccl_ps();
      if (tm.cc_pulse) fail("bench: run rose on a cycle boundary");
      walk_first_ps = next_cc_ps;
      walk_first_cc = int'(tm.cc_num) + 1;
      next_n = 0;
      insts.delete();
    end else if (!run_now && run_last) begin
      tb_inst keep[$];
      walk_on = 0;
      foreach (insts[i]) if (insts[i].tst_ps <= now_ps + 100000) keep.push_back(insts[i]);
      insts = keep;
    end
    run_last = run_now;
    walk_extend();
    // retire the front: staged and answered, skipped, or overdue
    while (insts.size() > 0) begin
      tb_inst ins = insts[0];
      longint deadline;
      if (ins.state == 1) begin
        if (ins.result == 0) break;
        void'(insts.pop_front());
        continue;
      end
      if (ins.state != 0) begin
        void'(insts.pop_front());
        continue;
      end
      deadline = lmax(ins.tst_ps, last_pop_ps) + 100000;
      if (now_ps <= deadline) break;
      if (hist_all(ok_hist, ins.tst_ps - 20000, ins.tst_ps + 80000)) begin
        fail({
             $sformatf("entry %0d of cycle %0d (VL %0d)", ins.e, ins.n, ins.vl),
             " not staged for ",
             t_str(ins.d_ps)
             });
        ins.state = 3;
      end else ins.state = 2;
      void'(insts.pop_front());
    end
  endtask

  // the pop request of VL vl at t: the next entry due
  function automatic tb_inst walk_match(int vl, longint t);
    longint win_end;
    foreach (insts[i]) begin
      tb_inst ins = insts[i];
      if (ins.state != 0) continue;
      if (ins.vl == vl && t >= ins.tst_ps - TOL_PS) begin
        if (!hist_any(ok_hist, ins.tst_ps - 20000, t, 1))
          fail($sformatf(
               "VL %0d staged for dispatch %s while sync_ok or run was low", vl, t_str(ins.d_ps)));
        if (t > lmax(ins.tst_ps, last_pop_ps) + 100000)
          fail($sformatf(
               "VL %0d staged late: at %s for staging time %s", vl, t_str(t), t_str(ins.tst_ps)));
        ins.state = 1;
        tr($sformatf("pop VL %0d for %s (%s)", vl, t_str(ins.d_ps), ins.mode.name()));
        return ins;
      end
      // an entry before it may be skipped only if sync_ok or run was low at its staging time
      win_end = (t < ins.tst_ps + 80000) ? t : ins.tst_ps + 80000;
      if (t < ins.tst_ps - TOL_PS || hist_all(ok_hist, ins.tst_ps - 20000, win_end)) begin
        string tst = t_str(ins.tst_ps);
        fail({
             $sformatf("pop of VL %0d at %s; ", vl, t_str(t)),
             $sformatf("due: entry %0d of cycle %0d, VL %0d at %s", ins.e, ins.n, ins.vl, tst)
             });
        return null;
      end
      ins.state = 2;
    end
    fail($sformatf("pop of VL %0d at %s with no dispatch entry due", vl, t_str(t)));
    return null;
  endfunction

  // ---------------------------------------------------------------- buffer: TT staging
  task automatic ttpop_step();
    if (ttpop_vld && !ttpop_wait) begin
      pop_inst = walk_match(int'(ttpop.vl), now_ps);
      if (!tm.sync_ok && !hist_any(ok_hist, now_ps - 8000, now_ps, 1))
        fail($sformatf("TT pop of VL %0d while sync_ok low", ttpop.vl));
    end else if (ttpop_vld && ttpop != ttpop_held) fail("ttpop request changed while waiting");
    if (ttpop_vld && ttpop_rdy) begin
      pop_rsp_t r;
      int vl = int'(ttpop.vl);
      r.due = cycles + $urandom_range(3, 1);
      r.inst = pop_inst;
      r.rsp = '0;
      r.f = null;
      if (ring[vl].size() > 0) begin
        r.f = ring[vl].pop_front();
        r.rsp.hit = 1'b1;
        r.rsp.head = km_cell_t'(r.f.head);
        r.rsp.len = km_len_t'(r.f.len);
      end
      pop_rsps.push_back(r);
      ttpop_wait = 0;
    end else if (ttpop_vld) begin
      ttpop_wait = 1;
      ttpop_held = ttpop;
    end
    ttpop_rsp_vld <= 1'b0;
    ttpop_rsp <= '0;
    if (pop_rsps.size() > 0 && pop_rsps[0].due <= cycles) begin
      pop_rsp_t r = pop_rsps.pop_front();
      ttpop_rsp_vld <= 1'b1;
      ttpop_rsp <= r.rsp;
      last_pop_ps = now_ps;
      if (r.f != null) begin
        r.f.held = 1;
        r.f.known_ps = now_ps;
        if (r.inst != null) begin
          r.f.disp_ps = r.inst.d_ps;
          r.f.h_res_ps = r.inst.h_res_ps;
          r.f.h_pre_ps = r.inst.h_pre_ps;
          r.f.mode = r.inst.mode;
          r.inst.result = 1;
        end else r.f.disp_ps = now_ps;
        held_list.push_back(r.f);
      end else begin
        exp_empty++;
        cov_empty++;
        if (r.inst != null) r.inst.result = 2;
      end
    end
    if (rdy_low_last) ttpop_rdy <= 1'b1;
    else ttpop_rdy <= (($urandom % 100) < 70);
    rdy_low_last = !ttpop_rdy;
  endtask

  // ---------------------------------------------------------------- buffer: read commands
  // PCFs held in front of a guard at g: dispatch before it, TT first on equal times. The bench
  // runs the FREE role, so no next IN is counted (units/sched.rst, decision).
  function automatic int pcfs_before(longint g);
    int n = 0;
    foreach (held_list[i])
    if (held_list[i].is_pcf && !held_list[i].pushed && held_list[i].disp_ps < g) n++;
    return n;
  endfunction

  // a guard brought forward by n x span for the n PCFs a lower frame may push in front of it
  function automatic longint pcf_adjust(longint g, km_rate_e r);
    if (g == NEVER_PS) return g;
    return g - longint'(pcfs_before(g)) * pcf_span_ps(r);
  endfunction

  // the RESERVE guard: the earliest free-by time of any TT entry not yet sent, brought forward
  // by the PCFs before it (units/sched.rst)
  function automatic longint next_guard_ps(longint t, km_rate_e r);
    longint g = NEVER_PS;
    foreach (insts[i])
    if (insts[i].d_ps > t && insts[i].result != 2 && insts[i].h_res_ps < g) g = insts[i].h_res_ps;
    foreach (held_list[i])
    if (!held_list[i].pushed && !held_list[i].is_pcf && held_list[i].h_res_ps < g)
      g = held_list[i].h_res_ps;
    return pcf_adjust(g, r);
  endfunction

  // the PREEMPT guard likewise
  function automatic longint pre_guard_ps(longint t, km_rate_e r);
    longint g = NEVER_PS;
    foreach (insts[i])
    if (insts[i].d_ps > t && insts[i].result != 2 && insts[i].h_pre_ps < g) g = insts[i].h_pre_ps;
    foreach (held_list[i])
    if (!held_list[i].pushed && !held_list[i].is_pcf && held_list[i].h_pre_ps < g)
      g = held_list[i].h_pre_ps;
    return pcf_adjust(g, r);
  endfunction

  function automatic tb_frame held_head(longint t);
    tb_frame h = null;
    foreach (held_list[i]) begin
      tb_frame r = held_list[i];
      if (r.pushed || r.known_ps > t - STABLE_PS) continue;
      if (h == null || held_before(r, h)) h = r;
    end
    return h;
  endfunction

  task automatic held_order_check(tb_frame f, longint t);
    string when_f = t_str(f.disp_ps);
    foreach (held_list[i]) begin
      tb_frame r = held_list[i];
      if (r == f || r.pushed || r.known_ps > t - STABLE_PS) continue;
      if (held_before(r, f))
        fail({
             $sformatf("held %s for %s pushed before ", kind_of(f), when_f),
             $sformatf("held %s for %s [T4]", kind_of(r), t_str(r.disp_ps))
             });
    end
    foreach (held_list[i]) begin
      tb_frame r = held_list[i];
      if (r != f && !r.pushed && r.known_ps <= t && r.disp_ps > f.disp_ps && r.is_pcf != f.is_pcf)
        if (f.is_pcf) cov_t4++;
      if (r != f && !r.pushed && r.known_ps <= t && r.disp_ps == f.disp_ps && !f.is_pcf && r.is_pcf)
        cov_tie++;
    end
    f.pushed = 1;
    f.push_ps = t;
    last_start_ps = t;
  endtask

  // the FIFO term of the projection over the cycles in which the start may have been decided:
  // the earliest for the guard check, the latest for the priority check
  function automatic longint fifo_term(km_rate_e r, bit latest);
    longint best = latest ? 0 : 64'h7fff_ffff_ffff_ffff;
    foreach (fill_t[i]) begin
      longint v = fill_t[i] + longint'(fill_v[i]) * word_ps(
          r
      ) + longint'(path_lat_ns(
          int'(r)
      )) * 1000;
      if (i < fill_t.size() - DECIDE_CYCLES) continue;
      if (latest ? (v > best) : (v < best)) best = v;
    end
    return best;
  endfunction

  // the FIFO term with the scheduler's rounded word time, latest over the age of its projection
  function automatic longint fifo_term_up(km_rate_e r);
    longint best = 0;
    foreach (fill_t[i]) begin
      longint v = fill_t[i] + longint'(fill_v[i]) * word_hi_ps(
          r
      ) + longint'(path_lat_ns(
          int'(r)
      )) * 1000;
      if (v > best) best = v;
    end
    return best;
  endfunction

  // bounds of the scheduler's projected start: the upper one with the 48 ns and the lane pad,
  // the lower one without them (the 48 ns may all be the age of its pipelined projection)
  function automatic longint start_up(km_rate_e r);
    return lmax(proj_up.free_ps, fifo_term_up(r) + PROJ_AGE_PS + lane_pad_ps(r));
  endfunction

  function automatic longint start_lo(km_rate_e r);
    return lmax(proj.free_ps, fifo_term(r, 0));
  endfunction

  // lateness as the scheduler counts it (units/sched.rst): start of frame, or the projected start
  // at the push, past dispatch + 16, 24, 64 ns; RESERVE and PREEMPT tt_late, SHUFFLE
  // shuffle_late. Surely when the start at the pins is; possibly when the upper bound of the
  // projection is, or the start within the 2 ns the done's whole-ns start leaves open
  task automatic late_expect(tb_frame f, longint ts, int a);
    longint bound = a == 0 ? 16000 : a == 1 ? 24000 : 64000;
    longint amb = 2000;
    bit shuf = f.mode == KM_TTM_SHUFFLE;
    if (ts > f.disp_ps + bound + amb) begin
      if (shuf) exp_shuf++;
      else exp_late++;
    end
    if (ts > f.disp_ps + bound - amb || f.proj_up_ps > f.disp_ps + bound) begin
      if (shuf) exp_shuf_hi++;
      else exp_late_hi++;
      tr("expect lateness");
    end
  endtask

  function automatic longint ceil_ns(longint ps);
    return ((ps + 999) / 1000) * 1000;
  endfunction

  // the FIFO term rounded up to the ns, the fill allowed one cycle older than now (an input
  // register ahead of the projection)
  function automatic longint fifo_ns_up(km_rate_e r);
    return ceil_ns(fifo_term_up(r)) + CYCLE_PS;
  endfunction

  function automatic longint start_ns_up(km_rate_e r);
    return lmax(proj_ns.free_ps, fifo_ns_up(r) + PROJ_AGE_PS + lane_pad_ps(r));
  endfunction

  function automatic longint armed_boundary_ps();
    return walk_first_ps + longint'(target_idx) * ccl_ps();
  endfunction

  // a TT pop for a dispatch at or before d still in flight: the held head waits for it
  function automatic bit tt_pending_before(longint d);
    foreach (insts[i])
    if (insts[i].state == 1 && insts[i].result == 0 && insts[i].d_ps <= d) return 1;
    return 0;
  endfunction

  // the guard a lower frame must end before: RESERVE, or for a restart the earliest dispatch of
  // any TT mode [T8]; every entry the walk may see (held, pending, entries not known to miss),
  // brought forward by the PCFs before it. PCFs have no guard of their own: they wait for the
  // frame on the line and carry the wait in their transparent clock.
  function automatic longint guard_all(bit restarted, longint t, km_rate_e r);
    longint g = NEVER_PS;
    if (!restarted) return next_guard_ps(t, r);
    foreach (insts[i])
    if (insts[i].d_ps > t && insts[i].result != 2) g = (insts[i].d_ps < g) ? insts[i].d_ps : g;
    foreach (held_list[i])
    if (!held_list[i].pushed && !held_list[i].is_pcf)
      g = (held_list[i].disp_ps < g) ? held_list[i].disp_ps : g;
    return pcf_adjust(g, r);
  endfunction

  // a lower frame from s to e (IFG included) either ends before the PREEMPT guard or can still
  // be cut in time for it; and ends before an armed commit's boundary. Margin m to spare.
  function automatic bit cut_and_boundary_ok(int len, longint s, longint e, longint t, longint m,
                                             km_rate_e r);
    longint g = pre_guard_ps(t, r);
    if (g != NEVER_PS && e + lane_pad_ps(r) + m > g && s + cut_need_ps(r, len) + m > g) return 0;
    if (bank.armed && e + m > armed_boundary_ps()) return 0;
    return 1;
  endfunction

  // held frames start only when due: projected start + margin >= dispatch, or for RESERVE once
  // no minimum frame fits before them; checked on the upper bound of the projection in whole ns,
  // as the scheduler keeps it (the fill term rounded up to the ns)
  task automatic held_due_check(tb_frame f, longint t);
    km_rate_e r = host_rate;
    longint   s = start_ns_up(r);
    longint   ahead = f.disp_ps - t;
    bit       due;
    due = s + due_margin_ps(r) + EARLY_TOL_PS >= f.disp_ps;
    if (!f.is_pcf && f.mode == KM_TTM_RESERVE)
      due = due || (s + dur_hi_ps(r, 0) + lane_pad_ps(r) + EARLY_TOL_PS > f.disp_ps);
    cov_pushes_checked++;
    if (ahead > max_push_lead_ps[int'(r)]) max_push_lead_ps[int'(r)] = ahead;
    if (!due)
      fail({
           $sformatf(
               "%s %s for %s pushed ",
               pick(
                   f.is_pcf, "PCF", f.mode.name()
               ),
               kind_of(
                   f
               ),
               t_str(
                   f.disp_ps
               )
           ),
           $sformatf("%0d ns ahead, not due: projected start at most %s", ahead / 1000, t_str(s)),
           $sformatf(" in whole ns (%s unrounded)", t_str(start_up(r)))
           });
  endtask

  task automatic held_projection(tb_frame f, int len);
    longint   s;
    km_rate_e r = host_rate;
    s = lmax(lmax(proj.free_ps, fifo_term(r, 0)), f.disp_ps);
    proj.free_ps = proj.free_after(s, r, len);
    s = lmax(lmax(proj_hi.free_ps, fifo_term(r, 1)), f.disp_ps);
    proj_hi.free_ps = proj_hi.free_after(s, r, len);
    s = lmax(start_up(r), f.disp_ps);
    proj_up.free_ps = s + ceil_ns(dur_hi_ps(r, len));  // line_free is kept in ns
    s = f.is_pcf ? f.launch_hi_ps : lmax(start_ns_up(r), f.disp_ps);
    proj_ns.free_ps = s + ceil_ns(dur_hi_ps(r, len));
    f.proj_up_ps = s;  // the latest start the scheduler may have projected at this push
    proj_owner = null;
  endtask

  // A PCF launches at max(dispatch, line_free + pad), line_free at most the upper projection
  // (rounded figures and ns, 48 ns, pad; an abort tail); one core cycle for the launch step.
  function automatic longint pcf_launch_up(km_rate_e r, longint d);
    longint free_up = lmax(proj_ns.free_ps, fifo_ns_up(r) + PROJ_AGE_PS);
    return lmax(d, free_up + lane_pad_ps(r)) + TOL_PS;
  endfunction

  // decision checks of a lower start: priority [held > RC0..RC3 > BE], BE not while paused
  task automatic lower_priority_checks(int qi, tb_frame f, longint t);
    tb_frame  h;
    longint   s;
    longint   guard;
    km_rate_e r = host_rate;
    if (qi == QI_BE && hist_all(paused_hist, t - 8000, t))
      fail($sformatf("BE frame (cell %0d) started while paused", f.head));
    h = held_head(t);
    // a PCF, SHUFFLE or PREEMPT head goes ahead of lower frames once due; reported once per frame
    if (h != null && (h.is_pcf || h.mode != KM_TTM_RESERVE) && !tt_pending_before(h.disp_ps)) begin
      s = start_lo(r);
      if (s + due_margin_ps(r) >= h.disp_ps + DUE_TOL_PS) begin
        if (!h.due_flagged)
          fail({
               $sformatf("lower frame of queue %0d started while ", qi),
               $sformatf(
                   "a %s held frame for %s was due ",
                   pick(
                       h.is_pcf, "PCF", h.mode.name()
                   ),
                   t_str(
                       h.disp_ps
                   )
               ),
               $sformatf("(projected start at least %s)", t_str(s))
               });
        h.due_flagged = 1;
        return;
      end
      cov_before_held++;
    end
    if (t - last_start_ps < PRIO_STABLE_PS) return;
    s = lmax(proj_hi.free_ps, fifo_term(r, 1));
    guard = next_guard_ps(t, r);
    for (int q = 0; q < qi; q++) begin
      tb_frame c;
      if (lq[q].size() == 0) continue;
      c = lq[q][0];
      if (c == f || c.restarted || c.last_head_ps > t - PRIO_STABLE_PS) continue;
      if (q == QI_BE && hist_any(paused_hist, t - PRIO_STABLE_PS, t, 1)) continue;
      if (regs.hol_timeout != 0 && t - c.first_head_ps > longint'(regs.hol_timeout) * 1000 - 1000000)
        continue;
      if (proj.free_after(
              s, r, c.len
          ) + PRIO_MARGIN_PS + 2 * lane_pad_ps(
              r
          ) <= guard && cut_and_boundary_ok(
              c.len,
              s + lane_pad_ps(
                  r
              ),
              proj.free_after(
                  s, r, c.len
              ) + lane_pad_ps(
                  r
              ),
              t,
              PRIO_MARGIN_PS,
              r
          ))
        fail({
             $sformatf(
                 "queue %0d (len %0d) started over queue %0d (len %0d, ", qi, f.len, q, c.len
             ),
             $sformatf("head %0d ns, never aborted), ", (t - c.last_head_ps) / 1000),
             $sformatf(
                 "which fits before %s: projected %s..%s",
                 t_str(
                     guard
                 ),
                 t_str(
                     s
                 ),
                 t_str(
                     proj.free_after(s, r, c.len)
                 )
             )
             });
    end
  endtask

  // a lower start, on the lower bound of the projection: no PREEMPT frame it would have to cut
  // at once, and nothing past an armed commit's boundary
  task automatic lower_start_checks(tb_lstart ls, longint s, km_rate_e r);
    foreach (held_list[i]) begin
      tb_frame h = held_list[i];
      if (h.pushed || h.is_pcf || h.mode != KM_TTM_PREEMPT || h.known_ps > ls.dec_ps - STABLE_PS)
        continue;
      if (ls.proj_free_ps > h.disp_ps && s + cut_need_lo_ps(r, ls.f.len) > h.disp_ps + TOL_PS)
        fail({
             $sformatf(
                 "lower frame (cell %0d, len %0d) decided at %s ",
                 ls.f.head,
                 ls.f.len,
                 t_str(
                     ls.dec_ps
                 )
             ),
             $sformatf(
                 "from %s could not be cut before the PREEMPT dispatch %s [T8]",
                 t_str(
                     s
                 ),
                 t_str(
                     h.disp_ps
                 )
             )
             });
    end
    if (ls.armed_b_ps < 0) return;
    if (ls.proj_free_ps > ls.armed_b_ps + TOL_PS)
      fail({
           $sformatf(
               "lower frame (cell %0d, len %0d) decided at %s while armed ",
               ls.f.head,
               ls.f.len,
               t_str(
                   ls.dec_ps
               )
           ),
           $sformatf(
               "projects free at %s, past the commit boundary %s",
               t_str(
                   ls.proj_free_ps
               ),
               t_str(
                   ls.armed_b_ps
               )
           )
           });
    else if (ls.proj_free_ps > ls.armed_b_ps - 2 * frame_ps(r, MAX_STORED)) cov_armed_starts++;
  endtask

  task automatic cmd_decide(km_rd_cmd_t c);
    longint t = now_ps;
    cmd_frame = null;
    cmd_ls = null;
    cmd_dec_ps = t;
    if (c.src == KM_SRC_TT) begin
      tb_frame f = cell_owner[c.head];
      if (f == null || !f.held || f.is_pcf || f.commanded || f.src != KM_SRC_TT) begin
        fail($sformatf("TT read command for cell %0d that is not a staged frame", c.head));
        return;
      end
      if (!c.hold || c.drop)
        fail($sformatf("TT read command with hold %0b drop %0b", c.hold, c.drop));
      held_due_check(f, t);
      held_order_check(f, t);
      held_projection(f, f.len);
      cmd_frame = f;
      last_tt_push = f;
      tr($sformatf("cmd TT cell %0d len %0d for %s", f.head, f.len, t_str(f.disp_ps)));
    end else if (c.src >= KM_SRC_RC0 && c.src <= KM_SRC_BE) begin
      int qi = int'(c.src) - int'(KM_SRC_RC0);
      tb_frame f;
      if (lq[qi].size() == 0) begin
        fail($sformatf("read command for empty queue %0d (drop %0b)", qi, c.drop));
        return;
      end
      f = lq[qi][0];
      cmd_frame = f;
      if (c.drop) begin
        longint age = t - f.first_head_ps;
        tr($sformatf("drop q%0d cell %0d", qi, f.head));
        if (regs.hol_timeout == 0) fail("drop command with HOL timeout off");
        else if (age < longint'(regs.hol_timeout) * 1000 - TOL_PS)
          fail($sformatf(
               "queue %0d head dropped after %0d ns as head, HOL timeout %0d ns [T8]",
               qi,
               age / 1000,
               regs.hol_timeout
               ));
      end else begin
        tb_lstart ls = new;
        longint   s;
        string    tag;
        string    free_s;
        km_rate_e r = host_rate;
        lower_priority_checks(qi, f, t);
        s = lmax(proj.free_ps, fifo_term(r, 0));
        ls.f = f;
        ls.dec_ps = t;
        ls.proj_free_ps = proj.free_after(s, r, f.len);
        ls.restarted = f.restarted;
        ls.aborted = 0;
        ls.uncertain = 0;
        ls.armed_b_ps = hist_all(armed_hist, t - 2 * DECIDE_CYCLES * 1000, t) ?
            armed_boundary_ps() : -1;
        lower_starts.push_back(ls);
        lower_start_checks(ls, s, r);
        tag = pick(f.restarted, " restart", "");
        free_s = t_str(ls.proj_free_ps);
        tr({
           $sformatf("cmd q%0d cell %0d len %0d fill %0d", qi, f.head, f.len, fill),
           $sformatf(" (window %s) proj %s..%s%s", t_str(fifo_term(r, 0)), t_str(s), free_s, tag)
           });
        proj.free_ps = ls.proj_free_ps;
        proj_hi.free_ps = proj_hi.free_after(lmax(proj_hi.free_ps, fifo_term(r, 1)), r, f.len);
        proj_up.free_ps = start_up(r) + ceil_ns(dur_hi_ps(r, f.len));  // line_free in ns
        proj_ns.free_ps = start_ns_up(r) + ceil_ns(dur_hi_ps(r, f.len));
        proj_owner = ls;
        last_start_ps = t;
        cmd_ls = ls;
        if (f.restarted) cov_restart++;
      end
    end else fail($sformatf("read command with source %0d", c.src));
  endtask

  task automatic cmd_accept(km_rd_cmd_t c);
    tb_job j;
    if (c.src == KM_SRC_TT) begin
      if (cmd_frame == null) return;
      cmd_frame.commanded = 1;
      j = new;
      j.f = cmd_frame;
      j.hold = c.hold;
    end else if (c.src >= KM_SRC_RC0 && c.src <= KM_SRC_BE) begin
      int qi = int'(c.src) - int'(KM_SRC_RC0);
      tb_frame f;
      if (lq[qi].size() == 0) return;
      f = lq[qi].pop_front();
      if (f != cmd_frame && cmd_ls != null) begin
        cmd_ls.uncertain = 1;
        cmd_ls.f = f;
      end
      if (lq[qi].size() > 0) begin
        tb_frame h = lq[qi][0];
        if (!h.ever_head) h.first_head_ps = now_ps;
        h.ever_head = 1;
        h.last_head_ps = now_ps;
      end
      if (c.drop) begin
        exp_hol++;
        cov_hol++;
        free_frame(f);
        return;
      end
      j = new;
      j.f = f;
      j.hold = c.hold;
      if (c.hold) fail($sformatf("lower read command with hold (queue %0d)", qi));
    end else return;
    j.beat = 0;
    j.wait_cycles = $urandom_range(3, 1);
    j.ls = cmd_ls;
    j.dec_ps = cmd_dec_ps;
    j.junk_rate = km_rate_e'($urandom_range(2, 0));
    jobs.push_back(j);
    mac_expect.push_back(j);
  endtask

  task automatic cmd_step();
    if (cmd_vld && !cmd_wait) cmd_decide(cmd);
    else if (cmd_vld && cmd != cmd_held) fail("read command changed while waiting");
    if (cmd_vld && cmd_rdy) begin
      cmd_accept(cmd);
      cmd_wait = 0;
    end else if (cmd_vld) begin
      cmd_wait = 1;
      cmd_held = cmd;
    end
    if (cmd_low_last) cmd_rdy <= (jobs.size() < 2);
    else cmd_rdy <= (jobs.size() < 2) && (($urandom % 100) < 85);
    cmd_low_last = !cmd_rdy;
  endtask

  // ---------------------------------------------------------------- buffer: reader
  task automatic reader_step();
    if (rd_vld && rd_rdy) begin
      tb_job j = jobs[0];
      j.beat++;
      if (j.beat == nbeats(j.f.len)) void'(jobs.pop_front());
    end
    if (rd_vld && !rd_rdy) return;  // held until taken
    rd_vld <= 1'b0;
    if (jobs.size() == 0) return;
    begin
      tb_job j = jobs[0];
      if (j.wait_cycles > 0) begin
        j.wait_cycles--;
        return;
      end
      if (j.beat > 0 && !rd_gap_last && ($urandom % 100) < 20) begin
        rd_gap_last = 1;
        return;
      end
      rd_gap_last = 0;
      begin
        km_beat_t b;
        km_txmeta_t m;
        int last = nbeats(j.f.len) - 1;
        b = '0;
        for (int i = 0; i < 8; i++)
        if (8 * j.beat + i < j.f.len) b.data[8*i+:8] = j.f.data[8*j.beat+i];
        b.sop = (j.beat == 0);
        b.eop = (j.beat == last);
        b.empty = b.eop ? 3'(8 * nbeats(j.f.len) - j.f.len) : 3'd0;
        m = '0;
        m.src = j.f.src;
        m.head = km_cell_t'(j.f.head);
        m.len = km_len_t'(j.f.len);
        m.vl = km_vl_idx_t'(j.f.vl);
        m.hold = j.hold;
        m.rate = j.junk_rate;  // the scheduler sets the rate
        rd_vld  <= 1'b1;
        rd_beat <= b;
        rd_meta <= m;
      end
    end
  endtask

  // ---------------------------------------------------------------- MAC model
  task automatic mb_push(int txid, byte kind, int adapter, int byte_no);
    mac_byte_t e;
    e.txid = txid;
    e.kind = kind;
    e.adapter = adapter;
    e.byte_no = byte_no;
    mb.push_back(e);
    mb_cnt[adapter]++;
  endtask

  task automatic mac_abort();
    tb_tx tx = mac_cur;
    mac_byte_t keep[$];
    if (abort_last) fail("abort longer than one cycle");
    if (tx == null || tx.tail_pushed) begin
      abort_ignored++;
      return;
    end
    if (tx.held) begin
      fail($sformatf("abort during a held %s frame", kind_of(tx.f)));
      return;
    end
    foreach (mb[i]) begin
      if (mb[i].txid == tx.id && (mb[i].byte_no >= PREAMBLE_BYTES || mb[i].kind == K_IDLE))
        mb_cnt[mb[i].adapter]--;
      else keep.push_back(mb[i]);
    end
    mb = keep;
    mb_push(tx.id, K_LAST, int'(tx.rate), PREAMBLE_BYTES + tx.bytes_in);  // /E/
    for (int i = 0; i < IFG_BYTES; i++) mb_push(tx.id, K_IDLE, int'(tx.rate), -1);
    tx.aborted = 1;
    cov_abort++;
    tr($sformatf("abort cell %0d after %0d bytes", tx.f.head, tx.bytes_in));
    if (mac_in_beats) begin
      mac_discard  = 1;
      mac_in_beats = 0;
    end
    if (tx.ls != null) begin
      tx.ls.aborted = 1;
      foreach (lower_starts[i])
      if (lower_starts[i].dec_ps > tx.ls.dec_ps) lower_starts[i].uncertain = 1;
      if (proj_owner == tx.ls) begin
        // line_free moves to line_now + tail
        proj.free_ps = fifo_term(tx.rate, 0) + abort_tail_lo_ps(tx.rate);
        proj_hi.free_ps = fifo_term(tx.rate, 1) + abort_tail_ps(tx.rate);
        proj_up.free_ps = fifo_term_up(tx.rate) + PROJ_AGE_PS + lane_pad_ps(tx.rate) +
            abort_tail_ps(tx.rate) + TOL_PS;
        proj_ns.free_ps = fifo_ns_up(tx.rate) + PROJ_AGE_PS + lane_pad_ps(tx.rate) +
            abort_tail_ps(tx.rate) + TOL_PS;
      end
    end
  endtask

  function automatic bit rate_allowed(longint a, longint b, km_rate_e r);
    return hist_any(rate_hist, a, b, int'(r));
  endfunction

  task automatic mac_first(km_beat_t b, km_txmeta_t m);
    tb_frame f = null;
    if (!b.sop || m.src != KM_SRC_PCF) return;
    foreach (held_list[i])
      if (held_list[i].is_pcf && !held_list[i].pushed && (f == null || held_list[i].disp_ps < f.disp_ps))
        f = held_list[i];
    if (f == null) begin
      fail("PCF frame with no PCF slot held");
      return;
    end
    held_due_check(f, now_ps);
    held_order_check(f, now_ps);
    // bounds of max(dispatch, line_free + pad): the earliest projection has no 48 ns or rounding
    f.launch_lo_ps = lmax(f.disp_ps, proj.free_ps + lane_pad_ps(host_rate));
    f.launch_hi_ps = pcf_launch_up(host_rate, f.disp_ps);
    tr({"PCF bound ", t_str(f.launch_hi_ps), ", line free at most ", t_str(proj_ns.free_ps)});
    held_projection(f, PCF_BYTES - 4);
    pcf_ident = f;
    tr($sformatf("PCF for %s", t_str(f.disp_ps)));
  endtask

  // The PRE chunk of a held frame forms at its sop; the registered report reaches the scheduler
  // the cycle after. Its line start against dispatch follows from the lane: a lane-4 /S/ leaves
  // 3.2 ns after the word's edge and its step is 3 ns earlier, less what the report missed.
  task automatic lane_report(tb_tx tx);
    int a = int'(tx.rate);
    longint comp_ps = longint'(launch_comp_ns(a)) * 1000;
    longint launch_lo = tx.f.is_pcf ? lmax(tx.f.launch_lo_ps, tx.f.disp_ps) : tx.f.disp_ps;
    longint launch_hi = tx.f.is_pcf ? lmax(tx.f.launch_hi_ps, tx.f.disp_ps) : tx.f.disp_ps;
    sop_report = 1;
    sop_report_lane4 = tx.lane4;
    tx.report_ps = now_ps + CYCLE_PS;
    if (!tx.lane4) return;
    tx.shift_lo_ps = LANE4_SOP_PS - LANE4_STEP_PS +
        lane4_missed_ps(tx.report_ps, launch_hi - comp_ps - LANE4_STEP_PS);
    tx.shift_hi_ps = LANE4_SOP_PS - LANE4_STEP_PS +
        lane4_missed_ps(tx.report_ps, launch_lo - comp_ps - LANE4_STEP_PS);
    if (tx.shift_hi_ps > LANE4_SOP_PS - LANE4_STEP_PS) cov_lane4_late_report++;
    tr($sformatf("lane-4 /S/ for %s, reported at %s", t_str(tx.f.disp_ps), t_str(tx.report_ps)));
  endtask

  task automatic mac_accept(km_beat_t b, km_txmeta_t m);
    tb_tx tx;
    int   n;
    if (mac_discard) begin
      if (!b.sop) begin
        if (b.eop) mac_discard = 0;
        return;
      end
      mac_discard = 0;
    end
    if (b.sop) begin
      if (mac_in_beats) fail("sop inside a frame at the MAC");
      tx = new(next_txid++);
      if (m.src == KM_SRC_PCF) begin
        if (pcf_ident == null) begin
          mac_discard = !b.eop;
          return;
        end
        tx.f = pcf_ident;
        tx.dec_ps = pcf_ident.push_ps;
        pcf_ident = null;
        if (m.len != PCF_BYTES - 4 || !m.hold)
          fail($sformatf("PCF meta len %0d hold %0b", m.len, m.hold));
        cov_pcf++;
        if (tx.f.cs_slot) cov_cs++;
      end else begin
        tb_job j;
        if (mac_expect.size() == 0) begin
          fail($sformatf(
               "frame (source %0d, cell %0d) at the MAC with no read command", m.src, m.head));
          mac_discard = !b.eop;
          return;
        end
        j = mac_expect.pop_front();
        if (m.src != j.f.src || m.head != km_cell_t'(j.f.head) || m.len != km_len_t'(j.f.len) ||
            m.vl != km_vl_idx_t'(j.f.vl) || m.hold != j.hold)
          fail({
               $sformatf(
                   "MAC meta src %0d cell %0d len %0d vl %0d hold %0b, ",
                   m.src,
                   m.head,
                   m.len,
                   m.vl,
                   m.hold
               ),
               $sformatf("expected %0d %0d %0d %0d %0b", j.f.src, j.f.head, j.f.len, j.f.vl, j.hold)
               });
        tx.f = j.f;
        tx.ls = j.ls;
        tx.dec_ps = j.dec_ps;
      end
      if (!rate_allowed(tx.dec_ps - 8000, now_ps, m.rate))
        fail($sformatf(
             "meta.rate %s not the port rate between decision and start", rate_name(m.rate)));
      if (int'(m.rate) != mac_tag) cov_rate_change++;
      tx.rate = m.rate;
      tx.held = m.hold;
      // /S/ lane at 10G: 0 or 4 as the deficit idle count leaves it, drawn here; lane 0 after a
      // rate change (units/mac.rst)
      tx.lane4 = tx.held && m.rate == KM_RATE_10G && mac_tag == int'(KM_RATE_10G) &&
          ($urandom % 2 == 1);
      mac_tag = int'(m.rate);
      txs[tx.id] = tx;
      mac_cur = tx;
      mac_in_beats = 1;
      if (tx.held) begin
        held_push_q[mac_tag].push_back(tx.id);
        held_pushed[mac_tag]++;
        lane_report(tx);
      end
      mb_push(tx.id, K_FIRST, mac_tag, 0);
      for (int i = 1; i < PREAMBLE_BYTES; i++) mb_push(tx.id, K_DATA, mac_tag, i);
    end else if (!mac_in_beats) begin
      fail("beat outside a frame at the MAC");
      return;
    end
    tx = mac_cur;
    n  = b.eop ? 8 - int'(b.empty) : 8;
    for (int i = 0; i < n; i++) begin
      byte unsigned v = b.data[8*i+:8];
      if (tx.bytes_in >= tx.f.len) begin
        fail($sformatf("frame cell %0d longer than its %0d bytes", tx.f.head, tx.f.len));
        break;
      end
      if (tx.f.is_pcf && tx.bytes_in >= PCF_TC_BYTE && tx.bytes_in < PCF_TC_BYTE + 8) begin
        tx.pcf_tc = {tx.pcf_tc[55:0], v};  // checked at the line start against the wait
      end else if (v != tx.f.data[tx.bytes_in]) begin
        string what = pick(tx.f.is_pcf, "PCF", "frame");
        fail($sformatf(
             "%s byte %0d is %02x, expected %02x", what, tx.bytes_in, v, tx.f.data[tx.bytes_in]));
      end
      mb_push(tx.id, K_DATA, int'(tx.rate), PREAMBLE_BYTES + tx.bytes_in);
      tx.bytes_in++;
    end
    if (b.eop) begin
      int pad = (tx.bytes_in < MIN_PADDED) ? MIN_PADDED - tx.bytes_in : 0;
      // the line may start before the MAC has the transparent clock bytes
      if (tx.f.is_pcf && tx.started && tx.held) pcf_tc_check(tx, tx.start_ps);
      if (tx.bytes_in != tx.f.len)
        fail($sformatf(
             "frame cell %0d ended after %0d of %0d bytes", tx.f.head, tx.bytes_in, tx.f.len));
      for (int i = 0; i < pad + 3; i++)
      mb_push(tx.id, K_DATA, int'(tx.rate), PREAMBLE_BYTES + tx.bytes_in + i);
      mb_push(tx.id, K_LAST, int'(tx.rate), PREAMBLE_BYTES + tx.bytes_in + pad + 3);
      for (int i = 0; i < IFG_BYTES; i++) mb_push(tx.id, K_IDLE, int'(tx.rate), -1);
      mac_in_beats = 0;
    end
  endtask

  // one word a cycle into the adapter FIFO while it has room
  task automatic mac_push();
    int a;
    int n = 0;
    if (mb.size() == 0) return;
    a = mb[0].adapter;
    while (n < 8 && mb.size() > 0 && mb[0].adapter == a && phy_q[a].size() < fifo_cap(
        a
    )) begin
      mac_byte_t e = mb.pop_front();
      phy_byte_t p;
      mb_cnt[a]--;
      p.txid = e.txid;
      p.kind = e.kind;
      p.tav  = now_ps + phy_lat_ps(a);
      phy_q[a].push_back(p);
      if (e.kind == K_LAST) begin
        tb_tx tx = txs[e.txid];
        tx.tail_pushed = 1;
        done_q.push_back(tx);
      end
      n++;
    end
  endtask

  task automatic mac_step();
    sop_report = 0;
    sop_report_lane4 = 0;
    if (txm_abort) mac_abort();
    abort_last = txm_abort;
    if (txm_vld && !txm_wait) mac_first(txm_beat, txm_meta);
    else if (txm_vld && (txm_beat != txm_beat_held || txm_meta != txm_meta_held))
      fail("MAC beat changed while waiting");
    if (txm_vld && txm_rdy) begin
      mac_accept(txm_beat, txm_meta);
      txm_wait = 0;
    end else if (txm_vld) begin
      txm_wait = 1;
      txm_beat_held = txm_beat;
      txm_meta_held = txm_meta;
    end
    held_sop  <= sop_report;
    sop_lane4 <= sop_report_lane4;
    mac_push();
    done_vld <= 1'b0;
    if (done_q.size() > 0) begin
      tb_tx tx = done_q.pop_front();
      km_txdone_t d;
      d = '0;
      d.aborted = tx.aborted;
      d.src = tx.f.is_pcf ? KM_SRC_PCF : tx.f.src;
      d.head = tx.f.is_pcf ? '0 : km_cell_t'(tx.f.head);
      d.len = km_len_t'(tx.f.is_pcf ? PCF_BYTES - 4 : tx.f.len);
      d.start_ns = km_ns_t'((tx.start_ps + 999) / 1000);  // start of frame at the PHY interface
      done_vld <= 1'b1;
      done <= d;
      if (mac_cur == tx) mac_cur = null;
      if (!tx.f.is_pcf) begin
        if (tx.aborted && tx.f.src != KM_SRC_TT) begin
          int qi = int'(tx.f.src) - int'(KM_SRC_RC0);
          tx.f.restarted = 1;
          tx.f.last_head_ps = now_ps;
          lq[qi].push_front(tx.f);  // requeued at the head
        end else free_frame(tx.f);
      end
    end
    if (mac_discard) txm_rdy <= 1'b1;  // the MAC discards an aborted frame's rest at a beat a cycle
    else if (mac_stall_last) txm_rdy <= (mb.size() < MAC_BUF_BYTES);
    else txm_rdy <= (mb.size() < MAC_BUF_BYTES) && (($urandom % 100) < 85);
    mac_stall_last = !txm_rdy;
    paused <= paused_ctl;
  endtask

  // ---------------------------------------------------------------- PHY model
  task automatic launch_pair(tb_tx tx, longint st, int a);
    longint want = tx.f.disp_ps - longint'(launch_comp_ns(a)) * 1000 -
        (tx.lane4 ? LANE4_STEP_PS : 0);
    tx.rel_known = 1;
    tx.step_ps = st;
    tx.rel_ps = st + longint'(launch_comp_ns(a)) * 1000;
    if (st < want - TOL_PS)
      fail({
           pick(tx.lane4, "lane-4 ", ""),
           $sformatf("launch step of %s for %s ", kind_of(tx.f), t_str(tx.f.disp_ps)),
           $sformatf("at %s, %0d ns early [T1]", t_str(st), (want - st) / 1000)
           });
  endtask

  task automatic guard_check(tb_tx tx);
    tb_frame f = tx.f;
    foreach (lower_starts[i]) begin
      tb_lstart ls = lower_starts[i];
      bit guard;
      if (ls.dec_ps >= f.push_ps || ls.aborted || ls.uncertain) continue;
      guard = !f.is_pcf && (f.mode == KM_TTM_RESERVE || ls.restarted);
      if (!guard) continue;
      if (f.is_pcf && ls.dec_ps <= f.accept_ps) continue;
      if (ls.proj_free_ps <= f.disp_ps &&
          f.disp_ps - ls.proj_free_ps < min_guard_slack_ps[int'(tx.rate)])
        min_guard_slack_ps[int'(tx.rate)] = f.disp_ps - ls.proj_free_ps;
      if (ls.proj_free_ps > f.disp_ps) begin
        string who = pick(ls.restarted, "restarted ", "");
        string what = pick(f.is_pcf, "PCF", f.mode.name());
        string ref_id = pick(ls.restarted, "T8", "T2");
        fail({
             $sformatf("%slower frame (cell %0d, len %0d) ", who, ls.f.head, ls.f.len),
             $sformatf(
                 "decided at %s projects free at %s, ", t_str(ls.dec_ps), t_str(ls.proj_free_ps)
             ),
             $sformatf("past %s dispatch %s [%s]", what, t_str(f.disp_ps), ref_id)
             });
      end
    end
  endtask

  // the wait from the slot's dispatch time to the line start is added to its transparent clock;
  // a lane-4 start is later than the launch by what its lane leaves (lane_report)
  task automatic pcf_tc_check(tb_tx tx, longint ts);
    longint wait_ps = lmax(ts - tx.f.disp_ps, 0);
    longint wait_lo_ps = lmax(ts - tx.shift_hi_ps - tx.f.disp_ps, 0);
    longint wait_hi_ps = lmax(ts - tx.shift_lo_ps - tx.f.disp_ps, 0);
    longint added = longint'(tx.pcf_tc - tx.f.fields.tc);  // ns x 2^16, modulo 2^64
    longint added_ps = (added * 1000) >>> 16;
    longint err = (added_ps > wait_hi_ps) ? added_ps - wait_hi_ps :
        (added_ps < wait_lo_ps) ? wait_lo_ps - added_ps : 0;
    if (err > max_pcf_tc_err_ps) max_pcf_tc_err_ps = err;
    if (err > PCF_TC_TOL_PS)
      fail({
           $sformatf(
               "PCF for %s started %0d ps after its dispatch, ", t_str(tx.f.disp_ps), wait_ps
           ),
           $sformatf("its transparent clock grew by %0d ps", added_ps)
           });
  endtask

  // A late PCF starts between the later of the real line end and the lower bound of its projected
  // launch, and the upper bound; its transparent clock carries start - dispatch (pcf_tc_check).
  task automatic pcf_late_check(tb_tx tx, tb_tx pred, longint ts, longint free_at, int a);
    tb_frame f = tx.f;
    longint  d = f.disp_ps;
    longint  lo = lmax(f.launch_lo_ps + tx.shift_lo_ps, free_at);
    longint  hi = f.launch_hi_ps + tx.shift_hi_ps;
    if (ts - lmax(d, free_at) > max_pcf_wait_ps[a]) max_pcf_wait_ps[a] = ts - lmax(d, free_at);
    if (hi - ts < min_pcf_slack_ps[a]) min_pcf_slack_ps[a] = hi - ts;
    if (ts - f.launch_lo_ps < min_pcf_lo_slack_ps[a]) min_pcf_lo_slack_ps[a] = ts - f.launch_lo_ps;
    if (f.launch_lo_ps > lmax(d, free_at) + TOL_PS) cov_pcf_proj++;
    if (ts < lo - TOL_PS)
      fail({
           $sformatf("PCF for %s started at %s, before the line was free ", t_str(d), t_str(ts)),
           " (",
           t_str(free_at),
           ") or its earliest projected launch ",
           t_str(f.launch_lo_ps),
           " [T2]"
           });
    if (ts > hi)
      fail({
           $sformatf("PCF for %s started at %s, past its projected launch ", t_str(d), t_str(ts)),
           $sformatf(
               "%s (line free %s, pushed %s) [T2]", t_str(hi), t_str(free_at), t_str(f.push_ps)
           )
           });
    if (pred != null && !pred.held && free_at > d + TOL_PS) begin
      // no guard: it waits only for a lower frame already on the line when it was due
      if (pred.start_ps > d)
        fail({
             $sformatf("PCF for %s waited for lower frame cell %0d ", t_str(d), pred.f.head),
             $sformatf("that started after its dispatch, at %s", t_str(pred.start_ps))
             });
      cov_pcf_wait++;
    end
  endtask

  task automatic wire_start(tb_tx tx, longint ts, int a);
    string src_s = pick(tx.f.is_pcf, "PCF", tx.f.src.name());
    tb_tx pred = last_wire[a];
    tb_frame f = tx.f;
    longint d;
    longint free_at;
    tx.started   = 1;
    tx.start_ps  = ts;
    last_wire[a] = tx;
    frames_on_wire++;
    tr({
       $sformatf("wire %0d: %s cell %0d len %0d", a, src_s, tx.f.head, tx.f.len),
       pick(tx.held, {" for ", t_str(tx.f.disp_ps)}, "")
       });
    if (!tx.held) return;
    d = f.disp_ps;
    free_at = (pred != null) ? pred.end_ps + ifg_ps(km_rate_e'(a)) : 0;
    if (f.is_pcf && tx.bytes_in >= PCF_TC_BYTE + 8) pcf_tc_check(tx, ts);
    if (d < last_held_d[a])
      fail($sformatf("held frame for %s left after one for %s", t_str(d), t_str(last_held_d[a])));
    last_held_d[a] = d;
    if (!tm.sync_ok) cov_nosync_launch++;
    if (!f.is_pcf) late_expect(f, ts, a);
    if (tx.shift_hi_ps > LANE4_SOP_PS - LANE4_STEP_PS && tx.rel_known && tx.step_ps >= tx.report_ps)
      cov_lane4_step_at_report++;
    if (ts < d + tx.shift_lo_ps - TOL_PS) begin
      fail({
           pick(tx.lane4, "lane-4 ", ""),
           $sformatf("%s for %s started %0d ps early", kind_of(f), t_str(d), d + tx.shift_lo_ps - ts)
           });
    end else if (ts <= d + tx.shift_hi_ps + TOL_PS) begin
      // distance from the window the lane allows
      longint err = (ts > d + tx.shift_hi_ps) ? ts - d - tx.shift_hi_ps :
          (ts < d + tx.shift_lo_ps) ? d + tx.shift_lo_ps - ts : 0;
      cov_held_on_time[a]++;
      if (tx.lane4 && tx.shift_hi_ps == LANE4_SOP_PS - LANE4_STEP_PS) begin
        cov_lane4_on_time++;
        if (err > max_lane4_err_ps) max_lane4_err_ps = err;
      end else if (!tx.lane4) begin
        if (a == int'(KM_RATE_10G)) cov_lane0_on_time++;
        if (err > max_start_err_ps[a]) max_start_err_ps[a] = err;
      end
      if (!f.is_pcf && f.mode == KM_TTM_PREEMPT) cov_preempt_on_time++;
      if (!f.is_pcf && f.mode == KM_TTM_PREEMPT && pred != null && pred.aborted)
        cov_after_abort[a]++;
    end else if (f.is_pcf) begin
      pcf_late_check(tx, pred, ts, free_at, a);
    end else begin
      string what = {pick(tx.lane4, "lane-4 ", ""), $sformatf("%s TT", f.mode.name())};
      string step = tx.rel_known ? t_str(tx.step_ps) : "none";
      string ref_id = "";
      if (pred != null)
        ref_id = $sformatf(
            "%s [%s]",
            pick(
                pred.aborted, "aborted too late", "not aborted"
            ),
            pick(
                f.mode == KM_TTM_PREEMPT, "T8", "T2"
            )
        );
      if (free_at <= d + tx.shift_hi_ps + TOL_PS)
        fail({
             $sformatf("%s for %s started %0d ps late", what, t_str(d), ts - d),
             $sformatf(" with the line free (pushed %s, step %s)", t_str(f.push_ps), step),
             pick(tx.lane4, {", reported ", t_str(tx.report_ps)}, "")
             });
      else if (pred.held) begin
        if (!f.is_pcf) cov_late++;
      end else if (f.mode == KM_TTM_SHUFFLE) begin
        // the frame it follows must be the one on the line at its dispatch time
        if (pred.start_ps > d)
          fail({
               $sformatf(
                   "SHUFFLE TT for %s waited for lower frame cell %0d ", t_str(d), pred.f.head
               ),
               $sformatf("that started after its dispatch, at %s", t_str(pred.start_ps))
               });
        cov_shuffle_late++;
      end else
        fail({
             $sformatf("%s for %s started %0d ns late ", what, t_str(d), (ts - d) / 1000),
             $sformatf("behind lower frame cell %0d (len %0d, %s)", pred.f.head, pred.f.len, ref_id)
             });
      if (ts > lmax(d, free_at) + follow_ps(a))
        fail({
             $sformatf("%s for %s did not follow the frame on the line: ", what, t_str(d)),
             $sformatf("free %s, started %s", t_str(free_at), t_str(ts))
             });
    end
    guard_check(tx);
    foreach (held_list[i])
      if (held_list[i] == f) begin
        held_list.delete(i);
        break;
      end
  endtask

  // a lower frame decided while a commit was armed is off the line, IFG included, at the boundary
  task automatic armed_wire_check(tb_tx tx, int a);
    longint over = tx.end_ps + ifg_ps(km_rate_e'(a)) - tx.ls.armed_b_ps;
    if (over > armed_end_ps) armed_end_ps = over;
    if (over > TOL_PS)
      fail({
           $sformatf("lower frame (cell %0d, len %0d) decided while armed ", tx.f.head, tx.f.len),
           $sformatf(
               "ends with its IFG at %s, past the commit boundary %s",
               t_str(
                   tx.end_ps + ifg_ps(km_rate_e'(a))
               ),
               t_str(
                   tx.ls.armed_b_ps
               )
           )
           });
  endtask

  task automatic line_step(int a);
    longint bt = byte_ps(km_rate_e'(a));
    while (phy_q[a].size() > 0) begin
      phy_byte_t e = phy_q[a][0];
      tb_tx tx = txs[e.txid];
      longint tav = e.tav;
      longint ts;
      if (e.kind == K_FIRST && tx.held) begin
        if (!tx.rel_known) break;
        if (tx.rel_ps > tav) tav = tx.rel_ps;
        if (tx.lane4) tav += LANE4_SOP_PS;  // lanes 0-3 of the released word are idle
      end
      if (in_frame[a] && tav > cursor[a] && !tx.underrun) begin
        tx.underrun = 1;
        fail($sformatf("PHY underrun in frame cell %0d at %s", tx.f.head, t_str(cursor[a])));
      end
      ts = lmax(cursor[a], tav);
      if (ts >= now_ps) break;
      void'(phy_q[a].pop_front());
      cursor[a] = ts + bt;
      if (e.kind == K_FIRST) begin
        in_frame[a] = 1;
        wire_start(tx, ts, a);
      end else if (e.kind == K_LAST) begin
        in_frame[a] = 0;
        tx.ended = 1;
        tx.end_ps = ts + bt;
        if (tx.ls != null && tx.ls.armed_b_ps >= 0 && !tx.aborted) armed_wire_check(tx, a);
        txs.delete(e.txid);
      end
    end
  endtask

  task automatic phy_step();
    for (int a = 0; a < NUM_ADAPTER; a++) begin
      logic [LAUNCH_W-1:0] g = launch_gray[a];
      if (g != gray_prev[a]) begin
        int diff = (gray_to_bin(g) - gray_to_bin(gray_prev[a])) & ((1 << LAUNCH_W) - 1);
        if ($countones(g ^ gray_prev[a]) != 1 || diff != 1)
          fail($sformatf("launch count %0d went %b -> %b", a, gray_prev[a], g));
        step_q[a].push_back(now_ps);
        tr($sformatf("launch step adapter %0d", a));
        steps[a]++;
        gray_prev[a] = g;
      end
      while (step_q[a].size() > 0 && held_push_q[a].size() > 0) begin
        int id = held_push_q[a].pop_front();
        launch_pair(txs[id], step_q[a].pop_front(), a);
      end
      line_step(a);
    end
    begin
      int bytes = phy_q[mac_tag].size() + mb_cnt[mac_tag];
      int words = (bytes + 7) / 8;
      fill <= FIFO_FILL_W'((words > 31) ? 31 : words);
    end
  endtask

  // ---------------------------------------------------------------- sync engine side
  function automatic bit pcf_clear_of_tt(longint d);
    longint span = 2 * (frame_ps(host_rate, tt_len_max) + frame_ps(host_rate, 60)) + 1000000;
    foreach (insts[i]) if (insts[i].d_ps > d - span && insts[i].d_ps < d + span) return 0;
    foreach (held_list[i])
    if (held_list[i].disp_ps > d - span && held_list[i].disp_ps < d + span) return 0;
    foreach (slot_pending[i])
    if (slot_pending[i].disp_ps > d - span && slot_pending[i].disp_ps < d + span) return 0;
    return 1;
  endfunction

  task automatic offer_slot(longint d_ps, logic [3:0] pcf_type, logic [31:0] ic, bit cs);
    tb_frame f = new(next_fid++);
    byte unsigned b[PCF_BYTES-4];
    f.src = KM_SRC_PCF;
    f.is_pcf = 1;
    f.held = 1;
    f.cs_slot = cs;
    f.len = PCF_BYTES - 4;
    f.disp_ps = d_ps;
    f.fields.ic = ic;
    f.fields.membership = $urandom;
    f.fields.prio = 8'($urandom);
    f.fields.domain = regs.sync_domain;
    f.fields.pcf_type = pcf_type;
    f.fields.tc = {$urandom, $urandom};
    pcf_bytes(regs, f.fields, b);
    f.data = new[PCF_BYTES - 4];
    foreach (b[i]) f.data[i] = b[i];
    slot_pending.push_back(f);
  endtask

  task automatic slot_step();
    if (slot_vld && slot_rdy && slot_pending.size() > 0) begin
      tb_frame f = slot_pending.pop_front();
      f.accept_ps = now_ps;
      f.known_ps  = now_ps;
      if (f.disp_ps - now_ps < longint'(regs.lead) * 500) f.slot_late = 1;
      held_list.push_back(f);
      tr($sformatf("slot accepted for %s", t_str(f.disp_ps)));
    end
    if (slots_en && tm.ic_pulse && sync_ok_ctl)
      offer_slot((longint'(tm.ic_start) + longint'(regs.ic_dur) + sm_dispatch_ns) * 1000, PCF_IN,
                 tm.ic_num + 1, 0);
    if (cs_req) begin
      longint d = lmax(now_ps + longint'(regs.lead) * 1000, longint'(line_free) * 1000) + 200000;
      longint busy_ps = now_ps;
      longint bound;
      cs_req = 0;
      // the line is never busy past the last held frame and two long frames
      foreach (held_list[i]) busy_ps = lmax(busy_ps, held_list[i].disp_ps);
      bound = busy_ps + longint'(regs.lead) * 1000 + 2 * frame_ps(host_rate, MAX_STORED) + 1000000;
      if (longint'(line_free) * 1000 > bound) begin
        fail({
             "sch_sync_line_free_o ",
             t_str(longint'(line_free) * 1000),
             " is past any frame on the line (bound ",
             t_str(bound),
             ")"
             });
        d = now_ps + longint'(regs.lead) * 1000 + 200000;
      end
      for (int k = 0; k < 40 && !pcf_clear_of_tt(d); k++) d += 500000;
      if (pcf_clear_of_tt(d)) offer_slot(d, 4'($urandom_range(3, 2)), tm.ic_num, 1);
      tr($sformatf("CS slot for %s, line_free %s", t_str(d), t_str(longint'(line_free) * 1000)));
    end
    slot_vld <= (slot_pending.size() > 0);
    if (slot_pending.size() > 0) begin
      km_pcf_slot_t s;
      s.dispatch_ns = km_ns_t'(slot_pending[0].disp_ps / 1000);
      s.f = slot_pending[0].fields;
      slot <= s;
    end
  endtask

  // ---------------------------------------------------------------- traffic
  task automatic traffic_step();
    if (ring_flush_req) begin
      ring_flush_req = 0;
      foreach (ring[v]) while (ring[v].size() > 0) free_frame(ring[v].pop_front());
    end
    if (traffic_on)
      for (int qi = 0; qi < NUM_Q; qi++)
        if (($urandom % 1000) < arr_permille[qi] && lq[qi].size() < max_depth &&
            free_cells.size() > 32) begin
          tb_frame f = new_frame(
              km_src_e'(int'(KM_SRC_RC0) + qi),
              lower_len(
                  qi
              ),
              (qi == QI_BE) ? 0 : int'($urandom_range(
                  NUM_VL - 1, 0))
          );
          if (lq[qi].size() == 0) begin
            f.ever_head = 1;
            f.first_head_ps = now_ps;
            f.last_head_ps = now_ps;
          end
          lq[qi].push_back(f);
          if (qi == QI_BE && paused_ctl) cov_be_paused++;
        end
    foreach (insts[i]) begin
      tb_inst ins = insts[i];
      if (ins.filled || ins.fill_ps > now_ps) continue;
      ins.filled = 1;
      if (traffic_on && ($urandom % 100) < tt_fill_pct && ring[ins.vl].size() < TT_RING &&
          free_cells.size() > 8)
        ring[ins.vl].push_back(new_frame(KM_SRC_TT, rand_len(VL_PAD_BYTES + 1, tt_len_max), ins.vl
                               ));
    end
  endtask

  task automatic drive_qhead();
    km_qhead_t [4:0] q;
    for (int i = 0; i < NUM_Q; i++) begin
      q[i].vld = (lq[i].size() > 0);
      q[i].len = (lq[i].size() > 0) ? km_len_t'(lq[i][0].len) : '0;
    end
    qhead <= q;
  endtask

  task automatic evt_step();
    km_port_evt_t other;
    other = evt;
    other.hol_drop = 1'b0;
    other.tt_empty = 1'b0;
    other.tt_late = 1'b0;
    other.shuffle_late = 1'b0;
    if (other != '0) fail("event fields not owned by the scheduler are set");
    if (evt.shuffle_late) begin
      dut_shuf++;
      tr("event shuffle_late");
    end
    if (evt.tt_empty) dut_empty++;
    if (evt.hol_drop) dut_hol++;
    if (evt.tt_late) begin
      dut_late++;
      tr("event tt_late");
    end
    if (evt.tt_empty) tr("event tt_empty");
    if (evt.hol_drop) tr("event hol_drop");
  endtask

  // a head older than the HOL timeout plus the longest wait for a decision is overdue [T8]
  task automatic hol_step();
    longint slack;
    if (regs.hol_timeout == 0) return;
    slack = 2 * frame_ps(host_rate, MAX_STORED) + longint'(regs.lead) * 1000 + 5000000;
    for (int qi = 0; qi < NUM_Q; qi++) begin
      tb_frame h;
      if (lq[qi].size() == 0) continue;
      h = lq[qi][0];
      if (!h.hol_flagged && now_ps - h.last_head_ps > longint'(regs.hol_timeout) * 1000 + slack) begin
        h.hol_flagged = 1;
        fail($sformatf(
             "queue %0d head (len %0d) not started or dropped %0d us as head [T8]",
             qi,
             h.len,
             (now_ps - h.last_head_ps) / 1000000
             ));
      end
    end
  endtask

  // no edge of h in (a, b]
  function automatic bit hist_const(ref edge_t h[$], input longint a, input longint b);
    foreach (h[i]) if (h[i].t > a && h[i].t <= b) return 0;
    return 1;
  endfunction

  // Work conservation: an idle scheduler leaves no lower head waiting that fits for certain
  // (upper projection, every entry the walk may see, FIT_MARGIN_PS to spare) while no held
  // frame may be due, so the line never idles for a held frame that is not due.
  task automatic stall_step();
    km_rate_e r = host_rate;
    tb_frame  cand = null;
    int       cand_q = -1;
    longint   s = start_up(r);
    longint   e = 0;
    longint   g = 0;
    bit       idle;
    idle = !cmd_vld && jobs.size() == 0 && mac_expect.size() == 0 && !txm_vld && !mac_in_beats &&
        hist_all(run_hist, now_ps - STALL_PS, now_ps) &&
        hist_const(rate_hist, now_ps - STALL_PS, now_ps);
    if (idle)
      foreach (held_list[i]) begin
        tb_frame h = held_list[i];
        longint need = (!h.is_pcf && h.mode == KM_TTM_RESERVE) ? dur_hi_ps(
            r, 0
        ) + lane_pad_ps(
            r
        ) : due_margin_ps(
            r
        );
        if (!h.pushed && s + need + FIT_MARGIN_PS > h.disp_ps) idle = 0;
      end
    if (idle)
      for (int q = 0; q < NUM_Q && cand == null; q++) begin
        tb_frame c;
        if (lq[q].size() == 0) continue;
        c = lq[q][0];
        if (c.stall_flagged || now_ps - c.last_head_ps < PRIO_STABLE_PS) continue;
        if (q == QI_BE && hist_any(paused_hist, now_ps - STALL_PS, now_ps, 1)) continue;
        if (regs.hol_timeout != 0 &&
            now_ps - c.first_head_ps > longint'(regs.hol_timeout) * 1000 - 1000000)
          continue;
        e = s + dur_hi_ps(r, c.len);
        g = guard_all(c.restarted, now_ps, r);
        if (e + lane_pad_ps(
                r
            ) + FIT_MARGIN_PS > g || !cut_and_boundary_ok(
                c.len, s, e, now_ps, FIT_MARGIN_PS, r
            ))
          continue;
        cand   = c;
        cand_q = q;
      end
    if (cand == null) begin
      stall_since = -1;
      return;
    end
    if (stall_since < 0) begin
      stall_since = now_ps;
      cov_stall_checked++;
    end else if (now_ps - stall_since > STALL_PS) begin
      cand.stall_flagged = 1;
      stall_since = -1;
      fail({
           $sformatf(
               "scheduler idle %0d ns with queue %0d head (len %0d) ",
               STALL_PS / 1000,
               cand_q,
               cand.len
           ),
           $sformatf("that fits: projected %s..%s, guard %s", t_str(s), t_str(e), t_str(g))
           });
    end
  endtask

  // The projection across a port-rate change is not specified: the upper bounds also cover the
  // old rate's line_now (the old adapter still draining).
  task automatic rate_switch(km_rate_e old);
    longint old_now = fifo_term_up(old) + PROJ_AGE_PS + lane_pad_ps(old);
    proj_up.free_ps = lmax(proj_up.free_ps, old_now);
    proj_hi.free_ps = lmax(proj_hi.free_ps, old_now);
    proj_ns.free_ps = lmax(proj_ns.free_ps, fifo_ns_up(old) + PROJ_AGE_PS + lane_pad_ps(old));
  endtask

  // ---------------------------------------------------------------- reset
  task automatic model_reset();
    tbus_req <= '0;
    ttpop_rdy <= 1'b0;
    ttpop_rsp_vld <= 1'b0;
    ttpop_rsp <= '0;
    cmd_rdy <= 1'b0;
    rd_vld <= 1'b0;
    rd_beat <= '0;
    rd_meta <= '0;
    slot_vld <= 1'b0;
    slot <= '0;
    txm_rdy <= 1'b0;
    held_sop <= 1'b0;
    sop_lane4 <= 1'b0;
    paused <= 1'b0;
    done_vld <= 1'b0;
    done <= '0;
    fill <= '0;
    qhead <= '0;
    tbus_ops.delete();
    tbus_busy = 0;
    insts.delete();
    walk_on = 0;
    run_last = 0;
    last_pop_ps = 0;
    for (int i = 0; i < NUM_Q; i++) lq[i].delete();
    foreach (ring[v]) ring[v].delete();
    free_cells.delete();
    for (int c = 0; c < NUM_CELLS; c++) begin
      cell_owner[c] = null;
      free_cells.push_back(c);
    end
    ttpop_wait = 0;
    pop_rsps.delete();
    cmd_wait = 0;
    jobs.delete();
    mac_expect.delete();
    held_list.delete();
    slot_pending.delete();
    lower_starts.delete();
    proj.free_ps = 0;
    proj_hi.free_ps = 0;
    proj_up.free_ps = 0;
    proj_ns.free_ps = 0;
    proj_owner = null;
    stall_since = -1;
    last_tt_push = null;
    fill_t.delete();
    fill_v.delete();
    mb.delete();
    txs.delete();
    mac_cur = null;
    mac_in_beats = 0;
    mac_discard = 0;
    mac_tag = int'(host_rate);
    txm_wait = 0;
    pcf_ident = null;
    done_q.delete();
    abort_last = 0;
    sop_report = 0;
    sop_report_lane4 = 0;
    for (int a = 0; a < NUM_ADAPTER; a++) begin
      mb_cnt[a] = 0;
      phy_q[a].delete();
      cursor[a] = 0;
      in_frame[a] = 0;
      last_wire[a] = null;
      last_held_d[a] = 0;
      gray_prev[a] = '0;
      step_q[a].delete();
      held_push_q[a].delete();
      steps[a] = 0;
      held_pushed[a] = 0;
    end
    exp_empty = 0;
    exp_hol   = 0;
    exp_late  = 0;
    exp_late_hi = 0;
    exp_shuf = 0;
    exp_shuf_hi = 0;
    dut_empty = 0;
    dut_hol   = 0;
    dut_late  = 0;
    dut_shuf  = 0;
  endtask

  task automatic reset_checks();
    if (ttpop_vld !== 1'b0 || cmd_vld !== 1'b0 || txm_vld !== 1'b0 || txm_abort !== 1'b0 ||
        tbus_rsp.ack !== 1'b0)
      fail("a valid, abort or ack is set in reset");
    if (launch_gray !== '0) fail("launch counts not zero in reset");
  endtask

  // ---------------------------------------------------------------- the cycle
  always @(posedge clk) begin
    cycles++;
    if (cycles > CYCLE_BUDGET) begin
      $display("TEST FAILED: watchdog");
      $finish;
    end
    now_ps = longint'(tm.ns) * 1000;
    time_step();
    if (!rst_n) begin
      if (cycles > 2) reset_checks();
      model_reset();
    end else begin
      hist_note(ok_hist, ok_last, int'(regs.en && regs.ch_en[CH] && tm.cc_valid && tm.sync_ok));
      hist_note(paused_hist, paused_last, int'(paused));
      if (rate_last >= 0 && int'(host_rate) != rate_last) rate_switch(km_rate_e'(rate_last));
      hist_note(rate_hist, rate_last, int'(host_rate));
      hist_note(run_hist, run_last_v, int'(regs.en && regs.ch_en[CH] && tm.cc_valid));
      hist_note(armed_hist, armed_last, int'(bank.armed));
      fill_t.push_back(now_ps);
      fill_v.push_back(int'(fill));
      if (fill_t.size() > AGE_CYCLES) begin
        void'(fill_t.pop_front());
        void'(fill_v.pop_front());
      end
      tbus_step();
      walk_step();
      ttpop_step();
      cmd_step();
      reader_step();
      mac_step();
      phy_step();
      slot_step();
      traffic_step();
      evt_step();
      hol_step();
      stall_step();
      drive_qhead();
      while (lower_starts.size() > 0 && lower_starts[0].proj_free_ps < now_ps - 500000000) begin
        void'(lower_starts.pop_front());
      end
    end
  end

  // ---------------------------------------------------------------- sequencer (acts at negedges)
  task automatic wait_ns(longint ns);
    longint until_ps = now_ps + ns * 1000;
    while (now_ps < until_ps) @(negedge clk);
  endtask

  task automatic wait_walk(int k, longint off_ns);
    longint until_ps = walk_first_ps + k * ccl_ps() + off_ns * 1000;
    while (now_ps < until_ps) @(negedge clk);
  endtask

  task automatic tbus_xfer(bit we, km_tbl_e tbl, int ch, int addr, logic [31:0] wdata,
                           output bit acked, output logic [31:0] rdata);
    tbus_op_t  op;
    tbus_res_t r;
    op.we = we;
    op.tbl = tbl;
    op.ch = ch;
    op.addr = addr;
    op.wdata = wdata;
    tbus_ops.push_back(op);
    while (tbus_results.size() == 0) @(negedge clk);
    r = tbus_results.pop_front();
    acked = r.acked;
    rdata = r.rdata;
  endtask

  task automatic disp_write(int addr, logic [31:0] wdata);
    bit acked;
    logic [31:0] rdata;
    tbus_xfer(1, KM_TBL_DISP, CH, addr, wdata, acked, rdata);
    if (!acked) fail($sformatf("dispatch write to word %0h not acked", addr));
  endtask

  task automatic disp_expect(int addr, logic [31:0] want, string what);
    bit acked;
    logic [31:0] rdata;
    tbus_xfer(0, KM_TBL_DISP, CH, addr, '0, acked, rdata);
    if (!acked) fail($sformatf("%s: read of word %0h not acked", what, addr));
    else if (rdata !== want)
      fail($sformatf("%s: word %0h reads %08h, expected %08h", what, addr, rdata, want));
  endtask

  task automatic table_check(disp_entry_t t[$], string what);
    foreach (t[e]) begin
      disp_expect(4 * e, 32'(t[e].offset_ns), what);
      disp_expect(4 * e + 1, disp_w1(t[e]), what);
      disp_expect(4 * e + 2, free_by_word(t[e].res_by_ns, t[e].cycle_ns), what);
      disp_expect(4 * e + 3, free_by_word(t[e].pre_by_ns, t[e].cycle_ns), what);
    end
    disp_expect(int'(TBL_COUNT_ADDR), 32'(t.size()), what);
  endtask

  task automatic table_load(disp_entry_t t[$]);
    foreach (t[e]) begin
      disp_write(4 * e, 32'(t[e].offset_ns));
      disp_write(4 * e + 1, disp_w1(t[e]));
      disp_write(4 * e + 2, free_by_word(t[e].res_by_ns, t[e].cycle_ns));
      disp_write(4 * e + 3, free_by_word(t[e].pre_by_ns, t[e].cycle_ns));
    end
    disp_write(int'(TBL_COUNT_ADDR), 32'(t.size()));
  endtask

  bit shadow_is_known = 0;  // the active bank holds active_table

  // load into the shadow bank, read back, bus corner cases, then flip the bank while disabled
  task automatic program_table(disp_entry_t t[$]);
    bit acked;
    logic [31:0] rdata;
    free_by_fill(t, chain_rate, tt_len_max + 4, ccl_ps() / 1000);
    disp_write(int'(TBL_COUNT_ADDR), NUM_SCHED + 8);
    // read back as written: the commit's count check (codes 2 and 5 of COMMIT_STATUS) needs it
    disp_expect(int'(TBL_COUNT_ADDR), NUM_SCHED + 8, "count as written");
    table_load(t);
    table_check(t, "shadow read-back");
    disp_write(4 * NUM_SCHED, 32'hdead_beef);
    disp_expect(4 * NUM_SCHED, '0, "word past the entries");
    disp_write(int'(TBL_COUNT_ADDR) + 1, 32'h1234_5678);
    disp_expect(int'(TBL_COUNT_ADDR) + 1, '0, "word past the count");
    tbus_xfer(1, KM_TBL_DISP, 1 - CH, 0, 32'h5555_aaaa, acked, rdata);
    if (acked) fail("dispatch write for the other channel acked");
    tbus_xfer(0, KM_TBL_ACC, CH, 0, '0, acked, rdata);
    if (acked) fail("acceptance table read acked by the scheduler");
    table_check(t, "shadow after other-table accesses");
    @(negedge clk);
    if (regs.en) fail("bench: bank flip while enabled");
    bank.active   = ~bank.active;
    regs.bank_sel = bank.active;
    repeat (4) @(negedge clk);
    if (shadow_is_known) table_check(active_table, "previous table in the new shadow bank");
    shadow_is_known = 1;
    shadow_table = active_table;
    active_table = t;
  endtask

  // shadow bank writes while the walk runs: read back, the walk must not see them
  task automatic shadow_scribble();
    disp_entry_t junk[$];
    for (int e = 0; e < 6; e++) begin
      disp_entry_t x;
      x.offset_ns = 100 + 997 * e;
      x.vl = (e * 7) % NUM_VL;
      x.mode = KM_TTM_SHUFFLE;
      junk.push_back(x);
    end
    free_by_fill(junk, chain_rate, tt_len_max + 4, ccl_ps() / 1000);
    table_load(junk);
    table_check(junk, "shadow written during the walk");
    shadow_table = junk;
  endtask

  // Commit as the host interface runs it: image in the shadow bank, armed for walk cycle k, swap
  // in the cycle after that cycle's cc_pulse, the port rate switching with the bank.
  task automatic commit_table(disp_entry_t t[$], int k, km_rate_e new_rate);
    free_by_fill(t, chain_rate, tt_len_max + 4, ccl_ps() / 1000);
    table_load(t);
    table_check(t, "commit image in the shadow bank");
    @(negedge clk);
    // the target cycle's entries, not staged yet, now come from the shadow bank
    while (insts.size() > 0 && insts[$].n >= k) begin
      if (insts[$].state != 0 || insts[$].filled) fail("bench: commit armed too late");
      void'(insts.pop_back());
    end
    if (next_n > k) begin
      next_cc_ps -= longint'(next_n - k) * ccl_ps();
      next_n = k;
    end
    shadow_table = t;
    target_idx = k;
    bank.target_cc = 32'(walk_first_cc + k);
    bank.armed = 1'b1;
    walk_extend();
    $display("[%s] commit armed at %s for the cycle at %s", phase_name, t_str(now_ps), t_str(
             armed_boundary_ps()));
    while (!(tm.cc_pulse && tm.cc_num == bank.target_cc)) @(negedge clk);
    for (int q = 0; q < NUM_Q; q++)
      if (lq[q].size() > 0 && now_ps - lq[q][0].last_head_ps > 1000000 && (q != QI_BE || !paused_ctl))
        cov_armed_waits++;
    bank.swap = 1'b1;
    bank.active = ~bank.active;
    regs.bank_sel = bank.active;
    bank.armed = 1'b0;
    host_rate = new_rate;
    shadow_table = active_table;
    active_table = t;
    cov_commits++;
    @(negedge clk);
    bank.swap = 1'b0;
  endtask

  task automatic configure(km_rate_e rate, int ic_dur, int cc_log2, int lead, int hol, int sm_disp);
    @(negedge clk);
    regs.en = 1'b0;
    host_rate = rate;
    regs.ic_dur = ic_dur;
    regs.cc_log2 = 4'(cc_log2);
    regs.lead = 24'(lead);
    regs.hol_timeout = hol;
    for (int r = 0; r < NUM_RATE; r++) begin
      regs.launch_comp[r] = 16'(launch_comp_ns(r));
      regs.path_lat[r] = 16'(path_lat_ns(r));
    end
    sm_dispatch_ns   = sm_disp;
    regs.sm_dispatch = sm_disp;
    origin_clear_req = 1;
    repeat (4) @(negedge clk);
  endtask

  // origin, first communication-cycle boundary, enable mid-cycle; traffic from the first walked cycle
  task automatic start_walk();
    longint wrap_ps;
    origin_ic   = 32'd7;
    origin_req  = 1;
    sync_ok_ctl = 1;
    @(negedge clk);
    while (!tm.cc_valid) @(negedge clk);
    wait_ns(longint'(regs.ic_dur << regs.cc_log2) / 2);
    regs.en = 1'b1;
    regs.ch_en = '1;
    repeat (3) @(negedge clk);
    while (now_ps < walk_first_ps) @(negedge clk);
    wrap_ps = longint'(64'd1 << 40) * 1000;
    if (walk_first_ps < wrap_ps && wrap_ps - walk_first_ps < 64'd10_000_000_000)
      $display(
          "[%s] walk from %0d ns, 2^40 ns at %s", phase_name, walk_first_ps / 1000, t_str(wrap_ps)
      );
    traffic_on = 1;
    slots_en   = 1;
  endtask

  function automatic bit model_idle();
    for (int i = 0; i < NUM_Q; i++) if (lq[i].size() > 0) return 0;
    for (int a = 0; a < NUM_ADAPTER; a++) begin
      if (phy_q[a].size() > 0 || held_push_q[a].size() > 0) return 0;
    end
    return jobs.size() == 0 && mac_expect.size() == 0 && mb.size() == 0 && !mac_in_beats &&
        held_list.size() == 0 && slot_pending.size() == 0 && pop_rsps.size() == 0 && done_q.size() == 0;
  endfunction

  task automatic check_epoch();
    if (dut_empty != exp_empty)
      fail($sformatf("tt_empty counted %0d, expected %0d", dut_empty, exp_empty));
    if (dut_hol != exp_hol) fail($sformatf("hol_drop counted %0d, expected %0d", dut_hol, exp_hol));
    if (dut_late < exp_late || dut_late > exp_late_hi)
      fail($sformatf("tt_late counted %0d, expected %0d to %0d", dut_late, exp_late, exp_late_hi));
    if (dut_shuf < exp_shuf || dut_shuf > exp_shuf_hi)
      fail($sformatf("shuffle_late counted %0d, expected %0d to %0d", dut_shuf, exp_shuf,
                     exp_shuf_hi));
    for (int a = 0; a < NUM_ADAPTER; a++)
      if (steps[a] != held_pushed[a])
        fail($sformatf(
             "adapter %0d: %0d launch steps for %0d held frames [T1]", a, steps[a], held_pushed[a]
             ));
    $display("[%s] held frames per adapter %0d/%0d/%0d, tt_empty %0d, hol_drop %0d, tt_late %0d",
             phase_name, held_pushed[0], held_pushed[1], held_pushed[2], exp_empty, exp_hol,
             exp_late);
    epochs_checked++;
    exp_empty = 0;
    exp_hol   = 0;
    exp_late  = 0;
    exp_late_hi = 0;
    exp_shuf = 0;
    exp_shuf_hi = 0;
    dut_empty = 0;
    dut_hol   = 0;
    dut_late  = 0;
    dut_shuf  = 0;
    for (int a = 0; a < NUM_ADAPTER; a++) begin
      steps[a] -= held_pushed[a];
      held_pushed[a] = 0;
    end
  endtask

  // stop traffic, drain, disable away from any staging time, compare counts
  task automatic finish_epoch();
    bit drained = 0;
    longint idle_since = -1;
    longint give_up;
    traffic_on = 0;
    slots_en = 0;
    ring_flush_req = 1;
    @(negedge clk);
    give_up = now_ps + 64'd3_000_000_000;
    while (1) begin
      @(negedge clk);
      if (model_idle()) begin
        if (idle_since < 0) idle_since = now_ps;
      end else idle_since = -1;
      if (idle_since >= 0 && now_ps - idle_since > 4_000_000) begin
        drained = 1;
        break;
      end
      if (now_ps > give_up) begin
        fail($sformatf(
             "drain timeout: queues %0d/%0d/%0d/%0d/%0d, jobs %0d, MAC bytes %0d",
             lq[0].size(),
             lq[1].size(),
             lq[2].size(),
             lq[3].size(),
             lq[4].size(),
             jobs.size(),
             mb.size()
             ));
        $display("  held %0d, slots %0d, FIFO bytes %0d/%0d/%0d", held_list.size(),
                 slot_pending.size(), phy_q[0].size(), phy_q[1].size(), phy_q[2].size());
        foreach (held_list[i]) begin
          tb_frame h = held_list[i];
          $display("  held %s for %s pushed %0b", kind_of(h), t_str(h.disp_ps), h.pushed);
        end
        for (int a = 0; a < NUM_ADAPTER; a++)
        if (phy_q[a].size() > 0) begin
          tb_tx h = txs[phy_q[a][0].txid];
          $display("  adapter %0d head: %s cell %0d held %0b for %s released %0b", a, pick(
                   h.f.is_pcf, "PCF", h.f.src.name()), h.f.head, h.held, t_str(h.f.disp_ps),
                   h.rel_known);
          $display("  steps %0d, held %0d, line at %s, head available %s", steps[a],
                   held_pushed[a], t_str(cursor[a]), t_str(phy_q[a][0].tav));
        end
        break;
      end
    end
    slots_en = 0;
    // disable at least 300 ns away from every staging time
    while (1) begin
      bit near = 0;
      foreach (insts[i])
      if (insts[i].tst_ps > now_ps - 300000 && insts[i].tst_ps < now_ps + 300000) near = 1;
      if (!near) break;
      @(negedge clk);
    end
    regs.en = 1'b0;
    wait_ns(4000);
    check_epoch();
    if (!drained) begin
      $display("[%s] not drained: reset before the next phase", phase_name);
      async_reset();
    end
  endtask

  task automatic async_reset();
    #($urandom_range(1900, 100));
    rst_n = 1'b0;
    regs.en = 1'b0;
    traffic_on = 0;
    slots_en = 0;
    paused_ctl = 0;
    origin_clear_req = 1;
    shadow_is_known = 0;
    repeat (10) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    if (launch_gray !== '0) fail("launch counts not zero after reset");
  endtask

  task automatic pause_for(longint ns);
    paused_ctl = 1;
    wait_ns(ns);
    paused_ctl = 0;
  endtask

  function automatic disp_entry_t ent(int offset_ns, int vl, km_ttmode_e mode);
    disp_entry_t e;
    e.offset_ns = offset_ns;
    e.vl = vl;
    e.mode = mode;
    return e;
  endfunction

  // ---------------------------------------------------------------- phases
  // 10G, 20 us integration cycle, 40 us communication cycle: reservation with PCF ties and the
  // T4 order, an overlapping TT pair, preemption, shuffling, sync loss after staging, PAUSE with
  // the HOL timeout off, CS slots at the line-free time, shadow writes while running, 2^40 ns
  // wrap, a commit to a new table. Lead 1,500 ns exceeds the longest frame (1.23 us), the
  // look-ahead limit of the guards.
  task automatic phase_10g();
    disp_entry_t t [$];
    disp_entry_t t2[$];
    phase_name = {"10G", pass_tag};
    t.push_back(ent(1000, 3, KM_TTM_RESERVE));
    t.push_back(ent(3500, 5, KM_TTM_RESERVE));  // same time as the IN PCF: TT first
    t.push_back(ent(7000, 9, KM_TTM_RESERVE));
    t.push_back(ent(7030, 10, KM_TTM_RESERVE));  // overlaps the one before: late, counted
    t.push_back(ent(12000, 12, KM_TTM_PREEMPT));
    t.push_back(ent(18000, 14, KM_TTM_SHUFFLE));
    t.push_back(ent(23600, 17, KM_TTM_SHUFFLE));  // 100 ns after the IN PCF [T4]
    t.push_back(ent(30000, 20, KM_TTM_RESERVE));
    t.push_back(ent(36000, 22, KM_TTM_PREEMPT));
    t.push_back(ent(39700, 24, KM_TTM_RESERVE));
    t2.push_back(ent(600, 26, KM_TTM_RESERVE));  // staged from the shadow bank before the swap
    t2.push_back(ent(9000, 27, KM_TTM_PREEMPT));
    t2.push_back(ent(15000, 28, KM_TTM_SHUFFLE));
    t2.push_back(ent(23500, 29, KM_TTM_RESERVE));  // same time as the IN PCF
    t2.push_back(ent(27000, 30, KM_TTM_PREEMPT));
    t2.push_back(ent(33000, 31, KM_TTM_SHUFFLE));
    t2.push_back(ent(38000, 32, KM_TTM_RESERVE));
    configure(KM_RATE_10G, 20000, 1, 1500, 0, 3500);
    arr_permille = '{30, 30, 30, 30, 60};
    max_depth = 3;
    len_max = 1514;
    big_pct = 25;
    tt_len_max = 400;
    chain_rate = KM_RATE_10G;
    program_table(t);
    start_walk();
    fork
      begin
        wait_walk(0, 30000);
        pause_for(6000);
        wait_walk(1, 5000);
        pause_for(3000);
      end
      begin
        wait_walk(1, 15000);
        cs_req = 1;
        wait_walk(2, 9000);
        cs_req = 1;
        wait_walk(4, 14000);
        cs_req = 1;
      end
      begin
        wait_walk(2, 2000);
        shadow_scribble();
      end
      begin
        wait_walk(3, 11500);  // entry at 12,000 staged at 10,500 must still launch
        sync_ok_ctl = 0;
        wait_walk(3, 26000);
        sync_ok_ctl = 1;
      end
      begin
        wait_walk(4, 29000);
        commit_table(t2, 5, KM_RATE_10G);
      end
    join
    wait_walk(7, 0);
    finish_epoch();
  endtask

  // 1G (first cycle at 10G): all modes, 9.3 us gaps that a long frame never fits, HOL drops
  // under PAUSE, a rate change inside traffic, reset in the middle of traffic, a commit that
  // switches the port to 10G. Lead 13 us exceeds the longest frame at 1G (12.3 us).
  task automatic phase_1g();
    disp_entry_t t[$];
    phase_name = {"1G", pass_tag};
    t.push_back(ent(2000, 33, KM_TTM_RESERVE));
    t.push_back(ent(8000, 34, KM_TTM_PREEMPT));
    t.push_back(ent(20000, 35, KM_TTM_SHUFFLE));
    t.push_back(ent(23000, 36, KM_TTM_RESERVE));
    t.push_back(ent(40000, 37, KM_TTM_PREEMPT));
    t.push_back(ent(49300, 38, KM_TTM_PREEMPT));
    t.push_back(ent(58600, 39, KM_TTM_RESERVE));
    t.push_back(ent(67900, 40, KM_TTM_RESERVE));
    t.push_back(ent(77200, 41, KM_TTM_PREEMPT));
    t.push_back(ent(90000, 42, KM_TTM_RESERVE));
    configure(KM_RATE_10G, 100000, 0, 13000, 30000, 5000);
    arr_permille = '{4, 4, 4, 4, 8};
    max_depth = 3;
    len_max = 1514;
    big_pct = 40;
    tt_len_max = 200;
    chain_rate = KM_RATE_1G;  // the port moves to 1G inside traffic
    program_table(t);
    start_walk();
    fork
      begin
        wait_walk(0, 60000);
        host_rate = KM_RATE_1G;  // inside traffic, between the 10G and the 1G adapter
      end
      begin
        wait_walk(1, 10000);
        pause_for(50000);
      end
      begin
        wait_walk(1, 31000);
        cs_req = 1;
      end
    join
    wait_walk(2, 37123);
    async_reset();
    phase_name = {"1G after reset", pass_tag};
    configure(KM_RATE_1G, 100000, 0, 13000, 30000, 5000);
    program_table(t);
    start_walk();
    fork
      begin
        wait_walk(0, 45000);
        pause_for(40000);
      end
      begin
        wait_walk(1, 85000);
        cs_req = 1;
      end
      begin
        wait_walk(1, 50000);
        commit_table(t, 2, KM_RATE_10G);
      end
    join
    wait_walk(3, 0);
    finish_epoch();
  endtask

  // 100M, 150 us integration cycle, 300 us communication cycle. The longest frame (123 us) is
  // past the largest lead, so every RESERVE entry sits more than 123 us - lead behind the
  // SHUFFLE or PREEMPT entry before it (look-ahead limit of the guards).
  task automatic phase_100m();
    disp_entry_t t[$];
    phase_name = {"100M", pass_tag};
    t.push_back(ent(4000, 49, KM_TTM_RESERVE));
    t.push_back(ent(60000, 50, KM_TTM_PREEMPT));
    t.push_back(ent(130000, 51, KM_TTM_SHUFFLE));
    t.push_back(ent(200000, 52, KM_TTM_RESERVE));  // same time as the second IN PCF
    t.push_back(ent(230000, 53, KM_TTM_PREEMPT));
    t.push_back(ent(296000, 54, KM_TTM_RESERVE));
    configure(KM_RATE_100M, 150000, 1, 60000, 300000, 50000);
    arr_permille = '{1, 1, 1, 1, 2};
    max_depth = 2;
    len_max = 1514;
    big_pct = 8;
    tt_len_max = 128;
    chain_rate = KM_RATE_100M;
    program_table(t);
    start_walk();
    fork
      begin
        wait_walk(0, 200000);
        pause_for(30000);
      end
      begin
        wait_walk(1, 90000);
        cs_req = 1;
      end
    join
    wait_walk(2, 0);
    finish_epoch();
  endtask

  // ---------------------------------------------------------------- main
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("seed2=%d", seed2)) seed2 = 0;
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    proj = new;
    proj_hi = new;
    proj_up = new;
    proj_ns = new;
    regs = '0;
    regs.ct_marker = 32'h03a5_5a0f;
    regs.pcf_vl_id = 16'hffc3;
    regs.station_mac = 48'h024b_4d00_0107;
    regs.sync_domain = 8'h2c;
    bank = '0;
    host_rate = KM_RATE_10G;
    tm = '0;
    tm.ns = START_NS;
    if ($value$plusargs("start_ns=%d", start_ns)) tm.ns = start_ns;
    tbus_req = '0;
    for (int r = 0; r < NUM_RATE; r++) begin
      cov_held_on_time[r] = 0;
      max_start_err_ps[r] = 0;
      cov_after_abort[r] = 0;
      max_push_lead_ps[r] = 0;
      max_pcf_wait_ps[r] = 0;
      min_pcf_slack_ps[r] = 64'h7fff_ffff_ffff_ffff;
      min_pcf_lo_slack_ps[r] = 64'h7fff_ffff_ffff_ffff;
      min_guard_slack_ps[r] = 64'h7fff_ffff_ffff_ffff;
    end
    // an edge on the reset so that asynchronous-reset flops leave their random state
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (20) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    phase_10g();
    phase_1g();
    phase_100m();
    passes = 1;
    if (seed2 != 0) begin
      $display("second pass, seed %0d", seed2);
      pass_tag = $sformatf(", seed %0d", seed2);
      void'($urandom(seed2));
      async_reset();
      phase_10g();
      phase_1g();
      phase_100m();
      passes = 2;
    end
    // scenarios every run must reach, else the checks above did not run
    if (epochs_checked != 3 * passes)
      fail($sformatf("%0d of %0d epochs checked", epochs_checked, 3 * passes));
    for (int r = 0; r < NUM_RATE; r++)
    if (cov_held_on_time[r] == 0)
      fail($sformatf("no held frame on time at %s", rate_name(km_rate_e'(r))));
    if (cov_lane0_on_time == 0) fail("not exercised: 10G held frame on time, /S/ on lane 0");
    if (cov_lane4_on_time == 0) fail("not exercised: 10G held frame on time, /S/ on lane 4");
    if (cov_pcf == 0) fail("not exercised: PCF frames");
    if (cov_cs == 0) fail("not exercised: CS slot at the line-free time");
    if (cov_pcf_wait == 0) fail("not exercised: PCF waiting for a lower frame on the line");
    if (cov_pcf_proj == 0) fail("not exercised: PCF launch projected past the real line end");
    if (cov_abort == 0) fail("not exercised: preemption abort");
    if (cov_preempt_on_time == 0) fail("not exercised: PREEMPT entry on time");
    if (cov_hol == 0) fail("not exercised: HOL drop");
    if (cov_late == 0) fail("not exercised: tt_late");
    if (cov_shuffle_late == 0) fail("not exercised: TT following a lower frame in SHUFFLE mode");
    if (cov_nosync_launch == 0) fail("not exercised: launch after sync_ok dropped");
    if (cov_t4 == 0) fail("not exercised: PCF pushed before a later TT [T4]");
    if (cov_tie == 0) fail("not exercised: TT before PCF on equal dispatch times");
    if (cov_empty == 0) fail("not exercised: empty slot");
    if (cov_be_paused == 0) fail("not exercised: BE waiting while paused");
    if (cov_rate_change == 0) fail("not exercised: rate change between frames");
    for (int r = 0; r < NUM_RATE - 1; r++)
    if (cov_after_abort[r] == 0)
      fail($sformatf("not exercised: PREEMPT on time after an abort at %s", rate_name(km_rate_e'(r))
           ));
    if (cov_before_held == 0)
      fail("not exercised: lower frame ahead of a SHUFFLE/PREEMPT frame not yet due");
    if (cov_commits != 2 * passes)
      fail($sformatf("%0d of %0d commits swapped", cov_commits, 2 * passes));
    if (cov_armed_starts == 0)
      fail("not exercised: lower frame ending just before an armed boundary");
    if (cov_armed_waits == 0) fail("not exercised: lower head held back by an armed boundary");
    $display(
        "frames on the line %0d, PCF %0d (CS %0d), aborts %0d (ignored %0d), restarts %0d, HOL drops %0d",
        frames_on_wire, cov_pcf, cov_cs, cov_abort, abort_ignored, cov_restart, cov_hol);
    $display("PCF behind a lower frame %0d, transparent clock against the wait within %0d ps",
             cov_pcf_wait, max_pcf_tc_err_ps);
    $display("late PCF launch projected past the real line end %0d", cov_pcf_proj);
    $display(
        "tt_late %0d, shuffled late %0d, launched without sync %0d, T4 %0d, ties %0d, empty %0d",
        cov_late, cov_shuffle_late, cov_nosync_launch, cov_t4, cov_tie, cov_empty);
    $display(
        "pushes checked %0d, lower ahead of held %0d, armed starts %0d, waits %0d, stall watches %0d",
        cov_pushes_checked, cov_before_held, cov_armed_starts, cov_armed_waits, cov_stall_checked);
    $display("lower frame decided while armed: latest end + IFG %0d ns from the boundary",
             armed_end_ps / 1000);
    $display(
        "10G held frames on time: lane 0 %0d, lane 4 %0d; lane 4 reported late %0d (step after the report %0d)",
        cov_lane0_on_time, cov_lane4_on_time, cov_lane4_late_report, cov_lane4_step_at_report);
    $display(
        "MEASURED run_unit_tt_sched held start error 10G lane 4 = %0d ps from dispatch + 200 ps (target 2000 ps)",
        max_lane4_err_ps);
    for (int r = 0; r < NUM_RATE; r++) begin
      $display(
          "held frames on time at %s: %0d, PREEMPT on time after abort %0d, push lead to %0d ns",
          rate_name(km_rate_e'(r)), cov_held_on_time[r], cov_after_abort[r],
          max_push_lead_ps[r] / 1000);
      $display("closest guarded lower frame at %s: %0d ns before the dispatch", rate_name(
               km_rate_e'(r)), min_guard_slack_ps[r] / 1000);
      $display("late PCF at %s: up to %0d ns after the line end, window slack %0d / %0d ps",
               rate_name(km_rate_e'(r)), max_pcf_wait_ps[r] / 1000, min_pcf_lo_slack_ps[r],
               min_pcf_slack_ps[r]);
      $display("MEASURED run_unit_tt_sched held start error %s = %0d ps (target 2000 ps)",
               rate_name(km_rate_e'(r)), max_start_err_ps[r]);
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end
endmodule
