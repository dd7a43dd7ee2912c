/* PCFs the block sends as SM: launch at the later of the slot (ic_start + SM_DISPATCH) and the
 * line-free time, the wait added to the transparent clock, no lower frame started once due; and
 * the peers' verdict on their permanence points (kmm_net). Turned on by opt pcf_check. */
#include <math.h>
#include <string.h>

#include "km_tb.h"

#define PCFCHK_IC_HIST 8
#define PCFCHK_PAD_BYTES 8          /* lane pad: a held frame starts on lane 0 */
#define PCFCHK_PROJ_NS 48.0         /* the projection's margin on a frame's start */
#define PCFCHK_JUDGE_AFTER 3        /* integration cycles after integration before peers judge */

static struct {
  int on, wait_min, past_slot;
  uint32_t ic_num[PCFCHK_IC_HIST];
  double ic_start[PCFCHK_IC_HIST];
  double ic_seen[PCFCHK_IC_HIST];   /* local time the cycle's origin was first seen */
  int nic;
  int64_t first_ic;
  double line_free[KMM_MAX_CH], last_sof[KMM_MAX_CH];
  int seen[KMM_MAX_CH];
  uint64_t n_idle[KMM_NUM_RATE], n_wait, n_other, n_no_slot, n_past;
  double sof_err_max[KMM_NUM_RATE], sof_err_sum[KMM_NUM_RATE], tc_err_max, wait_max;
  double follow_max[KMM_NUM_RATE];  /* waited PCFs: start after the frame on the line ended */
} pc;

int tb_pcfchk_opt(const char *name, uint64_t v) {
  if (!strcmp(name, "pcf_check")) pc.on = (int)v;
  else if (!strcmp(name, "pcf_wait_min")) pc.wait_min = (int)v;
  else if (!strcmp(name, "pcf_past_slot")) pc.past_slot = (int)v;
  else return 0;
  return 1;
}

void tb_pcfchk_tick(int ic_valid, uint32_t ic_num, double ic_start) {
  if (!pc.on || !ic_valid) return;
  int last = (pc.nic + PCFCHK_IC_HIST - 1) % PCFCHK_IC_HIST;
  if (pc.nic && pc.ic_num[last] == ic_num && pc.ic_start[last] == ic_start) return;
  if (pc.nic == 0) pc.first_ic = ic_num;
  pc.ic_num[pc.nic % PCFCHK_IC_HIST] = ic_num;
  pc.ic_start[pc.nic % PCFCHK_IC_HIST] = ic_start;
  pc.ic_seen[pc.nic % PCFCHK_IC_HIST] = tb.now_dut;
  pc.nic++;
  if ((int64_t)ic_num - pc.first_ic >= PCFCHK_JUDGE_AFTER) tb.net.es_pcf_check = 1;
}

static int slot_of(uint32_t ic, double *slot, double *seen) {
  for (int k = 1; k <= PCFCHK_IC_HIST && k <= pc.nic; k++) {  // newest first
    int i = (pc.nic - k) % PCFCHK_IC_HIST;
    if (pc.ic_num[i] == ic) {
      *slot = pc.ic_start[i] + (double)tb.cfg.sm_dispatch;
      *seen = pc.ic_seen[i];
      return 1;
    }
  }
  return 0;
}

static const char *const if_name[KMM_NUM_RATE] = {"xgmii", "gmii", "mii"};

/* every frame the block sends, in start order per channel */
void tb_pcfchk_tx(int ch, int rate, const kmm_frame_t *f, double sof, int err) {
  if (!pc.on || tb.in_reset_grace) return;
  double byte_ns = (double)kmm_byte_time_ps(rate) / 1000.0;
  double free_before = pc.seen[ch] ? pc.line_free[ch] : 0.0;
  double sof_before = pc.seen[ch] ? pc.last_sof[ch] : -1e18;
  pc.seen[ch] = 1;
  pc.last_sof[ch] = sof;
  // an aborted frame ends early; the checks below only need the ends of complete frames
  pc.line_free[ch] = sof + (KMM_PREAMBLE + f->len + KMM_IFG) * byte_ns;
  kmm_pcf_t p;
  if (err || !kmm_pcf_is_pcf_dest(f, tb.cfg.ct_marker, tb.cfg.pcf_vl_id) || !kmm_pcf_parse(f, &p))
    return;
  if (p.type != KMM_PCF_IN) {
    pc.n_other++;  // CS and CA: dispatched at the line-free time, no fixed slot
    return;
  }
  double slot, seen;
  if (!slot_of(p.ic, &slot, &seen)) {
    pc.n_no_slot++;
    tb_error("PCF IN of cycle %u on ch%d at %.1f ns: no such integration cycle seen", p.ic, ch,
             sof);
    return;
  }
  double tol = tb.tol_tt[rate];
  tb_order_held(ch, KMM_CLS_PCF, slot, sof, rate);
  if (seen > slot) {
    // an origin set after the slot (integration at the permanence point): no IN can leave at
    // its dispatch time, so none should be sent for that cycle
    pc.n_past++;
    if (pc.past_slot)
      tb_error("PCF IN of cycle %u on ch%d sent at %.1f ns for a slot at %.1f ns that had passed "
               "when the cycle's origin was set (%.1f ns)", p.ic, ch, sof, slot, seen);
    else
      printf("tb: PCF IN of cycle %u on ch%d sent at %.1f ns for a slot at %.1f ns already past "
             "at its origin (judged by opt pcf_past_slot only)\n", p.ic, ch, sof, slot);
    return;
  }
  double tc_wait = (double)((int64_t)p.tc - ((int64_t)tb.cfg.tx_delay[ch][rate] << 16)) / 65536.0;
  uint64_t tc_want = kmm_pcf_tc_sent((uint64_t)tb.cfg.tx_delay[ch][rate] << 16,
                                     (uint64_t)llround(slot), (uint64_t)llround(sof));
  double tc_err = fabs(((double)p.tc - (double)tc_want) / 65536.0);
  if (tc_err > pc.tc_err_max) pc.tc_err_max = tc_err;
  if (tc_err > tol)
    tb_error("PCF IN of cycle %u on ch%d started %.1f ns after its slot %.1f ns, its transparent "
             "clock carries a wait of %.1f ns", p.ic, ch, sof - slot, slot, tc_wait);
  // the launch follows the projected end of the frame on the line: its start margin (pad,
  // 48 ns, a word of rounding), then the PCF's own lane pad
  double follow = (2 * PCFCHK_PAD_BYTES + 8) * byte_ns + PCFCHK_PROJ_NS;
  if (free_before + follow <= slot) {
    double e = fabs(sof - slot);
    pc.n_idle[rate]++;
    pc.sof_err_sum[rate] += sof - slot;
    if (e > pc.sof_err_max[rate]) pc.sof_err_max[rate] = e;
    if (e > tol)
      tb_error("PCF IN of cycle %u on ch%d started %.1f ns from its slot %.1f ns with the line "
               "free from %.1f ns", p.ic, ch, sof - slot, slot, free_before);
    return;
  }
  // the line was busy near the slot: a frame on it at the slot must have started before it,
  // and the PCF follows its end (IFG, lane pad and the projection's margin)
  if (free_before > slot) {
    pc.n_wait++;
    if (sof - slot > pc.wait_max) pc.wait_max = sof - slot;
    if (sof - free_before > pc.follow_max[rate]) pc.follow_max[rate] = sof - free_before;
    if (sof_before > slot + tol)
      tb_error("ch%d: a lower frame started at %.1f ns, after the slot %.1f ns of the due PCF IN "
               "of cycle %u", ch, sof_before, slot, p.ic);
  }
  double late = (double)kmm_pcf_launch((uint64_t)llround(slot),
                                        (uint64_t)llround(free_before + follow)) + tol;
  if (sof < slot - tol || sof < free_before - tol || sof > late)
    tb_error("PCF IN of cycle %u on ch%d started at %.1f ns, the line was free at %.1f ns "
             "(slot %.1f ns)", p.ic, ch, sof, free_before, slot);
}

void tb_pcfchk_final(void) {
  if (!pc.on) return;
  const char *t = tb.test;
  uint64_t idle = 0;
  for (int r = 0; r < KMM_NUM_RATE; r++) {
    if (!pc.n_idle[r]) continue;
    idle += pc.n_idle[r];
    printf("MEASURED run_%s pcf_sof_error_%s = %.1f ns (target %.0f ns) over %llu PCFs sent on an "
           "idle line, mean %.1f ns\n", t, if_name[r], pc.sof_err_max[r], tb.tol_tt[r],
           (unsigned long long)pc.n_idle[r], pc.sof_err_sum[r] / (double)pc.n_idle[r]);
  }
  printf("MEASURED run_%s pcf_tc_wait_error = %.1f ns (target %.0f ns, %.0f ns at 10G) over %llu "
         "PCFs, %llu behind a lower frame (wait up to %.2f us), %llu CS/CA, %llu for a slot "
         "already past\n", t, pc.tc_err_max, tb.tol_tt[KMM_RATE_1G], tb.tol_tt[KMM_RATE_10G],
         (unsigned long long)(idle + pc.n_wait), (unsigned long long)pc.n_wait,
         pc.wait_max / 1000.0, (unsigned long long)pc.n_other, (unsigned long long)pc.n_past);
  for (int r = 0; r < KMM_NUM_RATE; r++)
    if (pc.follow_max[r] > 0.0)
      printf("MEASURED run_%s pcf_after_line_end_%s = %.1f ns (allowed %.1f ns) latest start of a "
             "waiting PCF after the frame on the line and its IFG\n", t, if_name[r],
             pc.follow_max[r],
             (2 * PCFCHK_PAD_BYTES + 8) * kmm_byte_time_ps(r) / 1000.0 + PCFCHK_PROJ_NS +
                 tb.tol_tt[r]);
  printf("MEASURED run_%s pcf_peer_deviation_max = %.1f ns (target %u ns, the precision) over %llu "
         "block INs at the peers, %llu out of schedule\n", t, tb.net.es_pcf_dev_max,
         tb.net.precision, (unsigned long long)tb.net.es_pcf_n,
         (unsigned long long)tb.net.es_pcf_out);
  if (idle + pc.n_wait == 0) tb_error("pcf check: the block sent no PCF IN");
  if (pc.n_wait < (uint64_t)pc.wait_min)
    tb_error("pcf check: %llu PCFs waited for a lower frame, the case needs %d",
             (unsigned long long)pc.n_wait, pc.wait_min);
  if (tb.net.es_pcf_n == 0) tb_error("pcf check: no IN of the block reached a peer SM or CM");
  if (tb.net.es_pcf_out)
    tb_error("%llu INs of the block out of schedule at the peers",
             (unsigned long long)tb.net.es_pcf_out);
  for (int k = 0; k < tb.net.npeer; k++)
    if (tb.net.peer[k].kind == KMM_PEER_CM)
      printf("tb: compression master %d sent %llu compressed INs\n", k,
             (unsigned long long)tb.net.peer[k].cm_sent);
}
