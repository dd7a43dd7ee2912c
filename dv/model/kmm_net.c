/* Kintamani-MAC reference model, network: a store-and-forward switch per channel (latency, a FIFO
 * per egress port, both in the transparent clock) and peers with their own clocks: end systems,
 * BE echo stations, synchronization masters and compression masters. */
#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "kmm.h"

#define NET_LOOKAHEAD 200000  /* peers schedule their frames this far ahead, ns */
#define NET_SYNC_LOOKAHEAD 2000  /* a synchronizing SM builds each IN this close to dispatch */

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

/* ---------------------------------------------------------------- peer clocks */
static double slew_done(const kmm_clock_t *c, double t) {
  double x = (t - c->slew_t0) / KMM_NET_SLEW_NS;
  return c->slew * (x <= 0.0 ? 0.0 : x >= 1.0 ? 1.0 : x);
}

double kmm_peer_local(const kmm_peer_t *p, double t) {
  return t * (1.0 + p->ppm * 1e-6) + (double)p->offset_ns + p->clk.off + slew_done(&p->clk, t);
}

double kmm_peer_global(const kmm_peer_t *p, double local) {
  double base = local - (double)p->offset_ns - p->clk.off;
  double t = (base - p->clk.slew) / (1.0 + p->ppm * 1e-6);
  for (int i = 0; i < 4; i++) t = (base - slew_done(&p->clk, t)) / (1.0 + p->ppm * 1e-6);
  return t;
}

/* a correction of corr local ns from global time t on, slewed; a slew under way continues */
static void clock_correct(kmm_peer_t *p, double t, double corr) {
  double done = slew_done(&p->clk, t);
  p->clk.off += done;
  p->clk.slew = p->clk.slew - done + corr;
  p->clk.slew_t0 = t;
  p->corrections++;
  if (fabs(corr) > p->corr_max) p->corr_max = fabs(corr);
}

static uint64_t local_to_global(const kmm_peer_t *p, uint64_t local) {
  double t = kmm_peer_global(p, (double)local);
  return t <= 0.0 ? 0 : (uint64_t)t;
}

double kmm_net_global(const kmm_net_t *n, double t) {
  double sum = 0.0;
  int count = 0, own_clock = 0;
  for (int k = 0; k < n->npeer; k++) {
    const kmm_peer_t *p = &n->peer[k];
    if (p->kind != KMM_PEER_SM || p->faulty) continue;
    sum += kmm_peer_local(p, t);
    count++;
    own_clock |= p->ppm != 0.0 || p->sync || p->offset_ns;
  }
  return count && own_clock ? sum / count : t;
}

int kmm_net_cm_on(const kmm_net_t *n, int ch) {
  for (int k = 0; k < n->npeer; k++)
    if (n->peer[k].kind == KMM_PEER_CM && n->peer[k].cm_delay && (n->peer[k].ch_mask >> ch & 1))
      return 1;
  return 0;
}

static int cm_any(const kmm_net_t *n) {
  for (int ch = 0; ch < n->num_ch; ch++)
    if (kmm_net_cm_on(n, ch)) return 1;
  return 0;
}

/* ---------------------------------------------------------------- switches */
/* A frame entering switch ch at SOF t_in (at the switch port) from src (-1 block): stored, then
 * ready to leave after its own length and the switch latency. */
static void forward(kmm_net_t *n, int ch, int src, const kmm_frame_t *f, uint64_t t_in, int err,
                    int64_t tc_add) {
  if (err || !kmm_fcs_ok(f)) return;  // a switch drops bad frames
  kmm_net_ev_t e;
  memset(&e, 0, sizeof(e));
  e.t = kmm_net_switch_out(n, ch, f->len, t_in);
  e.t_in = t_in;
  e.ch = ch;
  e.src = src;
  e.dst = KMM_NET_SWITCH;
  e.tc_x16_add = tc_add;
  e.f = *f;
  kmm_net_insert(n, &e);
}

/* The stored frame leaves on each egress port in FIFO order, PCFs ahead of lower frames (unless
 * switch_fifo): a port busy with an earlier frame delays it, and the wait joins the residence
 * in the transparent clock. With a compression master on the channel, INs of SMs and the block
 * go to the compression masters only. */
static void switch_egress(kmm_net_t *n, const kmm_net_ev_t *s) {
  int ch = s->ch;
  const kmm_frame_t *f = &s->f;
  kmm_pcf_t p;
  int is_pcf = kmm_pcf_is_pcf_dest(f, n->ct_marker, n->pcf_vl_id) && kmm_pcf_parse(f, &p);
  int from_cm = s->src >= 0 && n->peer[s->src].kind == KMM_PEER_CM;
  int to_cm_only = is_pcf && p.type == KMM_PCF_IN && !from_cm && kmm_net_cm_on(n, ch);
  uint64_t src_mac = 0;
  for (int i = 0; i < 6; i++) src_mac = src_mac << 8 | f->b[6 + i];
  n->forwarded++;
  for (int port = 0; port <= n->npeer; port++) {
    int to_es = port == n->npeer;
    if (to_es ? s->src == -1 : port == s->src || !(n->peer[port].ch_mask >> ch & 1)) continue;
    if (to_cm_only && (to_es || n->peer[port].kind != KMM_PEER_CM || !n->peer[port].cm_delay))
      continue;
    int idx = to_es ? KMM_NET_MAX_PEER : port;
    uint64_t *busy = &n->port_free[ch][idx], *busy_pcf = &n->pcf_free[ch][idx];
    uint64_t wait_for = is_pcf && !n->switch_fifo ? *busy_pcf : *busy;
    uint64_t t_out = s->t > wait_for ? s->t : wait_for;
    uint64_t done = t_out + kmm_wire_ns(n->rate[ch], f->len);
    if (is_pcf) *busy_pcf = done;
    if (done > *busy) *busy = done;
    if (t_out > s->t) {
      n->queued++;
      if (t_out - s->t > n->queue_wait_max) n->queue_wait_max = t_out - s->t;
    }
    kmm_net_ev_t e = *s;
    e.dst = to_es ? -1 : port;
    e.t = t_out + n->link_delay[ch];
    if (is_pcf) {  // transparent clock: everything before the receiver's own link
      kmm_pcf_t q = p;
      int64_t residence = (int64_t)(t_out - s->t_in) + n->link_delay[ch];
      q.tc += (uint64_t)((residence << 16) + s->tc_x16_add);
      kmm_pcf_build(&e.f, n->ct_marker, n->pcf_vl_id, src_mac, &q);
    }
    kmm_net_insert(n, &e);
  }
}

void kmm_net_from_es(kmm_net_t *n, int ch, const kmm_frame_t *f, uint64_t t) {
  forward(n, ch, -1, f, t + n->link_delay[ch], 0, 0);
}

void kmm_net_peer_send(kmm_net_t *n, int peer, int ch, const kmm_frame_t *f, uint64_t t, int err) {
  forward(n, ch, peer, f, t + n->link_delay[ch], err, 0);
}

static uint64_t src_of(const kmm_frame_t *f) {
  uint64_t mac = 0;
  for (int i = 0; i < 6; i++) mac = mac << 8 | f->b[6 + i];
  return mac;
}

/* permanence point at a peer whose clock is global time: SOF at its port, the transparent
 * clock covering everything up to its link */
static int64_t peer_perm_x16(const kmm_net_t *n, const kmm_net_ev_t *e, const kmm_pcf_t *q) {
  int64_t t_x16 = (int64_t)(e->t - n->link_delay[e->ch]) << 16;
  return t_x16 + ((int64_t)n->max_tx_delay << 16) - (int64_t)q->tc;
}

/* the same on the peer's own clock, local ns, as the block computes it */
static double peer_perm_local(const kmm_net_t *n, const kmm_peer_t *p, const kmm_net_ev_t *e,
                              const kmm_pcf_t *q) {
  return kmm_peer_local(p, (double)e->t) - n->link_delay[e->ch] + n->max_tx_delay -
         (double)q->tc / 65536.0;
}

/* an IN of the block, judged as a peer SM or CM of the same schedule would, on its clock;
 * behind a compression master the SM's point (SM_DISPATCH + MAX_TX_DELAY) is the schedule */
static void judge_es_pcf(kmm_net_t *n, const kmm_peer_t *p, const kmm_net_ev_t *e,
                         const kmm_pcf_t *q) {
  if (!n->es_pcf_check || e->src != -1 || q->type != KMM_PCF_IN) return;
  uint32_t pit = cm_any(n) ? n->sm_dispatch + n->max_tx_delay : n->expected_pit;
  double want = (double)q->ic * n->ic_dur + pit;
  double dev = peer_perm_local(n, p, e, q) - want;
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
             "permanence %.1f ns from %.0f ns\n", q->ic, e->ch, dev, want);
  }
}

static int cmp_i64(const void *a, const void *b) {
  int64_t x = *(const int64_t *)a, y = *(const int64_t *)b;
  return x < y ? -1 : x > y;
}

static int cmp_dbl(const void *a, const void *b) {
  double x = *(const double *)a, y = *(const double *)b;
  return x < y ? -1 : x > y;
}

static int accepted_in(const kmm_net_t *n, const kmm_net_ev_t *e, kmm_pcf_t *q) {
  return kmm_pcf_is_pcf_dest(&e->f, n->ct_marker, n->pcf_vl_id) && kmm_pcf_parse(&e->f, q) &&
         q->type == KMM_PCF_IN && q->domain == n->domain && kmm_fcs_ok(&e->f) &&
         q->tc <= ((uint64_t)n->max_tx_delay << 16);
}

/* compression master with a delay: one IN per source inside the observation window */
static void cm_collect(kmm_net_t *n, kmm_peer_t *p, const kmm_net_ev_t *e, const kmm_pcf_t *q) {
  if (e->src >= 0 && n->peer[e->src].kind == KMM_PEER_CM) return;  // another CM's output
  double perm = peer_perm_local(n, p, e, q);
  double want = (double)q->ic * n->ic_dur + n->sm_dispatch + n->max_tx_delay;
  if (!p->cm_synced) {  // a synchronization client first: it joins on the first IN it sees
    p->clk.off += want - perm;
    perm = want;
    p->cm_synced = 1;
  }
  if (fabs(perm - want) > (double)n->precision) return;  // out of its acceptance window
  if (p->cm_n && q->ic != p->cm_ic) return;               // another cycle while collecting
  uint64_t src = src_of(&e->f);
  for (int i = 0; i < p->cm_n; i++)
    if (p->cm_src[i] == src) return;
  if (p->cm_n >= KMM_NET_MAX_PEER) return;
  if (p->cm_n == 0 || perm < p->cm_first) p->cm_first = perm;
  if (p->cm_n == 0) {
    p->cm_ic = q->ic;
    p->cm_mem = 0;
  }
  p->cm_src[p->cm_n] = src;
  p->cm_pts[p->cm_n++] = perm;
  p->cm_mem |= q->membership;
}

/* compression function: the points inside the window after the first, one value, the mean of
 * two, the median of an odd count or the mean of the two middle ones; the compressed IN leaves
 * at that point plus the compression delay, carrying the union of the memberships. The master
 * corrects its own clock so that the compressed point lands on its schedule. */
static void cm_compress(kmm_net_t *n, int k, kmm_peer_t *p, uint64_t now) {
  double v[KMM_NET_MAX_PEER];
  int m = 0;
  for (int i = 0; i < p->cm_n; i++)
    if (p->cm_pts[i] <= p->cm_first + (double)p->period) v[m++] = p->cm_pts[i];
  qsort(v, (size_t)m, sizeof(v[0]), cmp_dbl);
  double cp = m % 2 ? v[m / 2] : (v[m / 2 - 1] + v[m / 2]) / 2.0;
  double due = kmm_peer_global(p, cp + p->cm_delay);
  uint64_t t_send = (uint64_t)ceil(due);  // whole ns; the rest and any lateness go in tc
  if (t_send < now) {                      // delay shorter than the window: late
    t_send = now;
    p->cm_late++;
  }
  kmm_pcf_t c = {.ic = p->cm_ic, .membership = p->cm_mem, .prio = p->prio, .domain = n->domain,
                 .type = KMM_PCF_IN, .tc = (uint64_t)llround(((double)t_send - due) * 65536.0)};
  kmm_frame_t f;
  kmm_pcf_build(&f, n->ct_marker, n->pcf_vl_id, p->mac, &c);
  for (int ch = 0; ch < n->num_ch; ch++)
    if (p->ch_mask >> ch & 1) kmm_net_peer_send(n, k, ch, &f, t_send, 0);
  p->cm_sent++;
  double want = (double)p->cm_ic * n->ic_dur + n->sm_dispatch + n->max_tx_delay;
  clock_correct(p, (double)now, want - cp);
  p->cm_n = 0;
}

/* a synchronizing SM keeps the in-schedule INs it hears for their cycle */
static void sm_collect(kmm_net_t *n, kmm_peer_t *p, const kmm_net_ev_t *e, const kmm_pcf_t *q) {
  if ((int64_t)q->ic < p->eval_ic || p->nin >= KMM_NET_MAX_PEER) return;
  kmm_net_in_t *in = &p->in[p->nin++];
  in->ic = q->ic;
  in->membership = q->membership;
  in->perm = peer_perm_local(n, p, e, q);
  in->src = e->src;
}

/* At each window close on its clock: most membership bits, then one, mean or median, as the
 * block does; without a compression master its own IN counts, on time by its own clock. */
static void sm_sync(kmm_net_t *n, kmm_peer_t *p, uint64_t now) {
  for (;;) {
    double pit = (double)p->eval_ic * n->ic_dur + n->expected_pit;
    if (kmm_peer_global(p, pit + n->precision + 64) > (double)now) return;
    int64_t perm[KMM_NET_MAX_PEER + 1];
    uint32_t mem[KMM_NET_MAX_PEER + 1];
    int m = 0, keep = 0;
    for (int i = 0; i < p->nin; i++) {
      if ((int64_t)p->in[i].ic == p->eval_ic) {
        perm[m] = (int64_t)llround(p->in[i].perm * 65536.0);
        mem[m++] = p->in[i].membership;
      } else if ((int64_t)p->in[i].ic > p->eval_ic) {
        p->in[keep++] = p->in[i];
      }
    }
    p->nin = keep;
    int quiet = p->quiet_to > p->quiet_from && p->eval_ic >= p->quiet_from &&
                p->eval_ic < p->quiet_to;
    if (!cm_any(n) && !quiet) {
      perm[m] = (int64_t)llround(pit * 65536.0);
      mem[m++] = p->membership;
    }
    int64_t corr = 0;
    if (kmm_sync_correction(perm, mem, m, (int64_t)llround(pit * 65536.0),
                            (int64_t)n->precision << 16, &corr))
      clock_correct(p, (double)now, (double)corr / 65536.0);
    p->eval_ic++;
  }
}

/* cold start at a peer SM: the first CS opens CS_WAIT, the earliest CA sets the CAO end */
static void cold_receive(kmm_net_t *n, kmm_peer_t *p, const kmm_net_ev_t *e,
                         const kmm_pcf_t *q) {
  double perm = peer_perm_local(n, p, e, q);
  if (q->type == KMM_PCF_CS) {
    if (e->src == -1) n->es_cs_seen++;
    if (p->cold_state == 0) {
      p->cold_state = 1;
      p->cso_end = perm + p->cs_offset;
    }
  } else if (q->type == KMM_PCF_CA) {
    if (e->src == -1) n->es_ca_seen++;
    if (p->cold_state >= 1 && (p->cao_end == 0.0 || perm + p->ca_offset < p->cao_end))
      p->cao_end = perm + p->ca_offset;
  }
}

/* cold start: the CA at CSO end + lead, integration cycle 0 from the CAO end */
static void cold_run(kmm_net_t *n, int k, kmm_peer_t *p, uint64_t now) {
  if (p->cold_state == 1 && (double)now >= kmm_peer_global(p, p->cso_end)) {
    double due = kmm_peer_global(p, p->cso_end + p->cs_lead);
    uint64_t t = (uint64_t)ceil(due);
    kmm_pcf_t c = {.ic = 0, .membership = p->membership, .prio = p->prio, .domain = n->domain,
                   .type = KMM_PCF_CA, .tc = (uint64_t)llround(((double)t - due) * 65536.0)};
    kmm_frame_t f;
    kmm_pcf_build(&f, n->ct_marker, n->pcf_vl_id, p->mac, &c);
    for (int ch = 0; ch < n->num_ch; ch++)
      if (p->ch_mask >> ch & 1) kmm_net_peer_send(n, k, ch, &f, t, 0);
    p->cold_state = 2;
  }
  if (p->cold_state == 2 && p->cao_end != 0.0 && (double)now >= kmm_peer_global(p, p->cao_end)) {
    double t0 = kmm_peer_global(p, p->cao_end);
    p->clk.off -= kmm_peer_local(p, t0);  // its clock reads 0 at the CAO end: cycle 0 starts
    p->next = 0;
    p->eval_ic = 0;
    p->nin = 0;
    p->cold_state = 3;
  }
}

static void peer_receive(kmm_net_t *n, kmm_peer_t *p, int self, const kmm_net_ev_t *e) {
  p->rx_count++;
  if (p->kind == KMM_PEER_SM || p->kind == KMM_PEER_CM) {
    kmm_pcf_t q;
    if (kmm_pcf_is_pcf_dest(&e->f, n->ct_marker, n->pcf_vl_id) && kmm_pcf_parse(&e->f, &q) &&
        q.domain == n->domain)
      judge_es_pcf(n, p, e, &q);
  }
  if (p->kind == KMM_PEER_SM && p->cold && p->cold_state < 3) {
    kmm_pcf_t q;
    if (kmm_pcf_is_pcf_dest(&e->f, n->ct_marker, n->pcf_vl_id) && kmm_pcf_parse(&e->f, &q) &&
        q.domain == n->domain && kmm_fcs_ok(&e->f) && q.tc <= ((uint64_t)n->max_tx_delay << 16))
      cold_receive(n, p, e, &q);
  } else if (p->kind == KMM_PEER_SM && p->sync) {
    kmm_pcf_t q;
    if (accepted_in(n, e, &q)) sm_collect(n, p, e, &q);
  } else if (p->kind == KMM_PEER_ECHO) {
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
  } else if (p->kind == KMM_PEER_CM && p->cm_delay) {
    kmm_pcf_t q;
    if (accepted_in(n, e, &q)) cm_collect(n, p, e, &q);
  } else if (p->kind == KMM_PEER_CM) {
    kmm_pcf_t q;
    if (!kmm_pcf_is_pcf_dest(&e->f, n->ct_marker, n->pcf_vl_id) || !kmm_pcf_parse(&e->f, &q) ||
        q.type != KMM_PCF_IN || q.domain != n->domain || !kmm_fcs_ok(&e->f) ||
        q.tc > ((uint64_t)n->max_tx_delay << 16))
      return;
    // transparent compression: the first IN of a cycle opens a window of 'period' ns; each SM
    // counts once (its first copy), memberships are ORed and the permanence points compressed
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

/* The transparent compressed IN leaves at the window close; its transparent clock makes its
 * permanence point at every receiver the compressed one: one value, the mean of two, else the
 * median. */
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

/* stored frames leaving the switches and frames due at peers, in time order */
static int run_events(kmm_net_t *n, uint64_t now) {
  int done = 0;
  for (int i = 0; i < n->nev;) {
    if (n->ev[i].t > now) break;
    if (n->ev[i].dst >= 0 || n->ev[i].dst == KMM_NET_SWITCH) {
      kmm_net_ev_t e = n->ev[i];
      memmove(&n->ev[i], &n->ev[i + 1], (size_t)(n->nev - i - 1) * sizeof(e));
      n->nev--;
      if (e.dst == KMM_NET_SWITCH) switch_egress(n, &e);
      else peer_receive(n, &n->peer[e.dst], e.dst, &e);
      done++;
    } else {
      i++;
    }
  }
  return done;
}

static void run_peers(kmm_net_t *n, uint64_t now);

void kmm_net_run(kmm_net_t *n, uint64_t now) {
  // a peer's frame sent in the past (a caller running far ahead) goes round again
  for (int pass = 0; pass < 8; pass++) {
    int events = run_events(n, now);
    uint64_t before = n->forwarded + n->nev;
    run_peers(n, now);
    if (!events && n->forwarded + n->nev == before) break;
  }
}

/* periodic senders, scheduled ahead so their frames reach the block on time; compression
 * masters and synchronizing SMs at their window closes */
static void run_peers(kmm_net_t *n, uint64_t now) {
  for (int k = 0; k < n->npeer; k++) {
    kmm_peer_t *p = &n->peer[k];
    if (p->kind == KMM_PEER_CM) {
      if (p->cm_delay) {
        if (p->cm_n && (double)now >= kmm_peer_global(p, p->cm_first + (double)p->period))
          cm_compress(n, k, p, now);
      } else if (p->cm_n && now >= p->cm_close) {
        cm_send(n, k, p);
      }
      continue;
    }
    if (p->kind == KMM_PEER_SM && p->step_at && !p->step_done && now >= p->step_at) {
      p->clk.off += (double)p->step_ns;  // a cluster that restarted without the block
      p->step_done = 1;
    }
    if (p->kind == KMM_PEER_SM && p->cold && p->cold_state < 3) {
      cold_run(n, k, p, now);
      if (p->cold_state < 3) continue;  // silent until cycle 0
    }
    if (p->kind == KMM_PEER_SM && p->sync) sm_sync(n, p, now);
    if (p->period == 0) continue;
    uint64_t ahead = p->kind == KMM_PEER_SM && (p->sync || p->step_at) ? NET_SYNC_LOOKAHEAD
                                                                        : NET_LOOKAHEAD;
    while (local_to_global(p, p->next + p->phase) < now) p->next += p->period;  // started late
    while (local_to_global(p, p->next + p->phase) <= now + ahead) {
      kmm_frame_t f;
      memset(&f, 0, sizeof(f));
      uint64_t t;
      if (p->kind == KMM_PEER_SM) {
        uint64_t ic = p->next / p->period;
        // frames start on whole ns: the rest of the dispatch time goes in the transparent clock
        double due = kmm_peer_global(p, (double)(p->next + p->phase));
        t = (uint64_t)ceil(due);
        if (p->ic_jump_at && t >= p->ic_jump_at) ic += p->ic_jump;  // a far cycle number [S4]
        kmm_pcf_t c = {.ic = (uint32_t)ic, .membership = p->membership, .prio = p->prio,
                       .domain = n->domain, .type = KMM_PCF_IN,
                       .tc = (uint64_t)llround(((double)t - due) * 65536.0)};
        kmm_pcf_build(&f, n->ct_marker, n->pcf_vl_id, p->mac, &c);
      } else {
        memcpy(f.b, p->tmpl.b, (size_t)p->tmpl.len);  // padded to 59 bytes by the memset
        f.len = p->len < KMM_VL_PAD ? KMM_VL_PAD : p->len;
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
