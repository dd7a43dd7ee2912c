/* Kintamani-MAC reference model, transmit line: media reservation against every staged RESERVE
 * and PREEMPT dispatch, and each TT frame's start and lateness from what is on the line. */
#include "kmm.h"

#define KMM_LANE_BYTES 8  /* held frames start on lane 0 of an 8-byte word */
#define KMM_DIC_BYTES 4   /* the deficit idle count may shorten an IFG by up to 3 bytes */
#define KMM_PROJ_NS 48.0  /* buffer read and projection age in the scheduler's projection */
#define KMM_BEAT_NS 0.25  /* a cut frame's rest streams to the MAC at 8 bytes per 2 ns cycle */

static double byte_ns(int rate) { return (double)kmm_byte_time_ps(rate) / 1000.0; }

double kmm_line_ns(int rate, int len) { return (KMM_PREAMBLE + len + KMM_IFG) * byte_ns(rate); }

int kmm_resv_crossed(const kmm_es_t *es, int ch, int rate, double sof, int len, int aborted,
                     double bound, kmm_resv_hit_t *hit) {
  double end = sof + kmm_line_ns(rate, len);
  for (const kmm_txexp_t *e = es->tt_exp[ch].head; e; e = e->next) {
    double d = (double)e->t_min;
    if (e->mode == KMM_TTM_SHUFFLE || (e->mode == KMM_TTM_PREEMPT && aborted)) continue;
    // started before the dispatch was due and still on the line past the launch bound; a
    // frame started later behind a pending one is the order check's
    if (sof < d + bound && end > d + bound) {
      hit->dispatch = e->t_min;
      hit->vl = e->vl;
      hit->mode = e->mode;
      hit->over = end - d;
      return 1;
    }
  }
  return 0;
}

/* late whatever is in front: surely when the line in front ends past dispatch + bound; possibly
 * when the scheduler's projected start is, which it also counts (units/sched.rst, lateness) */
static void late_count(kmm_es_t *es, int ch, const kmm_txexp_t *e, double earliest, double d,
                       double late_bound, const kmm_tt_launch_t *x) {
  int shuffle = e->mode == KMM_TTM_SHUFFLE;
  if (earliest > d + late_bound) es->pc[ch][shuffle ? KMM_PC_SHUFFLE_LATE : KMM_PC_TT_LATE]++;
  else if (x->pstart > d + late_bound) es->late_slack[ch][shuffle]++;
}

void kmm_tt_launch(kmm_es_t *es, int ch, int rate, const kmm_txexp_t *e, double bound,
                   double late_bound, kmm_tt_launch_t *x) {
  const kmm_line_t *l = &es->line[ch];
  double d = (double)e->t_min, b = byte_ns(rate);
  double pad = KMM_LANE_BYTES * b;
  double margin = 3.0 * pad + KMM_PROJ_NS;  // the scheduler's projected line end past the real one
  int shuffle = e->mode == KMM_TTM_SHUFFLE;
  x->behind = -1;
  x->chain = 0;
  x->lo = d - bound;
  x->hi = d + bound;
  x->pstart = l->valid && l->pfree > d ? l->pfree : d;
  // a SHUFFLE frame waits for the projected end of the frame in front, and for a cut frame's rest
  // streaming to the MAC, so one that ended just before its dispatch may still delay it
  double stream = l->aborted ? KMM_MAX_FRAME * KMM_BEAT_NS : 0.0;
  if (!l->valid || l->free + (shuffle ? stream + margin : 0.0) <= d) {
    late_count(es, ch, e, d, d, late_bound, x);
    return;
  }
  int lower = l->cls == KMM_CLS_RC || l->cls == KMM_CLS_BE;
  if (l->free > d) {
    x->behind = l->cls;
    x->chain = lower || (l->cls == KMM_CLS_TT && l->pushed);
  }
  double earliest = l->free - KMM_DIC_BYTES * b;
  if (shuffle && (lower || l->cls == KMM_CLS_TT)) {
    x->lo = (earliest > d ? earliest : d) - bound;  // at most a maximum frame behind [T8]
    x->hi = (lower || l->pushed) && l->free + stream > d
                ? d + kmm_line_ns(rate, KMM_MAX_FRAME) + bound
                : (l->free + stream + margin > d ? l->free + stream + margin : d) + bound;
  } else if (l->cls == KMM_CLS_TT && !l->pushed) {  // the schedule's own overlap
    x->lo = earliest - bound;
    x->hi = l->free + pad + bound;
  }  // RESERVE or PREEMPT behind a lower frame, behind a TT frame a lower one delayed, or behind
     // a PCF: the free-by guard kept the line free for it
  late_count(es, ch, e, earliest, d, late_bound, x);
}

void kmm_line_frame(kmm_es_t *es, int ch, int rate, int cls, double sof, int len, int aborted) {
  kmm_line_t *l = &es->line[ch];
  double pad = KMM_LANE_BYTES * byte_ns(rate);
  // held frames chain their projections (start, rounded line time, pad); any other frame's
  // projected end is within the pad, two words and the projection margin of its real one
  l->pfree = cls == KMM_CLS_TT && l->valid && l->pfree > sof
                 ? l->pfree + 1.001 * kmm_line_ns(rate, len) + pad + 1.0
                 : sof + kmm_line_ns(rate, len) + 3.0 * pad + KMM_PROJ_NS +
                       (aborted ? KMM_MAX_FRAME * KMM_BEAT_NS : 0.0);
  l->valid = 1;
  l->cls = cls;
  l->aborted = aborted;
  l->pushed = 0;
  l->len = len;
  l->sof = sof;
  l->free = sof + kmm_line_ns(rate, len);
}
