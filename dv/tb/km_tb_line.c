/* Transmit line checks beside the scoreboard: media reservation (no lower frame across a staged
 * RESERVE or PREEMPT dispatch) and each TT frame's start against the model's launch window. */
#include <math.h>

#include "km_tb.h"

static const char *const cls_name[KMM_NUM_CLS] = {"TT", "RC", "BE", "PCF"};
static const char *const mode_name[3] = {"RESERVE", "SHUFFLE", "PREEMPT"};
static uint64_t crossed[KMM_MAX_CH];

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
  kmm_line_frame(es, ch, rate, cls, sof, f->len, aborted);
}

void tb_line_pcf(int ch, int rate, const kmm_frame_t *f, double sof) {
  kmm_line_frame(&tb.es, ch, rate, KMM_CLS_PCF, sof, f->len, 0);
}

/* a TT frame matched to expectation e; 0 if it started outside the model's window */
int tb_line_tt(int ch, int rate, int vl, const kmm_txexp_t *e, double sof, const kmm_frame_t *f) {
  kmm_es_t *es = &tb.es;
  kmm_tt_launch_t x;
  kmm_tt_launch(es, ch, rate, e, tb.tol_tt[rate], &x);
  double d = sof - (double)e->t_min;
  if (e->mode == KMM_TTM_SHUFFLE) tb_txchk_tt_shuffle_ok(ch, vl, e->t_min, d, rate);  // statistics
  kmm_line_frame(es, ch, rate, KMM_CLS_TT, sof, f->len, 0);
  if (sof >= x.lo && sof <= x.hi) return 1;
  tb_error("TT %s frame of VL %d on ch%d started %.1f ns from its dispatch time %llu, allowed "
           "%.1f to %.1f (%s in front)", mode_name[e->mode], vl, ch, d,
           (unsigned long long)e->t_min, x.lo - (double)e->t_min, x.hi - (double)e->t_min,
           x.behind < 0 ? "line free" : cls_name[x.behind]);
  return 0;
}

/* tt_late and shuffle_late where the model cannot tell the block's own judgement */
uint64_t tb_line_ctr_slack(int ch, int k) {
  if (k == KMM_PC_TT_LATE) return tb.es.late_slack[ch][0];
  if (k == KMM_PC_SHUFFLE_LATE) return tb.es.late_slack[ch][1];
  return 0;
}

void tb_line_final(void) {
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
