/* Top-level testbench: the diagnostic frame (opt diag <mask> <period in integration cycles>) and
 * the interrupt line (opt irq <IRQ_ENABLE>): every IRQ_STATUS read after a rise of irq_o, W1C
 * clears, masked sources only in the status, DIAG_SENT only for frames sent on every channel. */
#include <stdlib.h>
#include <string.h>

#include "km_regs.h"
#include "km_tb.h"

#ifdef __cplusplus
extern "C" {  // DPI entry points keep C linkage under Verilator's C++ build
#endif

#define DIAG_PAYLOAD_BENCH 60
#define DIAG_PAYLOAD_FLIGHT 76
#define DIAG_SAMPLE_NS 20000.0  /* the content's time is sampled at most this before the SOF */
#define IRQ_SOURCES 7

enum { RD_IRQ_RISE, RD_IRQ_AGAIN, RD_IRQ_END };

static struct {
  int on, mask;
  uint32_t period;                  /* integration cycles */
  uint64_t started[KMM_MAX_CH];     /* diagnostic frames whose header was on the pins */
  uint64_t ended[KMM_MAX_CH];
  double last_sof[KMM_MAX_CH];
  uint32_t last_ic[KMM_MAX_CH];
  uint32_t last_ctr[KMM_MAX_CH][KMM_MAX_CH][4];
  double interval_max, interval_min;
} dg = {.interval_min = 1e30};

static struct {
  int on, level, busy;
  uint32_t enable, seen, final_status;
  uint64_t rises, diag_sent;
  double rise_t;
} iq;

static const char *const irq_name[IRQ_SOURCES] = {"DIAG_SENT",   "RX_AVAIL",    "STATS_OVF",
                                                  "SYNC_CHANGE", "COMMIT_LATE", "COMMIT_ERR",
                                                  "COMMIT_DONE"};

int tb_diag_opt(const char *name, const char *line) {
  if (!strcmp(name, "diag")) {
    unsigned mask = 0, period = 0;
    if (sscanf(line, "%*s %*s %i %u", &mask, &period) != 2 || !mask || !period)
      tb_error("case: bad diag option: %s", line);
    dg.on = 1;
    dg.mask = (int)mask;
    dg.period = period;
    return 1;
  }
  if (!strcmp(name, "irq")) {
    iq.on = 1;
    iq.enable = (uint32_t)strtoul(line + strlen("opt irq"), NULL, 0);
    return 1;
  }
  return 0;
}

/* with CTRL.EN: the diagnostic frame as BE on its mask, and the interrupt enables */
void tb_diag_enable(void) {
  if (dg.on) {
    tb_wb_write(KM_DIAG_PERIOD, dg.period);
    tb_wb_write(KM_DIAG_CTRL, KM_DIAG_CTRL_EN | ((uint32_t)dg.mask << KM_DIAG_CTRL_MASK_SHIFT));
  }
  if (iq.on) tb_wb_write(KM_IRQ_ENABLE, iq.enable);
}

static int is_diag(const uint8_t *b) {
  uint64_t src = 0;
  for (int i = 0; i < 6; i++)
    if (b[i] != 0xFF) return 0;
  for (int i = 6; i < 12; i++) src = src << 8 | b[i];
  return src == tb.cfg.station_mac && (uint32_t)(b[12] << 8 | b[13]) == KM_DIAG_ETHERTYPE;
}

/* the first 14 bytes of a transmit frame are on the pins */
void tb_diag_tx_head(int ch, const uint8_t *b) {
  if (dg.on && is_diag(b)) dg.started[ch]++;
}

static uint32_t be32(const uint8_t *p) {
  return (uint32_t)p[0] << 24 | (uint32_t)p[1] << 16 | (uint32_t)p[2] << 8 | p[3];
}

/* a whole transmit frame: 1 if it is a diagnostic frame, checked and counted here */
int tb_diag_tx(int ch, const kmm_frame_t *f, double sof) {
  if (f->len < 14 || !is_diag(f->b)) return 0;
  if (!dg.on) {
    tb_error("ch%d: diagnostic frame sent, DIAG_CTRL.EN never set", ch);
    return 1;
  }
  kmm_es_tx_done(&tb.es, ch, KMM_CLS_BE, -1, f->len);
  if (!(dg.mask >> ch & 1)) tb_error("ch%d: diagnostic frame outside its mask 0x%x", ch, dg.mask);
  int payload = tb.cfg.num_ch == 3 ? DIAG_PAYLOAD_FLIGHT : DIAG_PAYLOAD_BENCH;
  if (f->len != 14 + payload + 4 || !kmm_fcs_ok(f)) {
    tb_error("ch%d: diagnostic frame of %d bytes (FCS %s), expected %d", ch, f->len,
             kmm_fcs_ok(f) ? "good" : "bad", 14 + payload + 4);
    return 1;
  }
  const uint8_t *p = f->b + 14;
  uint64_t t = (uint64_t)be32(p + 16) << 32 | be32(p + 20);
  uint32_t ic = be32(p + 24);
  if (p[0] != 1 || p[6] != tb.cfg.num_ch || p[7] != 0)
    tb_error("ch%d: diagnostic frame format %u, NUM_CH %u, byte 7 %u", ch, p[0], p[6], p[7]);
  if ((double)t > sof || (double)t < sof - DIAG_SAMPLE_NS)
    tb_error("ch%d: diagnostic frame time %llu ns, its SOF at %.0f ns", ch,
             (unsigned long long)t, sof);
  uint32_t ic_dur = tb.cfg.ic_dur;
  double want = (double)dg.period * ic_dur;
  if (dg.ended[ch]) {
    double gap = sof - dg.last_sof[ch];
    if (gap < dg.interval_min) dg.interval_min = gap;
    if (gap > dg.interval_max) dg.interval_max = gap;
    // the frame waits for the line at most one maximum BE frame and its IFG
    double wait = (double)kmm_wire_ns(tb.es.cfg.rate[ch], KMM_MAX_FRAME) + 1000.0;
    if (gap < want - wait || gap > want + wait)
      tb_error("ch%d: diagnostic frames %.0f ns apart, period %.0f ns", ch, gap, want);
    if (ic - dg.last_ic[ch] != dg.period)
      tb_error("ch%d: diagnostic frames on integration cycles %u then %u, period %u", ch,
               dg.last_ic[ch], ic, dg.period);
  }
  // channel counters: never above the model's count, never falling
  static const int pc_of[4] = {KMM_PC_TX, KMM_PC_RX, KMM_PC_FCS_ERR, KMM_PC_NO_BUFFER};
  for (int c = 0; c < tb.cfg.num_ch; c++)
    for (int k = 0; k < 4; k++) {
      uint32_t v = be32(p + 28 + 16 * c + 4 * k);
      if ((uint64_t)v > tb.es.pc[c][pc_of[k]])
        tb_error("ch%d: diagnostic frame: channel %d %s = %u, the model has counted %llu", ch, c,
                 kmm_pc_name[pc_of[k]], v, (unsigned long long)tb.es.pc[c][pc_of[k]]);
      if (v < dg.last_ctr[ch][c][k])
        tb_error("ch%d: diagnostic frame: channel %d %s fell from %u to %u", ch, c,
                 kmm_pc_name[pc_of[k]], dg.last_ctr[ch][c][k], v);
      dg.last_ctr[ch][c][k] = v;
    }
  dg.last_sof[ch] = sof;
  dg.last_ic[ch] = ic;
  dg.ended[ch]++;
  return 1;
}

/* ---------------------------------------------------------------- interrupts */
/* frames that have started on the pins of every channel of the mask: DIAG_SENT waits for
 * every copy to be reported done, and a MAC is done only after the frame's start has left */
static uint64_t diag_left(void) {
  uint64_t n = UINT64_MAX;
  for (int ch = 0; ch < tb.cfg.num_ch; ch++)
    if (dg.mask >> ch & 1 && dg.started[ch] < n) n = dg.started[ch];
  return n == UINT64_MAX ? 0 : n;
}

/* irq_o as sampled on clk_wb */
void km_tb_irq(int level, double dut_ns) {
  if (!iq.on) {
    if (level && tb.phase >= TB_P_RUN) tb_error("irq_o high with IRQ_ENABLE never written");
    return;
  }
  iq.level = level;
  if (!level || tb.phase < TB_P_WAIT_EN || tb.phase >= TB_P_READBACK) return;
  iq.rises++;
  iq.rise_t = dut_ns;
  if (!iq.busy) {
    iq.busy = 1;
    tb_wb_read(KM_IRQ_STATUS, TB_RD_DIAG, RD_IRQ_RISE, 0);
  }
}

void tb_diag_read_done(const tb_wb_tag_t *t, uint32_t data) {
  if (t->a == RD_IRQ_END) {
    iq.final_status = data;
    return;
  }
  uint32_t mine = data & iq.enable;
  if (t->a == RD_IRQ_RISE && !mine)
    tb_error("irq_o rose but IRQ_STATUS 0x%02x has no bit of IRQ_ENABLE 0x%02x", data, iq.enable);
  if (data & ~0x7Fu) tb_error("IRQ_STATUS 0x%08x sets bits past COMMIT_DONE", data);
  if (!mine) {
    iq.busy = 0;
    return;
  }
  iq.seen |= mine;
  if (mine & KM_IRQ_DIAG_SENT) {
    iq.diag_sent++;
    if (iq.diag_sent > diag_left())
      tb_error("DIAG_SENT %llu raised with %llu diagnostic frames started on every channel",
               (unsigned long long)iq.diag_sent, (unsigned long long)diag_left());
  }
  tb_wb_write(KM_IRQ_STATUS, mine);  // W1C, then look again: a source may have fired meanwhile
  tb_wb_read(KM_IRQ_STATUS, TB_RD_DIAG, RD_IRQ_AGAIN, 0);
}

void tb_diag_readback(void) {
  if (iq.on) tb_wb_read(KM_IRQ_STATUS, TB_RD_DIAG, RD_IRQ_END, 0);
}

void tb_diag_final(void) {
  if (dg.on) {
    for (int ch = 0; ch < tb.cfg.num_ch; ch++) {
      if (!(dg.mask >> ch & 1)) continue;
      printf("tb: ch%d: %llu diagnostic frames\n", ch, (unsigned long long)dg.ended[ch]);
      if (dg.ended[ch] < 3) tb_error("ch%d: %llu diagnostic frames, at least 3 expected", ch,
                                     (unsigned long long)dg.ended[ch]);
    }
    if (dg.interval_max > 0.0)
      printf("tb: diagnostic frame interval %.0f .. %.0f ns, period %.0f ns\n", dg.interval_min,
             dg.interval_max, (double)dg.period * tb.cfg.ic_dur);
  }
  if (!iq.on) return;
  // the sources this case drives
  uint32_t want = 0;
  if (dg.on) want |= KM_IRQ_DIAG_SENT;
  if (tb.rx_seen[0] + tb.rx_seen[1] + tb.rx_seen[2]) want |= KM_IRQ_RX_AVAIL;
  if (tb.cfg.role != KMM_ROLE_FREE) want |= KM_IRQ_SYNC_CHANGE;
  for (int i = 0; i < tb.cm.ncommit; i++) {
    const tb_commit_t *m = &tb.cm.commit[i];
    if (!m->issued) continue;
    if (m->kind == TB_COMMIT_OK) want |= KM_IRQ_COMMIT_DONE;
    if (m->kind == TB_COMMIT_LATE) want |= KM_IRQ_COMMIT_LATE;
    if (m->kind == TB_COMMIT_CRC) want |= KM_IRQ_COMMIT_ERR;
  }
  printf("tb: irq_o rose %llu times; sources seen 0x%02x, enabled 0x%02x, driven 0x%02x, final "
         "IRQ_STATUS 0x%02x\n",
         (unsigned long long)iq.rises, iq.seen, iq.enable, want, iq.final_status);
  for (int b = 0; b < IRQ_SOURCES; b++) {
    uint32_t m = 1u << b;
    if (!(want & m)) {
      if ((iq.seen | iq.final_status) & m) tb_error("interrupt %s set, no such event", irq_name[b]);
    } else if (iq.enable & m) {
      if (!(iq.seen & m)) tb_error("interrupt %s enabled and driven, never raised irq_o", irq_name[b]);
    } else if (!(iq.final_status & m)) {
      tb_error("interrupt %s masked and driven, not set in IRQ_STATUS", irq_name[b]);
    }
  }
  if (iq.final_status & iq.enable)
    tb_error("IRQ_STATUS 0x%02x at the end: an enabled source was never cleared", iq.final_status);
  if (iq.level && !(iq.final_status & iq.enable))
    tb_error("irq_o high at the end with no enabled status bit");
  if (dg.on && (iq.enable & KM_IRQ_DIAG_SENT) && iq.diag_sent + 1 < diag_left())
    tb_error("DIAG_SENT seen %llu times for %llu diagnostic frames", (unsigned long long)iq.diag_sent,
             (unsigned long long)diag_left());
}

#ifdef __cplusplus
}
#endif
