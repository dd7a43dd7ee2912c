/* Kintamani-MAC reference model: PCF layout (our own), acceptance, permanence and the 1/2/3
 * correction rule over in-schedule IN frames. */
#include <stdlib.h>
#include <string.h>

#include "kmm.h"

static void put_be(uint8_t *p, uint64_t v, int n) {
  for (int i = 0; i < n; i++) p[i] = (uint8_t)(v >> (8 * (n - 1 - i)));
}

static uint64_t get_be(const uint8_t *p, int n) {
  uint64_t v = 0;
  for (int i = 0; i < n; i++) v = v << 8 | p[i];
  return v;
}

void kmm_pcf_build(kmm_frame_t *f, uint32_t ct_marker, uint16_t pcf_vl_id, uint64_t src_mac,
                   const kmm_pcf_t *p) {
  memset(f, 0, sizeof(*f));
  put_be(f->b, (uint64_t)ct_marker << 16 | pcf_vl_id, 6);
  kmm_put_mac(f->b + 6, src_mac);
  put_be(f->b + 12, KMM_ETH_PCF, 2);
  uint8_t *pl = f->b + 14;
  put_be(pl + 0, p->ic, 4);
  put_be(pl + 4, p->membership, 4);
  pl[8] = p->prio;
  pl[9] = p->domain;
  pl[10] = p->type & 0xF;
  put_be(pl + 16, p->tc, 8);
  f->len = KMM_PCF_BYTES - 4;
  kmm_fcs_append(f);
}

int kmm_pcf_is_pcf_dest(const kmm_frame_t *f, uint32_t ct_marker, uint16_t pcf_vl_id) {
  return kmm_dest(f) == ((uint64_t)ct_marker << 16 | pcf_vl_id);
}

int kmm_pcf_parse(const kmm_frame_t *f, kmm_pcf_t *p) {
  if (f->len != KMM_PCF_BYTES || kmm_ethertype(f) != KMM_ETH_PCF) return 0;
  const uint8_t *pl = f->b + 14;
  p->ic = (uint32_t)get_be(pl, 4);
  p->membership = (uint32_t)get_be(pl + 4, 4);
  p->prio = pl[8];
  p->domain = pl[9];
  p->type = pl[10];  // [7:4] must be zero: kept, so a non-zero high nibble is an invalid type
  p->tc = get_be(pl + 16, 8);
  return 1;
}

/* destination, Ethertype, 64 bytes, FCS, domain, type, tc <= MAX_TX_DELAY [S10] */
int kmm_pcf_accept(const kmm_cfg_t *c, const kmm_frame_t *f, kmm_pcf_t *p) {
  if (!kmm_pcf_is_pcf_dest(f, c->ct_marker, c->pcf_vl_id)) return 0;
  if (!kmm_pcf_parse(f, p) || !kmm_fcs_ok(f)) return 0;
  if (p->domain != c->sync_domain) return 0;
  if (p->type != KMM_PCF_IN && p->type != KMM_PCF_CS && p->type != KMM_PCF_CA) return 0;
  if (p->tc > ((uint64_t)c->max_tx_delay << 16)) return 0;
  return 1;
}

int64_t kmm_permanence_x16(const kmm_cfg_t *c, int ch, int rate, uint64_t rx_ns, uint64_t tc_x16) {
  int64_t tc_total = (int64_t)tc_x16 + ((int64_t)(c->wire_delay[ch] + c->rx_delay[ch][rate]) << 16);
  return ((int64_t)rx_ns << 16) + ((int64_t)c->max_tx_delay << 16) - tc_total;
}

uint64_t kmm_pcf_launch(uint64_t slot, uint64_t line_free) {
  return line_free > slot ? line_free : slot;
}

uint64_t kmm_pcf_tc_sent(uint64_t tc_static_x16, uint64_t slot, uint64_t launch) {
  return tc_static_x16 + ((launch > slot ? launch - slot : 0) << 16);
}

int kmm_popcount(uint32_t x) {
  int n = 0;
  for (; x; x &= x - 1) n++;
  return n;
}

static int cmp_i64(const void *a, const void *b) {
  int64_t x = *(const int64_t *)a, y = *(const int64_t *)b;
  return x < y ? -1 : x > y;
}

int kmm_sync_correction(const int64_t *perm_x16, const uint32_t *membership, int n,
                        int64_t expected_x16, int64_t precision_x16, int64_t *corr_x16) {
  int best = -1, used = 0;
  int64_t sel[KMM_MAX_CH * 3];
  for (int i = 0; i < n; i++) {
    int64_t d = perm_x16[i] - expected_x16;
    if (d < -precision_x16 || d > precision_x16) continue;  // out of schedule
    int m = kmm_popcount(membership[i]);
    if (m > best) {
      best = m;
      used = 0;
    }
    if (m == best && used < (int)(sizeof(sel) / sizeof(sel[0])))
      sel[used++] = expected_x16 - perm_x16[i];
  }
  if (used == 0) return 0;
  qsort(sel, (size_t)used, sizeof(sel[0]), cmp_i64);
  if (used == 1) *corr_x16 = sel[0];
  else if (used == 2) *corr_x16 = (sel[0] + sel[1]) / 2;
  else *corr_x16 = sel[used / 2];  // median (the rule takes at most one IN per channel)
  return used;
}
