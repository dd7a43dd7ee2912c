/* Aborted RC and BE frames against the frame behind them (case records 'ptrial'): a long frame
 * cut by a PREEMPT dispatch must come again complete before the short frame behind it, every RC
 * VL with the integrity flag keeps the receive rule's SN order, and each sweep must cut some.
 * With 'opt window_min', each cut's window from km_tb_preempt_mon.sv is judged as well. */
#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "km_tb.h"

#define TB_MAX_PTRIAL 8192
#define TB_MAX_PSWEEP 32
#define TB_TAG_AT 14     /* trial frames: "KP", role, trial index (16 bits) from this byte */
#define TB_TAG_LEN 5

enum { ROLE_BLOCK, ROLE_LONG, ROLE_NEXT };

typedef struct {
  int ch, sweep;
  uint64_t t_rel, dispatch_rel;
  double long_sof;                  /* first start of the long frame at the pins, 0 not yet */
  int cuts, cut_len;                /* cut starts of the long frame; bytes of the first */
  int long_done, next_done;
} tb_ptrial_t;

typedef struct {
  char name[24];
  int ch;
  uint64_t trials, cut;
  double after_min[2], after_max[2];  /* dispatch after the long frame's start: uncut, cut */
  int cut_len_min, cut_len_max;
  double start_sum;                 /* trial start to the long frame's start */
  uint64_t windows, open, reached;  /* cuts seen by the monitor; done after the stream end;
                                       a decision on the cut queue due inside */
  double open_min, open_max;        /* stream end to done, ns, of the open windows */
  double due_min, due_max;          /* stream end to the first due decision, ns */
  double miss_min, miss_max;        /* abort to the empty PREEMPT pop, ns */
  double done_min, done_max;        /* abort to the done, ns */
} tb_psweep_t;

static tb_ptrial_t *trial;
static int ntrial;
static int *by_ch[KMM_MAX_CH], nby_ch[KMM_MAX_CH], cur[KMM_MAX_CH];  /* per channel, by start */
static tb_psweep_t sweep[TB_MAX_PSWEEP];
static int nsweep;
static int sn_seen[KMM_MAX_CH][KMM_MAX_VL], sn_last[KMM_MAX_CH][KMM_MAX_VL];
static uint64_t sn_errors, sn_frames;
static int window_min = -1;         /* opt window_min: reached trials each sweep needs; -1 off */
static uint64_t windows_outside;    /* aborts the monitor saw outside any trial */

int tb_preempt_opt(const char *name, uint64_t v) {
  if (strcmp(name, "window_min")) return 0;
  window_min = (int)v;
  return 1;
}

/* 'ptrial <k> <ch> <t> <dispatch> <sweep>': trial k's frames carry k in their tag */
void tb_preempt_add(const char *line) {
  int k, ch;
  unsigned long long t, dispatch;
  char name[24];
  if (sscanf(line, "%*s %d %d %llu %llu %23s", &k, &ch, &t, &dispatch, name) != 5 || k != ntrial ||
      ch < 0 || ch >= tb.cfg.num_ch || k >= TB_MAX_PTRIAL) {
    tb_error("case: bad ptrial record (trials numbered from 0 in order, at most %d)",
             TB_MAX_PTRIAL);
    return;
  }
  if (!trial) {
    trial = (tb_ptrial_t *)calloc(TB_MAX_PTRIAL, sizeof(tb_ptrial_t));
    for (int c = 0; c < KMM_MAX_CH; c++) {
      by_ch[c] = (int *)calloc(TB_MAX_PTRIAL, sizeof(int));
      cur[c] = -1;
    }
  }
  if (nby_ch[ch] && trial[by_ch[ch][nby_ch[ch] - 1]].t_rel >= t)
    tb_error("case: ptrial %d starts before the channel's trial before it", k);
  by_ch[ch][nby_ch[ch]++] = k;
  int s = 0;
  while (s < nsweep && (sweep[s].ch != ch || strcmp(sweep[s].name, name))) s++;
  if (s == nsweep) {
    if (nsweep == TB_MAX_PSWEEP) {
      tb_error("case: more than %d ptrial sweeps", TB_MAX_PSWEEP);
      return;
    }
    snprintf(sweep[s].name, sizeof(sweep[s].name), "%s", name);
    sweep[s].ch = ch;
    sweep[s].open_min = sweep[s].due_min = sweep[s].miss_min = sweep[s].done_min = INFINITY;
    sweep[s].open_max = sweep[s].due_max = sweep[s].miss_max = sweep[s].done_max = -INFINITY;
    nsweep++;
  }
  tb_ptrial_t *p = &trial[ntrial++];
  p->ch = ch;
  p->sweep = s;
  p->t_rel = t;
  p->dispatch_rel = dispatch;
}

/* the receive rule (units/rx.rst): SN 0, or PSN+1 .. PSN+1+MCFL; any frame sets PSN */
static void sn_check(int ch, const kmm_frame_t *f, double sof) {
  const kmm_cfg_t *c = &tb.es.cfg;
  uint64_t dest = kmm_dest(f);
  if ((uint32_t)(dest >> 16) != c->ct_marker) return;
  int idx = (int)(dest & (uint64_t)(c->num_vl - 1));
  const kmm_vl_t *v = &c->vl[idx];
  if (!v->valid || v->cls != KMM_CLS_RC || !v->integrity || v->vl_id != (uint16_t)dest) return;
  int sn = f->b[f->len - 5];
  sn_frames++;
  if (sn_seen[ch][idx] && sn != 0) {
    int d = kmm_sn_dist(sn_last[ch][idx], sn);
    if (d < 1 || d > 1 + v->mcfl) {
      sn_errors++;
      tb_error("SN integrity: ch%d VL %d frame at %.1f ns carries SN %d after SN %d; a receiver "
               "counts integrity_err", ch, idx, sof, sn, sn_last[ch][idx]);
    }
  }
  sn_seen[ch][idx] = 1;
  sn_last[ch][idx] = sn;
}

/* the queue a cut frame stays at the head of, by its destination */
static const kmm_txexp_t *queue_head(int ch, const kmm_frame_t *f) {
  const kmm_cfg_t *c = &tb.es.cfg;
  uint64_t dest = kmm_dest(f);
  if ((uint32_t)(dest >> 16) != c->ct_marker) return tb.es.be_exp[ch].head;
  return tb.es.rc_exp[ch][dest & (uint64_t)(c->num_vl - 1)].head;
}

static int tag_of(const uint8_t *b, int len, int *role) {
  const uint8_t *tag = b + TB_TAG_AT;
  if (len < TB_TAG_AT + TB_TAG_LEN || tag[0] != 'K' || tag[1] != 'P') return -1;
  *role = tag[2];
  return tag[3] << 8 | tag[4];
}

/* every frame at the transmit pins, whole or cut (err), before the scoreboard takes it */
void tb_preempt_line(int ch, const kmm_frame_t *f, double sof, int err) {
  if (!ntrial) return;
  if (!err && !kmm_fcs_ok(f)) return;  // the scoreboard reports it
  if (!err) sn_check(ch, f, sof);
  while (cur[ch] + 1 < nby_ch[ch] &&
         (double)(tb.t0 + trial[by_ch[ch][cur[ch] + 1]].t_rel) <= sof)
    cur[ch]++;
  int role = -1, k = -1;
  if (err && f->len >= 6) {
    // a cut frame stays at the head of its queue: the expectation holds its whole tag; the
    // last byte may be the /E/ of GMII or MII (TX_ER)
    const kmm_txexp_t *h = queue_head(ch, f);
    int n = !h ? 0 : f->len - 1 < h->f.len ? f->len - 1 : h->f.len, i = 0;
    while (i < n && h->f.b[i] == f->b[i]) i++;
    if (!h || i < n) {
      tb_error("ch%d: frame cut at %d bytes at %.1f ns is not the head of its queue (byte %d)",
               ch, f->len, sof, i);
      return;
    }
    k = tag_of(h->f.b, h->f.len, &role);
  } else if (err) {  // too short to name its queue: the long frame of the trial on the line
    if (cur[ch] >= 0 && !trial[by_ch[ch][cur[ch]]].long_done) {
      k = by_ch[ch][cur[ch]];
      role = ROLE_LONG;
    }
  } else {
    k = tag_of(f->b, f->len, &role);
  }
  if (k < 0) {
    if (err)
      tb_error("ch%d: frame cut at %d bytes at %.1f ns belongs to no trial", ch, f->len, sof);
    return;
  }
  if (k >= ntrial || role > ROLE_NEXT || trial[k].ch != ch) {
    tb_error("ch%d: frame with trial tag %d role %d at %.1f ns, not a trial of this channel", ch, k,
             role, sof);
    return;
  }
  tb_ptrial_t *p = &trial[k];
  const char *name = sweep[p->sweep].name;
  if (role == ROLE_LONG) {
    if (p->long_sof == 0.0) p->long_sof = sof;
    if (p->long_done) {
      tb_error("ch%d trial %d (%s): long frame on the line again at %.1f ns after it was sent "
               "complete", ch, k, name, sof);
    } else if (err) {
      if (!p->cuts++) p->cut_len = f->len;
    } else {
      p->long_done = 1;
    }
  } else if (role == ROLE_NEXT && !err) {
    if (p->next_done)
      tb_error("ch%d trial %d (%s): the frame behind sent twice", ch, k, name);
    else if (!p->long_done)
      tb_error("ch%d trial %d (%s): the frame behind the long one sent at %.1f ns before the long "
               "frame came again complete (cut %d times)", ch, k, name, sof, p->cuts);
    p->next_done = 1;
  }
}

static void span(double *lo, double *hi, double v) {
  if (v < *lo) *lo = v;
  if (v > *hi) *hi = v;
}

/* One cut from km_tb_preempt_mon.sv, in the block's ns: the abort, the cut frame's stream end,
 * its done (< 0: the done came without abort, the MAC found the FCS out), the last empty TT pop
 * before the done, its head shown again and judged stable, the first cycle between the stream
 * end and the done in which a decision on its queue was due but for the hold, and the lower
 * decisions taken from the abort to the stable head. units/sched.rst, preemption: from the abort
 * no lower frame starts until the aborted frame is back at its queue's head and judged stable. */
void km_tb_preempt_window(int ch, int lower_idx, double t_abort, double t_end, double t_done,
                          double t_miss, double t_shown, double t_due, int due_cycles, int decided,
                          int dec_pick, double t_dec) {
  if (window_min < 0 || ch < 0 || ch >= KMM_MAX_CH) return;
  int k = -1;
  for (int i = 0; i < nby_ch[ch] && (double)(tb.t0 + trial[by_ch[ch][i]].t_rel) <= t_abort; i++)
    k = by_ch[ch][i];
  if (k < 0) {
    windows_outside++;
    return;
  }
  tb_psweep_t *s = &sweep[trial[k].sweep];
  if (decided)
    tb_error("ch%d trial %d (%s): %d lower frame(s) decided between the abort at %.1f ns and the "
             "cut frame's head (queue %d) shown again at %.1f ns, the first of queue %d at %.1f "
             "ns (stream end %.1f, done %.1f); the requeued frame must go first", ch, k, s->name,
             decided, lower_idx, t_abort, t_shown, dec_pick, t_dec, t_end, t_done);
  if (t_done < 0.0) return;  // not cut: no window
  s->windows++;
  span(&s->done_min, &s->done_max, t_done - t_abort);
  if (t_miss >= 0.0) span(&s->miss_min, &s->miss_max, t_miss - t_abort);
  if (t_done > t_end) {
    s->open++;
    span(&s->open_min, &s->open_max, t_done - t_end);
  }
  if (due_cycles) {
    s->reached++;
    span(&s->due_min, &s->due_max, t_due - t_end);
  }
}

void tb_preempt_final(void) {
  if (!ntrial) return;
  for (int s = 0; s < nsweep; s++) {
    sweep[s].after_min[0] = sweep[s].after_min[1] = INFINITY;
    sweep[s].after_max[0] = sweep[s].after_max[1] = -INFINITY;
    sweep[s].cut_len_min = 1 << 30;
  }
  for (int k = 0; k < ntrial; k++) {
    const tb_ptrial_t *p = &trial[k];
    tb_psweep_t *s = &sweep[p->sweep];
    if (!p->long_done || !p->next_done) {
      tb_error("ch%d trial %d (%s): %s never sent complete", p->ch, k, s->name,
               p->long_done ? "the frame behind" : "the long frame");
      continue;
    }
    int cut = p->cuts > 0;
    double after = (double)(tb.t0 + p->dispatch_rel) - p->long_sof;
    s->trials++;
    s->cut += (uint64_t)cut;
    s->after_min[cut] = fmin(s->after_min[cut], after);
    s->after_max[cut] = fmax(s->after_max[cut], after);
    s->start_sum += p->long_sof - (double)(tb.t0 + p->t_rel);
    if (cut && p->cut_len < s->cut_len_min) s->cut_len_min = p->cut_len;
    if (cut && p->cut_len > s->cut_len_max) s->cut_len_max = p->cut_len;
  }
  for (int i = 0; i < nsweep; i++) {
    const tb_psweep_t *s = &sweep[i];
    printf("tb: sweep ch%d %s: %llu trials, %llu cut", s->ch, s->name,
           (unsigned long long)s->trials, (unsigned long long)s->cut);
    if (s->cut)
      printf(" (at %d to %d bytes, dispatch %.0f to %.0f ns after the long frame's start)",
             s->cut_len_min, s->cut_len_max, s->after_min[1], s->after_max[1]);
    if (s->trials > s->cut)
      printf(", uncut with dispatch %.0f to %.0f ns after it", s->after_min[0], s->after_max[0]);
    printf("; long frame %.0f ns after the trial start on average\n",
           s->trials ? s->start_sum / (double)s->trials : 0.0);
    // the window's place was measured on the bench: it must still reach both sides of the cut
    if (!s->cut || s->cut == s->trials)
      tb_error("sweep ch%d %s missed the cut: %llu of %llu trials cut the long frame; both cut "
               "and uncut trials must occur", s->ch, s->name, (unsigned long long)s->cut,
               (unsigned long long)s->trials);
  }
  uint64_t cuts = 0, reached = 0, reached_min = UINT64_MAX;
  for (int i = 0; window_min >= 0 && i < nsweep; i++) {
    const tb_psweep_t *s = &sweep[i];
    printf("tb: window ch%d %s: %llu cuts, %llu with the done after the stream end", s->ch,
           s->name, (unsigned long long)s->windows, (unsigned long long)s->open);
    if (s->open) printf(" (by %.0f to %.0f ns)", s->open_min, s->open_max);
    printf(", %llu with a decision on the cut queue due inside", (unsigned long long)s->reached);
    if (s->reached) printf(" (%.0f to %.0f ns after the stream end)", s->due_min, s->due_max);
    if (s->windows) printf("; abort to done %.0f to %.0f ns", s->done_min, s->done_max);
    if (s->miss_max >= 0.0) printf(", to the empty pop %.0f to %.0f ns", s->miss_min, s->miss_max);
    printf("\n");
    cuts += s->windows;
    reached += s->reached;
    if (s->reached < reached_min) reached_min = s->reached;
    if (s->windows < s->cut)  // the monitor must see every cut the pins show
      tb_error("window ch%d %s: the monitor saw %llu cuts, the pins %llu", s->ch, s->name,
               (unsigned long long)s->windows, (unsigned long long)s->cut);
    if (s->reached < (uint64_t)window_min)
      tb_error("window ch%d %s: %llu trials put a lower decision between the cut frame's stream "
               "end and its done, fewer than %d", s->ch, s->name, (unsigned long long)s->reached,
               window_min);
  }
  if (window_min >= 0 && nsweep)
    printf("MEASURED run_%s window_reached = %llu of %llu cuts, at least %llu a sweep (required "
           "by the case: %d)\n", tb.test, (unsigned long long)reached, (unsigned long long)cuts,
           (unsigned long long)reached_min, window_min);
  if (windows_outside) printf("tb: %llu cuts before the first trial\n",
                              (unsigned long long)windows_outside);
  double worst = 0.0;
  for (int i = 0; i < tb.nmeas; i++) worst = fmax(worst, fabs(tb.meas[i]));
  printf("tb: SN integrity over %llu RC frames: %llu errors; TT start error at most %.1f ns over "
         "%d frames\n", (unsigned long long)sn_frames, (unsigned long long)sn_errors, worst,
         tb.nmeas);
}
