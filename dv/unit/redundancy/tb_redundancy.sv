// Unit bench of km_redundancy against its own model of the rules: first-valid-wins (1..127 ahead,
// SKEW_MAX, SN 0, fresh by tag), deliver-all, channel order, deadlines across long idle times.
`timescale 1ns / 1ps
module tb_redundancy;
  import km_pkg::*;

  localparam longint unsigned TCMP_RANGE = 64'd1 << TCMP_W;
  localparam longint unsigned EXPIRE_NS = 64'd1 << (TCMP_W - 2);  // 2^38 ns, about 275 s
  localparam longint unsigned IDLE_STEP_NS = 64'd200_000_000_000;  // below 2^38 ns
  localparam int SWEEP_PASS = 16 * NUM_VL;  // cycles: one VL read every 16 cycles
  localparam int PIPE = 5;  // a VL waits while a descriptor of it is in rs..r4
  localparam int MIN_GAP = 9;  // cycles between descriptors of one ingress channel
  localparam int MAX_WAIT = 2000;  // cycles a presented descriptor may wait for ready
  localparam int NUM_RANDOM = 8000;
  localparam int RAND_VLS = 8;
  localparam longint unsigned US = 64'd1000;
  localparam int SN_CYCLE = 255;

  // ---------------------------------------------------------------- DUT
  logic                         clk = 1'b0;
  logic                         rst_n;
  km_regs_t                     regs;
  km_bank_t                     bank;
  km_time_t                     time_bus;
  km_tbus_req_t                 tbus_req;
  km_tbus_rsp_t                 tbus_rsp;
  logic            [NUM_CH-1:0] in_vld;
  logic            [NUM_CH-1:0] in_rdy;
  km_rxdesc_t      [NUM_CH-1:0] in_desc;
  logic                         out_vld;
  logic                         out_rdy;
  km_rxdeliv_t                  out;
  km_vl_evt_t                   vl_evt;
  longint unsigned              now_ns;

  always #1 clk = ~clk;  // 500 MHz

  always_comb begin
    time_bus    = '0;
    time_bus.ns = now_ns;
  end

  km_redundancy u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .host_all_regs_i(regs),
      .host_all_bank_i(bank),
      .time_all_time_i(time_bus),
      .host_all_tbus_i(tbus_req),
      .red_host_tbus_o(tbus_rsp),
      .ing_red_vld_i  (in_vld),
      .red_ing_rdy_o  (in_rdy),
      .ing_red_i      (in_desc),
      .red_buf_vld_o  (out_vld),
      .buf_red_rdy_i  (out_rdy),
      .red_buf_o      (out),
      .red_sta_vlevt_o(vl_evt)
  );

  // ---------------------------------------------------------------- configuration and model
  typedef struct {
    bit          deliver_all;
    int unsigned skew;
  } vl_cfg_t;

  typedef struct {
    bit              seen;
    km_vl_id_t       tag;
    int              last_sn;
    longint unsigned last_deadline;  // full width: no wrap, so no expiry needed
    bit              zero_vld;
    longint unsigned zero_deadline;
  } ref_state_t;

  vl_cfg_t cfg[2][NUM_VL];  // per bank, as written over the table bus
  ref_state_t ref_state[NUM_VL];
  int errors;
  longint cycle;
  int exp_redundant[NUM_VL];
  int seen_redundant[NUM_VL];
  int n_accept;
  int n_keep;
  int n_drop;
  int n_be;
  int n_fresh_keep;
  int n_rule[5];  // SN 0 new, SN 0 copy, ahead, late, redundant

  function automatic int sn_dist(int from, int to);  // steps in the 1..255 cycle; 0 precedes 1
    if (from == 0) return to;
    return (to - from + SN_CYCLE) % SN_CYCLE;
  endfunction

  // Decision and state update for one accepted descriptor, from the rules as specified.
  function automatic bit ref_decide(km_rxdesc_t d, bit in_transition);
    ref_state_t      s = ref_state[d.vl];
    vl_cfg_t         act = cfg[bank.active][d.vl];
    vl_cfg_t         old = cfg[!bank.active][d.vl];
    bit              deliver_all;
    longint unsigned skew;
    bit              fresh;
    bit              keep;
    longint unsigned t = d.sfd_ns;
    if (d.cls == KM_CLS_BE) return 1'b1;
    deliver_all = act.deliver_all || (in_transition && old.deliver_all);
    skew = (in_transition && old.skew < act.skew) ? old.skew : act.skew;
    // the redundancy state's own freshness: the ingress flag of a later channel's copy does not
    // make it new, only the first copy is delivered [R2]
    fresh = !s.seen || s.tag != d.vl_id;
    if (deliver_all || fresh) keep = 1'b1;
    else if (d.sn == 0) begin
      keep = !(s.zero_vld && t <= s.zero_deadline);
      n_rule[keep?0 : 1]++;
    end else begin
      int ahead = sn_dist(s.last_sn, int'(d.sn));
      keep = (ahead >= 1 && ahead <= 127) || t > s.last_deadline;
      n_rule[(ahead>=1&&ahead<=127)?2 : keep?3 : 4]++;
    end
    if (!keep) return 1'b0;
    if (fresh) s.zero_vld = 1'b0;  // fresh: no history of the previous sender
    s.seen = 1'b1;
    s.tag = d.vl_id;
    s.last_sn = int'(d.sn);
    s.last_deadline = t + skew;
    if (d.sn == 0) begin
      s.zero_vld = 1'b1;
      s.zero_deadline = t + skew;
    end
    ref_state[d.vl] = s;
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------- channel drivers
  typedef struct {
    km_rxdesc_t      d;
    longint unsigned ready_ns;   // presented once local time reaches it
    int              hand_keep;  // -1, or the verdict worked out by hand for a directed case
    string           what;
  } item_t;

  typedef struct {
    bit         keep;
    km_rxdesc_t d;
    string      what;
  } expect_t;

  item_t   chq                                                                [NUM_CH] [$];
  item_t   cur                                                                [NUM_CH];
  bit      presenting                                                         [NUM_CH];
  bit      taken                                                              [NUM_CH];
  longint  last_pres                                                          [NUM_CH];
  expect_t outq                                                               [     $];
  int      rdy_pct;  // output ready probability, percent
  int      stall_left;
  int      trace_vl;  // +trace_vl=N prints every descriptor and event of VL N
  bit      recent_vld                                                         [  PIPE];
  int      recent_vl                                                          [  PIPE];

  always @(negedge clk) begin
    now_ns += 2;
    for (int c = 0; c < NUM_CH; c++) begin
      if (taken[c]) begin
        presenting[c] = 1'b0;
        taken[c] = 1'b0;
      end
      if (rst_n && !presenting[c] && chq[c].size() != 0 && now_ns >= chq[c][0].ready_ns &&
          cycle - last_pres[c] >= MIN_GAP) begin
        cur[c] = chq[c].pop_front();
        presenting[c] = 1'b1;
        last_pres[c] = cycle;
      end
      in_vld[c] = presenting[c];
      // the datapath must not use a descriptor that is not valid
      in_desc[c] = presenting[c] ? cur[c].d :
          km_rxdesc_t'({$bits(km_rxdesc_t) {$urandom_range(1)}});
    end
    if (stall_left > 0) begin
      stall_left--;
      out_rdy = 1'b0;
    end else begin
      if (rdy_pct < 100 && $urandom_range(999) == 0) stall_left = $urandom_range(20, 80);
      out_rdy = $urandom_range(99) < rdy_pct;
    end
  end

  // ---------------------------------------------------------------- monitors
  always @(posedge clk) begin
    if (!rst_n) begin
      if (out_vld === 1'b1 || |in_rdy === 1'b1) begin
        $display("ERROR: handshake active during reset at cycle %0d", cycle);
        errors++;
      end
    end else begin
      int acc_vl;
      acc_vl = -1;
      cycle <= cycle + 1;
      for (int c = 0; c < NUM_CH; c++) begin
        if (in_rdy[c] === 1'b1 && in_vld[c] !== 1'b1) begin
          $display("ERROR: ready on channel %0d without valid at cycle %0d", c, cycle);
          errors++;
        end
        if (in_vld[c] && in_rdy[c] === 1'b1) begin
          expect_t x;
          bit      in_tr;
          in_tr = bank.transition;
          // channel order: a lower channel waits only for its VL in rs..r4 (BE never waits)
          for (int lo = 0; lo < c; lo++) begin
            bit lo_blocked;
            lo_blocked = 1'b0;
            if (!in_vld[lo]) continue;
            for (int p = 0; p < PIPE; p++)
            if (recent_vld[p] && in_desc[lo].cls != KM_CLS_BE && recent_vl[p] == int'(in_desc[lo].vl))
              lo_blocked = 1'b1;
            if (!lo_blocked) begin
              $display(
                  "ERROR: %s: channel %0d taken at cycle %0d while channel %0d waits unblocked",
                  cur[c].what, c, cycle, lo);
              errors++;
            end
          end
          x.keep = ref_decide(in_desc[c], in_tr);
          x.d = in_desc[c];
          x.what = cur[c].what;
          if (cur[c].hand_keep >= 0 && x.keep != bit'(cur[c].hand_keep)) begin
            $display("ERROR: bench model: %s: model keep %0b, worked out %0d", x.what, x.keep,
                     cur[c].hand_keep);
            errors++;
          end
          if (trace_vl == int'(in_desc[c].vl))
            $display(
                "trace %0d: take ch %0d vl %0d id 0x%04h sn %0d t %0d fresh %0b cls %0d tr %0b: model keep %0b (%s)",
                cycle,
                c,
                in_desc[c].vl,
                in_desc[c].vl_id,
                in_desc[c].sn,
                in_desc[c].sfd_ns,
                in_desc[c].fresh,
                in_desc[c].cls,
                in_tr,
                x.keep,
                x.what
            );
          outq.push_back(x);
          taken[c] = 1'b1;
          n_accept++;
          if (in_desc[c].cls == KM_CLS_BE) n_be++;
          else acc_vl = int'(in_desc[c].vl);
          if (x.keep) n_keep++;
          else begin
            n_drop++;
            exp_redundant[in_desc[c].vl]++;
          end
          if (x.keep && in_desc[c].fresh) n_fresh_keep++;
        end else if (presenting[c] && cycle - last_pres[c] > MAX_WAIT) begin
          $display("ERROR: %s: channel %0d not taken in %0d cycles", cur[c].what, c, MAX_WAIT);
          errors++;
          $display("TEST FAILED: stuck");
          $finish;
        end
      end
      for (int p = PIPE - 1; p > 0; p--) begin
        recent_vld[p] = recent_vld[p-1];
        recent_vl[p]  = recent_vl[p-1];
      end
      recent_vld[0] = acc_vl >= 0;
      recent_vl[0]  = acc_vl;
      // delivery: keep and the descriptor unchanged, in acceptance order
      if (out_vld === 1'b1 && out_rdy) begin
        if (outq.size() == 0) begin
          $display("ERROR: output with no descriptor pending at cycle %0d", cycle);
          errors++;
        end else begin
          expect_t x;
          x = outq.pop_front();
          if (trace_vl == int'(out.desc.vl))
            $display(
                "trace %0d: out keep %0b ch %0d sn %0d (%s)",
                cycle,
                out.keep,
                out.desc.ch,
                out.desc.sn,
                x.what
            );
          if (out.keep !== x.keep || out.desc !== x.d) begin
            errors++;
            if (errors <= 30)
              $display(
                  "ERROR: %s at cycle %0d: keep %0b ch %0d vl %0d id 0x%04h sn %0d t %0d fresh %0b, expected keep %0b ch %0d vl %0d id 0x%04h sn %0d t %0d fresh %0b",
                  x.what,
                  cycle,
                  out.keep,
                  out.desc.ch,
                  out.desc.vl,
                  out.desc.vl_id,
                  out.desc.sn,
                  out.desc.sfd_ns,
                  out.desc.fresh,
                  x.keep,
                  x.d.ch,
                  x.d.vl,
                  x.d.vl_id,
                  x.d.sn,
                  x.d.sfd_ns,
                  x.d.fresh
              );
          end
        end
      end else if (out_vld !== 1'b0 && out_vld !== 1'b1) begin
        $display("ERROR: output valid unknown at cycle %0d", cycle);
        errors++;
      end
      if (vl_evt.vld === 1'b1) begin
        if (vl_evt.ctr != KM_VC_REDUNDANT) begin
          $display("ERROR: VL event %0d for VL %0d from the redundancy manager", vl_evt.ctr,
                   vl_evt.vl);
          errors++;
        end else seen_redundant[vl_evt.vl]++;
        if (trace_vl == int'(vl_evt.vl))
          $display("trace %0d: event %0d vl %0d", cycle, vl_evt.ctr, vl_evt.vl);
      end
    end
  end

  // table bus responses
  int          tbus_acks;
  logic [31:0] tbus_rdata;
  always @(posedge clk) begin
    if (rst_n && tbus_rsp.ack === 1'b1) begin
      tbus_acks++;
      tbus_rdata = tbus_rsp.rdata;
    end else if (rst_n && tbus_rsp.rdata !== '0) begin
      $display("ERROR: table bus rdata 0x%08h without ack at cycle %0d", tbus_rsp.rdata, cycle);
      errors++;
    end
  end

  longint watchdog_cycles;
  initial begin
    longint n = 0;
    while (n < watchdog_cycles || watchdog_cycles == 0) begin
      @(posedge clk);
      n++;
    end
    $display("TEST FAILED: watchdog");
    $finish;
  end

  // ---------------------------------------------------------------- bench tasks
  task automatic idle(int n);
    repeat (n) @(negedge clk);
  endtask

  // Local time jumps forward (the unit sees only the time input), then cycles for the sweep.
  task automatic jump(longint unsigned dt, int settle);
    if (dt >= EXPIRE_NS) begin
      $display("TEST FAILED: bench jump of %0d ns is not below 2^38 ns", dt);
      $finish;
    end
    @(negedge clk);
    now_ns += dt;
    idle(settle);
  endtask

  task automatic tbus_access(bit we, int vl, int word, logic [31:0] wdata, bit owned,
                             logic [31:0] exp_rdata);
    int acks = tbus_acks;
    @(negedge clk);
    tbus_req.vld = 1'b1;
    tbus_req.we = we;
    tbus_req.tbl = KM_TBL_VL;
    tbus_req.ch = km_ch_t'($urandom_range(NUM_CH - 1));
    tbus_req.addr = 16'(vl * VL_WORDS + word);
    tbus_req.wdata = wdata;
    @(negedge clk);
    tbus_req.vld   = 1'b0;
    tbus_req.wdata = $urandom;
    for (int i = 0; i < TBUS_TIMEOUT && tbus_acks == acks; i++) @(negedge clk);
    if (!owned) begin
      idle(2);
      if (tbus_acks != acks) begin
        $display("ERROR: table bus: VL %0d word %0d acked by the redundancy manager", vl, word);
        errors++;
      end
    end else if (tbus_acks != acks + 1) begin
      $display("ERROR: table bus: VL %0d word %0d %s got %0d acks", vl, word,
               we ? "write" : "read", tbus_acks - acks);
      errors++;
    end else if (!we && tbus_rdata !== exp_rdata) begin
      $display("ERROR: table bus: VL %0d SKEW read 0x%08h, written 0x%08h", vl, tbus_rdata,
               exp_rdata);
      errors++;
    end
  endtask

  // FLAGS (snooped for deliver-all) and SKEW (owned) of a VL in the shadow bank
  task automatic write_vl(int vl, bit deliver_all, int unsigned skew);
    logic [15:0] flags;
    int          shadow = !bank.active;
    flags = '0;
    flags[VLF_VALID] = 1'b1;
    flags[VLF_RX_EN] = 1'b1;
    flags[VLF_CLS_LO] = vl[0];
    flags[VLF_DELIVER_ALL] = deliver_all;
    tbus_access(1'b1, vl, KM_VLW_FLAGS, {16'(vl | 16'h0100), flags}, 1'b0, '0);
    tbus_access(1'b1, vl, KM_VLW_SKEW, skew, 1'b1, '0);
    cfg[shadow][vl].deliver_all = deliver_all;
    cfg[shadow][vl].skew = skew;
  endtask

  task automatic swap_banks();
    @(negedge clk);
    bank.active = !bank.active;
    bank.swap   = 1'b1;
    @(negedge clk);
    bank.swap = 1'b0;
    idle(2);
  endtask

  // Every VL the bench uses, the same in both banks.
  int unsigned want_skew[NUM_VL];
  bit          want_da  [NUM_VL];
  bit          vl_used  [NUM_VL];

  task automatic program_all();
    for (int b = 0; b < 2; b++) begin
      for (int v = 0; v < NUM_VL; v++) if (vl_used[v]) write_vl(v, want_da[v], want_skew[v]);
      swap_banks();
    end
  endtask

  task automatic use_vl(int vl, bit deliver_all, int unsigned skew);
    vl_used[vl]   = 1'b1;
    want_da[vl]   = deliver_all;
    want_skew[vl] = skew;
  endtask

  function automatic km_rxdesc_t make_desc(int c, int vl, km_vl_id_t vl_id, int sn,
                                           longint unsigned t, bit fresh = 1'b0);
    km_rxdesc_t d;
    d.head = km_cell_t'($urandom);
    d.len = km_len_t'($urandom_range(60, MAX_STORED));
    d.cls = vl[0] ? KM_CLS_RC : KM_CLS_TT;
    d.vl = km_vl_idx_t'(vl);
    d.vl_id = vl_id;
    d.ch = km_ch_t'(c);
    d.sn = 8'(sn);
    d.sfd_ns = t;
    d.fresh = fresh;
    return d;
  endfunction

  function automatic km_vl_id_t tag_a(int vl);
    return km_vl_id_t'(16'h0100 | vl);
  endfunction

  // A descriptor on channel c, presented when local time passes ready_ns.
  task automatic put(int c, km_rxdesc_t d, longint unsigned ready_ns, int hand_keep, string what);
    item_t it;
    it.d = d;
    it.ready_ns = ready_ns;
    it.hand_keep = hand_keep;
    it.what = what;
    chq[c].push_back(it);
  endtask

  // One descriptor, taken before the next is queued: the directed cases fix the order.
  task automatic send(int c, int vl, km_vl_id_t vl_id, int sn, longint unsigned t, int hand_keep,
                      string what, bit fresh = 1'b0);
    put(c, make_desc(c, vl, vl_id, sn, t, fresh), 0, hand_keep, what);
    wait_taken();
  endtask

  task automatic wait_taken();
    int              n = 0;
    bit              busy = 1'b1;
    longint unsigned due = 0;
    for (int c = 0; c < NUM_CH; c++)
      if (chq[c].size() != 0 && chq[c][$].ready_ns > due) due = chq[c][$].ready_ns;
    while (now_ns < due) @(negedge clk);
    while (busy) begin
      @(negedge clk);
      busy = 1'b0;
      for (int c = 0; c < NUM_CH; c++) if (chq[c].size() != 0 || presenting[c]) busy = 1'b1;
      if (++n > 4 * MAX_WAIT) begin
        $display("TEST FAILED: descriptors not taken");
        $finish;
      end
    end
  endtask

  task automatic drain();
    int n = 0;
    wait_taken();
    while (outq.size() != 0 && n < 4 * MAX_WAIT) begin
      @(negedge clk);
      n++;
    end
    if (outq.size() != 0) begin
      $display("ERROR: %0d outputs missing at drain", outq.size());
      errors++;
      outq.delete();
    end
    idle(8);
    for (int v = 0; v < NUM_VL; v++) begin
      if (seen_redundant[v] != exp_redundant[v]) begin
        $display("ERROR: VL %0d: %0d redundant events, expected %0d", v, seen_redundant[v],
                 exp_redundant[v]);
        errors++;
        exp_redundant[v] = seen_redundant[v];  // reported once
      end
    end
  endtask

  // Reset, possibly under traffic: whatever is in flight is lost, every state is fresh, tables
  // are written again.
  task automatic do_reset(int n);
    @(negedge clk);
    rst_n = 1'b0;
    for (int c = 0; c < NUM_CH; c++) begin
      chq[c].delete();
      presenting[c] = 1'b0;
      taken[c] = 1'b0;
      in_vld[c] = 1'b0;
    end
    bank = '0;
    tbus_req = '0;
    idle(n);
    outq.delete();
    for (int v = 0; v < NUM_VL; v++) begin
      if (seen_redundant[v] > exp_redundant[v]) begin
        $display("ERROR: VL %0d: %0d redundant events before reset, only %0d drops", v,
                 seen_redundant[v], exp_redundant[v]);
        errors++;
      end
      seen_redundant[v] = 0;
      exp_redundant[v]  = 0;
      ref_state[v].seen = 1'b0;
    end
    for (int p = 0; p < PIPE; p++) recent_vld[p] = 1'b0;
    foreach (cfg[b, v]) cfg[b][v] = '{deliver_all: 1'b0, skew: 0};
    rst_n = 1'b1;
    idle(4);
    program_all();
  endtask

  // ---------------------------------------------------------------- directed cases
  localparam int VL_AHEAD = 6;
  localparam int VL_SKEW = 7;
  localparam int VL_ZERO = 8;
  localparam int VL_TAG = 9;
  localparam int VL_ALL = 10;
  localparam int VL_TIE = 11;
  localparam int VL_TIE2 = 16;  // plus the channel
  localparam int VL_WRAP = 13;
  localparam int VL_TR_DA = 14;
  localparam int VL_TR_SKEW = 15;
  localparam int VL_IDLE_LAST = 20;
  localparam int VL_IDLE_ZERO = 21;
  localparam int VL_IDLE_200 = 22;
  localparam int VL_HIGH = NUM_VL - 1;

  // SN 1..127 ahead of the last delivered SN in the 1..255 cycle; SKEW_MAX far away
  task automatic case_ahead();
    int              v = VL_AHEAD;
    longint unsigned t = now_ns;
    $display("case ahead: 1..127 ahead");
    send(0, v, tag_a(v), 10, t + 100, 1, "ahead: first SN 10, fresh");
    send(0, v, tag_a(v), 137, t + 200, 1, "ahead: 127 ahead");
    send(1, v, tag_a(v), 10, t + 300, 0, "ahead: 128 ahead");
    send(1, v, tag_a(v), 137, t + 400, 0, "ahead: same SN");
    send(0, v, tag_a(v), 136, t + 500, 0, "ahead: 254 ahead");
    send(1, v, tag_a(v), 9, t + 600, 1, "ahead: 127 ahead across the wrap");
    send(0, v, tag_a(v), 0, t + 700, 1, "ahead: SN 0, none delivered before");
    send(0, v, tag_a(v), 127, t + 800, 1, "ahead: 127 after SN 0");
    send(1, v, tag_a(v), 0, t + 900, 0, "ahead: SN 0 again within SKEW_MAX");
    send(1, v, tag_a(v), 255, t + 1000, 0, "ahead: 128 ahead of 127");
    send(0, v, tag_a(v), 254, t + 1100, 1, "ahead: 127 ahead of 127");
    send(1, v, tag_a(v), 1, t + 1200, 1, "ahead: 2 ahead across the wrap");
    send(0, v, tag_a(v), 1, t + 1300, 0, "ahead: copy of SN 1");
    drain();
  endtask

  // a copy later than SKEW_MAX after the last delivery is new; the SN 0 rule on its own deadline
  task automatic case_skew();
    int              v = VL_SKEW;
    int              z = VL_ZERO;
    longint unsigned t = now_ns;
    $display("case skew: SKEW_MAX edge and the SN 0 rule");
    send(0, v, tag_a(v), 3, t, 1, "skew: first SN 3");
    send(1, v, tag_a(v), 3, t + 5000, 0, "skew: copy at SKEW_MAX");
    send(1, v, tag_a(v), 3, t + 5001, 1, "skew: copy 1 ns past SKEW_MAX");
    send(0, v, tag_a(v), 3, t + 5002, 0, "skew: copy right after the late delivery");
    send(0, v, tag_a(v), 2, t + 10_001, 0, "skew: older SN at the new deadline");
    send(1, v, tag_a(v), 2, t + 10_002, 1, "skew: older SN past the new deadline");
    send(0, z, tag_a(z), 4, t, 1, "zero: first SN 4");
    send(0, z, tag_a(z), 0, t + 100, 1, "zero: SN 0 without an earlier 0");
    send(1, z, tag_a(z), 0, t + 5100, 0, "zero: copy of 0 at SKEW_MAX");
    send(1, z, tag_a(z), 0, t + 5101, 1, "zero: 0 past SKEW_MAX");
    send(0, z, tag_a(z), 1, t + 5200, 1, "zero: SN 1 after 0");
    send(0, z, tag_a(z), 0, t + 10_000, 0, "zero: late copy of 0 after SN 1");
    send(1, z, tag_a(z), 0, t + 10_102, 1, "zero: 0 past the second deadline");
    send(1, z, tag_a(z), 1, t + 10_200, 1, "zero: SN 1 after the second 0");
    send(0, z, tag_a(z), 1, t + 10_300, 0, "zero: copy of SN 1");
    drain();
  endtask

  // fresh state by tag (the ingress fresh flag alone does not make a copy new); deliver-all with
  // the channel tag
  task automatic case_fresh_all();
    int              v = VL_TAG;
    km_vl_id_t       tag_b = km_vl_id_t'(16'h0200 | v);
    longint unsigned t = now_ns;
    $display("case fresh and deliver-all");
    send(0, v, tag_a(v), 50, t, 1, "tag: first of tag A");
    send(1, v, tag_a(v), 50, t + 100, 0, "tag: copy of tag A");
    send(0, v, tag_b, 50, t + 200, 1, "tag: tag B, same SN");
    send(1, v, tag_b, 50, t + 300, 0, "tag: copy of tag B");
    send(1, v, tag_a(v), 50, t + 400, 1, "tag: tag A back");
    send(0, v, tag_a(v), 50, t + 500, 0, "tag: copy with the ingress fresh flag", 1'b1);
    send(1, v, tag_a(v), 51, t + 600, 1, "tag: next SN with the ingress fresh flag", 1'b1);
    send(0, v, tag_a(v), 50, t + 650, 0, "tag: older copy");
    send(0, v, tag_a(v), 0, t + 700, 1, "tag: SN 0 of tag A");
    send(0, v, tag_b, 7, t + 800, 1, "tag: tag B after SN 0 of A");
    send(1, v, tag_b, 0, t + 900, 1, "tag: SN 0 of B: no 0 since B's fresh start");
    send(0, v, tag_b, 0, t + 1000, 0, "tag: copy of B's SN 0");
    for (int c = 0; c < NUM_CH; c++)
      send(c, VL_ALL, tag_a(VL_ALL), 1, t + 100 + c, 1, $sformatf("all: SN 1 on channel %0d", c));
    for (int c = NUM_CH - 1; c >= 0; c--)
      send(c, VL_ALL, tag_a(VL_ALL), 1, t + 200 + c, 1, $sformatf("all: again on channel %0d", c));
    send(1, VL_ALL, tag_a(VL_ALL), 0, t + 300, 1, "all: SN 0");
    send(0, VL_ALL, tag_a(VL_ALL), 0, t + 301, 1, "all: SN 0 again");
    // BE: always delivered, never waits for a VL of the same index
    for (int i = 0; i < 6; i++) begin
      km_rxdesc_t d = make_desc(i % NUM_CH, VL_TAG, 16'h0000, $urandom_range(255), t + 400 + i);
      d.cls = KM_CLS_BE;
      put(i % NUM_CH, d, 0, 1, "be: BE frame");
    end
    wait_taken();
    drain();
  endtask

  // same-cycle ties in ascending channel order; the first copy wins
  task automatic case_ties();
    longint unsigned t;
    $display("case ties: same-cycle copies in channel order");
    for (int i = 0; i < 4; i++) begin
      idle(20);
      t = now_ns + 20;
      for (int c = 0; c < NUM_CH; c++)
      put(c, make_desc(c, VL_TIE, tag_a(VL_TIE), 20 + i, t - 500 + 10 * (NUM_CH - c)), t,
          (c == 0) ? 1 : 0, $sformatf("tie: SN %0d on channel %0d", 20 + i, c));
      wait_taken();
    end
    // without channel 0 the next channel wins
    idle(20);
    t = now_ns + 20;
    for (int c = 1; c < NUM_CH; c++)
      put(c, make_desc(c, VL_TIE, tag_a(VL_TIE), 30, t - 500), t, (c == 1) ? 1 : 0, $sformatf(
          "tie: SN 30 on channel %0d, none on 0", c));
    wait_taken();
    // different VLs in the same cycle: all delivered, one per cycle
    idle(20);
    t = now_ns + 20;
    for (int c = 0; c < NUM_CH; c++)
      put(c, make_desc(
          c, (c == 0) ? VL_TIE : VL_TIE2 + c, tag_a((c == 0) ? VL_TIE : VL_TIE2 + c), 40, t - 500),
          t, 1, $sformatf("tie: different VLs, channel %0d", c));
    wait_taken();
    // a copy presented on the lower channel one cycle after a higher one's: the higher wins
    idle(20);
    t = now_ns + 20;
    put(1, make_desc(1, VL_TIE, tag_a(VL_TIE), 41, t - 500), t, 1, "tie: channel 1 first");
    put(0, make_desc(0, VL_TIE, tag_a(VL_TIE), 41, t - 490), t + 2, 0,
        "tie: channel 0 a cycle later");
    drain();
  endtask

  // SN wrap with a copy lost on one channel only: each SN delivered once
  task automatic case_wrap();
    int              v = VL_WRAP;
    int              sn = 250;
    longint unsigned t = now_ns;
    $display("case wrap: SN 250..255, 1..5 with losses on one channel");
    for (int i = 0; i < 11; i++) begin
      bit lost0 = sn == 255 || sn == 3;
      bit lost1 = sn == 1 || sn == 2;
      if (!lost0)
        send(0, v, tag_a(v), sn, t + i * 1000, 1, $sformatf("wrap: SN %0d channel 0", sn));
      if (!lost1)
        send(1, v, tag_a(v), sn, t + i * 1000 + 300, lost0 ? 1 : 0, $sformatf(
             "wrap: SN %0d channel 1", sn));
      sn = (sn == 255) ? 1 : sn + 1;
    end
    drain();
  endtask

  // TRANSITION: deliver-all if either bank sets it, the smaller SKEW_MAX
  task automatic case_transition();
    longint unsigned t;
    $display("case transition: either bank");
    write_vl(VL_TR_DA, 1'b1, 50_000);
    write_vl(VL_TR_SKEW, 1'b0, 2000);
    swap_banks();
    write_vl(VL_TR_DA, 1'b0, 1000);
    write_vl(VL_TR_SKEW, 1'b0, 100_000);
    swap_banks();
    // active: deliver-all off, SKEW 1000 / SKEW 100 us; old: deliver-all on / SKEW 2 us
    bank.transition = 1'b1;
    t = now_ns;
    send(0, VL_TR_DA, tag_a(VL_TR_DA), 1, t, 1, "trans: SN 1, deliver-all in the old bank");
    send(1, VL_TR_DA, tag_a(VL_TR_DA), 1, t + 100, 1, "trans: copy, deliver-all in the old bank");
    send(0, VL_TR_SKEW, tag_a(VL_TR_SKEW), 1, t, 1, "trans: SN 1");
    send(1, VL_TR_SKEW, tag_a(VL_TR_SKEW), 1, t + 3000, 1, "trans: copy past the old SKEW_MAX");
    send(0, VL_TR_SKEW, tag_a(VL_TR_SKEW), 1, t + 4900, 0, "trans: copy inside the old SKEW_MAX");
    drain();
    @(negedge clk);
    bank.transition = 1'b0;
    idle(4);
    send(1, VL_TR_SKEW, tag_a(VL_TR_SKEW), 1, t + 6000, 1,
         "trans: after, deadline written with 2 us");
    send(0, VL_TR_SKEW, tag_a(VL_TR_SKEW), 1, t + 56_000, 0, "trans: after, SKEW 100 us");
    send(0, VL_TR_DA, tag_a(VL_TR_DA), 2, t + 7000, 1, "trans: after, SN 2");
    send(1, VL_TR_DA, tag_a(VL_TR_DA), 2, t + 7100, 0, "trans: after, copy of SN 2");
    drain();
    program_all();
  endtask

  // Stored deadlines across 600 s of silence: a late copy is new, a restart with SN 0 is new.
  // Local time advances in steps below 2^38 ns, each followed by a full sweep pass.
  task automatic case_idle(int num_jumps);
    int              a = VL_IDLE_LAST;
    int              z = VL_IDLE_ZERO;
    int              m = VL_IDLE_200;
    int              sn_m = 1;
    longint unsigned t;
    $display("case idle: 600 s silence, then %0d jumps across expiry (cycle %0d, %0t)", num_jumps,
             cycle, $time);
    t = now_ns;
    send(0, a, tag_a(a), 7, t, 1, "idle: SN 7");
    send(1, a, tag_a(a), 7, t + 100, 0, "idle: copy of SN 7");
    send(0, z, tag_a(z), 3, t, 1, "idle: SN 3");
    send(0, z, tag_a(z), 0, t + 100, 1, "idle: SN 0 (sender restart)");
    send(1, z, tag_a(z), 0, t + 200, 0, "idle: copy of SN 0");
    send(0, m, tag_a(m), sn_m, t, 1, "idle: VL with 200 s gaps");
    for (int k = 0; k < 3; k++) begin
      jump(IDLE_STEP_NS, SWEEP_PASS + 200);
      t = now_ns - 300;
      send(1, m, tag_a(m), sn_m, t, 1, $sformatf("idle: late copy after 200 s, step %0d", k));
      send(0, m, tag_a(m), sn_m, t + 100, 0, $sformatf("idle: copy after step %0d", k));
    end
    t = now_ns - 300;
    send(1, a, tag_a(a), 7, t, 1, "idle: copy of SN 7 after 600 s");
    send(0, a, tag_a(a), 7, t + 100, 0, "idle: second copy after 600 s");
    send(0, a, tag_a(a), 8, t + 200, 1, "idle: SN 8 after 600 s");
    send(1, z, tag_a(z), 0, t, 1, "idle: SN 0 restart after 600 s");
    send(0, z, tag_a(z), 0, t + 100, 0, "idle: copy of SN 0 after 600 s");
    send(0, z, tag_a(z), 1, t + 200, 1, "idle: SN 1 after 600 s");
    drain();
    // 200 s, then 2^38 ns - 1 s at once: the deadlines are 474 s old and a frame arrives before
    // or while the sweep reaches them. Its delivery writes new deadlines; a sweep that read the
    // entry before the write must not expire them afterwards.
    for (int i = 0; i < num_jumps; i++) begin
      int delay = $urandom_range(0, SWEEP_PASS + 32);
      int c = $urandom_range(NUM_CH - 1);
      jump(IDLE_STEP_NS, SWEEP_PASS + 100);
      jump(EXPIRE_NS - 64'd1_000_000_000, delay);
      t = now_ns - 300;
      send(c, a, tag_a(a), 8, t, 1, $sformatf(
           "race %0d: late copy %0d cycles after a jump", i, delay));
      send((c + 1) % NUM_CH, a, tag_a(a), 8, t + 100, 0, $sformatf("race %0d: copy after it", i));
      send(c, z, tag_a(z), 0, t, 1, $sformatf("race %0d: SN 0 %0d cycles after a jump", i, delay));
      send((c + 1) % NUM_CH, z, tag_a(z), 0, t + 100, 0, $sformatf("race %0d: copy of SN 0", i));
      idle(SWEEP_PASS + 100);
      send((c + 1) % NUM_CH, a, tag_a(a), 8, t + 200, 0, $sformatf("race %0d: copy a pass later", i
           ));
      send(c, z, tag_a(z), 0, t + 200, 0, $sformatf("race %0d: SN 0 copy a pass later", i));
      if (i % 64 == 63) drain();
    end
    drain();
  endtask

  // ---------------------------------------------------------------- random traffic
  // Senders on several VLs, each frame copied onto every channel with its own delay (sometimes
  // past SKEW_MAX), losses per channel, restarts with SN 0, tag changes, ingress fresh flags,
  // BE frames, output backpressure, host reads of SKEW, and a reset in the middle.
  int rand_vl[RAND_VLS];
  int sender_sn[RAND_VLS];
  km_vl_id_t sender_tag[RAND_VLS];
  longint unsigned ch_last_t[NUM_CH];
  longint unsigned ch_lat[NUM_CH];  // path latency of a channel, changed now and then
  bit ing_seen[NUM_CH][NUM_VL];
  km_vl_id_t ing_tag[NUM_CH][NUM_VL];

  task automatic case_random(int frames);
    longint unsigned t = now_ns;
    int              reset_at = frames / 2;
    $display("case random: %0d frames (cycle %0d, %0t)", frames, cycle, $time);
    for (int i = 0; i < RAND_VLS; i++) begin
      sender_sn[i]  = 0;
      sender_tag[i] = tag_a(rand_vl[i]);
    end
    for (int c = 0; c < NUM_CH; c++) ch_last_t[c] = t;
    foreach (ing_seen[c, v]) ing_seen[c][v] = 1'b0;
    rdy_pct = 70;
    for (int n = 0; n < frames; n++) begin
      int queued = 0;
      if (n == reset_at) begin
        idle($urandom_range(0, 30));  // traffic in flight
        do_reset($urandom_range(1, 6));
        for (int i = 0; i < RAND_VLS; i++) sender_sn[i] = 0;
        foreach (ing_seen[c, v]) ing_seen[c][v] = 1'b0;
      end
      if (n % 150 == 0) begin  // copies later than SKEW_MAX when the channels' latencies differ
        for (int c = 0; c < NUM_CH; c++) begin
          int roll = $urandom_range(99);
          ch_lat[c] = (roll < 50) ? $urandom_range(0, 200) : (roll < 80) ? $urandom_range(0, 5000) :
              $urandom_range(0, 20_000);
        end
      end
      if (t < now_ns) t = now_ns;
      t += $urandom_range(20, 200);
      if ($urandom_range(99) < 5) begin
        int c = $urandom_range(NUM_CH - 1);
        km_rxdesc_t d = make_desc(
            c, $urandom_range(NUM_VL - 1), km_vl_id_t'($urandom), $urandom_range(255), t
        );
        d.cls = KM_CLS_BE;
        if (ch_last_t[c] + 60 > d.sfd_ns) d.sfd_ns = ch_last_t[c] + 60;
        ch_last_t[c] = d.sfd_ns;
        put(c, d, d.sfd_ns + 100, -1, $sformatf("random %0d: BE", n));
      end else begin
        int i = $urandom_range(RAND_VLS - 1);
        int v = rand_vl[i];
        int roll = $urandom_range(999);
        int sn;
        if ($urandom_range(99) < 2) sender_tag[i] ^= 16'h0600;  // another VL ID on this index
        if (roll < 20) sn = 0;  // sender restart
        else if (roll < 70) sn = $urandom_range(1, 255);
        else if (roll < 100) sn = sender_sn[i];  // repeat
        else sn = (sender_sn[i] >= 255) ? 1 : sender_sn[i] + 1;
        sender_sn[i] = sn;
        for (int c = 0; c < NUM_CH; c++) begin
          longint unsigned ts;
          bit              fresh;
          if ($urandom_range(99) < 8) continue;  // lost on this channel
          // the ingress flag: this channel's receive state was fresh (reset or another VL ID)
          fresh = !ing_seen[c][v] || ing_tag[c][v] != sender_tag[i];
          ing_seen[c][v] = 1'b1;
          ing_tag[c][v] = sender_tag[i];
          ts = t + ch_lat[c] + $urandom_range(0, 100);
          if (ch_last_t[c] + 60 > ts) ts = ch_last_t[c] + 60;  // SFD order per channel
          ch_last_t[c] = ts;
          put(c, make_desc(c, v, sender_tag[i], sn, ts, fresh), ts + 100, -1, $sformatf(
              "random %0d: VL %0d id 0x%04h sn %0d ch %0d", n, v, sender_tag[i], sn, c));
        end
      end
      for (int c = 0; c < NUM_CH; c++) queued += chq[c].size();
      while (queued > 24) begin
        @(negedge clk);
        queued = 0;
        for (int c = 0; c < NUM_CH; c++) queued += chq[c].size();
      end
      if (n % 1000 == 999) $display("random %0d frames at cycle %0d", n + 1, cycle);
      if (n % 500 == 250) begin  // the host read takes the RAM port for a cycle
        int v = rand_vl[$urandom_range(RAND_VLS-1)];
        tbus_access(1'b0, v, KM_VLW_SKEW, '0, 1'b1, want_skew[v]);
      end
    end
    drain();
    rdy_pct = 100;
  endtask

  // ---------------------------------------------------------------- main
  int unsigned seed;
  int          num_jumps;
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("trace_vl=%d", trace_vl)) trace_vl = -1;
    if (!$value$plusargs("num_jumps=%d", num_jumps)) num_jumps = (NUM_VL <= 64) ? 256 : 16;
    void'($urandom(seed));
    watchdog_cycles = 3_000_000 + longint'(num_jumps) * (3 * SWEEP_PASS + 1000) +
        longint'(10) * SWEEP_PASS;
    errors = 0;
    cycle = 0;
    n_accept = 0;
    n_keep = 0;
    n_drop = 0;
    n_be = 0;
    n_fresh_keep = 0;
    foreach (n_rule[i]) n_rule[i] = 0;
    rdy_pct = 100;
    stall_left = 0;
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;  // an edge, so the asynchronous reset acts before the first clock
    regs = '0;
    regs.en = 1'b1;
    regs.ch_en = '1;
    bank = '0;
    tbus_req = '0;
    in_vld = '0;
    out_rdy = 1'b0;
    now_ns = TCMP_RANGE - 64'd300_000_000_000;  // the 40-bit time wraps during the idle case
    for (int c = 0; c < NUM_CH; c++) begin
      presenting[c] = 1'b0;
      taken[c] = 1'b0;
      last_pres[c] = -MIN_GAP;
    end
    for (int p = 0; p < PIPE; p++) recent_vld[p] = 1'b0;
    for (int v = 0; v < NUM_VL; v++) begin
      vl_used[v] = 1'b0;
      ref_state[v].seen = 1'b0;
      exp_redundant[v] = 0;
      seen_redundant[v] = 0;
      cfg[0][v] = '{deliver_all: 1'b0, skew: 0};
      cfg[1][v] = '{deliver_all: 1'b0, skew: 0};
    end
    use_vl(VL_AHEAD, 1'b0, 1_000_000);
    use_vl(VL_SKEW, 1'b0, 5000);
    use_vl(VL_ZERO, 1'b0, 5000);
    use_vl(VL_TAG, 1'b0, 100_000);
    use_vl(VL_ALL, 1'b1, 5000);
    use_vl(VL_TIE, 1'b0, 5000);
    for (int c = 1; c < NUM_CH; c++) use_vl(VL_TIE2 + c, 1'b0, 5000);
    use_vl(VL_WRAP, 1'b0, 50_000);
    use_vl(VL_IDLE_LAST, 1'b0, 10_000);
    use_vl(VL_IDLE_ZERO, 1'b0, 10_000);
    use_vl(VL_IDLE_200, 1'b0, 10_000);
    for (int i = 0; i < RAND_VLS; i++) begin
      rand_vl[i] = (i == RAND_VLS - 1) ? VL_HIGH : 32 + i;
      use_vl(rand_vl[i], i == 2, (i < 4) ? 300 + 400 * i : 2000 + 1500 * i);
    end
    idle(10);
    rst_n = 1'b1;
    idle(4);
    program_all();
    for (int v = 0; v < NUM_VL; v++)  // read-back of every SKEW word written
    if (vl_used[v]) tbus_access(1'b0, v, KM_VLW_SKEW, '0, 1'b1, want_skew[v]);
    case_ahead();
    case_skew();
    case_fresh_all();
    case_ties();
    case_wrap();
    case_transition();
    case_idle(num_jumps);
    case_random(NUM_RANDOM);
    // reset: every state fresh again
    do_reset(5);
    case_ahead();
    case_ties();
    drain();
    $display("end at cycle %0d, %0t", cycle, $time);
    $display("decisions: SN 0 new %0d, SN 0 copy %0d, ahead %0d, late %0d, redundant %0d",
             n_rule[0], n_rule[1], n_rule[2], n_rule[3], n_rule[4]);
    foreach (n_rule[i])
    if (n_rule[i] < 100) begin
      $display("ERROR: decision %0d seen only %0d times", i, n_rule[i]);
      errors++;
    end
    $display("accepted %0d: delivered %0d (fresh flag %0d), redundant %0d, BE %0d", n_accept,
             n_keep, n_fresh_keep, n_drop, n_be);
    if (n_drop < 1000 || n_keep < 2000) begin
      $display("ERROR: random traffic too thin");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end
endmodule
