/* Scoreboard: frames on the transmit pins and frames delivered to the host, against the model's
 * expectations (content, channel, order per queue, TT start-of-frame time, RC eligibility). */
#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "km_tb.h"

#define TB_RC_EARLY_NS 20.0  /* stamp mapping error allowed on the RC earliest start */
#define TB_HOL_START_NS 2000.0  /* scheduler decision to start of frame at the pins, slowest rate */

static int same_frame(const kmm_frame_t *a, const kmm_frame_t *b) {
  return a->len == b->len && memcmp(a->b, b->b, (size_t)a->len) == 0;
}

static void describe(const char *what, int ch, const kmm_frame_t *f, double t) {
  char hex[64] = {0};
  for (int i = 0; i < 14 && i < f->len; i++) snprintf(hex + 2 * i, 3, "%02x", f->b[i]);
  tb_error("%s: ch%d len %d at %.1f ns, header %s", what, ch, f->len, t, hex);
}

/* Frames the model expected when a block reset began: a whole frame seen during the reset
 * (transmit pins with a good FCS, or a host delivery) must be one of them, each at most once */
typedef struct {
  int ch, cls;                      /* cls: -1 transmit, else the host RX port */
  kmm_frame_t f;
} tb_grace_t;
static tb_grace_t *grace;
static int ngrace, grace_cap;

static void grace_add(int ch, int cls, const kmm_frame_t *f) {
  if (ngrace >= grace_cap) {
    grace_cap = grace_cap ? 2 * grace_cap : 256;
    grace = (tb_grace_t *)realloc(grace, (size_t)grace_cap * sizeof(tb_grace_t));
  }
  grace[ngrace].ch = ch;
  grace[ngrace].cls = cls;
  grace[ngrace++].f = *f;
}

void tb_sb_reset_snapshot(void) {
  const kmm_es_t *es = &tb.es;
  ngrace = 0;
  for (int ch = 0; ch < es->cfg.num_ch; ch++) {
    for (const kmm_txexp_t *e = es->tt_exp[ch].head; e; e = e->next) grace_add(ch, -1, &e->f);
    for (const kmm_txexp_t *e = es->be_exp[ch].head; e; e = e->next) grace_add(ch, -1, &e->f);
    for (int v = 0; v < es->cfg.num_vl; v++) {
      for (const kmm_txexp_t *e = es->rc_exp[ch][v].head; e; e = e->next) grace_add(ch, -1, &e->f);
      for (int i = 0; i < es->ring[ch][v].n; i++) grace_add(ch, -1, &es->ring[ch][v].f[i]);
    }
  }
  for (int k = 0; k < 3; k++)
    for (const kmm_rxexp_t *e = es->rx_exp[k].head; e; e = e->next) grace_add(e->ch, k, &e->f);
  printf("tb: %d frames expected when the reset began\n", ngrace);
}

static void grace_frame(int ch, int cls, const kmm_frame_t *f, double t) {
  for (int i = 0; i < ngrace; i++)
    if (grace[i].ch == ch && grace[i].cls == cls && same_frame(&grace[i].f, f)) {
      grace[i] = grace[--ngrace];
      return;
    }
  describe(cls < 0 ? "whole frame on the transmit pins during the reset, not one expected before it"
                   : "host delivery during the reset, not one expected before it",
           ch, f, t);
}

static double take_sof;  /* start of the frame being matched: when a skipped one shows lost */

/* Find the expectation matching f in q; entries before it are reported missing. */
static kmm_txexp_t *take(kmm_txq_t *q, const kmm_frame_t *f, int ch, const char *qname) {
  int pos = 0;
  kmm_txexp_t *e;
  for (e = q->head; e; e = e->next, pos++)
    if (same_frame(&e->f, f)) break;
  if (!e) return NULL;
  for (int i = 0; i < pos; i++) {
    kmm_txexp_t *m = kmm_txq_pop(q);
    if (m->flush_either) {  // taken by a channel disable's flush
      tb.es.pc[ch][KMM_PC_Q_DROP]++;
      free(m);
      continue;
    }
    if (q == &tb.es.be_exp[ch] && m->may_miss) {  // the queue rule allows it
      tb.es.pc[ch][KMM_PC_Q_DROP]++;
      free(m);
      continue;
    }
    if (q == &tb.es.be_exp[ch] && tb_txchk_be_may_drop(ch, m)) {  // counted by the block
      free(m);
      continue;
    }
    if (tb_phy_may_lose(ch, m, take_sof)) {  // taken by a dead PHY clock, as the rule allows
      free(m);
      continue;
    }
    describe(qname, ch, &m->f, (double)m->t_min);
    tb_error("  expected frame above was not sent before a later one of its queue");
    free(m);
  }
  return kmm_txq_pop(q);
}

void tb_sb_tx(int ch, int rate, const kmm_frame_t *f, double sof, int err) {
  kmm_es_t *es = &tb.es;
  const kmm_cfg_t *c = &es->cfg;
  if (tb.in_reset_grace) {  // frames cut by a reset are not judged; a whole one must be known
    if (tb.reset_done && !err && kmm_fcs_ok(f) &&
        !(kmm_pcf_is_pcf_dest(f, c->ct_marker, c->pcf_vl_id) && kmm_ethertype(f) == KMM_ETH_PCF))
      grace_frame(ch, -1, f, sof);
    return;
  }
  tb_cmtload_line(ch, rate, f, sof, err);
  tb_preempt_line(ch, f, sof, err);
  // a frame started at the old rate may end after a commit's swap
  int old_rate = es->old_valid && rate == es->old_cfg->rate[ch] && sof < (double)es->trans_until;
  if (rate != c->rate[ch] && !old_rate) {
    tb_error("frame on ch%d at rate %d, configured rate %d", ch, rate, c->rate[ch]);
    return;
  }
  if (err) {
    int preempt = 0;
    // around a commit the cut may come from the next bank's first or the last bank's entries
    const kmm_cfg_t *banks[3] = {c, es->pend ? es->pend_cfg : NULL, es->old_valid ? es->old_cfg : NULL};
    for (int k = 0; k < 3; k++)
      for (int i = 0; banks[k] && i < banks[k]->disp_n[ch]; i++)
        preempt |= banks[k]->disp[ch][i].mode == KMM_TTM_PREEMPT;
    tb.tx_aborted[ch]++;
    es->pc[ch][KMM_PC_ABORT]++;
    tb_line_lower(ch, rate, KMM_CLS_BE, f, sof, 1);  // only lower frames are cut
    if (!preempt) describe("aborted frame (/E/ or TX_ER) without preemption", ch, f, sof);
    return;
  }
  if (!kmm_fcs_ok(f)) {
    describe("bad FCS on transmit", ch, f, sof);
    return;
  }
  uint64_t dest = kmm_dest(f);
  if (kmm_pcf_is_pcf_dest(f, c->ct_marker, c->pcf_vl_id) && kmm_ethertype(f) == KMM_ETH_PCF) {
    tb.tx_seen[ch][KMM_CLS_PCF]++;
    tb_line_pcf(ch, rate, f, sof);
    if (c->role == KMM_ROLE_FREE) describe("PCF sent in the free-running role", ch, f, sof);
    kmm_es_tx_done(es, ch, KMM_CLS_PCF, -1, f->len);
    return;
  }
  kmm_es_advance(es, (uint64_t)sof);
  take_sof = sof;
  if ((uint32_t)(dest >> 16) == c->ct_marker) {
    uint16_t vl_id = (uint16_t)dest;
    int idx = vl_id & (c->num_vl - 1);
    const kmm_vl_t *v = &c->vl[idx];
    if (!v->valid || v->vl_id != vl_id) {
      describe("frame of an unknown VL", ch, f, sof);
      return;
    }
    kmm_txexp_t *e;
    if (v->cls == KMM_CLS_TT) {
      e = take(&es->tt_exp[ch], f, ch, "TT frame missing");
      if (!e) {
        describe("unexpected TT frame", ch, f, sof);
        return;
      }
      tb_phy_sent(ch, e, sof);
      double d = sof - (double)e->t_min;
      if (tb.nmeas < TB_MAX_MEAS) tb.meas[tb.nmeas++] = d;
      tb_order_held(ch, KMM_CLS_TT, (double)e->t_min, sof, rate);
      tb_cmtload_tt(ch, idx, e->t_min);
      tb_line_tt(ch, rate, idx, e, sof, f);
    } else {
      e = take(&es->rc_exp[ch][idx], f, ch, "RC frame missing");
      if (!e) {
        describe("unexpected RC frame", ch, f, sof);
        return;
      }
      tb_phy_sent(ch, e, sof);
      if (sof + TB_RC_EARLY_NS < (double)e->t_min) {
        char what[96];
        snprintf(what, sizeof(what), "RC frame %.1f ns before its eligibility (BAG)",
                 (double)e->t_min - sof);
        describe(what, ch, f, sof);
      } else if (sof > (double)e->t_max) {
        describe("RC frame later than its jitter bound", ch, f, sof);
      }
      tb_txchk_rc(ch, idx, e, sof, f);
      tb_chen_sent(ch, e);
      tb_line_lower(ch, rate, KMM_CLS_RC, f, sof, 0);
    }
    tb.tx_seen[ch][v->cls]++;
    kmm_es_tx_done(es, ch, v->cls, idx, f->len);
    free(e);
    return;
  }
  tb_txchk_be(ch, sof, f);
  tb_order_be(ch, sof);
  tb_line_lower(ch, rate, KMM_CLS_BE, f, sof, 0);
  kmm_txexp_t *e = take(&es->be_exp[ch], f, ch, "BE frame missing");
  if (!e) {
    describe("unexpected BE frame", ch, f, sof);
    return;
  }
  if (es->be_queue_rules && c->hol_timeout &&
      sof > (double)(e->t_head + c->hol_timeout) + TB_HOL_START_NS)
    describe("BE frame started after its HOL deadline", ch, f, sof);
  tb_phy_sent(ch, e, sof);
  tb_chen_sent(ch, e);
  tb_txchk_be_taken(ch, sof);
  tb.tx_seen[ch][KMM_CLS_BE]++;
  kmm_es_tx_done(es, ch, KMM_CLS_BE, -1, f->len);
  free(e);
}

#define TB_FREE_AFTER_NS 200.0  /* the reader's free after the port took the last beat */

/* A BE frame the block did not deliver: the RX pool rule decides at the readback whether the
 * buffer had to refuse it (units/buf.rst, pools and reservations) and counts it in no_buffer. */
static void be_absent(const kmm_rxexp_t *x) {
  kmm_pool_absent(&tb.es, x->pool_rec);
  tb.be_absent[x->ch]++;
  if (tb.be_absent[x->ch] <= 4)
    printf("tb: BE frame on ch%d at %llu ns not delivered: the RX pool rule judges it\n", x->ch,
           (unsigned long long)x->ts);
}

void tb_sb_be_absent(void) {
  kmm_rxq_t *q = &tb.es.rx_exp[KMM_CLS_BE];
  while (q->head) {
    kmm_rxexp_t *e = kmm_rxq_take(q, NULL, q->head);
    be_absent(e);
    free(e);
  }
}

void tb_sb_pools(void) {
  int n = kmm_pool_judge(&tb.es, 1);
  if (n) tb_error("RX pools: %d frames delivered or refused against the pool rule", n);
}

void tb_sb_rx(int cls, int ch, int vl, uint64_t ts, const kmm_frame_t *f, double free_lo) {
  kmm_es_t *es = &tb.es;
  if (tb.in_reset_grace) {
    if (tb.reset_done) grace_frame(ch, cls, f, tb.now_dut);
    return;
  }
  kmm_rxq_t *q = &es->rx_exp[cls];
  kmm_rxexp_t *prev = NULL, *e;
  for (e = q->head; e; prev = e, e = e->next)
    if (e->ch == ch && same_frame(&e->f, f)) break;
  if (!e) {
    describe(cls == KMM_CLS_TT   ? "unexpected TT delivery"
             : cls == KMM_CLS_RC ? "unexpected RC delivery"
                                 : "unexpected BE delivery",
             ch, f, tb.now_dut);
    return;
  }
  // earlier expected frames of the same channel and VL were skipped: they are lost
  for (kmm_rxexp_t *p = NULL, *x = q->head; x && x != e;) {
    kmm_rxexp_t *nx = x->next;
    if (x->ch == ch && (cls == KMM_CLS_BE || x->vl_id == e->vl_id)) {
      if (cls == KMM_CLS_BE) {
        be_absent(x);
      } else {
        kmm_pool_absent(es, x->pool_rec);
        describe("frame not delivered before a later one of its VL and channel", ch, &x->f,
                 (double)x->ts);
      }
      free(kmm_rxq_take(q, p, x));
      if (prev == x) prev = p;
    } else {
      p = x;
    }
    x = nx;
  }
  if (cls != KMM_CLS_BE && (uint16_t)vl != e->vl_id)
    tb_error("delivery on ch%d carries VL 0x%04x, expected 0x%04x", ch, vl, e->vl_id);
  double dts = (double)ts - (double)e->ts;
  int rate = tb_partner_on() ? e->rate : es->cfg.rate[ch];  // partner mode: the frame's own rate
  if (fabs(dts) > tb_phy_ts_tol(ch, rate, dts))
    tb_error("delivery on ch%d: time stamp %llu is %.1f ns from the SFD at the pins (%llu)", ch,
             (unsigned long long)ts, dts, (unsigned long long)e->ts);
  tb.rx_seen[cls]++;
  kmm_pool_delivered(es, e->pool_rec, (uint64_t)fmax(free_lo, 0.0),
                     (uint64_t)(tb.now_dut + TB_FREE_AFTER_NS));
  free(kmm_rxq_take(q, prev, e));
}

int tb_sb_pending(double now) {
  kmm_es_t *es = &tb.es;
  int n = 0;
  for (int ch = 0; ch < es->cfg.num_ch; ch++) {
    n += es->be_exp[ch].n;
    for (kmm_txexp_t *e = es->tt_exp[ch].head; e; e = e->next)
      if ((double)e->t_min + 20000.0 > now) n++;
    for (int v = 0; v < es->cfg.num_vl; v++) n += es->rc_exp[ch][v].n;
    for (int v = 0; v < es->cfg.num_vl; v++) n += es->ring[ch][v].n;
  }
  for (int k = 0; k < 3; k++) n += es->rx_exp[k].n;
  return n;
}

void tb_sb_final(void) {
  kmm_es_t *es = &tb.es;
  static const char *const cls_name[3] = {"TT", "RC", "BE"};
  for (int ch = 0; ch < es->cfg.num_ch; ch++) {
    kmm_txexp_t *e;
    while ((e = kmm_txq_pop(&es->tt_exp[ch])) != NULL) {
      if (!tb_phy_may_lose(ch, e, INFINITY))
        describe("TT frame never sent", ch, &e->f, (double)e->t_min);
      free(e);
    }
    while ((e = kmm_txq_pop(&es->be_exp[ch])) != NULL) {
      if (!tb_phy_may_lose(ch, e, INFINITY))
        describe("BE frame never sent", ch, &e->f, (double)e->t_min);
      free(e);
    }
    for (int v = 0; v < es->cfg.num_vl; v++)
      while ((e = kmm_txq_pop(&es->rc_exp[ch][v])) != NULL) {
        if (!tb_phy_may_lose(ch, e, INFINITY))
          describe("RC frame never sent", ch, &e->f, (double)e->t_min);
        free(e);
      }
  }
  for (int k = 0; k < 3; k++)
    while (es->rx_exp[k].head) {
      kmm_rxexp_t *e = kmm_rxq_take(&es->rx_exp[k], NULL, es->rx_exp[k].head);
      char what[64];
      snprintf(what, sizeof(what), "%s frame never delivered to the host", cls_name[k]);
      describe(what, e->ch, &e->f, (double)e->ts);
      free(e);
    }
}
