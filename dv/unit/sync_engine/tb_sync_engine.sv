// Unit bench of km_sync_engine against km_sync_ref_pkg: PCF acceptance, permanence order and the
// log, PCF slots, integration window, SYNC_CFG, correction, PI loop, cliques, CS/CA startup.
`timescale 1ns / 1ps
module tb_sync_engine;
  import km_pkg::*;
  import km_sync_ref_pkg::*;

  localparam km_ns_t T0 = 64'h0000_00FF_FFFD_40E0;  // 2^40 - 180 us: 40-bit compares wrap mid-run
  localparam int MIN_GAP = 8;  // cycles between PCFs on one channel: 60 bytes at a beat per cycle
  localparam int GUARD_NS = 150;  // same-key arrival this close to a release: outcome open
  localparam int MAX_LAT_NS = 80;  // release to the origin of an integration
  localparam int LOG_LAT_NS = 120;  // permanence point to the log write index
  localparam int EVT_LAT = 40;  // cycles from a PCF to its pcf_rx or pcf_drop
  localparam int SLOT_LAT = 32;  // cycles from ic_pulse to the IN slot
  localparam int CLOSE_NS = 64;  // window close after expected_pit + precision (doc)
  localparam int CORR_TOL_NS = 300;  // window close to corr_vld
  localparam int JUDGE_TOL_NS = 300;  // cycle end to the judged state
  localparam int EDGE_NS = 60;  // a release this close to a cycle edge or the close is open
  localparam int RATE_LAT = 40;  // cycles from corr_vld to rate_vld
  localparam int STABLE_CYCLES = 4;  // judged cycles in SYNC with neither clique
  localparam int LOST_NS = 3000;  // a queued PCF not in the log this long after its release
  localparam longint WATCHDOG = 1600000;
  localparam logic [7:0] DOMAIN = 8'h5A;
  localparam int LOG_INDEX_ADDR = 4 * PERM_LOG;
  localparam int WIN_EDGE_NS = 20;  // a candidate released this close to the window end is open
  localparam int CFG_LAT = 4;  // cycles from a register change to SYNC_CFG

  logic                         clk = 1'b0;
  logic                         rst_n;
  km_regs_t                     regs;
  km_rate_e        [NUM_CH-1:0] host_rate;
  km_time_t                     tm;
  km_tctl_t                     ctl;
  logic            [NUM_CH-1:0] pcf_vld;
  km_pcf_rx_t      [NUM_CH-1:0] pcf;
  logic            [NUM_CH-1:0] slot_vld;
  logic            [NUM_CH-1:0] slot_rdy;
  km_pcf_slot_t    [NUM_CH-1:0] slot;
  km_ns_t          [NUM_CH-1:0] line_free;
  km_tbus_req_t                 tbus_req;
  km_tbus_rsp_t                 tbus_rsp;
  km_sync_status_t              status;
  logic                         irq_change;
  km_port_evt_t    [NUM_CH-1:0] evt;

  always #1 clk = ~clk;  // 500 MHz

  km_sync_engine u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .host_all_regs_i       (regs),
      .host_all_rate_i       (host_rate),
      .time_all_time_i       (tm),
      .sync_time_ctl_o       (ctl),
      .ing_sync_pcf_vld_i    (pcf_vld),
      .ing_sync_pcf_i        (pcf),
      .sync_sch_slot_vld_o   (slot_vld),
      .sch_sync_slot_rdy_i   (slot_rdy),
      .sync_sch_slot_o       (slot),
      .sch_sync_line_free_i  (line_free),
      .host_all_tbus_i       (tbus_req),
      .sync_host_tbus_o      (tbus_rsp),
      .sync_all_status_o     (status),
      .sync_host_irq_change_o(irq_change),
      .sync_sta_evt_o        (evt)
  );

  // ---------------------------------------------------------------- bench state
  typedef struct {
    km_pcf_rx_t pcf;
    km_ns_t     inject_ns;
  } plan_t;

  typedef struct {
    bit     acc;
    longint cyc;
  } exp_evt_t;

  typedef struct {
    km_pcf_slot_t s;
    longint       pulse_cyc;
    km_ns_t       deadline;   // handshake by dispatch - lead
    bit           optional;   // dispatch already too close: sending it or not are both fine
    bit           seen;
    bit           csca;       // CS or CA: dispatch in [disp_min, disp_max], ic not checked
    km_ns_t       disp_min;
    km_ns_t       disp_max;
    int           lat;        // cycles from pulse_cyc to the slot
  } exp_slot_t;

  typedef struct {
    logic [31:0] ic;
    km_ns_t      start_min;
    km_ns_t      start_max;
    km_ns_t      t_min;
    km_ns_t      t_max;
    km_ns_t      made;
    bit          alt;        // the other side of an open window edge or catch-up compare
    logic [31:0] alt_ic;
    km_ns_t      alt_start;
  } exp_origin_t;

  typedef struct {
    km_ns_t      t;
    logic [31:0] ic;
    km_ns_t      start;
  } obs_origin_t;

  // one integration cycle as the protocol model sees it
  typedef struct {
    km_ns_t      start;
    km_ns_t      end_ns;
    bit          ended;
    bit          aborted;        // origin cleared or set again before its end
    logic [31:0] num;
    int          index;          // 1: the cycle an origin set
    ref_slot_t   slots[NUM_CH];
    logic [31:0] sync_or;
    logic [31:0] async_or;
    bit          ambig_corr;
    bit          ambig_clique;
    bit          corr_done;
    km_ns_t      close;          // window close, from the registers at the cycle start
    logic [5:0]  sync_thr;       // thresholds at the cycle end
    logic [5:0]  async_thr;
  } cyc_t;

  typedef struct {
    km_ns_t         t;
    km_sync_state_e st;
    logic [15:0]    cliques;
  } st_evt_t;

  typedef struct {
    logic signed [23:0] adj;
    longint             cyc;
  } exp_rate_t;

  typedef struct {
    km_ns_t             t;
    logic signed [39:0] corr;
  } obs_corr_t;

  km_sync_ref model;
  int unsigned seed;
  bit trace = 1'b0;
  int errors = 0;
  longint cycle = 0;
  int reset_epoch = 0;
  bit traffic_en = 1'b0;

  // time source: ns + 2 per cycle, cycle origin from the engine's origin commands
  km_ns_t ns_q = T0;
  logic ic_valid_q = 1'b0;
  logic [31:0] ic_num_q = '0;
  km_ns_t ic_start_q = '0;
  logic ic_pulse_q = 1'b0;
  logic cc_valid_q = 1'b0;
  logic [31:0] cc_num_q = '0;
  km_ns_t cc_start_q = '0;
  logic cc_pulse_q = 1'b0;
  logic tsync_ok_q = 1'b0;

  plan_t plan_q[NUM_CH][$];
  exp_evt_t exp_evt[NUM_CH][$];
  exp_slot_t exp_slot[NUM_CH][$];
  int gap[NUM_CH];
  int stall[NUM_CH];
  bit force_stall = 1'b0;
  int rdy_pct = 60;
  bit prev_vld[NUM_CH];
  bit prev_rdy[NUM_CH];
  km_pcf_slot_t prev_slot[NUM_CH];
  bit prev_en[NUM_CH];

  exp_origin_t exp_origin[$];
  obs_origin_t obs_origin[$];
  cyc_t cyc_q[$];
  st_evt_t st_hist[$];
  exp_rate_t exp_rate[$];
  km_ns_t obs_clear[$];
  int good_cycles = 0;
  longint pi_int = 0;
  bit trim_sent = 1'b0;
  bit echo_in = 1'b0;  // the network returns our own IN PCFs
  km_ns_t last_disp[NUM_CH];
  logic [3:0] last_type[NUM_CH];
  int lf_mode = 0;  // line_free: 0 random around now, 1 fixed lf_val, 2 in the past
  km_ns_t lf_val[NUM_CH];
  int n_echo = 0;
  int n_corr_sel[4] = '{0, 0, 0, 0};
  int n_corr_ambig = 0;
  int n_clique_ambig = 0;
  int n_sync_clique = 0;
  int n_async_clique = 0;
  int n_stable = 0;
  int n_rate_ok = 0;
  int n_clamp = 0;
  int n_csca_ok = 0;
  obs_corr_t obs_corr[$];
  bit integ_wait = 1'b0;  // in an integrating state: the next candidate opens the window
  bit integ_open = 1'b0;
  bit integ_bound = 1'b0;  // next window is the bound (after an async clique restart)
  bit integ_edge = 1'b0;  // a candidate at the window end: either held one is accepted
  longint integ_w = 0;
  ref_pcf_t integ_first;
  ref_pcf_t integ_held;
  ref_pcf_t integ_other;  // held had the edge candidate gone the other way
  int n_window_repl = 0;
  int n_catch_up = 0;
  int n_not_cand = 0;
  int n_cfg_ok = 0;
  km_regs_t cfg_regs;
  km_rate_e [NUM_CH-1:0] cfg_rate;
  longint cfg_cyc = 0;
  bit clear_expected = 1'b0;
  longint clear_deadline = 0;
  bit clear_prev = 1'b0;

  // status model
  km_sync_state_e st_prev;
  int state_changes = 0;
  int irq_pulses = 0;
  bit irq_in_reset = 1'b0;
  int integrations_exp = 0;

  // table bus
  bit tb_out = 1'b0;
  longint tb_out_cyc;
  km_tbl_e tb_out_tbl;
  bit poll_pause = 1'b0;
  bit poll_idle = 1'b1;
  int injected_since_reset = 0;
  logic [31:0] last_logged_memb = '0;
  logic [15:0] spare_addr[2] = '{16'd100, TBL_COUNT_ADDR};
  km_tbl_e tbl_list[4] = '{KM_TBL_DISP, KM_TBL_VL, KM_TBL_ACC, KM_TBL_STAT};

  // coverage and figures
  int unsigned memb_seq = 0;
  int n_sent = 0;
  int n_refused = 0;
  int n_skipped = 0;
  int n_logged = 0;
  int n_repl_in = 0;
  int n_repl_csca = 0;
  int n_lost = 0;
  int n_late = 0;
  int n_inversions = 0;
  int n_origin_ok = 0;
  int n_slot_ok = 0;
  int n_slot_late_sent = 0;  // IN of the cycle integrated into, dispatch passed
  int n_in_sched = 0;
  int n_out_sched_in = 0;
  int n_ambig = 0;
  int n_clears = 0;

  function automatic string slot_str(km_pcf_slot_t s);
    return $sformatf(
        "dispatch %0h ic %0h memb %0h prio %0d dom %0h type %0d tc %0h",
        s.dispatch_ns,
        s.f.ic,
        s.f.membership,
        s.f.prio,
        s.f.domain,
        s.f.pcf_type,
        s.f.tc
    );
  endfunction

  function automatic void fail(string msg);
    errors++;
    if (errors <= 40) $display("ERROR cyc %0d ns %0h: %s", cycle, ns_q, msg);
  endfunction

  always_comb begin
    tm          = '0;
    tm.ns       = ns_q;
    tm.ic_valid = ic_valid_q;
    tm.ic_num   = ic_num_q;
    tm.ic_start = ic_start_q;
    tm.ic_pulse = ic_pulse_q;
    tm.cc_valid = cc_valid_q;
    tm.cc_num   = cc_num_q;
    tm.cc_start = cc_start_q;
    tm.cc_pulse = cc_pulse_q;
    tm.sync_ok  = tsync_ok_q;
  end

  // ---------------------------------------------------------------- per-cycle bench
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: watchdog");
      $finish;
    end
    model.regs = regs;
    mon_events();
    mon_slots();
    mon_ctl();
    mon_status();
    mon_tbus();
    if (cycle % 64 == 0) check_lost();
    proto_eval();
    integ_check();
    check_cfg();
    step_time();
    drive_slot_side();
    drive_pcfs();
  end

  task automatic mon_events();
    for (int c = 0; c < NUM_CH; c++) begin
      km_port_evt_t rest;
      rest          = evt[c];
      rest.pcf_rx   = 1'b0;
      rest.pcf_drop = 1'b0;
      if (rest != '0) fail($sformatf("ch%0d: port event other than pcf_rx/pcf_drop", c));
      if (!rst_n) begin
        if (evt[c].pcf_rx || evt[c].pcf_drop) fail($sformatf("ch%0d: PCF event in reset", c));
        continue;
      end
      if (trace && (evt[c].pcf_rx || evt[c].pcf_drop))
        $display(
            "TRACE cyc %0d ch%0d event rx %0d drop %0d", cycle, c, evt[c].pcf_rx, evt[c].pcf_drop
        );
      if (evt[c].pcf_rx && evt[c].pcf_drop) begin
        if (exp_evt[c].size() < 2) fail($sformatf("ch%0d: pcf_rx and pcf_drop with <2 PCFs", c));
        else if (exp_evt[c][0].acc == exp_evt[c][1].acc)
          fail($sformatf(
               "ch%0d: pcf_rx and pcf_drop together, expected two %s",
               c,
               exp_evt[c][0].acc ? "pcf_rx" : "pcf_drop"
               ));
        repeat (2) if (exp_evt[c].size() != 0) void'(exp_evt[c].pop_front());
      end else if (evt[c].pcf_rx || evt[c].pcf_drop) begin
        if (exp_evt[c].size() == 0) fail($sformatf("ch%0d: PCF event with no PCF", c));
        else begin
          exp_evt_t e = exp_evt[c].pop_front();
          if (e.acc != evt[c].pcf_rx)
            fail($sformatf(
                 "ch%0d: PCF counted %s, expected %s",
                 c,
                 evt[c].pcf_rx ? "pcf_rx" : "pcf_drop",
                 e.acc ? "pcf_rx" : "pcf_drop"
                 ));
        end
      end
      if (exp_evt[c].size() != 0 && cycle - exp_evt[c][0].cyc > EVT_LAT) begin
        fail($sformatf(
             "ch%0d: no %s within %0d cycles of a PCF",
             c,
             exp_evt[c][0].acc ? "pcf_rx" : "pcf_drop",
             EVT_LAT
             ));
        void'(exp_evt[c].pop_front());
      end
    end
  endtask

  task automatic mon_slots();
    for (int c = 0; c < NUM_CH; c++) begin
      if (!rst_n) begin
        if (slot_vld[c]) fail($sformatf("ch%0d: slot valid in reset", c));
        prev_vld[c] = 1'b0;
        continue;
      end
      // held until taken; a channel disabled meanwhile may drop it
      if (prev_vld[c] && !prev_rdy[c] && prev_en[c] && regs.ch_en[c]) begin
        if (!slot_vld[c]) fail($sformatf("ch%0d: slot withdrawn before ready", c));
        else if (slot[c] != prev_slot[c]) fail($sformatf("ch%0d: slot changed while waiting", c));
      end
      if (slot_vld[c]) begin
        if (exp_slot[c].size() == 0) begin
          if (!prev_vld[c] || prev_rdy[c])
            fail($sformatf(
                 "ch%0d: unexpected slot type %0d ic %0h dispatch %0h",
                 c,
                 slot[c].f.pcf_type,
                 slot[c].f.ic,
                 slot[c].dispatch_ns
                 ));
        end else begin
          if (!exp_slot[c][0].seen) begin
            exp_slot[c][0].seen = 1'b1;
            if (cycle - exp_slot[c][0].pulse_cyc > exp_slot[c][0].lat)
              fail($sformatf(
                   "ch%0d: slot type %0d %0d cycles late",
                   c,
                   exp_slot[c][0].s.f.pcf_type,
                   cycle - exp_slot[c][0].pulse_cyc
                   ));
          end
          if (slot_rdy[c]) begin
            exp_slot_t e = exp_slot[c].pop_front();
            if (!slot_match(slot[c], e))
              fail($sformatf(
                   "ch%0d: slot %s, expected %s (dispatch [%0h,%0h] for CS/CA)",
                   c,
                   slot_str(
                       slot[c]
                   ),
                   slot_str(
                       e.s
                   ),
                   e.disp_min,
                   e.disp_max
                   ));
            else if (e.csca) n_csca_ok++;
            else n_slot_ok++;
            last_disp[c] = slot[c].dispatch_ns;
            last_type[c] = slot[c].f.pcf_type;
            echo_slot(c, slot[c]);
            if (e.optional) n_slot_late_sent++;
            if (!e.optional && !km_time_ge(e.deadline, ns_q))
              fail($sformatf("ch%0d: IN slot taken after dispatch - lead", c));
          end
        end
      end
      if (exp_slot[c].size() != 0 && !exp_slot[c][0].seen
          && cycle - exp_slot[c][0].pulse_cyc > exp_slot[c][0].lat) begin
        if (!exp_slot[c][0].optional)
          fail($sformatf(
               "ch%0d: no slot type %0d (ic %0h) within %0d cycles",
               c,
               exp_slot[c][0].s.f.pcf_type,
               exp_slot[c][0].s.f.ic,
               exp_slot[c][0].lat
               ));
        void'(exp_slot[c].pop_front());
      end
      prev_vld[c]  = slot_vld[c];
      prev_rdy[c]  = slot_rdy[c];
      prev_slot[c] = slot[c];
      prev_en[c]   = regs.ch_en[c];
    end
  endtask

  function automatic bit slot_match(km_pcf_slot_t s, exp_slot_t e);
    km_pcf_slot_t a = s;
    km_pcf_slot_t b = e.s;
    if (!e.csca) return s == e.s;
    a.dispatch_ns = '0;
    a.f.ic = '0;
    b.dispatch_ns = '0;
    b.f.ic = '0;
    return a == b && ns_diff(
        s.dispatch_ns, e.disp_min
    ) >= 0 && ns_diff(
        s.dispatch_ns, e.disp_max
    ) <= 0;
  endfunction

  // the network returns our own IN: permanence point = dispatch + max_tx_delay
  function automatic void echo_slot(int c, km_pcf_slot_t s);
    km_ns_t perm = s.dispatch_ns + km_ns_t'(regs.max_tx_delay);
    km_ns_t inj = perm - 64'd1000;
    if (s.f.pcf_type != PCF_IN || !echo_in) return;
    if (ns_diff(inj, ns_q + 64'd100) < 0) inj = ns_q + 64'd100;
    if (plan_at(
            c, s.f.pcf_type, s.f.ic, s.f.prio, host_rate[c], perm, inj, 80, {1'b1, s.f.membership}
        ))
      n_echo++;
  endfunction

  // expected CS or CA slot on every enabled channel, requested about req_cyc
  function automatic void expect_csca(logic [3:0] pcf_type, longint req_cyc, int lat,
                                      km_ns_t disp_min, km_ns_t disp_max);
    for (int c = 0; c < NUM_CH; c++) begin
      exp_slot_t e;
      if (!regs.ch_en[c]) continue;
      e.s = '0;
      e.optional = 1'b0;
      e.seen = 1'b0;
      e.s.f.membership = regs.own_membership;
      e.s.f.prio = regs.sync_priority;
      e.s.f.domain = regs.sync_domain;
      e.s.f.pcf_type = pcf_type;
      e.s.f.tc = {32'b0, regs.tx_delay[c][host_rate[c]], 16'b0};
      e.pulse_cyc = req_cyc;
      e.lat = lat;
      e.csca = 1'b1;
      e.disp_min = disp_min;
      e.disp_max = disp_max;
      e.deadline = disp_max + 64'd100000;  // no lead rule on unscheduled PCFs here
      exp_slot[c].push_back(e);
    end
  endfunction

  task automatic mon_ctl();
    if (!rst_n) begin
      if (ctl.origin_vld || ctl.corr_vld || ctl.origin_clear || ctl.rate_vld)
        fail("time control command in reset");
      clear_prev = 1'b0;
      return;
    end
    if (ctl.origin_vld) begin
      if (regs.role == KM_ROLE_FREE) fail("origin_vld in the free-running role");
      obs_origin.push_back('{t: ns_q, ic: ctl.origin_ic, start: ctl.origin_start});
      if (trace || regs.role == KM_ROLE_SM)
        $display("INFO %0h: origin ic %0h start %0h", ns_q, ctl.origin_ic, ctl.origin_start);
    end
    if (ctl.corr_vld) begin
      if (regs.role == KM_ROLE_FREE) fail("corr_vld in the free-running role");
      obs_corr.push_back('{t: ns_q, corr: ctl.corr});
      pi_step(ctl.corr);
    end
    if (ctl.rate_vld) begin
      if (exp_rate.size() == 0)
        fail($sformatf("rate_vld %0d with no correction before it", ctl.rate_adj));
      else begin
        exp_rate_t e = exp_rate.pop_front();
        if (ctl.rate_adj != e.adj)
          fail($sformatf(
               "rate_adj %0d, expected %0d (kp %0d ki %0d)",
               ctl.rate_adj,
               e.adj,
               regs.pi_kp_shift,
               regs.pi_ki_shift
               ));
        else n_rate_ok++;
      end
    end
    if (exp_rate.size() != 0 && cycle > exp_rate[0].cyc) begin
      fail($sformatf("no rate_vld within %0d cycles (expected %0d)", RATE_LAT, exp_rate[0].adj));
      void'(exp_rate.pop_front());
    end
    if (ctl.origin_clear && !clear_prev) begin
      if (clear_expected) begin
        clear_expected = 1'b0;
        n_clears++;
      end else obs_clear.push_back(ns_q);
    end
    clear_prev = ctl.origin_clear;
    if (clear_expected && cycle > clear_deadline) begin
      fail("no origin_clear after en low in SYNC");
      clear_expected = 1'b0;
    end
    if (obs_clear.size() != 0 && ns_diff(ns_q, obs_clear[0]) > 4000) begin
      fail($sformatf("origin_clear at %0h with no clique and no disable", obs_clear[0]));
      void'(obs_clear.pop_front());
    end
    match_origins();
  endtask

  // PI loop on each correction c (whole ns): I += (c << 10) >>> ki; adj = I + (c << 10) >>> kp,
  // both clamped; both shifts 31: no trim
  function automatic void pi_step(logic signed [39:0] corr);
    int c = int'(corr >>> 16);
    longint adj;
    if (regs.pi_ki_shift == 5'(SHIFT_OFF) && regs.pi_kp_shift == 5'(SHIFT_OFF)) return;
    if (clamp_trim(pi_int + pi_term(c, regs.pi_ki_shift)) != pi_int + pi_term(c, regs.pi_ki_shift))
      n_clamp++;
    pi_int = clamp_trim(pi_int + pi_term(c, regs.pi_ki_shift));
    adj = clamp_trim(pi_int + pi_term(c, regs.pi_kp_shift));
    exp_rate.push_back('{adj: 24'(adj), cyc: cycle + RATE_LAT});
    trim_sent = 1'b1;
  endfunction

  task automatic match_origins();
    while (exp_origin.size() != 0 && obs_origin.size() != 0) begin
      exp_origin_t e = exp_origin.pop_front();
      obs_origin_t o = obs_origin.pop_front();
      bit alt_ok = e.alt && o.ic == e.alt_ic && o.start == e.alt_start;
      if (!alt_ok && (o.ic != e.ic || ns_diff(
              o.start, e.start_min
          ) < 0 || ns_diff(
              o.start, e.start_max
          ) > 0) || ns_diff(
              o.t, e.t_min
          ) < 0 || ns_diff(
              o.t, e.t_max
          ) > 0)
        fail($sformatf(
             "origin ic %0h start %0h at %0h, expected ic %0h start [%0h,%0h] at [%0h,%0h]",
             o.ic,
             o.start,
             o.t,
             e.ic,
             e.start_min,
             e.start_max,
             e.t_min,
             e.t_max
             ));
      else n_origin_ok++;
    end
    if (exp_origin.size() != 0 && ns_diff(
            ns_q, exp_origin[0].made
        ) > 400 && ns_diff(
            ns_q, exp_origin[0].t_max
        ) > 0) begin
      fail($sformatf("no origin for ic %0h (start %0h)", exp_origin[0].ic, exp_origin[0].start_min
           ));
      void'(exp_origin.pop_front());
    end
    if (obs_origin.size() != 0 && ns_diff(ns_q, obs_origin[0].t) > 4000) begin
      fail($sformatf(
           "origin ic %0h start %0h with no integrating IN", obs_origin[0].ic, obs_origin[0].start
           ));
      void'(obs_origin.pop_front());
    end
  endtask

  task automatic mon_status();
    if (!rst_n) begin
      if (irq_change && !irq_in_reset) fail("irq_change high in reset");
      irq_in_reset = irq_in_reset || irq_change;  // reported once per reset
      st_prev = status.state;
      return;
    end
    irq_in_reset = 1'b0;
    if (st_hist.size() == 0 || status.state != st_hist[$].st
        || status.clique_events != st_hist[$].cliques) begin
      st_hist.push_back('{t: ns_q, st: status.state, cliques: status.clique_events});
      if (st_hist.size() > 64) void'(st_hist.pop_front());
    end
    if (status.state != st_prev) begin
      state_changes++;
      $display("INFO %0h: state %s -> %s", ns_q, st_prev.name(), status.state.name());
    end
    if (irq_change) irq_pulses++;
    st_prev = status.state;
  endtask

  task automatic mon_tbus();
    if (!rst_n) begin
      tb_out = 1'b0;
      return;
    end
    if (!tbus_rsp.ack && tbus_rsp.rdata != '0) fail("table bus rdata not zero without ack");
    if (tbus_req.vld) begin
      tb_out     = 1'b1;
      tb_out_cyc = cycle;
      tb_out_tbl = tbus_req.tbl;
    end
    if (tbus_rsp.ack) begin
      if (!tb_out) fail("table bus ack without a request");
      else if (tb_out_tbl != KM_TBL_SYNC)
        fail($sformatf("table bus: acked table %0d it does not own", tb_out_tbl));
      tb_out = 1'b0;
    end
    if (tb_out && cycle - tb_out_cyc > TBUS_TIMEOUT) begin
      if (tb_out_tbl == KM_TBL_SYNC) fail("table bus: no ack within TBUS_TIMEOUT");
      tb_out = 1'b0;
    end
  endtask

  // ---------------------------------------------------------------- protocol model
  function automatic st_evt_t state_at(km_ns_t t);
    st_evt_t none = '{t: 0, st: KM_SS_INTEGRATE, cliques: 0};
    for (int i = st_hist.size() - 1; i >= 0; i--)
    if (ns_diff(t, st_hist[i].t) >= 0) return st_hist[i];
    return st_hist.size() != 0 ? st_hist[0] : none;
  endfunction

  function automatic bit in_sync(km_sync_state_e st);
    return st == KM_SS_SYNC || st == KM_SS_STABLE;
  endfunction

  function automatic km_sync_state_e restart_state();
    return regs.role == KM_ROLE_SM ? KM_SS_LISTEN : KM_SS_INTEGRATE;
  endfunction

  function automatic km_ns_t close_ns(cyc_t y);
    return y.close;
  endfunction

  function automatic void new_cycle(km_ns_t s, logic [31:0] n, bit set);
    cyc_t y;
    int   idx = 1;
    if (cyc_q.size() != 0 && !cyc_q[$].ended) begin
      cyc_q[$].ended = 1'b1;
      cyc_q[$].end_ns = s;
      cyc_q[$].sync_thr = regs.sync_threshold;
      cyc_q[$].async_thr = regs.async_threshold;
      if (set) cyc_q[$].aborted = 1'b1;
      else idx = cyc_q[$].index + 1;
    end
    if (set) begin
      idx = 1;
      good_cycles = 0;
    end
    y.start = s;
    y.close = s + km_ns_t'(regs.expected_pit) + km_ns_t'(regs.precision) + km_ns_t'(CLOSE_NS);
    y.end_ns = s;
    y.ended = 1'b0;
    y.aborted = 1'b0;
    y.num = n;
    y.index = idx;
    foreach (y.slots[c]) y.slots[c] = '{vld: 1'b0, memb: '0, prio: '0, c: 0};
    y.sync_or = '0;
    y.async_or = '0;
    y.ambig_corr = 1'b0;
    y.ambig_clique = 1'b0;
    y.corr_done = 1'b0;
    cyc_q.push_back(y);
  endfunction

  function automatic void abort_cycle(km_ns_t t);
    if (cyc_q.size() == 0 || cyc_q[$].ended) return;
    cyc_q[$].ended   = 1'b1;
    cyc_q[$].aborted = 1'b1;
    cyc_q[$].end_ns  = t;
  endfunction

  // a released IN: selection slot and clique counts of the cycle it was released in
  function automatic void proto_in(ref_pcf_t e, ref_log_t x1, ref_log_t x2);
    int k = -1;
    km_ns_t close;
    st_evt_t s1, s2;
    bit sure;
    for (int i = cyc_q.size() - 1; i >= 0; i--) begin
      if (ns_diff(e.rel_ns, cyc_q[i].start) >= 0) begin
        k = i;
        break;
      end
    end
    if (k < 0 || (cyc_q[k].ended && ns_diff(e.rel_ns, cyc_q[k].end_ns) >= 0)) return;
    sure = x1.in_sched == x2.in_sched && ns_diff(e.rel_ns, cyc_q[k].start) > EDGE_NS &&
        !(cyc_q[k].ended && ns_diff(cyc_q[k].end_ns, e.rel_ns) <= EDGE_NS);
    if (!sure) cyc_q[k].ambig_clique = 1'b1;
    if (x1.in_sched) cyc_q[k].sync_or |= e.pcf.f.membership;
    else cyc_q[k].async_or |= e.pcf.f.membership;
    if (!(x1.in_sched || x2.in_sched)) return;
    s1 = state_at(e.rel_ns);
    s2 = state_at(e.rel_ns + AMBIG_NS);
    close = close_ns(cyc_q[k]);
    if (x1.in_sched != x2.in_sched || in_sync(
            s1.st
        ) != in_sync(
            s2.st
        ) || (ns_diff(
            e.rel_ns, close - CLOSE_NS
        ) > 0 && ns_diff(
            e.rel_ns, close + 100
        ) < 0)) begin
      cyc_q[k].ambig_corr = 1'b1;
      return;
    end
    if (!in_sync(s1.st) || ns_diff(e.rel_ns, close) > 0) return;
    // one IN per channel enters selection: the first, or a higher key [S10]
    if (!cyc_q[k].slots[e.pcf.ch].vld || model.key_of(e) > in_key(
            cyc_q[k].slots[e.pcf.ch].memb, cyc_q[k].slots[e.pcf.ch].prio, regs.memb_ignore
        ))
      cyc_q[k].slots[e.pcf.ch] = '{
          vld: 1'b1,
          memb: e.pcf.f.membership,
          prio: e.pcf.f.prio,
          c: -int'($signed(x1.w3))
      };
  endfunction

  function automatic bit release_pending(km_ns_t t);
    foreach (model.live[i]) if (ns_diff(model.live[i].rel_ns, t) < 0) return 1'b1;
    return 1'b0;
  endfunction

  task automatic proto_eval();
    if (!rst_n || cyc_q.size() == 0) return;
    if (!cyc_q[0].corr_done) begin
      km_ns_t close = close_ns(cyc_q[0]);
      bit cut = cyc_q[0].ended && ns_diff(cyc_q[0].end_ns, close) < 0;
      if ((cut && ns_diff(
              ns_q, cyc_q[0].end_ns
          ) > 400) || (ns_diff(
              ns_q, close
          ) > 400 && !release_pending(
              close + 100
          )))
        eval_corr(cut);
    end else if (cyc_q[0].ended && ns_diff(
            ns_q, cyc_q[0].end_ns
        ) > JUDGE_TOL_NS + 100 && !release_pending(
            cyc_q[0].end_ns + 100
        )) begin
      eval_clique();
      void'(cyc_q.pop_front());
    end
    // a correction that no window close claims
    if (obs_corr.size() != 0 && (cyc_q.size() == 0 || ns_diff(
            obs_corr[0].t, cyc_q[0].start
        ) < 0)) begin
      fail($sformatf(
           "correction %0d at %0h outside any window close", obs_corr[0].corr, obs_corr[0].t));
      void'(obs_corr.pop_front());
    end
  endtask

  // one correction per cycle at the window close, from the selected slots
  task automatic eval_corr(bit cut);
    cyc_t y = cyc_q[0];
    km_ns_t close = close_ns(y);
    int corr;
    logic [31:0] memb_or;
    int n_sel = select_corr(y.slots, regs.memb_ignore, corr, memb_or);
    obs_corr_t got[$];
    cyc_q[0].corr_done = 1'b1;
    while (obs_corr.size() != 0 && ns_diff(
        obs_corr[0].t, close + CORR_TOL_NS
    ) <= 0) begin
      if (ns_diff(obs_corr[0].t, close) < 0)
        fail($sformatf(
             "correction %0d at %0h before the window close %0h of ic %0h",
             obs_corr[0].corr,
             obs_corr[0].t,
             close,
             y.num
             ));
      else got.push_back(obs_corr[0]);
      void'(obs_corr.pop_front());
    end
    if (got.size() > 1)
      fail($sformatf("%0d corrections at the close of ic %0h", got.size(), y.num));
    if (y.ambig_corr) begin
      n_corr_ambig++;
      return;
    end
    if (n_sel == 0 || cut) begin
      if (got.size() != 0)
        fail($sformatf(
             "correction %0d at %0h, ic %0h has no selected IN", got[0].corr, got[0].t, y.num));
      return;
    end
    if (got.size() == 0) begin
      fail($sformatf(
           "no correction at the close %0h of ic %0h (expected %0d ns from %0d INs)",
           close,
           y.num,
           corr,
           n_sel
           ));
      return;
    end
    if (got[0].corr != 40'(longint'(corr) * 65536))
      fail($sformatf(
           "ic %0h: correction %0d ns at %0h, expected %0d ns (%0d selected: %0d/%0d ns, memb %0h/%0h)",
           y.num,
           got[0].corr >>> 16,
           got[0].t,
           corr,
           n_sel,
           y.slots[0].c,
           y.slots[NUM_CH-1].c,
           y.slots[0].memb,
           y.slots[NUM_CH-1].memb
           ));
    else begin
      n_corr_sel[n_sel]++;
      // status: OR of the selected memberships and the correction (no later one yet)
      if (obs_corr.size() == 0 && (status.membership != memb_or || status.last_corr != corr))
        fail($sformatf(
             "status membership %0h last_corr %0d after ic %0h, expected %0h %0d",
             status.membership,
             status.last_corr,
             y.num,
             memb_or,
             corr
             ));
    end
  endtask

  // clique detection at the end of a judged cycle (the third pulse after an origin on)
  task automatic eval_clique();
    cyc_t y = cyc_q[0];
    st_evt_t st_old = state_at(y.end_ns - 64'd100);
    st_evt_t st_new = state_at(y.end_ns + km_ns_t'(JUDGE_TOL_NS));
    km_sync_state_e want = st_old.st;
    int sync_n = popcount(y.sync_or & ~regs.memb_ignore);
    int async_n = popcount(y.async_or & ~regs.memb_ignore);
    bit clique = 1'b0;
    bit restart = 1'b0;
    if (y.aborted || y.index < 2 || !in_sync(st_old.st) || !regs.en) return;
    if (y.async_thr != 0 && async_n >= int'(y.async_thr)) begin
      want = restart_state();
      clique = 1'b1;
      restart = 1'b1;
    end else if (sync_n < int'(y.sync_thr)) begin
      want = st_old.st == KM_SS_STABLE ? KM_SS_SYNC : restart_state();
      clique = 1'b1;
      restart = st_old.st == KM_SS_SYNC;
    end else if (st_old.st == KM_SS_SYNC && good_cycles + 1 >= STABLE_CYCLES) want = KM_SS_STABLE;
    if (y.ambig_clique && (st_new.st != want || st_new.cliques - st_old.cliques != 16'(clique))) begin
      n_clique_ambig++;
      good_cycles = 0;
      if (!in_sync(st_new.st)) void'(obs_clear.pop_front());
      return;
    end
    if (st_new.st != want || st_new.cliques - st_old.cliques != 16'(clique))
      fail($sformatf(
           "cycle end %0h (ic %0h, index %0d): %s -> %s with %0d clique events, expected %s and %0d (sync %0d/%0d, async %0d/%0d)",
           y.end_ns,
           y.num,
           y.index,
           st_old.st.name(),
           st_new.st.name(),
           st_new.cliques - st_old.cliques,
           want.name(),
           clique,
           sync_n,
           y.sync_thr,
           async_n,
           y.async_thr
           ));
    if (restart) begin
      integ_wait = 1'b1;
      integ_open = 1'b0;
      integ_bound = async_n >= int'(y.async_thr) && y.async_thr != 0;
      // origin_clear from the restart, at this cycle end
      if (obs_clear.size() == 0 || ns_diff(
              obs_clear[0], y.end_ns - 64'd20
          ) < 0 || ns_diff(
              obs_clear[0], y.end_ns + km_ns_t'(JUDGE_TOL_NS)
          ) > 0)
        fail($sformatf("no origin_clear at the clique restart at %0h", y.end_ns));
      else void'(obs_clear.pop_front());
    end
    if (trace || clique)
      $display(
          "INFO ic %0h end %0h: %s -> %s (sync %0d, async %0d)",
          y.num,
          y.end_ns,
          st_old.st.name(),
          st_new.st.name(),
          sync_n,
          async_n
      );
    if (clique) begin
      good_cycles = 0;
      if (async_n >= int'(y.async_thr) && y.async_thr != 0) n_async_clique++;
      else n_sync_clique++;
    end else begin
      good_cycles++;
      if (want == KM_SS_STABLE && st_old.st == KM_SS_SYNC) n_stable++;
    end
  endtask

  task automatic check_lost();
    for (int i = model.live.size() - 1; i >= 0; i--) begin
      if (ns_diff(ns_q, model.live[i].rel_ns) > LOST_NS) begin
        fail($sformatf(
             "PCF ch%0d type %0d memb %0h perm %0h never appeared in the log",
             model.live[i].pcf.ch,
             model.live[i].pcf.f.pcf_type,
             model.live[i].pcf.f.membership,
             model.live[i].perm
             ));
        model.live.delete(i);
      end
    end
  endtask

  task automatic step_time();
    km_ns_t        nxt = ns_q + 2;
    logic          v = ic_valid_q;
    logic   [31:0] n = ic_num_q;
    km_ns_t        s = ic_start_q;
    logic          ccv = cc_valid_q;
    logic   [31:0] ccn = cc_num_q;
    km_ns_t        ccs = cc_start_q;
    logic          pulse = 1'b0;
    logic          ccp = 1'b0;
    bit            set = 1'b0;
    logic   [31:0] cc_mask = (32'd1 << regs.cc_log2) - 1;
    if (!rst_n) begin
      v   = 1'b0;
      n   = '0;
      s   = '0;
      ccv = 1'b0;
    end else if (regs.role == KM_ROLE_FREE) begin
      if (!regs.en) begin
        v   = 1'b0;
        ccv = 1'b0;
      end else if (!v) begin
        v   = 1'b1;
        n   = '0;
        s   = nxt;
        set = 1'b1;
      end
    end else if (ctl.origin_clear) begin
      v   = 1'b0;
      ccv = 1'b0;
    end else if (ctl.origin_vld) begin
      v   = 1'b1;
      n   = ctl.origin_ic;
      s   = ctl.origin_start;
      set = 1'b1;
    end
    if (!set && v && km_time_ge(nxt, s + km_ns_t'(regs.ic_dur))) begin
      s     = s + km_ns_t'(regs.ic_dur);
      n     = n + 1;
      pulse = 1'b1;
      if ((n & cc_mask) == 0) begin
        ccv = 1'b1;
        ccn = n >> regs.cc_log2;
        ccs = s;
        ccp = 1'b1;
      end
    end
    if (set) begin
      pulse = 1'b1;
      if ((n & cc_mask) == 0) begin
        ccv = 1'b1;
        ccn = n >> regs.cc_log2;
        ccs = s;
        ccp = 1'b1;
      end else ccv = 1'b0;
    end
    if (v != ic_valid_q || n != ic_num_q || s != ic_start_q) model.add_origin(nxt, v, n, s);
    if (rst_n && regs.role != KM_ROLE_FREE) begin
      if (pulse) new_cycle(s, n, set);
      else if (ctl.origin_clear && ic_valid_q) abort_cycle(nxt);
    end
    // SM in SYNC: an IN on every enabled channel at ic_start + sm_dispatch of every cycle; at an
    // origin's own pulse the state may still be changing
    if (pulse && rst_n && regs.en && regs.role == KM_ROLE_SM
        && (set || status.state == KM_SS_SYNC || status.state == KM_SS_STABLE)) begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (regs.ch_en[c]) begin
          exp_slot_t e;
          e.s.dispatch_ns = s + km_ns_t'(regs.sm_dispatch);
          e.s.f.ic = n;
          e.s.f.membership = regs.own_membership;
          e.s.f.prio = regs.sync_priority;
          e.s.f.domain = regs.sync_domain;
          e.s.f.pcf_type = PCF_IN;
          e.s.f.tc = {32'b0, regs.tx_delay[c][host_rate[c]], 16'b0};
          e.pulse_cyc = cycle + 1;
          e.deadline = e.s.dispatch_ns - km_ns_t'(regs.lead);
          e.optional = set || ns_diff(e.deadline, nxt) < 2 * (SLOT_LAT + 120);
          e.seen = 1'b0;
          e.csca = 1'b0;
          e.lat = SLOT_LAT;
          exp_slot[c].push_back(e);
        end
      end
    end
    ns_q       <= nxt;
    ic_valid_q <= v;
    ic_num_q   <= n;
    ic_start_q <= s;
    ic_pulse_q <= pulse;
    cc_valid_q <= ccv;
    cc_num_q   <= ccn;
    cc_start_q <= ccs;
    cc_pulse_q <= ccp;
    tsync_ok_q <= (regs.role == KM_ROLE_FREE) ? regs.en : (rst_n && ctl.sync_ok);
  endtask

  // scheduler side: random backpressure with occasional stalls, line_free around now.
  // Vectors are assigned whole: Verilator mis-indexes NBAs to a loop-indexed bit in a task.
  task automatic drive_slot_side();
    logic   [NUM_CH-1:0] rdy_n;
    km_ns_t [NUM_CH-1:0] free_n;
    for (int c = 0; c < NUM_CH; c++) begin
      bit rdy;
      if (stall[c] > 0) begin
        stall[c]--;
        rdy = 1'b0;
      end else if ($urandom % 300 == 0) begin
        stall[c] = 1 + $urandom % 100;
        rdy = 1'b0;
      end else rdy = ($urandom % 100) < rdy_pct;
      rdy_n[c] = rdy && !force_stall;
      case (lf_mode)
        1: free_n[c] = lf_val[c];
        2: free_n[c] = ns_q - 64'd1000;
        default: free_n[c] = ns_q + km_ns_t'($urandom % 4000) - 64'd1000;
      endcase
    end
    slot_rdy  <= rdy_n;
    line_free <= free_n;
  endtask

  task automatic drive_pcfs();
    logic       [NUM_CH-1:0] vld_n = '0;
    km_pcf_rx_t [NUM_CH-1:0] pcf_n = pcf;
    for (int c = 0; c < NUM_CH; c++) begin
      gap[c]++;
      if (rst_n && traffic_en && plan_q[c].size() != 0 && gap[c] >= MIN_GAP && km_time_ge(
              ns_q + 2, plan_q[c][0].inject_ns
          )) begin
        plan_t p = plan_q[c].pop_front();
        if (model.accept(p.pcf) && model.ambiguous(p.pcf, ns_q + 2, GUARD_NS)) n_skipped++;
        else begin
          inject(c, p.pcf, ns_q + 2);
          vld_n[c] = 1'b1;
          pcf_n[c] = p.pcf;
        end
      end
    end
    pcf_vld <= vld_n;
    pcf     <= pcf_n;
  endtask

  task automatic inject(int c, km_pcf_rx_t p, km_ns_t arr_ns);
    bit acc = model.accept(p);
    gap[c] = 0;
    n_sent++;
    injected_since_reset++;
    exp_evt[c].push_back('{acc: acc, cyc: cycle + 1});
    if (trace)
      $display(
          "TRACE %0d ch%0d PCF %0d ic %0h memb %0h prio %0d dom %0h tc %0h rate %0d rx %0h arr %0h perm %0h acc %0d",
          cycle + 1,
          c,
          p.f.pcf_type,
          p.f.ic,
          p.f.membership,
          p.f.prio,
          p.f.domain,
          p.f.tc,
          p.rate,
          p.rx_ns,
          arr_ns,
          model.perm_point(
              p
          ),
          acc
      );
    if (!acc) n_refused++;
    else begin
      ref_pcf_t e = model.make_entry(n_sent, p, arr_ns);
      ref_pcf_t loser;
      ins_e r = model.insert(e, loser);
      if (ns_diff(e.perm, arr_ns) <= 0) n_late++;
      if (r == INS_REPLACED) begin
        if (p.f.pcf_type == PCF_IN) n_repl_in++;
        else n_repl_csca++;
      end else if (r == INS_LOST) n_lost++;
    end
  endtask

  // ---------------------------------------------------------------- table bus and log poller
  task automatic tbus_access(input km_tbl_e tbl, input km_ch_t ch, input logic [15:0] addr,
                             input bit we, input logic [31:0] wdata, output logic [31:0] rdata,
                             output km_ns_t t, output bit ok);
    int ep = reset_epoch;
    ok = 1'b0;
    rdata = '0;
    t = ns_q;
    @(posedge clk);
    if (!rst_n || ep != reset_epoch) return;
    tbus_req <= '{vld: 1'b1, we: we, tbl: tbl, ch: ch, addr: addr, wdata: wdata};
    for (int i = 0; i <= TBUS_TIMEOUT + 4; i++) begin
      @(posedge clk);
      if (i == 0) tbus_req.vld <= 1'b0;
      if (!rst_n || ep != reset_epoch) return;
      if (tbus_rsp.ack) begin
        rdata = tbus_rsp.rdata;
        t = ns_q;
        ok = 1'b1;
        return;
      end
    end
  endtask

  task automatic log_read(input int addr, output logic [31:0] rdata, output km_ns_t t,
                          output bit ok);
    tbus_access(KM_TBL_SYNC, '0, 16'(addr), 1'b0, '0, rdata, t, ok);
  endtask

  initial begin : poller
    int unsigned next = 0;
    km_ns_t t_prev = T0;
    int ep = 0;
    tbus_req <= '0;
    forever begin
      logic [31:0] idx;
      km_ns_t t_idx;
      bit ok;
      int expect_zero;
      @(posedge clk);
      if (!rst_n || ep != reset_epoch) begin
        next = 0;
        t_prev = ns_q;
        ep = reset_epoch;
        continue;
      end
      if (poll_pause) begin
        poll_idle = 1'b1;
        continue;
      end
      poll_idle   = 1'b0;
      expect_zero = injected_since_reset == 0;
      log_read(LOG_INDEX_ADDR, idx, t_idx, ok);
      if (!ok) continue;
      if (expect_zero && idx != 0)
        fail($sformatf("log write index %0d after reset, expected 0", idx));
      if (idx - next > 32'h8000_0000) begin
        fail($sformatf("log write index went back from %0d to %0d", next, idx));
        next = idx;
        continue;
      end
      if (idx - next > PERM_LOG) begin
        fail($sformatf("bench: log overrun, %0d entries unread", idx - next - PERM_LOG));
        next = idx - PERM_LOG;
      end
      while (next != idx) begin
        logic [31:0] w[4];
        km_ns_t t;
        for (int k = 0; k < 4; k++) begin
          log_read(4 * (next % PERM_LOG) + k, w[k], t, ok);
          if (!ok) break;
        end
        if (!ok) break;
        process_log(next, w, t_idx, t_prev);
        next++;
      end
      if (ok) t_prev = t_idx;
    end
  end

  task automatic process_log(int unsigned n, logic [31:0] w[4], km_ns_t t_obs, km_ns_t t_prev);
    int idx = model.find_entry(w);
    int bad;
    ref_pcf_t e;
    ref_log_t x1, x2, x;
    bit m1, m2;
    logic [31:0] w0 = w[0] & ~32'h0400_0000;  // bit 26 is not defined
    if (trace) $display("TRACE log %0d: %h %h %h %h seen by %0h", n, w[0], w[1], w[2], w[3], t_obs);
    if (idx < 0) begin
      fail($sformatf(
           "log entry %0d: type %0d ch %0d ic %0h memb %0h pos %0d is no queued PCF",
           n,
           w[0][31:28],
           w[0][25:24],
           w[0][23:0],
           w[1],
           $signed(
               w[2]
           )
           ));
      return;
    end
    e   = model.live[idx];
    bad = model.order_violation(idx);
    if (bad >= 0)
      fail($sformatf(
           "log entry %0d: ch%0d type %0d perm %0h released before ch%0d type %0d perm %0h",
           n,
           e.pcf.ch,
           e.pcf.f.pcf_type,
           e.perm,
           model.live[bad].pcf.ch,
           model.live[bad].pcf.f.pcf_type,
           model.live[bad].perm
           ));
    foreach (model.live[i])
      if (i != idx && ns_diff(model.live[i].arr_ns, e.arr_ns) < 0) n_inversions++;
    x1 = model.predict(e, model.origin_at(e.rel_ns));
    x2 = model.predict(e, model.origin_at(e.rel_ns + AMBIG_NS));
    m1 = w0 == x1.w0 && w[2] == x1.w2 && w[3] == x1.w3;
    m2 = w0 == x2.w0 && w[2] == x2.w2 && w[3] == x2.w3;
    if (x1 != x2) n_ambig++;
    if (!m1 && !m2)
      fail($sformatf(
           "log %0d (ch%0d type %0d memb %0h): %h %h %h, expected %h %h %h (pos %0d dev %0d)",
           n,
           e.pcf.ch,
           e.pcf.f.pcf_type,
           w[1],
           w[0],
           w[2],
           w[3],
           x1.w0,
           x1.w2,
           x1.w3,
           $signed(
               x1.w2
           ),
           $signed(
               x1.w3
           )
           ));
    x = m1 ? x1 : x2;
    if (!km_time_ge(t_obs, e.perm))
      fail($sformatf(
           "log entry %0d logged by %0h, before its permanence point %0h", n, t_obs, e.perm));
    if (ns_diff(t_prev, e.rel_ns + LOG_LAT_NS) > 0)
      fail($sformatf("log entry %0d logged after %0h, release due at %0h", n, t_prev, e.rel_ns));
    if (e.pcf.f.pcf_type == PCF_IN) begin
      if (x.in_sched) n_in_sched++;
      else n_out_sched_in++;
    end
    if (integ_open && e.pcf.f.pcf_type == PCF_IN && window_after(e)) integ_close();
    if (integ_wait && e.pcf.f.pcf_type == PCF_IN && regs.role != KM_ROLE_FREE
        && popcount(e.pcf.f.membership & ~regs.memb_ignore) != 0) begin
      integ_candidate(e);
    end else if (regs.role != KM_ROLE_FREE && e.pcf.f.pcf_type == PCF_IN) begin
      if (integ_wait) n_not_cand++;
      proto_in(e, x1, x2);
    end
    last_logged_memb = e.pcf.f.membership;
    model.live.delete(idx);
    n_logged++;
  endtask

  // ---------------------------------------------------------------- integration window
  // release past the window end: INT_WINDOW 0 takes the first candidate only
  function automatic bit window_after(ref_pcf_t e);
    return integ_w == 0 || ns_diff(e.rel_ns, integ_first.rel_ns) > integ_w + WIN_EDGE_NS;
  endfunction

  function automatic void integ_candidate(ref_pcf_t e);
    longint d;
    if (!integ_open) begin
      integ_open  = 1'b1;
      integ_edge  = 1'b0;
      integ_w     = int_window(regs, integ_bound);
      integ_first = e;
      integ_held  = e;
      integ_other = e;
      if (integ_w == 0) integ_close();
      return;
    end
    d = ns_diff(e.rel_ns, integ_first.rel_ns);
    if (d >= integ_w - WIN_EDGE_NS) begin  // at the end: held either way
      integ_edge = 1'b1;
      integ_other = model.key_of(e) > model.key_of(integ_held) ? e : integ_held;
      return;
    end
    if (model.key_of(e) > model.key_of(integ_held)) begin
      integ_held = e;
      n_window_repl++;
    end
    if (!integ_edge) integ_other = integ_held;
  endfunction

  // origin from the held candidate: start = perm - expected_pit, one cycle on if it wholly
  // passed by the close
  function automatic void origin_of(ref_pcf_t h, output logic [31:0] ic, output km_ns_t start,
                                    output bit open, output logic [31:0] ic2,
                                    output km_ns_t start2);
    km_ns_t close_min = integ_first.perm + km_ns_t'(integ_w);
    km_ns_t close_max = integ_first.rel_ns + km_ns_t'(integ_w) + km_ns_t'(MAX_LAT_NS);
    longint dur = longint'(regs.ic_dur);
    start = h.perm - km_ns_t'(regs.expected_pit);
    ic = h.pcf.f.ic;
    start2 = start + km_ns_t'(dur);
    ic2 = ic + 1;
    open = 1'b0;
    if (ns_diff(close_min, start) >= dur) begin
      start = start2;
      ic = ic2;
    end else if (ns_diff(close_max, start) >= dur) open = 1'b1;
  endfunction

  function automatic void integ_close();
    exp_origin_t o;
    bit open1, open2;
    logic [31:0] ic1, ic1b, ic2, ic2b;
    km_ns_t s1, s1b, s2, s2b;
    origin_of(integ_held, ic1, s1, open1, ic1b, s1b);
    origin_of(integ_other, ic2, s2, open2, ic2b, s2b);
    if (s1 != integ_held.perm - km_ns_t'(regs.expected_pit)) n_catch_up++;
    o.ic = ic1;
    o.start_min = s1;
    o.start_max = s1;
    o.t_min = integ_first.perm + km_ns_t'(integ_w);
    o.t_max = integ_first.rel_ns + km_ns_t'(integ_w) + km_ns_t'(MAX_LAT_NS);
    o.made = ns_q;
    o.alt = open1 || integ_other.id != integ_held.id;
    o.alt_ic = open1 ? ic1b : ic2;
    o.alt_start = open1 ? s1b : s2;
    if (open1 && integ_other.id != integ_held.id) fail("bench: window edge and catch-up both open");
    exp_origin.push_back(o);
    integ_open = 1'b0;
    integ_wait = 1'b0;
    integ_bound = 1'b0;
    integrations_exp++;
  endfunction

  // window closed with no later IN logged: decide once every release before its end is in
  task automatic integ_check();
    if (!integ_open || !rst_n) return;
    if (ns_diff(ns_q, integ_first.rel_ns + km_ns_t'(integ_w)) > 400 && !release_pending(
            integ_first.rel_ns + km_ns_t'(integ_w + WIN_EDGE_NS + 1)
        ))
      integ_close();
  endtask

  // SYNC_CFG from the registers, CFG_LAT cycles after they last changed
  task automatic check_cfg();
    logic [4:0] want;
    if (!rst_n) return;
    if (regs != cfg_regs || host_rate != cfg_rate) begin
      cfg_regs = regs;
      cfg_rate = host_rate;
      cfg_cyc  = cycle;
      return;
    end
    if (cycle - cfg_cyc < CFG_LAT) return;
    want = sync_cfg(regs, cfg_rate);
    if (status.cfg_err != want) begin
      fail($sformatf("SYNC_CFG %b, expected %b", status.cfg_err, want));
      cfg_cyc = cycle;  // once per register setting
    end else if (cycle - cfg_cyc == CFG_LAT) n_cfg_ok++;
  endtask

  // ---------------------------------------------------------------- stimulus helpers
  function automatic km_pcf_rx_t make_pcf(
      int c, km_rate_e rate, km_ns_t rx_ns, logic [3:0] pcf_type, logic [31:0] ic, logic [7:0] prio,
      logic [7:0] domain, logic [63:0] tc, logic [32:0] memb = '0);
    km_pcf_rx_t p;
    memb_seq++;
    p.ch = km_ch_t'(c);
    p.rate = rate;
    p.rx_ns = rx_ns;
    p.f.ic = ic;
    p.f.membership = memb[32] ? memb[31:0] : memb_seq * 32'h9E37_79B1;  // given, or unique
    p.f.prio = prio;
    p.f.domain = domain;
    p.f.pcf_type = pcf_type;
    p.f.tc = tc;
    return p;
  endfunction

  function automatic void plan(int c, km_pcf_rx_t p, km_ns_t inject_ns);
    plan_t e = '{pcf: p, inject_ns: inject_ns};
    int i = plan_q[c].size();
    while (i > 0 && ns_diff(plan_q[c][i-1].inject_ns, inject_ns) > 0) i--;
    plan_q[c].insert(i, e);
  endfunction

  function automatic longint fixed_delay(int c, km_rate_e rate);
    return longint'(regs.wire_delay[c]) + longint'(regs.rx_delay[c][rate]);
  endfunction

  // PCF with this permanence point, presented at inject_ns, lat_ns after its SFD
  function automatic bit plan_at(int c, logic [3:0] pcf_type, logic [31:0] ic, logic [7:0] prio,
                                 km_rate_e rate, km_ns_t perm, km_ns_t inject_ns, int lat_ns,
                                 logic [32:0] memb = '0);
    km_ns_t rx_ns = inject_ns - km_ns_t'(lat_ns);
    longint tc_ns = ns_diff(rx_ns, perm) + longint'(regs.max_tx_delay) - fixed_delay(c, rate);
    if (tc_ns < 0 || tc_ns > longint'(regs.max_tx_delay)) return 1'b0;
    plan(c, make_pcf(c, rate, rx_ns, pcf_type, ic, prio, DOMAIN, {tc_ns[47:0], 16'($urandom)}, memb
         ), inject_ns);
    return 1'b1;
  endfunction

  // PCF with this permanence point, random rate, tc and arrival at least 200 ns before it
  function automatic bit plan_perm(int c, logic [3:0] pcf_type, logic [31:0] ic, logic [7:0] prio,
                                   km_ns_t perm, logic [32:0] memb = '0);
    for (int tries = 0; tries < 8; tries++) begin
      km_rate_e rate = km_rate_e'($urandom % NUM_RATE);
      int lat = 60 + $urandom % 300;
      longint fixed = fixed_delay(c, rate);
      longint tc_hi = longint'(regs.max_tx_delay) - fixed - lat - 200;
      longint tc_lo = ns_diff(ns_q + 40, perm) + longint'(regs.max_tx_delay) - fixed - lat;
      longint tc_ns;
      km_ns_t rx_ns;
      if (tc_lo < 0) tc_lo = 0;
      if (tc_hi < tc_lo) continue;
      tc_ns = tc_lo + longint'($urandom % (32'(tc_hi - tc_lo) + 1));
      rx_ns = perm - km_ns_t'(regs.max_tx_delay) + km_ns_t'(tc_ns) + km_ns_t'(fixed);
      plan(c, make_pcf(
           c, rate, rx_ns, pcf_type, ic, prio, DOMAIN, {tc_ns[47:0], 16'($urandom)}, memb),
           rx_ns + km_ns_t'(lat));
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // accepted PCF whose permanence point is already past on arrival: tc = max_tx_delay
  function automatic void plan_late(int c, logic [3:0] pcf_type, logic [31:0] ic,
                                    km_ns_t inject_ns);
    int lat = 60 + $urandom % 100;
    plan(c, make_pcf(
         c,
         KM_RATE_100M,
         inject_ns - km_ns_t'(lat),
         pcf_type,
         ic,
         8'd3,
         DOMAIN,
         {
           16'b0, regs.max_tx_delay, 16'($urandom)
         }
         ), inject_ns);
  endfunction

  // refused PCF: wrong domain, invalid type or tc above max_tx_delay
  function automatic void plan_refused(int c, int kind, logic [31:0] ic, km_ns_t inject_ns);
    logic [ 3:0] t = PCF_IN;
    logic [ 7:0] d = DOMAIN;
    logic [63:0] tc = {32'b0, 16'd100, 16'b0};
    case (kind % 5)
      0: d = DOMAIN ^ 8'(1 << ($urandom % 8));
      1: t = 4'd0;
      2: t = 4'(4 + $urandom % 12);
      3: tc = {16'b0, regs.max_tx_delay + 32'd1 + 32'($urandom % 1000), 16'($urandom)};
      default: tc = {16'(1 + $urandom % 4), 48'($urandom)};  // above 2^32 ns
    endcase
    plan(c, make_pcf(c, km_rate_e'($urandom % NUM_RATE), inject_ns - 64'd100, t, ic, 8'd1, d, tc),
         inject_ns);
  endfunction

  // ---------------------------------------------------------------- phase helpers
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_pulse();
    do @(posedge clk); while (!ic_pulse_q);
  endtask

  function automatic bit busy();
    bit b = model.live.size() != 0 || exp_origin.size() != 0 || obs_origin.size() != 0
        || exp_rate.size() != 0 || integ_open;
    for (int c = 0; c < NUM_CH; c++)
    b |= plan_q[c].size() != 0 || exp_evt[c].size() != 0 || exp_slot[c].size() != 0;
    return b;
  endfunction

  task automatic drain(string where, int max_cycles);
    int k = 0;
    while (busy() && k < max_cycles) begin
      @(posedge clk);
      k++;
    end
    if (busy())
      fail($sformatf(
           "%s: not drained after %0d cycles (live %0d, origins %0d/%0d, rate %0d)",
           where,
           max_cycles,
           model.live.size(),
           exp_origin.size(),
           obs_origin.size(),
           exp_rate.size()
           ));
    wait_cycles(40);
  endtask

  task automatic check_state(string where, km_sync_state_e st);
    if (status.state != st)
      fail($sformatf("%s: sync state %s, expected %s", where, status.state.name(), st.name()));
    if (ctl.sync_ok != (st == KM_SS_SYNC || st == KM_SS_STABLE))
      fail($sformatf("%s: sync_ok %0d in state %s", where, ctl.sync_ok, st.name()));
    if (irq_pulses != state_changes)
      fail($sformatf(
           "%s: %0d irq_change pulses for %0d state changes", where, irq_pulses, state_changes));
  endtask

  task automatic check_sync_status(string where, km_sync_state_e st = KM_SS_SYNC);
    check_state(where, st);
    if (status.integrations != 16'(integrations_exp))
      fail($sformatf(
           "%s: %0d integrations in the status, expected %0d",
           where,
           status.integrations,
           integrations_exp
           ));
  endtask

  task automatic do_reset(int hold_cycles);
    #0.3 rst_n = 1'b0;  // asynchronous, mid-cycle
    reset_epoch++;
    traffic_en = 1'b0;
    for (int c = 0; c < NUM_CH; c++) begin
      plan_q[c].delete();
      exp_evt[c].delete();
      exp_slot[c].delete();
    end
    model.live.delete();
    exp_origin.delete();
    obs_origin.delete();
    obs_corr.delete();
    cyc_q.delete();
    exp_rate.delete();
    obs_clear.delete();
    pi_int = 0;
    trim_sent = 1'b0;
    good_cycles = 0;
    clear_expected = 1'b0;
    integrations_exp = 0;
    injected_since_reset = 0;
    integ_open = 1'b0;
    integ_bound = 1'b0;
    wait_cycles(hold_cycles);
    @(negedge clk);
    rst_n = 1'b1;
    integ_wait = regs.role != KM_ROLE_FREE && regs.en;
  endtask

  task automatic set_en(bit en);
    @(negedge clk);
    if (!en && regs.en && ctl.sync_ok) begin
      clear_expected = 1'b1;
      clear_deadline = cycle + 32;
    end
    if (!en && regs.en) begin
      // a disable clears the integrator and sends one zero trim if a trim was sent
      pi_int = 0;
      if (trim_sent) exp_rate.push_back('{adj: '0, cyc: cycle + RATE_LAT});
      trim_sent = 1'b0;
    end
    regs.en = en;
    integ_wait = en && regs.role != KM_ROLE_FREE;
    integ_open = 1'b0;
  endtask

  // remote SMs as an SC sees them: IN on each channel near ic_start + expected_pit, each SM with
  // its own membership bits; SM 0 always has one in-schedule IN on the first enabled channel
  task automatic plan_round(km_ns_t s, logic [31:0] n, bit [NUM_CH-1:0] chs);
    logic [7:0] prios[3] = '{8'd5, 8'd9, 8'd5};
    logic [31:0] memb_pool[3][3] = '{
        '{32'h0000_0001, 32'h0000_0003, 32'h0000_0007},
        '{32'h0000_0010, 32'h0000_0030, 32'h0000_0070},
        '{32'h0000_0300, 32'h0000_0700, 32'h0000_0F00}
    };
    int pct[3] = '{100, 60, 40};
    int prec = int'(regs.precision);
    int first = 0;
    while (first < NUM_CH - 1 && !chs[first]) first++;
    for (int sm = 0; sm < 3; sm++) begin
      int base;
      logic [31:0] memb = memb_pool[sm][$urandom%3];
      if ($urandom % 100 >= pct[sm]) continue;
      base = int'($urandom % (prec + 1)) - prec / 2;
      for (int c = 0; c < NUM_CH; c++) begin
        int dev = base + int'($urandom % 61) - 30;
        logic [31:0] ic = n;
        int r = $urandom % 100;
        bit sure = sm == 0 && c == first;
        if (!chs[c]) continue;
        if (sure) r = 100;
        if (r < 4) dev = prec;
        else if (r < 8) dev = -prec;
        else if (r < 11) dev = prec + 1;
        else if (r < 14) dev = -prec - 1;
        else if (r < 18) dev = 3 * prec;
        r = sure ? 100 : $urandom % 100;
        if (r < 4) ic = n + 1;
        else if (r < 8) ic = n - 1;
        else if (r < 11) ic = n ^ 32'h0100_0000;  // same low 24 bits as logged
        if (!sure && $urandom % 100 < 6)
          plan_refused(c, $urandom % 5, ic, s + 64'd2000 + 64'($urandom % 3000));
        else if (!plan_perm(
                c,
                PCF_IN,
                ic,
                prios[sm],
                s + km_ns_t'(regs.expected_pit) + km_ns_t'(longint'(dev)),
                {1'b1, memb}
            ) && sure && ns_diff(
                s + km_ns_t'(regs.expected_pit), ns_q
            ) > 1000)
          fail("bench: the in-schedule IN of a round was not planned");
      end
    end
  endtask

  // CS, CA, out-of-schedule IN, late and refused PCFs anywhere in the cycle
  task automatic plan_extras(km_ns_t s, logic [31:0] n, bit [NUM_CH-1:0] chs);
    int count = 3 + $urandom % 5;
    for (int i = 0; i < count; i++) begin
      int c = $urandom % NUM_CH;
      int r = $urandom % 100;
      km_ns_t perm = s + 64'd800 + 64'($urandom % (regs.ic_dur - 1600));
      if (!chs[c]) continue;
      if (r < 35) void'(plan_perm(c, PCF_CS, n, 8'($urandom % 4), perm));
      else if (r < 70) void'(plan_perm(c, PCF_CA, n, 8'($urandom % 4), perm));
      else if (r < 82)
        void'(plan_perm(c, PCF_IN, n + 32'($urandom % 3) - 1, 8'($urandom % 12), perm));
      else if (r < 90) plan_late(c, 4'(1 + $urandom % 3), n, s + 64'd300 + 64'($urandom % 8000));
      else plan_refused(c, $urandom % 5, n, s + 64'd300 + 64'($urandom % 8000));
    end
  endtask

  // many PCFs per channel at one per MIN_GAP cycles, many keys and ties [S5]
  task automatic plan_burst(bit [NUM_CH-1:0] chs, logic [31:0] n);
    km_ns_t base = ns_q + 64'd200;
    for (int c = 0; c < NUM_CH; c++) begin
      if (!chs[c]) continue;
      for (int i = 0; i < 10; i++) begin
        logic [3:0] t = 4'(1 + $urandom % 3);
        km_ns_t perm = base + 64'd1500 + 64'(($urandom % 8) * 100);
        void'(plan_at(
            c,
            t,
            n,
            8'($urandom % 4),
            km_rate_e'($urandom % NUM_RATE),
            perm,
            base + 64'(2 * MIN_GAP * i),
            80
        ));
      end
    end
  endtask

  // one IN integrates; a copy 150 ns later is in schedule and corrects
  task automatic integrate_on_in(string where, logic [31:0] ic);
    km_ns_t p0 = ns_q + 64'd4000;
    bit ok;
    integ_wait = 1'b1;
    ok = plan_at(0, PCF_IN, ic, 8'd5, KM_RATE_10G, p0, ns_q + 64'd200, 80, {1'b1, 32'h0000_0007});
    ok &= plan_at(
        1, PCF_IN, ic, 8'd5, KM_RATE_1G, p0 + 64'd150, ns_q + 64'd600, 120, {1'b1, 32'h0000_0007}
    );
    if (!ok) fail($sformatf("%s: bench could not plan the integrating INs", where));
    traffic_en = 1'b1;
    drain(where, 8000);
    if (ic_num_q != ic + 32'(ns_diff(
            ns_q, p0 - km_ns_t'(regs.expected_pit)
        ) / longint'(regs.ic_dur)))
      fail($sformatf("%s: cycle number %0h after integrating on ic %0h", where, ic_num_q, ic));
  endtask

  // ---------------------------------------------------------------- test sequence
  task automatic base_regs();
    regs = '0;
    regs.en = 1'b0;
    regs.ch_en = '1;
    regs.ct_marker = 32'h0300_0000;
    regs.pcf_vl_id = 16'hFFF0;
    regs.station_mac = 48'h02_00_00_00_00_11;
    regs.role = KM_ROLE_SC;
    regs.sync_domain = DOMAIN;
    regs.sync_priority = 8'd12;
    regs.own_membership = 32'hFFFF_FFFF;  // every bit counted: our echo keeps its queue entry
    regs.ic_dur = 32'd10000;
    regs.cc_log2 = 4'd2;
    regs.max_tx_delay = 32'd5000;
    regs.precision = 16'd200;
    regs.sm_dispatch = 32'd1500;
    regs.expected_pit = 32'd6500;
    regs.coldstart_timeout = 32'd30000;
    regs.listen_timeout = 32'd20000;
    regs.cs_offset = 32'd2000;
    regs.ca_offset = 32'd2000;
    regs.sync_threshold = 6'd1;
    regs.async_threshold = 6'd0;  // off while random traffic carries out-of-schedule INs
    regs.pi_kp_shift = 5'd2;  // register reset values (doc): p = 0.08, i = 0.02 at 10 us
    regs.pi_ki_shift = 5'd4;
    regs.slew_max = 24'd65536;
    regs.lead = 16'd400;
    for (int c = 0; c < NUM_CH; c++) begin  // distinct delays per port and rate
      regs.wire_delay[c] = 16'(37 + 86 * c);
      regs.tx_delay[c] = {
        16'(1377 + 26 * c), 16'(233 + 18 * c), 16'(101 + 18 * c)
      };  // 100M, 1G, 10G
      regs.rx_delay[c] = {16'(1290 + 43 * c), 16'(311 + 36 * c), 16'(57 + 6 * c)};
    end
    regs.hol_timeout = 32'd100000;
    for (int c = 0; c < NUM_CH; c++) host_rate[c] = c % 2 == 0 ? KM_RATE_10G : KM_RATE_1G;
  endtask

  // Phase 1, SC before integration: acceptance, the delays of each rate, inverted order, and
  // one entry per channel and type for CS and CA.
  task automatic phase_acceptance();
    km_ns_t now;
    km_ns_t t0;
    bit ok = 1'b1;
    check_state("SC after enable", KM_SS_INTEGRATE);
    traffic_en = 1'b1;
    // refused INs must not integrate; edge tc values are accepted
    now = ns_q + 64'd100;
    for (int k = 0; k < 5; k++) begin
      plan_refused(0, k, 32'h11, now + 64'(40 * k));
      plan_refused(1, k, 32'h11, now + 64'(40 * k));
    end
    plan(0, make_pcf(
         0, KM_RATE_10G, now, PCF_CS, 32'h22, 8'd1, DOMAIN, {16'b0, regs.max_tx_delay, 16'hFFFF}),
         now + 64'd300);
    plan(1, make_pcf(
         1, KM_RATE_1G, now, PCF_CA, 32'h22, 8'd1, DOMAIN, {16'b0, regs.max_tx_delay, 16'h0000}),
         now + 64'd300);
    drain("acceptance", 4000);
    // tc_total with the delay of the rate the PCF came at [S8]; before integration the logged
    // position is the permanence point itself
    for (int r = 0; r < NUM_RATE; r++) begin
      now = ns_q + 64'd100;
      for (int c = 0; c < NUM_CH; c++)
      plan(c, make_pcf(
           c, km_rate_e'(r), now, PCF_CS, 32'h33, 8'd1, DOMAIN, {32'b0, 16'd1000, 16'h8000}),
           now + 64'd100);
      for (int c = 0; c < NUM_CH; c++) host_rate[c] = km_rate_e'((r + 2 - c % 2) % NUM_RATE);
      drain("rate delays", 6000);
    end
    // two switches: a PCF sent later with a smaller transparent clock arrives first
    t0 = ns_q + 64'd300;
    plan(0, make_pcf(
         0,
         KM_RATE_10G,
         t0 + 64'd2500 + 64'(fixed_delay(
             0, KM_RATE_10G
         )),
         PCF_CS,
         32'h44,
         8'd1,
         DOMAIN,
         {
           32'b0, 16'd2500, 16'h0
         }
         ), t0 + 64'd2600 + 64'(fixed_delay(0, KM_RATE_10G)));
    plan(1, make_pcf(
         1,
         KM_RATE_10G,
         t0 + 64'd900 + 64'(fixed_delay(
             1, KM_RATE_10G
         )),
         PCF_CS,
         32'h44,
         8'd1,
         DOMAIN,
         {
           32'b0, 16'd300, 16'h0
         }
         ), t0 + 64'd1000 + 64'(fixed_delay(1, KM_RATE_10G)));
    drain("inverted order, two channels", 8000);
    // the same on one channel with two types
    t0 = ns_q + 64'd300;
    plan(0, make_pcf(
         0,
         KM_RATE_1G,
         t0 + 64'd3000 + 64'(fixed_delay(
             0, KM_RATE_1G
         )),
         PCF_CA,
         32'h45,
         8'd1,
         DOMAIN,
         {
           32'b0, 16'd2000, 16'h0
         }
         ), t0 + 64'd3100 + 64'(fixed_delay(0, KM_RATE_1G)));
    plan(0, make_pcf(
         0,
         KM_RATE_10G,
         t0 + 64'd1800 + 64'(fixed_delay(
             0, KM_RATE_10G
         )),
         PCF_CS,
         32'h45,
         8'd1,
         DOMAIN,
         {
           32'b0, 16'd200, 16'h0
         }
         ), t0 + 64'd1900 + 64'(fixed_delay(0, KM_RATE_10G)));
    drain("inverted order, two types", 8000);
    // one per channel and type: earlier permanence point replaces, later or equal loses [S5]
    now = ns_q;
    for (int c = 0; c < NUM_CH; c++) begin
      logic [3:0] t = c == 0 ? PCF_CA : PCF_CS;
      ok &= plan_at(c, t, 32'h55, 8'd1, KM_RATE_10G, now + 64'd4000, now + 64'd100, 80);
      ok &= plan_at(c, t, 32'h55, 8'd1, KM_RATE_10G, now + 64'd3700, now + 64'd400, 80);
      ok &= plan_at(c, t, 32'h55, 8'd1, KM_RATE_10G, now + 64'd3800, now + 64'd700, 80);
      ok &= plan_at(c, t, 32'h55, 8'd1, KM_RATE_10G, now + 64'd3700, now + 64'd1000, 80);
    end
    if (!ok) fail("bench: replacement case not planned");
    drain("replacement", 8000);
    check_state("SC after CS/CA and refused INs", KM_SS_INTEGRATE);
    if (obs_origin.size() != 0) fail("origin without an accepted IN");
  endtask

  // host view of the log: write ignored, foreign tables not answered
  task automatic phase_tbus();
    logic [31:0] idx0, idx1, d;
    km_ns_t t;
    bit ok;
    poll_pause = 1'b1;
    wait (poll_idle);
    log_read(LOG_INDEX_ADDR, idx0, t, ok);
    if (!ok) fail("table bus: log index read not acked");
    if (idx0 != 32'(n_logged))
      fail($sformatf("log write index %0d, %0d PCFs released", idx0, n_logged));
    tbus_access(KM_TBL_SYNC, '0, 16'(LOG_INDEX_ADDR), 1'b1, 32'hDEAD_BEEF, d, t, ok);
    if (!ok) fail("table bus: write to the log not acked");
    tbus_access(KM_TBL_SYNC, '0, 16'(4 * ((idx0 - 1) % PERM_LOG) + 1), 1'b1, 32'hDEAD_BEEF, d, t,
                ok);
    if (!ok) fail("table bus: write to the log not acked");
    tbus_access(KM_TBL_SYNC, km_ch_t'(1), 16'(LOG_INDEX_ADDR), 1'b0, '0, idx1, t, ok);
    if (!ok || idx1 != idx0)
      fail($sformatf("log index %0d after a host write, was %0d", idx1, idx0));
    log_read(4 * ((idx0 - 1) % PERM_LOG) + 1, d, t, ok);
    if (!ok || d != last_logged_memb)
      fail($sformatf("log membership word %0h after a host write, expected %0h", d, last_logged_memb
           ));
    foreach (spare_addr[i]) begin  // the owner answers every address of its table
      tbus_access(KM_TBL_SYNC, '0, spare_addr[i], 1'b0, '0, d, t, ok);
      if (!ok) fail($sformatf("table bus: log address %0h not acked", spare_addr[i]));
    end
    foreach (tbl_list[i]) begin
      tbus_access(tbl_list[i], '0, 16'(LOG_INDEX_ADDR), 1'b0, '0, d, t, ok);
      if (ok) fail($sformatf("table bus: table %0d answered by the sync engine", tbl_list[i]));
    end
    poll_pause = 1'b0;
  endtask

  // SC in SYNC: rounds of remote SMs, extras, bursts; a reset in the middle of traffic
  task automatic phase_sc_random(int n_ic, int reset_at, int reset_in_burst);
    traffic_en = 1'b1;
    for (int k = 0; k < n_ic; k++) begin
      wait_pulse();
      plan_round(ic_start_q, ic_num_q, '1);
      plan_extras(ic_start_q, ic_num_q, '1);
      if (k % 3 == 1) plan_burst('1, ic_num_q);
      if (k == reset_at || k == reset_in_burst) begin
        wait_cycles(k == reset_in_burst ? 120 + $urandom % 200 : 1500 + $urandom % 2000);
        $display("INFO reset in SC traffic: %0d PCFs queued", model.live.size());
        do_reset(6);
        wait_cycles(4);
        check_state("SC after reset", KM_SS_INTEGRATE);
        integrate_on_in("SC re-integration", 32'h0000_7FFE);
        check_sync_status("SC re-integrated");
        if (integrations_exp != 1 || status.integrations != 16'd1)
          fail($sformatf("integrations %0d after reset and one integration", status.integrations));
        traffic_en = 1'b1;
      end
    end
    drain("SC random", 20000);
    // random rounds may lose every in-schedule IN of a cycle to a higher-priority one
    check_sync_status("SC random", status.state == KM_SS_SYNC ? KM_SS_SYNC : KM_SS_STABLE);
  endtask

  // one directed cycle: in-schedule INs of membership memb_in on every channel (deviation dev,
  // dev - 10) and out-of-schedule INs whose memberships OR to memb_out (wrong cycle number on the
  // last channel, outside the window on the first)
  task automatic plan_cycle(logic [31:0] memb_in, logic [31:0] memb_out, int dev = 20);
    km_ns_t x = ic_start_q + km_ns_t'(regs.expected_pit);
    logic [31:0] n = ic_num_q;
    bit ok = 1'b1;
    if (memb_in != 0)
      for (int c = 0; c < NUM_CH; c++) begin
        km_ns_t perm = x + km_ns_t'(longint'(dev - 10 * c));
        ok &= plan_at(c, PCF_IN, n, 8'd5, host_rate[c], perm, perm - 64'd300, 80, {1'b1, memb_in});
      end
    if (memb_out != 0) begin
      logic [31:0] lo = memb_out & ~(memb_out - 1);  // lowest bit on one IN, the rest on the other
      ok &= plan_at(
          NUM_CH - 1,
          PCF_IN,
          n + 1,
          8'd5,
          host_rate[NUM_CH-1],
          x - 64'd2000,
          x - 64'd2300,
          80,
          {
            1'b1, lo
          }
      );
      ok &= plan_at(
          0, PCF_IN, n, 8'd5, host_rate[0], x + 64'd1000, x + 64'd700, 80, {1'b1, memb_out & ~lo}
      );
    end
    if (!ok) fail("bench: directed cycle not planned");
  endtask

  task automatic wait_after_close();
    km_ns_t t = ic_start_q + km_ns_t'(regs.expected_pit) + km_ns_t'(regs.precision)
        + km_ns_t'(CLOSE_NS + CORR_TOL_NS);
    while (ns_diff(ns_q, t) < 0) @(posedge clk);
  endtask

  task automatic run_cycles(int n, logic [31:0] memb_in, logic [31:0] memb_out, int dev = 20);
    repeat (n) begin
      wait_pulse();
      plan_cycle(memb_in, memb_out, dev);
    end
  endtask

  // SC clique detection: below sync_threshold rides over from STABLE and restarts from SYNC;
  // out-of-schedule membership at async_threshold restarts, below it does not
  task automatic phase_clique();
    traffic_en = 1'b1;
    drain("before clique", 20000);
    // silent cycles: STABLE -> SYNC -> INTEGRATE, or SYNC -> INTEGRATE
    wait_cycles(int'(regs.ic_dur) * 5 / 4 + 1000);
    check_state("after two silent cycles", KM_SS_INTEGRATE);
    @(negedge clk);
    regs.sync_threshold  = 6'd3;
    regs.async_threshold = 6'd4;
    integrate_on_in("SC before the clique cases", 32'h0000_0120);
    // every cycle carries INs: an empty one is a sync clique of its own
    run_cycles(6, 32'h0000_0007, 32'h0);
    wait_cycles(1000);
    check_state("before the clique cases", KM_SS_STABLE);
    run_cycles(1, 32'h0000_0007, 32'h0);
    run_cycles(1, 32'h0000_0003, 32'h0);  // 2 bits: STABLE -> SYNC at its end
    run_cycles(1, 32'h0000_0007, 32'h0);
    wait_cycles(1000);
    check_state("after a sync clique in STABLE", KM_SS_SYNC);
    run_cycles(1, 32'h0000_0007, 32'h0);
    run_cycles(1, 32'h0000_0001, 32'h0);  // 1 bit: SYNC -> INTEGRATE at its end
    wait_cycles(int'(regs.ic_dur) / 2 + 1000);
    drain("sync clique in SYNC", 20000);
    check_state("after a sync clique in SYNC", KM_SS_INTEGRATE);
    integrate_on_in("SC after a sync clique", 32'h0000_1230);
    run_cycles(7, 32'h0000_0007, 32'h0000_0700);  // async 3 < 4: no clique
    wait_cycles(1000);
    check_state("async membership below the threshold", KM_SS_STABLE);
    run_cycles(1, 32'h0000_0007, 32'h0000_F000);  // async 4: restart at its end
    wait_cycles(int'(regs.ic_dur) / 2 + 1000);
    drain("async clique", 20000);
    check_state("after an async clique", KM_SS_INTEGRATE);
    wait_cycles(1000);
    @(negedge clk);
    regs.sync_threshold  = 6'd1;
    regs.async_threshold = 6'd0;
    integrate_on_in("SC after an async clique", 32'h0000_2340);
    check_sync_status("SC after an async clique");
    run_cycles(6, 32'h0000_0007, 32'h0);
  endtask

  // PI rate loop: both terms off (no trim), I only, P only, integrator clamp; gains change
  // right after a cycle's INs are planned, before its window close
  task automatic phase_pi();
    run_cycles(1, 32'h0000_0007, 32'h0, 40);
    @(negedge clk);
    regs.pi_kp_shift = 5'd31;
    regs.pi_ki_shift = 5'd31;
    run_cycles(3, 32'h0000_0007, 32'h0, 40);
    @(negedge clk);
    regs.pi_ki_shift = 5'd4;
    run_cycles(3, 32'h0000_0007, 32'h0, -60);
    @(negedge clk);
    regs.pi_kp_shift = 5'd2;
    regs.pi_ki_shift = 5'd31;
    run_cycles(3, 32'h0000_0007, 32'h0, 90);
    // shifts past 10: the arithmetic shift floors negative terms
    @(negedge clk);
    regs.pi_kp_shift = 5'd12;
    regs.pi_ki_shift = 5'd14;
    run_cycles(3, 32'h0000_0007, 32'h0, 93);
    // a wide window and the full I gain: the integrator clamps at the trim range
    wait_after_close();  // the window width changes only between a close and the next cycle
    @(negedge clk);
    regs.pi_kp_shift = 5'd31;
    regs.pi_ki_shift = 5'd0;
    regs.precision   = 16'd3000;
    run_cycles(4, 32'h0000_0007, 32'h0, -2900);
    @(negedge clk);
    regs.pi_kp_shift = 5'd0;
    run_cycles(2, 32'h0000_0007, 32'h0, 2900);
    @(negedge clk);
    regs.pi_kp_shift = 5'd2;
    regs.pi_ki_shift = 5'd4;
    run_cycles(1, 32'h0000_0007, 32'h0);
    wait_after_close();
    @(negedge clk);
    regs.precision = 16'd200;
    run_cycles(2, 32'h0000_0007, 32'h0);
    $display("INFO PI clamp: integrator %0d, %0d clamps", pi_int, n_clamp);
    wait_cycles(1000);
    check_sync_status("after the PI cases", KM_SS_STABLE);
    drain("PI", 20000);
  endtask

  // IN of membership memb at permanence point perm, presented 300 ns before it
  function automatic bit plan_in(int c, logic [31:0] ic, logic [7:0] prio, km_ns_t perm,
                                 logic [31:0] memb);
    return plan_at(c, PCF_IN, ic, prio, host_rate[c], perm, perm - 64'd300, 80, {1'b1, memb});
  endfunction

  // the cycle an origin (ic, start) runs into by now
  task automatic check_cycle(string where, logic [31:0] ic, km_ns_t start);
    logic [31:0] want = ic + 32'(ns_diff(ns_q, start) / longint'(regs.ic_dur));
    if (ic_num_q != want)
      fail($sformatf("%s: cycle number %0h, expected %0h", where, ic_num_q, want));
  endtask

  task automatic reenable(string where);
    set_en(1'b0);
    wait_cycles(40);
    drain(where, 2000);
    set_en(1'b1);
    wait_cycles(20);
  endtask

  // SYNC_CFG at each bound, engine disabled: each bit on either side [regs.rst]
  task automatic phase_cfg();
    km_regs_t saved = regs;
    km_rate_e [NUM_CH-1:0] saved_rate = host_rate;
    int n0 = n_cfg_ok;
    for (int r = 0; r < NUM_RATE; r++) begin
      longint need = longint'(FRAME_NS[r]) + longint'(regs.wire_delay[1])
          + longint'(regs.rx_delay[1][r]) + 200;
      for (int c = 0; c < NUM_CH; c++) host_rate[c] = KM_RATE_10G;
      host_rate[1] = km_rate_e'(r);
      for (int k = 0; k < 3; k++) begin
        @(negedge clk);
        regs.max_tx_delay = 32'(need - (k == 1 ? 1 : 0));
        regs.ch_en = k == 2 ? ~3'b010 : '1;  // below the bound on a disabled channel
        wait_cycles(CFG_LAT + 4);
      end
    end
    regs = saved;
    host_rate = saved_rate;
    for (int k = 0; k < 2; k++) begin  // PIT_LOW: expected_pit against precision + 64
      @(negedge clk);
      regs.expected_pit = 32'(regs.precision) + 32'(PIT_MARGIN_NS) - 32'(k);
      wait_cycles(CFG_LAT + 4);
    end
    regs = saved;
    for (int k = 0; k < 2; k++) begin  // PIT_HIGH: expected_pit + precision + 64 against ic_dur
      @(negedge clk);
      regs.expected_pit = regs.ic_dur - 32'(regs.precision) - 32'(PIT_MARGIN_NS) - 32'(1 - k);
      wait_cycles(CFG_LAT + 4);
    end
    regs = saved;
    for (int k = 0; k < 2; k++) begin  // WINDOW_CLAMPED at ic_dur - precision - 64
      @(negedge clk);
      regs.int_window = 24'(regs.ic_dur - 32'(regs.precision) - 32'(PIT_MARGIN_NS) + 32'(k));
      wait_cycles(CFG_LAT + 4);
    end
    @(negedge clk);
    regs.int_window = '1;
    wait_cycles(CFG_LAT + 4);
    regs = saved;
    for (int k = 0; k < 3; k++) begin  // ASYNC_MINORITY: 24 counted bits, threshold 12 and 13
      @(negedge clk);
      regs.memb_ignore = 32'h0000_00FF;
      regs.async_threshold = k == 2 ? 6'd0 : 6'(12 + k);
      wait_cycles(CFG_LAT + 4);
    end
    @(negedge clk);
    regs = saved;
    wait_cycles(CFG_LAT + 4);
    if (n_cfg_ok - n0 < 20) fail($sformatf("SYNC_CFG: %0d settings checked", n_cfg_ok - n0));
  endtask

  // SC integration window: count first, priority on equal counts, ties keep the earlier, a count
  // of 0 (MEMB_IGNORE) opens nothing; INT_WINDOW clamped to the bound; catch-up at the bound
  task automatic phase_window();
    km_ns_t p0;
    bit ok = 1'b1;
    int repl0 = n_window_repl;
    int catch0 = n_catch_up;
    int nc0 = n_not_cand;
    @(negedge clk);
    regs.int_window = 24'd3000;
    regs.memb_ignore = 32'hFF00_0000;
    reenable("before the window cases");
    check_state("SC window", KM_SS_INTEGRATE);
    p0 = ns_q + 64'd4000;
    ok &= plan_in(0, 32'h100, 8'd15, p0 - 64'd1000, 32'h0F00_0000);  // count 0
    ok &= plan_in(1, 32'h200, 8'd9, p0, 32'h1100_0001);  // count 1: opens
    ok &= plan_in(0, 32'h300, 8'd1, p0 + 64'd1000, 32'h0000_0006);  // count 2 wins on count
    ok &= plan_in(1, 32'h400, 8'd4, p0 + 64'd1800, 32'h0000_0030);  // then on priority
    ok &= plan_in(0, 32'h500, 8'd4, p0 + 64'd2500, 32'h0000_0300);  // tie: the earlier stays
    ok &= plan_in(1, 32'h600, 8'd15, p0 + 64'd3600, 32'h0000_FFFF);  // after the window
    if (!ok) fail("bench: window case not planned");
    traffic_en = 1'b1;
    drain("window", 12000);
    check_sync_status("SC after a window");
    check_cycle("SC after a window", 32'h400, p0 + 64'd1800 - km_ns_t'(regs.expected_pit));
    if (n_window_repl - repl0 != 2 || n_not_cand - nc0 < 1)
      fail("bench: window case did not replace twice or skip the count-0 IN");
    // INT_WINDOW above its bound acts as the bound
    @(negedge clk);
    regs.int_window  = '1;
    regs.memb_ignore = '0;
    reenable("before the window clamp");
    p0 = ns_q + 64'd4000;
    ok = plan_in(0, 32'h700, 8'd5, p0, 32'h0000_0001);
    ok &= plan_in(1, 32'h800, 8'd5, p0 + 64'd9400, 32'h0000_0003);  // inside the bound
    ok &= plan_in(0, 32'h900, 8'd5, p0 + 64'd10300, 32'h0000_0007);  // past it
    if (!ok) fail("bench: window clamp case not planned");
    drain("window clamp", 20000);
    check_sync_status("SC after a clamped window");
    check_cycle("SC after a clamped window", 32'h800, p0 + 64'd9400 - km_ns_t'(regs.expected_pit));
    // window at the bound: the first IN's cycle has wholly passed at the close
    @(negedge clk);
    regs.int_window = 24'(regs.ic_dur - 32'(regs.precision) - 32'(PIT_MARGIN_NS));
    reenable("before the catch-up");
    p0 = ns_q + 64'd4000;
    if (!plan_in(0, 32'hA00, 8'd5, p0, 32'h0000_0001)) fail("bench: catch-up not planned");
    drain("catch-up", 20000);
    check_sync_status("SC after the catch-up");
    check_cycle("SC after the catch-up", 32'hA00, p0 - km_ns_t'(regs.expected_pit));
    if (n_catch_up - catch0 != 1) fail("bench: the catch-up case took no catch-up");
    @(negedge clk);
    regs.int_window = '0;
    run_cycles(6, 32'h0000_0007, 32'h0);
    wait_cycles(1000);
    check_state("before the MEMB_IGNORE cycles", KM_SS_STABLE);
  endtask

  // MEMB_IGNORE in SYNC: masked counts choose the slot and the selection and make the sync count
  task automatic phase_memb_ignore();
    km_ns_t x;
    logic [31:0] n;
    bit ok = 1'b1;
    @(negedge clk);
    regs.memb_ignore = 32'hFFFF_0000;
    wait_pulse();
    x = ic_start_q + km_ns_t'(regs.expected_pit);
    n = ic_num_q;
    ok &= plan_in(0, n, 8'd1, x - 64'd150, 32'h0000_0003);  // count 2 keeps the slot
    ok &= plan_at(0, PCF_IN, n, 8'd9, host_rate[0], x + 64'd100, x + 64'd40, 80,
                  {1'b1, 32'hFFF0_0001});  // count 1, after the first's release
    ok &= plan_in(1, n, 8'd5, x - 64'd50, 32'h0003_0030);  // count 2 of 4 bits
    for (int c = 2; c < NUM_CH; c++) ok &= plan_in(c, n, 8'd5, x, 32'hFFFF_0000);  // count 0
    if (!ok) fail("bench: MEMB_IGNORE cycle not planned");
    // only ignored bits in schedule: sync count 0, STABLE rides over to SYNC
    run_cycles(1, 32'h0000_0007, 32'h0);
    run_cycles(1, 32'hFFFF_0000, 32'h0);
    run_cycles(1, 32'h0000_0007, 32'h0);
    wait_cycles(1000);
    check_state("after a cycle of ignored bits", KM_SS_SYNC);
    @(negedge clk);
    regs.memb_ignore = '0;
    run_cycles(6, 32'h0000_0007, 32'h0);
    wait_cycles(1000);
    check_state("after the MEMB_IGNORE cycles", KM_SS_STABLE);
    drain("MEMB_IGNORE", 20000);
  endtask

  // SM in LISTEN with a window open: the coldstart timeout, a CS and a CA in it are ignored
  task automatic phase_sm_window();
    km_ns_t t_to, p0;
    bit ok;
    @(negedge clk);
    regs.int_window = 24'd3000;
    lf_mode = 0;
    reenable("SM before the window");
    check_state("SM window", KM_SS_LISTEN);
    t_to = ns_q + km_ns_t'(regs.coldstart_timeout);
    p0 = t_to - 64'd1000;
    ok = plan_in(0, 32'hB00, 8'd5, p0, 32'h0000_0001);
    ok &= plan_at(1, PCF_CS, 32'h0, 8'd3, host_rate[1], p0 + 64'd500, p0, 80);
    ok &= plan_at(0, PCF_CA, 32'h0, 8'd3, host_rate[0], p0 + 64'd1500, p0 + 64'd1000, 80);
    ok &= plan_in(1, 32'hB00, 8'd5, p0 + 64'd2000, 32'h0000_0003);  // wins the window
    if (!ok) fail("bench: SM window case not planned");
    traffic_en = 1'b1;
    drain("SM window", 30000);
    check_sync_status("SM after a window over its timeout, CS and CA");
    check_cycle("SM after a window", 32'hB00, p0 + 64'd2000 - km_ns_t'(regs.expected_pit));
    // CA_WAIT: listen_timeout and a CA in an open window are ignored
    reenable("SM before the CA_WAIT window");
    lf_mode = 2;
    p0 = ns_q + 64'd6000;
    if (!plan_at(0, PCF_CS, 32'h0, 8'd3, host_rate[0], p0, p0 - 64'd1500, 80))
      fail("bench: CS for the CA_WAIT window not planned");
    t_to = p0 + km_ns_t'(regs.cs_offset);  // CSO end: CA request, CA_WAIT
    expect_csca(PCF_CA, cycle + ns_diff(t_to, ns_q) / 2, 200, t_to + km_ns_t'(regs.lead),
                t_to + km_ns_t'(regs.lead) + 64'd200);
    wait_slots("CA before the CA_WAIT window", int'(ns_diff(t_to, ns_q) / 2) + 2000);
    check_state("SM in CA_WAIT", KM_SS_CA_WAIT);
    lf_mode = 0;
    t_to = t_to + km_ns_t'(regs.listen_timeout);
    p0 = t_to - 64'd1000;
    ok = plan_in(0, 32'hC00, 8'd5, p0, 32'h0000_0001);
    ok &= plan_at(1, PCF_CA, 32'h0, 8'd3, host_rate[1], p0 + 64'd500, p0, 80);
    ok &= plan_in(1, 32'hC00, 8'd5, p0 + 64'd1500, 32'h0000_0003);
    if (!ok) fail("bench: CA_WAIT window case not planned");
    drain("SM CA_WAIT window", 30000);
    check_sync_status("SM after a window over listen_timeout and a CA");
    check_cycle("SM after the CA_WAIT window", 32'hC00,
                p0 + 64'd1500 - km_ns_t'(regs.expected_pit));
    @(negedge clk);
    regs.int_window = '0;
  endtask

  task automatic wait_slots(string where, int max_cycles);
    int k = 0;
    bit b = 1'b1;
    while (b && k < max_cycles) begin
      @(posedge clk);
      k++;
      b = 1'b0;
      for (int c = 0; c < NUM_CH; c++) b |= exp_slot[c].size() != 0;
    end
    if (b) fail($sformatf("%s: expected slots not taken after %0d cycles", where, max_cycles));
  endtask

  // SM startup: silence sends CS; a foreign CS earlier than our echo restarts CSO [S9]; CA after
  // CSO; the CA echo and CAO start cycle 0; the own IN echo keeps it in sync to STABLE
  task automatic phase_sm_startup();
    km_ns_t t_en, d_cs, p_own, p_foreign, t_cso, d_ca, p_ca, t_cao;
    bit ok;
    set_en(1'b0);
    wait_cycles(40);
    if (clear_expected) fail("no origin_clear after en low");
    drain("SC disabled", 200);
    check_state("SC disabled", KM_SS_INTEGRATE);
    @(negedge clk);
    regs.role = KM_ROLE_SM;
    traffic_en = 1'b1;
    rdy_pct = 60;
    wait_cycles(10);
    // lines busy past the coldstart timeout: the CS waits for the later one
    t_en = ns_q;
    lf_val[0] = t_en + km_ns_t'(regs.coldstart_timeout) + 64'd3000;
    lf_val[NUM_CH-1] = t_en + km_ns_t'(regs.coldstart_timeout) + 64'd1000;
    lf_mode = 1;
    set_en(1'b1);
    t_en = ns_q;
    expect_csca(PCF_CS, cycle + longint'(regs.coldstart_timeout / 2), 200, lf_val[0], lf_val[0]);
    wait_cycles(20);
    check_state("SM listening", KM_SS_LISTEN);
    wait_slots("own CS", int'(regs.coldstart_timeout / 2) + 2000);
    check_state("SM after its CS", KM_SS_CS_WAIT);
    d_cs = last_disp[0];
    p_own = d_cs + km_ns_t'(regs.max_tx_delay);
    p_foreign = p_own - 64'd700;
    ok = plan_at(NUM_CH - 1, PCF_CS, 32'h0, 8'd3, host_rate[NUM_CH-1], p_foreign,
                 p_foreign - 64'd1500, 80);
    for (int c = 0; c < NUM_CH; c++)
      ok &= plan_at(
          c,
          PCF_CS,
          32'h0,
          regs.sync_priority,
          host_rate[c],
          p_own,
          p_own - 64'd1200,
          80,
          {
            1'b1, regs.own_membership
          }
      );
    if (!ok) fail("bench: CS echo not planned");
    lf_mode = 2;
    t_cso   = p_foreign + km_ns_t'(regs.cs_offset);
    expect_csca(PCF_CA, cycle + ns_diff(t_cso, ns_q) / 2, 200, t_cso + km_ns_t'(regs.lead),
                t_cso + km_ns_t'(regs.lead) + 64'd200);
    wait_slots("CA after CSO", int'(ns_diff(t_cso, ns_q) / 2) + 2000);
    check_state("SM after its CA", KM_SS_CA_WAIT);
    d_ca = last_disp[0];
    p_ca = d_ca + km_ns_t'(regs.max_tx_delay);
    ok   = 1'b1;
    for (int c = 0; c < NUM_CH; c++)
      ok &= plan_at(
          c,
          PCF_CA,
          32'h0,
          regs.sync_priority,
          host_rate[c],
          p_ca,
          p_ca - 64'd1200,
          80,
          {
            1'b1, regs.own_membership
          }
      );
    if (!ok) fail("bench: CA echo not planned");
    t_cao = p_ca + km_ns_t'(regs.ca_offset);
    $display(
        "INFO SM startup: CS dispatch %0h, foreign CS %0h, CSO end %0h, CA dispatch %0h, CA perm %0h, CAO end %0h",
        d_cs, p_foreign, t_cso, d_ca, p_ca, t_cao);
    integ_wait = 1'b0;
    integ_open = 1'b0;
    integrations_exp++;
    exp_origin.push_back('{ic: 0, start_min: t_cao, start_max: t_cao + 64'd100,
                         t_min: t_cao - 64'd20, t_max: t_cao + 64'd200, made: t_cao, alt: 1'b0,
                         alt_ic: 0, alt_start: 0});
    echo_in = 1'b1;
    while (exp_origin.size() != 0 || obs_origin.size() != 0)
      @(posedge clk);  // match_origins times out
    wait_cycles(100);
    check_sync_status("SM after CAO");
    lf_mode = 0;
    repeat (7) wait_pulse();
    wait_cycles(1000);
    check_sync_status("SM on its own IN echo", KM_SS_STABLE);
    phase_sm_restart();
  endtask

  // SM startup without echoes: a CA in LISTEN restarts the coldstart timer; an own CS that never
  // comes back ends CS_WAIT at request + lead + max_tx_delay + cs_offset; an IN in CA_WAIT
  // integrates
  task automatic phase_sm_restart();
    km_ns_t p_ca, t_cs, t_ca;
    echo_in = 1'b0;
    for (int c = 0; c < NUM_CH; c++) plan_q[c].delete();  // echoes not yet sent are dropped
    set_en(1'b0);
    wait_cycles(40);
    if (clear_expected) fail("no origin_clear after en low");
    drain("SM disabled", 200);
    check_state("SM disabled", KM_SS_LISTEN);
    lf_mode = 2;
    set_en(1'b1);
    integ_wait = 1'b0;
    p_ca = ns_q + 64'd10000;
    if (!plan_at(0, PCF_CA, 32'h0, 8'd3, host_rate[0], p_ca, p_ca - 64'd1500, 80))
      fail("bench: CA in LISTEN not planned");
    t_cs = p_ca + km_ns_t'(regs.coldstart_timeout);
    expect_csca(PCF_CS, cycle + ns_diff(t_cs, ns_q) / 2, 200, t_cs + km_ns_t'(regs.lead),
                t_cs + km_ns_t'(regs.lead) + 64'd200);
    wait_slots("CS after a CA in LISTEN", int'(ns_diff(t_cs, ns_q) / 2) + 2000);
    check_state("SM after its CS, no echo", KM_SS_CS_WAIT);
    t_ca = t_cs + km_ns_t'(regs.lead) + km_ns_t'(regs.max_tx_delay) + km_ns_t'(regs.cs_offset);
    expect_csca(PCF_CA, cycle + ns_diff(t_ca, ns_q) / 2, 200, t_ca + km_ns_t'(regs.lead),
                t_ca + km_ns_t'(regs.lead) + 64'd300);
    wait_slots("CA after an own CS without echo", int'(ns_diff(t_ca, ns_q) / 2) + 2000);
    check_state("SM after its CA, no echo", KM_SS_CA_WAIT);
    lf_mode = 0;
    echo_in = 1'b1;
    integrate_on_in("SM integration on an IN in CA_WAIT", 32'h0000_0BAD);
    check_sync_status("SM integrated in CA_WAIT");
  endtask

  // SM in sync: IN every cycle with backpressure, foreign INs, ch_en and rate changes, a reset
  // with slots pending; then a foreign CS in LISTEN, CA without echo back to LISTEN, and
  // integration on a foreign IN
  task automatic phase_sm(int n_ic);
    km_ns_t p_f, t_cso;
    traffic_en = 1'b1;
    for (int k = 0; k < n_ic; k++) begin
      bit [NUM_CH-1:0] chs = regs.ch_en;
      wait_pulse();
      plan_round(ic_start_q, ic_num_q, chs);
      plan_extras(ic_start_q, ic_num_q, chs);
      if (k % 5 == 3) plan_burst(chs, ic_num_q);
      wait_cycles(2000);  // slots taken: change enables and rates mid-cycle
      @(negedge clk);
      if (k == 5 || k == 15) begin
        int off = k == 5 ? 1 : 0;
        regs.ch_en[off] = 1'b0;
        plan_q[off].delete();  // nothing arrives on a disabled channel
      end
      if (k == 7 || k == 17) regs.ch_en = '1;
      host_rate[k%NUM_CH] = km_rate_e'((k / NUM_CH + 1) % NUM_RATE);  // every rate on every port
      rdy_pct = 20 + $urandom % 80;
    end
    // reset with IN slots pending
    force_stall = 1'b1;
    wait_pulse();
    wait_cycles(12);
    if (slot_vld == '0) fail("bench: no slot pending at the reset");
    do_reset(5);
    force_stall = 1'b0;
    wait_cycles(4);
    check_state("SM after reset", KM_SS_LISTEN);
    // a foreign CS in LISTEN: CSO from it, no own CS, CA at its end
    traffic_en = 1'b1;
    lf_mode = 2;
    p_f = ns_q + 64'd6000;
    if (!plan_at(0, PCF_CS, 32'h0, 8'd3, host_rate[0], p_f, p_f - 64'd1500, 80))
      fail("bench: foreign CS not planned");
    t_cso = p_f + km_ns_t'(regs.cs_offset);
    expect_csca(PCF_CA, cycle + ns_diff(t_cso, ns_q) / 2, 200, t_cso + km_ns_t'(regs.lead),
                t_cso + km_ns_t'(regs.lead) + 64'd200);
    wait_slots("CA on a foreign CS", int'(ns_diff(t_cso, ns_q) / 2) + 2000);
    check_state("SM after CA on a foreign CS", KM_SS_CA_WAIT);
    // no CA echo: back to LISTEN after listen_timeout
    wait_cycles(int'(regs.listen_timeout / 2) - 400);
    check_state("SM in CA_WAIT before listen_timeout", KM_SS_CA_WAIT);
    wait_cycles(600);
    check_state("SM after listen_timeout without CA", KM_SS_LISTEN);
    lf_mode = 0;
    integrate_on_in("SM integration on a foreign IN", 32'h00C0_FFEE);
    check_sync_status("SM integrated");
    traffic_en = 1'b1;
    for (int k = 0; k < 3; k++) begin
      wait_pulse();
      plan_round(ic_start_q, ic_num_q, '1);
      plan_extras(ic_start_q, ic_num_q, '1);
    end
    drain("SM", 20000);
    check_sync_status("SM");
  endtask

  // free-running role: the frame path logs, nothing controls time, nothing is sent
  task automatic phase_free();
    set_en(1'b0);
    wait_cycles(40);
    if (clear_expected) fail("no origin_clear after en low");
    check_state("SM disabled", KM_SS_LISTEN);
    @(negedge clk);
    regs.role = KM_ROLE_FREE;
    wait_cycles(10);
    set_en(1'b1);
    wait_cycles(20);
    check_state("free-running", KM_SS_FREE);
    traffic_en = 1'b1;
    for (int k = 0; k < 2; k++) begin
      wait_pulse();
      plan_round(ic_start_q, ic_num_q, '1);
      plan_extras(ic_start_q, ic_num_q, '1);
    end
    drain("free-running", 20000);
    check_state("free-running", KM_SS_FREE);
  endtask

  initial begin : main
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("trace=%d", trace)) trace = 1'b0;
    void'($urandom(seed));
    model = new();
    base_regs();
    model.regs = regs;
    pcf_vld <= '0;
    pcf <= '0;
    slot_rdy <= '0;
    line_free <= '0;
    for (int c = 0; c < NUM_CH; c++) begin
      gap[c] = MIN_GAP;
      stall[c] = 0;
      prev_vld[c] = 1'b0;
      prev_rdy[c] = 1'b0;
      prev_en[c] = 1'b1;
    end
    rst_n = 1'b1;
    #0.001 rst_n = 1'b0;  // asynchronous-reset flops see an edge from their random state
    wait_cycles(10);
    @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(20);
    phase_cfg();
    set_en(1'b1);
    wait_cycles(30);

    phase_acceptance();
    phase_tbus();
    $display("INFO phase 1 done at cycle %0d: %0d PCFs sent, %0d logged", cycle, n_sent, n_logged);

    integrate_on_in("SC integration", 32'h0A0B_0C0D);
    check_sync_status("SC integrated");
    if (status.integrations != 16'd1)
      fail($sformatf("integrations %0d, expected 1", status.integrations));
    $display("INFO SC integrated at cycle %0d", cycle);

    phase_sc_random(60, 7, 40);
    $display("INFO SC random done at cycle %0d (time %0h)", cycle, ns_q);
    phase_clique();
    $display("INFO clique phase done at cycle %0d", cycle);
    phase_pi();
    $display("INFO PI phase done at cycle %0d", cycle);
    phase_window();
    phase_memb_ignore();
    $display("INFO window and MEMB_IGNORE phases done at cycle %0d", cycle);
    phase_sm_startup();
    $display("INFO SM startup done at cycle %0d", cycle);
    phase_sm(30);
    $display("INFO SM done at cycle %0d", cycle);
    phase_sm_window();
    phase_free();

    $display("INFO PCFs: %0d sent, %0d refused, %0d logged, %0d not sent (open timing)", n_sent,
             n_refused, n_logged, n_skipped);
    $display("INFO queue: max %0d, replaced IN %0d CS/CA %0d, lost %0d, late %0d, overtaken %0d",
             model.max_queued, n_repl_in, n_repl_csca, n_lost, n_late, n_inversions);
    $display("INFO IN in/out of schedule %0d/%0d; origins %0d, IN slots %0d, CS/CA slots %0d",
             n_in_sched, n_out_sched_in, n_origin_ok, n_slot_ok, n_csca_ok);
    $display(
        "INFO corrections from 1/2/3 INs %0d/%0d/%0d, open (not checked) %0d; rate %0d, clamp %0d",
        n_corr_sel[1], n_corr_sel[2], n_corr_sel[3], n_corr_ambig, n_rate_ok, n_clamp);
    $display(
        "INFO cliques sync %0d async %0d, open %0d; to STABLE %0d; clears on disable %0d; echoes %0d",
        n_sync_clique, n_async_clique, n_clique_ambig, n_stable, n_clears, n_echo);
    $display("INFO log entries on a cycle-origin change (either origin accepted): %0d", n_ambig);
    $display("INFO integration: %0d window replacements, %0d catch-ups, %0d count-0 INs; SYNC_CFG %0d",
             n_window_repl, n_catch_up, n_not_cand, n_cfg_ok);
    $display("INFO IN slots of an integration cycle already past its dispatch point: %0d sent",
             n_slot_late_sent);
    if (model.max_queued != 3 * NUM_CH)
      fail($sformatf("coverage: queue never held %0d entries", 3 * NUM_CH));
    if (n_repl_in == 0 || n_repl_csca == 0 || n_lost == 0 || n_late == 0 || n_inversions == 0
        || n_in_sched < 30 || n_out_sched_in < 20 || n_slot_ok < 20 || n_refused < 30)
      fail("coverage: a queue, schedule or slot case was not reached");
    if (ns_q[40] != 1'b1) fail("coverage: time did not cross 2^40");
    if (n_corr_sel[1] < 5 || n_corr_sel[2] < 5 || n_rate_ok < 20 || n_clamp == 0
        || n_sync_clique < 2 || n_async_clique < 1 || n_stable < 3 || n_csca_ok < 3 * NUM_CH)
      fail("coverage: a selection, rate loop, clique, STABLE or CS/CA case was not reached");
    if (NUM_CH >= 3 && n_corr_sel[3] == 0) fail("coverage: no median of three");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end
endmodule
