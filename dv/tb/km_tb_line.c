/* Transmit line checks beside the scoreboard: media reservation (no lower frame across a staged
 * RESERVE or PREEMPT dispatch), each TT frame's start against the model's launch window, the IFG
 * of back-to-back held frames and at the pins of every line, line load and the count of TT
 * frames measured. */
#include <math.h>
#include <string.h>

#include "km_tb.h"

static const char *const cls_name[KMM_NUM_CLS] = {"TT", "RC", "BE", "PCF"};
static const char *const mode_name[3] = {"RESERVE", "SHUFFLE", "PREEMPT"};
static uint64_t crossed[KMM_MAX_CH];
/* a TT frame is late past dispatch + this: the launch targets, and at 100 Mbit/s the silicon
 * bound plus one MII cycle (units/sched.rst, lateness) */
static const double late_bound[KMM_NUM_RATE] = {16.0, 24.0, 64.0};
static uint64_t measure_min;  /* opt measure_min: TT frames the launch measurement needs */
static uint64_t offer_min;    /* opt offer_min: percent of the line the stimulus offers */
#define TB_DIC_MAX 3          /* deficit idle count bound, bytes (IEEE 802.3 46.3.1.4) */

static struct {
  double first_tt, last_tt, busy, busy_at_last_tt;
} util[KMM_MAX_CH];

/* The line after each of the last frames recorded. Frames are judged at their end; after a commit
 * that changes the rate, lower frames on the new adapter can start behind an old-rate TT frame
 * still draining on the old one and end first, so that TT frame is judged against the line as it
 * was before them. */
#define TB_LINE_HIST 8
static kmm_line_t line_hist[KMM_MAX_CH][TB_LINE_HIST];
static unsigned line_hist_n[KMM_MAX_CH];

static void line_frame(int ch, int rate, int cls, double sof, int len, int aborted) {
  kmm_line_frame(&tb.es, ch, rate, cls, sof, len, aborted);
  line_hist[ch][line_hist_n[ch]++ % TB_LINE_HIST] = tb.es.line[ch];
}

/* the line after the newest recorded frame that started before sof (none: an idle line) */
static kmm_line_t line_before(int ch, double sof) {
  kmm_line_t none;
  memset(&none, 0, sizeof(none));
  for (unsigned k = 1; k < TB_LINE_HIST && k < line_hist_n[ch]; k++) {
    const kmm_line_t *l = &line_hist[ch][(line_hist_n[ch] - 1 - k) % TB_LINE_HIST];
    if (l->sof < sof) return *l;
  }
  return none;
}

static void account(int ch, int rate, int cls, double sof, int len) {
  if (cls == KMM_CLS_TT && util[ch].first_tt == 0.0) util[ch].first_tt = sof;
  if (util[ch].first_tt == 0.0) return;
  if (cls == KMM_CLS_TT) {  // line time of the frames that started before this one
    util[ch].last_tt = sof;
    util[ch].busy_at_last_tt = util[ch].busy;
  }
  util[ch].busy += kmm_line_ns(rate, len);
}

/* line time the host frames of the case ask of channel ch over the stimulus, percent: frames
 * with VL padding, SN and FCS (BE: MAC padding and FCS), preamble and IFG */
static double offered_load(int ch) {
  const kmm_cfg_t *c = &tb.cfg;
  double ns = 0.0;
  for (int i = 0; i < tb.nhost; i++) {
    const tb_host_frame_t *h = &tb.host[i];
    int mask, len;
    if (h->cls == KMM_CLS_BE) {
      mask = h->channel;
      len = (h->f.len < 60 ? 60 : h->f.len) + 4;
    } else {
      mask = h->channel < c->num_vl ? c->vl[h->channel].mask : 0;
      len = (h->f.len < KMM_VL_PAD ? KMM_VL_PAD : h->f.len) + 1 + 4;
    }
    if (mask >> ch & 1) ns += kmm_line_ns(c->rate[ch], len);
  }
  return tb.last_stim ? 100.0 * ns / (double)tb.last_stim : 0.0;
}

/* opt ifg_check <gaps>: back-to-back TT frames at 10 Gbit/s average an IFG of 12 bytes; the
 * deficit idle count owes at most 3 bytes at any gap and carries no surplus (IEEE 802.3
 * 46.3.1.4), so a run of n gaps totals at least 12 n - 3 bytes */
static struct {
  uint64_t need, gaps, bytes, runs;
  int in_run, min_ifg, max_ifg, deficit, worst_deficit;
} ifg;

/* opt pin_ifg <n>: the IFG at the pins of each line (channel and adapter), from the end of a
 * frame (/T/, TX_EN low) to the line's next start, at least n gaps in all. 1G and 100M: at least
 * 12 bytes (IEEE 802.3 4.4.2, interFrameGap 96 bit times). 10G: the deficit idle count of IEEE
 * 802.3 46.3.1.4 against 12 bytes a gap stays within 0..3, so a gap is at least 9 bytes and any
 * n consecutive gaps of the line total at least 12 n - 3. A gap counts on its own line only:
 * across a rate change, the old line's last frame to that line's next frame, after a return to
 * its rate. A block reset starts every line afresh. Beside it: the first 10G /S/ of a channel
 * after a frame at another rate is on lane 0 (units/mac.rst, /S/ placement).
 * opt rate_back <n>: at least n returns to an old line whose last frame was still on its pins
 * when another line of the channel started a frame (a decision precedes its /S/).
 * opt rate_starts <n>: at least n such first 10G starts.
 * opt reset_old_rate <mask>: at the block reset each channel of mask has a frame on the pins of
 * a rate other than its port rate. */
typedef struct {
  uint64_t gaps, returns;
  double min, ret_min, ret_max;
  int deficit, worst;
} tb_pin_line_t;

static struct {
  uint64_t need, back_need, starts_need;
  int reset_mask, resets;
  uint64_t gaps, back, starts;
  tb_pin_line_t line[KMM_MAX_CH][KMM_NUM_RATE];
  int on[KMM_MAX_CH][KMM_NUM_RATE];               /* a frame on these pins, since sof */
  double sof[KMM_MAX_CH][KMM_NUM_RATE];
  int has_other[KMM_MAX_CH][KMM_NUM_RATE];        /* another line started since this line's */
  double first_other[KMM_MAX_CH][KMM_NUM_RATE];   /* first such start, simulation ns */
  int last_rate[KMM_MAX_CH];                      /* rate + 1 of the channel's last start, 0 none */
  double overlap_min, overlap_max, back_gap_min, back_gap_max;
} pin;

static const char *const pin_name[KMM_NUM_RATE] = {"10g", "1g", "100m"};

/* opt rate_wait_1g <n>, opt rate_wait_100m <n>: the wait of a lower frame behind the old rate
 * after a port-rate change to 10G (units/mac.rst, decision gate), at least n trials from that
 * rate and every FCS lane p among them. A trial: a TT frame on the GMII or MII line across the
 * commit boundary, and the channel's next frame, the first on XGMII, BE. Wait: the old frame's
 * /T/ (TX_EN low) to the BE /S/, both at the pins. A held frame at 1G or 100M starts on lane 0,
 * so its destination is on lane s = 0 and, with L bytes destination through FCS, its FCS starts
 * on lane p = (s + L + 4) mod 8; /T/ is on lane p + 4 (next word from p = 4) and the last IFG
 * word holds p idle lanes (p = 0: the full idle word that ends the IFG). Its first lane is due
 * on the pins 12 - p (p = 0: 4) byte times after /T/, and the adapter takes a word before it
 * sends it. Bound: that time + 3 core cycles (gate flag two cycles old, decision) + decision to
 * /S/ on an idle line at 10G (77 ns, units/mac.rst, PAUSE and priority reaction). */
#define TB_WAIT_LANES 8
#define TB_WAIT_GATE_NS (3 * 2.0)
#define TB_WAIT_IDLE_10G_NS 77.0

typedef struct {
  uint64_t n;
  double wait_min, wait_max, margin_min;
} tb_wait_lane_t;

typedef struct {
  double sof_sim, sof_dut;
  int rate, len, vl;  /* len -1 until the frame has ended */
} tb_wait_old_t;

typedef struct {
  int open, be;  /* be -1 until the XGMII frame has ended */
  tb_wait_old_t old;
  double sof_sim;
  uint64_t boundary;
  int boundary_valid;
} tb_wait_trial_t;

static struct {
  uint64_t need[KMM_NUM_RATE];
  tb_wait_old_t last_old[KMM_MAX_CH];  /* the last frame started on a GMII or MII line */
  tb_wait_trial_t trial[KMM_MAX_CH];
  tb_wait_lane_t lane[KMM_NUM_RATE][TB_WAIT_LANES];
  uint64_t trials[KMM_NUM_RATE];
} rwait;

static int wait_on(void) { return rwait.need[KMM_RATE_1G] || rwait.need[KMM_RATE_100M]; }

static int vl_frame(const kmm_frame_t *f) {
  return (uint32_t)(kmm_dest(f) >> 16) == tb.es.cfg.ct_marker;
}

static int be_frame(const kmm_frame_t *f) {
  return !vl_frame(f) && kmm_dest(f) != 0x0180C2000001ull;  // not PAUSE either
}

static int same_edge(double a, double b) { return fabs(a - b) < 0.01; }

/* last IFG word's first lane after /T/, byte times, for the FCS on lane p */
static int wait_gap_bytes(int p) { return KMM_IFG - (p ? p : TB_WAIT_LANES); }

static void wait_judge(int ch) {
  static const char *const rname[KMM_NUM_RATE] = {"10G", "1G", "100M"};
  tb_wait_trial_t *t = &rwait.trial[ch];
  const tb_wait_old_t *o = &t->old;
  t->open = 0;
  double byte_ns = (double)kmm_byte_time_ps(o->rate) / 1000.0;
  double end_sim = o->sof_sim + (KMM_PREAMBLE + o->len) * byte_ns;  // /T/, TX_EN low
  double end_dut = o->sof_dut + (KMM_PREAMBLE + o->len) * byte_ns;
  if (!o->vl || !t->be || !t->boundary_valid || o->sof_dut >= (double)t->boundary ||
      end_dut <= (double)t->boundary) {
    tb_error("rate wait: ch%d first XGMII frame (simulation %.1f ns) after the %s frame from "
             "%.1f ns is not a BE frame behind a TT frame across the commit boundary: the "
             "stimulus misses its case", ch, t->sof_sim, rname[o->rate], o->sof_sim);
    return;
  }
  int dest_lane = 0;  // held at 1G and 100M: /S/ on lane 0, then preamble and SFD, 8 lanes
  int p = (dest_lane + o->len + 4) % TB_WAIT_LANES;
  double bound = wait_gap_bytes(p) * byte_ns + TB_WAIT_GATE_NS + TB_WAIT_IDLE_10G_NS;
  double waited = t->sof_sim - end_sim;
  tb_wait_lane_t *l = &rwait.lane[o->rate][p];
  if (!l->n++ || waited < l->wait_min) l->wait_min = waited;
  if (l->n == 1 || waited > l->wait_max) l->wait_max = waited;
  if (l->n == 1 || bound - waited < l->margin_min) l->margin_min = bound - waited;
  rwait.trials[o->rate]++;
  printf("tb: ch%d %s to 10G: old TT frame of %d bytes (FCS lane %d, /T/ lane %d), BE /S/ "
         "%.1f ns after its /T/ at the pins, bound %.1f ns\n", ch, rname[o->rate], o->len, p,
         (p + 4) % TB_WAIT_LANES, waited, bound);
  if (waited > bound)
    tb_error("rate wait: ch%d BE /S/ on XGMII %.1f ns after the %s frame's /T/ at the pins "
             "(%d bytes, FCS lane %d), bound %.1f ns", ch, waited, rname[o->rate], o->len, p,
             bound);
}

/* a start of frame at the pins; last: the channel's previous start's rate, -1 none */
static void wait_start(int ch, int rate, int last, double sof_sim) {
  if (!wait_on()) return;
  if (rate != KMM_RATE_10G) {
    tb_wait_old_t *o = &rwait.last_old[ch];
    o->sof_sim = sof_sim;
    o->sof_dut = sof_sim + tb.now_dut - tb.now_sim;
    o->rate = rate;
    o->len = -1;
    o->vl = 0;
    return;
  }
  if (last < 0 || last == rate) return;
  if (rwait.trial[ch].open)
    tb_error("rate wait: ch%d trial from %.1f ns (simulation) never completed", ch,
             rwait.trial[ch].sof_sim);
  kmm_es_commit_apply(&tb.es, (uint64_t)tb.now_dut);  // the boundary just crossed
  rwait.trial[ch].open = 1;
  rwait.trial[ch].be = -1;
  rwait.trial[ch].old = rwait.last_old[ch];
  rwait.trial[ch].sof_sim = sof_sim;
  rwait.trial[ch].boundary = tb.es.switch_t;
  rwait.trial[ch].boundary_valid = tb.es.old_valid;
}

/* a frame ended at the pins */
static void wait_end(int ch, int rate, double sof_sim, const kmm_frame_t *f) {
  if (!wait_on()) return;
  tb_wait_trial_t *t = &rwait.trial[ch];
  if (rate != KMM_RATE_10G) {
    tb_wait_old_t *o = &rwait.last_old[ch];
    if (!same_edge(o->sof_sim, sof_sim)) return;
    o->len = f->len;
    o->vl = vl_frame(f);
    if (t->open && same_edge(t->old.sof_sim, sof_sim)) t->old = *o;
  } else if (t->open && same_edge(t->sof_sim, sof_sim)) {
    t->be = be_frame(f);
  }
  if (t->open && t->be >= 0 && t->old.len >= 0) wait_judge(ch);
}

static void wait_final(void) {
  static const char *const rname[KMM_NUM_RATE] = {"10g", "1g", "100m"};
  for (int ch = 0; ch < tb.cfg.num_ch; ch++)
    if (rwait.trial[ch].open)
      tb_error("rate wait: ch%d trial from %.1f ns (simulation) never completed", ch,
               rwait.trial[ch].sof_sim);
  for (int r = KMM_RATE_1G; r < KMM_NUM_RATE; r++) {
    if (!rwait.need[r]) continue;
    double worst = 0.0, lo = 0.0, hi = 0.0;
    int seen = 0, worst_p = -1;
    for (int p = 0; p < TB_WAIT_LANES; p++) {
      const tb_wait_lane_t *l = &rwait.lane[r][p];
      if (!l->n) {
        tb_error("rate wait: no trial from %s with the FCS on lane %d: the sweep misses it",
                 rname[r], p);
        continue;
      }
      printf("tb: rate wait from %s, FCS lane %d: %llu trials, wait %.1f to %.1f ns, bound "
             "%.1f ns, margin %.1f ns\n", rname[r], p, (unsigned long long)l->n, l->wait_min,
             l->wait_max, wait_gap_bytes(p) * (double)kmm_byte_time_ps(r) / 1000.0 +
             TB_WAIT_GATE_NS + TB_WAIT_IDLE_10G_NS, l->margin_min);
      if (!seen || l->margin_min < worst) {
        worst = l->margin_min;
        worst_p = p;
      }
      if (!seen || l->wait_min < lo) lo = l->wait_min;
      if (!seen || l->wait_max > hi) hi = l->wait_max;
      seen++;
    }
    printf("MEASURED run_%s rate_wait_margin_%s = %.1f ns (target at least 0) worst bound less "
           "wait, at FCS lane %d, over %llu trials, %d of 8 lanes; old /T/ to BE /S/ %.1f to "
           "%.1f ns\n", tb.test, rname[r], worst, worst_p, (unsigned long long)rwait.trials[r],
           seen, lo, hi);
    if (rwait.trials[r] < rwait.need[r])
      tb_error("rate wait: %llu trials from %s, fewer than %llu",
               (unsigned long long)rwait.trials[r], rname[r], (unsigned long long)rwait.need[r]);
  }
}

/* from the line monitors: a start of frame with the IFG before it in PHY symbols (MII nibbles,
 * otherwise bytes), -1 when the line had no frame since reset */
void km_tb_phy_tx_gap(int ch, int rate, int symbols, int lane, double sof_sim) {
  static const char *const rname[KMM_NUM_RATE] = {"XGMII", "GMII", "MII"};
  if (ch < 0 || ch >= KMM_MAX_CH) return;
  tb_pin_line_t *l = &pin.line[ch][rate];
  double byte_ns = (double)kmm_byte_time_ps(rate) / 1000.0;
  double gap = rate == KMM_RATE_100M ? symbols / 2.0 : (double)symbols;
  int had_other = pin.has_other[ch][rate];
  double other = pin.first_other[ch][rate];
  int last = pin.last_rate[ch] - 1;
  pin.last_rate[ch] = rate + 1;
  wait_start(ch, rate, last, sof_sim);
  for (int r = 0; r < KMM_NUM_RATE; r++)
    if (r != rate && !pin.has_other[ch][r]) {
      pin.has_other[ch][r] = 1;
      pin.first_other[ch][r] = sof_sim;
    }
  pin.has_other[ch][rate] = 0;
  pin.on[ch][rate] = 1;
  pin.sof[ch][rate] = sof_sim;
  if (!pin.need) return;
  if (rate == KMM_RATE_10G && last >= 0 && last != rate) {
    pin.starts++;
    printf("tb: ch%d first XGMII /S/ after a %s frame at %.1f ns (simulation), lane %d\n", ch,
           rname[last], sof_sim, lane);
    if (lane != 0)
      tb_error("start lane: ch%d first XGMII /S/ after a %s frame is on lane %d at %.1f ns "
               "(simulation), lane 0 expected", ch, rname[last], lane, sof_sim);
  }
  if (symbols < 0) return;
  pin.gaps++;
  if (!l->gaps++ || gap < l->min) l->min = gap;
  if (had_other) {  // another line started since this line's last frame
    double end = sof_sim - gap * byte_ns;
    if (!l->returns++ || gap < l->ret_min) l->ret_min = gap;
    if (gap > l->ret_max) l->ret_max = gap;
    printf("tb: ch%d %s back after another rate: gap %.1f bytes, the other line's first /S/ "
           "%.1f ns %s this line's last frame ended\n", ch, rname[rate], gap, fabs(end - other),
           other < end ? "before" : "after");
    if (other < end) {
      double overlap = end - other;
      if (!pin.back++ || overlap < pin.overlap_min) pin.overlap_min = overlap;
      if (overlap > pin.overlap_max) pin.overlap_max = overlap;
      if (pin.back == 1 || gap < pin.back_gap_min) pin.back_gap_min = gap;
      if (gap > pin.back_gap_max) pin.back_gap_max = gap;
    }
  }
  if (rate == KMM_RATE_10G) {
    l->deficit += KMM_IFG - symbols;
    if (l->deficit < 0) l->deficit = 0;
    if (l->deficit > l->worst) l->worst = l->deficit;
    if (l->deficit > TB_DIC_MAX)
      tb_error("IFG: ch%d XGMII gap of %d bytes before the /S/ at %.1f ns (simulation) leaves a "
               "deficit of %d bytes, the deficit idle count allows %d", ch, symbols, sof_sim,
               l->deficit, TB_DIC_MAX);
  } else if (gap < (double)KMM_IFG) {
    tb_error("IFG: ch%d %s gap of %.1f bytes before the frame at %.1f ns (simulation), at least "
             "%d", ch, rname[rate], gap, sof_sim, KMM_IFG);
  }
}

/* a frame ended at the transmit pins */
void tb_line_pin_end(int ch, int rate, double sof_sim, const kmm_frame_t *f) {
  if (ch < 0 || ch >= KMM_MAX_CH) return;
  pin.on[ch][rate] = 0;
  wait_end(ch, rate, sof_sim, f);
}

/* a block reset begins: the lines start afresh */
void tb_line_reset(void) {
  pin.resets++;
  for (int ch = 0; ch < tb.cfg.num_ch; ch++) {
    if (!(pin.reset_mask >> ch & 1)) continue;
    int old = -1;
    for (int r = 0; r < KMM_NUM_RATE; r++)
      if (pin.on[ch][r] && r != tb.es.cfg.rate[ch]) old = r;
    if (old >= 0)
      printf("tb: ch%d: the old rate's frame from %.1f ns (simulation) on the pins at the reset, "
             "%.1f ns into it\n", ch, pin.sof[ch][old], tb.now_sim - pin.sof[ch][old]);
    else
      tb_error("ch%d: no frame of a rate other than the port rate on the pins at the reset: the "
               "stimulus misses its case", ch);
  }
  memset(pin.on, 0, sizeof(pin.on));
  memset(pin.has_other, 0, sizeof(pin.has_other));
  memset(pin.last_rate, 0, sizeof(pin.last_rate));
  memset(rwait.trial, 0, sizeof(rwait.trial));
  for (int ch = 0; ch < KMM_MAX_CH; ch++)
    for (int r = 0; r < KMM_NUM_RATE; r++) pin.line[ch][r].deficit = 0;
}

int tb_line_opt(const char *name, uint64_t v) {
  if (!strcmp(name, "pin_ifg")) pin.need = v;
  else if (!strcmp(name, "rate_back")) pin.back_need = v;
  else if (!strcmp(name, "rate_starts")) pin.starts_need = v;
  else if (!strcmp(name, "reset_old_rate")) pin.reset_mask = (int)v;
  else if (!strcmp(name, "rate_wait_1g")) rwait.need[KMM_RATE_1G] = v;
  else if (!strcmp(name, "rate_wait_100m")) rwait.need[KMM_RATE_100M] = v;
  else if (!strcmp(name, "measure_min")) measure_min = v;
  else if (!strcmp(name, "offer_min")) offer_min = v;
  else if (!strcmp(name, "ifg_check")) {
    ifg.need = v;
    ifg.min_ifg = 1 << 30;
  } else return 0;
  return 1;
}

/* start of frame in simulation time of the frame at the pins and of the one before, per channel:
 * the PHY clock's own edges, where the block's time carries the time base's interpolation */
static double sim_sof[KMM_MAX_CH][2];

void tb_line_sim_sof(int ch, double sof_sim) {
  sim_sof[ch][1] = sim_sof[ch][0];
  sim_sof[ch][0] = sof_sim;
}

/* the gap in bytes before a TT frame that follows a TT frame on ch0 at 10 Gbit/s; a longer idle
 * than the largest DIC gap ends the run */
static void ifg_sample(int ch, int rate, const kmm_line_t *l) {
  if (!ifg.need || ch != 0 || rate != KMM_RATE_10G) return;
  double b = (double)kmm_byte_time_ps(rate) / 1000.0;
  double sof = sim_sof[ch][0];
  int gap = l->valid ? (int)lround((sof - sim_sof[ch][1]) / b) - KMM_PREAMBLE - l->len : 1 << 30;
  if (!l->valid || l->cls != KMM_CLS_TT || gap > KMM_IFG + TB_DIC_MAX) {
    ifg.in_run = 0;
    ifg.deficit = 0;
    return;
  }
  ifg.runs += !ifg.in_run;
  ifg.in_run = 1;
  ifg.gaps++;
  ifg.bytes += (uint64_t)gap;
  if (gap < ifg.min_ifg) ifg.min_ifg = gap;
  if (gap > ifg.max_ifg) ifg.max_ifg = gap;
  ifg.deficit += KMM_IFG - gap;
  if (ifg.deficit < 0) ifg.deficit = 0;
  if (ifg.deficit > ifg.worst_deficit) ifg.worst_deficit = ifg.deficit;
  if (ifg.deficit > TB_DIC_MAX)
    tb_error("IFG: ch%d TT frame at %.1f ns (simulation) after a %d-byte gap owes %d idle bytes, "
             "the deficit idle count allows %d", ch, sof, gap, ifg.deficit, TB_DIC_MAX);
}

/* an RC or BE frame (aborted or whole) ended at the pins */
void tb_line_lower(int ch, int rate, int cls, const kmm_frame_t *f, double sof, int aborted) {
  kmm_es_t *es = &tb.es;
  kmm_es_advance(es, (uint64_t)tb.now_dut);  // every dispatch staged by now is reserved
  kmm_resv_hit_t hit;
  if (kmm_resv_crossed(es, ch, rate, sof, f->len, aborted, tb.tol_tt[rate], &hit)) {
    crossed[ch]++;
    tb_error("media reservation: ch%d %s frame of %d bytes%s from %.1f ns runs %.1f ns past the "
             "%s dispatch of VL %d at %llu ns", ch, cls_name[cls], f->len,
             aborted ? " (cut)" : "", sof, hit.over, mode_name[hit.mode], hit.vl,
             (unsigned long long)hit.dispatch);
  }
  account(ch, rate, cls, sof, f->len);
  line_frame(ch, rate, cls, sof, f->len, aborted);
}

void tb_line_pcf(int ch, int rate, const kmm_frame_t *f, double sof) {
  account(ch, rate, KMM_CLS_PCF, sof, f->len);
  line_frame(ch, rate, KMM_CLS_PCF, sof, f->len, 0);
}

/* a TT frame matched to expectation e; 0 if it started outside the model's window */
int tb_line_tt(int ch, int rate, int vl, const kmm_txexp_t *e, double sof, const kmm_frame_t *f) {
  kmm_es_t *es = &tb.es;
  kmm_tt_launch_t x;
  kmm_line_t later = es->line[ch];
  int ended_first = later.valid && later.sof > sof;  // started behind this one, ended first
  if (ended_first) es->line[ch] = line_before(ch, sof);
  kmm_tt_launch(es, ch, rate, e, tb.tol_tt[rate], late_bound[rate], &x);
  double d = sof - (double)e->t_min;
  if (e->mode == KMM_TTM_SHUFFLE) tb_txchk_tt_shuffle_ok(ch, vl, e->t_min, d, rate);  // statistics
  ifg_sample(ch, rate, &es->line[ch]);
  account(ch, rate, KMM_CLS_TT, sof, f->len);
  line_frame(ch, rate, KMM_CLS_TT, sof, f->len, 0);
  es->line[ch].pushed = x.chain && d > tb.tol_tt[rate];
  if (ended_first && later.free > es->line[ch].free) es->line[ch] = later;
  if (sof >= x.lo && sof <= x.hi) return 1;
  tb_error("TT %s frame of VL %d on ch%d started %.1f ns from its dispatch time %llu, allowed "
           "%.1f to %.1f (in front: %s)", mode_name[e->mode], vl, ch, d,
           (unsigned long long)e->t_min, x.lo - (double)e->t_min, x.hi - (double)e->t_min,
           x.behind < 0                  ? "line free"
           : x.behind == KMM_CLS_TT && x.chain ? "TT delayed by a lower frame"
                                               : cls_name[x.behind]);
  return 0;
}

/* tt_late and shuffle_late where the model cannot tell the block's own judgement */
uint64_t tb_line_ctr_slack(int ch, int k) {
  if (k == KMM_PC_TT_LATE) return tb.es.late_slack[ch][0];
  if (k == KMM_PC_SHUFFLE_LATE) return tb.es.late_slack[ch][1];
  return 0;
}

static void pin_final(void) {
  for (int ch = 0; ch < tb.cfg.num_ch; ch++)
    for (int r = 0; r < KMM_NUM_RATE; r++) {
      const tb_pin_line_t *l = &pin.line[ch][r];
      if (!l->gaps) continue;
      char back[96] = "";
      if (l->returns)
        snprintf(back, sizeof(back), ", %llu after another rate (%.1f to %.1f)",
                 (unsigned long long)l->returns, l->ret_min, l->ret_max);
      if (r == KMM_RATE_10G)
        printf("MEASURED run_%s pin_ifg_ch%d_%s = %d bytes worst deficit (target at most %d), "
               "min gap %.0f bytes over %llu gaps%s\n", tb.test, ch, pin_name[r], l->worst,
               TB_DIC_MAX, l->min, (unsigned long long)l->gaps, back);
      else
        printf("MEASURED run_%s pin_ifg_ch%d_%s = %.1f bytes min (target at least %d) over %llu "
               "gaps%s\n", tb.test, ch, pin_name[r], l->min, KMM_IFG,
               (unsigned long long)l->gaps, back);
    }
  if (pin.gaps < pin.need)
    tb_error("IFG: %llu gaps at the pins, fewer than %llu", (unsigned long long)pin.gaps,
             (unsigned long long)pin.need);
  if (pin.back_need) {
    printf("MEASURED run_%s rate_back = %llu returns (target at least %llu) to a line whose last "
           "frame another rate's /S/ met %.1f to %.1f ns before its end, return gaps %.1f to "
           "%.1f bytes\n", tb.test, (unsigned long long)pin.back,
           (unsigned long long)pin.back_need, pin.overlap_min, pin.overlap_max, pin.back_gap_min,
           pin.back_gap_max);
    if (pin.back < pin.back_need)
      tb_error("rate back: %llu returns to a line whose last frame another rate's /S/ met, "
               "fewer than %llu: the stimulus misses its case",
               (unsigned long long)pin.back, (unsigned long long)pin.back_need);
  }
  if (pin.starts_need) {
    printf("MEASURED run_%s rate_starts = %llu first XGMII starts after another rate (target at "
           "least %llu), lane 0 required\n", tb.test, (unsigned long long)pin.starts,
           (unsigned long long)pin.starts_need);
    if (pin.starts < pin.starts_need)
      tb_error("start lane: %llu first XGMII starts after another rate, fewer than %llu",
               (unsigned long long)pin.starts, (unsigned long long)pin.starts_need);
  }
  if (pin.reset_mask && !pin.resets) tb_error("reset_old_rate: no block reset in the run");
}

void tb_line_final(void) {
  if (measure_min) {
    printf("MEASURED run_%s tt_frames_measured = %d (target at least %llu)\n", tb.test, tb.nmeas,
           (unsigned long long)measure_min);
    if ((uint64_t)tb.nmeas < measure_min)
      tb_error("launch measured over %d TT frames, fewer than %llu", tb.nmeas,
               (unsigned long long)measure_min);
  }
  for (int ch = 0; offer_min && ch < tb.cfg.num_ch; ch++) {
    double offered = offered_load(ch);
    double span = util[ch].last_tt - util[ch].first_tt;
    double busy = span > 0.0 ? 100.0 * util[ch].busy_at_last_tt / span : 0.0;
    printf("MEASURED run_%s offered_load_ch%d = %.1f %% (target at least %llu %%), %.1f %% "
           "busy from the first to the last TT frame (%.0f us)\n", tb.test, ch, offered,
           (unsigned long long)offer_min, busy, span / 1000.0);
    if (offered < (double)offer_min)
      tb_error("ch%d: the stimulus offers %.1f %% of the line, below %llu %%", ch, offered,
               (unsigned long long)offer_min);
  }
  if (ifg.need) {
    double mean = ifg.gaps ? (double)ifg.bytes / (double)ifg.gaps : 0.0;
    printf("MEASURED run_%s tt_ifg_mean = %.3f bytes (target at least 12, run deficit at most %d) "
           "over %llu back-to-back gaps in %llu runs, min %d max %d, worst deficit %d\n", tb.test,
           mean, TB_DIC_MAX, (unsigned long long)ifg.gaps, (unsigned long long)ifg.runs,
           ifg.gaps ? ifg.min_ifg : 0, ifg.max_ifg, ifg.worst_deficit);
    if (ifg.bytes + TB_DIC_MAX * ifg.runs < KMM_IFG * ifg.gaps)
      tb_error("IFG: %llu bytes over %llu gaps in %llu runs, below 12 a gap less 3 a run",
               (unsigned long long)ifg.bytes, (unsigned long long)ifg.gaps,
               (unsigned long long)ifg.runs);
    if (ifg.gaps < ifg.need)
      tb_error("IFG: %llu back-to-back TT gaps, fewer than %llu", (unsigned long long)ifg.gaps,
               (unsigned long long)ifg.need);
  }
  if (pin.need) pin_final();
  if (wait_on()) wait_final();
  for (int ch = 0; ch < tb.cfg.num_ch; ch++)
    if (crossed[ch] || tb.es.pc[ch][KMM_PC_TT_LATE] || tb.es.pc[ch][KMM_PC_SHUFFLE_LATE] ||
        tb.es.late_slack[ch][0] || tb.es.late_slack[ch][1])
      printf("tb: ch%d: %llu lower frames across a reservation; model tt_late %llu (+%llu), "
             "shuffle_late %llu (+%llu)\n", ch, (unsigned long long)crossed[ch],
             (unsigned long long)tb.es.pc[ch][KMM_PC_TT_LATE],
             (unsigned long long)tb.es.late_slack[ch][0],
             (unsigned long long)tb.es.pc[ch][KMM_PC_SHUFFLE_LATE],
             (unsigned long long)tb.es.late_slack[ch][1]);
}
