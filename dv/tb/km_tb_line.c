/* Transmit line checks beside the scoreboard: media reservation (no lower frame across a staged
 * RESERVE or PREEMPT dispatch), each TT frame's start against the model's launch window, the IFG
 * of back-to-back held frames, line load and the count of TT frames measured. */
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
#define TB_DIC_MAX 3
static struct {
  uint64_t need, gaps, bytes, runs;
  int in_run, min_ifg, max_ifg, deficit, worst_deficit;
} ifg;

int tb_line_opt(const char *name, uint64_t v) {
  if (!strcmp(name, "measure_min")) measure_min = v;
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
