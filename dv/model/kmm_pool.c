/* RX pool ledger: which received frames the buffer must refuse for lack of room, by the pool rule
 * of units/buf.rst (24 cells reserved at sop, 24 - n returned at fin, n at the host reader's
 * free; within pool_limit and the sum of pools within NUM_CELLS - 9 - NUM_WR). */
#include <stdio.h>
#include <stdlib.h>

#include "kmm.h"

#define RES_CELLS 24         /* MAX_FRAME_CELLS */
#define CELL_BYTES 64
#define RSV_NS 300           /* sop at the writer after the first 8 bytes: PHY, MAC, ingress */
#define FIN_NS 300           /* fin after the last byte: verdict, descriptor write */

/* pool the RX writer reserves in for this frame, or -1 when it never reaches a writer */
static int admitted_pool(const kmm_cfg_t *c, const kmm_frame_t *f) {
  if (f->len <= 4) return -1;  // a fragment the MAC does not deliver
  uint64_t dest = kmm_dest(f);
  uint16_t et = kmm_ethertype(f);
  if ((dest == 0x0180C2000001ull || dest == c->station_mac) && et == KMM_ETH_PAUSE) return -1;
  if ((uint32_t)(dest >> 16) == c->ct_marker) {
    if (kmm_pcf_is_pcf_dest(f, c->ct_marker, c->pcf_vl_id)) return -1;  // not buffered
    const kmm_vl_t *e = &c->vl[(uint16_t)dest & (c->num_vl - 1)];
    if (!e->valid || e->vl_id != (uint16_t)dest || !e->rx_en) return -1;
    return 3 + e->cls;
  }
  if (c->be_promisc || dest == c->station_mac || dest == 0xFFFFFFFFFFFFull) return 3 + KMM_CLS_BE;
  return -1;
}

int kmm_pool_rx(kmm_es_t *es, int ch, int rate, const kmm_frame_t *f, uint64_t sfd, int deliver) {
  int pool = admitted_pool(&es->cfg, f);
  if (pool < 0) return -1;
  if (es->nres == es->res_cap) {
    es->res_cap = es->res_cap ? 2 * es->res_cap : 1024;
    es->res = (kmm_rxres_t *)realloc(es->res, (size_t)es->res_cap * sizeof(kmm_rxres_t));
  }
  uint64_t byte_ps = kmm_byte_time_ps(rate);
  int stored = f->len - 4 > KMM_MAX_FRAME - 4 ? KMM_MAX_FRAME - 4 : f->len - 4;
  kmm_rxres_t *r = &es->res[es->nres];
  r->pool = pool;
  r->ch = ch;
  r->cells = stored > 0 ? (stored + CELL_BYTES - 1) / CELL_BYTES : 1;
  r->deliver = deliver;
  r->seen = KMM_RES_UNSEEN;
  r->verdict = KMM_RES_EITHER;
  r->rsv_lo = sfd;
  r->rsv_hi = sfd + (8 * byte_ps + 999) / 1000 + RSV_NS;
  r->eof_lo = sfd + (uint64_t)f->len * byte_ps / 1000;
  r->eof_hi = r->eof_lo + FIN_NS;
  r->free_lo = r->eof_lo;
  r->free_hi = deliver ? UINT64_MAX : r->eof_hi + FIN_NS;  // refused or redundant: freed at fin
  return es->nres++;
}

void kmm_pool_delivered(kmm_es_t *es, int rec, uint64_t free_lo, uint64_t free_hi) {
  if (rec < 0 || rec >= es->nres) return;
  kmm_rxres_t *r = &es->res[rec];
  r->seen = KMM_RES_HELD;
  r->free_lo = free_lo > r->eof_lo ? free_lo : r->eof_lo;
  r->free_hi = free_hi > r->free_lo ? free_hi : r->free_lo;
}

void kmm_pool_absent(kmm_es_t *es, int rec) {
  if (rec >= 0 && rec < es->nres) es->res[rec].seen = KMM_RES_ABSENT;
}

/* 1 held, 0 never reserved, -1 not known */
static int held(const kmm_rxres_t *g, int judged) {
  if (g->deliver) return g->seen == KMM_RES_HELD ? 1 : g->seen == KMM_RES_ABSENT ? 0 : -1;
  if (!judged) return -1;
  return g->verdict == KMM_RES_ACCEPT ? 1 : g->verdict == KMM_RES_REFUSE ? 0 : -1;
}

/* cells g certainly holds throughout [a, b] */
static int cells_min(const kmm_rxres_t *g, int h, uint64_t a, uint64_t b) {
  if (h != 1 || a < g->rsv_hi || b >= g->free_lo) return 0;
  return b < g->eof_lo ? RES_CELLS : g->cells;
}

/* cells g may hold at some time in [a, b] */
static int cells_max(const kmm_rxres_t *g, int h, uint64_t a, uint64_t b) {
  if (h == 0) return 0;
  if (a < g->eof_hi && b >= g->rsv_lo) return RES_CELLS;
  if (a < g->free_hi && b >= g->eof_hi) return g->cells;
  return 0;
}

static int pool_limit(const kmm_cfg_t *c, int p) {
  return c->pool_limit[p] ? c->pool_limit[p] : c->buf_bytes / CELL_BYTES / 6;
}

int kmm_pool_judge(kmm_es_t *es, int count) {
  const kmm_cfg_t *c = &es->cfg;
  int sum_limit = c->buf_bytes / CELL_BYTES - 1 - 8 - (3 + c->num_ch);
  int tx_max = pool_limit(c, 0) + pool_limit(c, 1) + pool_limit(c, 2);
  int errors = 0;
  uint64_t rule_refused = 0, either = 0, either_refused = 0;
  for (int i = es->res_judged; i < es->nres; i++) {
    kmm_rxres_t *r = &es->res[i];
    int pool_min = 0, pool_max = 0, rx_min = 0, rx_max = 0;
    for (int j = i > 4096 ? i - 4096 : 0; j < es->nres && es->res[j].rsv_lo < r->rsv_hi; j++) {
      if (j == i) continue;
      const kmm_rxres_t *g = &es->res[j];
      int h = held(g, j < i);
      int lo = j < i ? cells_min(g, h, r->rsv_lo, r->rsv_hi) : 0;  // later ones may go after it
      int hi = cells_max(g, h, r->rsv_lo, r->rsv_hi);
      rx_min += lo;
      rx_max += hi;
      if (g->pool == r->pool) {
        pool_min += lo;
        pool_max += hi;
      }
    }
    int limit = pool_limit(c, r->pool);
    if (pool_min + RES_CELLS > limit || rx_min + RES_CELLS > sum_limit)
      r->verdict = KMM_RES_REFUSE;
    else if (pool_max + RES_CELLS <= limit && rx_max + RES_CELLS + tx_max <= sum_limit)
      r->verdict = KMM_RES_ACCEPT;
    else
      r->verdict = KMM_RES_EITHER;
    if (!r->deliver || r->seen == KMM_RES_UNSEEN) continue;
    int absent = r->seen == KMM_RES_ABSENT;
    if (absent && count) es->pc[r->ch][KMM_PC_NO_BUFFER]++;
    if (r->verdict == KMM_RES_EITHER) {
      either++;
      if (absent && either_refused++ < 4)
        printf("kmm: RX pool %d: frame on ch%d with SFD at %llu ns refused where the windows "
               "decide nothing (%d..%d of %d cells held, all RX pools %d..%d, TX up to %d, of "
               "%d)\n", r->pool, r->ch, (unsigned long long)r->rsv_lo, pool_min, pool_max, limit,
               rx_min, rx_max, tx_max, sum_limit);
    } else if (r->verdict == KMM_RES_REFUSE) {
      rule_refused++;
    }
    if ((absent && r->verdict == KMM_RES_ACCEPT) || (!absent && r->verdict == KMM_RES_REFUSE)) {
      if (errors++ < 8)
        printf("kmm: RX pool %d: frame on ch%d with SFD at %llu ns %s, but the pool %s (%d..%d of "
               "%d cells held, all RX pools %d..%d of %d)\n", r->pool, r->ch,
               (unsigned long long)r->rsv_lo, absent ? "refused" : "delivered",
               absent ? "had room" : "was full", pool_min, pool_max, limit, rx_min, rx_max,
               sum_limit);
    }
  }
  if (es->nres > es->res_judged)
    printf("kmm: RX pools: %d reservations judged; %llu frames the rule refuses, %llu it leaves "
           "open (%llu of them refused)\n", es->nres - es->res_judged,
           (unsigned long long)rule_refused, (unsigned long long)either,
           (unsigned long long)either_refused);
  es->res_judged = es->nres;
  return errors;
}
