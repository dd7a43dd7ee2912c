/* Host side of the dispatch table image: each entry's words, with the offsets of the next
 * RESERVE and PREEMPT entries the host computes when it builds the image. */
#include "km_regs.h"
#include "km_tb.h"

/* the next entry of a mode after entry i: in this cycle, else the table's first (next cycle) */
static void next_of_mode(const kmm_cfg_t *b, int ch, int i, int mode, uint32_t *sel,
                         uint32_t *offset) {
  *sel = 0;
  *offset = 0;
  for (int j = i + 1; j < b->disp_n[ch]; j++)
    if (b->disp[ch][j].mode == mode) {
      *sel = 1;
      *offset = b->disp[ch][j].offset;
      return;
    }
  for (int j = 0; j < b->disp_n[ch]; j++)
    if (b->disp[ch][j].mode == mode) {
      *sel = 2;
      *offset = b->disp[ch][j].offset;
      return;
    }
}

int tb_disp_words(const kmm_cfg_t *b, int ch, int i, uint32_t w[4]) {
  const kmm_disp_t *e = &b->disp[ch][i];
  w[0] = e->offset;
  w[1] = (((uint32_t)e->mode << KM_DISP_MODE_SHIFT) & KM_DISP_MODE_MASK) |
         ((uint32_t)e->vl & KM_DISP_VL_MASK);
#ifdef KM_DISP_NRES_SEL_SHIFT
  uint32_t rsel, psel;
  next_of_mode(b, ch, i, KMM_TTM_RESERVE, &rsel, &w[2]);
  next_of_mode(b, ch, i, KMM_TTM_PREEMPT, &psel, &w[3]);
  w[1] |= ((rsel << KM_DISP_NRES_SEL_SHIFT) & KM_DISP_NRES_SEL_MASK) |
          ((psel << KM_DISP_NPRE_SEL_SHIFT) & KM_DISP_NPRE_SEL_MASK);
  if (tb.cm.bad_next_ch == ch && tb.cm.bad_next_entry == i) w[2] += 8;  // a commit-check case
  return 4;
#else
  (void)next_of_mode;
  return 2;
#endif
}

/* every word of channel ch's entries into the shadow bank; the CRC continued over them */
uint32_t tb_disp_write(const kmm_cfg_t *b, int ch, uint32_t crc,
                       uint32_t (*crc_word)(uint32_t, uint32_t)) {
  for (int i = 0; i < b->disp_n[ch]; i++) {
    uint32_t w[4];
    int n = tb_disp_words(b, ch, i, w);
    for (int k = 0; k < n; k++) {
      tb_wb_write(KM_DISP_ENTRY(ch, i, k), w[k]);
      if (crc_word) crc = crc_word(crc, w[k]);
    }
  }
  return crc;
}
