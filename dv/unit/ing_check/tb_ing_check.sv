// Unit bench of km_ing_check (bench configuration) against its own reference model: MFS, TT window,
// GCRA on a base time without the BAG, SN integrity, fresh state by tag, either rule set passes.
`timescale 1ns / 1ps
module tb_ing_check;
  import km_pkg::*;
  import km_ing_pkg::*;

  localparam longint unsigned TCMP_RANGE = 64'd1 << TCMP_W;
  localparam longint unsigned EXPIRE_NS = 64'd1 << (TCMP_W - 2);  // 2^38 ns, about 275 s
  localparam longint unsigned IDLE_STEP_NS = 64'd200_000_000_000;  // below 2^38 ns
  localparam int MIN_EOF_GAP = 8;  // cycles between eops: a 60-byte frame at a beat per cycle
  localparam int SWEEP_PASS = 16 * NUM_VL;  // cycles: one VL read every 16 cycles
  localparam int MAX_LAT = 16;  // cycles from eof to its verdict
  localparam int NUM_RANDOM = 6000;
  localparam int RAND_VLS = 6;  // VL indices 1..6 in the random traffic
  localparam longint WATCHDOG = 2_000_000;  // plus 300 sweep settles
  localparam longint unsigned MS = 64'd1_000_000;

  // ---------------------------------------------------------------- DUT
  logic            clk = 1'b0;
  logic            rst_n;
  longint unsigned now_ns;
  ing_tcmp_t       now_tcmp;
  logic            eof_vld;
  ing_eof_t        eof;
  logic            verdict_vld;
  ing_verdict_t    verdict;
  int              sweep_cycles;  // cycles after a time jump: one full pass of the sweep
  int              num_jumps;  // jumps with a frame soon after, at random phases of the sweep

  assign now_tcmp = now_ns[TCMP_W-1:0];

  always #1 clk = ~clk;  // 500 MHz

  km_ing_check u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .now_i        (now_tcmp),
      .eof_vld_i    (eof_vld),
      .eof_i        (eof),
      .verdict_vld_o(verdict_vld),
      .verdict_o    (verdict)
  );

  // ---------------------------------------------------------------- stimulus records
  typedef struct {
    bit        ok;
    km_class_e cls;
    bit        integrity;
    int        mfs;
    int        mcfl;
    longint    bag;
    longint    jit;
  } rule_t;

  typedef struct {
    bit              is_vl;
    int              vl;
    km_vl_id_t       vl_id;
    rule_t           rule[NUM_RULE];
    bit              win_ok;
    longint unsigned t;
    int              len;             // destination through SN
    int              sn;
    bit              mac_err;
    bit              trunc;
  } frame_t;

  typedef struct {
    ing_verdict_t v;
    bit           check_fresh;
    longint       sent_cycle;
    string        what;
  } expect_t;

  // ---------------------------------------------------------------- reference model
  typedef struct {
    bit              seen;
    km_vl_id_t       tag;
    int              psn;
    longint unsigned base;  // full-width time: no wrap, no expiry needed
  } ref_state_t;

  ref_state_t ref_state[NUM_VL];
  expect_t    expq     [     $];
  int         errors;
  longint     cycle;
  longint     n_sent;
  int         n_reason [     8];
  int         n_fresh;

  function automatic int sn_dist(int from,
                                 int to);  // steps in the 1..255 cycle; 0 is followed by 1
    if (from == 0) return to;
    return (to - from + 255) % 255;
  endfunction

  function automatic km_class_e frame_cls(frame_t f);
    if (!f.is_vl) return KM_CLS_BE;
    return f.rule[RULE_ACT].ok ? f.rule[RULE_ACT].cls : f.rule[RULE_OLD].cls;
  endfunction

  // The verdict of one frame and the state update, from the rules as specified.
  function automatic ing_verdict_t ref_frame(frame_t f, output bit check_fresh);
    ing_verdict_t v;
    bit           fresh;
    bit           pass  [NUM_RULE];
    ing_reason_e  why   [NUM_RULE];
    int           p;
    ref_state_t   s;
    v = '0;
    v.is_vl = f.is_vl;
    v.cls = frame_cls(f);
    v.vl = km_vl_idx_t'(f.vl);
    v.vl_id = f.vl_id;
    v.len = km_len_t'(f.len);
    v.sn = 8'(f.sn);
    v.sfd_ns = f.t;
    check_fresh = 1'b0;
    s = ref_state[f.vl];
    fresh = !s.seen || s.tag != f.vl_id;
    v.fresh = fresh;
    if (f.trunc) begin
      v.reason = ING_NOBUF;
      return v;
    end
    if (f.mac_err) begin
      v.reason = ING_MAC_ERR;
      return v;
    end
    if (!f.is_vl) begin
      v.reason = ING_OK;
      return v;
    end
    check_fresh = 1'b1;
    for (int r = 0; r < NUM_RULE; r++) begin
      rule_t rl = f.rule[r];
      pass[r] = 1'b0;
      why[r]  = ING_OK;
      if (!rl.ok) continue;
      if (f.len + 4 > rl.mfs) why[r] = ING_MFS;
      else if (rl.cls == KM_CLS_TT && !f.win_ok) why[r] = ING_TT;
      else if (rl.cls == KM_CLS_RC && !fresh && f.t + longint'(rl.jit) < s.base + longint'(rl.bag))
        why[r] = ING_BAG;
      else if (rl.integrity && !fresh && f.sn != 0 && (sn_dist(
              s.psn, f.sn
          ) < 1 || sn_dist(
              s.psn, f.sn
          ) > 1 + rl.mcfl))
        why[r] = ING_SN;
      else pass[r] = 1'b1;
    end
    if (!pass[RULE_ACT] && !pass[RULE_OLD]) begin
      v.reason = f.rule[RULE_ACT].ok ? why[RULE_ACT] : why[RULE_OLD];
      if (!fresh) begin  // a refused frame of a VL with state sets PSN (resync); B is kept
        s.psn = f.sn;
        ref_state[f.vl] = s;
      end
      return v;
    end
    v.reason = ING_OK;
    p = pass[RULE_ACT] ? RULE_ACT : RULE_OLD;
    if (f.rule[p].cls == KM_CLS_RC) begin
      if (fresh) s.base = f.t;
      else
        s.base = (f.t > s.base + longint'(f.rule[p].bag)) ? f.t : s.base + longint'(f.rule[p].bag);
    end
    s.seen = 1'b1;
    s.tag = f.vl_id;
    s.psn = f.sn;
    ref_state[f.vl] = s;
    return v;
  endfunction

  function automatic ing_eof_t pack_frame(frame_t f);
    ing_eof_t e;
    e = '0;
    e.ctx.is_vl = f.is_vl;
    e.ctx.cls = frame_cls(f);
    e.ctx.vl = km_vl_idx_t'(f.vl);
    e.ctx.vl_id = f.vl_id;
    for (int r = 0; r < NUM_RULE; r++) begin
      e.ctx.rule[r].ok = f.rule[r].ok;
      e.ctx.rule[r].cls = f.rule[r].cls;
      e.ctx.rule[r].integrity = f.rule[r].integrity;
      e.ctx.rule[r].mfs = km_len_t'(f.rule[r].mfs);
      e.ctx.rule[r].mcfl = 8'(f.rule[r].mcfl);
      e.ctx.rule[r].bag = 32'(f.rule[r].bag);
      e.ctx.rule[r].t_plus_jit = ing_tcmp_t'(f.t + longint'(f.rule[r].jit));
    end
    e.ctx.win_ok = f.win_ok;
    e.ctx.sfd_ns = f.t;
    e.len = km_len_t'(f.len);
    e.sn = 8'(f.sn);
    e.mac_err = f.mac_err;
    e.trunc = f.trunc;
    return e;
  endfunction

  // ---------------------------------------------------------------- clocking and driving
  longint last_eof_cycle;

  task automatic tick();
    @(negedge clk);
    now_ns += 2;
  endtask

  task automatic idle(int n);
    repeat (n) tick();
  endtask

  // Local time jumps forward (the design only sees now_i), then the sweep gets its cycles.
  task automatic jump(longint unsigned dt, int settle = -1);
    if (dt >= EXPIRE_NS) begin
      $display("TEST FAILED: bench jump of %0d ns is not below 2^38 ns", dt);
      $finish;
    end
    @(negedge clk);
    now_ns += dt;
    idle((settle < 0) ? sweep_cycles : settle);
  endtask

  task automatic send(frame_t f, string what);
    expect_t x;
    while (cycle - last_eof_cycle < MIN_EOF_GAP) tick();
    if (now_ns < f.t + 100) begin  // eop after the SFD
      @(negedge clk);
      now_ns = f.t + 100;
    end
    x.v = ref_frame(f, x.check_fresh);
    x.what = what;
    x.sent_cycle = cycle;
    expq.push_back(x);
    eof = pack_frame(f);
    eof_vld = 1'b1;
    last_eof_cycle = cycle;
    n_sent++;
    n_reason[int'(x.v.reason)]++;
    if (x.check_fresh && x.v.fresh) n_fresh++;
    tick();
    eof_vld = 1'b0;
    eof = ing_eof_t'({$bits(ing_eof_t) {$urandom_range(1)}});  // datapath must not use it
  endtask

  task automatic drain();
    int n = 0;
    while (expq.size() != 0 && n < 4 * MAX_LAT) begin
      tick();
      n++;
    end
    if (expq.size() != 0) begin
      $display("ERROR: %0d verdicts missing at drain", expq.size());
      errors++;
      expq.delete();
    end
  endtask

  task automatic do_reset(int n);
    @(negedge clk);
    rst_n   = 1'b0;
    eof_vld = 1'b0;
    idle(n);
    rst_n = 1'b1;
    expq.delete();  // verdicts in flight are lost with the reset
    foreach (ref_state[i]) ref_state[i].seen = 1'b0;
    idle(4);
  endtask

  // ---------------------------------------------------------------- verdict monitor
  always @(posedge clk) begin
    expect_t      x;
    ing_verdict_t w;
    bit           bad;
    if (!rst_n) begin
      if (verdict_vld === 1'b1) begin
        $display("ERROR: verdict_vld during reset at cycle %0d", cycle);
        errors++;
      end
    end else begin
      cycle <= cycle + 1;
      if (verdict_vld !== 1'b0 && verdict_vld !== 1'b1) begin
        $display("ERROR: verdict_vld unknown at cycle %0d", cycle);
        errors++;
      end else if (verdict_vld) begin
        if (expq.size() == 0) begin
          $display("ERROR: verdict with no frame pending at cycle %0d", cycle);
          errors++;
        end else begin
          x = expq.pop_front();
          w = x.v;
          bad = verdict.reason !== w.reason || verdict.is_vl !== w.is_vl ||
                    verdict.len !== w.len || verdict.sfd_ns !== w.sfd_ns ||
                    (w.is_vl && (verdict.cls !== w.cls || verdict.vl !== w.vl ||
                                 verdict.vl_id !== w.vl_id || verdict.sn !== w.sn)) ||
                    (x.check_fresh && verdict.fresh !== w.fresh);
          if (bad) begin
            errors++;
            if (errors <= 20)
              $display(
                  "ERROR: %s at cycle %0d, t %0d ns: verdict reason %0d fresh %0b vl %0d id 0x%04h sn %0d len %0d, expected reason %0d fresh %0b vl %0d id 0x%04h sn %0d len %0d",
                  x.what,
                  cycle,
                  w.sfd_ns,
                  verdict.reason,
                  verdict.fresh,
                  verdict.vl,
                  verdict.vl_id,
                  verdict.sn,
                  verdict.len,
                  w.reason,
                  w.fresh,
                  w.vl,
                  w.vl_id,
                  w.sn,
                  w.len
              );
          end
        end
      end
      if (expq.size() != 0 && cycle - expq[0].sent_cycle > MAX_LAT) begin
        $display("ERROR: %s: no verdict %0d cycles after its eop", expq[0].what, MAX_LAT);
        errors++;
        void'(expq.pop_front());
      end
    end
  end

  initial begin
    longint n = 0;
    while (n < WATCHDOG + longint'(num_jumps + 300) * longint'(sweep_cycles + SWEEP_PASS)) begin
      @(posedge clk);
      n++;
    end
    $display("TEST FAILED: watchdog");
    $finish;
  end

  // ---------------------------------------------------------------- frame helpers
  function automatic rule_t rc_rule(longint bag, longint jit, bit integrity = 1'b0, int mcfl = 0,
                                    int mfs = 1518);
    rule_t r;
    r.ok = 1'b1;
    r.cls = KM_CLS_RC;
    r.integrity = integrity;
    r.mfs = mfs;
    r.mcfl = mcfl;
    r.bag = bag;
    r.jit = jit;
    return r;
  endfunction

  function automatic rule_t no_rule();
    rule_t r;
    r.ok = 1'b0;
    r.cls = KM_CLS_TT;
    r.integrity = 1'b0;
    r.mfs = 0;
    r.mcfl = 0;
    r.bag = 0;
    r.jit = 0;
    return r;
  endfunction

  function automatic frame_t vl_frame(int vl, km_vl_id_t vl_id, rule_t act, rule_t old,
                                      longint unsigned t, int sn, int len = 100);
    frame_t f;
    f.is_vl = 1'b1;
    f.vl = vl;
    f.vl_id = vl_id;
    f.rule[RULE_ACT] = act;
    f.rule[RULE_OLD] = old;
    f.win_ok = 1'b0;
    f.t = t;
    f.len = len;
    f.sn = sn;
    f.mac_err = 1'b0;
    f.trunc = 1'b0;
    return f;
  endfunction

  function automatic int next_sn(int sn);
    return (sn >= 255) ? 1 : sn + 1;
  endfunction

  // ---------------------------------------------------------------- directed: idle VL expiry
  // RC VLs that stay silent for 600 s, crossing the 40-bit wrap; local time advances in steps
  // below 2^38 ns. The first frame after the silence passes policing; expiry is not fresh state.
  task automatic case_idle();
    rule_t           r5 = rc_rule(MS, MS / 2, 1'b1, 1);
    rule_t           r6 = rc_rule(128 * MS, MS / 2);
    rule_t           r7 = rc_rule(4 * MS, 1000);
    rule_t           nr = no_rule();
    longint unsigned t;
    int              sn5 = 0;
    int              sn7 = 0;
    $display("case idle: RC VLs silent for 600 s across the 40-bit wrap");
    t = now_ns;
    send(vl_frame(5, 16'h0105, r5, nr, t, sn5), "idle: first frame of VL 5");
    sn5 = next_sn(sn5);
    send(vl_frame(6, 16'h0106, r6, nr, t + 200, 0), "idle: first frame of VL 6");
    send(vl_frame(7, 16'h0107, r7, nr, t + 400, sn7), "idle: first frame of VL 7");
    sn7 = next_sn(sn7);
    // three steps of 200 s; VL 7 sends after each step (200 s idle: past, not yet expired)
    for (int k = 0; k < 3; k++) begin
      jump(IDLE_STEP_NS);
      send(vl_frame(7, 16'h0107, r7, nr, now_ns - 300, sn7), $sformatf(
           "idle: VL 7 after step %0d", k));
      sn7 = next_sn(sn7);
    end
    // VL 5: a loss beyond MCFL after the silence is still an SN error (expired is not fresh)
    t = now_ns - 300;
    send(vl_frame(5, 16'h0105, r5, nr, t, sn5 + 4), "idle: VL 5 SN jump after 600 s");
    sn5 = next_sn(sn5 + 4);  // the refused frame set PSN: the next one in sequence passes
    t += 1000;
    send(vl_frame(5, 16'h0105, r5, nr, t, sn5), "idle: VL 5 first good frame after 600 s");
    sn5 = next_sn(sn5);
    // B = t now: the next frame one BAG later passes at the JITTER_TOL edge, one ns early fails
    send(vl_frame(5, 16'h0105, r5, nr, t + MS / 2 - 1, sn5), "idle: VL 5 1 ns inside BAG - JIT");
    sn5 = next_sn(sn5);  // the sender numbers every frame
    send(vl_frame(5, 16'h0105, r5, nr, t + MS / 2, sn5), "idle: VL 5 at BAG - JIT");
    sn5 = next_sn(sn5);
    send(vl_frame(6, 16'h0106, r6, nr, t + 2000, 1), "idle: VL 6 after 600 s, BAG 128 ms");
    send(vl_frame(6, 16'h0106, r6, nr, t + 4000, 2), "idle: VL 6 again 2 us later");
    // 200 s, then 2^38 ns - 1 s at once: B is 474 s old, past expiry, and a frame arrives
    // before the sweep can have reached the entry (the 40-bit difference still holds). The
    // frame sets B = t; a sweep that read the entry before that write must not mark it expired
    // afterwards: a frame inside the BAG right after is still a violation. The delays after the
    // jump vary, so the frame meets the sweep at many phases.
    for (int i = 0; i < num_jumps; i++) begin
      int delay = $urandom_range(MIN_EOF_GAP, MIN_EOF_GAP + SWEEP_PASS - 1);
      jump(IDLE_STEP_NS);
      @(negedge clk);
      now_ns += EXPIRE_NS - 64'd1_000_000_000;
      idle(delay);
      t = now_ns - 200;
      send(vl_frame(5, 16'h0105, r5, nr, t, sn5), $sformatf(
           "idle: VL 5 %0d cycles after a jump", delay));
      sn5 = next_sn(sn5);
      for (int k = 0; k < 3; k++) begin
        send(vl_frame(5, 16'h0105, r5, nr, t + 1000 + longint'(k) * 1000, sn5),
             "idle: VL 5 inside its BAG after the jump");
        sn5 = next_sn(sn5);
      end
      send(vl_frame(5, 16'h0105, r5, nr, t + MS / 2, sn5),
           "idle: VL 5 at BAG - JIT after the jump");
      sn5 = next_sn(sn5);
    end
    idle(sweep_cycles);
    // the sweep must not disturb a VL in regular traffic at its BAG
    t = now_ns;
    for (int i = 0; i < 40; i++) begin
      jump(MS, 200);
      send(vl_frame(5, 16'h0105, r5, nr, t + longint'(i + 1) * MS, sn5), "idle: VL 5 at its BAG");
      sn5 = next_sn(sn5);
    end
    drain();
  endtask

  // ---------------------------------------------------------------- directed: BAG change
  // BAG 128 ms -> 1 ms at a commit with JITTER_TOL 0.5 ms: the last old frame 1 ms before the
  // boundary, then the sender every 1 ms from the boundary; TRANSITION 10 ms. Then back to
  // 128 ms: the old 1 ms rule carries the sender through TRANSITION only.
  task automatic case_bag_change();
    rule_t           slow_rule = rc_rule(128 * MS, MS / 2, 1'b1, 0);
    rule_t           fast_rule = rc_rule(MS, MS / 2, 1'b1, 0);
    rule_t           nr = no_rule();
    longint unsigned boundary;
    longint unsigned trans_end;
    longint unsigned t;
    int              sn = 0;
    $display("case bag_change: BAG 128 ms -> 1 ms at a commit, then 1 ms -> 128 ms");
    boundary = now_ns + 260 * MS;
    for (int i = 2; i >= 0; i--) begin
      t = boundary - MS - longint'(i) * 128 * MS;
      jump(t - now_ns, 200);
      send(vl_frame(9, 16'h0209, slow_rule, nr, t, sn), "bag: old-rate frame");
      sn = next_sn(sn);
    end
    trans_end = boundary + 10 * MS;
    for (int i = 1; i <= 130; i++) begin
      t = boundary + longint'(i) * MS;
      jump(t - now_ns, 50);
      send(vl_frame(9, 16'h0209, fast_rule, (t < trans_end) ? slow_rule : nr, t, sn), $sformatf(
           "bag: new-rate frame %0d ms after the boundary", i));
      sn = next_sn(sn);
    end
    // back to 128 ms at a second boundary: through TRANSITION the old 1 ms set passes, after it
    // the next frames are BAG violations until 128 ms after the last accepted one
    boundary  = now_ns + MS / 2;
    trans_end = boundary + 5 * MS;
    for (int i = 1; i <= 10; i++) begin
      t = boundary + longint'(i) * MS;
      jump(t - now_ns, 50);
      send(vl_frame(9, 16'h0209, slow_rule, (t < trans_end) ? fast_rule : nr, t, sn), $sformatf(
           "bag: 1 ms sender %0d ms after the change to 128 ms", i));
      sn = next_sn(sn);
    end
    drain();
  endtask

  // ---------------------------------------------------------------- directed: rule sets
  // A VL removed by the commit (old set only), a VL added (active only), an SN 0 restart,
  // fresh state on a tag change, the window flag and MFS at its edge.
  task automatic case_rules();
    rule_t           act = rc_rule(10_000, 1_000, 1'b1, 2, 200);
    rule_t           old = rc_rule(20_000, 500, 1'b1, 0, 300);
    rule_t           tt = no_rule();
    rule_t           nr = no_rule();
    frame_t          f;
    longint unsigned t;
    $display("case rules: rule sets, tags, SN 0, window, MFS");
    tt.ok = 1'b1;
    tt.mfs = 120;
    tt.integrity = 1'b1;
    tt.mcfl = 1;
    t = now_ns + 1000;
    send(vl_frame(11, 16'h030B, nr, old, t, 10), "rules: VL only in the old set, fresh");
    send(vl_frame(11, 16'h030B, nr, old, t + 19_400, 11), "rules: old set, inside BAG - JIT");
    send(vl_frame(11, 16'h030B, nr, old, t + 19_500, 11), "rules: old set, at BAG - JIT");
    send(vl_frame(11, 16'h030B, act, old, t + 30_000, 13), "rules: SN 2 ahead, old MCFL 0");
    send(vl_frame(11, 16'h030B, act, nr, t + 32_000, 14), "rules: active only, inside BAG");
    send(vl_frame(11, 16'h030B, act, nr, t + 40_000, 14), "rules: active only, SN next");
    send(vl_frame(11, 16'h030B, act, nr, t + 50_000, 0), "rules: SN 0 restart");
    send(vl_frame(11, 16'h030B, act, nr, t + 60_000, 4), "rules: SN 4 after 0, MCFL 2");
    send(vl_frame(11, 16'h030B, act, nr, t + 60_500, 5), "rules: SN 5 after the refused 4 (resync)");
    send(vl_frame(11, 16'h030B, act, nr, t + 71_000, 6, 196), "rules: len 196 = MFS - 4");
    send(vl_frame(11, 16'h030B, act, nr, t + 81_000, 7, 197), "rules: len 197 over MFS");
    send(vl_frame(11, 16'h030B, act, old, t + 81_500, 8, 197),
         "rules: over active MFS, old set inside its BAG: active reason");
    send(vl_frame(11, 16'h030B, act, old, t + 81_600, 9, 290), "rules: over both MFS");
    send(vl_frame(11, 16'h040B, act, nr, t + 82_000, 77), "rules: tag change, fresh");
    send(vl_frame(11, 16'h040B, act, nr, t + 83_000, 78), "rules: new tag, inside BAG");
    send(vl_frame(11, 16'h030B, act, nr, t + 84_000, 99), "rules: old tag back, fresh");
    // TT: window flag decides, no policing
    f = vl_frame(12, 16'h030C, tt, nr, t + 80_000, 0, 110);
    f.win_ok = 1'b0;
    send(f, "rules: TT outside a window");
    f.win_ok = 1'b1;
    send(f, "rules: TT in a window, fresh");
    f.t += 100;
    f.sn = 1;
    send(f, "rules: TT 100 ns later in a window");
    f.t += 100;
    f.sn = 4;
    send(f, "rules: TT SN 3 ahead, MCFL 1");
    f.sn  = 3;
    f.len = 117;
    send(f, "rules: TT over MFS and SN ok");
    f.mac_err = 1'b1;
    f.len = 100;
    send(f, "rules: TT with a MAC error");
    drain();
  endtask

  // ---------------------------------------------------------------- random traffic
  // Six VLs on two tags each, random banks swapped by commits with TRANSITION, BAGs 1-8 us and
  // arrivals near the BAG, SN losses, restarts and repeats, MFS edges, MAC errors, BE frames.
  typedef struct {
    bit        valid;
    km_vl_id_t vl_id;
    rule_t     rule;
  } bank_vl_t;

  bank_vl_t bank_cfg [2][RAND_VLS+1];
  int       sender_sn[2][RAND_VLS+1];

  function automatic km_class_e tag_cls(int vl, int alt);
    return (vl <= 2) != (alt == 1 && vl == 3) ? KM_CLS_TT : KM_CLS_RC;
  endfunction

  function automatic km_vl_id_t tag_id(int vl, int alt);
    return km_vl_id_t'((alt ? 16'h0A00 : 16'h0500) | vl);
  endfunction

  function automatic bank_vl_t random_vl(int vl);
    bank_vl_t b;
    int       alt = ($urandom_range(99) < 15) ? 1 : 0;
    b.valid = $urandom_range(99) < 92;
    b.vl_id = tag_id(vl, alt);
    b.rule.ok = b.valid;
    b.rule.cls = tag_cls(vl, alt);
    b.rule.integrity = $urandom_range(99) < 70;
    b.rule.mfs = (b.rule.cls == KM_CLS_TT) ? $urandom_range(80, 400) : $urandom_range(64, 1518);
    b.rule.mcfl = ($urandom_range(9) == 0) ? $urandom_range(253) : $urandom_range(4);
    b.rule.bag = $urandom_range(1000, 8000);
    b.rule.jit = $urandom_range(0, 1) ? $urandom_range(0, 200) :
        $urandom_range(0, int'(b.rule.bag) / 2);
    return b;
  endfunction

  task automatic case_random(int frames);
    longint unsigned t;
    longint unsigned trans_end;
    int              act_bank;
    longint          next_commit;
    $display("case random: %0d frames", frames);
    act_bank = 0;
    for (int b = 0; b < 2; b++) for (int v = 1; v <= RAND_VLS; v++) bank_cfg[b][v] = random_vl(v);
    for (int a = 0; a < 2; a++) for (int v = 0; v <= RAND_VLS; v++) sender_sn[a][v] = 0;
    t = now_ns;
    trans_end = 0;
    next_commit = 300;
    for (int n = 0; n < frames; n++) begin
      frame_t f;
      int     v;
      int     alt;
      int     len_roll;
      bit     in_trans;
      if (n == next_commit) begin  // commit: new shadow contents, swap, TRANSITION
        act_bank ^= 1;
        for (int i = 1; i <= RAND_VLS; i++)
        if ($urandom_range(1)) bank_cfg[act_bank][i] = random_vl(i);
        trans_end   = t + $urandom_range(2000, 20000);
        next_commit = n + $urandom_range(100, 500);
      end
      if (n == frames / 2) begin  // reset under traffic: frames in flight are lost
        @(negedge clk);
        rst_n   = 1'b0;
        eof_vld = 1'b0;
        idle(3);
        rst_n = 1'b1;
        expq.delete();
        foreach (ref_state[i]) ref_state[i].seen = 1'b0;
        idle(2);
      end
      t += $urandom_range(20, 1400);
      if ($urandom_range(99) < 2) t += $urandom_range(10_000, 100_000);
      in_trans = t < trans_end;
      if ($urandom_range(99) < 6) begin  // BE frame
        f = vl_frame(0, 16'h0000, no_rule(), no_rule(), t, 0, $urandom_range(60, 1514));
        f.is_vl = 1'b0;
        f.vl = $urandom_range(NUM_VL - 1);
        f.mac_err = $urandom_range(99) < 10;
        f.trunc = !f.mac_err && $urandom_range(99) < 10;
        send(f, $sformatf("random %0d: BE", n));
        continue;
      end
      v   = $urandom_range(1, RAND_VLS);
      // the tag of the active bank, or during TRANSITION now and then the old bank's
      alt = (bank_cfg[act_bank][v].vl_id == tag_id(v, 1)) ? 1 : 0;
      if (in_trans && $urandom_range(3) == 0)
        alt = (bank_cfg[act_bank^1][v].vl_id == tag_id(v, 1)) ? 1 : 0;
      if ($urandom_range(99) < 3) alt ^= 1;
      f = vl_frame(v, tag_id(v, alt), no_rule(), no_rule(), t, 0);
      for (int r = 0; r < NUM_RULE; r++) begin
        bank_vl_t bc = bank_cfg[(r==RULE_ACT)?act_bank : act_bank^1][v];
        if (r == RULE_OLD && !in_trans) continue;
        if (bc.valid && bc.vl_id == f.vl_id) f.rule[r] = bc.rule;
      end
      if (!f.rule[RULE_ACT].ok && !f.rule[RULE_OLD].ok) continue;  // unknown_vl at sop
      // SN: mostly the next one, sometimes losses, a restart, a repeat or any value
      begin
        int roll = $urandom_range(99);
        int s = sender_sn[alt][v];
        if (roll < 5) begin
          repeat ($urandom_range(1, 4)) s = next_sn(s);
          f.sn = next_sn(s);
        end else if (roll < 9) f.sn = 0;
        else if (roll < 11) f.sn = s;
        else if (roll < 12) f.sn = $urandom_range(1, 255);
        else f.sn = next_sn(s);
        sender_sn[alt][v] = f.sn;
      end
      len_roll = $urandom_range(99);
      begin
        int mfs = f.rule[RULE_ACT].ok ? f.rule[RULE_ACT].mfs : f.rule[RULE_OLD].mfs;
        if (len_roll < 10) f.len = mfs - 4;
        else if (len_roll < 16) f.len = mfs - 3;
        else f.len = $urandom_range(56, (mfs - 4 < 56) ? 56 : mfs - 4);
        if (f.len > MAX_STORED) f.len = MAX_STORED;
      end
      f.win_ok  = $urandom_range(99) < 85;
      f.mac_err = $urandom_range(99) < 3;
      send(f, $sformatf("random %0d: VL %0d id 0x%04h", n, v, f.vl_id));
    end
    drain();
  endtask

  // ---------------------------------------------------------------- main
  int unsigned seed;
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("sweep_cycles=%d", sweep_cycles))
      sweep_cycles = (20 * NUM_VL > 4000) ? 20 * NUM_VL : 4000;
    // a frame write racing the sweep's read of its VL: about 4 cycles of a pass, so the bench
    // configuration meets it some 8 times; flight is too long to cover
    if (!$value$plusargs("num_jumps=%d", num_jumps)) num_jumps = (NUM_VL <= 64) ? 2048 : 200;
    void'($urandom(seed));
    errors  = 0;
    cycle   = 0;
    n_sent  = 0;
    n_fresh = 0;
    foreach (n_reason[i]) n_reason[i] = 0;
    last_eof_cycle = -MIN_EOF_GAP;
    rst_n = 1'b1;  // a falling edge, so the asynchronous resets act from any initial state
    #0.5 rst_n = 1'b0;
    eof_vld = 1'b0;
    eof = '0;
    now_ns = TCMP_RANGE - 64'd250_000_000_000;  // the 40-bit time wraps during the idle case
    foreach (ref_state[i]) ref_state[i].seen = 1'b0;
    idle(10);
    rst_n = 1'b1;
    idle(sweep_cycles);
    case_idle();
    case_bag_change();
    case_rules();
    do_reset(5);
    case_random(NUM_RANDOM);
    // reset: every state fresh again
    do_reset(5);
    case_rules();
    drain();
    $display("frames %0d: ok %0d mac_err %0d nobuf %0d mfs %0d tt %0d bag %0d sn %0d, fresh %0d",
             n_sent, n_reason[ING_OK], n_reason[ING_MAC_ERR], n_reason[ING_NOBUF],
             n_reason[ING_MFS], n_reason[ING_TT], n_reason[ING_BAG], n_reason[ING_SN], n_fresh);
    if (n_reason[ING_BAG] < 50 || n_reason[ING_SN] < 50 || n_reason[ING_MFS] < 50 ||
        n_reason[ING_TT] < 50) begin
      $display("ERROR: random traffic missed a drop reason");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end
endmodule
