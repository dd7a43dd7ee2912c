/* Kintamani-MAC reference model, end system: host writer, TX queues and TT dispatch expectations,
 * receive verdicts (MAC checks, PCF, VL lookup, MFS, windows, GCRA, SN integrity, redundancy). */
#include <stdlib.h>
#include <string.h>
#include <zlib.h>

#include "kmm.h"

const char *const kmm_rx_name[KMM_NUM_RX] = {
    "deliver", "fcs", "runt", "oversize", "phy_err", "pause", "pcf", "pcf_drop", "unknown_vl",
    "addr", "mfs", "tt_window", "bag", "integrity", "redundant", "disabled", "no_buffer"};
const char *const kmm_tx_name[KMM_NUM_TX] = {"ok",      "bad_vl",   "bad_class", "disabled",
                                             "mfs",     "bad_dest", "pcf_eth",   "too_long",
                                             "no_chan"};
const char *const kmm_pc_name[KMM_NUM_PC] = {
    "tx",         "rx",      "fcs_err", "runt",     "oversize", "phy_err",  "pause_rx",
    "abort",      "underrun", "no_buffer", "unknown_vl", "addr_drop", "pcf_rx", "pcf_drop",
    "hol_drop",   "tt_empty", "tt_late", "tt_flush", "q_drop",   "shuffle_late", "phy_dead",
    "sfd_drop",   "adapter_drop", "tx_vl_drop", "tx_octets", "rx_octets"};
const char *const kmm_vc_name[KMM_NUM_VC] = {"tx",        "tx_drop",       "rx_ok",
                                             "tt_rx",     "tt_drop",       "bag_violation",
                                             "integrity", "redundant",     "mfs_drop"};

/* ---------------------------------------------------------------- frame helpers */
uint32_t kmm_crc32(const uint8_t *p, int len) { return (uint32_t)crc32(0L, p, (uInt)len); }

void kmm_fcs_append(kmm_frame_t *f) {
  uint32_t c = kmm_crc32(f->b, f->len);
  for (int i = 0; i < 4; i++) f->b[f->len + i] = (uint8_t)(c >> (8 * i));  // FCS goes LSB first
  f->len += 4;
}

int kmm_fcs_ok(const kmm_frame_t *f) {
  if (f->len < 5) return 0;
  uint32_t c = kmm_crc32(f->b, f->len - 4);
  const uint8_t *p = f->b + f->len - 4;
  return c == ((uint32_t)p[0] | (uint32_t)p[1] << 8 | (uint32_t)p[2] << 16 | (uint32_t)p[3] << 24);
}

uint16_t kmm_ethertype(const kmm_frame_t *f) {
  return f->len >= 14 ? (uint16_t)(f->b[12] << 8 | f->b[13]) : 0;
}

uint64_t kmm_dest(const kmm_frame_t *f) {
  uint64_t d = 0;
  for (int i = 0; i < 6 && i < f->len; i++) d = d << 8 | f->b[i];
  return d;
}

void kmm_put_mac(uint8_t *p, uint64_t mac) {
  for (int i = 0; i < 6; i++) p[i] = (uint8_t)(mac >> (8 * (5 - i)));
}

uint64_t kmm_byte_time_ps(int rate) {
  return rate == KMM_RATE_10G ? 800 : rate == KMM_RATE_1G ? 8000 : 80000;
}

uint64_t kmm_wire_ns(int rate, int len) {
  return ((uint64_t)(KMM_PREAMBLE + len + KMM_IFG) * kmm_byte_time_ps(rate) + 999) / 1000;
}

int kmm_sn_next(int sn) { return sn >= 255 ? 1 : sn + 1; }

int kmm_sn_dist(int from, int to) {
  if (to == 0) return -1;
  if (from == 0) return to;  // 0 is followed by 1
  return (to - from + 255) % 255;
}

/* ---------------------------------------------------------------- queues */
void kmm_txq_push(kmm_txq_t *q, kmm_txexp_t *e) {
  e->next = NULL;
  if (q->tail) q->tail->next = e;
  else q->head = e;
  q->tail = e;
  q->n++;
}

kmm_txexp_t *kmm_txq_pop(kmm_txq_t *q) {
  kmm_txexp_t *e = q->head;
  if (!e) return NULL;
  q->head = e->next;
  if (!q->head) q->tail = NULL;
  q->n--;
  return e;
}

static void rxq_push(kmm_rxq_t *q, kmm_rxexp_t *e) {
  e->next = NULL;
  if (q->tail) q->tail->next = e;
  else q->head = e;
  q->tail = e;
  q->n++;
}

kmm_rxexp_t *kmm_rxq_take(kmm_rxq_t *q, kmm_rxexp_t *prev, kmm_rxexp_t *e) {
  if (prev) prev->next = e->next;
  else q->head = e->next;
  if (q->tail == e) q->tail = prev;
  q->n--;
  return e;
}

static void txq_clear(kmm_txq_t *q) {
  kmm_txexp_t *e;
  while ((e = kmm_txq_pop(q)) != NULL) free(e);
}

static void rxq_clear(kmm_rxq_t *q) {
  while (q->head) {
    kmm_rxexp_t *e = q->head;
    q->head = e->next;
    free(e);
  }
  q->tail = NULL;
  q->n = 0;
}

/* ---------------------------------------------------------------- configuration */
void kmm_cfg_default(kmm_cfg_t *c, int num_ch, int num_vl, int num_sched, int num_acc,
                     int buf_bytes) {
  memset(c, 0, sizeof(*c));
  c->num_ch = num_ch;
  c->num_vl = num_vl;
  c->num_sched = num_sched;
  c->num_acc = num_acc;
  c->buf_bytes = buf_bytes;
  c->ct_marker = 0x03000000u;
  c->pcf_vl_id = 0xFFFF;
  c->station_mac = 0x020000000001ull;
  c->ic_dur = 20000;
  c->max_tx_delay = 10000;
  c->precision = 40;
  c->lead = 2000;
  c->hol_timeout = 1000000;
  for (int ch = 0; ch < KMM_MAX_CH; ch++)
    for (int k = 0; k < 3; k++) c->ref_limit[ch][k] = 1 << 20;
}

void kmm_es_init(kmm_es_t *es, const kmm_cfg_t *cfg) {
  memset(es, 0, sizeof(*es));
  es->cfg = *cfg;
  es->rc_jitter_max = 500000;
  kmm_es_reset(es);
}

void kmm_es_free(kmm_es_t *es) {
  free(es->snap);
  es->snap = NULL;
  for (int ch = 0; ch < KMM_MAX_CH; ch++) {
    txq_clear(&es->tt_exp[ch]);
    txq_clear(&es->be_exp[ch]);
    for (int v = 0; v < KMM_MAX_VL; v++) txq_clear(&es->rc_exp[ch][v]);
  }
  for (int k = 0; k < 3; k++) rxq_clear(&es->rx_exp[k]);
  free(es->res);
  es->res = NULL;
  es->nres = es->res_cap = es->res_judged = 0;
}

void kmm_es_reset(kmm_es_t *es) {
  kmm_es_free(es);
  memset(es->tx_sn, 0, sizeof(es->tx_sn));  // SN is 0 after reset
  memset(es->ring, 0, sizeof(es->ring));
  memset(es->rc_elig_valid, 0, sizeof(es->rc_elig_valid));
  memset(es->stage_done_until, 0, sizeof(es->stage_done_until));
  for (int ch = 0; ch < KMM_MAX_CH; ch++)
    for (int v = 0; v < KMM_MAX_VL; v++) es->rxvl[ch][v].fresh = 1;
  for (int v = 0; v < KMM_MAX_VL; v++) es->red[v].fresh = 1;
  memset(es->win_cc, 0, sizeof(es->win_cc));
  memset(es->pc, 0, sizeof(es->pc));
  memset(es->vc, 0, sizeof(es->vc));
  memset(es->rx_verdicts, 0, sizeof(es->rx_verdicts));
  memset(es->rx_octets_slack, 0, sizeof(es->rx_octets_slack));
  memset(es->tx_verdicts, 0, sizeof(es->tx_verdicts));
  memset(es->line, 0, sizeof(es->line));
  memset(es->late_slack, 0, sizeof(es->late_slack));
  es->pend = es->old_valid = 0;
}

/* ---------------------------------------------------------------- bank commit */
static int ch_mask_all(const kmm_es_t *es) { return (1 << es->cfg.num_ch) - 1; }

void kmm_es_commit(kmm_es_t *es, const kmm_cfg_t *next, int64_t cc) {
  if (!es->pend_cfg) es->pend_cfg = (kmm_cfg_t *)malloc(sizeof(kmm_cfg_t));
  *es->pend_cfg = *next;
  es->pend_cfg->en = es->cfg.en;  // registers stay; tables and rates come from the bank
  es->pend_cfg->ch_en = es->cfg.ch_en;
  es->pend_cc = cc;
  es->pend = 1;
  es->rebound = 0;
  memset(es->rebound_vl, 0, sizeof(es->rebound_vl));
}

const kmm_cfg_t *kmm_es_cfg_for_cc(const kmm_es_t *es, int64_t cc) {
  if (es->pend && cc >= es->pend_cc) return es->pend_cfg;
  if (es->old_valid && cc < es->switch_cc) return es->old_cfg;
  return &es->cfg;
}

static void ring_remove(kmm_ring_t *r, int k) {
  for (int i = k + 1; i < r->n; i++) {
    r->f[i - 1] = r->f[i];
    r->id[i - 1] = r->id[i];
    r->t_adm[i - 1] = r->t_adm[i];
    r->qmask[i - 1] = r->qmask[i];
  }
  r->n--;
}

/* insert in admission order: a moved frame may be older than frames already on the channel */
static void ring_insert(kmm_ring_t *r, uint64_t id, uint64_t t_adm, int qmask,
                        const kmm_frame_t *f) {
  int k = r->n;
  while (k > 0 && r->id[k - 1] > id) k--;
  for (int i = r->n; i > k; i--) {
    r->f[i] = r->f[i - 1];
    r->id[i] = r->id[i - 1];
    r->t_adm[i] = r->t_adm[i - 1];
    r->qmask[i] = r->qmask[i - 1];
  }
  r->f[k] = *f;
  r->id[k] = id;
  r->t_adm[k] = t_adm;
  r->qmask[k] = qmask;
  r->n++;
}

static kmm_txexp_t *new_txexp(int cls, int vl, int ch, int sn, uint64_t id, const kmm_frame_t *f);

/* TT frames of channel ch held against its reference limit: in a ring or staged and not yet
 * sent (a frame is released once sent). */
static int tt_room(const kmm_es_t *es, int ch) {
  int n = es->tt_exp[ch].n;
  for (int v = 0; v < es->cfg.num_vl; v++) n += es->ring[ch][v].n;
  return n < es->cfg.ref_limit[ch][KMM_CLS_TT];
}

/* RC eligibility: previous eligibility + the BAG in force, or the arrival if later; a BAG that a
 * commit changed applies from the last release (units/sched.rst, km_rc_shaper). */
static uint64_t rc_pace(kmm_es_t *es, int v, uint32_t bag, uint64_t t) {
  uint64_t elig = t;
  if (es->rc_elig_valid[v] && es->rc_elig[v] + bag > elig)
    elig = es->rc_elig[v] + bag;
  es->rc_elig[v] = elig;
  es->rc_elig_valid[v] = 1;
  return elig;
}

/* A TT VL whose class or channel mask the new bank changes: a frame not yet started on any
 * channel is rebound to the new class and mask (TT: the new mask's rings; RC: released under
 * the new priority and mask at the boundary); leftover copies of a frame already started on
 * some channel are flushed and counted. Runs before the new bank first stages. */
static void rebind_moved(kmm_es_t *es, const kmm_cfg_t *old, const kmm_cfg_t *nw,
                         uint64_t boundary, int only_vl) {
  int all = ch_mask_all(es) & es->cfg.ch_en;
  for (int v = 0; v < old->num_vl; v++) {
    if (only_vl >= 0 && v != only_vl) continue;
    const kmm_vl_t *a = &old->vl[v], *b = &nw->vl[v];
    if (!a->valid || a->cls != KMM_CLS_TT) continue;
    int new_mask = b->mask & all;
    if (b->valid && b->cls == KMM_CLS_TT && (a->mask & all) == new_mask) continue;
    struct {
      uint64_t id, t_adm;
      int qmask, held;
      kmm_frame_t f;
    } fr[KMM_MAX_CH * KMM_TT_RING];
    int n = 0;
    for (int ch = 0; ch < es->cfg.num_ch; ch++) {
      kmm_ring_t *r = &es->ring[ch][v];
      for (int k = 0; k < r->n; k++) {
        int j = 0;
        while (j < n && fr[j].id != r->id[k]) j++;
        if (j == n) {
          fr[n].id = r->id[k];
          fr[n].t_adm = r->t_adm[k];
          fr[n].qmask = r->qmask[k];
          fr[n].held = 0;
          fr[n].f = r->f[k];
          n++;
        }
        fr[j].held |= 1 << ch;
      }
      r->n = 0;
    }
    for (int j = 0; j < n; j++) {
      int started = (fr[j].qmask & ~fr[j].held) != 0;
      int new_tt = b->valid && b->tx_en && b->cls == KMM_CLS_TT;
      if (started || !b->valid || !b->tx_en || (b->cls != KMM_CLS_TT && b->cls != KMM_CLS_RC)) {
        // a started frame keeps its copies on channels the new bank still sends it on
        for (int ch = 0; ch < es->cfg.num_ch; ch++) {
          if (!(fr[j].held >> ch & 1)) continue;
          if (started && new_tt && (new_mask >> ch & 1))
            ring_insert(&es->ring[ch][v], fr[j].id, fr[j].t_adm, fr[j].qmask, &fr[j].f);
          else
            es->pc[ch][KMM_PC_TT_FLUSH]++;
        }
        continue;
      }
      if (b->cls == KMM_CLS_TT) {
        // an added copy (a channel the frame was not bound to) is held to the ring and the
        // reference limit; a copy already there stays
        int q = 0;
        for (int ch = 0; ch < es->cfg.num_ch; ch++)
          if ((new_mask >> ch & 1) &&
              ((fr[j].held >> ch & 1) || (es->ring[ch][v].n < KMM_TT_RING && tt_room(es, ch))))
            q |= 1 << ch;
        for (int ch = 0; ch < es->cfg.num_ch; ch++) {
          if (!(new_mask >> ch & 1)) continue;
          if (!(q >> ch & 1)) {
            es->pc[ch][KMM_PC_Q_DROP]++;
            continue;
          }
          ring_insert(&es->ring[ch][v], fr[j].id, fr[j].t_adm, q, &fr[j].f);
        }
      } else {
        uint64_t elig = rc_pace(es, v, b->bag, boundary);
        int sn = fr[j].f.b[fr[j].f.len - 5];
        for (int ch = 0; ch < es->cfg.num_ch; ch++) {
          if (!(new_mask >> ch & 1)) continue;
          kmm_txexp_t *x = new_txexp(KMM_CLS_RC, v, ch, sn, fr[j].id, &fr[j].f);
          x->t_min = elig;
          x->t_max = elig + es->rc_jitter_max;
          kmm_txq_push(&es->rc_exp[ch][v], x);
        }
      }
      if (es->verbose)
        printf("kmm: VL %d frame %llu rebound to class %d mask %d\n", v,
               (unsigned long long)fr[j].id, b->cls, new_mask);
    }
  }
}

/* At the target cycle's start every table and rate switches; TT ring entries of a VL that a
 * channel no longer dispatches are flushed and counted [T5]. */
void kmm_es_commit_apply(kmm_es_t *es, uint64_t now) {
  if (!es->pend || !es->cc_known) return;
  uint64_t start = kmm_cc_start(es, es->pend_cc);
  if (now < start) return;
  // every VL settles at the boundary, those rebound early again for frames admitted since
  rebind_moved(es, &es->cfg, es->pend_cfg, start, -1);
  es->rebound = 0;
  if (!es->old_cfg) es->old_cfg = (kmm_cfg_t *)malloc(sizeof(kmm_cfg_t));
  *es->old_cfg = es->cfg;
  int en = es->cfg.en, ch_en = es->cfg.ch_en;
  es->cfg = *es->pend_cfg;
  es->cfg.en = en;
  es->cfg.ch_en = ch_en;
  es->old_valid = 1;
  es->switch_cc = es->pend_cc;
  es->switch_t = start;
  es->trans_until = start + es->transition;
  es->pend = 0;
  for (int ch = 0; ch < es->cfg.num_ch; ch++)
    for (int v = 0; v < es->cfg.num_vl; v++) {
      kmm_ring_t *r = &es->ring[ch][v];
      if (!r->n) continue;
      int used = 0;
      for (int i = 0; i < es->cfg.disp_n[ch]; i++) used |= es->cfg.disp[ch][i].vl == v;
      if (used) continue;
      es->pc[ch][KMM_PC_TT_FLUSH] += (uint64_t)r->n;
      r->n = 0;
    }
}

static int ring_has(const kmm_ring_t *r, uint64_t id) {
  for (int k = 0; k < r->n; k++)
    if (r->id[k] == id) return 1;
  return 0;
}

/* Back to the rings as they were before each early rebind: a copy stays where it still is, or,
 * on a channel the new bank drops, while the frame was not staged anywhere since (a staged
 * frame has started). Frames the rebind released as RC are not taken back. */
void kmm_es_commit_undo(kmm_es_t *es) {
  if (!es->pend || !es->rebound) return;
  for (int v = 0; v < es->cfg.num_vl; v++) {
    if (!es->rebound_vl[v]) continue;
    int new_mask = es->pend_cfg->vl[v].mask, old_mask = es->cfg.vl[v].mask;
    kmm_ring_t now[KMM_MAX_CH];
    for (int ch = 0; ch < es->cfg.num_ch; ch++) now[ch] = es->ring[ch][v];
    for (int ch = 0; ch < es->cfg.num_ch; ch++) {
      const kmm_ring_t *was = &es->snap[ch * KMM_MAX_VL + v];
      kmm_ring_t *r = &es->ring[ch][v];
      r->n = 0;
      for (int k = 0; k < was->n; k++) {
        int any = 0;
        for (int j = 0; j < es->cfg.num_ch; j++) any |= ring_has(&now[j], was->id[k]);
        if (ring_has(&now[ch], was->id[k]) || (!(new_mask >> ch & 1) && any))
          ring_insert(r, was->id[k], was->t_adm[k], was->qmask[k] & old_mask, &was->f[k]);
      }
    }
    es->rebound_vl[v] = 0;
  }
  es->rebound = 0;
}

uint64_t kmm_cc_dur(const kmm_es_t *es) { return (uint64_t)es->cfg.ic_dur << es->cfg.cc_log2; }

uint64_t kmm_cc_start(const kmm_es_t *es, int64_t n) {
  return es->cc_origin + (uint64_t)(n - es->cc_base) * kmm_cc_dur(es);
}

int64_t kmm_cc_index(const kmm_es_t *es, uint64_t t) {
  if (t < es->cc_origin) return es->cc_base - 1;
  return es->cc_base + (int64_t)((t - es->cc_origin) / kmm_cc_dur(es));
}

/* ---------------------------------------------------------------- transmit */
static kmm_txexp_t *new_txexp(int cls, int vl, int ch, int sn, uint64_t id, const kmm_frame_t *f) {
  kmm_txexp_t *e = (kmm_txexp_t *)calloc(1, sizeof(*e));
  e->cls = cls;
  e->vl = vl;
  e->ch = ch;
  e->sn = sn;
  e->id = id;
  e->f = *f;
  return e;
}

/* Stage every dispatch whose staging time (dispatch - LEAD) is at or before now [section 4]. */
void kmm_es_advance(kmm_es_t *es, uint64_t now) {
  kmm_es_commit_apply(es, now);
  const kmm_cfg_t *c = &es->cfg;
  if (!es->cc_known || !c->en) return;
  uint64_t dur = kmm_cc_dur(es);
  for (int ch = 0; ch < c->num_ch; ch++) {
    if (!(c->ch_en >> ch & 1) || (c->disp_n[ch] == 0 && !(es->pend && es->pend_cfg->disp_n[ch])))
      continue;
    uint64_t from = es->stage_done_until[ch];
    if (from < es->tt_from) from = es->tt_from;
    int64_t n = kmm_cc_index(es, from);
    if (n < 0) n = 0;
    for (;; n++) {
      uint64_t base = kmm_cc_start(es, n);
      if (base > now + c->lead + dur) break;
      int stop = 0;
      const kmm_cfg_t *tc = kmm_es_cfg_for_cc(es, n);  // the bank of this cycle
      for (int i = 0; i < tc->disp_n[ch]; i++) {
        uint64_t d = base + tc->disp[ch][i].offset;
        if (d < from || (d == from && es->stage_done_until[ch] != 0)) continue;
        if (d - c->lead > now) {
          stop = 1;
          break;
        }
        int svl = tc->disp[ch][i].vl;
        if (es->pend && n >= es->pend_cc && !es->rebound_vl[svl]) {
          // a VL settles at its first new-bank staging, before the boundary
          if (!es->snap) es->snap = (kmm_ring_t *)malloc(sizeof(kmm_ring_t) * KMM_MAX_CH * KMM_MAX_VL);
          for (int k = 0; k < c->num_ch; k++) es->snap[k * KMM_MAX_VL + svl] = es->ring[k][svl];
          rebind_moved(es, &es->cfg, es->pend_cfg, kmm_cc_start(es, es->pend_cc), svl);
          es->rebound_vl[svl] = 1;
          es->rebound = 1;
        }
        if (es->tt_stop_at && d - c->lead >= es->tt_stop_at &&
            (!es->tt_resume_at || d < es->tt_resume_at)) {
          es->stage_done_until[ch] = d;  // out of sync: skipped, the ring keeps its frames
          continue;
        }
        int vl = tc->disp[ch][i].vl;
        kmm_ring_t *r = &es->ring[ch][vl];
        if (r->n > 0 && r->t_adm[0] <= d - c->lead) {
          kmm_txexp_t *e = new_txexp(KMM_CLS_TT, vl, ch, r->f[0].b[r->f[0].len - 5], r->id[0],
                                     &r->f[0]);
          e->t_min = e->t_max = d;
          e->mode = tc->disp[ch][i].mode;
          kmm_txq_push(&es->tt_exp[ch], e);
          ring_remove(r, 0);
        } else {
          es->pc[ch][KMM_PC_TT_EMPTY]++;
        }
        es->stage_done_until[ch] = d;
      }
      if (stop) break;
    }
  }
}

int kmm_es_host_tx(kmm_es_t *es, int cls, int channel, const kmm_frame_t *in, uint64_t t) {
  const kmm_cfg_t *c = &es->cfg;
  kmm_es_advance(es, t);
  int verdict = KMM_TX_OK;
  int vl = -1;
  uint64_t dest = kmm_dest(in);
  uint64_t pcf_dest = (uint64_t)c->ct_marker << 16 | c->pcf_vl_id;
  kmm_frame_t f = *in;
  int mask;
  if (cls == KMM_CLS_BE) {
    mask = channel & ch_mask_all(es) & c->ch_en;
    if (!c->en) verdict = KMM_TX_DISABLED;
    else if (dest == pcf_dest) verdict = KMM_TX_BAD_DEST;
    else if (kmm_ethertype(in) == KMM_ETH_PCF) verdict = KMM_TX_PCF_ETH;
    else if (in->len > KMM_MAX_FRAME - 4) verdict = KMM_TX_TOO_LONG;
    else if (mask == 0) verdict = KMM_TX_NO_CHANNEL;
  } else {
    vl = channel;
    const kmm_vl_t *e = vl < c->num_vl ? &c->vl[vl] : NULL;
    int padded = in->len < KMM_VL_PAD ? KMM_VL_PAD : in->len;
    mask = e ? e->mask & ch_mask_all(es) & c->ch_en : 0;
    if (!c->en) verdict = KMM_TX_DISABLED;
    else if (!e || !e->valid) verdict = KMM_TX_BAD_VL;
    else if (e->cls != cls) verdict = KMM_TX_BAD_CLASS;
    else if (!e->tx_en) verdict = KMM_TX_DISABLED;
    else if (dest != ((uint64_t)c->ct_marker << 16 | e->vl_id) || dest == pcf_dest)
      verdict = KMM_TX_BAD_DEST;
    else if (kmm_ethertype(in) == KMM_ETH_PCF) verdict = KMM_TX_PCF_ETH;
    else if (padded + 1 + 4 > KMM_MAX_FRAME) verdict = KMM_TX_TOO_LONG;
    else if (padded + 1 + 4 > e->mfs) verdict = KMM_TX_MFS;  // MFS counts SN and FCS [R11]
    else if (mask == 0) verdict = KMM_TX_NO_CHANNEL;
    if (verdict == KMM_TX_OK) {
      if (f.len < KMM_VL_PAD) {
        memset(f.b + f.len, 0, KMM_VL_PAD - f.len);
        f.len = KMM_VL_PAD;
      }
      f.b[f.len++] = (uint8_t)es->tx_sn[vl];
      es->tx_sn[vl] = kmm_sn_next(es->tx_sn[vl]);
    }
  }
  es->tx_verdicts[verdict]++;
  if (verdict != KMM_TX_OK) {
    if (vl >= 0 && vl < c->num_vl) es->vc[vl][KMM_VC_TX_DROP]++;
    else if (vl >= c->num_vl) es->pc[0][KMM_PC_TX_VL_DROP]++;  // no VL to count it on
    if (cls == KMM_CLS_BE)  // a refused BE frame counts on each channel it asked for
      for (int ch = 0; ch < c->num_ch; ch++)
        if (channel >> ch & 1) es->pc[ch][KMM_PC_Q_DROP]++;
    if (es->verbose) printf("kmm: host %d frame refused: %s\n", cls, kmm_tx_name[verdict]);
    return verdict;
  }
  if (f.len < 60) {  // MAC padding, BE only in practice
    memset(f.b + f.len, 0, 60 - f.len);
    f.len = 60;
  }
  kmm_fcs_append(&f);
  uint64_t id = ++es->host_id;
  if (vl >= 0) es->vc[vl][KMM_VC_TX]++;  // frames admitted
  int sn = cls == KMM_CLS_BE ? -1 : f.b[f.len - 5];
  if (cls == KMM_CLS_RC) {
    const kmm_vl_t *e = &c->vl[vl];
    uint64_t elig = rc_pace(es, vl, e->bag, t);
    for (int ch = 0; ch < c->num_ch; ch++) {
      if (!(mask >> ch & 1)) continue;
      kmm_txexp_t *x = new_txexp(cls, vl, ch, sn, id, &f);
      x->t_min = elig;
      x->t_max = elig + es->rc_jitter_max;
      kmm_txq_push(&es->rc_exp[ch][vl], x);
    }
  } else if (cls == KMM_CLS_TT) {
    // after the pending commit's rebind a moved VL binds to its new mask
    if (es->pend && es->rebound_vl[vl] && es->pend_cfg->vl[vl].cls == KMM_CLS_TT)
      mask = es->pend_cfg->vl[vl].mask & ch_mask_all(es) & c->ch_en;
    int q = 0;
    for (int ch = 0; ch < c->num_ch; ch++)
      if ((mask >> ch & 1) && es->ring[ch][vl].n < KMM_TT_RING && tt_room(es, ch)) q |= 1 << ch;
    for (int ch = 0; ch < c->num_ch; ch++) {
      if (!(mask >> ch & 1)) continue;
      kmm_ring_t *r = &es->ring[ch][vl];
      if (!(q >> ch & 1)) {  // full ring drops for this channel only [T9]
        es->pc[ch][KMM_PC_Q_DROP]++;
        continue;
      }
      r->f[r->n] = f;
      r->id[r->n] = id;
      r->t_adm[r->n] = t;
      r->qmask[r->n] = q;
      r->n++;
    }
  } else {
    if (es->be_queue_rules) kmm_es_be_hol(es, t);
    for (int ch = 0; ch < c->num_ch; ch++) {
      if (!(mask >> ch & 1)) continue;
      kmm_txexp_t *x = new_txexp(cls, -1, ch, -1, id, &f);
      x->t_min = t;
      x->t_max = UINT64_MAX;
      x->t_head = t;
      if (es->be_queue_rules) {
        // the queue holds every replica not yet released, the one on the line included, since
        // an aborted one goes back to the head; over the limit a push drops [T9]. The block
        // releases at done, up to be_pop_lead before the frame's end at the pins, where the
        // model still counts it: a push then may find room or not.
        int n_min = 0, n_max = 0;
        const kmm_txexp_t *h = es->be_exp[ch].head;
        for (const kmm_txexp_t *q = h; q; q = q->next) {
          int gone = q == h && !q->on_wire && c->hol_timeout &&
                     q->t_head + c->hol_timeout <= t;  // past its deadline: released
          if (gone) continue;
          n_max++;
          n_min += !q->may_miss;
        }
        int limit = c->ref_limit[ch][KMM_CLS_BE];
        int releasing = h && h->on_wire && t + es->be_pop_lead[ch] >= h->t_end;
        if (n_min >= limit && !releasing) {
          es->pc[ch][KMM_PC_Q_DROP]++;
          free(x);
          continue;
        }
        if (n_max >= limit) {
          x->may_miss = 1;  // the block may have had no room
          es->be_either[ch]++;
        }
      }
      kmm_txq_push(&es->be_exp[ch], x);
    }
  }
  return KMM_TX_OK;
}

void kmm_es_be_left(kmm_es_t *es, int ch, uint64_t sof) {
  kmm_txexp_t *h = es->be_exp[ch].head;
  if (h && h->t_head < sof) h->t_head = sof;
}

/* A BE head that has not started HOL_TIMEOUT after it became head is dropped for its channel and
 * counted [T8]; the slack covers the start of the frame at the pins against the block's timer. */
void kmm_es_be_hol(kmm_es_t *es, uint64_t now) {
  if (!es->be_queue_rules || es->cfg.hol_timeout == 0) return;
  for (int ch = 0; ch < es->cfg.num_ch; ch++) {
    kmm_txexp_t *h;
    while ((h = es->be_exp[ch].head) != NULL && !h->on_wire &&
           h->t_head + es->cfg.hol_timeout + es->be_hol_slack < now) {
      uint64_t dropped_at = h->t_head + es->cfg.hol_timeout;
      if (es->verbose)
        printf("kmm: ch%d BE head of %d bytes dropped at %llu (HOL timeout)\n", ch, h->f.len,
               (unsigned long long)dropped_at);
      free(kmm_txq_pop(&es->be_exp[ch]));
      es->pc[ch][KMM_PC_HOL_DROP]++;
      if (es->be_exp[ch].head) kmm_es_be_left(es, ch, dropped_at);
    }
  }
}

void kmm_es_tx_done(kmm_es_t *es, int ch, int cls, int vl, int len) {
  es->pc[ch][KMM_PC_TX]++;
  es->pc[ch][KMM_PC_TX_OCTETS] += (uint64_t)len;
  (void)cls;
  (void)vl;
}

/* ---------------------------------------------------------------- receive */
static int window_hit(kmm_es_t *es, int ch, int vl, uint64_t t, int *entry, uint64_t *cyc) {
  if (!es->cc_known) return 0;
  int64_t n = kmm_cc_index(es, t);
  // a window may run past its cycle's end; none before the first cycle
  for (int64_t k = n; k >= n - 1 && k >= es->cc_base; k--) {
    uint64_t base = kmm_cc_start(es, k);
    const kmm_cfg_t *tc = kmm_es_cfg_for_cc(es, k);  // windows belong to their cycle's bank [S1]
    for (int i = 0; i < tc->acc_n[ch]; i++) {
      const kmm_acc_t *a = &tc->acc[ch][i];
      if (a->vl != vl) continue;
      if (t >= base + a->open && t <= base + a->close && es->win_cc[ch][i] != (uint64_t)k + 1) {
        *entry = i;
        *cyc = (uint64_t)k;
        return 1;
      }
    }
  }
  return 0;
}

/* A frame a PHY adapter or the rate mux drops (sfd_drop, adapter_drop) or a dead PHY clock cuts
 * (phy_dead): its port counter. */
void kmm_es_phy_drop(kmm_es_t *es, int ch, int counter) { es->pc[ch][counter]++; }

/* An RX pool whose limit is below one maximum frame refuses every reservation [R7]. */
static int rx_pool_short(const kmm_cfg_t *c, int cls) {
  int limit = c->pool_limit[3 + cls];
  return limit > 0 && limit < (KMM_MAX_FRAME + 63) / 64;
}

/* One rule set's checks on a frame of a known VL, in the order of units/rx.rst: the first
 * failing check's VL counter, or -1 when the set passes. GCRA on a base time B kept without the
 * BAG [R6]: the set passes if t + JITTER_TOL >= B + BAG, and on acceptance B = max(t, B + BAG)
 * with this set's BAG; fresh: B = t. */
static int set_checks(kmm_es_t *es, int ch, int idx, const kmm_vl_t *e, const kmm_frame_t *f,
                      uint64_t t, int64_t base, int fresh, int psn, int sn, int *win,
                      uint64_t *win_cyc, int64_t *base_out) {
  if (f->len > e->mfs) return KMM_VC_MFS_DROP;
  if (e->cls == KMM_CLS_TT && !window_hit(es, ch, idx, t, win, win_cyc)) return KMM_VC_TT_DROP;
  if (e->cls != KMM_CLS_TT) {
    if (fresh) {
      *base_out = (int64_t)t;
    } else {
      if ((int64_t)t + (int64_t)e->jitter_tol < base + (int64_t)e->bag) return KMM_VC_BAG_VIOL;
      *base_out = (int64_t)t > base + (int64_t)e->bag ? (int64_t)t : base + (int64_t)e->bag;
    }
  }
  if (e->integrity && !fresh && sn != 0) {
    int d = kmm_sn_dist(psn, sn);
    if (d < 1 || d > 1 + e->mcfl) return KMM_VC_INTEGRITY;
  }
  return -1;
}

/* During TRANSITION the old bank's entry of the same VL is a second rule set [S1]: the frame
 * passes if either set passes all its checks, the active one first; a refusal counts the active
 * set's reason. NULL outside TRANSITION or when the old bank does not know the VL. */
static const kmm_vl_t *old_set(const kmm_es_t *es, int idx, uint16_t vl_id, uint64_t t) {
  if (!es->old_valid || t >= es->trans_until) return NULL;
  const kmm_vl_t *o = &es->old_cfg->vl[idx];
  return o->valid && o->rx_en && o->vl_id == vl_id ? o : NULL;
}

static int rx_verdict(kmm_es_t *es, int ch, const kmm_frame_t *f, uint64_t t, int phy_err,
                      int *vl_out) {
  kmm_cfg_t *c = &es->cfg;
  uint64_t *pc = es->pc[ch];
  *vl_out = -1;
  if (!c->en || !(c->ch_en >> ch & 1)) return KMM_RX_DISABLED;
  pc[KMM_PC_RX]++;
  pc[KMM_PC_RX_OCTETS] += (uint64_t)(f->len < KMM_RX_OCTETS_MAX ? f->len : KMM_RX_OCTETS_MAX);
  if (phy_err) {
    pc[KMM_PC_PHY_ERR]++;
    return KMM_RX_PHY;
  }
  if (f->len < KMM_MIN_FRAME) {
    pc[KMM_PC_RUNT]++;
    return KMM_RX_RUNT;
  }
  if (f->len > KMM_MAX_FRAME) {
    pc[KMM_PC_OVERSIZE]++;  // its octets count in full, as received
    return KMM_RX_OVERSIZE;
  }
  if (!kmm_fcs_ok(f)) {
    pc[KMM_PC_FCS_ERR]++;
    return KMM_RX_FCS;
  }
  uint64_t dest = kmm_dest(f);
  uint16_t et = kmm_ethertype(f);
  // PAUSE to the reserved multicast or the station address, 64..1518 bytes, FCS good
  if ((dest == 0x0180C2000001ull || dest == c->station_mac) && et == KMM_ETH_PAUSE &&
      f->b[14] == 0 && f->b[15] == 1) {
    pc[KMM_PC_PAUSE_RX]++;
    return KMM_RX_PAUSE;
  }
  if (kmm_pcf_is_pcf_dest(f, c->ct_marker, c->pcf_vl_id) && et == KMM_ETH_PCF &&
      f->len == KMM_PCF_BYTES) {
    kmm_pcf_t p;
    if (kmm_pcf_accept(c, f, &p)) {
      pc[KMM_PC_PCF_RX]++;
      return KMM_RX_PCF;
    }
    pc[KMM_PC_PCF_DROP]++;
    return KMM_RX_PCF_DROP;
  }
  if ((uint32_t)(dest >> 16) == c->ct_marker) {
    uint16_t vl_id = (uint16_t)dest;
    int idx = vl_id & (c->num_vl - 1);
    kmm_vl_t *e = &c->vl[idx];
    if (!e->valid || e->vl_id != vl_id || !e->rx_en) {
      pc[KMM_PC_UNKNOWN_VL]++;
      return KMM_RX_UNKNOWN_VL;
    }
    *vl_out = idx;
    uint64_t *vc = es->vc[idx];
    kmm_rxvl_t *s = &es->rxvl[ch][idx];
    int fresh = s->fresh || s->tag != vl_id;
    int sn = f->b[f->len - 5];
    int win = -1;
    uint64_t win_cyc = 0;
    int64_t base = s->base;
    // the VL counter of the first failing check of the active set, -1 if a set passes
    int refused = set_checks(es, ch, idx, e, f, t, s->base, fresh, s->psn, sn, &win, &win_cyc,
                             &base);
    const kmm_vl_t *o = old_set(es, idx, vl_id, t);
    int passed_cls = e->cls;
    if (refused >= 0 && o) {
      int owin = -1;
      uint64_t owin_cyc = 0;
      int64_t obase = s->base;
      if (set_checks(es, ch, idx, o, f, t, s->base, fresh, s->psn, sn, &owin, &owin_cyc,
                     &obase) < 0) {
        refused = -1;
        win = owin;
        win_cyc = owin_cyc;
        base = obase;
        passed_cls = o->cls;
      }
    }
    // the checks run whether or not the RX pool reserves: a refusal counts its own reason [R7]
    if (refused >= 0) {
      vc[refused]++;
      if (!fresh) s->psn = sn;  // a refused frame resynchronizes SN integrity; B is kept
      return refused == KMM_VC_MFS_DROP   ? KMM_RX_MFS
             : refused == KMM_VC_TT_DROP  ? KMM_RX_TT_WINDOW
             : refused == KMM_VC_BAG_VIOL ? KMM_RX_BAG
                                          : KMM_RX_INTEGRITY;
    }
    // accepted: the receive state is written even if the buffer then refuses the frame
    s->fresh = 0;
    s->tag = vl_id;
    s->psn = sn;
    if (passed_cls == KMM_CLS_TT)
      es->win_cc[ch][win] = win_cyc + 1;
    else
      s->base = base;
    if (rx_pool_short(c, e->cls)) {
      pc[KMM_PC_NO_BUFFER]++;
      return KMM_RX_NO_BUFFER;
    }
    // rx_ok counts every copy the ingress filter accepts, so delivered = rx_ok - redundant
    vc[KMM_VC_RX_OK]++;
    if (e->cls == KMM_CLS_TT) vc[KMM_VC_TT_RX]++;
    kmm_red_t *r = &es->red[idx];
    int rfresh = r->fresh || r->tag != vl_id;
    int deliver;
    // during TRANSITION: deliver-all set in either bank, the smaller SKEW_MAX (units/rx.rst)
    int deliver_all = e->deliver_all || (o && o->deliver_all);
    uint64_t skew_max = o && o->skew_max < e->skew_max ? o->skew_max : e->skew_max;
    if (deliver_all || rfresh) deliver = 1;
    else if (sn == 0) deliver = !(r->zero_seen && t - r->zero_t <= skew_max);
    else {
      int d = kmm_sn_dist(r->last_sn, sn);
      deliver = (d >= 1 && d <= 127) || t - r->last_t > skew_max;
    }
    if (!deliver) {
      vc[KMM_VC_REDUNDANT]++;
      return KMM_RX_REDUNDANT;
    }
    r->fresh = 0;
    r->tag = vl_id;
    r->last_sn = sn;
    r->last_t = t;
    if (sn == 0) {
      r->zero_seen = 1;
      r->zero_t = t;
    }
    return KMM_RX_DELIVER;
  }
  if (c->be_promisc || dest == c->station_mac || dest == 0xFFFFFFFFFFFFull) {
    if (rx_pool_short(c, KMM_CLS_BE)) {
      pc[KMM_PC_NO_BUFFER]++;
      return KMM_RX_NO_BUFFER;
    }
    return KMM_RX_DELIVER;
  }
  pc[KMM_PC_ADDR_DROP]++;
  return KMM_RX_ADDR;
}

int kmm_es_rx(kmm_es_t *es, int ch, int rate, const kmm_frame_t *f, uint64_t sfd, int phy_err) {
  kmm_es_commit_apply(es, sfd);
  int vl;
  int v = rx_verdict(es, ch, f, sfd, phy_err, &vl);
  es->rx_verdicts[v]++;
  if (es->verbose)
    printf("kmm: rx ch%d len %d t %llu vl %d -> %s\n", ch, f->len, (unsigned long long)sfd, vl,
           kmm_rx_name[v]);
  // every frame an RX writer reserves for takes pool room until fin or the host's read
  int rec = v == KMM_RX_NO_BUFFER ? -1 : kmm_pool_rx(es, ch, rate, f, sfd, v == KMM_RX_DELIVER);
  if (v != KMM_RX_DELIVER) return v;
  kmm_rxexp_t *x = (kmm_rxexp_t *)calloc(1, sizeof(*x));
  x->cls = vl >= 0 ? es->cfg.vl[vl].cls : KMM_CLS_BE;
  x->ch = ch;
  x->vl = vl;
  x->vl_id = vl >= 0 ? es->cfg.vl[vl].vl_id : 0;
  x->ts = sfd;
  x->rate = rate;
  x->f = *f;
  x->f.len -= 4;  // FCS stripped
  x->pool_rec = rec;
  rxq_push(&es->rx_exp[x->cls], x);
  return v;
}
