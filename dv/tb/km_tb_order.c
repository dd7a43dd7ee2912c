/* Held-frame checks in the sync roles: TT dispatch in SC/SM role from the block's cycle origin,
 * a loss of synchronization by stopped peer SMs, the order of held TT frames and PCFs per
 * channel (dispatch-time order, TT first on equal times) and the SOF error per interface. */
#include <math.h>
#include <string.h>

#include "km_tb.h"

static struct {
  int sync_tt;                      /* opt sync_tt: TT expectations in the sync roles */
  int gap_from, gap_to;             /* opt sync_gap / sync_resume: integration cycles after t0 */
  int order_check, order_min;       /* opt order_check <min pairs of each relation> */
  int other_rate_mask;              /* opt other_rate_tt <mask>: TT after a rate change there */
  int anchored;
  int64_t c0;                       /* communication cycle starting at t0 */
  /* last held frame started per channel */
  int last_kind[KMM_MAX_CH];        /* -1 none, KMM_CLS_TT, KMM_CLS_PCF */
  double last_disp[KMM_MAX_CH], last_sof[KMM_MAX_CH];
  int last_waited[KMM_MAX_CH];
  uint64_t n_before, n_after, n_equal, n_pushed, n_bad;
  double sof_max[KMM_NUM_RATE];
  uint64_t sof_n[KMM_NUM_RATE];
  /* loss of sync */
  uint64_t tt_held_loss[KMM_MAX_CH], tt_resumed[KMM_MAX_CH], tt_other_rate[KMM_MAX_CH];
  uint64_t be_gap[KMM_MAX_CH], be_after[KMM_MAX_CH];
  int first_rate[KMM_MAX_CH];
} od;

int tb_order_opt(const char *name, uint64_t v) {
  if (!strcmp(name, "sync_tt")) od.sync_tt = (int)v;
  else if (!strcmp(name, "sync_gap")) od.gap_from = (int)v;
  else if (!strcmp(name, "sync_resume")) od.gap_to = (int)v;
  else if (!strcmp(name, "other_rate_tt")) od.other_rate_mask = (int)v;
  else if (!strcmp(name, "order_check")) {
    od.order_check = 1;
    od.order_min = (int)v;
  } else return 0;
  return 1;
}

static int gap_on(void) { return od.gap_to > od.gap_from && od.gap_from > 0; }

/* Staging stops when clique detection restarts the block (sync count 0, below SYNC_THRESHOLD);
 * STABLE rides over one such cycle (back to SYNC), SYNC restarts at the next. When the INs
 * return the block integrates in their first cycle and the walk starts with the next
 * communication cycle. Gap cycles are integration cycles from t0's. */
static void set_gap(void) {
  kmm_es_t *es = &tb.es;
  int k = (int)tb.cfg.cc_log2;
  int64_t back = (od.c0 << k) + od.gap_to + 1;  // first integration cycle after the return's
  es->tt_stop_at = kmm_cc_start(es, od.c0) + (uint64_t)(od.gap_from + 2) * tb.cfg.ic_dur;
  es->tt_resume_at = kmm_cc_start(es, (back + (1 << k) - 1) >> k);
}

void tb_order_tick(int cc_valid, int cc_num, long long cc_start) {
  if (!od.sync_tt || tb.cfg.role == KMM_ROLE_FREE) return;
  if (!od.anchored) {
    for (int ch = 0; ch < KMM_MAX_CH; ch++) od.first_rate[ch] = tb.cfg.rate[ch];
    for (int ch = 0; ch < KMM_MAX_CH; ch++) od.last_kind[ch] = -1;
  }
  if (tb.sync_first_ic >= 0 && !cc_valid) tb.sync_last_time = -1e18;  // a new origin follows
  if (!tb.host_synced || !cc_valid) return;
  uint64_t start = (uint64_t)cc_start;
  uint64_t was = kmm_cc_start(&tb.es, (int64_t)(uint32_t)cc_num);
  if (od.anchored && was == start) return;
  // the dispatch times follow the block's own cycle origin, as in the free-running role; a new
  // origin after a loss of sync moves the host time base with it
  if (od.anchored) tb.t0 += start - was;
  // cycle numbers count from the first anchor's, so every stimulus time stays after the origin
  if (!od.anchored) tb.es.cc_base = (int64_t)(uint32_t)cc_num;
  int64_t since_base = (int64_t)(uint32_t)cc_num - tb.es.cc_base;
  tb.es.cc_origin = start - (uint64_t)since_base * kmm_cc_dur(&tb.es);
  tb.es.cc_known = 1;
  if (!od.anchored) {
    od.anchored = 1;
    int64_t n0 = kmm_cc_index(&tb.es, tb.t0);
    if (kmm_cc_start(&tb.es, n0) != tb.t0) {  // host times count from a cycle start
      tb.t0 = kmm_cc_start(&tb.es, ++n0);
      printf("tb: host stimulus from communication cycle %lld at %llu ns (local)\n",
             (long long)n0, (unsigned long long)tb.t0);
    }
    od.c0 = n0;
    tb.es.tt_from = tb.t0;
    if (gap_on()) {
      int64_t ic0 = od.c0 << tb.cfg.cc_log2;  // peers count integration cycles
      for (int k = 0; k < tb.net.npeer; k++) {
        if (tb.net.peer[k].kind != KMM_PEER_SM) continue;
        tb.net.peer[k].quiet_from = ic0 + od.gap_from;
        tb.net.peer[k].quiet_to = ic0 + od.gap_to;
      }
      printf("tb: peer SMs send no IN for integration cycles %lld..%lld\n",
             (long long)(ic0 + od.gap_from), (long long)(ic0 + od.gap_to - 1));
    }
  }
  if (gap_on()) set_gap();
  printf("tb: TT dispatch from the block's cycle %d at %lld ns\n", cc_num, cc_start);
}

/* a held frame (TT or PCF IN) started at sof for its dispatch time */
void tb_order_held(int ch, int kind, double dispatch, double sof, int rate) {
  kmm_es_t *es = &tb.es;
  double tol = tb.tol_tt[rate];
  if (kind == KMM_CLS_TT) {
    double e = fabs(sof - dispatch);
    if (e > od.sof_max[rate]) od.sof_max[rate] = e;
    od.sof_n[rate]++;
    if (es->tt_stop_at) {
      double lead = (double)es->cfg.lead;
      if (dispatch >= (double)es->tt_stop_at - lead && dispatch < (double)es->tt_stop_at + lead)
        od.tt_held_loss[ch]++;
      if (dispatch >= (double)es->tt_resume_at) od.tt_resumed[ch]++;
    }
    if (rate != od.first_rate[ch]) od.tt_other_rate[ch]++;
  }
  if (!od.order_check) return;
  if (od.last_kind[ch] >= 0) {
    double prev = od.last_disp[ch];
    if (dispatch < prev ||
        (dispatch == prev && kind == KMM_CLS_TT && od.last_kind[ch] == KMM_CLS_PCF)) {
      od.n_bad++;
      tb_error("ch%d: %s for %.0f ns started at %.1f ns after the %s for %.0f ns (at %.1f ns)", ch,
               kind == KMM_CLS_TT ? "TT frame" : "PCF", dispatch, sof,
               od.last_kind[ch] == KMM_CLS_TT ? "TT frame" : "PCF", prev, od.last_sof[ch]);
    } else if (dispatch - prev < 2000.0) {  // neighbours in one cycle
      if (dispatch == prev) od.n_equal++;
      else if (kind == KMM_CLS_TT) od.n_after++;   // TT after a PCF
      else if (od.last_kind[ch] == KMM_CLS_TT) od.n_before++;  // TT before a PCF
      if (kind == KMM_CLS_TT && od.last_kind[ch] == KMM_CLS_PCF && od.last_waited[ch])
        od.n_pushed++;  // a lower frame pushed the PCF back, and the TT behind it still on time
    }
  }
  od.last_kind[ch] = kind;
  od.last_disp[ch] = dispatch;
  od.last_sof[ch] = sof;
  od.last_waited[ch] = kind == KMM_CLS_PCF && sof > dispatch + tol;
}

void tb_order_be(int ch, double sof) {
  const kmm_es_t *es = &tb.es;
  if (!es->tt_stop_at) return;
  if (sof > (double)es->tt_stop_at && sof < (double)es->tt_resume_at) od.be_gap[ch]++;
  if (sof > (double)es->tt_resume_at) od.be_after[ch]++;
}

static const char *const if_name[KMM_NUM_RATE] = {"xgmii", "gmii", "mii"};

void tb_order_final(void) {
  if (!od.sync_tt) return;
  const char *t = tb.test;
  if (!od.anchored) tb_error("sync_tt: the block's cycles never became valid after host_sync");
  for (int r = 0; r < KMM_NUM_RATE; r++)
    if (od.sof_n[r])
      // each frame is held to the limit; the target itself is measured over 10,000 frames in
      // the launch tests, so this count is no measurement of it
      printf("tb: %s tt_sof_error_%s = %.1f ns (each frame within %.0f ns) over %llu TT frames\n",
             t, if_name[r], od.sof_max[r], tb.tol_tt[r], (unsigned long long)od.sof_n[r]);
  if (od.order_check) {
    printf("tb: held pairs in one cycle: TT after PCF %llu, TT before PCF %llu, equal times %llu, "
           "TT behind a pushed-back PCF %llu; %llu out of order\n",
           (unsigned long long)od.n_after, (unsigned long long)od.n_before,
           (unsigned long long)od.n_equal, (unsigned long long)od.n_pushed,
           (unsigned long long)od.n_bad);
    if (od.n_after < (uint64_t)od.order_min || od.n_before < (uint64_t)od.order_min ||
        od.n_equal < (uint64_t)od.order_min)
      tb_error("order check: fewer than %d held pairs of some relation", od.order_min);
    if (od.n_pushed == 0)
      tb_error("order check: no TT frame behind a PCF pushed back by a lower frame");
  }
  if (gap_on()) {
    for (int ch = 0; ch < tb.cfg.num_ch; ch++) {
      if (!(tb.cfg.ch_en >> ch & 1) || !tb.cfg.disp_n[ch]) continue;
      printf("tb: ch%d: %llu TT frames staged around the loss of sync, %llu after it returned, "
             "%llu at another rate; BE %llu out of sync, %llu after\n", ch,
             (unsigned long long)od.tt_held_loss[ch], (unsigned long long)od.tt_resumed[ch],
             (unsigned long long)od.tt_other_rate[ch], (unsigned long long)od.be_gap[ch],
             (unsigned long long)od.be_after[ch]);
      if (!od.tt_held_loss[ch]) tb_error("ch%d: no TT frame held across the loss of sync", ch);
      if (!od.tt_resumed[ch]) tb_error("ch%d: no TT frame after synchronization returned", ch);
      if ((od.other_rate_mask >> ch & 1) && !od.tt_other_rate[ch])
        tb_error("ch%d: no TT frame at the rate its commit set", ch);
      if (!od.be_gap[ch] || !od.be_after[ch])
        tb_error("ch%d: the port sent no BE frame out of sync or after it (port stuck)", ch);
    }
  }
}
