/* Transmit-side checks beside the scoreboard: per-VL RC jitter against the end-system bound,
 * arbitration priority and same-pass tie order, PAUSE holding BE per channel, shuffle lateness
 * and BE replicas the block may drop when it counts them. */
#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "km_tb.h"

#define TB_JITTER_FIXED_NS 40000.0  /* technological jitter term of the end-system bound */
#define TB_JITTER_CAP_NS 500000.0
#define TB_TIE_EDGE_NS 8.0          /* eligibilities this close to a pass start are not judged */
#define TB_BACKLOG_MIN_FRAMES 40
#define TB_BACKLOG_NS 13000.0       /* one maximum frame at 1 Gbit/s and some */

static tb_txchk_t *const chk = &tb.txchk;

static double byte_ns(int rate) { return (double)kmm_byte_time_ps(rate) / 1000.0; }

/* Reaction latencies from the documented pipelines (units/mac.rst, PAUSE and priority reaction).
 * A lower frame decided just before the block could see the reason to hold it is the frame in
 * progress: it may still reach the pins behind the tail of the frame before it. */
#define TB_CORE_NS 2.0
static const double phy_cycle_ns[KMM_NUM_RATE] = {6.4, 8.0, 40.0};
static const double rx_sfd_lat_ns[KMM_NUM_RATE] = {11.0, 13.0, 85.0};
/* bytes between the scheduler's stream and the pins once the stream is idle: MAC skid (2 beats),
 * chunk register, packer (2 words), word register, PHY FIFO (XGMII 8 words; GMII/MII 8 bytes and
 * a gearbox word), adapter output, then the FCS and the IFG */
static const int tail_bytes[KMM_NUM_RATE] = {16 + 8 + 16 + 8 + 64 + 8 + 4 + 12,
                                             16 + 8 + 16 + 8 + 8 + 8 + 1 + 4 + 12,
                                             16 + 8 + 16 + 8 + 8 + 8 + 1 + 4 + 12};
#define TB_LANE_PAD_BYTES 7

/* decision to start of frame at the pins: behind the tail of the frame before, or from an idle
 * line (buffer read 48 ns, MAC 3 cycles, PHY path 2.5 PHY cycles + 1 ns), plus the lane pad */
static double decide_to_sof_ns(int rate) {
  double behind = tail_bytes[rate] * byte_ns(rate);
  double idle = 48.0 + 3 * TB_CORE_NS + 2.5 * phy_cycle_ns[rate] + 1.0;
  return fmax(behind, idle) + TB_LANE_PAD_BYTES * byte_ns(rate);
}

/* PAUSE's last byte at the receive pins to the last BE decision the scheduler can still make:
 * PHY receive path (SFD latency and the end one PHY cycle later, a word more for /S/ on lane 4
 * at 10G), km_rx_mac's PAUSE pulse 4 cycles after /T/, timer load, paused register, decision. */
static double pause_react_ns(int rate) {
  double phy = rx_sfd_lat_ns[rate] + phy_cycle_ns[rate] + (rate == KMM_RATE_10G ? 6.4 : 0.0);
  return phy + (4 + 1 + 1) * TB_CORE_NS;
}

static double tb_txchk_hold_slack(int rate) { return pause_react_ns(rate) + decide_to_sof_ns(rate); }

/* RC eligibility to the last decision that may still pass the frame over: host writer decision
 * and shaper enqueue (20 cycles), one sweep period (the head is judged at its VL's visit), the
 * sweep's four stages, the output FIFO (4 releases, 2 cycles each), the 6-cycle settle and the
 * decision cycle. */
static double tb_txchk_prio_slack(int rate) {
  double sweep = 2.0 * tb.cfg.num_vl * TB_CORE_NS;
  return (20 + 4 + 8 + 6 + 1) * TB_CORE_NS + sweep + decide_to_sof_ns(rate);
}

void tb_txchk_init(void) {
  const kmm_cfg_t *c = &tb.cfg;
  if (chk->tie_check && !chk->sent) chk->sent = (tb_sent_t *)calloc(TB_MAX_SENT, sizeof(tb_sent_t));
  if (!chk->jitter_bound) return;
  double worst = 0.0;
  for (int ch = 0; ch < c->num_ch; ch++) {
    double sum = 0.0;
    for (int v = 0; v < c->num_vl; v++) {
      const kmm_vl_t *e = &c->vl[v];
      if (e->valid && e->tx_en && (e->mask >> ch & 1))
        sum += (20.0 + e->mfs) * byte_ns(c->rate[ch]);
    }
    chk->bound[ch] = fmin(TB_JITTER_FIXED_NS + sum, TB_JITTER_CAP_NS);
    worst = fmax(worst, chk->bound[ch]);
    printf("tb: RC jitter bound ch%d = %.2f us\n", ch, chk->bound[ch] / 1000.0);
  }
  tb.es.rc_jitter_max = (uint64_t)ceil(worst);  // the per-VL check below is the tighter one
}

/* A higher RC level with a frame eligible well before this start was passed over. */
static void prio_check(int ch, int level, double sof, const kmm_frame_t *f) {
  const kmm_cfg_t *c = &tb.es.cfg;
  for (int v = 0; v < c->num_vl; v++) {
    const kmm_vl_t *e = &c->vl[v];
    if (!e->valid || e->cls != KMM_CLS_RC || e->prio >= level) continue;
    const kmm_txexp_t *h = tb.es.rc_exp[ch][v].head;
    if (h && (double)h->t_min + tb_txchk_prio_slack(c->rate[ch]) < sof) {
      chk->prio_viol++;
      tb_error("priority: ch%d level %d frame (len %d) started at %.1f ns while RC VL %d (prio %d) "
               "was eligible since %llu ns", ch, level, f->len, sof, v, e->prio,
               (unsigned long long)h->t_min);
    }
  }
}

/* the frame whose destination is on the pins at that rate is BE: no VL, no PAUSE */
static int be_dest(int ch, int rate) {
  uint64_t dest = 0;
  for (int i = 0; i < 6; i++) dest = dest << 8 | tb.txbuf[ch][rate][i];
  return (uint32_t)(dest >> 16) != tb.es.cfg.ct_marker && dest != 0x0180C2000001ull;
}

/* opt pause_rate_case: at each rate boundary of the model, the channels with an old-rate VL (TT)
 * frame still on the pins; a BE frame that is then the first at the new rate was decided
 * behind it. */
static void rate_case_swap(void) {
  const kmm_es_t *es = &tb.es;
  if (!es->old_valid || (double)es->switch_t == chk->swap_t || tb.now_dut < (double)es->switch_t)
    return;
  chk->swap_t = (double)es->switch_t;
  for (int ch = 0; ch < es->cfg.num_ch; ch++) {
    int old = es->old_cfg->rate[ch];
    chk->behind_old[ch] = old != es->cfg.rate[ch] && tb.quiet.tx_on[ch][old] && !be_dest(ch, old);
    chk->first_new_seen[ch] = 0;
    chk->first_new_be[ch] = 0;
  }
}

static void rate_case_sof(int ch, int rate) {
  if (!chk->behind_old[ch] || chk->first_new_seen[ch] || rate != tb.es.cfg.rate[ch] ||
      tb.now_dut <= chk->swap_t)
    return;
  chk->first_new_seen[ch] = 1;
  chk->first_new_be[ch] = be_dest(ch, rate);
}

/* that BE frame, judged at its end: the case is met when it started inside a hold whose PAUSE
 * ended after the swap */
static void rate_case_be(int ch, double sof) {
  chk->first_new_be[ch] = 0;
  for (int i = 0; i < chk->npause[ch]; i++) {
    const tb_pause_t *p = &chk->pause[ch][i];
    if (p->start <= chk->swap_t || sof <= p->start || sof >= p->end) continue;
    chk->rate_case_n++;
    chk->rate_case_worst = fmax(chk->rate_case_worst, sof - p->start);
    printf("tb: ch%d: BE frame behind the old-rate frame across the swap at %.0f ns started "
           "%.1f ns into PAUSE %d\n", ch, chk->swap_t, sof - p->start, i);
  }
}

static void pause_be_start(int ch, double sof) {
  const kmm_cfg_t *c = &tb.es.cfg;
  double hold_slack = tb_txchk_hold_slack(c->rate[ch]);
  if (chk->first_new_be[ch] && sof > chk->swap_t) rate_case_be(ch, sof);
  for (int o = 0; o < c->num_ch; o++)
    for (int i = 0; i < chk->npause[o]; i++) {
      tb_pause_t *p = &chk->pause[o][i];
      if (o != ch) {
        if (sof > p->start && sof < p->end) p->other_be++;
        continue;
      }
      if (sof > p->start && sof < p->end && sof - p->start > p->last_in) {
        p->last_in = sof - p->start;
        p->last_slack = hold_slack;  // a commit may have changed the rate since the PAUSE
      }
      if (sof > p->start + hold_slack && sof < p->end)
        tb_error("PAUSE: BE frame started on ch%d at %.1f ns, %.1f ns into a hold that ends at "
                 "%.1f ns (the frame in progress may start up to %.1f ns in)", ch, sof,
                 sof - p->start, p->end, hold_slack);
      if (sof > p->start + hold_slack && p->first_be == 0.0) {
        p->first_be = sof;
        // printed now: a run stopped later by an assertion still reports it; a sweep prints
        // one line per PAUSE at the end instead
        if (!chk->pause_sweep)
          printf("MEASURED run_%s pause_hold_ch%d_%d = %.2f us (target %.2f us, quanta x 512 "
                 "bit times), %llu BE frames on the other channel meanwhile\n", tb.test, ch, i,
                 (sof - p->start) / 1000.0, (p->end - p->start) / 1000.0,
                 (unsigned long long)p->other_be);
        const kmm_txexp_t *h = tb.es.be_exp[ch].head;
        // a frame that was already waiting must start soon after the hold ends; higher
        // classes on the line may go first, hence the case's release slack
        if (h && (double)h->t_min < p->end && sof > p->end + chk->pause_slack)
          tb_error("PAUSE: ch%d held BE until %.1f ns, %.1f ns past the end of its quanta", ch, sof,
                   sof - p->end);
      }
    }
}

void tb_txchk_be(int ch, double sof, const kmm_frame_t *f) {
  if (chk->pause_check) pause_be_start(ch, sof);
  if (chk->prio_check) prio_check(ch, 4, sof, f);
}

void tb_txchk_rc(int ch, int vl, const kmm_txexp_t *e, double sof, const kmm_frame_t *f) {
  const kmm_cfg_t *c = &tb.es.cfg;
  double jit = sof - (double)e->t_min;
  if (jit > chk->jit_max[vl]) chk->jit_max[vl] = jit;
  if (chk->jit_n[vl] >= (uint64_t)chk->jit_cap[vl]) {
    chk->jit_cap[vl] = chk->jit_cap[vl] ? 2 * chk->jit_cap[vl] : 256;
    chk->jit_seq[vl] =
        (double *)realloc(chk->jit_seq[vl], (size_t)chk->jit_cap[vl] * sizeof(double));
  }
  chk->jit_seq[vl][chk->jit_n[vl]] = jit;
  chk->jit_n[vl]++;
  if (chk->jitter_bound && jit > chk->bound[ch])
    tb_error("RC VL %d on ch%d started %.2f us after eligibility, bound %.2f us", vl, ch,
             jit / 1000.0, chk->bound[ch] / 1000.0);
  if (chk->prio_check) prio_check(ch, c->vl[vl].prio, sof, f);
  if (chk->tie_check && chk->nsent < TB_MAX_SENT) {
    tb_sent_t *s = &chk->sent[chk->nsent++];
    s->ch = ch;
    s->level = c->vl[vl].prio;
    s->vl = vl;
    s->elig = (double)e->t_min;
    s->sof = sof;
  }
}

/* Lateness allowed for a TT frame of a SHUFFLE entry: the longest lower frame on the line. */
int tb_txchk_tt_shuffle_ok(int ch, int vl, uint64_t dispatch, double d, int rate) {
  const kmm_es_t *es = &tb.es;
  const kmm_cfg_t *c = &es->cfg;
  uint64_t off = (dispatch - es->cc_origin) % kmm_cc_dur(es);
  for (int i = 0; i < c->disp_n[ch]; i++) {
    if (c->disp[ch][i].vl != vl || c->disp[ch][i].offset != off) continue;
    if (c->disp[ch][i].mode != KMM_TTM_SHUFFLE) return 0;
    double late = (double)kmm_wire_ns(rate, KMM_MAX_FRAME) + tb.tol_tt[rate];
    chk->shuffle_n++;
    if (d > chk->shuffle_late_max) chk->shuffle_late_max = d;
    if (d > tb.tol_tt[rate]) chk->shuffle_late_n++;
    chk->shuffle_late_ok = late;
    return d >= -tb.tol_tt[rate] && d <= late;
  }
  return 0;
}

int tb_txchk_be_may_drop(int ch, const kmm_txexp_t *m) {
  if (!chk->be_drop || chk->be_drop == 3 || m->f.len < chk->be_drop_len) return 0;
  if (chk->be_dropped[ch]++ < 20)
    printf("tb: ch%d: BE replica of %d bytes admitted at %llu ns not sent\n", ch, m->f.len,
           (unsigned long long)m->t_min);
  return 1;
}

void tb_txchk_pause_rx(int ch, int rate, const kmm_frame_t *f, double sfd_dut) {
  if (!chk->pause_check || chk->npause[ch] >= TB_MAX_PAUSE || f->len < 18) return;
  int quanta = f->b[16] << 8 | f->b[17];
  tb_pause_t *p = &chk->pause[ch][chk->npause[ch]++];
  p->start = sfd_dut + byte_ns(rate) * (1 + f->len);  // the frame's last byte at the pins
  p->end = p->start + quanta * 512.0 * byte_ns(rate) / 8.0;
  p->first_be = 0.0;
  p->other_be = 0;
  p->last_in = -1.0;
  printf("tb: PAUSE on ch%d, %d quanta: BE held from %.0f to %.0f ns, a frame in progress may "
         "start up to %.1f ns in\n", ch, quanta, p->start, p->end, tb_txchk_hold_slack(rate));
}

void tb_txchk_be_dropped(void) {
  kmm_es_t *es = &tb.es;
  if (chk->be_drop == 3) {  // the model counted its own drops; settle the open pushes
    for (int ch = 0; ch < es->cfg.num_ch; ch++) {
      printf("tb: ch%d: model BE queue: q_drop %llu, hol_drop %llu, %llu pushes at the limit "
             "while the frame on the line was being released (either way)\n", ch,
             (unsigned long long)es->pc[ch][KMM_PC_Q_DROP],
             (unsigned long long)es->pc[ch][KMM_PC_HOL_DROP], (unsigned long long)es->be_either[ch]);
      kmm_txq_t keep = {NULL, NULL, 0};
      kmm_txexp_t *m;
      while ((m = kmm_txq_pop(&es->be_exp[ch])) != NULL) {
        if (m->may_miss) {
          es->pc[ch][KMM_PC_Q_DROP]++;
          free(m);
        } else {
          kmm_txq_push(&keep, m);
        }
      }
      es->be_exp[ch] = keep;
    }
    return;
  }
  if (!chk->be_drop) return;
  for (int ch = 0; ch < es->cfg.num_ch; ch++) {
    kmm_txq_t keep = {NULL, NULL, 0};
    kmm_txexp_t *m;
    while ((m = kmm_txq_pop(&es->be_exp[ch])) != NULL) {
      if (tb_txchk_be_may_drop(ch, m)) free(m);
      else kmm_txq_push(&keep, m);
    }
    es->be_exp[ch] = keep;
    es->pc[ch][chk->be_drop == 2 ? KMM_PC_HOL_DROP : KMM_PC_Q_DROP] += chk->be_dropped[ch];
    printf("tb: ch%d: %llu BE replicas not sent, expected in %s\n", ch,
           (unsigned long long)chk->be_dropped[ch], chk->be_drop == 2 ? "hol_drop" : "q_drop");
  }
}

/* opt be_drop 3: the model follows the BE queue of each channel, with the reference limit at the
 * push and the HOL timeout at the head, instead of letting missing replicas go free. */
#define TB_HOL_SLACK_NS 2000u  /* the block's head timer starts at its decision, before the pins */

void tb_txchk_poll(void) {
  kmm_es_t *es = &tb.es;
  if (chk->pause_rate_case) rate_case_swap();
  es->be_queue_rules = chk->be_drop == 3;
  if (!es->be_queue_rules) return;
  es->be_hol_slack = TB_HOL_SLACK_NS;
  for (int ch = 0; ch < es->cfg.num_ch; ch++)  // done to the end at the pins: the MAC and PHY tail
    es->be_pop_lead[ch] = (uint64_t)ceil(decide_to_sof_ns(es->cfg.rate[ch])) + 20;
  kmm_es_be_hol(es, (uint64_t)tb.now_dut);
}

/* the BE frame at the pins was its queue's head: the next head's timer runs from its start */
void tb_txchk_be_taken(int ch, double sof) {
  if (tb.es.be_queue_rules) kmm_es_be_left(&tb.es, ch, (uint64_t)sof);
}

/* a BE frame starting on the pins is its queue's head; its timer has stopped */
void tb_txchk_sof(int ch, int rate) {
  kmm_es_t *es = &tb.es;
  if (chk->pause_rate_case) rate_case_sof(ch, rate);
  if (!es->be_queue_rules || !es->be_exp[ch].head) return;
  if (be_dest(ch, rate)) {
    kmm_txexp_t *h = es->be_exp[ch].head;
    h->on_wire = 1;
    h->t_end = (uint64_t)(tb.now_dut + (8 + h->f.len) * byte_ns(rate));
  }
}

/* Host sending at BAG builds no backlog [T3]: the least delay after eligibility does not grow
 * from the first quarter of a VL's frames to the last. */
static void backlog_final(const char *target, int v) {
  uint64_t n = chk->jit_n[v], q = n / 4;
  if (n < TB_BACKLOG_MIN_FRAMES) return;
  double first = 1e18, last = 1e18;
  for (uint64_t i = 0; i < q; i++) {
    first = fmin(first, chk->jit_seq[v][i]);
    last = fmin(last, chk->jit_seq[v][n - 1 - i]);
  }
  printf("MEASURED %s rc_backlog_growth_vl%d = %.2f us (target below %.1f us) least delay after "
         "eligibility, last quarter against first\n", target, v, (last - first) / 1000.0,
         TB_BACKLOG_NS / 1000.0);
  if (last - first > TB_BACKLOG_NS)
    tb_error("RC VL %d: delay after eligibility grew by %.2f us while the host sent at BAG", v,
             (last - first) / 1000.0);
}

/* Frames of one level on one channel leave in (pass, VL index) order for some phase of the
 * sweep, the pass being the first one that starts at or after the eligibility [T10]. */
static void tie_final(const char *target) {
  double pass = (double)chk->tie_check;
  uint64_t best = UINT64_MAX, best_ties = 0;
  double best_phase = 0.0;
  for (double phase = 0.0; phase < pass; phase += 1.0) {
    uint64_t viol = 0, ties = 0;
    for (int ch = 0; ch < tb.cfg.num_ch; ch++)
      for (int level = 0; level < 4; level++) {
        int have = 0;
        int64_t last_k = 0;
        int last_vl = 0;
        double last_elig = 0.0;
        for (int i = 0; i < chk->nsent; i++) {
          const tb_sent_t *s = &chk->sent[i];
          if (s->ch != ch || s->level != level) continue;
          double pos = fmod(s->elig - phase + 1e9 * pass, pass);
          if (pos < TB_TIE_EDGE_NS || pos > pass - TB_TIE_EDGE_NS) continue;
          int64_t k = (int64_t)ceil((s->elig - phase) / pass);
          if (have) {
            if (k < last_k || (k == last_k && s->vl < last_vl)) viol++;
            else if (k == last_k && s->elig < last_elig) ties++;  // index order beat arrival order
          }
          have = 1;
          last_k = k;
          last_vl = s->vl;
          last_elig = s->elig;
        }
      }
    if (viol < best) {
      best = viol;
      best_ties = ties;
      best_phase = phase;
    }
  }
  printf("MEASURED %s rc_tie_order_violations = %llu frames (target 0) over %d RC frames, best "
         "sweep phase %.0f ns, %llu same-pass ties with a lower VL index arriving later\n",
         target, (unsigned long long)best, chk->nsent, best_phase, (unsigned long long)best_ties);
  if (best) tb_error("RC frames of one level left out of (pass, VL index) order: %llu", best);
  if (!best_ties) tb_error("tie check exercised no same-pass tie against arrival order");
}

void tb_txchk_final(void) {
  char target[96];
  snprintf(target, sizeof(target), "run_%s", tb.test);
  const kmm_cfg_t *c = &tb.cfg;
  if (chk->jitter_bound)
    for (int v = 0; v < c->num_vl; v++) {
      if (!c->vl[v].valid || c->vl[v].cls != KMM_CLS_RC || !c->vl[v].tx_en) continue;
      double bound = TB_JITTER_CAP_NS;
      for (int ch = 0; ch < c->num_ch; ch++)
        if (c->vl[v].mask >> ch & 1) bound = fmin(bound, chk->bound[ch]);
      if (chk->jit_n[v] == 0) {
        tb_error("RC VL %d: no frame measured", v);
        continue;
      }
      printf("MEASURED %s rc_jitter_vl%d = %.2f us (target %.2f us) over %llu frames, BAG %u us, "
             "MFS %d\n", target, v, chk->jit_max[v] / 1000.0, bound / 1000.0,
             (unsigned long long)chk->jit_n[v], c->vl[v].bag / 1000, c->vl[v].mfs);
      backlog_final(target, v);
    }
  if (chk->prio_check)
    printf("MEASURED %s priority_inversions = %llu frames (target 0), slack %.1f ns on ch0\n",
           target, (unsigned long long)chk->prio_viol, tb_txchk_prio_slack(c->rate[0]));
  if (chk->tie_check) tie_final(target);
  if (chk->pause_check) {
    int n = 0, in_progress = 0;
    double worst = -1.0, worst_slack = 0.0;
    for (int ch = 0; ch < c->num_ch; ch++)
      for (int i = 0; i < chk->npause[ch]; i++, n++) {
        const tb_pause_t *p = &chk->pause[ch][i];
        if (p->last_in >= 0.0) in_progress++;
        if (chk->pause_sweep)
          printf("tb: PAUSE %d on ch%d ended at %.0f ns: last BE start in the hold %+.1f ns, first "
                 "after it %+.1f ns\n", i, ch, p->start, p->last_in, p->first_be - p->start);
        if (p->last_in > worst) {
          worst = p->last_in;
          worst_slack = p->last_slack;
        }
        if (p->first_be == 0.0) {
          tb_error("PAUSE %d on ch%d: no BE frame after the hold", i, ch);
          continue;
        }
        if (c->num_ch > 1 && p->other_be == 0 && !chk->pause_sweep)
          tb_error("PAUSE %d on ch%d: BE on the other channel starved during the hold", i, ch);
      }
    if (n == 0) tb_error("pause check: no PAUSE frame was received");
    if (chk->pause_sweep) {
      // the start errors above judge each frame; this is the sweep's worst case
      printf("MEASURED %s pause_last_be_start = %.1f ns (target %.1f ns) after the PAUSE end at "
             "the receive pins, worst of %d PAUSEs, %d with a frame in progress\n", target, worst,
             worst_slack, n, in_progress);
      if (in_progress == 0)
        tb_error("pause sweep: no BE frame started inside a hold: the stimulus misses its case");
    }
    if (chk->pause_rate_case) {
      printf("tb: pause rate case: %d BE frames decided behind an old-rate TT frame across a swap "
             "started inside a hold that ended after it, latest %.1f ns after the PAUSE end\n",
             chk->rate_case_n, chk->rate_case_n ? chk->rate_case_worst : 0.0);
      if (chk->rate_case_n == 0)
        tb_error("pause_rate_case: no BE frame decided behind an old-rate TT frame across a swap "
                 "started inside a hold that ended after the swap: the stimulus misses its case");
    }
  }
  if (chk->shuffle_n)
    printf("MEASURED %s tt_shuffle_late_max = %.1f ns (allowed %.1f ns, one maximum frame) over "
           "%llu TT frames, %llu behind a lower frame\n", target, chk->shuffle_late_max,
           chk->shuffle_late_ok, (unsigned long long)chk->shuffle_n,
           (unsigned long long)chk->shuffle_late_n);
  for (int ch = 0; ch < c->num_ch; ch++) {
    if (!(chk->expect_abort >> ch & 1)) continue;
    printf("tb: ch%d: %llu lower frames cut for preemption\n", ch,
           (unsigned long long)tb.tx_aborted[ch]);
    if (tb.tx_aborted[ch] == 0) tb_error("ch%d: preemption never cut a lower frame", ch);
  }
}
