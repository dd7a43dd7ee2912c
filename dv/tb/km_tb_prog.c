/* Register programming over Wishbone through the block's register header, and counter readback
 * checked against the reference model. */
#include <string.h>

#include "km_regs.h"
#include "km_tb.h"

static const int rate_code[KMM_NUM_RATE] = {KM_RATE_10G, KM_RATE_1G, KM_RATE_100M};

/* Port counter words in model order (octet counters read LO, which latches HI, then HI). */
const uint32_t tb_port_word[KMM_NUM_PC] = {
    KM_PC_TX,         KM_PC_RX,        KM_PC_FCS_ERR,  KM_PC_RUNT,     KM_PC_OVERSIZE,
    KM_PC_PHY_ERR,    KM_PC_PAUSE_RX,  KM_PC_ABORT,    KM_PC_UNDERRUN, KM_PC_NO_BUFFER,
    KM_PC_UNKNOWN_VL, KM_PC_ADDR_DROP, KM_PC_PCF_RX,   KM_PC_PCF_DROP, KM_PC_HOL_DROP,
    KM_PC_TT_EMPTY,   KM_PC_TT_LATE,   KM_PC_TT_FLUSH, KM_PC_Q_DROP,   KM_PC_SHUFFLE_LATE,
    KM_PC_PHY_DEAD,   KM_PC_SFD_DROP,  KM_PC_ADAPTER_DROP, KM_PC_TX_VL_DROP, KM_PC_TX_OCTETS_LO,
    KM_PC_RX_OCTETS_LO};

static const uint32_t vl_word[KMM_NUM_VC] = {KM_VC_TX,        KM_VC_TX_DROP,   KM_VC_RX_OK,
                                             KM_VC_TT_RX,     KM_VC_TT_DROP,   KM_VC_BAG_VIOL,
                                             KM_VC_INTEGRITY, KM_VC_REDUNDANT, KM_VC_MFS_DROP};

uint32_t tb_vl_flags(const kmm_vl_t *v) {
  uint32_t w = 0;
  if (v->valid) w |= KM_VLF_VALID;
  if (v->tx_en) w |= KM_VLF_TX_EN;
  if (v->rx_en) w |= KM_VLF_RX_EN;
  w |= ((uint32_t)(v->cls == KMM_CLS_RC ? KM_VLF_CLS_RC : KM_VLF_CLS_TT) << KM_VLF_CLS_SHIFT) &
       KM_VLF_CLS_MASK;
  if (v->deliver_all) w |= KM_VLF_DELIVER_ALL;
  if (v->integrity) w |= KM_VLF_INTEGRITY;
  w |= ((uint32_t)v->prio << KM_VLF_PRIO_SHIFT) & KM_VLF_PRIO_MASK;
  w |= ((uint32_t)v->mask << KM_VLF_MASK_SHIFT) & KM_VLF_MASK_MASK;
  w |= ((uint32_t)v->vl_id << KM_VL_ID_SHIFT) & KM_VL_ID_MASK;
  return w;
}

/* Reset values of the register map (doc/regs.rst), read before anything is written. The pool
 * and reference limits scale with the buffer's 64-byte cells. */
typedef struct {
  uint32_t addr, value;
} tb_reg_reset_t;

static tb_reg_reset_t reset_reg[160];
static int reset_reg_n;

static void reset_add(uint32_t addr, uint32_t value) {
  if (reset_reg_n < (int)(sizeof(reset_reg) / sizeof(reset_reg[0])))
    reset_reg[reset_reg_n++] = (tb_reg_reset_t){addr, value};
}

static void tb_read_reset_values(void) {
  const kmm_cfg_t *c = &tb.cfg;
  uint32_t cells = (uint32_t)c->buf_bytes / 64u;
  static const uint32_t zero[] = {KM_CTRL, KM_CH_EN, KM_BANK, KM_RATE, KM_RATE_ACTIVE,
                                  KM_CT_MARKER, KM_PCF_VL_ID, KM_STATION_MAC_LO,
                                  KM_STATION_MAC_HI, KM_SYNC_CTRL, KM_OWN_MEMBERSHIP, KM_CC_LOG2,
                                  KM_SM_DISPATCH, KM_HOST_CORR, KM_INT_WINDOW, KM_MEMB_IGNORE,
                                  KM_COMMIT_CYCLE, KM_COMMIT_CRC, KM_COMMIT_STATUS,
                                  KM_IRQ_ENABLE, KM_DIAG_CTRL};
  reset_reg_n = 0;
  reset_add(KM_VERSION, KM_VERSION_VALUE);
  for (size_t i = 0; i < sizeof(zero) / sizeof(zero[0]); i++) reset_add(zero[i], 0);
  reset_add(KM_IC_DUR, 20000);
  reset_add(KM_MAX_TX_DELAY, 5000);
  reset_add(KM_PRECISION, 40);
  reset_add(KM_EXPECTED_PIT, 5000);
  reset_add(KM_COLDSTART_TIMEOUT, 60000);
  reset_add(KM_LISTEN_TIMEOUT, 100000);
  reset_add(KM_CS_OFFSET, 5000);
  reset_add(KM_CA_OFFSET, 5000);
  reset_add(KM_THRESHOLDS, 0x0201);
  reset_add(KM_PI_SHIFT, 0x0402);
  reset_add(KM_SLEW_MAX, 0x020000);
  for (int ch = 0; ch < c->num_ch; ch++) {
    reset_add(KM_WIRE_DELAY(ch), 0);
    for (int r = 0; r < KMM_NUM_RATE; r++) {
      reset_add(KM_TX_DELAY(ch, r), 0);
      reset_add(KM_RX_DELAY(ch, r), 0);
    }
    for (int k = 0; k < 3; k++) reset_add(KM_REF_LIMIT(ch, k), cells);
  }
  reset_add(KM_LEAD, 2000);
  reset_add(KM_HOL_TIMEOUT, 1000000);
  for (int r = 0; r < KMM_NUM_RATE; r++) {
    reset_add(KM_LAUNCH_COMP(r), 0);
    reset_add(KM_PATH_LAT(r), 0);
  }
  for (int i = 0; i < 6; i++) reset_add(KM_POOL_LIMIT(i), cells / 6);
  reset_add(KM_COMMIT_LEAD, 200000);
  reset_add(KM_TRANSITION, 10000);
  reset_add(KM_DIAG_PERIOD, 1000);
  for (int i = 0; i < reset_reg_n; i++) tb_wb_read(reset_reg[i].addr, TB_RD_RESET, i, 0);
  // TIME_LO latches TIME_HI: time_ns[63:32], 0 until 2^32 ns after reset
  tb_wb_read(KM_TIME_LO, TB_RD_RESET, -1, 0);
  tb_wb_read(KM_TIME_HI, TB_RD_RESET, -2, 0);
  printf("tb: reading %d register reset values and TIME_HI\n", reset_reg_n);
}

static void tb_reset_read_done(const tb_wb_tag_t *t, uint32_t data) {
  if (t->a == -1) return;
  uint32_t addr = t->a == -2 ? KM_TIME_HI : reset_reg[t->a].addr;
  uint32_t want = t->a == -2 ? 0 : reset_reg[t->a].value;
  if (data != want)
    tb_error("register 0x%03x reads 0x%08x after reset, expected 0x%08x", addr, data, want);
}

/* After reset the block is disabled and bank 0 active, so every table write lands in bank 1;
 * selecting bank 1 then makes it active. Table RAMs are not reset: every entry is written. */
void tb_program(void) {
  const kmm_cfg_t *c = &tb.cfg;
  tb_wb_read(KM_ID, TB_RD_ID, 0, 0);
  tb_wb_read(KM_CFG0, TB_RD_CFG0, 0, 0);
  if (tb.reset_regs) tb_read_reset_values();
  tb_wb_write(KM_CTRL, 0);
  tb_wb_write(KM_CT_MARKER, c->ct_marker);
  tb_wb_write(KM_PCF_VL_ID, c->pcf_vl_id);
  tb_wb_write(KM_STATION_MAC_LO, (uint32_t)c->station_mac);
  tb_wb_write(KM_STATION_MAC_HI, (uint32_t)(c->station_mac >> 32) & 0xFFFF);
  tb_wb_write(KM_SYNC_CTRL, ((uint32_t)c->role << KM_SYNC_CTRL_ROLE_SHIFT) |
                                ((uint32_t)c->sync_domain << KM_SYNC_CTRL_DOMAIN_SHIFT) |
                                ((uint32_t)c->sync_priority << KM_SYNC_CTRL_PRIORITY_SHIFT));
  tb_wb_write(KM_OWN_MEMBERSHIP, c->own_membership);
  tb_wb_write(KM_IC_DUR, c->ic_dur);
  tb_wb_write(KM_CC_LOG2, c->cc_log2);
  tb_wb_write(KM_MAX_TX_DELAY, c->max_tx_delay);
  tb_wb_write(KM_PRECISION, c->precision);
  tb_wb_write(KM_SM_DISPATCH, c->sm_dispatch);
  tb_wb_write(KM_EXPECTED_PIT, c->expected_pit);
  tb_syncchk_program();
  tb_wb_write(KM_LEAD, c->lead);
  tb_wb_write(KM_HOL_TIMEOUT, c->hol_timeout);
  for (int r = 0; r < KMM_NUM_RATE; r++) {
    tb_wb_write(KM_LAUNCH_COMP(r), c->launch_comp[r]);
    tb_wb_write(KM_PATH_LAT(r), c->path_lat[r]);
  }
  for (int i = 0; i < 6; i++)
    if (c->pool_limit[i]) tb_wb_write(KM_POOL_LIMIT(i), (uint32_t)c->pool_limit[i]);
  for (int ch = 0; ch < c->num_ch; ch++) {
    for (int k = 0; k < 3; k++)  // only limits a case sets; the reset value is no limit
      if (c->ref_limit[ch][k] < (1 << 20))
        tb_wb_write(KM_REF_LIMIT(ch, k), (uint32_t)c->ref_limit[ch][k]);
    tb_wb_write(KM_WIRE_DELAY(ch), c->wire_delay[ch]);
    for (int r = 0; r < KMM_NUM_RATE; r++) {
      tb_wb_write(KM_TX_DELAY(ch, r), c->tx_delay[ch][r]);
      tb_wb_write(KM_RX_DELAY(ch, r), c->rx_delay[ch][r]);
    }
  }
  for (int v = 0; v < c->num_vl; v++) {
    const kmm_vl_t *e = &c->vl[v];
    tb_wb_write(KM_VL_ADDR(v, KM_VLW_FLAGS), e->valid ? tb_vl_flags(e) : 0);
    if (!e->valid) continue;  // the other words of an invalid entry are never read
    tb_wb_write(KM_VL_ADDR(v, KM_VLW_SIZE),
                ((uint32_t)e->mfs & KM_VLS_MFS_MASK) |
                    (((uint32_t)e->rc_depth << KM_VLS_RC_DEPTH_SHIFT) & KM_VLS_RC_DEPTH_MASK) |
                    (((uint32_t)e->mcfl << KM_VLS_MCFL_SHIFT) & KM_VLS_MCFL_MASK));
    tb_wb_write(KM_VL_ADDR(v, KM_VLW_BAG), e->bag);
    tb_wb_write(KM_VL_ADDR(v, KM_VLW_JIT), e->jitter_tol);
    tb_wb_write(KM_VL_ADDR(v, KM_VLW_SKEW), e->skew_max);
  }
  uint32_t rate = 0;
  for (int ch = 0; ch < c->num_ch; ch++) {
    tb_disp_write(c, ch, 0, NULL);
    tb_wb_write(KM_DISP_COUNT(ch), (uint32_t)c->disp_n[ch]);
    for (int i = 0; i < c->acc_n[ch]; i++) {
      const kmm_acc_t *e = &c->acc[ch][i];
      tb_wb_write(KM_ACC_ENTRY(ch, i, 0), e->open);
      tb_wb_write(KM_ACC_ENTRY(ch, i, 1), e->close);
      tb_wb_write(KM_ACC_ENTRY(ch, i, 2), (uint32_t)e->vl);
    }
    tb_wb_write(KM_ACC_COUNT(ch), (uint32_t)c->acc_n[ch]);
    rate |= ((uint32_t)rate_code[c->rate[ch]] << KM_RATE_SHIFT(ch)) & KM_RATE_MASK(ch);
  }
  tb_wb_write(KM_RATE, rate);
  tb_wb_write(KM_BANK, KM_BANK_SEL);
  // counters are RAM and flops that a reset may leave anywhere: clear the ones we check
  for (int ch = 0; ch < c->num_ch; ch++)
    for (int k = 0; k < KMM_NUM_PC; k++) tb_wb_write(KM_PORT_CTR_ADDR(ch, tb_port_word[k]), 0);
  tb_wb_write(KM_STATS_STATUS, 0);  // clears the sticky overflow
  for (int v = 0; v < c->num_vl; v++)
    if (c->vl[v].valid)
      for (int k = 0; k < KMM_NUM_VC; k++) tb_wb_write(KM_VL_CTR_ADDR(v, vl_word[k]), 0);
}

void tb_enable(void) {
  tb_wb_write(KM_CH_EN, (uint32_t)tb.cfg.ch_en);
  tb_wb_write(KM_CTRL, KM_CTRL_EN | (tb.cfg.be_promisc ? KM_CTRL_BE_PROMISC : 0));
  tb_diag_enable();
}

void tb_readback(void) {
  const kmm_cfg_t *c = &tb.cfg;
  tb_wb_read(KM_STATS_STATUS, TB_RD_STATS, 0, 0);
  tb.quiet.port_out = 1;
  for (int ch = 0; ch < c->num_ch; ch++)
    for (int k = 0; k < KMM_NUM_PC; k++) {
      tb_wb_read(KM_PORT_CTR_ADDR(ch, tb_port_word[k]), TB_RD_PORT, ch, k);
      tb.quiet.port_out++;
      if (k >= KMM_PC_TX_OCTETS) {  // the high word, latched by the low read
        tb_wb_read(KM_PORT_CTR_ADDR(ch, tb_port_word[k] + 1), TB_RD_PORT, ch, k + 100);
        tb.quiet.port_out++;
      }
    }
  for (int v = 0; v < c->num_vl; v++) {
    if (!c->vl[v].valid) continue;
    for (int k = 0; k < KMM_NUM_VC; k++) tb_wb_read(KM_VL_CTR_ADDR(v, vl_word[k]), TB_RD_VL, v, k);
  }
}

/* Counters the model cannot pin down exactly are range-checked. */
static uint32_t octet_lo[KMM_MAX_CH][KMM_NUM_PC];

void tb_wb_read_done(const tb_wb_tag_t *t, uint32_t data, int err) {
  if (t->kind == TB_RD_PORT || t->kind == TB_RD_STATS) tb_quiet_port_answer();
  if (t->kind == TB_RD_VLPOLL) {
    tb_vlpoll_read_done(t, data, err);
    return;
  }
  if (err) {
    tb_error("WB read error (kind %d, %d, %d)", t->kind, t->a, t->b);
    return;
  }
  if (t->kind == TB_RD_POLL) {
    tb_poll_read_done(t, data);
    return;
  }
  if (t->kind == TB_RD_DIAG) {
    tb_diag_read_done(t, data);
    return;
  }
  if (t->kind == TB_RD_SYNC) {
    tb_syncchk_read_done(t, data);
    return;
  }
  if (t->kind == TB_RD_RESET) {
    tb_reset_read_done(t, data);
    return;
  }
  if (t->kind >= TB_RD_COMMIT) {
    tb_commit_read_done(t, data);
    return;
  }
  if (t->kind == TB_RD_ID) {
    if (data != KM_ID_VALUE) tb_error("ID register reads 0x%08x, expected 0x%08x", data, KM_ID_VALUE);
  } else if (t->kind == TB_RD_CFG0) {
    uint32_t nch = (data & KM_CFG0_NUM_CH_MASK) >> KM_CFG0_NUM_CH_SHIFT;
    uint32_t nvl = (data & KM_CFG0_NUM_VL_MASK) >> KM_CFG0_NUM_VL_SHIFT;
    if ((int)nch != tb.cfg.num_ch || (int)nvl != tb.cfg.num_vl)
      tb_error("CFG0 reads %u channels %u VLs, the build has %d and %d", nch, nvl, tb.cfg.num_ch,
               tb.cfg.num_vl);
  } else if (t->kind == TB_RD_STATS) {
    if (data & KM_STATS_STATUS_OVF) tb_error("statistics event FIFO overflowed: counts lost");
  } else if (t->kind == TB_RD_PORT) {
    int ch = t->a, k = t->b;
    if (k >= 100) {
      uint64_t got = ((uint64_t)data << 32 | octet_lo[ch][k - 100]) + tb.poll.cleared_pc[ch][k - 100];
      uint64_t want = tb.es.pc[ch][k - 100];
      // a frame cut by a stopped receive clock counts the bytes the MAC got
      uint64_t slack = k - 100 == KMM_PC_RX_OCTETS ? tb.es.rx_octets_slack[ch] : 0;
      if (got > want + tb_phy_ctr_slack(ch, k - 100) || got + slack < want)
        tb_error("port %d counter %s = %llu, model %llu", ch, kmm_pc_name[k - 100],
                 (unsigned long long)got, (unsigned long long)want);
      return;
    }
    if (k >= KMM_PC_TX_OCTETS) {
      octet_lo[ch][k] = data;
      return;
    }
    uint64_t want = tb.es.pc[ch][k];
    uint64_t dead = tb_phy_ctr_slack(ch, k);  // frames a dead PHY clock took, counted somewhere
    uint64_t got = data + tb.poll.cleared_pc[ch][k];  // plus what READ_CLEAR polls took
    dead += tb_line_ctr_slack(ch, k);  // lateness the model leaves to the block's judgement
    if (k == KMM_PC_TT_EMPTY) {
      // the block may dispatch empty slots between its enable and the first traffic cycle
      uint64_t cycles = (uint64_t)((tb.t0 - tb.enable_dut) / (double)kmm_cc_dur(&tb.es)) + 2;
      uint64_t slack = cycles * (uint64_t)tb.cfg.disp_n[ch] + dead + tb.sc.tt_empty_slack[ch];
      // the model stops staging at the readback's start, the block goes on staging (empty) slots
      // of its active tables until this answer
      double ahead = tb.now_dut + (double)tb.es.cfg.lead - (double)tb.es.stage_done_until[ch];
      if (ahead > 0.0)
        slack += ((uint64_t)(ahead / (double)kmm_cc_dur(&tb.es)) + 1) *
                 (uint64_t)tb.es.cfg.disp_n[ch];
      if (got < want || got > want + slack)
        tb_error("port %d counter tt_empty = %llu, model %llu (+%llu before traffic)", ch,
                 (unsigned long long)got, (unsigned long long)want, (unsigned long long)slack);
      return;
    }
    if (dead) {
      if (got < want || got > want + dead)
        tb_error("port %d counter %s = %llu, model %llu (+%llu allowed: dead clock, lateness)", ch,
                 kmm_pc_name[k], (unsigned long long)got, (unsigned long long)want,
                 (unsigned long long)dead);
      return;
    }
    if (got != (want > 0xFFFFFFFFull ? 0xFFFFFFFFull : want))
      tb_error("port %d counter %s = %llu, model %llu", ch, kmm_pc_name[k], (unsigned long long)got,
               (unsigned long long)want);
  } else if (t->kind == TB_RD_VL) {
    uint64_t want = tb.es.vc[t->a][t->b];
    int drop = t->b == KMM_VC_TT_DROP || t->b == KMM_VC_BAG_VIOL || t->b == KMM_VC_INTEGRITY ||
               t->b == KMM_VC_MFS_DROP;
    if (tb.rx_no_drop && drop && (data || want))  // the case sends only legal frames
      tb_error("VL %d dropped received frames: %s = %u (model %llu), none expected", t->a,
               kmm_vc_name[t->b], data, (unsigned long long)want);
    uint64_t got = data + tb.poll.cleared_vl[t->a][t->b];  // plus what READ_CLEAR polls took
    if (got != want)
      tb_error("VL %d counter %s = %llu, model %llu", t->a, kmm_vc_name[t->b],
               (unsigned long long)got, (unsigned long long)want);
  }
}
