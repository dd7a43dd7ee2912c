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

static void peer_receive(kmm_net_t *n, kmm_peer_t *p, int self, const kmm_net_ev_t *e) {
  p->rx_count++;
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
    if (!kmm_pcf_parse(&e->f, &q) || q.type != KMM_PCF_IN) return;
    // compression: the first IN of a cycle opens a window of 'period' ns; every IN inside it
    // ORs its membership into one compressed IN sent at the window end
    if (p->next == 0 || e->t > p->next) {
      p->next = e->t + p->period;
      p->membership = 0;
      p->sn = (int)q.ic;
    }
    p->membership |= q.membership;
  }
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
      if (p->next && now >= p->next && p->membership) {
        kmm_pcf_t c = {.ic = (uint32_t)p->sn, .membership = p->membership, .prio = p->prio,
                       .domain = n->domain, .type = KMM_PCF_IN, .tc = 0};
        kmm_frame_t f;
        kmm_pcf_build(&f, n->ct_marker, n->pcf_vl_id, p->mac, &c);
        for (int ch = 0; ch < n->num_ch; ch++)
          if (p->ch_mask >> ch & 1) kmm_net_peer_send(n, k, ch, &f, p->next, 0);
        p->membership = 0;
      }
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
      for (int ch = 0; ch < n->num_ch; ch++)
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
