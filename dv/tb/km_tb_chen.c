/* CH_EN writes under traffic (case record 'chen <t> <mask>'): the register write at t0 + t, or t
 * after the enable for 'enable+<t>', and the model's side of it. A disable flushes the channel's
 * queued RC and BE replicas (q_drop) and its TT rings (tt_flush); a replica the scheduler took
 * first may still be sent, once. */
#include <stdlib.h>
#include <string.h>

#include "km_regs.h"
#include "km_tb.h"

#define TB_MAX_CHEN 4096

typedef struct {
  uint64_t t_rel;
  int after_enable;                       /* t counts from the enable's CH_EN write */
  int mask;
} tb_chen_t;

static tb_chen_t chen[TB_MAX_CHEN];
static int nchen, chen_next;
static int live_check;                    /* opt chen_live: a BE frame between enables */
static uint64_t be_at_enable[KMM_MAX_CH]; /* BE frames seen when the channel was last enabled */
static uint64_t flushed_total[KMM_MAX_CH], sent_either[KMM_MAX_CH];

int tb_chen_opt(const char *name, uint64_t v) {
  if (strcmp(name, "chen_live")) return 0;
  live_check = (int)v;
  return 1;
}

void tb_chen_add(const char *t, int mask) {
  if (nchen >= TB_MAX_CHEN) {
    tb_error("case: more than %d chen records", TB_MAX_CHEN);
    return;
  }
  tb_chen_t *r = &chen[nchen];
  r->after_enable = !strncmp(t, "enable+", 7);
  r->t_rel = strtoull(r->after_enable ? t + 7 : t, NULL, 0);
  r->mask = mask;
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

static void disable(int ch) {
  kmm_es_t *es = &tb.es;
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
      if ((was >> ch & 1) && !(mask >> ch & 1)) disable(ch);
      if (!(was >> ch & 1) && (mask >> ch & 1)) enable(ch);
    }
  }
}

/* a replica the flush could take was sent: the scheduler had it first */
void tb_chen_sent(int ch, const kmm_txexp_t *e) {
  if (e->flush_either) sent_either[ch]++;
}

void tb_chen_final(void) {
  if (!nchen) return;
  if (chen_next < nchen) tb_error("%d CH_EN writes not issued", nchen - chen_next);
  for (int ch = 0; ch < tb.cfg.num_ch; ch++)
    printf("tb: ch%d disables: %llu replicas flushed, %llu taken by the scheduler first\n", ch,
           (unsigned long long)flushed_total[ch], (unsigned long long)sent_either[ch]);
}
