/* Commit target under load: commits that switched on their named cycle, seen in the TT frames on
 * the pins, and the line load of every channel. */
#include <string.h>

#include "km_tb.h"

#define TB_COMMITS_UNDER_LOAD 50  /* commits under full traffic, each on its named cycle */

static struct {
  int commit_min;             /* opt commit_min: commits that must switch on their named cycle */
  int load_min;               /* opt load_min: percent busy on every channel in the window */
  uint64_t load_from, load_to; /* opt load_from, load_to: window, ns from the first traffic cycle */
  double busy[KMM_MAX_CH], useful[KMM_MAX_CH];
  int new_seen[TB_MAX_COMMIT], old_seen[TB_MAX_COMMIT];
  int rate_tt[TB_MAX_COMMIT];  /* new-bank TT frames within 400 ns of a rate-changing boundary */
} cl;

int tb_cmtload_opt(const char *name, uint64_t v) {
  if (!strcmp(name, "commit_min")) cl.commit_min = (int)v;
  else if (!strcmp(name, "load_min")) cl.load_min = (int)v;
  else if (!strcmp(name, "load_from")) cl.load_from = v;
  else if (!strcmp(name, "load_to")) cl.load_to = v;
  else return 0;
  return 1;
}

/* Line time of a frame (preamble, frame, IFG) that falls inside the window. */
void tb_cmtload_line(int ch, int rate, const kmm_frame_t *f, double sof, int err) {
  if (!cl.load_min || tb.phase < TB_P_RUN) return;
  double from = (double)(tb.t0 + cl.load_from), to = (double)(tb.t0 + cl.load_to);
  double end = sof + (double)kmm_wire_ns(rate, f->len);
  double a = sof > from ? sof : from, b = end < to ? end : to;
  if (b <= a) return;
  cl.busy[ch] += b - a;
  if (!err) cl.useful[ch] += b - a;
}

static int has_entry(const kmm_cfg_t *c, int ch, uint64_t off, int vl) {
  for (int i = 0; i < c->disp_n[ch]; i++)
    if (c->disp[ch][i].offset == off && c->disp[ch][i].vl == vl) return 1;
  return 0;
}

/* A TT frame matched at dispatch time d: evidence for the commit whose target cycle (or the cycle
 * before it) holds d, if only the new (or only the old) bank has that entry. */
void tb_cmtload_tt(int ch, int vl, uint64_t d) {
  tb_commit_state_t *cm = &tb.cm;
  if (!cl.commit_min || !tb.es.cc_known) return;
  int64_t n = kmm_cc_index(&tb.es, d);
  uint64_t off = d - kmm_cc_start(&tb.es, n);
  const kmm_cfg_t *old = &tb.cfg;
  for (int i = 0; i < cm->ncommit; i++) {
    const tb_commit_t *m = &cm->commit[i];
    if (m->kind != TB_COMMIT_OK || !m->issued) continue;
    const kmm_cfg_t *nw = m->bank ? cm->bank[m->bank] : &tb.cfg;
    if (n == m->target && has_entry(nw, ch, off, vl) && !has_entry(old, ch, off, vl)) {
      cl.new_seen[i]++;
      if (off < 400 && nw->rate[ch] != old->rate[ch]) cl.rate_tt[i]++;
    }
    if (n == m->target - 1 && has_entry(old, ch, off, vl) && !has_entry(nw, ch, off, vl))
      cl.old_seen[i]++;
    old = nw;
  }
}

void tb_cmtload_final(void) {
  tb_commit_state_t *cm = &tb.cm;
  // a run under line load is the requirements' commit measurement: it must count its commits
  if (cl.load_min && tb.cm.ncommit && !cl.commit_min)
    tb_error("commits under load with no commit_min: the commits on their named cycle are not "
             "compared");
  if (cl.commit_min) {
    int ok = 0, n = 0;
    for (int i = 0; i < cm->ncommit; i++) {
      const tb_commit_t *m = &cm->commit[i];
      if (m->kind != TB_COMMIT_OK) continue;
      n++;
      int status_ok = m->checked && !m->status_bad;
      int on_cycle = status_ok && cl.new_seen[i] > 0 && cl.old_seen[i] > 0;
      ok += on_cycle;
      if (!on_cycle)
        printf("tb: commit %d for cycle %lld not seen switching on it: status %s, %d frames at "
               "new-bank entries, %d at old-bank entries the cycle before\n",
               i, (long long)m->target, status_ok ? "ok" : "wrong", cl.new_seen[i],
               cl.old_seen[i]);
    }
    printf("MEASURED run_%s commits_on_named_cycle = %d of %d (target %d, required by the case; "
           "the requirements' figure is %d under load)\n", tb.test, ok, n, cl.commit_min,
           TB_COMMITS_UNDER_LOAD);
    int rate_tt = 0;
    for (int i = 0; i < cm->ncommit; i++) rate_tt += cl.rate_tt[i] > 0;
    // the requirements' corner case: a commit on the cycle of a TT dispatch and a rate change
    printf("tb: %d commits sent a new-bank TT frame within 400 ns of the boundary on a port whose "
           "rate they changed\n",
           rate_tt);
    if (!rate_tt && cl.load_min)
      tb_error("no commit sent a TT frame at the boundary of a rate change on its port");
    if (ok < cl.commit_min)
      tb_error("%d commits switched on their named cycle, at least %d required", ok,
               cl.commit_min);
  }
  // the line load over a window of the commit runs; launch tests measure theirs in km_tb_line.c
  if (cl.load_min && tb.cm.ncommit && cl.load_to <= cl.load_from)
    tb_error("commits under load without a load window (load_from, load_to)");
  if (cl.load_min && cl.load_to > cl.load_from) {
    double win = (double)(cl.load_to - cl.load_from);
    if (!(win > 0.0)) tb_error("load_min %d %% without a load_from..load_to window", cl.load_min);
    for (int ch = 0; ch < tb.cfg.num_ch; ch++) {
      double load = 100.0 * cl.busy[ch] / win;
      printf("MEASURED run_%s line_load_ch%d = %.1f %% (target %d %%), %.1f %% in frames sent "
             "whole, over %.0f us\n",
             tb.test, ch, load, cl.load_min, 100.0 * cl.useful[ch] / win, win / 1000.0);
      if (load < (double)cl.load_min)
        tb_error("ch%d line load %.1f %%, at least %d %% required", ch, load, cl.load_min);
    }
  }
}
