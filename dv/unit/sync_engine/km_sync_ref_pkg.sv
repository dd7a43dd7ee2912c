// Reference model of km_sync_engine from the unit specification: PCF acceptance, permanence, the
// queue and log, the IN key, SYNC_CFG, per-cycle selection (1/2/3 rule), the PI loop and cliques.
package km_sync_ref_pkg;
  import km_pkg::*;

  localparam int AMBIG_NS = 80;  // a release reads the cycle origin within this time of its point
  localparam int MAX_INS_NS = 40;  // arrival to queue insertion

  typedef struct {
    int unsigned id;
    km_pcf_rx_t  pcf;
    km_ns_t      arr_ns;  // time the engine saw the PCF
    km_ns_t      perm;
    km_ns_t      rel_ns;  // earliest release: max(perm, arrival)
  } ref_pcf_t;

  // cycle origin as the time source drove it from time from_ns on
  typedef struct {
    km_ns_t      from_ns;
    logic        ic_valid;
    logic [31:0] ic_num;
    km_ns_t      ic_start;
  } ref_origin_t;

  // expected log words (word 1, membership, identifies the PCF) and the resulting correction
  typedef struct {
    logic [31:0]        w0;
    logic [31:0]        w2;
    logic [31:0]        w3;
    bit                 in_sched;
    logic signed [39:0] corr;
  } ref_log_t;

  typedef enum int {
    INS_NEW,
    INS_REPLACED,
    INS_LOST
  } ins_e;

  // signed distance a - b in ns
  function automatic longint ns_diff(km_ns_t a, km_ns_t b);
    return longint'(a - b);
  endfunction

  localparam int TRIM_MAX = (1 << 23) - 1;  // 24-bit signed trim range, integrator too
  localparam int SHIFT_OFF = 31;

  typedef struct {
    bit          vld;
    logic [31:0] memb;
    logic [7:0]  prio;
    int          c;     // -deviation, ns
  } ref_slot_t;

  function automatic int popcount(logic [31:0] v);
    int n = 0;
    for (int i = 0; i < 32; i++) n += int'(v[i]);
    return n;
  endfunction

  // key of an IN: counted membership bits first, sync priority only on equal counts
  function automatic int in_key(logic [31:0] memb, logic [7:0] prio, logic [31:0] ignore);
    return popcount(memb & ~ignore) * 256 + int'(prio);
  endfunction

  localparam int FRAME_NS[NUM_RATE] = '{52, 520, 5200};  // SFD and 64 bytes at 10G, 1G, 100M
  localparam int PIT_MARGIN_NS = 64;

  // SYNC_CFG: frame, pit low, pit high, window clamped, async minority (regs.rst)
  function automatic logic [4:0] sync_cfg(km_regs_t r, km_rate_e [NUM_CH-1:0] rate);
    logic [4:0] e = '0;
    longint win_max = longint'(r.ic_dur) - longint'(r.precision) - PIT_MARGIN_NS;
    for (int c = 0; c < NUM_CH; c++)
    if (r.ch_en[c] && longint'(r.max_tx_delay) < longint'(FRAME_NS[rate[c]])
        + longint'(r.wire_delay[c]) + longint'(r.rx_delay[c][rate[c]]) + 200)
      e[0] = 1'b1;
    e[1] = longint'(r.expected_pit) < longint'(r.precision) + PIT_MARGIN_NS;
    e[2] = longint'(r.expected_pit) + longint'(r.precision) + PIT_MARGIN_NS >= longint'(r.ic_dur);
    e[3] = longint'(r.int_window) > win_max;
    e[4] = r.async_threshold != 0 && 2 * int'(r.async_threshold) <= 32 - popcount(r.memb_ignore);
    return e;
  endfunction

  // integration window: INT_WINDOW clamped to a cycle less the margin, the bound after an
  // async clique restart
  function automatic longint int_window(km_regs_t r, bit bound);
    longint win_max = longint'(r.ic_dur) - longint'(r.precision) - PIT_MARGIN_NS;
    if (bound || longint'(r.int_window) > win_max) return win_max;
    return longint'(r.int_window);
  endfunction

  function automatic longint clamp_trim(longint v);
    if (v > TRIM_MAX) return TRIM_MAX;
    if (v < -TRIM_MAX - 1) return -TRIM_MAX - 1;
    return v;
  endfunction

  // (c << 10) >>> shift, floor; 31 switches the term off
  function automatic longint pi_term(int c, logic [4:0] shift);
    if (shift == 5'(SHIFT_OFF)) return 0;
    return (longint'(c) * 1024) >>> shift;
  endfunction

  // Selection at the window close: slots with the most membership bits; one: c, two: mean
  // (floor), three: median. Returns the number selected (0: no correction).
  function automatic int select_corr(ref_slot_t slots[NUM_CH], logic [31:0] ignore,
                                     output int corr, output logic [31:0] memb_or);
    int best = -1;
    int vals[$];
    corr = 0;
    memb_or = '0;
    for (int c = 0; c < NUM_CH; c++)
    if (slots[c].vld && popcount(slots[c].memb & ~ignore) > best)
      best = popcount(slots[c].memb & ~ignore);
    for (int c = 0; c < NUM_CH; c++) begin
      if (slots[c].vld && popcount(slots[c].memb & ~ignore) == best) begin
        vals.push_back(slots[c].c);
        memb_or |= slots[c].memb;
      end
    end
    case (vals.size())  // no queue sort: Verilator orders negative ints as unsigned
      0: ;
      1: corr = vals[0];
      2: corr = (vals[0] + vals[1]) >>> 1;
      default: begin
        int lo = vals[0] < vals[1] ? vals[0] : vals[1];
        int hi = vals[0] < vals[1] ? vals[1] : vals[0];
        corr = vals[2] < lo ? lo : (vals[2] > hi ? hi : vals[2]);
      end
    endcase
    return vals.size();
  endfunction

  class km_sync_ref;
    km_regs_t    regs;
    ref_pcf_t    live      [$];  // accepted, not replaced, not yet seen in the log
    ref_origin_t hist      [$];
    int          max_queued                                                         = 0;

    function bit accept(km_pcf_rx_t p);
      logic [47:0] tc_ns;
      tc_ns = p.f.tc[63:16];
      return p.f.domain == regs.sync_domain
          && (p.f.pcf_type == PCF_IN || p.f.pcf_type == PCF_CS || p.f.pcf_type == PCF_CA)
          && tc_ns <= {16'b0, regs.max_tx_delay};
    endfunction

    // perm = rx_ns + max_tx_delay - (tc + wire_delay[ch] + rx_delay[ch][rate]), tc fraction dropped
    function km_ns_t perm_point(km_pcf_rx_t p);
      km_ns_t tc_total;
      tc_total = km_ns_t'(p.f.tc[63:16]) + km_ns_t'(regs.wire_delay[p.ch])
          + km_ns_t'(regs.rx_delay[p.ch][p.rate]);
      return p.rx_ns + km_ns_t'(regs.max_tx_delay) - tc_total;
    endfunction

    function ref_pcf_t make_entry(int unsigned id, km_pcf_rx_t p, km_ns_t arr_ns);
      ref_pcf_t e;
      e.id = id;
      e.pcf = p;
      e.arr_ns = arr_ns;
      e.perm = perm_point(p);
      e.rel_ns = (ns_diff(e.perm, arr_ns) > 0) ? e.perm : arr_ns;
      return e;
    endfunction

    function int key_of(ref_pcf_t e);
      return in_key(e.pcf.f.membership, e.pcf.f.prio, regs.memb_ignore);
    endfunction

    // A queued entry of the same channel and type whose release is within guard of now: the
    // outcome depends on cycle-level timing the specification leaves open.
    function bit ambiguous(km_pcf_rx_t p, km_ns_t now, int guard);
      foreach (live[i]) begin
        if (live[i].pcf.ch == p.ch && live[i].pcf.f.pcf_type == p.f.pcf_type) begin
          longint d = ns_diff(live[i].rel_ns, now);
          if (d < guard && d > -guard) return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // One entry per channel and type: IN keeps the higher key, CS and CA the earlier
    // permanence point; a tie keeps the queued entry.
    function ins_e insert(ref_pcf_t e, output ref_pcf_t loser);
      int   n_queued = 0;
      int   same = -1;
      ins_e result;
      loser = e;
      foreach (live[i]) begin
        if (ns_diff(live[i].rel_ns, e.arr_ns) > 0) begin
          n_queued++;
          if (live[i].pcf.ch == e.pcf.ch && live[i].pcf.f.pcf_type == e.pcf.f.pcf_type) same = i;
        end
      end
      if (same < 0) begin
        live.push_back(e);
        n_queued++;
        result = INS_NEW;
      end else begin
        bit wins;
        if (e.pcf.f.pcf_type == PCF_IN)
          wins = key_of(e) > key_of(live[same]);
        else wins = ns_diff(e.perm, live[same].perm) < 0;
        if (wins) begin
          loser = live[same];
          live.delete(same);
          live.push_back(e);
          result = INS_REPLACED;
        end else begin
          result = INS_LOST;
        end
      end
      if (n_queued > max_queued) max_queued = n_queued;
      return result;
    endfunction

    // the queued PCF a log entry names: channel, type, cycle, membership and position under
    // either cycle origin around its release
    function int find_entry(logic [31:0] w[4]);
      foreach (live[i]) begin
        ref_log_t x1, x2;
        if (live[i].pcf.f.membership != w[1] || live[i].pcf.f.pcf_type != w[0][31:28]
            || 2'(live[i].pcf.ch) != w[0][25:24] || live[i].pcf.f.ic[23:0] != w[0][23:0])
          continue;
        x1 = predict(live[i], origin_at(live[i].rel_ns));
        x2 = predict(live[i], origin_at(live[i].rel_ns + AMBIG_NS));
        if (w[2] == x1.w2 || w[2] == x2.w2) return i;
      end
      return -1;
    endfunction

    // an entry still queued that should have left before live[idx]
    function int order_violation(int idx);
      foreach (live[i]) begin
        if (i != idx && ns_diff(
                live[i].perm, live[idx].perm
            ) < 0 && ns_diff(
                live[i].arr_ns + MAX_INS_NS, live[idx].rel_ns
            ) <= 0)
          return i;
      end
      return -1;
    endfunction

    function void add_origin(km_ns_t from_ns, logic ic_valid, logic [31:0] ic_num,
                             km_ns_t ic_start);
      ref_origin_t o;
      o.from_ns  = from_ns;
      o.ic_valid = ic_valid;
      o.ic_num   = ic_num;
      o.ic_start = ic_start;
      hist.push_back(o);
      if (hist.size() > 256) void'(hist.pop_front());
    endfunction

    function ref_origin_t origin_at(km_ns_t t);
      ref_origin_t none;
      none = '{from_ns: 0, ic_valid: 1'b0, ic_num: 0, ic_start: 0};
      for (int i = hist.size() - 1; i >= 0; i--) begin
        if (ns_diff(t, hist[i].from_ns) >= 0) return hist[i];
      end
      return none;
    endfunction

    // log words: position = perm - ic_start, deviation = position - expected_pit; in schedule
    // when IN, the cycle origin is set, the cycle number matches and |deviation| <= precision
    function ref_log_t predict(ref_pcf_t e, ref_origin_t o);
      ref_log_t r;
      logic [31:0] pos;
      logic signed [31:0] dev;
      pos = 32'(e.perm - o.ic_start);
      dev = $signed(pos - regs.expected_pit);
      r.in_sched = e.pcf.f.pcf_type == PCF_IN && o.ic_valid && e.pcf.f.ic == o.ic_num
          && dev <= $signed({16'b0, regs.precision}) && dev >= -$signed({16'b0, regs.precision});
      r.w0 = {e.pcf.f.pcf_type, r.in_sched, 1'b0, e.pcf.ch[1:0], e.pcf.f.ic[23:0]};
      r.w2 = pos;
      r.w3 = dev;
      r.corr = 40'(-longint'(dev) * 65536);
      return r;
    endfunction
  endclass
endpackage
