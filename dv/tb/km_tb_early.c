/* Host accesses around reset (opt wb_early 1: from the first cycle out of reset, 2: while reset
 * is held, the master live): register reads and VL-table writes and reads that meet the
 * Wishbone reset and the table owners' clear. Every request is answered once, with its data. */
#include <string.h>

#include "km_regs.h"
#include "km_tb.h"

#define TB_EARLY_VL 5          /* VL entry written and read back */
#define TB_EARLY_ROUNDS 4

static struct {
  int on, issued, answered;
  uint32_t want[3 * TB_EARLY_ROUNDS];
} early;

int tb_early_opt(const char *name, uint64_t v) {
  if (strcmp(name, "wb_early")) return 0;
  early.on = (int)v;
  return 1;
}

/* one round: ID, then the entry's BAG and jitter words written and read back with the round's
 * values (its flags stay invalid; the case programs the entry later) */
static void queue_requests(void) {
  static const int words[2] = {KM_VLW_BAG, KM_VLW_JIT};
  for (int r = 0; r < TB_EARLY_ROUNDS; r++) {
    early.want[early.issued] = KM_ID_VALUE;
    tb_wb_read(KM_ID, TB_RD_EARLY, early.issued++, 0);
    for (int k = 0; k < 2; k++) {
      int w = words[k];
      uint32_t x = 1000u * (uint32_t)(r + 1) + 10u * (uint32_t)w + TB_EARLY_VL;
      tb_wb_write(KM_VL_ADDR(TB_EARLY_VL, w), x);
      early.want[early.issued] = x;
      tb_wb_read(KM_VL_ADDR(TB_EARLY_VL, w), TB_RD_EARLY, early.issued++, 0);
    }
  }
  printf("tb: %d reads and %d writes queued %s\n", early.issued, early.issued - TB_EARLY_ROUNDS,
         early.on == 2 ? "while reset is held" : "from the first cycle after reset");
}

void tb_early_issue(void) {
  if (early.on == 1 && !early.issued) queue_requests();
}

void tb_early_issue_in_reset(void) {
  if (early.on == 2 && !early.issued) queue_requests();
}

void tb_early_done(const tb_wb_tag_t *t, uint32_t data, int err) {
  early.answered++;
  if (err) tb_error("early read %d answered ERR", t->a);
  else if (data != early.want[t->a])
    tb_error("early read %d returned 0x%08x, expected 0x%08x (another request's answer?)", t->a,
             data, early.want[t->a]);
}

void tb_early_final(void) {
  if (early.on && early.answered != early.issued)
    tb_error("%d of %d early reads answered", early.answered, early.issued);
}
