/* Top-level testbench: cycles of a synchronization client as the model derives them from the
 * INs it sees (integration, first communication-cycle boundary [S7], loss on a far cycle number
 * [S4]), and the check of the block's cycle counters against them. */
#include <stdlib.h>

#include "km_tb.h"

#define TB_SC_TOL_NS 12.0        /* permanence from the tb's SFD stamp vs the block's: two stamps */
#define TB_SC_RESTART_CC 4       /* cycles from a loss until the block has integrated again */

static int64_t ic_dur(void) { return (int64_t)tb.cfg.ic_dur; }

/* integration cycle containing local time t under the current origin */
static int64_t ic_at(int64_t t) {
  int64_t d = t - tb.sc.ic_origin;
  int64_t q = d / ic_dur();
  if (d < 0 && q * ic_dur() != d) q--;
  return tb.sc.ic_base + q;
}

/* origin ic = PCF ic, ic_start = permanence point - expected_pit; the communication cycle starts
 * at the first integration cycle whose low cc_log2 bits are zero, at once if this one's are
 * (time base, [S7]); the walk starts with the communication cycle after that (scheduler) */
static void integrate(int64_t perm, uint32_t ic) {
  tb_sc_t *s = &tb.sc;
  kmm_es_t *es = &tb.es;
  int64_t span = (int64_t)1 << tb.cfg.cc_log2;
  s->ic_base = ic;
  s->ic_origin = perm - (int64_t)tb.cfg.expected_pit;
  int64_t k = ((int64_t)ic + span - 1) / span * span;
  s->first_cc = k / span;
  s->first_cc_start = s->ic_origin + (k - (int64_t)ic) * ic_dur();
  es->cc_origin = (uint64_t)s->first_cc_start;
  es->cc_base = s->first_cc;
  es->cc_known = 1;
  uint64_t walk_from = kmm_cc_start(es, s->first_cc + 1);
  if (s->lost) {
    // while the block restarts and integrates again the model stages nothing; the dispatch
    // slots it may still walk are allowed in tt_empty
    uint64_t resume = (uint64_t)s->lost_at + (uint64_t)TB_SC_RESTART_CC * kmm_cc_dur(es);
    int64_t n = kmm_cc_index(es, resume) + 1;
    if (kmm_cc_start(es, n) > walk_from) walk_from = kmm_cc_start(es, n);
    for (int ch = 0; ch < tb.cfg.num_ch; ch++)
      s->tt_empty_slack[ch] += (uint64_t)tb.cfg.disp_n[ch] * (TB_SC_RESTART_CC + 2);
  }
  if (walk_from > es->tt_from) es->tt_from = walk_from;
  s->synced = 1;
  s->lost = 0;
  s->integrations++;
  printf("tb: model integrates on the IN of cycle %u: ic_start %lld, communication cycle %lld "
         "from %lld, TT dispatch from %llu\n",
         ic, (long long)s->ic_origin, (long long)s->first_cc, (long long)s->first_cc_start,
         (unsigned long long)es->tt_from);
  if (s->integrations == 1 && s->expect_ic >= 0 && (int64_t)ic != s->expect_ic)
    tb_error("integration on cycle %u, the case needs cycle %lld", ic, (long long)s->expect_ic);
}

/* an accepted PCF at the receive pins */
void tb_sc_pcf(int ch, int rate, const kmm_frame_t *f, double sfd_dut) {
  tb_sc_t *s = &tb.sc;
  kmm_pcf_t p;
  if (!s->on || !kmm_pcf_parse(f, &p) || p.type != KMM_PCF_IN) return;
  const kmm_cfg_t *c = &tb.es.cfg;
  // integer ns, the tc fraction dropped, as the sync engine computes it
  int64_t perm = (int64_t)(sfd_dut + 0.5) + (int64_t)c->max_tx_delay -
                 ((int64_t)(p.tc >> 16) + c->wire_delay[ch] + c->rx_delay[ch][rate]);
  if (s->synced) {
    if ((int64_t)p.ic != ic_at(perm)) {
      // out of schedule: the block loses sync at a cycle end and integrates on a later IN;
      // every later IN gives the same origin, so the model takes this one's at once
      s->lost = 1;
      s->lost_at = (double)perm;
      printf("tb: IN of cycle %u on ch%d out of schedule (expected %lld) at %lld\n", p.ic, ch,
             (long long)ic_at(perm), (long long)perm);
      integrate(perm, p.ic);
    }
    return;
  }
  if (s->cand_perm < 0 || perm < s->cand_perm) {  // the first released integrates
    s->cand_perm = perm;
    s->cand_ic = p.ic;
  }
}

/* Each core cycle: release of the candidate IN, and the block's cycle counters against the
 * model (the probe of the time base broadcast). */
void tb_sc_tick(int cc_valid, unsigned cc_num, long long cc_start, int ic_valid, unsigned ic_num,
                long long ic_start) {
  tb_sc_t *s = &tb.sc;
  if (!s->on) return;
  if (!s->synced && s->cand_perm >= 0 && tb.now_dut >= (double)s->cand_perm) {
    integrate(s->cand_perm, s->cand_ic);
    s->cand_perm = -1;
  }
  if (ic_valid && !s->prev_ic_valid && tb.phase >= TB_P_RUN) {
    s->probe_checks++;
    if (!s->synced) {
      tb_error("integration cycle valid (cycle %u) before the model integrated", ic_num);
    } else {
      int64_t want = s->ic_origin + ((int64_t)ic_num - s->ic_base) * ic_dur();
      if (s->integrations == 1 && ic_num != (unsigned)s->ic_base)
        tb_error("integrated on cycle %u, the model on %lld", ic_num, (long long)s->ic_base);
      if ((double)llabs(ic_start - want) > TB_SC_TOL_NS)
        tb_error("integration cycle %u starts at %lld, the model has %lld", ic_num, ic_start,
                 (long long)want);
    }
  }
  if (cc_valid && !s->prev_cc_valid && tb.phase >= TB_P_RUN) {
    s->probe_checks++;
    printf("tb: block cycle %u valid at %.0f ns, start %lld\n", cc_num, tb.now_dut, cc_start);
    if (!s->synced) {
      tb_error("communication cycle %u valid before the model integrated", cc_num);
    } else {
      int64_t want = kmm_cc_start(&tb.es, (int64_t)cc_num);
      if (tb.now_dut + TB_SC_TOL_NS < (double)s->first_cc_start)
        tb_error("communication cycle valid at %.0f ns, before the first boundary %lld after "
                 "integration [S7]",
                 tb.now_dut, (long long)s->first_cc_start);
      if ((double)llabs(cc_start - want) > TB_SC_TOL_NS ||
          (s->integrations == 1 && (int64_t)cc_num != s->first_cc))
        tb_error("communication cycle %u valid with start %lld; the model's first cycle is %lld "
                 "at %lld (cycle %u at %lld)",
                 cc_num, cc_start, (long long)s->first_cc, (long long)s->first_cc_start, cc_num,
                 (long long)want);
    }
  }
  s->prev_cc_valid = cc_valid;
  s->prev_ic_valid = ic_valid;
}

void tb_sc_final(void) {
  tb_sc_t *s = &tb.sc;
  if (!s->on) return;
  printf("tb: model integrations %d, cycle counter checks %d\n", s->integrations, s->probe_checks);
  if (s->integrations == 0) tb_error("the model never integrated");
  if (s->probe_checks == 0) tb_error("the block's cycle counters never became valid");
}
