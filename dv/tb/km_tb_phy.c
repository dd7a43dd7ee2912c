/* Top-level testbench: PHY clocks that stop and return (case option clk_stop), the frames a dead
 * clock may take, and a link partner that changes rate at a commit boundary behind its cable. */
#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "km_tb.h"

#ifdef __cplusplus
extern "C" {  // DPI entry points keep C linkage under Verilator's C++ build
#endif

#define TB_MAX_STOP 4
#define TB_CLK_ID_PHY 2           /* km_tb_top: then six per channel, xgmii/gmii/mii x tx/rx */
#define TB_ALIVE_NS 2000.0        /* a returned clock counts as running within this */
#define TB_TAIL_CYCLES 6.0        /* PHY cycles after the clock returns for the cut frame to end */

enum { TB_DIR_TX, TB_DIR_RX };

typedef struct {
  int ch, rate, dir;
  uint64_t stop_rel, start_rel;   /* ns from the first traffic cycle; start 0: never returns */
  int idle;                       /* the stop meets an idle line: no frame cut, none lost */
  int stopped, cut_seen, cut_open;
  double cut_sof, cut_end;
  uint64_t lost;                  /* expected frames the dead clock took */
  double lost_line_ns;            /* their line time (preamble, frame, IFG) at the stopped rate */
} tb_stop_t;

/* last start of frame sent from each transmit queue: TT ring, BE, RC per VL */
#define TB_QUEUES (2 + KMM_MAX_VL)
static double last_sent[KMM_MAX_CH][TB_QUEUES];

static int nstop;
static tb_stop_t stops[TB_MAX_STOP];
static int partner_rate;          /* opt partner_rate: the partner follows commits (step 3) */
static double ts_tol;             /* opt ts_tol: receive stamp tolerance, ns (0: per rate) */
static double open_sof[KMM_MAX_CH][KMM_NUM_RATE];
static int tx_open[KMM_MAX_CH][KMM_NUM_RATE];
static double stamp_err_max[KMM_NUM_RATE];
static uint64_t stamp_n[KMM_NUM_RATE], stale_rx;

static const double phy_ns[KMM_NUM_RATE] = {6.4, 8.0, 40.0};
static const char *const phy_name[KMM_NUM_RATE] = {"xgmii", "gmii", "mii"};

static double t_abs(uint64_t rel) { return (double)(tb.t0 + rel); }
static int running(void) { return tb.phase >= TB_P_RUN && tb.phase <= TB_P_DONE; }

static int rate_name(const char *s) {
  if (!strcmp(s, "xgmii")) return KMM_RATE_10G;
  if (!strcmp(s, "gmii")) return KMM_RATE_1G;
  if (!strcmp(s, "mii")) return KMM_RATE_100M;
  return -1;
}

int tb_phy_opt(const char *name, const char *line) {
  if (!strcmp(name, "partner_rate")) {
    partner_rate = atoi(line + strlen("opt partner_rate"));
    return 1;
  }
  if (!strcmp(name, "ts_tol")) {
    ts_tol = atof(line + strlen("opt ts_tol"));
    return 1;
  }
  if (strcmp(name, "clk_stop")) return 0;
  // opt clk_stop <ch> <mii|gmii|xgmii> <tx|rx> <t_stop> <t_start> [idle]
  char phy[16], dir[8], idle[8] = "";
  int ch;
  unsigned long long t_stop, t_start;
  int fields = sscanf(line, "%*s %*s %d %15s %7s %llu %llu %7s", &ch, phy, dir, &t_stop, &t_start,
                      idle);
  if (nstop >= TB_MAX_STOP || fields < 5 || (fields == 6 && strcmp(idle, "idle")) || ch < 0 ||
      ch >= tb.cfg.num_ch || rate_name(phy) < 0 || (t_start && t_start <= t_stop)) {
    tb_error("case: bad clk_stop option: %s", line);
    return 1;
  }
  int d = !strcmp(dir, "rx") ? TB_DIR_RX : TB_DIR_TX;
  for (int i = 0; i < nstop; i++)  // stops of one clock come in time order, each after a return
    if (stops[i].ch == ch && stops[i].rate == rate_name(phy) && stops[i].dir == d &&
        (!stops[i].start_rel || t_stop <= stops[i].start_rel)) {
      tb_error("case: clk_stop windows of one clock overlap or are out of order: %s", line);
      return 1;
    }
  tb_stop_t *s = &stops[nstop++];
  memset(s, 0, sizeof(*s));
  s->ch = ch;
  s->rate = rate_name(phy);
  s->dir = d;
  s->stop_rel = t_stop;
  s->start_rel = t_start;
  s->idle = fields == 6;
  if (t_start > tb.last_stim) tb.last_stim = t_start;
  return 1;
}

/* The stop of this clock that began last, by now (a clock may stop more than once). */
static tb_stop_t *stop_of(int ch, int rate, int dir) {
  tb_stop_t *last = NULL;
  for (int i = 0; i < nstop; i++) {
    tb_stop_t *s = &stops[i];
    if (s->ch != ch || s->rate != rate || s->dir != dir) continue;
    if (!last || (tb.now_dut >= t_abs(s->stop_rel) && s->stop_rel > last->stop_rel)) last = s;
  }
  return last;
}

static int clk_id(const tb_stop_t *s) { return TB_CLK_ID_PHY + 6 * s->ch + 2 * s->rate + s->dir; }

/* ---------------------------------------------------------------- clocks */
int km_tb_clk_gated(int id) {
  for (int i = 0; i < nstop; i++)
    if (clk_id(&stops[i]) == id) return 1;
  return 0;
}

int km_tb_clk_stopped(int id) {
  int any = 0;
  for (int i = 0; i < nstop && running(); i++) {
    tb_stop_t *s = &stops[i];
    if (clk_id(s) != id) continue;
    int stop = tb.now_dut >= t_abs(s->stop_rel) &&
               (!s->start_rel || tb.now_dut < t_abs(s->start_rel));
    const char *dir = s->dir ? "rx" : "tx";
    if (stop && !s->stopped) {
      printf("tb: ch%d %s %s clock stops at %.0f ns\n", s->ch, phy_name[s->rate], dir, tb.now_dut);
      // a receive frame cut here has left the cable: the next one may go to another adapter
      if (s->dir == TB_DIR_RX && tb.phy_busy[s->ch] && tb.phy_cur[s->ch].rate == s->rate)
        tb.phy_busy[s->ch] = 0;
    } else if (!stop && s->stopped) {
      printf("tb: ch%d %s %s clock returns at %.0f ns\n", s->ch, phy_name[s->rate], dir, tb.now_dut);
    }
    s->stopped = stop;
    any |= stop;
  }
  return any;
}

/* A PHY clock of a rate no configuration of the case gives its channel stops for good once
 * traffic runs (units/phy.rst: an absent clock of an unused adapter costs nothing); the case runs
 * in fewer time steps. Not where the block is reset in the middle (the port restarts at its reset
 * rate), a clock of the channel stops, frames are forced to a rate or the partner follows
 * commits. */
static int rate_used(int ch, int rate) {
  if (tb.cfg.rate[ch] == rate) return 1;
  for (int n = 0; n < TB_MAX_BANK; n++)
    if (tb.cm.bank[n] && tb.cm.bank[n]->rate[ch] == rate) return 1;
  for (int i = 0; i < tb.nnet; i++)
    if (tb.netf[i].ch == ch && tb.netf[i].rate >= 0) return 1;
  for (int i = 0; i < nstop; i++)
    if (stops[i].ch == ch) return 1;
  return partner_rate != 0 || tb.reset_at != 0;
}

int km_tb_clk_idle(int id) {
  static int decided, idle[6 * KMM_MAX_CH];  // decided once: every configuration is read by then
  int k = id - TB_CLK_ID_PHY;
  if (k < 0 || k >= 6 * tb.cfg.num_ch || !running()) return 0;
  if (!decided) {
    for (int i = 0; i < 6 * tb.cfg.num_ch; i++) idle[i] = !rate_used(i / 6, i % 6 / 2);
    decided = 1;
  }
  return idle[k];
}

/* ---------------------------------------------------------------- transmit */
void tb_phy_tx_byte(int ch, int rate, int i) {
  if (i == 0) {
    tx_open[ch][rate] = 1;
    open_sof[ch][rate] = tb.now_dut;
  }
}

/* The open frame began before this clock stopped: what ends it is the cut, judged here. */
int km_tb_phy_tx_dead(int ch, int rate) {
  tb_stop_t *s = stop_of(ch, rate, TB_DIR_TX);
  return s && running() && tx_open[ch][rate] && open_sof[ch][rate] < t_abs(s->stop_rel) &&
         tb.now_dut >= t_abs(s->stop_rel);
}

int tb_phy_tx_frame(int ch, int rate, double sof, const kmm_frame_t *f) {
  int dead = km_tb_phy_tx_dead(ch, rate);
  tx_open[ch][rate] = 0;
  if (!dead) return 0;
  tb_stop_t *s = stop_of(ch, rate, TB_DIR_TX);
  s->cut_seen = 1;
  s->cut_sof = sof;
  s->cut_end = tb.now_dut;
  kmm_es_phy_drop(&tb.es, ch, KMM_PC_PHY_DEAD);
  double tail = tb.now_dut - t_abs(s->start_rel);
  printf("tb: ch%d frame from %.0f ns cut by the dead clock: %d bytes on the wire, ended %.0f ns "
         "after the clock returned\n",
         ch, sof, f->len, tail);
  if (kmm_fcs_ok(f))
    tb_error("ch%d: the frame cut by the dead clock went out whole (stale half frame sent)", ch);
  else if (tail > TB_TAIL_CYCLES * phy_ns[rate])
    tb_error("ch%d: the frame cut by the dead clock went on %.0f ns after the clock returned "
             "(stale half frame)",
             ch, tail);
  return 1;
}

/* End of the time a dead clock may take frames: its return (plus the time to see it running),
 * or the boundary of the first commit after the stop that moves the port to another rate. */
static double dead_until(const tb_stop_t *s) {
  double end = s->start_rel ? t_abs(s->start_rel) + TB_ALIVE_NS : INFINITY;
  for (int i = 0; i < tb.cm.ncommit; i++) {
    const tb_commit_t *m = &tb.cm.commit[i];
    const kmm_cfg_t *b = m->bank ? tb.cm.bank[m->bank] : &tb.cfg;
    if (!m->issued || m->kind != TB_COMMIT_OK || b->rate[s->ch] == s->rate) continue;
    double t = (double)kmm_cc_start(&tb.es, m->target);
    if (t > t_abs(s->stop_rel) && t < end) end = t;
  }
  return end;
}

static int queue_of(const kmm_txexp_t *e) {
  return e->cls == KMM_CLS_TT ? 0 : e->cls == KMM_CLS_BE ? 1 : 2 + e->vl;
}

/* a frame of this queue reached the pins: later frames of the queue were decided after it */
void tb_phy_sent(int ch, const kmm_txexp_t *e, double sof) {
  int q = queue_of(e);
  if (q < TB_QUEUES && sof > last_sent[ch][q]) last_sent[ch][q] = sof;
}

/* The rule (units/phy.rst, stopped PHY clocks): the frame in progress on a dead adapter is lost,
 * and every later frame the scheduler starts for it until the clock returns or the port leaves
 * that rate. The scheduler still paces them at the line rate, so the lost frames fit the dead
 * line: from the start of the frame in progress to the end, plus one frame decided just before
 * it. A queue is FIFO: once one of its frames went out after the end, none behind it is lost.
 * 'later' is when the loss shows (the start of a later frame of the queue, INFINITY at the end);
 * losses before the stop are never allowed. */
int tb_phy_may_lose(int ch, const kmm_txexp_t *e, double later) {
  for (int i = 0; i < nstop; i++) {
    tb_stop_t *s = &stops[i];
    if (s->dir != TB_DIR_TX || s->ch != ch || s->idle || later < t_abs(s->stop_rel)) continue;
    double max_line = (double)kmm_wire_ns(s->rate, KMM_MAX_FRAME);
    double from = t_abs(s->stop_rel) - max_line;
    double until = dead_until(s);
    int hit = e->cls == KMM_CLS_TT ? (double)e->t_min >= from && (double)e->t_min < until
                                   : (double)e->t_min < until;
    if (!hit) continue;
    int q = queue_of(e);
    if (q < TB_QUEUES && last_sent[ch][q] >= until) {
      printf("tb: ch%d frame (%.0f ns) behind one of its queue sent at %.0f ns, after the dead "
             "period (%.0f ns): not the rule's to lose\n", ch, (double)e->t_min,
             last_sent[ch][q], until);
      continue;
    }
    double line = (double)kmm_wire_ns(s->rate, e->f.len);
    if (s->lost_line_ns + line > until - from + max_line) {
      printf("tb: ch%d frame (%.0f ns) past what the dead line could carry: %.0f ns lost of "
             "%.0f ns\n", ch, (double)e->t_min, s->lost_line_ns + line, until - from + max_line);
      continue;
    }
    s->lost++;
    s->lost_line_ns += line;
    if (s->lost <= 8)
      printf("tb: ch%d %s frame (%.0f ns) lost to the dead clock, as allowed\n", ch,
             e->cls == KMM_CLS_TT ? "TT" : e->cls == KMM_CLS_RC ? "RC" : "BE", (double)e->t_min);
    return 1;
  }
  return 0;
}

/* Frames a dead clock took may show in any of the transmit-side drop counters (which one is
 * not specified), and the cut frame in tx and its octets: the allowed excess over the model. */
uint64_t tb_phy_ctr_slack(int ch, int k) {
  uint64_t n = 0;
  for (int i = 0; i < nstop; i++)
    if (stops[i].dir == TB_DIR_TX && stops[i].ch == ch && !stops[i].idle) n += stops[i].lost + 1;
  if (!n) return 0;
  switch (k) {
    case KMM_PC_TX: case KMM_PC_ABORT: case KMM_PC_UNDERRUN: case KMM_PC_HOL_DROP:
    case KMM_PC_Q_DROP: case KMM_PC_TT_LATE: case KMM_PC_TT_FLUSH: case KMM_PC_TT_EMPTY:
    case KMM_PC_PHY_DEAD:  // the model counts the cut frame; frames dropped whole may add
      return n;
    case KMM_PC_TX_OCTETS:
      return n * KMM_MAX_FRAME;
    default:
      return 0;
  }
}

/* ---------------------------------------------------------------- receive */
/* A frame whose receive clock stops before its end is ended with an error by the block. */
int tb_phy_rx_cut(int ch, int rate, double sfd, int len) {
  double end = sfd + (double)(len + 1) * (double)kmm_byte_time_ps(rate) / 1000.0;
  for (int i = 0; i < nstop; i++) {
    tb_stop_t *s = &stops[i];
    double stop = t_abs(s->stop_rel);
    if (s->ch != ch || s->rate != rate || s->dir != TB_DIR_RX || stop <= sfd || stop > end)
      continue;
    s->cut_seen = 1;
    s->cut_sof = sfd;
    printf("tb: ch%d frame with SFD at %.0f ns (%d bytes) cut by the receive clock stop: PHY "
           "error\n",
           ch, sfd, len);
    tb.es.rx_octets_slack[ch] += (uint64_t)len;  // the block counts the bytes it got
    return 1;
  }
  return 0;
}

/* Partner's side of the link: a frame it sends at t goes at the rate of its bank at t, and a
 * frame that would end after a rate-changing boundary waits for it [step 3]. A frame forced to
 * a rate keeps it. */
void tb_partner_send(int ch, double *t, int *rate, int len) {
  const kmm_es_t *es = &tb.es;
  if (!partner_rate || *rate >= 0) return;
  double b;
  int r_old, r_new;
  if (es->pend) {
    b = (double)kmm_cc_start(es, es->pend_cc);
    r_old = es->cfg.rate[ch];
    r_new = es->pend_cfg->rate[ch];
  } else if (es->old_valid) {
    b = (double)es->switch_t;
    r_old = es->old_cfg->rate[ch];
    r_new = es->cfg.rate[ch];
  } else {
    *rate = es->cfg.rate[ch];
    return;
  }
  if (*t >= b) {
    *rate = r_new;
  } else if (r_new != r_old &&
             *t + (double)((KMM_PREAMBLE + len) * kmm_byte_time_ps(r_old)) / 1000.0 > b) {
    *t = b;
    *rate = r_new;
  } else {
    *rate = r_old;
  }
}

int tb_partner_on(void) { return partner_rate; }

/* After TRANSITION only the adapter of the active rate receives [partner mode]. */
int tb_phy_rx_stale(int ch, int rate, double sfd) {
  kmm_es_t *es = &tb.es;
  if (!partner_rate) return 0;
  kmm_es_commit_apply(es, (uint64_t)sfd);
  if (rate == es->cfg.rate[ch]) return 0;
  if (es->old_valid && rate == es->old_cfg->rate[ch] && sfd < (double)es->trans_until) return 0;
  stale_rx++;
  kmm_es_phy_drop(es, ch, KMM_PC_ADAPTER_DROP);
  printf("tb: ch%d frame at rate %d with SFD at %.0f ns, outside TRANSITION: not received\n", ch,
         rate, sfd);
  return 1;
}

double tb_phy_ts_tol(int ch, int rate, double dts) {
  (void)ch;
  if (fabs(dts) > stamp_err_max[rate]) stamp_err_max[rate] = fabs(dts);
  stamp_n[rate]++;
  return ts_tol > 0.0 ? ts_tol : tb.tol_ts[rate];
}

void tb_phy_final(void) {
  static const char *const rname[KMM_NUM_RATE] = {"10G", "1G", "100M"};
  if (partner_rate || ts_tol > 0.0) {
    printf("tb: receive stamp error, worst:");
    for (int r = 0; r < KMM_NUM_RATE; r++)
      if (stamp_n[r]) printf(" %s %.1f ns over %llu frames;", rname[r], stamp_err_max[r],
                             (unsigned long long)stamp_n[r]);
    printf(" %llu frames outside TRANSITION on an old adapter\n", (unsigned long long)stale_rx);
  }
  for (int i = 0; i < nstop; i++) {
    tb_stop_t *s = &stops[i];
    if (s->idle) {
      if (s->cut_seen || (s->dir == TB_DIR_TX && tx_open[s->ch][s->rate]))
        tb_error("ch%d clock stop at %llu ns cut a frame, the stimulus meant an idle line", s->ch,
                 (unsigned long long)s->stop_rel);
      continue;
    }
    if (!s->cut_seen && !(s->dir == TB_DIR_TX && tx_open[s->ch][s->rate])) {
      tb_error("ch%d clock stop at %llu ns cut no frame: the stimulus misses its case", s->ch,
               (unsigned long long)s->stop_rel);
      continue;
    }
    if (s->dir == TB_DIR_TX && !s->cut_seen && s->start_rel && tb.now_dut > t_abs(s->start_rel))
      tb_error("ch%d: the frame cut by the dead clock never ended after the clock returned", s->ch);
    if (s->dir == TB_DIR_TX)
      printf("tb: ch%d %s transmit clock stop at %llu ns: %llu expected frames lost (%.1f us of "
             "line), as the rule allows\n",
             s->ch, phy_name[s->rate], (unsigned long long)s->stop_rel, (unsigned long long)s->lost,
             s->lost_line_ns / 1000.0);
  }
}

#ifdef __cplusplus
}
#endif
