/* Top-level testbench: cycle-targeted bank commits (shadow load, image CRC by zlib, status
 * checks, the model's swap at the named cycle) and the permanence-log check of received PCFs. */
#include <math.h>
#include <stdlib.h>
#include <string.h>
#include <zlib.h>

#include "km_regs.h"
#include "km_tb.h"

#define TB_TRANSITION_RESET 10000u  /* TRANSITION reset value, ns */
#define TB_FAIL_CHECK_NS 20000.0    /* a refused commit is judged this long after COMMIT */
#define TB_DONE_CHECK_NS 1000.0     /* DONE is read this long after TRANSITION ends */
#define TB_TRANS_TOL_NS 8.0         /* TRANSITION's end compare and status register, 4 cycles */
#define TB_TRANS_READ 10            /* tag b of a trans_poll read: this plus its slot */

/* DONE follows TRANSITION and the post-swap settle pass, at most 128 + SETTLE_MAX cycles a VL
   (SETTLE_MAX = 17 + NUM_CH, units/buf.rst) */
static double done_after(void) {
  double pass = (128.0 + (17.0 + tb.cfg.num_ch) * tb.cfg.num_vl) * 2.0;
  return (pass > (double)tb.es.transition ? pass : (double)tb.es.transition) + TB_DONE_CHECK_NS;
}
#define TB_PERM_LOG_DEPTH 16
#define TB_PERM_POS_TOL_NS 24.0     /* two receive stamp errors */

static const uint32_t rate_code[KMM_NUM_RATE] = {KM_RATE_10G, KM_RATE_1G, KM_RATE_100M};

static uint32_t crc_word(uint32_t crc, uint32_t w) {
  const uint8_t b[4] = {(uint8_t)w, (uint8_t)(w >> 8), (uint8_t)(w >> 16), (uint8_t)(w >> 24)};
  return (uint32_t)crc32(crc, b, 4);  // image words go least significant byte first
}

/* VL table words 0-4 as the register map lays them out; an invalid entry is all zero. */
static uint32_t vl_table_word(const kmm_vl_t *v, int w) {
  if (!v->valid) return 0;
  switch (w) {
    case KM_VLW_FLAGS: {
      uint32_t f = KM_VLF_VALID;
      if (v->tx_en) f |= KM_VLF_TX_EN;
      if (v->rx_en) f |= KM_VLF_RX_EN;
      f |= ((uint32_t)(v->cls == KMM_CLS_RC ? KM_VLF_CLS_RC : KM_VLF_CLS_TT) << KM_VLF_CLS_SHIFT) &
           KM_VLF_CLS_MASK;
      if (v->deliver_all) f |= KM_VLF_DELIVER_ALL;
      if (v->integrity) f |= KM_VLF_INTEGRITY;
      f |= ((uint32_t)v->prio << KM_VLF_PRIO_SHIFT) & KM_VLF_PRIO_MASK;
      f |= ((uint32_t)v->mask << KM_VLF_MASK_SHIFT) & KM_VLF_MASK_MASK;
      return f | (((uint32_t)v->vl_id << KM_VL_ID_SHIFT) & KM_VL_ID_MASK);
    }
    case KM_VLW_SIZE:
      return ((uint32_t)v->mfs & KM_VLS_MFS_MASK) |
             (((uint32_t)v->rc_depth << KM_VLS_RC_DEPTH_SHIFT) & KM_VLS_RC_DEPTH_MASK) |
             (((uint32_t)v->mcfl << KM_VLS_MCFL_SHIFT) & KM_VLS_MCFL_MASK);
    case KM_VLW_BAG: return v->bag;
    case KM_VLW_JIT: return v->jitter_tol;
    default: return v->skew_max;
  }
}

static uint32_t rate_word(const kmm_cfg_t *b) {
  uint32_t r = 0;
  for (int ch = 0; ch < b->num_ch; ch++)
    r |= (rate_code[b->rate[ch]] << KM_RATE_SHIFT(ch)) & KM_RATE_MASK(ch);
  return r;
}

/* The image last written in full into each physical bank: a VL word it already holds is not
 * written again (flight: 5,120 VL words a commit). */
static const kmm_cfg_t *bank_img[2];

/* Writes the image of bank b into the shadow bank; returns zlib's CRC-32 of the image in the
 * specification's order. Every VL word is written the first time: the table RAMs are not reset. */
static uint32_t load_shadow(const kmm_cfg_t *b) {
  int shadow = tb.cm.active_bank ^ 1;
  const kmm_cfg_t *had = bank_img[shadow];
  bank_img[shadow] = b;
  uint32_t crc = (uint32_t)crc32(0L, Z_NULL, 0);
  for (int ch = 0; ch < b->num_ch; ch++) {
    // a count-check case: the count word says one entry more than the table holds
    int bad = tb.cm.bad_count_ch == ch;
    uint32_t disp_n = bad && tb.cm.bad_count_code == KM_COMMIT_DISP_COUNT
                          ? (uint32_t)b->num_sched + 1u : (uint32_t)b->disp_n[ch];
    uint32_t acc_n = bad && tb.cm.bad_count_code == KM_COMMIT_ACC_COUNT
                         ? (uint32_t)b->num_acc + 1u : (uint32_t)b->acc_n[ch];
    crc = crc_word(crc, disp_n);
    crc = tb_disp_write(b, ch, crc, crc_word);
    tb_wb_write(KM_DISP_COUNT(ch), disp_n);
    crc = crc_word(crc, acc_n);
    for (int i = 0; i < b->acc_n[ch]; i++) {
      const kmm_acc_t *e = &b->acc[ch][i];
      tb_wb_write(KM_ACC_ENTRY(ch, i, 0), e->open);
      tb_wb_write(KM_ACC_ENTRY(ch, i, 1), e->close);
      tb_wb_write(KM_ACC_ENTRY(ch, i, 2), (uint32_t)e->vl);
      crc = crc_word(crc_word(crc_word(crc_word(crc, e->open), e->close), (uint32_t)e->vl), 0);
    }
    tb_wb_write(KM_ACC_COUNT(ch), acc_n);
  }
  for (int v = 0; v < b->num_vl; v++)
    for (int w = 0; w < 5; w++) {
      uint32_t x = vl_table_word(&b->vl[v], w);
      if (!had || vl_table_word(&had->vl[v], w) != x) tb_wb_write(KM_VL_ADDR(v, w), x);
      crc = crc_word(crc, x);
    }
  for (int ch = 0; ch < b->num_ch; ch++) crc = crc_word(crc, rate_code[b->rate[ch]]);
  tb_wb_write(KM_RATE, rate_word(b));
  return crc;
}

static void issue(int idx) {
  tb_commit_state_t *cm = &tb.cm;
  tb_commit_t *m = &cm->commit[idx];
  const kmm_cfg_t *b = m->bank ? cm->bank[m->bank] : &tb.cfg;
  cm->bad_next_ch = m->bad_next ? m->err_ch : -1;
  cm->bad_next_entry = m->bad_entry;
  cm->bad_next_ns = m->bad_ns;
  int count_case = m->kind == TB_COMMIT_CODE && (m->err_code == KM_COMMIT_DISP_COUNT ||
                                                 m->err_code == KM_COMMIT_ACC_COUNT);
  cm->bad_count_ch = count_case ? m->err_ch : -1;
  cm->bad_count_code = m->err_code;
  uint32_t crc = load_shadow(b);
  cm->bad_next_ch = -1;
  cm->bad_count_ch = -1;
  m->target = kmm_cc_index(&tb.es, tb.t0) + m->cycle_rel;
  if (tb.sc.on)  // a client's cycles start at its integration: counted from the current cycle
    m->target = kmm_cc_index(&tb.es, (uint64_t)tb.now_dut) + m->cycle_rel;
  tb_wb_write(KM_COMMIT_CRC, m->kind == TB_COMMIT_CRC ? crc ^ 0x00010000u : crc);
  tb_wb_write(KM_COMMIT_CYCLE, (uint32_t)m->target);
  tb_wb_write(KM_COMMIT, KM_COMMIT_START);
  m->issued = 1;
  if (m->kind == TB_COMMIT_OK || m->kind == TB_COMMIT_MOVEFAIL || m->kind == TB_COMMIT_CC_LEN) {
    kmm_es_commit(&tb.es, b, m->target);
    cm->active_bank ^= 1;
    m->exp_rate = rate_word(b);
    m->check_at = (double)kmm_cc_start(&tb.es, m->target) + done_after();
  } else {
    m->exp_rate = rate_word(tb.es.pend ? tb.es.pend_cfg : &tb.es.cfg);
    m->check_at = tb.now_dut + TB_FAIL_CHECK_NS;
    if (m->check_rel) m->check_at = (double)(tb.t0 + m->check_rel);
    if (m->kind == TB_COMMIT_RECHECK)  // armed first, after the image walk; the jump comes later
      m->arm_check_at = tb.now_dut + TB_FAIL_CHECK_NS;
  }
  m->exp_active = cm->active_bank;
  printf("tb: commit %d of bank %d for cycle %lld (%s) at %.0f ns, CRC 0x%08x\n", idx, m->bank,
         (long long)m->target,
         m->kind == TB_COMMIT_OK        ? "ok"
         : m->kind == TB_COMMIT_LATE    ? "late"
         : m->kind == TB_COMMIT_WIN     ? "too many windows"
         : m->kind == TB_COMMIT_RECHECK ? "late on a cycle jump"
         : m->kind == TB_COMMIT_NOCYCLE ? "no cycle origin"
         : m->kind == TB_COMMIT_MOVEFAIL ? "moved too near"
         : m->kind == TB_COMMIT_CC_LEN  ? "cycle length written while armed"
         : m->kind == TB_COMMIT_CODE    ? "refused by a table check"
         : m->kind == TB_COMMIT_SYNCLOST ? "no sync at the point of no return"
                                        : "bad CRC",
         tb.now_dut, crc);
}

/* A block reset ends the commit in flight (its status goes with the reset) and clears the table
 * RAMs; later commits count from the new first traffic cycle, shifted as the host frames are. */
void tb_commit_reset(uint64_t shift) {
  tb_commit_state_t *cm = &tb.cm;
  int64_t cycles = (int64_t)(shift / ((uint64_t)tb.cfg.ic_dur << tb.cfg.cc_log2));
  for (int i = 0; i < cm->ncommit; i++) {
    tb_commit_t *m = &cm->commit[i];
    if (m->issued) {
      if (!m->checked) printf("tb: commit %d ended by the reset, not checked\n", i);
      m->checked = 1;
      continue;
    }
    m->t_rel = m->t_rel > shift ? m->t_rel - shift : 0;
    m->cycle_rel -= (int)cycles;
    m->move_cycle_rel -= (int)cycles;
    if (m->check_rel) m->check_rel = m->check_rel > shift ? m->check_rel - shift : 0;
    if (m->move_rel) m->move_rel = m->move_rel > shift ? m->move_rel - shift : 0;
  }
  cm->regs_written = 0;
  bank_img[0] = bank_img[1] = NULL;
}

/* opt trans_poll: COMMIT_STATUS read every trans_poll ns from before the target cycle's start
 * to the DONE read. A read is sampled between its push and its answer, so one pushed after
 * cc_start + TRANSITION must show TRANSITION clear, one answered inside it set. */
static void trans_poll_read(int idx) {
  tb_commit_state_t *cm = &tb.cm;
  tb_commit_t *m = &cm->commit[idx];
  double start = (double)kmm_cc_start(&tb.es, m->target);
  if (tb.now_dut < start - 2.0 * cm->trans_poll || tb.now_dut < m->trans_next) return;
  m->trans_next = tb.now_dut + cm->trans_poll;
  int slot = cm->trans_poll_slot;
  cm->trans_poll_slot = (slot + 1) % TB_TRANS_POLL;
  cm->trans_poll_push[slot] = tb.now_dut;
  tb_wb_read(KM_COMMIT_STATUS, TB_RD_COMMIT, idx, TB_TRANS_READ + slot);
}

static void trans_poll_done(int idx, int slot, uint32_t data) {
  tb_commit_t *m = &tb.cm.commit[idx];
  double start = (double)kmm_cc_start(&tb.es, m->target);
  double end = start + (double)tb.es.transition;
  double pushed = tb.cm.trans_poll_push[slot], answered = tb.now_dut;
  int set = (data & KM_COMMIT_STATUS_TRANSITION) != 0;
  if (pushed > end + TB_TRANS_TOL_NS) {
    m->trans_clear_n++;
    if (set && m->trans_late++ == 0)  // once per commit: its later reads say the same
      tb_error("commit %d: COMMIT_STATUS.TRANSITION still set in a read issued %.0f ns after "
               "the target cycle start, TRANSITION %u ns (0x%08x)", idx, pushed - start,
               tb.es.transition, data);
  }
  if (!set && pushed > start && (m->trans_first_clear == 0.0 || answered < m->trans_first_clear))
    m->trans_first_clear = answered;
  if (pushed >= start + TB_TRANS_TOL_NS && answered <= end - TB_TRANS_TOL_NS) {
    m->trans_set_n++;
    if (!set)
      tb_error("commit %d: COMMIT_STATUS.TRANSITION clear in a read answered %.0f ns after the "
               "target cycle start, inside TRANSITION (%u ns)", idx, answered - start,
               tb.es.transition);
  }
  if (set && pushed > m->trans_last_set) m->trans_last_set = pushed;
}

static void trans_poll_final(void) {
  tb_commit_state_t *cm = &tb.cm;
  for (int i = 0; i < cm->ncommit; i++) {
    const tb_commit_t *m = &cm->commit[i];
    if (m->kind != TB_COMMIT_OK || !m->issued) continue;
    double start = (double)kmm_cc_start(&tb.es, m->target);
    if (m->trans_set_n == 0 || m->trans_clear_n == 0) {
      tb_error("commit %d: %d COMMIT_STATUS reads inside TRANSITION and %d after it, one of "
               "each needed", i, m->trans_set_n, m->trans_clear_n);
      continue;
    }
    printf("MEASURED run_%s commit%d_transition_end = %.0f..%.0f ns (target %u ns) after the "
           "target cycle start: last read set, first read clear\n", tb.test, i,
           m->trans_last_set - start,
           m->trans_first_clear > 0.0 ? m->trans_first_clear - start : -1.0, tb.es.transition);
  }
}

void tb_commit_poll(void) {
  tb_commit_state_t *cm = &tb.cm;
  if (!cm->ncommit || tb.phase < TB_P_RUN || !tb.es.cc_known) return;
  tb.es.transition = cm->transition ? cm->transition : TB_TRANSITION_RESET;
  if (!cm->regs_written) {
    cm->regs_written = 1;
    cm->active_bank = 1;  // tb_program leaves bank 1 active
    if (cm->commit_lead) tb_wb_write(KM_COMMIT_LEAD, cm->commit_lead);
    if (cm->transition) tb_wb_write(KM_TRANSITION, cm->transition);
  }
  for (int i = 0; i < cm->ncommit; i++) {
    tb_commit_t *m = &cm->commit[i];
    if (!m->issued && (double)(tb.t0 + m->t_rel) <= tb.now_dut) issue(i);
    if (m->issued && m->move_rel && !m->moved && (double)(tb.t0 + m->move_rel) <= tb.now_dut) {
      // a later target that passes the re-check: the model's pending swap moves with it; a
      // near one fails it and nothing switches. Either way what settled early is undone.
      m->moved = 1;
      if (m->frozen) {  // refused: the model's swap stays on the target
        tb_wb_write_expect_err(KM_COMMIT_CYCLE,
                               (uint32_t)(kmm_cc_index(&tb.es, tb.t0) + m->move_cycle_rel));
        tb_wb_write_expect_err(KM_IC_DUR, m->frozen_ic_dur);
        tb_wb_read(KM_COMMIT_STATUS, TB_RD_COMMIT, i, 2);
        printf("tb: commit %d: COMMIT_CYCLE and IC_DUR written past the point of no return at "
               "%.0f ns\n", i, tb.now_dut);
        continue;
      }
      if (m->kind == TB_COMMIT_CC_LEN) {  // another length for a few cycles, then back
        tb_wb_write(KM_IC_DUR, (uint32_t)m->move_cycle_rel);
        tb_wb_write(KM_IC_DUR, tb.cfg.ic_dur);
      } else {
        m->target = kmm_cc_index(&tb.es, tb.t0) + m->move_cycle_rel;
        tb_wb_write(KM_COMMIT_CYCLE, (uint32_t)m->target);
      }
      kmm_es_commit_undo(&tb.es);
      if (m->kind == TB_COMMIT_MOVEFAIL || m->kind == TB_COMMIT_CC_LEN) {
        tb.es.pend = 0;
        cm->active_bank ^= 1;
        m->exp_active = cm->active_bank;
        m->exp_rate = rate_word(&tb.es.cfg);
        m->check_at = tb.now_dut + TB_FAIL_CHECK_NS;
      } else {
        if (tb.es.pend) tb.es.pend_cc = m->target;
        m->check_at =
            (double)kmm_cc_start(&tb.es, m->target) + done_after();
      }
      printf("tb: commit %d moved to cycle %lld at %.0f ns\n", i, (long long)m->target, tb.now_dut);
    }
    if (m->issued && m->arm_check_at > 0.0 && !m->arm_checked && tb.now_dut >= m->arm_check_at) {
      m->arm_checked = 1;
      tb_wb_read(KM_COMMIT_STATUS, TB_RD_COMMIT, i, 1);
    }
    if (cm->trans_poll && m->kind == TB_COMMIT_OK && m->issued && !m->checked)
      trans_poll_read(i);
    if (m->issued && !m->checked && tb.now_dut >= m->check_at) {
      m->checked = 1;
      tb_wb_read(KM_COMMIT_STATUS, TB_RD_COMMIT, i, 0);
      tb_wb_read(KM_RATE_ACTIVE, TB_RD_RATE_ACTIVE, i, 0);
    }
  }
}

/* a bank swap in the block (tb_top probe); opt swap_nosync n: at least n without sync_ok */
void tb_commit_swap(int sync_ok) {
  if (tb.phase < TB_P_RUN) return;  // BANK written while disabled
  tb.cm.swaps++;
  if (!sync_ok) tb.cm.swaps_nosync++;
  printf("tb: bank swap at %.0f ns (local), sync_ok %d\n", tb.now_dut, sync_ok);
}

void tb_commit_read_done(const tb_wb_tag_t *t, uint32_t data) {
  tb_commit_state_t *cm = &tb.cm;
  if (t->kind == TB_RD_PERM_LOG) {
    if (t->b >= 0 && t->b <= 64) cm->perm_log[t->b] = data;
    return;
  }
  const tb_commit_t *m = &cm->commit[t->a];
  if (t->kind == TB_RD_RATE_ACTIVE) {
    uint32_t mask = (1u << (2 * tb.cfg.num_ch)) - 1;
    if ((data & mask) != m->exp_rate) {
      tb_error("commit %d: RATE_ACTIVE 0x%x, expected 0x%x", t->a, data & mask, m->exp_rate);
      cm->commit[t->a].status_bad = 1;
    }
    return;
  }
  if (t->b >= TB_TRANS_READ) {
    trans_poll_done(t->a, t->b - TB_TRANS_READ, data);
    return;
  }
  uint32_t code = (data & KM_COMMIT_STATUS_CODE_MASK) >> KM_COMMIT_STATUS_CODE_SHIFT;
  int active = (data & KM_COMMIT_STATUS_ACTIVE) != 0;
  int busy = (data & (KM_COMMIT_STATUS_ARMED | KM_COMMIT_STATUS_LOCKED)) != 0;
  if (t->b == 2) {  // read after the refused writes: still armed, frozen, not failed
    printf("tb: commit %d: COMMIT_STATUS 0x%08x after the refused writes\n", t->a, data);
    if ((data & KM_COMMIT_STATUS_FAILED) || !(data & KM_COMMIT_STATUS_ARMED) ||
        !(data & KM_COMMIT_STATUS_FROZEN)) {
      tb_error("commit %d for cycle %lld: COMMIT_STATUS 0x%08x (code %u) after the refused "
               "writes, expected ARMED and FROZEN",
               t->a, (long long)m->target, data, code);
      cm->commit[t->a].status_bad = 1;
    }
    return;
  }
  if (t->b == 1) {  // a commit that must arm, read after its image walk
    printf("tb: commit %d: COMMIT_STATUS 0x%08x before the cycle jump\n", t->a, data);
    if ((data & KM_COMMIT_STATUS_FAILED) || !(data & KM_COMMIT_STATUS_ARMED) ||
        !(data & KM_COMMIT_STATUS_LOCKED))
      tb_error("commit %d for cycle %lld: COMMIT_STATUS 0x%08x (code %u), expected ARMED and "
               "LOCKED",
               t->a, (long long)m->target, data, code);
    return;
  }
  if (m->kind == TB_COMMIT_RECHECK || m->kind == TB_COMMIT_NOCYCLE ||
      m->kind == TB_COMMIT_SYNCLOST)
    printf("tb: commit %d: COMMIT_STATUS 0x%08x (code %u) at %.0f ns\n", t->a, data, code,
           tb.now_dut);
  if (m->kind == TB_COMMIT_OK) {
    int good = (data & KM_COMMIT_STATUS_DONE) && !(data & KM_COMMIT_STATUS_FAILED) && !busy &&
               active == m->exp_active;
    if (!good) cm->commit[t->a].status_bad = 1;
    if (!good)
      tb_error("commit %d for cycle %lld: COMMIT_STATUS 0x%08x (code %u), expected DONE, "
               "unlocked, bank %d active",
               t->a, (long long)m->target, data, code, m->exp_active);
  } else if (m->kind == TB_COMMIT_WIN) {
    int ch = (int)((data & KM_COMMIT_STATUS_CH_MASK) >> KM_COMMIT_STATUS_CH_SHIFT);
    int entry = (int)((data & KM_COMMIT_STATUS_ENTRY_MASK) >> KM_COMMIT_STATUS_ENTRY_SHIFT);
    if (!(data & KM_COMMIT_STATUS_FAILED) || code != KM_COMMIT_ACC_WINDOWS || ch != m->err_ch ||
        entry != (m->err_entry & 0xFF) || busy || active != m->exp_active)
      tb_error("commit %d for cycle %lld: COMMIT_STATUS 0x%08x (code %u ch %d entry %d), expected "
               "FAILED code %u ch %d entry %d, unlocked, bank %d still active",
               t->a, (long long)m->target, data, code, ch, entry, KM_COMMIT_ACC_WINDOWS, m->err_ch,
               m->err_entry, m->exp_active);
  } else if (m->kind == TB_COMMIT_CODE) {
    int ch = (int)((data & KM_COMMIT_STATUS_CH_MASK) >> KM_COMMIT_STATUS_CH_SHIFT);
    int entry = (int)((data & KM_COMMIT_STATUS_ENTRY_MASK) >> KM_COMMIT_STATUS_ENTRY_SHIFT);
    int entry_ok = m->err_entry < 0 || entry == (m->err_entry & 0xFF);
    printf("tb: commit %d: COMMIT_STATUS 0x%08x (code %u ch %d entry %d)\n", t->a, data, code, ch,
           entry);
    if (!(data & KM_COMMIT_STATUS_FAILED) || (int)code != m->err_code || ch != m->err_ch ||
        !entry_ok || busy || active != m->exp_active)
      tb_error("commit %d for cycle %lld: COMMIT_STATUS 0x%08x (code %u ch %d entry %d), expected "
               "FAILED code %d ch %d entry %d, unlocked, bank %d still active",
               t->a, (long long)m->target, data, code, ch, entry, m->err_code, m->err_ch,
               m->err_entry, m->exp_active);
  } else {
    uint32_t want = m->kind == TB_COMMIT_LATE      ? KM_COMMIT_LATE
                    : m->kind == TB_COMMIT_RECHECK ? KM_COMMIT_RECHECK
                    : m->kind == TB_COMMIT_MOVEFAIL ? KM_COMMIT_RECHECK
                    : m->kind == TB_COMMIT_CC_LEN   ? KM_COMMIT_CC_LEN
                    : m->kind == TB_COMMIT_NOCYCLE ? KM_COMMIT_NO_CYCLE
                    : m->kind == TB_COMMIT_SYNCLOST ? KM_COMMIT_SYNC_LOST
                                                   : KM_COMMIT_CRC_BAD;
    if (!(data & KM_COMMIT_STATUS_FAILED) || code != want || busy || active != m->exp_active)
      tb_error("commit %d for cycle %lld: COMMIT_STATUS 0x%08x (code %u), expected FAILED code "
               "%u, unlocked, bank %d still active",
               t->a, (long long)m->target, data, code, want, m->exp_active);
  }
}

/* ---------------------------------------------------------------- permanence log */
void tb_pcf_seen(int ch, int rate, const kmm_frame_t *f, double sfd_dut) {
  tb_commit_state_t *cm = &tb.cm;
  kmm_pcf_t p;
  if (!cm->perm_log_check || !kmm_pcf_parse(f, &p)) return;
  int64_t perm = kmm_permanence_x16(&tb.es.cfg, ch, rate, (uint64_t)llround(sfd_dut), p.tc);
  // the permanence queue holds one PCF per channel and type until its permanence point: a
  // newcomer replaces it only if it wins (IN: higher sync priority; CS, CA: earlier), else it
  // is dropped [S5]
  for (int k = 0; k < cm->npcf; k++) {
    const tb_pcf_seen_t *r = &cm->pcf[k];
    if (r->ch != ch || r->type != p.type || r->perm_x16 <= (int64_t)llround(sfd_dut) * 65536) continue;
    int wins = p.type == KMM_PCF_IN ? p.prio > r->prio : perm < r->perm_x16;
    if (!wins) return;
    memmove(&cm->pcf[k], &cm->pcf[k + 1], sizeof(cm->pcf[0]) * (size_t)(cm->npcf - k - 1));
    cm->npcf--;
    break;
  }
  if (cm->npcf >= TB_MAX_PCF) {  // keep the newest: the log shows the last 16
    memmove(&cm->pcf[0], &cm->pcf[1], sizeof(cm->pcf[0]) * (TB_MAX_PCF - 1));
    cm->npcf--;
  }
  tb_pcf_seen_t *s = &cm->pcf[cm->npcf++];
  s->perm_x16 = perm;
  s->sfd = sfd_dut;
  s->ch = ch;
  s->type = p.type;
  s->prio = p.prio;
  s->ic = p.ic;
  s->membership = p.membership;
}

void tb_commit_readback(void) {
  tb_commit_state_t *cm = &tb.cm;
  if (cm->ncommit) tb_wb_read(KM_COMMIT_STATUS, TB_RD_COMMIT, cm->ncommit - 1, 0);
  if (!cm->perm_log_check) return;
  tb_wb_read(KM_WIN_PERM_LOG + 4u * 64u, TB_RD_PERM_LOG, 0, 64);  // index first
  for (int w = 0; w < 64; w++) tb_wb_read(KM_WIN_PERM_LOG + 4u * (uint32_t)w, TB_RD_PERM_LOG, 0, w);
}

static int cmp_perm(const void *a, const void *b) {
  const tb_pcf_seen_t *x = (const tb_pcf_seen_t *)a, *y = (const tb_pcf_seen_t *)b;
  return x->perm_x16 < y->perm_x16 ? -1 : x->perm_x16 > y->perm_x16;
}

/* The log must list the accepted PCFs in permanence order (send order restored), each released
 * at its permanence point: positions differ as the permanence points do within one cycle. The
 * peers keep sending while the log is read, so the log's oldest entry is looked up in the
 * model's list and the rest must follow it. */
void tb_commit_final(void) {
  tb_commit_state_t *cm = &tb.cm;
  tb_cmtload_final();
  if (cm->trans_poll) trans_poll_final();
  for (int i = 0; i < cm->ncommit; i++)
    if (!cm->commit[i].checked) tb_error("commit %d was never checked (run too short)", i);
  if (cm->swaps_nosync < cm->swap_nosync_min)
    tb_error("%d bank swaps without sync_ok, the case needs %d", cm->swaps_nosync,
             cm->swap_nosync_min);
  if (!cm->perm_log_check) return;
  qsort(cm->pcf, (size_t)cm->npcf, sizeof(cm->pcf[0]), cmp_perm);
  uint32_t index = cm->perm_log[64];
  int n = index < TB_PERM_LOG_DEPTH ? (int)index : TB_PERM_LOG_DEPTH;
  int inverted = 0;  // arrivals out of permanence (send) order: what the test is about
  for (int k = 1; k < cm->npcf; k++) inverted += cm->pcf[k].sfd < cm->pcf[k - 1].sfd;
  printf("tb: permanence log index %u, model accepted %d PCFs, %d arrived before one sent "
         "earlier\n",
         index, cm->npcf, inverted);
  if (!inverted) tb_error("no PCF arrived out of send order: the stimulus misses its case");
  if (n < cm->perm_log_check) {
    tb_error("permanence log holds %d PCFs, at least %d expected", n, cm->perm_log_check);
    return;
  }
  int first = -1;
  for (int j = 0; j < n; j++) {
    uint32_t slot = (index - (uint32_t)n + (uint32_t)j) % TB_PERM_LOG_DEPTH;
    uint32_t w0 = cm->perm_log[4 * slot], w1 = cm->perm_log[4 * slot + 1];
    int type = (int)(w0 >> 28), ch = (int)(w0 >> 24 & 3);
    uint32_t ic = w0 & 0xFFFFFF;
    int32_t pos = (int32_t)cm->perm_log[4 * slot + 2];
    if (first < 0) {
      for (int k = 0; k < cm->npcf && first < 0; k++)
        if (cm->pcf[k].ch == ch && cm->pcf[k].type == type &&
            (cm->pcf[k].ic & 0xFFFFFF) == ic && cm->pcf[k].membership == w1)
          first = k;
      if (first < 0) {
        tb_error("permanence log entry ch%d type %d ic %u not among the accepted PCFs", ch, type, ic);
        return;
      }
    }
    int k = first + j;
    if (k >= cm->npcf) {
      tb_error("permanence log entry %d (ch%d ic %u) beyond the PCFs the model accepted", j, ch, ic);
      break;
    }
    const tb_pcf_seen_t *s = &cm->pcf[k];
    printf("tb: log %2d: type %d ch%d ic %u membership 0x%08x position %d ns | model ch%d\n", j,
           type, ch, ic, w1, pos, s->ch);
    if (type != s->type || ch != s->ch || ic != (s->ic & 0xFFFFFF) || w1 != s->membership)
      tb_error("permanence log entry %d out of permanence order: ch%d type %d ic %u, model ch%d "
               "type %d ic %u",
               j, ch, type, ic, s->ch, s->type, s->ic & 0xFFFFFF);
    if (j == 0) continue;
    uint32_t prev = (slot + TB_PERM_LOG_DEPTH - 1) % TB_PERM_LOG_DEPTH;
    if ((cm->perm_log[4 * prev] & 0xFFFFFF) != ic) continue;
    double dpos = (double)(pos - (int32_t)cm->perm_log[4 * prev + 2]);
    double dperm = (double)(s->perm_x16 - cm->pcf[k - 1].perm_x16) / 65536.0;
    if (fabs(dpos - dperm) > TB_PERM_POS_TOL_NS)
      tb_error("permanence log entry %d: position %.0f ns after the previous, permanence points "
               "%.1f ns apart",
               j, dpos, dperm);
  }
}
