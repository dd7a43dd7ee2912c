/* VL-table host accesses under traffic. opt vl_poll <reads in flight>: the shadow bank's VL words
 * written, rewritten and read back while frames run (JIT every other read), each answer equal to
 * the last write before its read. opt bank_flip <t>: a direct BANK flip, no commit. */
#include <stdlib.h>
#include <string.h>

#include "km_regs.h"
#include "km_tb.h"

#define VLP_WORDS 5
#define VLP_REWRITE_EVERY 16     /* reads between two rewrites of one VL's words */
#define VLP_FLIP_COPY_NS 40000   /* the active tables are copied to the shadow this far ahead */

/* read order inside one VL: the JIT word, owned by the receive side, every other read */
static const int read_seq[8] = {KM_VLW_JIT, KM_VLW_FLAGS, KM_VLW_JIT, KM_VLW_SIZE,
                                KM_VLW_JIT, KM_VLW_BAG,   KM_VLW_JIT, KM_VLW_SKEW};

/* bits the specification defines in each VL word (regs.rst, table windows) */
static const uint32_t word_mask[VLP_WORDS] = {
    KM_VL_ID_MASK | KM_VLF_VALID | KM_VLF_TX_EN | KM_VLF_RX_EN | KM_VLF_CLS_MASK |
        KM_VLF_DELIVER_ALL | KM_VLF_INTEGRITY | KM_VLF_PRIO_MASK | KM_VLF_MASK_MASK,
    KM_VLS_MFS_MASK | KM_VLS_RC_DEPTH_MASK | KM_VLS_MCFL_MASK, 0xFFFFFFFFu, 0xFFFFFFFFu,
    0xFFFFFFFFu};

static struct {
  int on;                        /* reads in flight */
  uint64_t from, to;             /* t_rel window of the accesses; to 0: end of stimulus */
  uint64_t flip_at;              /* opt bank_flip, 0 none */
  int flip_state;                /* 0 waiting, 1 shadow copied, 2 flipped, 3 cycles back */
  int started, out, pos, nvl, rewrite_vl, since_rewrite;
  int vl[KMM_MAX_VL];            /* VLs polled: valid in the configuration */
  uint32_t want[KMM_MAX_VL][VLP_WORDS];
  uint32_t gen;
  uint64_t reads, jit_reads, writes;
} vp;

int tb_vlpoll_opt(const char *name, uint64_t v) {
  if (!strcmp(name, "vl_poll")) vp.on = (int)v;
  else if (!strcmp(name, "vl_poll_from")) vp.from = v;
  else if (!strcmp(name, "vl_poll_to")) vp.to = v;
  else if (!strcmp(name, "bank_flip")) vp.flip_at = v;
  else return 0;
  return 1;
}

/* the shadow words of VL v for generation g: the configuration's fields, moved by g, so that a
 * read that returned an older write or the active bank's word is seen */
static void shadow_words(const kmm_vl_t *e, int v, uint32_t g, uint32_t w[VLP_WORDS]) {
  kmm_vl_t x = *e;
  x.vl_id = (uint16_t)(e->vl_id ^ (g << 12));
  w[KM_VLW_FLAGS] = tb_vl_flags(&x);
  w[KM_VLW_SIZE] = (((uint32_t)e->mfs + g) & KM_VLS_MFS_MASK) |
                   ((((uint32_t)e->rc_depth + g) << KM_VLS_RC_DEPTH_SHIFT) & KM_VLS_RC_DEPTH_MASK) |
                   ((((uint32_t)e->mcfl + g) << KM_VLS_MCFL_SHIFT) & KM_VLS_MCFL_MASK);
  w[KM_VLW_BAG] = e->bag + 16u * g + (uint32_t)v;
  w[KM_VLW_JIT] = e->jitter_tol + 8u * g + (uint32_t)v + 1u;
  w[KM_VLW_SKEW] = e->skew_max + 4u * g + (uint32_t)v;
}

static void write_vl(int v, uint32_t g) {
  uint32_t w[VLP_WORDS];
  shadow_words(&tb.es.cfg.vl[v], v, g, w);
  for (int k = 0; k < VLP_WORDS; k++) {
    tb_wb_write(KM_VL_ADDR(v, k), w[k]);
    vp.want[v][k] = w[k] & word_mask[k];
    vp.writes++;
  }
}

/* every table of the model's active configuration into the shadow bank, so that a direct flip
 * leaves the tables the model judges by */
static void copy_active_to_shadow(void) {
  static const uint32_t rate_code[KMM_NUM_RATE] = {KM_RATE_10G, KM_RATE_1G, KM_RATE_100M};
  const kmm_cfg_t *c = &tb.es.cfg;
  for (int v = 0; v < c->num_vl; v++) {
    const kmm_vl_t *e = &c->vl[v];
    tb_wb_write(KM_VL_ADDR(v, KM_VLW_FLAGS), e->valid ? tb_vl_flags(e) : 0);
    if (!e->valid) continue;
    tb_wb_write(KM_VL_ADDR(v, KM_VLW_SIZE),
                ((uint32_t)e->mfs & KM_VLS_MFS_MASK) |
                    (((uint32_t)e->rc_depth << KM_VLS_RC_DEPTH_SHIFT) & KM_VLS_RC_DEPTH_MASK) |
                    (((uint32_t)e->mcfl << KM_VLS_MCFL_SHIFT) & KM_VLS_MCFL_MASK));
    tb_wb_write(KM_VL_ADDR(v, KM_VLW_BAG), e->bag);
    tb_wb_write(KM_VL_ADDR(v, KM_VLW_JIT), e->jitter_tol);
    tb_wb_write(KM_VL_ADDR(v, KM_VLW_SKEW), e->skew_max);
  }
  uint32_t rate = 0;
  for (int ch = 0; ch < c->num_ch; ch++) {
    tb_disp_write(c, ch, 0, NULL);
    tb_wb_write(KM_DISP_COUNT(ch), (uint32_t)c->disp_n[ch]);
    for (int i = 0; i < c->acc_n[ch]; i++) {
      tb_wb_write(KM_ACC_ENTRY(ch, i, 0), c->acc[ch][i].open);
      tb_wb_write(KM_ACC_ENTRY(ch, i, 1), c->acc[ch][i].close);
      tb_wb_write(KM_ACC_ENTRY(ch, i, 2), (uint32_t)c->acc[ch][i].vl);
    }
    tb_wb_write(KM_ACC_COUNT(ch), (uint32_t)c->acc_n[ch]);
    rate |= (rate_code[c->rate[ch]] << KM_RATE_SHIFT(ch)) & KM_RATE_MASK(ch);
  }
  tb_wb_write(KM_RATE, rate);
  printf("tb: active tables copied to the shadow bank at %.0f ns for the BANK flip\n", tb.now_dut);
}

/* BANK flip: disabled for the write only, no commit; every swap so far was a commit's */
static void flip(void) {
  int active = 1 ^ (tb.cm.swaps & 1);  // tb_program leaves bank 1 active
  uint32_t ctrl = KM_CTRL_EN | (tb.cfg.be_promisc ? KM_CTRL_BE_PROMISC : 0);
  tb_wb_write(KM_CTRL, 0);
  tb_wb_write(KM_BANK, active ? 0 : KM_BANK_SEL);
  tb_wb_write(KM_CTRL, ctrl);
  if (tb.cm.ncommit)  // the last commit's final status read sees the flipped bank active
    tb.cm.commit[tb.cm.ncommit - 1].exp_active ^= 1;
  printf("tb: BANK flip to bank %d at %.0f ns (local)\n", active ^ 1, tb.now_dut);
}

static void issue_read(void) {
  int v = vp.vl[(vp.pos / 8) % vp.nvl];
  int w = read_seq[vp.pos % 8];
  vp.pos++;
  vp.out++;
  vp.reads++;
  if (w == KM_VLW_JIT) vp.jit_reads++;
  // the expected word travels with the request: a later rewrite does not change it
  tb_wb_read(KM_VL_ADDR(v, w), TB_RD_VLPOLL, v * 8 + w, (int)vp.want[v][w]);
}

/* cc: the cycle counters after a re-enable restart from a new origin */
void tb_vlpoll_tick(int cc_valid, int cc_num, long long cc_start) {
  if (tb.phase != TB_P_RUN) return;
  double rel = tb.now_dut - (double)tb.t0;
  if (vp.flip_at) {
    if (vp.flip_state == 0 && rel >= (double)vp.flip_at - VLP_FLIP_COPY_NS) {
      copy_active_to_shadow();
      vp.flip_state = 1;
    } else if (vp.flip_state == 1 && rel >= (double)vp.flip_at && tb.wb_out == 0) {
      flip();
      vp.flip_state = 2;
    } else if (vp.flip_state == 2 && tb.wb_out == 0 && cc_valid) {
      uint64_t dur = (uint64_t)tb.cfg.ic_dur << tb.cfg.cc_log2;
      tb.es.cc_origin = (uint64_t)cc_start - (uint64_t)(uint32_t)cc_num * dur;
      vp.flip_state = 3;
      printf("tb: cycles restarted after the flip, cycle %d at %lld ns\n", cc_num, cc_start);
    }
  }
  if (!vp.on || rel < (double)vp.from || (vp.to && rel >= (double)vp.to)) return;
  if (vp.flip_at && vp.flip_state < 3) return;  // the shadow is the other bank until the flip
  if (!vp.started) {
    vp.started = 1;
    for (int v = 0; v < tb.cfg.num_vl; v++)
      if (tb.es.cfg.vl[v].valid) vp.vl[vp.nvl++] = v;
    if (!vp.nvl) {
      tb_error("vl_poll: no valid VL to read");
      return;
    }
    for (int i = 0; i < vp.nvl; i++) write_vl(vp.vl[i], 0);
    printf("tb: VL poll from %.0f ns: %d VLs written in the shadow bank, %d reads in flight\n",
           tb.now_dut, vp.nvl, vp.on);
  }
  while (vp.out < vp.on) {
    issue_read();
    if (++vp.since_rewrite >= VLP_REWRITE_EVERY) {  // a write between reads, under traffic
      vp.since_rewrite = 0;
      int v = vp.vl[vp.rewrite_vl++ % vp.nvl];
      write_vl(v, ++vp.gen);
    }
  }
}

void tb_vlpoll_read_done(const tb_wb_tag_t *t, uint32_t data, int err) {
  vp.out--;
  if (err) {
    tb_error("vl_poll: VL word read %d answered ERR", t->a);
    return;
  }
  int v = t->a / 8, w = t->a % 8;
  uint32_t want = (uint32_t)t->b;
  if ((data & word_mask[w]) != want)
    tb_error("vl_poll: VL %d word %d reads 0x%08x, last written 0x%08x (defined bits 0x%08x)", v,
             w, data, want, word_mask[w]);
}

void tb_vlpoll_final(void) {
  if (vp.flip_at && vp.flip_state < 3) tb_error("bank_flip: the flip did not complete");
  if (!vp.on) return;
  printf("tb: VL poll: %llu reads (%llu JIT), %llu shadow writes\n", (unsigned long long)vp.reads,
         (unsigned long long)vp.jit_reads, (unsigned long long)vp.writes);
  if (!vp.reads) tb_error("vl_poll: no VL word read under traffic");
}
