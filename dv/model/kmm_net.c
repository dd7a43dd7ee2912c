/* Kintamani-MAC reference model, network: one store-and-forward switch per channel with
 * configurable latency that adds its delay to the transparent clock of PCFs, and peers: end
 * systems (periodic VL traffic), BE echo stations, synchronization masters, compression masters. */
#include <stdlib.h>
#include <string.h>

#include "kmm.h"

#define NET_LOOKAHEAD 200000  /* peers schedule their frames this far ahead, ns */

void kmm_net_init(kmm_net_t *n, int num_ch, uint32_t ct_marker, uint16_t pcf_vl_id, uint8_t domain) {
  memset(n, 0, sizeof(*n));
  n->num_ch = num_ch;
  n->ct_marker = ct_marker;
  n->pcf_vl_id = pcf_vl_id;
  n->domain = domain;
  for (int ch = 0; ch < KMM_MAX_CH; ch++) {
    n->sw_delay[ch] = 1000;
    n->link_delay[ch] = 50;
  }
  n->ev = (kmm_net_ev_t *)calloc(KMM_NET_MAX_EV, sizeof(kmm_net_ev_t));
}

void kmm_net_free(kmm_net_t *n) {
  free(n->ev);
  n->ev = NULL;
}

int kmm_net_add_peer(kmm_net_t *n, const kmm_peer_t *p) {
  if (n->npeer >= KMM_NET_MAX_PEER) return -1;
  n->peer[n->npeer] = *p;
  return n->npeer++;
}

void kmm_net_insert(kmm_net_t *n, const kmm_net_ev_t *e) {
  if (n->nev >= KMM_NET_MAX_EV) {
    printf("kmm_net: event list full, frame lost\n");
    return;
  }
  int i = n->nev;
  while (i > 0 && n->ev[i - 1].t > e->t) i--;  // stable: equal times keep insertion order
  memmove(&n->ev[i + 1], &n->ev[i], (size_t)(n->nev - i) * sizeof(*e));
  n->ev[i] = *e;
  n->nev++;
}

static uint64_t frame_ns(int rate, int len) {
  return ((uint64_t)(KMM_PREAMBLE + len) * kmm_byte_time_ps(rate) + 999) / 1000;
}

uint64_t kmm_net_switch_out(const kmm_net_t *n, int ch, int len, uint64_t t_in) {
  return t_in + frame_ns(n->rate[ch], len) + n->sw_delay[ch];
}

/* Forward a frame entering switch ch at SOF t_in (at the switch port) from src (-1 block). */
static void forward(kmm_net_t *n, int ch, int src, const kmm_frame_t *f, uint64_t t_in, int err,
                    int64_t tc_add) {
  if (err || !kmm_fcs_ok(f)) return;  // a switch drops bad frames
  uint64_t t_out = kmm_net_switch_out(n, ch, f->len, t_in);
  kmm_net_ev_t e;
  memset(&e, 0, sizeof(e));
  e.ch = ch;
  e.src = src;
  e.f = *f;
  int is_pcf = kmm_pcf_is_pcf_dest(f, n->ct_marker, n->pcf_vl_id) && kmm_ethertype(f) == KMM_ETH_PCF;
  int64_t residence = (int64_t)(t_out - t_in) + n->link_delay[ch];
  if (is_pcf) {  // transparent clock: everything before the receiver's own link
    kmm_pcf_t p;
    kmm_pcf_parse(f, &p);
    p.tc += (uint64_t)((residence + tc_add) << 16);
    uint64_t src_mac = 0;
    for (int i = 0; i < 6; i++) src_mac = src_mac << 8 | f->b[6 + i];
    kmm_pcf_build(&e.f, n->ct_marker, n->pcf_vl_id, src_mac, &p);
  }
  n->forwarded++;
  if (src != -1) {
    e.dst = -1;
    e.t = t_out + n->link_delay[ch];
    kmm_net_insert(n, &e);
  }
  for (int k = 0; k < n->npeer; k++) {
    if (k == src || !(n->peer[k].ch_mask >> ch & 1)) continue;
    e.dst = k;
    e.t = t_out + n->link_delay[ch];
    kmm_net_insert(n, &e);
  }
}

void kmm_net_from_es(kmm_net_t *n, int ch, const kmm_frame_t *f, uint64_t t) {
  forward(n, ch, -1, f, t + n->link_delay[ch], 0, 0);
}

void kmm_net_peer_send(kmm_net_t *n, int peer, int ch, const kmm_frame_t *f, uint64_t t, int err) {
  forward(n, ch, peer, f, t + n->link_delay[ch], err, 0);
}

static uint64_t local_to_global(const kmm_peer_t *p, uint64_t local) {
  return (uint64_t)((double)((int64_t)local - p->offset_ns) / (1.0 + p->ppm * 1e-6));
}

static uint64_t src_of(const kmm_frame_t *f) {
  uint64_t mac = 0;
  for (int i = 0; i < 6; i++) mac = mac << 8 | f->b[6 + i];
  return mac;
}

/* permanence point at a peer (its own clock is global time): SOF at its port, the transparent
 * clock covering everything up to its link */
static int64_t peer_perm_x16(const kmm_net_t *n, const kmm_net_ev_t *e, const kmm_pcf_t *q) {
  int64_t t_x16 = (int64_t)(e->t - n->link_delay[e->ch]) << 16;
  return t_x16 + ((int64_t)n->max_tx_delay << 16) - (int64_t)q->tc;
}

/* an IN of the block, judged as a peer SM or CM of the same schedule would */
static void judge_es_pcf(kmm_net_t *n, const kmm_net_ev_t *e, const kmm_pcf_t *q) {
  if (!n->es_pcf_check || e->src != -1 || q->type != KMM_PCF_IN) return;
  int64_t want_x16 = ((int64_t)q->ic * n->ic_dur + n->expected_pit) << 16;
  double dev = (double)(peer_perm_x16(n, e, q) - want_x16) / 65536.0;
  double mag = dev < 0 ? -dev : dev;
  n->es_pcf_n++;
  if (mag > n->es_pcf_dev_max) n->es_pcf_dev_max = mag;
  if (q->tc > ((uint64_t)n->max_tx_delay << 16)) {  // refused at the peers [S10]
    n->es_pcf_out++;
    if (n->es_pcf_out <= 8)
      printf("kmm_net: the block's IN of cycle %u on ch%d is refused at the peers: tc %.1f ns "
             "past MAX_TX_DELAY\n", q->ic, e->ch, (double)q->tc / 65536.0);
  } else if (mag > (double)n->precision) {
    n->es_pcf_out++;
    if (n->es_pcf_out <= 8)
      printf("kmm_net: the block's IN of cycle %u on ch%d is out of schedule at the peers: "
             "permanence %.1f ns from %lld ns\n", q->ic, e->ch, dev, (long long)(want_x16 >> 16));
  }
}

static int cmp_i64(const void *a, const void *b) {
  int64_t x = *(const int64_t *)a, y = *(const int64_t *)b;
  return x < y ? -1 : x > y;
}

static void peer_receive(kmm_net_t *n, kmm_peer_t *p, int self, const kmm_net_ev_t *e) {
  p->rx_count++;
  if (p->kind == KMM_PEER_SM || p->kind == KMM_PEER_CM) {
    kmm_pcf_t q;
    if (kmm_pcf_is_pcf_dest(&e->f, n->ct_marker, n->pcf_vl_id) && kmm_pcf_parse(&e->f, &q) &&
        q.domain == n->domain)
      judge_es_pcf(n, e, &q);
  }
  if (p->kind == KMM_PEER_ECHO) {
    uint64_t dest = kmm_dest(&e->f);
    if (dest != p->mac && dest != 0xFFFFFFFFFFFFull) return;
    if ((uint32_t)(dest >> 16) == n->ct_marker) return;
    kmm_frame_t r = e->f;
    r.len -= 4;
    memcpy(r.b, e->f.b + 6, 6);  // back to the sender
    kmm_put_mac(r.b + 6, p->mac);
    kmm_fcs_append(&r);
    uint64_t t = e->t + frame_ns(n->rate[e->ch], e->f.len) + p->echo_delay;
    kmm_net_peer_send(n, self, e->ch, &r, t, 0);
  } else if (p->kind == KMM_PEER_CM) {
    kmm_pcf_t q;
    if (!kmm_pcf_is_pcf_dest(&e->f, n->ct_marker, n->pcf_vl_id) || !kmm_pcf_parse(&e->f, &q) ||
        q.type != KMM_PCF_IN || q.domain != n->domain || !kmm_fcs_ok(&e->f) ||
        q.tc > ((uint64_t)n->max_tx_delay << 16))
      return;
    // compression: the first IN of a cycle opens a window of 'period' ns; each SM counts once
    // (its first copy), memberships are ORed and the permanence points compressed
    if (p->cm_n == 0 || q.ic != p->cm_ic) {
      if (p->cm_n && e->t < p->cm_close) return;  // another cycle's IN inside the window
      p->cm_n = 0;
      p->cm_ic = q.ic;
      p->cm_close = e->t + p->period;
      p->membership = 0;
    }
    uint64_t src = src_of(&e->f);
    for (int i = 0; i < p->cm_n; i++)
      if (p->cm_src[i] == src) return;
    if (e->t > p->cm_close || p->cm_n >= KMM_NET_MAX_PEER) return;
    p->cm_src[p->cm_n] = src;
    p->cm_perm_x16[p->cm_n++] = peer_perm_x16(n, e, &q);
    p->membership |= q.membership;
  }
}

/* The compressed IN leaves at the window close; its transparent clock makes its permanence
 * point at every receiver the compressed one: one value, the mean of two, else the median. */
static void cm_send(kmm_net_t *n, int k, kmm_peer_t *p) {
  int64_t v[KMM_NET_MAX_PEER];
  memcpy(v, p->cm_perm_x16, sizeof(v[0]) * (size_t)p->cm_n);
  qsort(v, (size_t)p->cm_n, sizeof(v[0]), cmp_i64);
  int64_t perm = p->cm_n == 2 ? (v[0] + v[1]) / 2 : v[p->cm_n / 2];
  int64_t tc = ((int64_t)p->cm_close << 16) + ((int64_t)n->max_tx_delay << 16) - perm;
  if (tc < 0) tc = 0;  // the window closed after the compressed point: sent late, as is
  kmm_pcf_t c = {.ic = p->cm_ic, .membership = p->membership, .prio = p->prio,
                 .domain = n->domain, .type = KMM_PCF_IN, .tc = (uint64_t)tc};
  kmm_frame_t f;
  kmm_pcf_build(&f, n->ct_marker, n->pcf_vl_id, p->mac, &c);
  for (int ch = 0; ch < n->num_ch; ch++)
    if (p->ch_mask >> ch & 1) kmm_net_peer_send(n, k, ch, &f, p->cm_close, 0);
  p->cm_sent++;
  p->cm_n = 0;
}

void kmm_net_run(kmm_net_t *n, uint64_t now) {
  // frames due at peers
  for (int i = 0; i < n->nev;) {
    if (n->ev[i].t > now) break;
    if (n->ev[i].dst >= 0) {
      kmm_net_ev_t e = n->ev[i];
      memmove(&n->ev[i], &n->ev[i + 1], (size_t)(n->nev - i - 1) * sizeof(e));
      n->nev--;
      peer_receive(n, &n->peer[e.dst], e.dst, &e);
    } else {
      i++;
    }
  }
  // periodic senders, scheduled ahead so their frames reach the block on time
  for (int k = 0; k < n->npeer; k++) {
    kmm_peer_t *p = &n->peer[k];
    if (p->kind == KMM_PEER_CM) {
      if (p->cm_n && now >= p->cm_close) cm_send(n, k, p);
      continue;
    }
    if (p->period == 0) continue;
    while (local_to_global(p, p->next + p->phase) < now) p->next += p->period;  // started late
    while (p->next <= now + NET_LOOKAHEAD) {
      kmm_frame_t f;
      memset(&f, 0, sizeof(f));
      uint64_t t;
      if (p->kind == KMM_PEER_SM) {
        uint64_t ic = p->next / p->period;
        t = local_to_global(p, p->next + p->phase);
        if (p->ic_jump_at && t >= p->ic_jump_at) ic += p->ic_jump;  // a far cycle number [S4]
        kmm_pcf_t c = {.ic = (uint32_t)ic, .membership = p->membership, .prio = p->prio,
                       .domain = n->domain, .type = KMM_PCF_IN, .tc = 0};
        kmm_pcf_build(&f, n->ct_marker, n->pcf_vl_id, p->mac, &c);
      } else {
        kmm_put_mac(f.b, (uint64_t)n->ct_marker << 16 | (uint16_t)p->vl);
        kmm_put_mac(f.b + 6, p->mac);
        f.b[12] = 0x88;
        f.b[13] = 0xB6;
        int len = p->len < KMM_VL_PAD ? KMM_VL_PAD : p->len;
        for (int i = 14; i < len; i++) f.b[i] = (uint8_t)(i + p->sn);
        f.len = len;
        f.b[f.len++] = (uint8_t)p->sn;
        p->sn = kmm_sn_next(p->sn);
        kmm_fcs_append(&f);
        t = local_to_global(p, p->next + p->phase);
      }
      int quiet = p->kind == KMM_PEER_SM && p->quiet_to > p->quiet_from &&
                  (int64_t)(p->next / p->period) >= p->quiet_from &&
                  (int64_t)(p->next / p->period) < p->quiet_to;  // a stopped SM
      for (int ch = 0; ch < n->num_ch && !quiet; ch++)
        if (p->ch_mask >> ch & 1) kmm_net_peer_send(n, k, ch, &f, t, 0);
      p->next += p->period;
    }
  }
}

int kmm_net_to_es(kmm_net_t *n, int ch, uint64_t now, kmm_net_ev_t *ev) {
  for (int i = 0; i < n->nev; i++) {
    if (n->ev[i].t > now) break;
    if (n->ev[i].dst == -1 && n->ev[i].ch == ch) {
      *ev = n->ev[i];
      memmove(&n->ev[i], &n->ev[i + 1], (size_t)(n->nev - i - 1) * sizeof(*ev));
      n->nev--;
      n->delivered_to_es++;
      return 1;
    }
  }
  return 0;
}
