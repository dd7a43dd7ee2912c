/* Top-level testbench: synchronization checks. Status read at the end (membership of the last
 * correction, integrations, clique events), losses of the cycle counters, host corrections
 * followed cycle by cycle, and the PHY lag that network PCFs carry in their transparent clock. */
#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "km_regs.h"
#include "km_tb.h"

#define TB_LAG_TOL_NS 1.0         /* predicted against seen SFD time of a lagged PCF */
#define TB_CORR_SETTLE_CYCLES 2000 /* core cycles past |C| / SLEW_MAX before a term must be done */

enum { SY_MEMBERSHIP, SY_EVENTS };

static tb_syncchk_t *sy(void) { return &tb.sy; }

void tb_syncchk_init(void) {
  tb_syncchk_t *s = sy();
  memset(s, 0, sizeof(*s));
  s->expect_integrations = -1;
  s->expect_cliques = -1;
  s->max_ic_losses = -1;
  s->corr_active = -1;
  s->lag_min = 1e30;
}

/* 'reg' records of this file: int_window, slew_max */
static uint32_t slew_max = 0x020000;  // the register's reset value
static int slew_written;

int tb_syncchk_reg(const char *name, const char *val) {
  if (!strcmp(name, "int_window")) {
    sy()->int_window = (uint32_t)strtoul(val, NULL, 0);
    return 1;
  }
  if (!strcmp(name, "slew_max")) {
    slew_max = (uint32_t)strtoul(val, NULL, 0);
    slew_written = 1;
    return 1;
  }
  return 0;
}

int tb_syncchk_opt(const char *name, const char *line) {
  tb_syncchk_t *s = sy();
  char key[32];
  long long v = 0, at = 0;
  if (sscanf(line, "%*s %31s %lli %lli", key, &v, &at) < 2) return 0;
  if (!strcmp(name, "expect_membership")) {
    s->expect_membership = (uint32_t)v;
    s->check_status = 1;
  } else if (!strcmp(name, "expect_integrations")) {
    s->expect_integrations = (int)v;
    s->check_status = 1;
  } else if (!strcmp(name, "expect_cliques")) {
    s->expect_cliques = (int)v;
    s->check_status = 1;
  } else if (!strcmp(name, "min_cliques")) {
    s->min_cliques = (int)v;
    s->check_status = 1;
  } else if (!strcmp(name, "max_ic_losses")) {
    s->max_ic_losses = (int)v;
  } else if (!strcmp(name, "switch_fifo")) {
    tb.net.switch_fifo = (int)v;  // PCFs queue behind lower frames at the switch egress
  } else if (!strcmp(name, "expect_coldstart")) {
    s->expect_coldstart = (int)v;
  } else if (!strcmp(name, "sync_tol")) {
    s->sync_tol = (double)v;
  } else if (!strcmp(name, "host_corr")) {
    // opt host_corr <signed ns> <local ns after the first traffic time>
    if (s->ncorr >= TB_MAX_HOST_CORR) {
      tb_error("case: more than %d host corrections", TB_MAX_HOST_CORR);
      return 1;
    }
    s->corr_val[s->ncorr] = v;
    s->corr_at[s->ncorr++] = (uint64_t)at;
    if ((uint64_t)at > tb.last_stim) tb.last_stim = (uint64_t)at;
  } else {
    return 0;
  }
  return 1;
}

void tb_syncchk_program(void) {
#ifdef KM_INT_WINDOW
  if (sy()->int_window) tb_wb_write(KM_INT_WINDOW, sy()->int_window);
#else
  if (sy()->int_window) tb_error("the case sets INT_WINDOW, which the register map lacks");
#endif
  if (slew_written) tb_wb_write(KM_SLEW_MAX, slew_max);
}

/* ---------------------------------------------------------------- PHY lag */
/* SFD of each PHY model after its first sampled symbol: XGMII /S/ and 6 preamble lanes (4 more
 * from lane 4), GMII 7 preamble bytes, MII 15 preamble nibbles */
static double sfd_after_first(int rate, int lane4) {
  if (rate == KMM_RATE_10G) return (lane4 ? 11 : 7) * 0.8;
  if (rate == KMM_RATE_1G) return 7 * 8.0;
  return 15 * 40.0;
}

void tb_syncchk_lag(tb_phyq_ent_t *e, int rate, double sample_sim) {
  e->sfd_pred = sample_sim + sfd_after_first(rate, e->lane4);
  if (e->t_model < 0.0 || e->err_at >= 0) return;
  kmm_pcf_t p;
  kmm_frame_t *f = &e->f;
  if (!kmm_pcf_is_pcf_dest(f, tb.net.ct_marker, tb.net.pcf_vl_id) || !kmm_pcf_parse(f, &p) ||
      !kmm_fcs_ok(f))
    return;
  // SOF by the receive stamp's rule: the SFD minus the 7 bytes of RX_DELAY
  double sof = e->sfd_pred - 7.0 * (double)kmm_byte_time_ps(rate) / 1000.0;
  double lag = sof - e->t_model;
  tb_syncchk_t *s = sy();
  if (lag < s->lag_min) s->lag_min = lag;
  if (lag > s->lag_max) s->lag_max = lag;
  s->lag_sum += lag;
  s->lag_n++;
  p.tc = (uint64_t)((int64_t)p.tc + llround(lag * 65536.0));
  uint64_t src = 0;
  for (int i = 0; i < 6; i++) src = src << 8 | f->b[6 + i];
  kmm_pcf_build(f, tb.net.ct_marker, tb.net.pcf_vl_id, src, &p);
}

void tb_syncchk_sfd(const tb_phyq_ent_t *e, int ch, double sfd_sim) {
  if (e->t_model < 0.0 || e->sfd_pred <= 0.0) return;
  if (fabs(sfd_sim - e->sfd_pred) > TB_LAG_TOL_NS)
    tb_error("network frame on ch%d: SFD at %.2f ns, the PHY model's start predicted %.2f ns",
             ch, sfd_sim, e->sfd_pred);
}

/* ---------------------------------------------------------------- host corrections */
/* Free role: local time advances exactly 2 ns per core cycle, so time - 2 ns x cycle moves only
 * by corrections. Each written term must move it by exactly its value, at most SLEW_MAX per
 * cycle, and time must never step back. */
static int64_t drift_x16(void) {
  return llround((tb.now_dut - 2.0 * (double)tb.core_cycle) * 65536.0);
}

static void corr_tick(void) {
  tb_syncchk_t *s = sy();
  if (s->ncorr == 0 || tb.phase != TB_P_RUN || tb.cfg.role != KMM_ROLE_FREE) return;
  double slew_ns = (double)slew_max / 16777216.0;
  if (s->corr_prev_cycle && tb.core_cycle == s->corr_prev_cycle + 1) {
    double step = tb.now_dut - s->corr_prev_time;
    if (step <= 0.0) tb_error("local time stepped back by %.6f ns", -step);
    double off = fabs(step - 2.0);
    if (off > s->corr_step_max) s->corr_step_max = off;
    if (off > slew_ns + 1e-6)
      tb_error("local time stepped %.6f ns in one core cycle: more than 2 ns +- SLEW_MAX", step);
  }
  s->corr_prev_cycle = tb.core_cycle;
  s->corr_prev_time = tb.now_dut;
  if (!s->corr_start_time) {
    s->corr_start_time = tb.now_dut;
    s->corr_base = (double)drift_x16();
    return;
  }
  if (s->corr_active < 0) {
    if (s->corr_next >= s->ncorr ||
        tb.now_dut - (double)tb.t0 < (double)s->corr_at[s->corr_next])
      return;
    if ((double)drift_x16() != s->corr_base)
      tb_error("local time moved by %.6f ns with no host correction pending",
               ((double)drift_x16() - s->corr_base) / 65536.0);
    s->corr_active = s->corr_next++;
    s->corr_base = (double)drift_x16();
    s->corr_cycle0 = tb.core_cycle;
    tb_wb_write(KM_HOST_CORR, (uint32_t)(int32_t)s->corr_val[s->corr_active]);
    return;
  }
  int64_t want = s->corr_val[s->corr_active];
  double moved = ((double)drift_x16() - s->corr_base) / 65536.0;
  uint64_t cycles = tb.core_cycle - s->corr_cycle0;
  double need = fabs((double)want) / slew_ns;
  if ((want > 0 && moved > (double)want) || (want < 0 && moved < (double)want)) {
    tb_error("host correction %lld ns: time moved %.6f ns, past it", (long long)want, moved);
    s->corr_active = -1;
  } else if (moved == (double)want) {
    printf("tb: host correction %lld ns applied exactly in %llu core cycles (slew %.4f ns per "
           "cycle: %.0f)\n",
           (long long)want, (unsigned long long)cycles, slew_ns, need);
    if ((double)cycles + 1.0 < need)
      tb_error("host correction %lld ns applied in %llu cycles: faster than SLEW_MAX allows",
               (long long)want, (unsigned long long)cycles);
    s->corr_done++;
    s->corr_base = (double)drift_x16();
    s->corr_active = -1;
  } else if ((double)cycles > need + TB_CORR_SETTLE_CYCLES) {
    tb_error("host correction %lld ns: time moved %.6f ns after %llu core cycles (%.6f short)",
             (long long)want, moved, (unsigned long long)cycles, (double)want - moved);
    s->corr_base = (double)drift_x16();
    s->corr_active = -1;
  }
}

/* ---------------------------------------------------------------- per cycle */
void tb_syncchk_tick(int ic_valid) {
  tb_syncchk_t *s = sy();
  if (tb.phase >= TB_P_RUN && tb.cfg.role != KMM_ROLE_FREE) {
    if (ic_valid) s->ic_seen = 1;
    if (s->ic_seen && s->prev_ic_valid && !ic_valid) {
      s->ic_losses++;
      printf("tb: integration cycles lost at %.0f ns (local)\n", tb.now_dut);
    }
  }
  s->prev_ic_valid = ic_valid;
  corr_tick();
}

void tb_syncchk_readback(void) {
  if (!sy()->check_status) return;
  tb_wb_read(KM_SYNC_MEMBERSHIP, TB_RD_SYNC, SY_MEMBERSHIP, 0);
  tb_wb_read(KM_SYNC_EVENTS, TB_RD_SYNC, SY_EVENTS, 0);
}

void tb_syncchk_read_done(const tb_wb_tag_t *t, uint32_t data) {
  tb_syncchk_t *s = sy();
  if (t->a == SY_MEMBERSHIP) {
    printf("tb: SYNC_MEMBERSHIP 0x%08x\n", data);
    if (s->expect_membership && data != s->expect_membership)
      tb_error("SYNC_MEMBERSHIP 0x%08x: the last correction did not use the INs with the most "
               "membership bits (0x%08x)", data, s->expect_membership);
  } else {
    int cliques = (int)(data & 0xFFFF), integrations = (int)(data >> 16);
    printf("tb: SYNC_EVENTS integrations %d, clique events %d\n", integrations, cliques);
    if (s->expect_integrations >= 0 && integrations != s->expect_integrations)
      tb_error("%d integrations, the case allows %d", integrations, s->expect_integrations);
    if (s->expect_cliques >= 0 && cliques != s->expect_cliques)
      tb_error("%d clique events, the case allows %d", cliques, s->expect_cliques);
    if (cliques < s->min_cliques)
      tb_error("%d clique events, the case needs at least %d", cliques, s->min_cliques);
  }
}

void tb_syncchk_final(void) {
  tb_syncchk_t *s = sy();
  if (s->lag_n)
    printf("tb: %llu network PCFs reached the pins %.1f to %.1f ns (mean %.1f) after the "
           "model's arrival time; the lag is in their transparent clock\n",
           (unsigned long long)s->lag_n, s->lag_min, s->lag_max, s->lag_sum / (double)s->lag_n);
  if (tb.net.queued)
    printf("tb: switch egress queues held %llu frames, up to %llu ns\n",
           (unsigned long long)tb.net.queued, (unsigned long long)tb.net.queue_wait_max);
  for (int k = 0; k < tb.net.npeer; k++) {
    const kmm_peer_t *p = &tb.net.peer[k];
    if (p->kind == KMM_PEER_SM && (p->sync || p->ppm != 0.0))
      printf("tb: peer SM %d at %+.2f ppm: %llu corrections, largest %.1f ns\n", k, p->ppm,
             (unsigned long long)p->corrections, p->corr_max);
    if (p->kind == KMM_PEER_CM && p->cm_delay)
      printf("tb: peer CM %d at %+.2f ppm: %llu compressed INs (%llu late), %llu corrections, "
             "largest %.1f ns\n", k, p->ppm, (unsigned long long)p->cm_sent,
             (unsigned long long)p->cm_late, (unsigned long long)p->corrections, p->corr_max);
  }
  if (s->expect_coldstart) {
    printf("tb: cold-start SMs took %llu CS and %llu CA frames of the block\n",
           (unsigned long long)tb.net.es_cs_seen, (unsigned long long)tb.net.es_ca_seen);
    if (!tb.net.es_cs_seen || !tb.net.es_ca_seen)
      tb_error("no cold start: the peers saw %llu CS and %llu CA of the block",
               (unsigned long long)tb.net.es_cs_seen, (unsigned long long)tb.net.es_ca_seen);
  }
  if (s->max_ic_losses >= 0 && s->ic_losses > s->max_ic_losses)
    tb_error("integration cycles lost %d times after the first integration (the case allows %d)",
             s->ic_losses, s->max_ic_losses);
  if (s->sync_tol > 0.0 && tb.sync_samples) {
    double mean = tb.sync_err_sum / (double)tb.sync_samples;
    if (fabs(mean) > s->sync_tol)
      tb_error("synchronized time %.1f ns from global time on average (the case allows %.0f)",
               mean, s->sync_tol);
  }
  if (s->ncorr) {
    printf("tb: host corrections applied exactly %d of %d; largest step off 2 ns %.6f ns\n",
           s->corr_done, s->ncorr, s->corr_step_max);
    if (s->corr_done != s->ncorr)
      tb_error("%d of %d host corrections applied exactly", s->corr_done, s->ncorr);
  }
}
