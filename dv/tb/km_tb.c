/* Top-level testbench, C side: DPI entry points for km_tb_top.sv, the test phases (reset,
 * program, enable, run, drain, counter readback), stimulus pacing, PHY hand-off and pcap. */
#include <math.h>
#include <stdarg.h>
#include <stdlib.h>
#include <string.h>

#include "km_tb.h"
#include "km_tb_pcap.h"
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {  // DPI entry points keep C linkage under Verilator's C++ build
#endif

tb_t tb;

/* exported by km_tb_top.sv */
extern void km_tb_wb_push(int we, int addr, int data, int tag);
extern void km_tb_reset_req(int cycles);

#define TB_ERR_PRINT_PER_KIND 100
#define TB_ERR_KINDS 64
#define TB_START_MARGIN 4000.0  /* ns between enable and the first traffic cycle, at least */
/* quiet line for the counter readback in the sync roles */
#define TB_QUIET_SETTLE 2000.0  /* ns of idle pins before it: receive MAC end, stats delta */
#define TB_QUIET_GUARD 4000.0   /* ns after the last port answer: MAC done leads the pins */
#define TB_QUIET_WINDOW 10000.0 /* ns clear of the block's next IN: readback plus guard */
#define TB_QUIET_MAX_IC 8       /* integration cycles to find a quiet line */

/* errors are grouped by their format string: a few of each are printed, all are counted */
static const char *err_kind[TB_ERR_KINDS];
static int err_count[TB_ERR_KINDS];

void tb_error(const char *fmt, ...) {
  tb.errors++;
  int k = 0;
  while (k < TB_ERR_KINDS - 1 && err_kind[k] && err_kind[k] != fmt) k++;
  err_kind[k] = fmt;
  if (err_count[k]++ >= TB_ERR_PRINT_PER_KIND) return;
  va_list ap;
  va_start(ap, fmt);
  printf("%%Error: tb %.1f ns: ", tb.now_sim);
  vprintf(fmt, ap);
  printf("\n");
  va_end(ap);
}

/* xorshift32: reproducible from the seed, independent of the simulator's $urandom */
static uint32_t rng_state = 1;
uint32_t tb_rand(void) {
  uint32_t x = rng_state;
  x ^= x << 13;
  x ^= x >> 17;
  x ^= x << 5;
  return rng_state = x;
}

static uint32_t hash32(uint32_t x) {
  x ^= x >> 16;
  x *= 0x7feb352du;
  x ^= x >> 15;
  x *= 0x846ca68bu;
  x ^= x >> 16;
  return x;
}

/* ---------------------------------------------------------------- clocks */
double km_tb_clock_ppm(int seed, int id) {
  uint32_t h = hash32((uint32_t)seed * 2654435761u + (uint32_t)id * 40503u + 1u);
  return ((double)(h % 20001u) - 10000.0) / 100.0;  // -100.00 .. +100.00 ppm
}

double km_tb_clock_phase(int seed, int id) {
  return (double)(hash32((uint32_t)seed ^ ((uint32_t)id << 20) ^ 0x5bd1e995u) % 1000u) / 1000.0;
}

/* ---------------------------------------------------------------- wishbone */
static int wb_alloc_tag(int kind, int a, int b) {
  if (tb.wb_ntag >= TB_MAX_WB) tb.wb_ntag = 0;  // tags recycle; far more than can be in flight
  int t = tb.wb_ntag++;
  tb.wb_tag[t].kind = kind;
  tb.wb_tag[t].a = a;
  tb.wb_tag[t].b = b;
  return t;
}

void tb_wb_write(uint32_t addr, uint32_t data) {
  tb.wb_out++;
  km_tb_wb_push(1, (int)addr, (int)data, wb_alloc_tag(TB_RD_IGNORE, (int)addr, 1));
}

/* a write the block must refuse with ERR; an ACK is an error */
void tb_wb_write_expect_err(uint32_t addr, uint32_t data) {
  tb.wb_out++;
  km_tb_wb_push(1, (int)addr, (int)data, wb_alloc_tag(TB_WR_EXPECT_ERR, (int)addr, 1));
}

void tb_wb_read(uint32_t addr, int kind, int a, int b) {
  tb.wb_out++;
  km_tb_wb_push(0, (int)addr, 0, wb_alloc_tag(kind, a, b));
}

void km_tb_wb_done(int tag, int data, int err) {
  tb.wb_out--;
  tb_wb_tag_t *t = &tb.wb_tag[tag];
  if (err == 2) return;  // lost in a reset of the block
  if (t->kind == TB_RD_IGNORE) {
    if (err && t->b) tb_error("WB write to 0x%05x answered ERR", (unsigned)t->a);
    return;
  }
  if (t->kind == TB_WR_EXPECT_ERR) {
    if (!err) tb_error("WB write to 0x%05x answered ACK, expected ERR", (unsigned)t->a);
    else printf("tb: WB write to 0x%05x answered ERR as expected\n", (unsigned)t->a);
    return;
  }
  if (t->kind == TB_RD_EARLY) {
    tb_early_done(t, (uint32_t)data, err);
    return;
  }
  tb_wb_read_done(t, (uint32_t)data, err);
}

/* ---------------------------------------------------------------- init */
static int cmp_host(const void *a, const void *b) {
  const tb_host_frame_t *x = (const tb_host_frame_t *)a, *y = (const tb_host_frame_t *)b;
  return x->t_rel < y->t_rel ? -1 : x->t_rel > y->t_rel;
}

static int cmp_net(const void *a, const void *b) {
  const tb_net_frame_t *x = (const tb_net_frame_t *)a, *y = (const tb_net_frame_t *)b;
  return x->t_rel < y->t_rel ? -1 : x->t_rel > y->t_rel;
}

static void open_pcaps(void) {
  static const char *const dir[2] = {"tx", "rx"};
  for (int ch = 0; ch < tb.cfg.num_ch; ch++)
    for (int d = 0; d < 2; d++) {
      char path[512];
      snprintf(path, sizeof(path), "%s/%s_ch%d_%s.pcap", tb.outdir, tb.test, ch, dir[d]);
      tb.pcap[ch][d] = km_pcap_open(path);
      snprintf(path, sizeof(path), "%s/%s_ch%d_%s.txt", tb.outdir, tb.test, ch, dir[d]);
      tb.manifest[ch][d] = fopen(path, "w");
      if (!tb.pcap[ch][d] || !tb.manifest[ch][d]) tb_error("cannot write %s", path);
      if (tb.manifest[ch][d]) {
        fprintf(tb.manifest[ch][d], "# ct_marker %08x pcf_vl_id %04x\n", tb.cfg.ct_marker,
                tb.cfg.pcf_vl_id);
        for (int v = 0; v < tb.cfg.num_vl; v++)
          if (tb.cfg.vl[v].valid) fprintf(tb.manifest[ch][d], "# vl %04x\n", tb.cfg.vl[v].vl_id);
      }
    }
}

/* one line per frame written: destination, Ethertype, FCS good, length (as the tb sees them);
 * a frame cut by /E/ or TX_ER is written as received */
static void pcap_frame(int ch, int d, double sim_ns, const kmm_frame_t *f) {
  km_pcap_write(tb.pcap[ch][d], (uint64_t)(sim_ns * 1000.0), f->b, f->len);
  if (tb.manifest[ch][d])
    fprintf(tb.manifest[ch][d], "%012llx %04x %d %d\n", (unsigned long long)kmm_dest(f),
            kmm_ethertype(f), kmm_fcs_ok(f), f->len);
}

int km_tb_init(const char *test, const char *case_path, const char *outdir, int seed, int num_ch,
               int num_vl, int num_sched, int num_acc, int buf_bytes, int have_probe) {
  memset(&tb, 0, sizeof(tb));
  snprintf(tb.test, sizeof(tb.test), "%s", test);
  snprintf(tb.outdir, sizeof(tb.outdir), "%s", outdir);
  tb.seed = (uint32_t)seed;
  rng_state = hash32((uint32_t)seed) | 1u;
  tb.have_probe = have_probe;
  tb.netf = (tb_net_frame_t *)calloc(TB_MAX_NET, sizeof(tb_net_frame_t));
  tb.wb_tag = (tb_wb_tag_t *)calloc(TB_MAX_WB, sizeof(tb_wb_tag_t));
  tb.meas = (double *)calloc(TB_MAX_MEAS, sizeof(double));
  kmm_cfg_default(&tb.cfg, num_ch, num_vl, num_sched, num_acc, buf_bytes);
  tb.cfg.ch_en = (1 << num_ch) - 1;
  kmm_net_init(&tb.net, num_ch, tb.cfg.ct_marker, tb.cfg.pcf_vl_id, 0);
  tb.bp_tx = 20;
  tb.bp_rx = 20;
  tb.drain_ns = 200000;
  tb.max_cycles = 2000000;
  tb.check_counters = 1;
  tb.sync_first_ic = -1;
  tb.sync_after = 100;
  tb.sc.cand_perm = -1;
  tb.sc.expect_ic = -1;
  tb_syncchk_init();
  tb.cm.bad_next_ch = -1;
  tb.cm.bad_count_ch = -1;
  // TT start-of-frame limits: the specification's 16 ns (XGMII) and 24 ns (GMII); MII has no
  // stated target, one MII cycle plus one core cycle is used
  tb.tol_tt[KMM_RATE_10G] = 16.0;
  tb.tol_tt[KMM_RATE_1G] = 24.0;
  tb.tol_tt[KMM_RATE_100M] = 42.0;
  // receive stamp against the SFD at the pins: one PHY cycle plus two core cycles
  tb.tol_ts[KMM_RATE_10G] = 6.4 + 4.0;
  tb.tol_ts[KMM_RATE_1G] = 8.0 + 4.0;
  tb.tol_ts[KMM_RATE_100M] = 40.0 + 4.0;
  for (int k = 0; k < 3; k++) tb.host_cur[k] = -1;
  if (num_ch == 2 && buf_bytes == 16384) {
    // bench: 256 cells; each RX pool holds one maximum frame (24 cells) per channel [R7]
    static const int bench_pool[6] = {40, 32, 40, 48, 48, 48};
    memcpy(tb.cfg.pool_limit, bench_pool, sizeof(bench_pool));
  }
  if (tb_load_case(case_path) < 0) return -1;
  // the network follows the configuration
  tb.net.ct_marker = tb.cfg.ct_marker;
  tb.net.pcf_vl_id = tb.cfg.pcf_vl_id;
  tb.net.domain = tb.cfg.sync_domain;
  for (int ch = 0; ch < num_ch; ch++) tb.net.rate[ch] = tb.cfg.rate[ch];
  tb.net.ic_dur = tb.cfg.ic_dur;
  tb.net.max_tx_delay = tb.cfg.max_tx_delay;
  tb.net.expected_pit = tb.cfg.expected_pit;
  tb.net.precision = tb.cfg.precision;
  tb.net.sm_dispatch = tb.cfg.sm_dispatch;
  qsort(tb.host, (size_t)tb.nhost, sizeof(tb.host[0]), cmp_host);
  qsort(tb.netf, (size_t)tb.nnet, sizeof(tb.netf[0]), cmp_net);
  kmm_cfg_t run = tb.cfg;
  run.en = 0;
  kmm_es_init(&tb.es, &run);
  if (tb.rc_jitter) tb.es.rc_jitter_max = tb.rc_jitter;
  tb_txchk_init();
  open_pcaps();
  printf("tb: test %s case %s seed %d: %d host frames, %d network frames, %d peers, %s\n", test,
         case_path, seed, tb.nhost, tb.nnet, tb.net.npeer,
         have_probe ? "time from the time-base probe" : "time estimated from core cycles");
  return tb.errors;
}

int km_tb_max_cycles(void) { return tb.max_cycles; }
int km_tb_bp(int dir) { return dir ? tb.bp_rx : tb.bp_tx; }
int km_tb_rand_pct(int pct) { return (int)(tb_rand() % 100u) < pct; }

/* ---------------------------------------------------------------- reset */
static void start_reset(void) {
  tb_line_reset();
  for (int ch = 0; ch < tb.cfg.num_ch; ch++) {
    tb.phyq[ch].n = tb.phyq[ch].head = 0;
    tb.phy_busy[ch] = 0;
  }
  tb_sb_reset_snapshot();
  kmm_cfg_t run = tb.cfg;
  run.en = 0;
  uint64_t keep_jitter = tb.es.rc_jitter_max;
  // receive pools before the reset, as far as the host saw them
  int pool_errors = kmm_pool_judge(&tb.es, 0);
  if (pool_errors) tb_error("RX pools before the reset: %d frames against the rule", pool_errors);
  kmm_es_free(&tb.es);
  kmm_es_init(&tb.es, &run);
  tb.es.rc_jitter_max = keep_jitter;
  tb_commit_reset(tb.reset_at);
  tb.sync_first_ic = -1;  // a new integration follows
  tb.sync_last_time = 0.0;
  tb.in_reset_grace = 1;
  km_tb_reset_req(20);
  tb.phase = TB_P_RESET;
  tb.rst_seen = 0;
  printf("tb: reset in the middle of traffic at %.0f ns\n", tb.now_sim);
}

/* ---------------------------------------------------------------- quiet line */
/* In the sync roles PCFs never stop. The block counts a transmit frame at MAC done, ahead of
 * its end at the pins, and a receive frame at MAC end, after its SFD; the model counts both at
 * the pins. So the counters are read where no frame is on or near any pin, and a frame that
 * starts on the pins while they are read fails the test. */
static int quiet_role(void) { return tb.cfg.role != KMM_ROLE_FREE; }

/* the block's next IN dispatch as SM, DUT ns; one just due may not have reached the pins */
static double next_own_in(double now) {
  if (tb.cfg.role != KMM_ROLE_SM) return now + 2.0 * TB_QUIET_WINDOW;
  if (!tb.quiet.ic_valid) return now;  // no cycle known: never quiet
  double d = (double)tb.quiet.ic_start + tb.cfg.sm_dispatch;
  while (d + TB_QUIET_SETTLE < now) d += tb.cfg.ic_dur;
  return d;
}

static int line_quiet(double now) {
  for (int ch = 0; ch < tb.cfg.num_ch; ch++) {
    if (tb.phyq[ch].n || tb.phy_busy[ch]) return 0;
    for (int r = 0; r < KMM_NUM_RATE; r++)
      if (tb.quiet.tx_on[ch][r]) return 0;
  }
  return now - tb.quiet.idle_since >= TB_QUIET_SETTLE && next_own_in(now) - now >= TB_QUIET_WINDOW;
}

static void quiet_frame_start(int ch, const char *pins) {
  tb_quiet_t *q = &tb.quiet;
  if (!q->watch || (q->port_end > 0.0 && tb.now_dut > q->port_end + TB_QUIET_GUARD)) return;
  tb_error("a frame started on the ch%d %s pins %.0f ns into the counter readback: its port "
           "counters cannot be judged", ch, pins, tb.now_dut - q->start);
}

void tb_quiet_port_answer(void) {
  if (tb.quiet.port_out > 0 && --tb.quiet.port_out == 0) tb.quiet.port_end = tb.now_dut;
}

/* ---------------------------------------------------------------- phases */
static void phyq_push(int ch, double due, const kmm_frame_t *f, int lane4, int err_at, int rate,
                      double t_model) {
  tb_phyq_t *q = &tb.phyq[ch];
  if (q->n >= TB_PHYQ) {
    tb_error("receive PHY queue of ch%d full: stimulus too dense", ch);
    return;
  }
  tb_phyq_ent_t *e = &q->e[(q->head + q->n++) % TB_PHYQ];
  e->due = due;
  e->f = *f;
  e->lane4 = lane4;
  e->err_at = err_at;
  e->rate = rate;
  e->t_model = t_model;
  e->sfd_pred = 0.0;
}

static void run_traffic(void) {
  // case-file frames into the receive PHYs
  while (tb.net_next < tb.nnet &&
         (double)(tb.t0 + tb.netf[tb.net_next].t_rel) <= tb.now_dut) {
    tb_net_frame_t *n = &tb.netf[tb.net_next++];
    double due = (double)(tb.t0 + n->t_rel);
    int rate = n->rate;
    if (tb_partner_on()) {  // the record's time is the partner's start of frame
      tb_partner_send(n->ch, &due, &rate, n->f.len);
      due += tb.net.link_delay[n->ch];
    }
    phyq_push(n->ch, due, &n->f, n->lane4, n->err_at, rate, -1.0);
  }
  // network model: peers and switches; times there are global (simulation) ns
  kmm_net_run(&tb.net, (uint64_t)tb.now_sim);
  kmm_net_ev_t ev;
  for (int ch = 0; ch < tb.cfg.num_ch; ch++)
    while (kmm_net_to_es(&tb.net, ch, (uint64_t)tb.now_sim, &ev)) {
      double due = tb.now_dut;
      int rate = -1;
      if (tb_partner_on()) {  // sent one cable delay ago, at the partner's rate then
        due -= tb.net.link_delay[ch];
        tb_partner_send(ch, &due, &rate, ev.f.len);
        due += tb.net.link_delay[ch];
      }
      phyq_push(ch, due, &ev.f, ev.lane4, ev.err ? 14 : -1, rate, (double)ev.t);
    }
  kmm_es_advance(&tb.es, (uint64_t)tb.now_dut);
  tb_commit_poll();
  tb_txchk_poll();
  tb_poll_tick();
}

/* Synchronized time (integration cycle, position) against the network's global time: the mean
 * of the peer SMs' clocks, on which they start integration cycle k at k x IC_DUR (simulation
 * time when they have no clocks of their own). */
static void sync_measure(double sim_ns, double dut_ns, int ic_valid, unsigned ic_num,
                         long long ic_start) {
  if (tb.sc.on && !ic_valid && tb.sc.prev_ic_valid) tb.sync_first_ic = -1;  // a new integration
  if (!ic_valid || tb.phase < TB_P_RUN) return;
  if (tb.sc.ic_jump && ic_num >= tb.sc.ic_jump) ic_num -= tb.sc.ic_jump;  // the network's jump
  double sync = (double)ic_num * (double)tb.cfg.ic_dur + (dut_ns - (double)ic_start);
  double global = kmm_net_global(&tb.net, sim_ns);
  if (tb.sync_first_ic < 0) {
    tb.sync_first_ic = ic_num;
    printf("tb: integrated at %.0f ns on cycle %u\n", sim_ns, ic_num);
  } else if (sync <= tb.sync_last_time && (int64_t)ic_num > tb.sync_first_ic + 1) {
    tb.sync_steps_back++;  // time must never step backward once synchronized
  }
  tb.sync_last_time = sync;
  if (tb.sync_trace && ic_num != (unsigned)tb.sync_ic_last)
    printf("tb: cycle %u sync error %.1f ns\n", ic_num, sync - global);
  tb.sync_ic_last = (int)ic_num;
  if ((int64_t)ic_num - tb.sync_first_ic < tb.sync_after) return;
  double err = sync - global;
  if (fabs(err) > tb.sync_err_max) tb.sync_err_max = fabs(err);
  tb.sync_err_sum += err;
  tb.sync_samples++;
}

/* A case that enables the block late (opt enable_at) has a network running from time 0: the
 * peers synchronize among themselves, and what they send the disabled block is dropped. */
static void net_before_enable(void) {
  kmm_net_run(&tb.net, (uint64_t)tb.now_sim);
  kmm_net_ev_t ev;
  for (int ch = 0; ch < tb.cfg.num_ch; ch++)
    while (kmm_net_to_es(&tb.net, ch, (uint64_t)tb.now_sim, &ev)) {
    }
}

int km_tb_tick(long long core_cycle, double sim_ns, double dut_ns, int cc_valid, int cc_num,
               long long cc_start, int ic_valid, int ic_num, long long ic_start, int rst_n) {
  tb.core_cycle = (uint64_t)core_cycle;
  tb.now_sim = sim_ns;
  tb.now_dut = dut_ns;
  tb.quiet.ic_valid = ic_valid;
  tb.quiet.ic_start = ic_start;
  if (tb.cfg.role != KMM_ROLE_FREE) sync_measure(sim_ns, dut_ns, ic_valid, (unsigned)ic_num, ic_start);
  tb_pcfchk_tick(ic_valid, (uint32_t)ic_num, (double)ic_start);
  tb_syncchk_tick(ic_valid);
  if (tb.host_sync && !tb.host_synced && ic_valid && tb.sync_first_ic >= 0 &&
      (int64_t)ic_num - tb.sync_first_ic >= tb.host_sync) {
    // host stimulus times count from the start of the next integration cycle
    tb.t0 = (uint64_t)ic_start + tb.cfg.ic_dur;
    tb.host_synced = 1;
    printf("tb: host stimulus from cycle %d at %llu ns (local)\n", ic_num + 1,
           (unsigned long long)tb.t0);
  }
  tb_order_tick(cc_valid, cc_num, cc_start);
  tb_vlpoll_tick(cc_valid, cc_num, cc_start);
  tb_sc_tick(cc_valid, (unsigned)cc_num, cc_start, ic_valid, (unsigned)ic_num, ic_start);
  if (tb.phase < TB_P_RUN && tb.sc.enable_at) net_before_enable();
  tb_chen_poll();
  switch (tb.phase) {
    case TB_P_RESET:
      if (!rst_n) tb.rst_seen = 1;
      if (!rst_n) tb_early_issue_in_reset();  // opt wb_early 2: requests while reset is held
      if (rst_n && tb.rst_seen) {
        if (!tb.phase_cycle) tb.phase_cycle = core_cycle;
        tb_early_issue();  // opt wb_early: accesses from the first cycle out of reset
        // table owners sweep their RAMs after reset and answer nothing until done (ERR on the
        // table bus): wait a few cycles per VL entry before the first access
        if (core_cycle - tb.phase_cycle > 64 + 4 * tb.cfg.num_vl) {
          tb.phase = TB_P_PROGRAM;
          tb.phase_cycle = 0;
        }
      }
      break;
    case TB_P_PROGRAM:
      tb_program();
      tb.phase = TB_P_WAIT_PROG;
      break;
    case TB_P_WAIT_PROG:
      if (tb.wb_out == 0 && sim_ns >= (double)tb.sc.enable_at) {
        tb_enable();
        tb.phase = TB_P_WAIT_EN;
      }
      break;
    case TB_P_WAIT_EN:
      if (tb.wb_out == 0) {
        tb.es.cfg.en = 1;
        tb.enable_dut = dut_ns;
        tb.phase = TB_P_WAIT_CC;
      }
      break;
    case TB_P_WAIT_CC: {
      uint64_t dur = (uint64_t)tb.cfg.ic_dur << tb.cfg.cc_log2;
      if (tb.cfg.role != KMM_ROLE_FREE) {
        // the cycles come from synchronization, which needs traffic: no cycle-bound stimulus
        tb.t0 = (uint64_t)dut_ns;
        tb.in_reset_grace = 0;
        printf("tb: enabled at %.0f ns (local), role %d, traffic now\n", tb.enable_dut, tb.cfg.role);
        tb.phase = TB_P_RUN;
        break;
      }
      if (tb.have_probe) {
        if (!cc_valid) break;
        tb.es.cc_origin = (uint64_t)cc_start - (uint64_t)(uint32_t)cc_num * dur;
      } else {
        tb.es.cc_origin = 0;  // assumed: the free-running cycles start at local time 0
      }
      tb.es.cc_known = 1;
      int64_t n = kmm_cc_index(&tb.es, (uint64_t)(dut_ns + TB_START_MARGIN)) + 1;
      tb.t0 = kmm_cc_start(&tb.es, n);
      tb.es.tt_from = tb.t0;
      tb.in_reset_grace = 0;
      for (int k = 0; k < 3; k++) tb.host_cur[k] = -1;
      printf("tb: enabled at %.0f ns (local), traffic from cycle %lld at %llu ns\n", tb.enable_dut,
             (long long)n, (unsigned long long)tb.t0);
      tb.phase = TB_P_RUN;
      break;
    }
    case TB_P_RUN: {
      run_traffic();
      double rel = dut_ns - (double)tb.t0;
      if (tb.reset_at && !tb.reset_done && rel >= (double)tb.reset_at) {
        tb.reset_done = 1;
        // stimulus before the reset point is done; the rest is re-based on the new t0
        for (int i = 0; i < tb.nhost; i++)
          tb.host[i].t_rel = tb.host[i].t_rel > tb.reset_at ? tb.host[i].t_rel - tb.reset_at : 0;
        for (int i = 0; i < tb.nnet; i++)
          tb.netf[i].t_rel = tb.netf[i].t_rel > tb.reset_at ? tb.netf[i].t_rel - tb.reset_at : 0;
        tb.last_stim = tb.last_stim > tb.reset_at ? tb.last_stim - tb.reset_at : 0;
        start_reset();
        break;
      }
      int host_done = 1;
      for (int k = 0; k < 3; k++) {
        int idx = tb.host_next[k];
        while (idx < tb.nhost && tb.host[idx].cls != k) idx++;
        if (idx < tb.nhost || tb.host_cur[k] >= 0) host_done = 0;
      }
      if (rel > (double)(tb.last_stim + tb.run_ns) && host_done && tb.net_next >= tb.nnet) {
        tb.phase = TB_P_DRAIN;
        tb.phase_cycle = core_cycle;
      }
      break;
    }
    case TB_P_DRAIN: {
      run_traffic();
      int busy = tb.net.nev > 0;
      for (int ch = 0; ch < tb.cfg.num_ch; ch++) busy |= tb.phyq[ch].n > 0 || tb.phy_busy[ch];
      double waited = (double)(core_cycle - tb.phase_cycle) * 2.0;
      if (tb.quiet.wait_from == 0.0 &&
          ((!busy && tb_sb_pending(dut_ns) == 0 && waited > 20000.0) ||
           waited > (double)tb.drain_ns))
        tb.quiet.wait_from = dut_ns;
      if (tb.quiet.wait_from > 0.0) {
        if (quiet_role() && !line_quiet(dut_ns)) {
          if (dut_ns - tb.quiet.wait_from < (double)TB_QUIET_MAX_IC * tb.cfg.ic_dur) break;
          tb_error("no quiet line for the counter readback in %d integration cycles",
                   TB_QUIET_MAX_IC);
        }
        if (quiet_role()) {
          tb.quiet.watch = 1;
          tb.quiet.start = dut_ns;
          printf("tb: counter readback at %.0f ns (local), %.0f ns after the drain, on a quiet "
                 "line\n", dut_ns, dut_ns - tb.quiet.wait_from);
        }
        tb.phase = TB_P_READBACK;
        tb_sb_be_absent();
        tb_sb_pools();
        tb_txchk_be_dropped();
        if (tb.check_counters) tb_readback();
        tb_diag_readback();
        tb_commit_readback();
        tb_syncchk_readback();
      }
      break;
    }
    case TB_P_READBACK:
      if (tb.wb_out) break;
      if (tb.quiet.watch) {  // a frame counted before the last answer is on the pins by now
        double last = tb.quiet.port_end > 0.0 ? tb.quiet.port_end : tb.quiet.start;
        if (dut_ns < last + TB_QUIET_GUARD) break;
        printf("tb: port counters answered %.0f ns after the readback began\n",
               last - tb.quiet.start);
      }
      tb.phase = TB_P_DONE;
      break;
    default:
      return 1;
  }
  return 0;
}

/* ---------------------------------------------------------------- host streams */
int km_tb_host_tx_poll(int cls, int *channel, int *len) {
  if (tb.phase != TB_P_RUN || (tb.host_sync && !tb.host_synced)) return 0;
  int idx = tb.host_next[cls];
  while (idx < tb.nhost && tb.host[idx].cls != cls) idx++;
  tb.host_next[cls] = idx;
  if (idx >= tb.nhost || (double)(tb.t0 + tb.host[idx].t_rel) > tb.now_dut) return 0;
  tb.host_cur[cls] = idx;
  tb.host_next[cls] = idx + 1;
  tb.host_hold_from[cls] = 0.0;
  *channel = tb.host[idx].channel;
  *len = tb.host[idx].f.len;
  return 1;
}

int km_tb_host_tx_byte(int cls, int i) {
  int idx = tb.host_cur[cls];
  return idx >= 0 && i < tb.host[idx].f.len ? tb.host[idx].f.b[i] : 0;
}

/* case 'hold=': the source holds valid low before byte pos of the current frame for a while */
int km_tb_host_tx_hold(int cls, int pos) {
  int idx = tb.host_cur[cls];
  if (idx < 0 || !tb.host[idx].hold_ns || pos != tb.host[idx].hold_at) return 0;
  if (tb.host_hold_from[cls] == 0.0) {
    tb.host_hold_from[cls] = tb.now_dut;
    printf("tb: host %d frame held before byte %d from %.0f ns for %llu ns\n", cls, pos,
           tb.now_dut, (unsigned long long)tb.host[idx].hold_ns);
  }
  return tb.now_dut < tb.host_hold_from[cls] + (double)tb.host[idx].hold_ns;
}

/* the sink took the eop beat: this is the admission time of the frame */
void km_tb_host_tx_done(int cls, double dut_ns) {
  int idx = tb.host_cur[cls];
  tb.host_cur[cls] = -1;
  if (idx < 0 || tb.in_reset_grace || tb.phase < TB_P_RUN) return;
  kmm_es_host_tx(&tb.es, cls, tb.host[idx].channel, &tb.host[idx].f, (uint64_t)dut_ns);
}

void km_tb_host_tx_abort(int cls) { tb.host_cur[cls] = -1; }

void km_tb_swap_seen(int sync_ok) { tb_commit_swap(sync_ok); }

/* a host reader may run up to three cells (24 beats) ahead of the port, so a frame's cells may
 * be freed once the port has taken its beat nbeats - 24 */
#define TB_READER_AHEAD_BEATS 24
#define TB_BEAT_RING 32
static double rx_beat_t[3][TB_BEAT_RING];

void km_tb_host_rx_byte(int cls, int i, int b) {
  if (i < (int)sizeof(tb.rxbuf[0])) tb.rxbuf[cls][i] = (uint8_t)b;
  if (i % 8 == 0) rx_beat_t[cls][(i / 8) % TB_BEAT_RING] = tb.now_dut;
}

void km_tb_host_rx_frame(int cls, int ch, int vl, long long ts, int len) {
  kmm_frame_t f;
  f.len = len > (int)sizeof(f.b) ? (int)sizeof(f.b) : len;
  memcpy(f.b, tb.rxbuf[cls], (size_t)f.len);
  int beats = (len + 7) / 8;
  double free_lo =
      beats > TB_READER_AHEAD_BEATS ? rx_beat_t[cls][(beats - 1 - TB_READER_AHEAD_BEATS) % TB_BEAT_RING] : 0.0;
  tb_sb_rx(cls, ch, vl, (uint64_t)ts, &f, free_lo);
}

/* ---------------------------------------------------------------- PHY models */
void km_tb_phy_tx_byte(int ch, int rate, int i, int b) {
  tb_phy_tx_byte(ch, rate, i);
  if (i == 0) {
    tb.quiet.tx_on[ch][rate] = 1;
    quiet_frame_start(ch, "transmit");
  }
  if (i < 2048) tb.txbuf[ch][rate][i] = (uint8_t)b;
  if (i == 5) tb_txchk_sof(ch, rate);
  if (i == 13) tb_diag_tx_head(ch, tb.txbuf[ch][rate]);
}

void km_tb_phy_tx_frame(int ch, int rate, double sof_sim, double sof_dut, int err, int len) {
  kmm_frame_t f;
  f.len = len > 2048 ? 2048 : len;
  memcpy(f.b, tb.txbuf[ch][rate], (size_t)f.len);
  pcap_frame(ch, 0, sof_sim, &f);
  tb_line_pin_end(ch, rate, sof_sim, &f);
  tb.quiet.tx_on[ch][rate] = 0;
  tb.quiet.idle_since = tb.now_dut;
  if (tb_phy_tx_frame(ch, rate, sof_dut, &f)) return;  // cut by a dead clock: judged there
  if (tb.phase < TB_P_RUN && !tb.in_reset_grace) {
    tb_error("frame sent on ch%d before the block was enabled", ch);
    return;
  }
  if (tb_diag_tx(ch, &f, sof_dut)) return;
  tb_pcfchk_tx(ch, rate, &f, sof_dut, err);
  tb_line_sim_sof(ch, sof_sim);
  tb_sb_tx(ch, rate, &f, sof_dut, err);
  if (!err) kmm_net_from_es(&tb.net, ch, &f, (uint64_t)sof_sim);
}

/* The PHY model of the configured rate takes the next due frame; the others stay idle. A frame
 * the partner sent at a given rate goes to that rate's model. */
int km_tb_phy_rx_poll(int ch, int rate, double dut_ns, double sample_sim, int *lane4,
                      int *err_at) {
  tb_phyq_t *q = &tb.phyq[ch];
  if (q->n == 0 || tb.phy_busy[ch]) return 0;
  tb_phyq_ent_t *e = &q->e[q->head];
  if (rate != (e->rate >= 0 ? e->rate : tb.es.cfg.rate[ch])) return 0;  // follows commits
  if (e->due > dut_ns) return 0;
  if (e->lane4 >= 2) {  // no SFD the adapter accepts: dropped before the MAC
    if (rate == KMM_RATE_10G) tb_error("ch%d: badsfd/preer frame on XGMII", ch);
    if (!tb.in_reset_grace) kmm_es_phy_drop(&tb.es, ch, KMM_PC_SFD_DROP);
  }
  tb.phy_cur[ch] = *e;
  tb.phy_cur[ch].rate = rate;
  tb_syncchk_lag(&tb.phy_cur[ch], rate, sample_sim);
  q->head = (q->head + 1) % TB_PHYQ;
  q->n--;
  tb.phy_busy[ch] = 1;
  quiet_frame_start(ch, "receive");
  *lane4 = e->lane4;
  *err_at = e->err_at;
  return tb.phy_cur[ch].f.len;
}

int km_tb_phy_rx_byte(int ch, int i) {
  return i < tb.phy_cur[ch].f.len ? tb.phy_cur[ch].f.b[i] : 0;
}

/* SFD on the receive pins: the model judges the frame with this stamp */
void km_tb_phy_rx_sfd(int ch, int rate, double sfd_sim, double sfd_dut) {
  tb_phyq_ent_t *e = &tb.phy_cur[ch];
  double byte_ns = (double)kmm_byte_time_ps(rate) / 1000.0;
  tb_syncchk_sfd(e, ch, sfd_sim);
  pcap_frame(ch, 1, sfd_sim - 7.0 * byte_ns, &e->f);
  if (tb.in_reset_grace || tb_phy_rx_stale(ch, rate, sfd_dut)) return;
  int cut = tb_phy_rx_cut(ch, rate, sfd_dut, e->f.len);
  int verdict =
      kmm_es_rx(&tb.es, ch, rate, &e->f, (uint64_t)llround(sfd_dut), e->err_at >= 0 || cut);
  if (verdict == KMM_RX_PAUSE) tb_txchk_pause_rx(ch, rate, &e->f, sfd_dut);
  if (verdict == KMM_RX_PCF) tb_pcf_seen(ch, rate, &e->f, sfd_dut);
  if (verdict == KMM_RX_PCF) tb_sc_pcf(ch, rate, &e->f, sfd_dut);
}

void km_tb_phy_rx_end(int ch) {
  tb.phy_busy[ch] = 0;
  tb.quiet.idle_since = tb.now_dut;
}

/* ---------------------------------------------------------------- end of test */
static int cmp_dbl(const void *a, const void *b) {
  double x = fabs(*(const double *)a), y = fabs(*(const double *)b);
  return x < y ? -1 : x > y;
}

int km_tb_final(const char *meas_name, int meas_rate) {
  tb_sb_final();
  tb_txchk_final();
  tb_commit_final();
  tb_early_final();
  tb_vlpoll_final();
  tb_pcfchk_final();
  tb_order_final();
  tb_phy_final();
  tb_sc_final();
  tb_diag_final();
  tb_syncchk_final();
  tb_line_final();
  tb_chen_final();
  tb_preempt_final();
  for (int ch = 0; ch < tb.cfg.num_ch; ch++)
    for (int d = 0; d < 2; d++) {
      km_pcap_close(tb.pcap[ch][d]);
      if (tb.manifest[ch][d]) fclose(tb.manifest[ch][d]);
    }
  printf("tb: seen on transmit:");
  for (int ch = 0; ch < tb.cfg.num_ch; ch++)
    printf(" ch%d tt %llu rc %llu be %llu pcf %llu aborted %llu;", ch,
           (unsigned long long)tb.tx_seen[ch][KMM_CLS_TT], (unsigned long long)tb.tx_seen[ch][KMM_CLS_RC],
           (unsigned long long)tb.tx_seen[ch][KMM_CLS_BE], (unsigned long long)tb.tx_seen[ch][KMM_CLS_PCF],
           (unsigned long long)tb.tx_aborted[ch]);
  printf("\ntb: delivered to the host: tt %llu rc %llu be %llu; BE dropped for no buffer:",
         (unsigned long long)tb.rx_seen[0], (unsigned long long)tb.rx_seen[1],
         (unsigned long long)tb.rx_seen[2]);
  for (int ch = 0; ch < tb.cfg.num_ch; ch++) printf(" ch%d %llu", ch, (unsigned long long)tb.be_absent[ch]);
  printf("\n");
  printf("tb: model receive verdicts:");
  for (int v = 0; v < KMM_NUM_RX; v++)
    if (tb.es.rx_verdicts[v]) printf(" %s %llu", kmm_rx_name[v], (unsigned long long)tb.es.rx_verdicts[v]);
  printf("\ntb: model writer verdicts:");
  for (int v = 0; v < KMM_NUM_TX; v++)
    if (tb.es.tx_verdicts[v]) printf(" %s %llu", kmm_tx_name[v], (unsigned long long)tb.es.tx_verdicts[v]);
  printf("\n");
  if (tb.cfg.role != KMM_ROLE_FREE) {
    if (tb.sync_first_ic < 0) {
      tb_error("the block never integrated");
    } else if (tb.sync_samples == 0) {
      tb_error("fewer than %d integration cycles after integration", tb.sync_after);
    } else {
      printf("MEASURED test sync_error_max = %.1f ns (target 40 ns) after %d integration cycles, "
             "mean %.1f ns over %llu core cycles\n",
             tb.sync_err_max, tb.sync_after, tb.sync_err_sum / (double)tb.sync_samples,
             (unsigned long long)tb.sync_samples);
      if (tb.sync_err_max > 40.0)
        tb_error("synchronized time %.1f ns from global time (target 40 ns)", tb.sync_err_max);
    }
    if (tb.sync_steps_back) tb_error("synchronized time stepped back %d times", tb.sync_steps_back);
  }
  if (meas_name && meas_name[0]) {
    if (tb.nmeas == 0) {
      tb_error("no TT frame measured for %s", meas_name);
    } else {
      qsort(tb.meas, (size_t)tb.nmeas, sizeof(double), cmp_dbl);
      double worst = fabs(tb.meas[tb.nmeas - 1]);
      double p99 = fabs(tb.meas[(int)(0.99 * (tb.nmeas - 1))]);
      char target[64];
      if (meas_rate == KMM_RATE_100M)  // the specification states none at 100 Mbit/s
        snprintf(target, sizeof(target), "no stated target, checked at %.0f ns", tb.tol_tt[meas_rate]);
      else
        snprintf(target, sizeof(target), "target %.0f ns", tb.tol_tt[meas_rate]);
      printf("MEASURED test %s = %.1f ns (%s) over %d TT frames, p99 %.1f ns%s\n", meas_name,
             worst, target, tb.nmeas, p99, tb.have_probe ? "" : ", time estimated from core cycles");
      // the requirements measure the stated targets over 10,000 frames
      if (meas_rate != KMM_RATE_100M && tb.nmeas < TB_LAUNCH_FRAMES)
        tb_error("%s measured over %d TT frames, the target needs %d", meas_name, tb.nmeas,
                 TB_LAUNCH_FRAMES);
    }
  }
  for (int k = 0; k < TB_ERR_KINDS && err_kind[k]; k++)
    printf("tb: %6d x %s\n", err_count[k], err_kind[k]);
  printf("tb: %d errors\n", tb.errors);
  return tb.errors;
}

#ifdef __cplusplus
}
#endif
