/* Case-file loader: configuration, host frames, network frames, peers and tb options, one record
 * per line, as written by the scapy generators in dv/tests/gen. */
#include <ctype.h>
#include <stdlib.h>
#include <string.h>

#include "km_regs.h"
#include "km_tb.h"

static int hex_frame(const char *hex, kmm_frame_t *f) {
  f->len = 0;
  for (const char *p = hex; p[0] && p[1] && !isspace((unsigned char)p[0]); p += 2) {
    if (f->len >= (int)sizeof(f->b)) return -1;
    char h[3] = {p[0], p[1], 0};
    f->b[f->len++] = (uint8_t)strtoul(h, NULL, 16);
  }
  return f->len;
}

static int cls_of(const char *s) {
  if (!strcmp(s, "tt")) return KMM_CLS_TT;
  if (!strcmp(s, "rc")) return KMM_CLS_RC;
  return KMM_CLS_BE;
}

static int rate_of(const char *s) {
  if (!strcmp(s, "1G")) return KMM_RATE_1G;
  if (!strcmp(s, "100M")) return KMM_RATE_100M;
  return KMM_RATE_10G;
}

static const char *kv(const char *line, const char *key) {
  char pat[32];
  snprintf(pat, sizeof(pat), " %s=", key);
  const char *p = strstr(line, pat);
  return p ? p + strlen(pat) : NULL;
}

static uint64_t kv_num(const char *line, const char *key, uint64_t dflt) {
  const char *p = kv(line, key);
  return p ? strtoull(p, NULL, 0) : dflt;
}

static void set_reg(kmm_cfg_t *c, const char *name, const char *val) {
  uint64_t v = strtoull(val, NULL, 0);
  int idx = -1;
  const char *d = name + strlen(name);
  while (d > name && isdigit((unsigned char)d[-1])) d--;
  char base[64];
  snprintf(base, sizeof(base), "%.*s", (int)(d - name), name);
  if (*d) idx = atoi(d);
  if (!strcmp(name, "cc_log2")) {  // the one name that ends in a digit
    c->cc_log2 = (uint32_t)v;
    return;
  }
  if (!strcmp(base, "ct_marker")) c->ct_marker = (uint32_t)v;
  else if (!strcmp(base, "pcf_vl_id")) c->pcf_vl_id = (uint16_t)v;
  else if (!strcmp(base, "station_mac")) c->station_mac = v;
  else if (!strcmp(base, "be_promisc")) c->be_promisc = (int)v;
  else if (!strcmp(base, "role")) c->role = (int)v;
  else if (!strcmp(base, "sync_domain")) c->sync_domain = (uint8_t)v;
  else if (!strcmp(base, "sync_priority")) c->sync_priority = (uint8_t)v;
  else if (!strcmp(base, "own_membership")) c->own_membership = (uint32_t)v;
  else if (!strcmp(base, "ic_dur")) c->ic_dur = (uint32_t)v;
  else if (!strcmp(base, "max_tx_delay")) c->max_tx_delay = (uint32_t)v;
  else if (!strcmp(base, "precision")) c->precision = (uint32_t)v;
  else if (!strcmp(base, "lead")) c->lead = (uint32_t)v;
  else if (!strcmp(base, "hol_timeout")) c->hol_timeout = (uint32_t)v;
  else if (!strcmp(base, "ch_en")) c->ch_en = (int)v;
  else if (!strcmp(base, "rate") && idx >= 0 && idx < KMM_MAX_CH) c->rate[idx] = rate_of(val);
  else if (!strcmp(base, "wire_delay") && idx >= 0 && idx < KMM_MAX_CH) c->wire_delay[idx] = (uint16_t)v;
  else if (!strcmp(base, "pool_limit") && idx >= 0 && idx < 6) c->pool_limit[idx] = (int)v;
  else if (!strcmp(base, "ref_limit_tt") && idx >= 0 && idx < KMM_MAX_CH)
    c->ref_limit[idx][0] = (int)v;
  else if (!strcmp(base, "ref_limit_rc") && idx >= 0 && idx < KMM_MAX_CH)
    c->ref_limit[idx][1] = (int)v;
  else if (!strcmp(base, "ref_limit_be") && idx >= 0 && idx < KMM_MAX_CH)
    c->ref_limit[idx][2] = (int)v;
  else if (!strcmp(base, "sm_dispatch")) c->sm_dispatch = (uint32_t)v;
  else if (!strcmp(base, "expected_pit")) c->expected_pit = (uint32_t)v;
  else if (!strcmp(name, "rx_delay_sfd")) {
    // receive stamps are at the SFD, the transparent clock runs start to start: the static
    // receive delay takes the preamble (7 bytes) per rate
    for (int ch = 0; ch < KMM_MAX_CH; ch++)
      for (int r = 0; r < KMM_NUM_RATE; r++)
        c->rx_delay[ch][r] = v ? (uint16_t)((7 * kmm_byte_time_ps(r) + 500) / 1000) : 0;
  }
  else if (!strcmp(base, "launch_comp") && idx >= 0 && idx < KMM_NUM_RATE) c->launch_comp[idx] = (uint16_t)v;
  else if (!strcmp(base, "path_lat") && idx >= 0 && idx < KMM_NUM_RATE) c->path_lat[idx] = (uint16_t)v;
  else tb_error("case: unknown register %s", name);
}

static tb_host_frame_t *new_host(void) {
  if (tb.nhost >= tb.host_cap) {
    tb.host_cap = tb.host_cap ? 2 * tb.host_cap : 1024;
    tb.host = (tb_host_frame_t *)realloc(tb.host, (size_t)tb.host_cap * sizeof(tb_host_frame_t));
  }
  return &tb.host[tb.nhost];
}

static void add_host(int cls, int channel, uint64_t t, const kmm_frame_t *f) {
  tb_host_frame_t *h = new_host();
  tb.nhost++;
  h->cls = cls;
  h->channel = channel;
  h->t_rel = t;
  h->f = *f;
  if (t > tb.last_stim) tb.last_stim = t;
}

/* Background load from a scapy template (the last field, destination through payload): 'load be
 * <mask> <dest> <len_lo> <len_hi> <gap> <end> <template>' (gaps uniform in gap/2..3gap/2, lengths
 * lo..hi from the seed), 'load rc|tt <vl> <len> <period> <offset> <end> <template>'. Each frame is
 * the template's first len bytes with its index in the stream in the template's index field. */
#define TB_LOAD_INDEX_AT 14

static int load_template(const char *line, kmm_frame_t *tmpl, uint64_t dest, int len) {
  const char *hex = strrchr(line, ' ');
  if (!hex || hex_frame(hex + 1, tmpl) < len || len < TB_LOAD_INDEX_AT + 4 ||
      kmm_dest(tmpl) != dest) {
    tb_error("case: load record without a template of %d bytes to %012llx: %.60s", len,
             (unsigned long long)dest, line);
    return -1;
  }
  return 0;
}

static void load_frame(kmm_frame_t *f, const kmm_frame_t *tmpl, int len, uint32_t index) {
  memcpy(f->b, tmpl->b, (size_t)len);
  f->len = len;
  for (int i = 0; i < 4; i++) f->b[TB_LOAD_INDEX_AT + i] = (uint8_t)(index >> (24 - 8 * i));
}

static void load_stream(const char *line) {
  char kind[16], cls[8];
  if (sscanf(line, "%15s %7s", kind, cls) != 2) return;
  kmm_frame_t f, tmpl;
  uint32_t index = 0;
  if (!strcmp(cls, "be")) {
    int mask, lo, hi;
    unsigned long long dest, gap, end;
    if (sscanf(line, "%*s %*s %i %llx %i %i %llu %llu", &mask, &dest, &lo, &hi, &gap, &end) != 6 ||
        load_template(line, &tmpl, dest, hi) < 0)
      return;
    for (uint64_t t = 0; t < end; t += gap / 2 + tb_rand() % (gap + 1)) {
      load_frame(&f, &tmpl, lo + (int)(tb_rand() % (uint32_t)(hi - lo + 1)), index++);
      add_host(KMM_CLS_BE, mask, t, &f);
    }
  } else {
    int vl, len;
    unsigned long long period, offset, end;
    if (sscanf(line, "%*s %*s %i %i %llu %llu %llu", &vl, &len, &period, &offset, &end) != 5 ||
        vl >= tb.cfg.num_vl || period == 0 ||
        load_template(line, &tmpl, (uint64_t)tb.cfg.ct_marker << 16 | tb.cfg.vl[vl].vl_id, len) < 0)
      return;
    for (uint64_t t = offset; t < end; t += period) {
      load_frame(&f, &tmpl, len, index++);
      add_host(cls_of(cls), vl, t, &f);
    }
  }
}

/* Host and network frames are kept sorted by time; the generators write them in time order. */
int tb_load_case(const char *path) {
  FILE *fp = fopen(path, "r");
  if (!fp) {
    tb_error("case file %s not found", path);
    return -1;
  }
  static char line[8192];
  int lineno = 0;
  while (fgets(line, sizeof(line), fp)) {
    lineno++;
    char *nl = strchr(line, '\n');
    if (nl) *nl = 0;
    if (line[0] == '#' || line[0] == 0) continue;
    char kind[16], a[64], b[64], c3[64], d[64];
    kind[0] = a[0] = b[0] = c3[0] = d[0] = 0;
    sscanf(line, "%15s %63s %63s %63s %63s", kind, a, b, c3, d);
    kmm_cfg_t *c = tb.cm.load_cfg ? tb.cm.load_cfg : &tb.cfg;
    if (!strcmp(kind, "reg") && !strcmp(a, "commit_lead")) {
      tb.cm.commit_lead = (uint32_t)strtoul(b, NULL, 0);
    } else if (!strcmp(kind, "reg") && !strcmp(a, "transition")) {
      tb.cm.transition = (uint32_t)strtoul(b, NULL, 0);
    } else if (!strcmp(kind, "reg") && tb_syncchk_reg(a, b)) {
    } else if (!strcmp(kind, "reg")) {
      set_reg(c, a, b);
    } else if (!strcmp(kind, "bank")) {
      // 'bank <n>': the VL, dispatch, acceptance and rate records that follow build bank n,
      // which starts as the initial VL table with empty schedules; 'bank -' ends it
      int n = atoi(a);
      if (a[0] == '-') {
        tb.cm.load_cfg = NULL;
      } else if (n < 1 || n >= TB_MAX_BANK) {
        tb_error("case line %d: bank %d out of range", lineno, n);
      } else {
        if (!tb.cm.bank[n]) tb.cm.bank[n] = (kmm_cfg_t *)malloc(sizeof(kmm_cfg_t));
        *tb.cm.bank[n] = tb.cfg;
        memset(tb.cm.bank[n]->disp_n, 0, sizeof(tb.cm.bank[n]->disp_n));
        memset(tb.cm.bank[n]->acc_n, 0, sizeof(tb.cm.bank[n]->acc_n));
        tb.cm.load_cfg = tb.cm.bank[n];
      }
    } else if (!strcmp(kind, "commit")) {
      // 'commit <t> <bank> <target cycle counted from the first traffic cycle> ok|late|crc'
      if (tb.cm.ncommit >= TB_MAX_COMMIT) {
        tb_error("case line %d: too many commits", lineno);
        continue;
      }
      tb_commit_t *m = &tb.cm.commit[tb.cm.ncommit++];
      memset(m, 0, sizeof(*m));
      m->t_rel = strtoull(a, NULL, 0);
      m->bank = atoi(b);
      m->cycle_rel = atoi(c3);
      m->kind = !strcmp(d, "late") ? TB_COMMIT_LATE : !strcmp(d, "crc") ? TB_COMMIT_CRC : TB_COMMIT_OK;
      if (!strcmp(d, "recheck")) m->kind = TB_COMMIT_RECHECK;  // late on a cycle jump while armed
      if (!strcmp(d, "nocycle")) m->kind = TB_COMMIT_NOCYCLE;  // no cycle origin yet
      if (!strcmp(d, "synclost")) m->kind = TB_COMMIT_SYNCLOST;  // no sync_ok at the point
      unsigned long long check_rel = 0;
      if (!strcmp(d, "movefail")) m->kind = TB_COMMIT_MOVEFAIL;
      if (!strcmp(d, "cclen")) m->kind = TB_COMMIT_CC_LEN;  // 'cclen <t> <ic_dur>'
      if (!strcmp(d, "frozen")) {
        // 'frozen <t> <cycle> <ic_dur>': after the point of no return both writes answer ERR
        // and change nothing: an ordinary commit for the model
        m->frozen = 1;
        if (sscanf(line, "%*s %*s %*s %*s %*s %llu %d %u", &check_rel, &m->move_cycle_rel,
                   &m->frozen_ic_dur) != 3)
          tb_error("case line %d: commit frozen needs a time, a cycle and an IC_DUR", lineno);
        m->move_rel = check_rel;
      } else if (!strcmp(d, "move") || !strcmp(d, "movefail") || !strcmp(d, "cclen")) {
        // 'move <t> <cycle>': COMMIT_CYCLE rewritten while armed (movefail: too near)
        if (sscanf(line, "%*s %*s %*s %*s %*s %llu %d", &check_rel, &m->move_cycle_rel) != 2)
          tb_error("case line %d: commit move needs a time and a cycle", lineno);
        m->move_rel = check_rel;
      } else if (sscanf(line, "%*s %*s %*s %*s %*s %llu", &check_rel) == 1) {
        m->check_rel = check_rel;
      }
      // 'win<ch>:<entry>': refused for more than 8 windows at that channel's entry
      if (sscanf(d, "win%d:%d", &m->err_ch, &m->err_entry) == 2) m->kind = TB_COMMIT_WIN;
      // 'code<n>:<ch>[:<entry>]': refused with that code; 'nextbad<ch>:<entry>': that entry's
      // RESERVE free-by word is 8 ns off in the image, refused with the free-by code
      m->err_entry = m->kind == TB_COMMIT_WIN ? m->err_entry : -1;
      if (sscanf(d, "code%d:%d:%d", &m->err_code, &m->err_ch, &m->err_entry) >= 2)
        m->kind = TB_COMMIT_CODE;
      if (sscanf(d, "nextbad%d:%d", &m->err_ch, &m->err_entry) == 2) {
        m->kind = TB_COMMIT_CODE;
        m->err_code = KM_COMMIT_NEXT_FIELD;
        m->bad_next = 1;
        m->bad_entry = m->err_entry;
        m->bad_ns = 8;
      }
      // 'nextoff<ch>:<entry>:<ns>': that entry's RESERVE free-by word is ns later than the host
      // computes, past the free-by rule; refused with the free-by code at that entry
      if (sscanf(d, "nextoff%d:%d:%d", &m->err_ch, &m->bad_entry, &m->bad_ns) == 3) {
        m->kind = TB_COMMIT_CODE;
        m->err_code = KM_COMMIT_NEXT_FIELD;
        m->err_entry = m->bad_entry;
        m->bad_next = 1;
      }
      if (m->bank < 0 || m->bank >= TB_MAX_BANK || (m->bank && !tb.cm.bank[m->bank]))
        tb_error("case line %d: commit of an undefined bank", lineno);
      if (m->t_rel > tb.last_stim) tb.last_stim = m->t_rel;
    } else if (!strcmp(kind, "opt") && !strcmp(a, "swap_nosync")) {
      tb.cm.swap_nosync_min = atoi(b);
    } else if (!strcmp(kind, "opt") && !strcmp(a, "perm_log")) {
      tb.cm.perm_log_check = atoi(b);
    } else if (!strcmp(kind, "vl")) {
      int idx = atoi(a);
      if (idx < 0 || idx >= c->num_vl) {
        tb_error("case line %d: VL index %d out of range", lineno, idx);
        continue;
      }
      kmm_vl_t *v = &c->vl[idx];
      memset(v, 0, sizeof(*v));
      v->valid = 1;
      v->vl_id = (uint16_t)kv_num(line, "id", (uint64_t)idx);
      if ((v->vl_id & (c->num_vl - 1)) != idx)  // the index is the VL ID's low bits
        tb_error("case line %d: VL ID 0x%04x cannot sit at index %d", lineno, v->vl_id, idx);
      const char *cl = kv(line, "cls");
      v->cls = cl && !strncmp(cl, "tt", 2) ? KMM_CLS_TT : KMM_CLS_RC;
      v->mask = (int)kv_num(line, "mask", 3);
      v->prio = (int)kv_num(line, "prio", 0);
      v->mfs = (int)kv_num(line, "mfs", 1518);
      v->bag = (uint32_t)kv_num(line, "bag", 0);
      v->jitter_tol = (uint32_t)kv_num(line, "jit", 0);
      v->skew_max = (uint32_t)kv_num(line, "skew", 0);
      v->mcfl = (int)kv_num(line, "mcfl", 0);
      v->rc_depth = (int)kv_num(line, "depth", 8);
      const char *fl = kv(line, "flags");
      if (fl) {
        v->tx_en = strstr(fl, "tx") != NULL;
        v->rx_en = strstr(fl, "rx") != NULL;
        v->deliver_all = strstr(fl, "da") != NULL;
        v->integrity = strstr(fl, "int") != NULL;
      }
    } else if (!strcmp(kind, "disp")) {
      int ch = atoi(a);
      if (ch >= c->num_ch || c->disp_n[ch] >= c->num_sched) {
        tb_error("case line %d: dispatch entry out of range", lineno);
        continue;
      }
      kmm_disp_t *e = &c->disp[ch][c->disp_n[ch]++];
      e->offset = (uint32_t)strtoul(b, NULL, 0);
      e->vl = atoi(c3);
      e->mode = !strcmp(d, "shuffle") ? KMM_TTM_SHUFFLE : !strcmp(d, "preempt") ? KMM_TTM_PREEMPT
                                                                                 : KMM_TTM_RESERVE;
    } else if (!strcmp(kind, "acc")) {
      int ch = atoi(a);
      if (ch >= c->num_ch || c->acc_n[ch] >= c->num_acc) {
        tb_error("case line %d: acceptance entry out of range", lineno);
        continue;
      }
      kmm_acc_t *e = &c->acc[ch][c->acc_n[ch]++];
      e->open = (uint32_t)strtoul(b, NULL, 0);
      e->close = (uint32_t)strtoul(c3, NULL, 0);
      e->vl = atoi(d);
    } else if (!strcmp(kind, "host")) {
      tb_host_frame_t *h = new_host();
      h->cls = cls_of(a);
      h->channel = (int)strtol(b, NULL, 0);
      h->t_rel = strtoull(c3, NULL, 0);
      // 'hold=<beat>:<ns>': the source stalls before that beat for that long
      h->hold_at = 0;
      h->hold_ns = 0;
      const char *hold = kv(line, "hold");
      if (hold) {
        unsigned beat = 0;
        unsigned long long ns = 0;
        if (sscanf(hold, "%u:%llu", &beat, &ns) != 2 || beat == 0)
          tb_error("case line %d: hold needs <beat>:<ns>, beat 1 or later", lineno);
        h->hold_at = 8 * (int)beat;
        h->hold_ns = ns;
      }
      if (hex_frame(strrchr(line, ' ') + 1, &h->f) <= 0) {
        tb_error("case line %d: bad frame", lineno);
        continue;
      }
      if (h->t_rel > tb.last_stim) tb.last_stim = h->t_rel;
      tb.nhost++;
    } else if (!strcmp(kind, "net")) {
      if (tb.nnet >= TB_MAX_NET) continue;
      tb_net_frame_t *n = &tb.netf[tb.nnet];
      n->ch = atoi(a);
      n->t_rel = strtoull(b, NULL, 0);
      n->lane4 = strstr(c3, "lane4") ? 1 : strstr(c3, "badsfd") ? 2 : strstr(c3, "preer") ? 3 : 0;
      const char *e = strstr(c3, "err=");
      n->err_at = e ? atoi(e + 4) : -1;
      const char *r = strstr(c3, "rate=");  // sent at this rate whatever the partner's bank
      n->rate = r ? rate_of(r + 5) : -1;
      if (hex_frame(strrchr(line, ' ') + 1, &n->f) <= 0 || n->ch >= c->num_ch) {
        tb_error("case line %d: bad network frame", lineno);
        continue;
      }
      if (n->t_rel > tb.last_stim) tb.last_stim = n->t_rel;
      tb.nnet++;
    } else if (!strcmp(kind, "chen")) {
      // 'chen <t> <mask> [<sweep>]': CH_EN written with mask at t, or t after the enable
      // ('enable+<t>'); a disable naming a sweep (rc0..rc3, be) follows that queue's last frame
      tb_chen_add(a, (int)strtol(b, NULL, 0), c3);
    } else if (!strcmp(kind, "ptrial")) {
      tb_preempt_add(line);
    } else if (!strcmp(kind, "load")) {
      load_stream(line);
    } else if (!strcmp(kind, "peer")) {
      kmm_peer_t p;
      memset(&p, 0, sizeof(p));
      p.ch_mask = (int)strtol(b, NULL, 0);
      p.mac = strtoull(c3, NULL, 16);
      if (!strcmp(a, "echo")) {
        p.kind = KMM_PEER_ECHO;
        p.echo_delay = (uint32_t)strtoul(d, NULL, 0);
      } else if (!strcmp(a, "cm")) {
        // peer cm <mask> <mac> <window ns> <priority> [delay=<ns>]: compresses the INs of each
        // cycle; with a delay it sends at the compressed point plus the delay on its own clock
        unsigned long long window = 0;
        unsigned prio = 0;
        sscanf(line, "%*s %*s %*s %*s %llu %u", &window, &prio);
        p.kind = KMM_PEER_CM;
        p.period = window;
        p.prio = (uint8_t)prio;
        p.cm_delay = (uint32_t)kv_num(line, "delay", 0);
      } else if (!strcmp(a, "sm")) {
        // peer sm <mask> <mac> <membership> <priority> <dispatch offset> [ppm] [sync=1]
        // [faulty=1]: a faulty SM stays out of global time
        unsigned membership = 0, prio = 0;
        unsigned long long phase = 0;
        double ppm = 0.0;
        sscanf(line, "%*s %*s %*s %*s %x %u %llu %lf", &membership, &prio, &phase, &ppm);
        p.kind = KMM_PEER_SM;
        p.membership = membership;
        p.prio = (uint8_t)prio;
        p.phase = phase;
        p.ppm = ppm;
        p.period = c->ic_dur;
        p.ic_jump = (uint32_t)kv_num(line, "jump", 0);  // from jump_at (global ns) on [S4]
        p.ic_jump_at = kv_num(line, "jump_at", 0);
        if (p.ic_jump) tb.sc.ic_jump = p.ic_jump;
        p.sync = (int)kv_num(line, "sync", 0);
        p.faulty = (int)kv_num(line, "faulty", 0);
        const char *step = kv(line, "step");  // step=<ns> step_at=<global ns>: its clock steps
        p.step_ns = step ? strtoll(step, NULL, 0) : 0;
        p.step_at = kv_num(line, "step_at", 0);
        p.cold = (int)kv_num(line, "cold", 0);  // cold=1 cso=<ns> cao=<ns> lead=<ns>
        p.cs_offset = (uint32_t)kv_num(line, "cso", 5000);
        p.ca_offset = (uint32_t)kv_num(line, "cao", 5000);
        p.cs_lead = (uint32_t)kv_num(line, "lead", 2000);
        if (p.cold) p.sync = 1;
      } else {
        // peer es <mask> <mac> [<vl id> <period> <offset> <len> <template>]: periodic VL frames
        // from a scapy template, padded, with SN
        unsigned vl_id = 0;
        unsigned long long period = 0, phase = 0;
        int len = 0;
        p.kind = KMM_PEER_ES;
        if (sscanf(line, "%*s %*s %*s %*s %x %llu %llu %d", &vl_id, &period, &phase, &len) == 4) {
          p.vl = (int)vl_id;
          p.period = period;
          p.phase = phase;
          p.len = len;
          const char *hex = strrchr(line, ' ');
          if (hex_frame(hex + 1, &p.tmpl) != len ||
              kmm_dest(&p.tmpl) != ((uint64_t)tb.cfg.ct_marker << 16 | vl_id))
            tb_error("case line %d: peer es without a template of %d bytes to VL %04x", lineno,
                     len, vl_id);
        }
      }
      const char *osc = kv(line, "ppm");
      if (osc && !strncmp(osc, "seed", 4)) {  // its own oscillator, +-100 ppm from the seed
        p.ppm = km_tb_clock_ppm((int)tb.seed, 100 + tb.net.npeer);
        printf("tb: peer %d (%s) at %+.2f ppm\n", tb.net.npeer, a, p.ppm);
      } else if (osc) {
        p.ppm = strtod(osc, NULL);
      }
      p.sync = p.kind == KMM_PEER_CM ? 0 : p.sync;
      kmm_net_add_peer(&tb.net, &p);
    } else if (!strcmp(kind, "switch")) {
      int ch = atoi(a);
      if (ch < KMM_MAX_CH) {
        tb.net.sw_delay[ch] = (uint32_t)strtoul(b, NULL, 0);
        tb.net.link_delay[ch] = (uint32_t)strtoul(c3, NULL, 0);
      }
    } else if (!strcmp(kind, "opt")) {
      uint64_t v = strtoull(b, NULL, 0);
      if (!strcmp(a, "bp_tx")) tb.bp_tx = (int)v;
      else if (!strcmp(a, "bp_rx")) tb.bp_rx = (int)v;
      else if (!strcmp(a, "drain")) tb.drain_ns = v;
      else if (!strcmp(a, "run")) tb.run_ns = v;
      else if (!strcmp(a, "reset_at")) tb.reset_at = v;
      else if (!strcmp(a, "rc_jitter")) tb.rc_jitter = v;
      else if (!strcmp(a, "rx_no_drop")) tb.rx_no_drop = (int)v;
      else if (!strcmp(a, "reset_regs")) tb.reset_regs = (int)v;
      else if (!strcmp(a, "max_cycles")) tb.max_cycles = (int)v;
      else if (!strcmp(a, "sync_after")) tb.sync_after = (int)v;
      else if (!strcmp(a, "sync_trace")) tb.sync_trace = (int)v;
      else if (!strcmp(a, "jitter_bound")) tb.txchk.jitter_bound = (int)v;
      else if (!strcmp(a, "prio_check")) tb.txchk.prio_check = (int)v;
      else if (!strcmp(a, "tie_check")) tb.txchk.tie_check = (int)v;
      else if (!strcmp(a, "pause_check")) {
        tb.txchk.pause_check = 1;
        tb.txchk.pause_slack = (double)v;
      } else if (!strcmp(a, "pause_sweep")) tb.txchk.pause_sweep = (int)v;
      else if (!strcmp(a, "pause_rate_case")) tb.txchk.pause_rate_case = (int)v;
      else if (!strcmp(a, "trans_poll")) tb.cm.trans_poll = (uint32_t)v;
      else if (!strcmp(a, "be_drop")) tb.txchk.be_drop = (int)v;
      else if (!strcmp(a, "be_drop_len")) tb.txchk.be_drop_len = (int)v;
      else if (!strcmp(a, "expect_abort")) tb.txchk.expect_abort = (int)v;
      else if (!strcmp(a, "host_sync")) tb.host_sync = (int)v;
      else if (tb_pcfchk_opt(a, v)) {
      } else if (tb_order_opt(a, v)) {
      } else if (tb_cmtload_opt(a, v)) {
      } else if (tb_early_opt(a, v)) {
      } else if (tb_vlpoll_opt(a, v)) {
      } else if (tb_chen_opt(a, v)) {
      } else if (tb_preempt_opt(a, v)) {
      } else if (tb_line_opt(a, v)) {
      } else if (tb_phy_opt(a, line) || tb_diag_opt(a, line)) continue;
      else if (!strcmp(a, "sc_cycles")) tb.sc.on = (int)v;
      else if (!strcmp(a, "expect_ic")) tb.sc.expect_ic = (int64_t)v;
      else if (!strcmp(a, "enable_at")) tb.sc.enable_at = v;
      else if (!strcmp(a, "ctr_poll")) tb.poll.on = (int)v;
      else if (!strcmp(a, "ctr_clear")) {  // READ_CLEAR reads of VL and port counters
        tb.poll.on = (int)v;
        tb.poll.clear = 1;
      } else if (tb_syncchk_opt(a, line)) {
      } else tb_error("case: unknown option %s", a);
    } else {
      tb_error("case line %d: unknown record %s", lineno, kind);
    }
  }
  fclose(fp);
  return 0;
}
