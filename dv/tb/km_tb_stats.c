/* Top-level testbench: per-VL counter reads while traffic runs (opt ctr_poll <reads in flight>):
 * each value never falls and never passes the model's count [R5]; the end-of-test readback
 * then checks every counter exactly. */
#include "km_regs.h"
#include "km_tb.h"

static const uint32_t poll_word[KMM_NUM_VC] = {KM_VC_TX,        KM_VC_TX_DROP,   KM_VC_RX_OK,
                                               KM_VC_TT_RX,     KM_VC_TT_DROP,   KM_VC_BAG_VIOL,
                                               KM_VC_INTEGRITY, KM_VC_REDUNDANT, KM_VC_MFS_DROP};
static int poll_out;

void tb_poll_tick(void) {
  tb_poll_t *p = &tb.poll;
  if (!p->on || tb.phase != TB_P_RUN) return;
  while (poll_out < p->on) {
    int tries = 0;
    while (!tb.cfg.vl[p->next_vl].valid && tries++ < tb.cfg.num_vl)
      p->next_vl = (p->next_vl + 1) % tb.cfg.num_vl;
    if (!tb.cfg.vl[p->next_vl].valid) return;
    tb_wb_read(KM_VL_CTR_ADDR(p->next_vl, poll_word[p->next_k]), TB_RD_POLL, p->next_vl,
               p->next_k);
    poll_out++;
    if (++p->next_k == KMM_NUM_VC) {
      p->next_k = 0;
      p->next_vl = (p->next_vl + 1) % tb.cfg.num_vl;
    }
  }
}

/* the model counts at the SFD or the host's eop, the block after the frame's end */
void tb_poll_read_done(const tb_wb_tag_t *t, uint32_t data) {
  tb_poll_t *p = &tb.poll;
  poll_out--;
  p->reads++;
  uint64_t model = tb.es.vc[t->a][t->b];
  if (data < p->last[t->a][t->b])
    tb_error("VL %d counter %s read %u under load, below the %u read before", t->a,
             kmm_vc_name[t->b], data, p->last[t->a][t->b]);
  if ((uint64_t)data > model)
    tb_error("VL %d counter %s read %u under load, the model has counted %llu", t->a,
             kmm_vc_name[t->b], data, (unsigned long long)model);
  p->last[t->a][t->b] = data;
}
