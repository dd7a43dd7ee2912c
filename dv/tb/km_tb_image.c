/* Host side of the dispatch table image: each entry's words, with the free-by times for
 * RESERVE and PREEMPT that the host computes when it builds the image (units/sched.rst). */
#include "km_regs.h"
#include "km_tb.h"

#ifdef KM_DISP_NRES_SEL_SHIFT
/* line time a lower frame must leave for entry k's own frame: its VL's MFS, preamble, IFG and
 * the lane pad, in whole ns at the channel's rate */
static int64_t frame_ns(const kmm_cfg_t *b, int ch, int k) {
  int mfs = b->vl[b->disp[ch][k].vl].mfs;
  if (mfs < KMM_MIN_FRAME) mfs = KMM_MIN_FRAME;
  return ((int64_t)(mfs + 28) * (int64_t)kmm_byte_time_ps(b->rate[ch]) + 999) / 1000;
}

/* H[k] = off[k] at an entry of the mode, else max(off[k], H[k+1] - d[k]), the last entry against
 * H[0] + cycle; two passes backwards settle the wrap. 0: no entry of the mode. */
static int free_by(const kmm_cfg_t *b, int ch, int mode, int64_t *h) {
  int n = b->disp_n[ch], any = 0;
  int64_t cycle = (int64_t)b->ic_dur << b->cc_log2;
  for (int k = 0; k < n; k++) any |= b->disp[ch][k].mode == mode;
  if (!any) return 0;
  int64_t next = 0;
  for (int k = 0; k < n; k++)
    if (b->disp[ch][k].mode == mode) {
      next = (int64_t)b->disp[ch][k].offset + cycle;  // the first one, a bound for H[0] + cycle
      break;
    }
  for (int pass = 0; pass < 2; pass++) {
    for (int k = n - 1; k >= 0; k--) {
      int64_t off = b->disp[ch][k].offset;
      int64_t later = k == n - 1 ? next : h[k + 1];
      h[k] = b->disp[ch][k].mode == mode ? off
             : later - frame_ns(b, ch, k) > off ? later - frame_ns(b, ch, k) : off;
    }
    next = h[0] + cycle;
  }
  return 1;
}

static void free_by_word(const kmm_cfg_t *b, int have, int64_t h, uint32_t *sel, uint32_t *w) {
  int64_t cycle = (int64_t)b->ic_dur << b->cc_log2;
  *sel = !have ? KM_DISP_NEXT_NONE : h < cycle ? KM_DISP_NEXT_THIS : KM_DISP_NEXT_CYCLE;
  *w = !have ? 0u : (uint32_t)(h < cycle ? h : h - cycle);
}
#endif

/* entry i's words into w; returns how many the image has per entry */
static int disp_words(const kmm_cfg_t *b, int ch, int i, const int64_t *hres, const int64_t *hpre,
                      int have_res, int have_pre, uint32_t w[4]) {
  const kmm_disp_t *e = &b->disp[ch][i];
  w[0] = e->offset;
  w[1] = (((uint32_t)e->mode << KM_DISP_MODE_SHIFT) & KM_DISP_MODE_MASK) |
         ((uint32_t)e->vl & KM_DISP_VL_MASK);
#ifdef KM_DISP_NRES_SEL_SHIFT
  uint32_t rsel, psel;
  free_by_word(b, have_res, hres[i], &rsel, &w[2]);
  free_by_word(b, have_pre, hpre[i], &psel, &w[3]);
  w[1] |= ((rsel << KM_DISP_NRES_SEL_SHIFT) & KM_DISP_NRES_SEL_MASK) |
          ((psel << KM_DISP_NPRE_SEL_SHIFT) & KM_DISP_NPRE_SEL_MASK);
  if (tb.cm.bad_next_ch == ch && tb.cm.bad_next_entry == i)  // a commit-check case
    w[2] += (uint32_t)tb.cm.bad_next_ns;
  return 4;
#else
  (void)hres, (void)hpre, (void)have_res, (void)have_pre;
  return 2;
#endif
}

/* every word of channel ch's entries into the shadow bank; the CRC continued over them */
uint32_t tb_disp_write(const kmm_cfg_t *b, int ch, uint32_t crc,
                       uint32_t (*crc_word)(uint32_t, uint32_t)) {
  static int64_t hres[KMM_MAX_SCHED], hpre[KMM_MAX_SCHED];
  int have_res = 0, have_pre = 0;
#ifdef KM_DISP_NRES_SEL_SHIFT
  have_res = free_by(b, ch, KMM_TTM_RESERVE, hres);
  have_pre = free_by(b, ch, KMM_TTM_PREEMPT, hpre);
#endif
  for (int i = 0; i < b->disp_n[ch]; i++) {
    uint32_t w[4];
    int n = disp_words(b, ch, i, hres, hpre, have_res, have_pre, w);
    for (int k = 0; k < n; k++) {
      tb_wb_write(KM_DISP_ENTRY(ch, i, k), w[k]);
      if (crc_word) crc = crc_word(crc, w[k]);
    }
  }
  return crc;
}
