/* Top-level testbench: counter reads while traffic runs. opt ctr_poll <reads in flight>: per-VL
 * counters never fall and never pass the model's count [R5]. opt ctr_clear <reads in flight>:
 * READ_CLEAR set, per-VL and port counters read in turn, each value added to its counter's sum;
 * the end-of-test readback then checks sum + last value against the model exactly. */
#include "km_regs.h"
#include "km_tb.h"

static const uint32_t poll_word[KMM_NUM_VC] = {KM_VC_TX,        KM_VC_TX_DROP,   KM_VC_RX_OK,
                                               KM_VC_TT_RX,     KM_VC_TT_DROP,   KM_VC_BAG_VIOL,
                                               KM_VC_INTEGRITY, KM_VC_REDUNDANT, KM_VC_MFS_DROP};
static int poll_out;

#define TB_POLL_PORT 100  /* tag b of a port word read; + 100 more for an octet HI word */

/* the next port word in (channel, counter) order; octet counters as an LO, HI pair */
static void poll_port(tb_poll_t *p) {
  int ch = p->next_ch, k = p->next_pk;
  tb_wb_read(KM_PORT_CTR_ADDR(ch, tb_port_word[k]), TB_RD_POLL, ch, TB_POLL_PORT + k);
  poll_out++;
  if (k >= KMM_PC_TX_OCTETS) {
    tb_wb_read(KM_PORT_CTR_ADDR(ch, tb_port_word[k] + 1), TB_RD_POLL, ch, 2 * TB_POLL_PORT + k);
    poll_out++;
  }
  if (++p->next_pk == KMM_NUM_PC) {
    p->next_pk = 0;
    if (++p->next_ch == tb.cfg.num_ch) {
      p->next_ch = 0;
      p->on_ports = 0;
    }
  }
}

void tb_poll_tick(void) {
  tb_poll_t *p = &tb.poll;
  if (!p->on || tb.phase != TB_P_RUN) return;
  if (p->clear && !p->clear_set) {
    tb_wb_write(KM_STATS_STATUS, KM_STATS_STATUS_READ_CLEAR);
    p->clear_set = 1;
  }
  while (poll_out < p->on) {
    if (p->on_ports) {
      poll_port(p);
      continue;
    }
    int tries = 0;
    while (!tb.cfg.vl[p->next_vl].valid && tries++ < tb.cfg.num_vl)
      p->next_vl = (p->next_vl + 1) % tb.cfg.num_vl;
    if (!tb.cfg.vl[p->next_vl].valid) return;
    tb_wb_read(KM_VL_CTR_ADDR(p->next_vl, poll_word[p->next_k]), TB_RD_POLL, p->next_vl,
               p->next_k);
    poll_out++;
    if (++p->next_k == KMM_NUM_VC) {
      p->next_k = 0;
      int prev = p->next_vl;
      do p->next_vl = (p->next_vl + 1) % tb.cfg.num_vl;
      while (!tb.cfg.vl[p->next_vl].valid && p->next_vl != prev);
      if (p->clear && p->next_vl <= prev) p->on_ports = 1;  // every VL done: the ports next
    }
  }
}

/* a READ_CLEAR read of a port word: its value is the count since the last clear */
static void port_cleared(tb_poll_t *p, int ch, int b, uint32_t data) {
  if (b >= 2 * TB_POLL_PORT) {
    int k = b - 2 * TB_POLL_PORT;
    p->cleared_pc[ch][k] += (uint64_t)data << 32 | p->octet_lo[ch][k];
    return;
  }
  int k = b - TB_POLL_PORT;
  if (k >= KMM_PC_TX_OCTETS) {
    p->octet_lo[ch][k] = data;
    return;
  }
  p->cleared_pc[ch][k] += data;
  // receive counters only: the block counts a sent frame before the tb sees it leave the PHY
  static const int rx_side[] = {KMM_PC_RX,        KMM_PC_FCS_ERR,   KMM_PC_RUNT,
                                KMM_PC_OVERSIZE,  KMM_PC_PHY_ERR,   KMM_PC_PAUSE_RX,
                                KMM_PC_NO_BUFFER, KMM_PC_UNKNOWN_VL, KMM_PC_ADDR_DROP,
                                KMM_PC_PCF_RX,    KMM_PC_PCF_DROP};
  int rx = 0;
  for (unsigned i = 0; i < sizeof(rx_side) / sizeof(rx_side[0]); i++) rx |= rx_side[i] == k;
  if (rx && p->cleared_pc[ch][k] > tb.es.pc[ch][k])
    tb_error("port %d counter %s: %llu read and cleared under load, the model has counted %llu",
             ch, kmm_pc_name[k], (unsigned long long)p->cleared_pc[ch][k],
             (unsigned long long)tb.es.pc[ch][k]);
}

/* the model counts at the SFD or the host's eop, the block after the frame's end */
void tb_poll_read_done(const tb_wb_tag_t *t, uint32_t data) {
  tb_poll_t *p = &tb.poll;
  poll_out--;
  p->reads++;
  if (t->b >= TB_POLL_PORT) {
    port_cleared(p, t->a, t->b, data);
    return;
  }
  uint64_t model = tb.es.vc[t->a][t->b];
  if (p->clear) {
    p->cleared_vl[t->a][t->b] += data;
    if (p->cleared_vl[t->a][t->b] > model)
      tb_error("VL %d counter %s: %llu read and cleared under load, the model has counted %llu",
               t->a, kmm_vc_name[t->b], (unsigned long long)p->cleared_vl[t->a][t->b],
               (unsigned long long)model);
    return;
  }
  if (data < p->last[t->a][t->b])
    tb_error("VL %d counter %s read %u under load, below the %u read before", t->a,
             kmm_vc_name[t->b], data, p->last[t->a][t->b]);
  if ((uint64_t)data > model)
    tb_error("VL %d counter %s read %u under load, the model has counted %llu", t->a,
             kmm_vc_name[t->b], data, (unsigned long long)model);
  p->last[t->a][t->b] = data;
}
