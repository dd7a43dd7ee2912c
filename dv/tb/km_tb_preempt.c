/* Aborted RC and BE frames against the frame behind them (case records 'ptrial'): a long frame
 * cut by a PREEMPT dispatch must come again complete before the short frame behind it, every RC
 * VL with the integrity flag keeps the receive rule's SN order, and each sweep must cut some. */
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
} tb_psweep_t;

static tb_ptrial_t *trial;
static int ntrial;
static int *by_ch[KMM_MAX_CH], nby_ch[KMM_MAX_CH], cur[KMM_MAX_CH];  /* per channel, by start */
static tb_psweep_t sweep[TB_MAX_PSWEEP];
static int nsweep;
static int sn_seen[KMM_MAX_CH][KMM_MAX_VL], sn_last[KMM_MAX_CH][KMM_MAX_VL];
static uint64_t sn_errors, sn_frames;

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
  double worst = 0.0;
  for (int i = 0; i < tb.nmeas; i++) worst = fmax(worst, fabs(tb.meas[i]));
  printf("tb: SN integrity over %llu RC frames: %llu errors; TT start error at most %.1f ns over "
         "%d frames\n", (unsigned long long)sn_frames, (unsigned long long)sn_errors, worst,
         tb.nmeas);
}
