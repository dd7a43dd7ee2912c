// Properties of km_sync_perm, shared by the SymbiYosys proof and the Verilator random run.
// Written from the sync engine spec: sorted by permanence point, one entry per channel and type
// with the stated winner kept, never more than 3 x NUM_CH entries, release in permanence order.
module km_sync_perm_fv
  import km_pkg::*;
  import km_sync_pkg::*;
#(
    parameter int STEP_MAX = 4,  // ns local time may advance per core cycle (INC + slew < 2 INC)
    parameter int MARGIN = 64,  // ns a PCF reaches the queue ahead of its permanence point
    localparam int DEPTH = 3 * NUM_CH
) (
    input logic                   clk,
    input logic                   rst_n,
    input km_ns_t                 now_i,
    input logic      [NUM_CH-1:0] in_vld_i,
    input sync_pcf_t [NUM_CH-1:0] in_i,
    input logic      [NUM_CH-1:0] in_rdy_o,
    input logic                   rel_vld_o,
    input sync_pcf_t              rel_o,
    input sync_pcf_t              watch,       // any fixed PCF value, accepted at most once
    // queue state: the entries and the one candidate being merged
    input sync_pcf_t [ DEPTH-1:0] ent_q,
    input logic      [ DEPTH-1:0] vld_q,
    input logic                   cand_vld_q,
    input sync_pcf_t              cand_q,
    input km_ch_t                 rr_q         // rotation pointer: the channel first in line
);

  typedef logic signed [TCMP_W-1:0] sdiff_t;

  localparam sdiff_t QUARTER = sdiff_t'(1) <<< (TCMP_W - 2);
  localparam sdiff_t EXPIRE = QUARTER >>> 1;  // a last release this old is no longer compared

  // a - b on the truncated width: the wrap-safe time difference
  function automatic sdiff_t sdiff(km_ns_t a, km_ns_t b);
    return sdiff_t'(a[TCMP_W-1:0] - b[TCMP_W-1:0]);
  endfunction

  function automatic logic same_key(sync_pcf_t a, sync_pcf_t b);
    return (a.ch == b.ch) && (a.pcf_type == b.pcf_type);
  endfunction

  // a queued entry stays against a newer PCF of its channel and type: IN keeps the higher
  // membership count, then sync priority (the first on a tie), CS and CA keep the earlier
  // permanence point (the first on a tie)
  function automatic logic old_stays(sync_pcf_t old, sync_pcf_t cand);
    if (cand.pcf_type == PCF_IN) begin
      return (old.cnt > cand.cnt) || ((old.cnt == cand.cnt) && (old.prio >= cand.prio));
    end
    return sdiff(cand.perm_ns, old.perm_ns) >= 0;
  endfunction

  function automatic logic valid_key(sync_pcf_t a);
    return (int'(a.ch) < NUM_CH)
        && ((a.pcf_type == PCF_IN) || (a.pcf_type == PCF_CS) || (a.pcf_type == PCF_CA));
  endfunction

  // ---------------------------------------------------------------- reference state
  logic      [NUM_CH-1:0] accept;
  logic                   watch_accept;
  logic                   watch_in_queue;
  logic                   watch_in_cand;
  logic                   watch_copies_ok;
  logic                   watch_beaten;
  logic                   sorted;
  logic                   unique_key;
  logic                   keys_ok;
  logic                   compact;
  logic                   cand_key_queued;
  logic                   queue_timing_ok;
  logic                   after_last;  // nothing queued is earlier than the last release
  km_ns_t                 last_perm;  // permanence point of the last release, this one included
  int                     count;

  logic                   watch_accepted_q;
  logic                   watch_released_q;
  logic                   watch_expect_q;  // watch was held last cycle
  logic                   watch_beaten_q;  // and a same-key rival beat it
  km_ns_t                 now_prev_q;
  logic                   head_due_q;
  sync_pcf_t              head_q;
  logic                   last_rel_vld_q;
  km_ns_t                 last_rel_q;
  logic      [       3:0] cand_age_q;  // cycles the candidate has waited
  km_ch_t                 last_grant_q;  // channel of the last candidate taken
  logic      [NUM_CH-1:0] next_grant;  // the valid channel next in rotation after it

  assign accept = in_vld_i & in_rdy_o;

  // time differences the properties look at
  sdiff_t [NUM_CH-1:0] in_ahead;  // offered PCF's point ahead of now
  sdiff_t              cand_ahead;
  sdiff_t              rel_late;  // released PCF's point behind the time it was released
  sdiff_t              rel_step;  // released point after the last released one
  sdiff_t              since_last;  // now after the last released point

  logic   [NUM_CH-1:0] in_key_ok;  // offered PCF of this channel with a valid type

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      in_ahead[c]  = sdiff(in_i[c].perm_ns, now_i);
      in_key_ok[c] = valid_key(in_i[c]) && (int'(in_i[c].ch) == c);
    end
  end
  assign cand_ahead = sdiff(cand_q.perm_ns, now_i);
  assign rel_late   = sdiff(now_prev_q, rel_o.perm_ns);
  assign rel_step   = sdiff(rel_o.perm_ns, last_rel_q);
  assign since_last = sdiff(now_i, last_rel_q);

  always_comb begin
    next_grant = '0;
    for (int k = NUM_CH; k >= 1; k--) begin
      int c;
      c = (int'(last_grant_q) + k) % NUM_CH;
      if (in_vld_i[c]) next_grant = NUM_CH'(1) << c;
    end
  end

  always_comb begin
    watch_accept = 1'b0;
    for (int c = 0; c < NUM_CH; c++) begin
      if (accept[c] && (in_i[c] == watch)) watch_accept = 1'b1;
    end
  end

  always_comb begin
    int copies;
    sdiff_t ahead;
    sdiff_t gap;  // to the next entry
    copies = 0;
    watch_in_queue = 1'b0;
    watch_beaten = 1'b0;
    sorted = 1'b1;
    unique_key = 1'b1;
    keys_ok = 1'b1;
    compact = 1'b1;
    cand_key_queued = 1'b0;
    queue_timing_ok = 1'b1;
    last_perm = rel_vld_o ? rel_o.perm_ns : last_rel_q;
    after_last = !cand_vld_q || (sdiff(cand_q.perm_ns, last_perm) >= 0);
    count = 0;
    watch_in_cand = cand_vld_q && (cand_q == watch);
    for (int i = 0; i < DEPTH; i++) begin
      if (vld_q[i]) count++;
      if (vld_q[i] && (ent_q[i] == watch)) begin
        watch_in_queue = 1'b1;
        copies++;
      end
      if ((i + 1 < DEPTH) && vld_q[(i+1)%DEPTH] && !vld_q[i]) compact = 1'b0;
      gap = sdiff(ent_q[(i+1)%DEPTH].perm_ns, ent_q[i].perm_ns);
      if ((i + 1 < DEPTH) && vld_q[(i+1)%DEPTH] && (gap < 0)) sorted = 1'b0;
      if (vld_q[i] && !valid_key(ent_q[i])) keys_ok = 1'b0;
      if (vld_q[i] && (sdiff(ent_q[i].perm_ns, last_perm) < 0)) after_last = 1'b0;
      for (int j = i + 1; j < DEPTH; j++) begin
        if (vld_q[i] && vld_q[j] && same_key(ent_q[i], ent_q[j])) unique_key = 1'b0;
      end
      if (cand_vld_q && vld_q[i] && same_key(ent_q[i], cand_q)) begin
        cand_key_queued = 1'b1;
        // the candidate is watch and loses, or watch is queued and the candidate wins
        if (watch_in_cand && old_stays(ent_q[i], cand_q)) watch_beaten = 1'b1;
        if ((ent_q[i] == watch) && !old_stays(ent_q[i], cand_q)) watch_beaten = 1'b1;
      end
      // not yet due on insert, then at most one release per cycle behind it
      ahead = sdiff(ent_q[i].perm_ns, now_i);
      if (vld_q[i] && ((ahead > QUARTER) || (ahead < -sdiff_t'((DEPTH - i) * STEP_MAX)))) begin
        queue_timing_ok = 1'b0;
      end
    end
    if (cand_vld_q && !valid_key(cand_q)) keys_ok = 1'b0;
    watch_copies_ok = (copies + int'(watch_in_cand)) <= 1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_accepted_q <= 1'b0;
      watch_released_q <= 1'b0;
      watch_expect_q   <= 1'b0;
      watch_beaten_q   <= 1'b0;
      head_due_q       <= 1'b0;
      head_q           <= '0;
      last_rel_vld_q   <= 1'b0;
      last_rel_q       <= '0;
      cand_age_q       <= '0;
      last_grant_q     <= km_ch_t'(NUM_CH - 1);
    end else begin
      if (watch_accept) watch_accepted_q <= 1'b1;
      if (rel_vld_o && (rel_o == watch)) watch_released_q <= 1'b1;
      watch_expect_q <= watch_accept || watch_in_queue || watch_in_cand;
      watch_beaten_q <= watch_beaten;
      head_due_q <= vld_q[0] && (sdiff(now_i, ent_q[0].perm_ns) >= 0);
      head_q <= ent_q[0];
      if (rel_vld_o) begin
        last_rel_vld_q <= 1'b1;
        last_rel_q     <= rel_o.perm_ns;
      end else if (since_last > EXPIRE) begin
        last_rel_vld_q <= 1'b0;  // too old to compare wrap-safe
      end
      for (int c = 0; c < NUM_CH; c++) begin
        if (accept[c]) last_grant_q <= km_ch_t'(c);
      end
      if (|accept) cand_age_q <= '0;
      else if (cand_vld_q && (cand_age_q != '1)) cand_age_q <= cand_age_q + 1'b1;
    end
  end

  // local time of the last cycle; time is not reset, so neither is this copy
  always_ff @(posedge clk) now_prev_q <= now_i;

  // ---------------------------------------------------------------- environment
  // Ingress hands over accepted PCFs of its own channel with a valid type (sync spec, acceptance),
  // at least MARGIN before their permanence point and at most a quarter of the compare range.
  for (genvar c = 0; c < NUM_CH; c++) begin : g_in
    m_key :
    assume property (@(posedge clk) disable iff (!rst_n) !in_vld_i[c] || in_key_ok[c]);
    m_ahead :
    assume property (@(posedge clk) disable iff (!rst_n)
        !accept[c] || ((in_ahead[c] >= sdiff_t'(MARGIN)) && (in_ahead[c] <= QUARTER)));
  end
  m_watch_once :
  assume property (@(posedge clk) disable iff (!rst_n) !(watch_accept && watch_accepted_q));

  // ---------------------------------------------------------------- properties
  a_sorted :
  assert property (@(posedge clk) disable iff (!rst_n) sorted);
  a_one_per_key :
  assert property (@(posedge clk) disable iff (!rst_n) unique_key);
  // a candidate with a new channel and type always finds a free slot: nothing falls off the end
  a_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cand_vld_q || cand_key_queued || (count < DEPTH));
  a_in_rdy :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((in_rdy_o & (in_rdy_o - 1'b1)) == '0) && ((in_rdy_o & ~in_vld_i) == '0));
  // one candidate at a time, taken at once when none is held, channels in rotation
  a_take :
  assert property (@(posedge clk) disable iff (!rst_n) cand_vld_q || !(|in_vld_i) || (|in_rdy_o));
  a_rotation :
  assert property (@(posedge clk) disable iff (!rst_n) !(|in_rdy_o) || (in_rdy_o == next_grant));
  // a candidate is merged by its DEPTH + 1st cycle: each cycle it waits releases or removes one
  a_cand_merged :
  assert property (@(posedge clk) disable iff (!rst_n) !cand_vld_q || (int'(cand_age_q) <= DEPTH));
  // the earliest entry leaves, in the cycle after local time reaches it, and only then
  a_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rel_vld_o == head_due_q) && (!rel_vld_o || (rel_o == head_q)));
  a_release_due :
  assert property (@(posedge clk) disable iff (!rst_n) !rel_vld_o || (rel_late >= 0));
  a_release_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(rel_vld_o && last_rel_vld_q) || (rel_step >= 0));
  // watch leaves once, by release, or by losing to a PCF of its channel and type
  a_watch_release_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(rel_vld_o && (rel_o == watch)) || (watch_accepted_q && !watch_released_q));
  a_watch_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      !watch_expect_q || watch_in_queue || watch_in_cand || (rel_vld_o && (rel_o == watch))
      || watch_beaten_q);

  // ---------------------------------------------------------------- induction lemmas
  // Queue shape, the age of the candidate and where entries lie against local time.
  l_shape :
  assert property (@(posedge clk) disable iff (!rst_n) compact && keys_ok);
  l_watch :
  assert property (@(posedge clk) disable iff (!rst_n)
      watch_copies_ok && (!watch_released_q || watch_accepted_q)
      && (!(watch_in_queue || watch_in_cand) || (watch_accepted_q && !watch_released_q))
      && (!(rel_vld_o && (rel_o == watch))
          || (!watch_in_queue && !watch_in_cand && watch_accepted_q && !watch_released_q)));
  l_cand_age :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cand_vld_q || ((int'(cand_age_q) + count) <= DEPTH));
  l_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      (int'(last_grant_q) < NUM_CH) && (int'(rr_q) == (int'(last_grant_q) + 1) % NUM_CH));
  l_cand_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cand_vld_q || ((cand_ahead >= sdiff_t'(MARGIN - STEP_MAX * (int'(cand_age_q) + 1)))
                      && (cand_ahead <= QUARTER)));
  l_queue_time :
  assert property (@(posedge clk) disable iff (!rst_n) queue_timing_ok);
  l_after_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(last_rel_vld_q || rel_vld_o) || after_last);
  l_time_step :
  assert property (@(posedge clk) disable iff (!rst_n) (now_i - now_prev_q) <= km_ns_t'(STEP_MAX));
  l_rel_late :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rel_vld_o || (rel_late <= sdiff_t'(DEPTH * STEP_MAX)));
  l_last_rel :
  assert property (@(posedge clk) disable iff (!rst_n)
      !last_rel_vld_q || ((since_last >= 0) && (since_last <= EXPIRE + sdiff_t'(STEP_MAX))));

  // ---------------------------------------------------------------- covers
  // Releases need MARGIN / STEP_MAX cycles of waiting, too deep for the cover run; the random
  // run counts them instead.
  c_full :
  cover property (@(posedge clk) rst_n && (vld_q == '1));
  c_replaced :
  cover property (@(posedge clk) rst_n && watch_expect_q && watch_beaten_q && !watch_in_queue
      && !watch_in_cand && (watch.pcf_type == PCF_IN));

endmodule
