/* CH_EN writes under traffic (case record 'chen <t> <mask> [<sweep>]'): the register write at
 * t0 + t, or t after the enable for 'enable+<t>', and the model's side of it. A disable flushes
 * the channel's queued RC and BE replicas (q_drop) and its TT rings (tt_flush); a replica the
 * scheduler took first may still be sent, once. A sweep's disables must both flush and lose its
 * queue's last frame, or they missed the scheduler's decision. */
#include <stdlib.h>
#include <string.h>

#include "km_regs.h"
#include "km_tb.h"

#define TB_MAX_CHEN 4096
#define TB_MAX_SWEEP 32

typedef struct {
  uint64_t t_rel;
  int after_enable;                       /* t counts from the enable's CH_EN write */
  int mask;
  char sweep[8];                          /* rc0..rc3, be; empty: none */
} tb_chen_t;

/* a sweep: the disables of one channel aimed at one queue's decision */
typedef struct {
  int ch, level;                          /* 0..3 RC, 4 BE */
  char name[8];
  uint64_t trials, flushed, taken, gone;  /* gone: the queue empty at the disable */
} tb_sweep_t;

static tb_chen_t chen[TB_MAX_CHEN];
static int nchen, chen_next;
static int live_check;                    /* opt chen_live: a BE frame between enables */
static uint64_t be_at_enable[KMM_MAX_CH]; /* BE frames seen when the channel was last enabled */
static uint64_t flushed_total[KMM_MAX_CH], sent_either[KMM_MAX_CH];
static tb_sweep_t sweeps[TB_MAX_SWEEP];
static int nsweep;
static int watch_sweep[KMM_MAX_CH] = {-1, -1, -1};  /* sweep whose frame is not yet judged */
static uint64_t watch_id[KMM_MAX_CH];

int tb_chen_opt(const char *name, uint64_t v) {
  if (strcmp(name, "chen_live")) return 0;
  live_check = (int)v;
  return 1;
}

void tb_chen_add(const char *t, int mask, const char *sweep) {
  if (nchen >= TB_MAX_CHEN) {
    tb_error("case: more than %d chen records", TB_MAX_CHEN);
    return;
  }
  tb_chen_t *r = &chen[nchen];
  r->after_enable = !strncmp(t, "enable+", 7);
  r->t_rel = strtoull(r->after_enable ? t + 7 : t, NULL, 0);
  r->mask = mask;
  snprintf(r->sweep, sizeof(r->sweep), "%s", sweep ? sweep : "");
  if (r->sweep[0] && strcmp(r->sweep, "be") &&
      !(r->sweep[0] == 'r' && r->sweep[1] == 'c' && r->sweep[2] >= '0' && r->sweep[2] <= '3' &&
        !r->sweep[3]))
    tb_error("case: chen sweep '%s' is not rc0..rc3 or be", r->sweep);
  const tb_chen_t *p = nchen ? &chen[nchen - 1] : NULL;
  if (p && (r->after_enable > p->after_enable ||
            (r->after_enable == p->after_enable && r->t_rel < p->t_rel)))
    tb_error("case: chen records out of time order");
  nchen++;
  if (!r->after_enable && r->t_rel > tb.last_stim) tb.last_stim = r->t_rel;
}

/* replicas a disable flush may take: sent at most once, else counted q_drop */
static void mark_queue(kmm_txq_t *q) {
  for (kmm_txexp_t *e = q->head; e; e = e->next) e->flush_either = 1;
}

/* at the enable, replicas the flush could take and that were not sent are its q_drop */
static uint64_t purge_queue(kmm_txq_t *q) {
  uint64_t n = 0;
  kmm_txq_t keep = {NULL, NULL, 0};
  kmm_txexp_t *e;
  while ((e = kmm_txq_pop(q)) != NULL) {
    if (e->flush_either) {
      n++;
      free(e);
    } else {
      kmm_txq_push(&keep, e);
    }
  }
  *q = keep;
  return n;
}

static int sweep_of(int ch, const char *name) {
  for (int i = 0; i < nsweep; i++)
    if (sweeps[i].ch == ch && !strcmp(sweeps[i].name, name)) return i;
  if (nsweep >= TB_MAX_SWEEP) {
    tb_error("case: more than %d chen sweeps", TB_MAX_SWEEP);
    return -1;
  }
  tb_sweep_t *s = &sweeps[nsweep];
  s->ch = ch;
  s->level = strcmp(name, "be") ? name[2] - '0' : 4;
  snprintf(s->name, sizeof(s->name), "%s", name);
  return nsweep++;
}

/* the sweep's frame: the last one written to its queue, which the case puts behind the frame on
 * the line, so the scheduler's next decision takes it */
static void watch(int ch, const char *name) {
  kmm_es_t *es = &tb.es;
  int k = sweep_of(ch, name);
  if (k < 0) return;
  if (watch_sweep[ch] >= 0) tb_error("ch%d: a sweep disable before the last one was judged", ch);
  const kmm_txexp_t *last = NULL;
  if (sweeps[k].level == 4) {
    last = es->be_exp[ch].tail;
  } else {
    for (int v = 0; v < es->cfg.num_vl; v++) {
      const kmm_vl_t *e = &es->cfg.vl[v];
      const kmm_txexp_t *t = es->rc_exp[ch][v].tail;
      if (e->valid && e->cls == KMM_CLS_RC && e->prio == sweeps[k].level && t &&
          (!last || t->id > last->id))
        last = t;
    }
  }
  sweeps[k].trials++;
  if (!last) {  // sent before the disable: this trial missed the decision
    sweeps[k].gone++;
    watch_sweep[ch] = -1;
    return;
  }
  watch_sweep[ch] = k;
  watch_id[ch] = last->id;
}

static void disable(int ch, const char *sweep) {
  kmm_es_t *es = &tb.es;
  if (sweep[0]) watch(ch, sweep);
  mark_queue(&es->be_exp[ch]);
  for (int v = 0; v < es->cfg.num_vl; v++) {
    mark_queue(&es->rc_exp[ch][v]);
    es->pc[ch][KMM_PC_TT_FLUSH] += (uint64_t)es->ring[ch][v].n;
    es->ring[ch][v].n = 0;
  }
}

static void enable(int ch) {
  kmm_es_t *es = &tb.es;
  uint64_t n = purge_queue(&es->be_exp[ch]);
  for (int v = 0; v < es->cfg.num_vl; v++) n += purge_queue(&es->rc_exp[ch][v]);
  es->pc[ch][KMM_PC_Q_DROP] += n;
  flushed_total[ch] += n;
  // not sent by now: the flush took it (purged above, or skipped by a later frame as q_drop)
  if (watch_sweep[ch] >= 0) sweeps[watch_sweep[ch]].flushed++;
  watch_sweep[ch] = -1;
  // the dispatch walk starts again with the communication cycle after the enable
  if (es->cc_known)
    es->stage_done_until[ch] = kmm_cc_start(es, kmm_cc_index(es, (uint64_t)tb.now_dut) + 1) - 1;
  // the case writes a BE frame for the channel after each enable, ahead of the next disable
  if (live_check && tb.tx_seen[ch][KMM_CLS_BE] == be_at_enable[ch])
    tb_error("ch%d sent no BE frame between two enables", ch);
  be_at_enable[ch] = tb.tx_seen[ch][KMM_CLS_BE];
  printf("tb: ch%d enabled again at %.0f ns: %llu queued replicas flushed (q_drop)\n", ch,
         tb.now_dut, (unsigned long long)n);
}

void tb_chen_poll(void) {
  while (chen_next < nchen) {
    const tb_chen_t *r = &chen[chen_next];
    if (r->after_enable ? tb.phase < TB_P_WAIT_CC : tb.phase < TB_P_RUN) return;
    if ((r->after_enable ? tb.enable_dut : (double)tb.t0) + (double)r->t_rel > tb.now_dut) return;
    int mask = r->mask & ((1 << tb.cfg.num_ch) - 1);
    chen_next++;
    int was = tb.es.cfg.ch_en;
    kmm_es_advance(&tb.es, (uint64_t)tb.now_dut);
    tb_wb_write(KM_CH_EN, (uint32_t)mask);
    tb.cfg.ch_en = mask;
    tb.es.cfg.ch_en = mask;
    if (tb.es.pend_cfg) tb.es.pend_cfg->ch_en = mask;
    for (int ch = 0; ch < tb.cfg.num_ch; ch++) {
      if ((was >> ch & 1) && !(mask >> ch & 1)) disable(ch, r->sweep);
      if (!(was >> ch & 1) && (mask >> ch & 1)) enable(ch);
    }
  }
}

/* a replica the flush could take was sent: the scheduler had it first */
void tb_chen_sent(int ch, const kmm_txexp_t *e) {
  if (!e->flush_either) return;
  sent_either[ch]++;
  if (watch_sweep[ch] >= 0 && e->id == watch_id[ch]) {
    sweeps[watch_sweep[ch]].taken++;
    watch_sweep[ch] = -1;
  }
}

void tb_chen_final(void) {
  if (!nchen) return;
  if (chen_next < nchen) tb_error("%d CH_EN writes not issued", nchen - chen_next);
  for (int ch = 0; ch < tb.cfg.num_ch; ch++)
    printf("tb: ch%d disables: %llu replicas flushed, %llu taken by the scheduler first\n", ch,
           (unsigned long long)flushed_total[ch], (unsigned long long)sent_either[ch]);
  for (int ch = 0; ch < tb.cfg.num_ch; ch++)
    if (watch_sweep[ch] >= 0)
      tb_error("sweep ch%d %s: no enable after its last disable", ch, sweeps[watch_sweep[ch]].name);
  // each sweep must reach both sides of the decision: its centre was measured on the bench
  for (int i = 0; i < nsweep; i++) {
    const tb_sweep_t *s = &sweeps[i];
    printf("tb: sweep ch%d %s: %llu disables, the queue's frame flushed in %llu, taken by the "
           "scheduler first in %llu, already sent in %llu\n", s->ch, s->name,
           (unsigned long long)s->trials, (unsigned long long)s->flushed,
           (unsigned long long)s->taken, (unsigned long long)s->gone);
    if (!s->flushed || !s->taken)
      tb_error("sweep ch%d %s missed the scheduler's decision: of %llu disables %llu flushed the "
               "queue's frame and %llu came after the scheduler took it; both must occur",
               s->ch, s->name, (unsigned long long)s->trials, (unsigned long long)s->flushed,
               (unsigned long long)s->taken);
  }
}
