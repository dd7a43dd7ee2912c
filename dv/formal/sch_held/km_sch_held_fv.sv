// Properties of km_sch_held, shared by the SymbiYosys proof and the Verilator random run.
// Written from the scheduler spec: sorted by dispatch time, TT first on equal times, count within
// capacity, no entry lost or duplicated; one cycle behind the list the earliest RESERVE and PREEMPT
// free-by times and the earliest dispatch over the held TT entries, and the PCF entries.
module km_sch_held_fv
  import km_pkg::*;
  import km_sch_pkg::*;
#(
    parameter  int HELD_N = 4,
    localparam int CNT_W  = $clog2(HELD_N + 1)
) (
    input logic clk,
    input logic rst_n,
    input tcmp_t win_base,  // dispatch and free-by times lie in [win_base, win_base + half range)
    input held_t watch,  // any fixed entry value: its copies are counted
    input logic ins_vld_i,
    input held_t ins_i,
    input logic pop_i,
    input logic [CNT_W-1:0] cnt_o,
    input logic head_vld_o,
    input held_t head_o,
    input logic g_res_vld_o,
    input tcmp_t g_res_t_o,
    input logic g_pre_vld_o,
    input tcmp_t g_pre_t_o,
    input logic g_all_vld_o,
    input tcmp_t g_all_t_o,
    input logic [HELD_N-1:0] pcf_vld_o,
    input tcmp_t [HELD_N-1:0] pcf_t_o,
    // list state
    input held_t [HELD_N-1:0] ent_q,
    input logic [HELD_N-1:0] vld_q
);

  localparam tcmp_t HALF_RANGE = tcmp_t'(1) << (TCMP_W - 1);

  // Wrap-safe compares are only meaningful inside half the range: order on the offset from the
  // window base instead, so the reference order is plain and independent of the design's.
  function automatic tcmp_t offset(tcmp_t t);
    return t - win_base;
  endfunction

  // a leaves no later than b: earlier dispatch time, or the same time unless a is a PCF slot
  // and b a TT frame
  function automatic logic not_after(held_t a, held_t b);
    return (offset(a.t) < offset(b.t)) || ((a.t == b.t) && (!a.is_pcf || b.is_pcf));
  endfunction

  // Every TT entry carries the free-by time of the next RESERVE and of the next PREEMPT entry,
  // whatever its own mode; a PCF slot is no dispatch entry and carries none.
  function automatic logic res_guard(held_t a);
    return !a.is_pcf && a.res.vld;
  endfunction

  function automatic logic pre_guard(held_t a);
    return !a.is_pcf && a.pre.vld;
  endfunction

  // Free-by times rise along a table (sched spec): of two TT entries, the one staged first (the
  // earlier dispatch, or the same dispatch staged before) has the earlier or equal free-by time.
  // Only entries that both carry the kind are ordered: a table without it may precede a commit.
  // Free-by times are compared on their difference: inside the window (l_window, m_window) its
  // sign orders them as the offsets do, and the solver needs one subtraction, not three.
  function automatic logic no_later(tcmp_t a, tcmp_t b);
    tcmp_t diff;
    diff = b - a;
    return !diff[TCMP_W-1];
  endfunction

  function automatic logic res_le(held_t a, held_t b);
    return no_later(a.res.t, b.res.t);
  endfunction

  function automatic logic pre_le(held_t a, held_t b);
    return no_later(a.pre.t, b.pre.t);
  endfunction

  function automatic logic res_rises(held_t first, held_t later);
    return !res_guard(first) || !res_guard(later) || res_le(first, later);
  endfunction

  function automatic logic pre_rises(held_t first, held_t later);
    return !pre_guard(first) || !pre_guard(later) || pre_le(first, later);
  endfunction

  // the insert keeps free-by times rising against every held entry
  function automatic logic ins_rises(held_t ins, held_t [HELD_N-1:0] ent, logic [HELD_N-1:0] vld);
    for (int i = 0; i < HELD_N; i++) begin
      if (vld[i] && (offset(ent[i].t) <= offset(ins.t))) begin
        if (!res_rises(ent[i], ins) || !pre_rises(ent[i], ins)) return 1'b0;
      end else if (vld[i]) begin
        if (!res_rises(ins, ent[i]) || !pre_rises(ins, ent[i])) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic t_in_window(held_t a);
    return offset(a.t) < HALF_RANGE;
  endfunction

  function automatic logic free_by_in_window(held_t a);
    return (!res_guard(a) || (offset(a.res.t) < HALF_RANGE))
        && (!pre_guard(a) || (offset(a.pre.t) < HALF_RANGE));
  endfunction

  function automatic logic [HELD_N-1:0][TCMP_W-1:0] expand(logic [HELD_N-1:0] v);
    for (int i = 0; i < HELD_N; i++) expand[i] = v[i] ? '1 : '0;
  endfunction

  // ---------------------------------------------------------------- reference state
  logic  [ CNT_W-1:0] ref_cnt_q;  // inserts minus pops
  logic  [ CNT_W-1:0] watch_cnt_q;  // copies of watch inserted minus popped
  logic  [ CNT_W-1:0] watch_held;  // copies of watch in the list
  logic               exp_res_vld_q;
  logic               exp_pre_vld_q;
  logic               exp_all_vld_q;
  tcmp_t              exp_res_t_q;
  tcmp_t              exp_pre_t_q;
  tcmp_t              exp_all_t_q;
  logic  [HELD_N-1:0] exp_pcf_vld_q;
  tcmp_t [HELD_N-1:0] exp_pcf_t_q;
  logic               sorted;
  logic               head_first;
  logic               compact;
  logic               in_window;
  logic               free_by_window;
  logic               rising;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_cnt_q   <= '0;
      watch_cnt_q <= '0;
    end else begin
      ref_cnt_q <= ref_cnt_q + CNT_W'(ins_vld_i) - CNT_W'(pop_i);
      watch_cnt_q <= watch_cnt_q + CNT_W'(ins_vld_i && (ins_i == watch))
          - CNT_W'(pop_i && (head_o == watch));
    end
  end

  always_comb begin
    watch_held = '0;
    sorted = 1'b1;
    head_first = 1'b1;
    compact = 1'b1;
    in_window = 1'b1;
    free_by_window = 1'b1;
    rising = 1'b1;
    for (int i = 0; i < HELD_N; i++) begin
      for (int j = i + 1; j < HELD_N; j++) begin
        if (vld_q[i] && vld_q[j] && (!res_rises(ent_q[i], ent_q[j])
            || !pre_rises(ent_q[i], ent_q[j]))) rising = 1'b0;
      end
      if (vld_q[i] && (ent_q[i] == watch)) watch_held = watch_held + 1'b1;
      if (vld_q[i] && !not_after(head_o, ent_q[i])) head_first = 1'b0;
      if (vld_q[i] != (i < int'(cnt_o))) compact = 1'b0;
      if (vld_q[i] && !t_in_window(ent_q[i])) in_window = 1'b0;
      if (vld_q[i] && !free_by_in_window(ent_q[i])) free_by_window = 1'b0;
      if (i + 1 < HELD_N) begin
        if (vld_q[(i+1)%HELD_N] && !not_after(ent_q[i], ent_q[(i+1)%HELD_N])) sorted = 1'b0;
      end
    end
  end

  // Earliest free-by time of each kind and earliest TT dispatch in this cycle's list; the outputs
  // show them a cycle later.
  logic  res_vld;
  logic  pre_vld;
  logic  all_vld;
  tcmp_t res_t;
  tcmp_t pre_t;
  tcmp_t all_t;
  guard_t first_res;  // free-by times of the earliest TT entry
  guard_t first_pre;
  logic res_not_first;  // the earliest TT entry carries no such time, a later one does (covered)
  logic pre_not_first;

  always_comb begin
    res_vld = 1'b0;
    pre_vld = 1'b0;
    all_vld = 1'b0;
    res_t   = '0;
    pre_t   = '0;
    all_t   = '0;
    first_res = '0;
    first_pre = '0;
    for (int i = 0; i < HELD_N; i++) begin
      tcmp_t t_off;
      logic  res_min;  // no other entry has an earlier free-by time, none before it the same
      logic  pre_min;
      t_off   = offset(ent_q[i].t);
      res_min = vld_q[i] && res_guard(ent_q[i]);
      pre_min = vld_q[i] && pre_guard(ent_q[i]);
      for (int j = 0; j < HELD_N; j++) begin
        if (vld_q[j] && res_guard(ent_q[j]) && (j > i) && !res_le(ent_q[i], ent_q[j]))
          res_min = 1'b0;
        if (vld_q[j] && res_guard(ent_q[j]) && (j < i) && res_le(ent_q[j], ent_q[i]))
          res_min = 1'b0;
        if (vld_q[j] && pre_guard(ent_q[j]) && (j > i) && !pre_le(ent_q[i], ent_q[j]))
          pre_min = 1'b0;
        if (vld_q[j] && pre_guard(ent_q[j]) && (j < i) && pre_le(ent_q[j], ent_q[i]))
          pre_min = 1'b0;
      end
      if (res_min) begin
        res_vld = 1'b1;
        res_t   = ent_q[i].res.t;
      end
      if (pre_min) begin
        pre_vld = 1'b1;
        pre_t   = ent_q[i].pre.t;
      end
      if (vld_q[i] && !ent_q[i].is_pcf && (!all_vld || (t_off < offset(all_t)))) begin
        all_vld   = 1'b1;
        all_t     = ent_q[i].t;
        first_res = ent_q[i].res;
        first_pre = ent_q[i].pre;
      end
    end
    res_not_first = res_vld && (!first_res.vld || (first_res.t != res_t));
    pre_not_first = pre_vld && (!first_pre.vld || (first_pre.t != pre_t));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exp_res_vld_q <= 1'b0;
      exp_pre_vld_q <= 1'b0;
      exp_all_vld_q <= 1'b0;
      exp_res_t_q   <= '0;
      exp_pre_t_q   <= '0;
      exp_all_t_q   <= '0;
      exp_pcf_vld_q <= '0;
      exp_pcf_t_q   <= '0;
    end else begin
      exp_res_vld_q <= res_vld;
      exp_pre_vld_q <= pre_vld;
      exp_all_vld_q <= all_vld;
      exp_res_t_q   <= res_t;
      exp_pre_t_q   <= pre_t;
      exp_all_t_q   <= all_t;
      for (int i = 0; i < HELD_N; i++) begin
        exp_pcf_vld_q[i] <= vld_q[i] && ent_q[i].is_pcf;
        exp_pcf_t_q[i]   <= ent_q[i].t;
      end
    end
  end

  // ---------------------------------------------------------------- environment
  // The scheduler keeps room for every insert and pops only a held head (sched spec, staging).
  m_window :
  assume property (@(posedge clk) disable iff (!rst_n) !ins_vld_i || t_in_window(ins_i));
  m_window_free :
  assume property (@(posedge clk) disable iff (!rst_n) !ins_vld_i || free_by_in_window(ins_i));
  m_rise :
  assume property (@(posedge clk) disable iff (!rst_n)
      !ins_vld_i || ins_rises(ins_i, ent_q, vld_q));
  m_room :
  assume property (@(posedge clk) disable iff (!rst_n)
      !ins_vld_i || (int'(cnt_o) < HELD_N) || pop_i);
  m_pop :
  assume property (@(posedge clk) disable iff (!rst_n) !pop_i || head_vld_o);

  // ---------------------------------------------------------------- properties
  a_sorted :
  assert property (@(posedge clk) disable iff (!rst_n) sorted);
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_o == ref_cnt_q);
  a_capacity :
  assert property (@(posedge clk) disable iff (!rst_n) int'(cnt_o) <= HELD_N);
  a_head_vld :
  assert property (@(posedge clk) disable iff (!rst_n) head_vld_o == (cnt_o != '0));
  a_head_first :
  assert property (@(posedge clk) disable iff (!rst_n) !head_vld_o || head_first);
  a_no_loss_no_dup :
  assert property (@(posedge clk) disable iff (!rst_n) watch_held == watch_cnt_q);
  a_guard_res :
  assert property (@(posedge clk) disable iff (!rst_n)
      (g_res_vld_o == exp_res_vld_q) && (!exp_res_vld_q || (g_res_t_o == exp_res_t_q)));
  a_guard_pre :
  assert property (@(posedge clk) disable iff (!rst_n)
      (g_pre_vld_o == exp_pre_vld_q) && (!exp_pre_vld_q || (g_pre_t_o == exp_pre_t_q)));
  a_guard_all :
  assert property (@(posedge clk) disable iff (!rst_n)
      (g_all_vld_o == exp_all_vld_q) && (!exp_all_vld_q || (g_all_t_o == exp_all_t_q)));

  // a PCF entry's time is shown for the TT guards behind it; a non-PCF slot's time is don't-care
  a_pcf_list :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pcf_vld_o == exp_pcf_vld_q) && ((pcf_t_o & expand(
      pcf_vld_o
  )) == (exp_pcf_t_q & expand(
      exp_pcf_vld_q
  ))));

  // Induction lemmas: the valid slots are exactly the first cnt_o, and hold inserted times only
  // (dispatch and free-by).
  l_compact :
  assert property (@(posedge clk) disable iff (!rst_n) compact);
  l_window :
  assert property (@(posedge clk) disable iff (!rst_n) in_window);
  l_window_free :
  assert property (@(posedge clk) disable iff (!rst_n) free_by_window);
  l_rising :  // in list order, so a tie of two TT entries keeps the order they were staged in
  assert property (@(posedge clk) disable iff (!rst_n) rising);

  // ---------------------------------------------------------------- covers
  c_full :
  cover property (@(posedge clk) rst_n && (int'(cnt_o) == HELD_N));
  c_tie_pcf_first_in :
  cover property (@(posedge clk) rst_n && ins_vld_i && !ins_i.is_pcf && vld_q[0] && ent_q[0].is_pcf
      && (ent_q[0].t == ins_i.t));
  c_ins_pop_full :
  cover property (@(posedge clk) rst_n && ins_vld_i && pop_i && (int'(cnt_o) == HELD_N));
  c_res_not_first :
  cover property (@(posedge clk) rst_n && res_not_first);
  c_pre_not_first :
  cover property (@(posedge clk) rst_n && pre_not_first);
  c_pcf_free_by_first :  // a PCF slot's free-by fields, ignored, earlier than every guard
  cover property (@(posedge clk) rst_n && vld_q[0] && ent_q[0].is_pcf && ent_q[0].res.vld
      && ent_q[0].pre.vld && (!res_vld || (offset(ent_q[0].res.t) < offset(res_t)))
      && (!pre_vld || (offset(ent_q[0].pre.t) < offset(pre_t))) && (offset(
      ent_q[0].res.t
  ) < HALF_RANGE) && (offset(
      ent_q[0].pre.t
  ) < HALF_RANGE));
  c_watch_twice :
  cover property (@(posedge clk) rst_n && (watch_held == CNT_W'(2)));

endmodule
