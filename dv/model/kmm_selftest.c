/* Reference-model self-test: known cases worked by hand from the specification, called over DPI
 * from kmm_selftest_tb.sv. Also writes a pcap for the tshark decode check. */
#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "../tb/km_tb_pcap.h"
#include "kmm.h"

static int errors;
static int checks;

#define CHECK(cond, ...)                        \
  do {                                          \
    checks++;                                   \
    if (!(cond)) {                              \
      errors++;                                 \
      printf("%%Error: selftest %s:%d: ", __FILE__, __LINE__); \
      printf(__VA_ARGS__);                      \
      printf("\n");                             \
    }                                           \
  } while (0)

#define CT 0x03000000u
#define NUM_VL 64

static kmm_es_t es;
static kmm_cfg_t cfg;

static void vl_frame(kmm_frame_t *f, uint16_t vl_id, int len, int fill) {
  memset(f, 0, sizeof(*f));
  kmm_put_mac(f->b, (uint64_t)CT << 16 | vl_id);
  kmm_put_mac(f->b + 6, 0x02000000BEEFull);
  f->b[12] = 0x88;
  f->b[13] = 0xB6;
  for (int i = 14; i < len; i++) f->b[i] = (uint8_t)(fill + i);
  f->len = len;
}

/* a frame as a peer sends it: padded, SN, FCS */
static void peer_frame(kmm_frame_t *f, uint16_t vl_id, int sn) {
  vl_frame(f, vl_id, 59, sn);
  f->b[f->len++] = (uint8_t)sn;
  kmm_fcs_append(f);
}

static void set_vl(int idx, uint16_t id, int cls, int mask) {
  kmm_vl_t *v = &cfg.vl[idx];
  memset(v, 0, sizeof(*v));
  v->valid = v->tx_en = v->rx_en = 1;
  v->cls = cls;
  v->mask = mask;
  v->vl_id = id;
  v->mfs = 1518;
  v->mcfl = 2;
  v->bag = 1000;
  v->jitter_tol = 100;
  v->skew_max = 5000;
  v->integrity = 1;
  v->rc_depth = 8;
}

static void setup(void) {
  kmm_cfg_default(&cfg, 2, NUM_VL, 32, 32, 16384);
  cfg.en = 1;
  cfg.ch_en = 3;
  cfg.ic_dur = 10000;
  cfg.cc_log2 = 1;  // 20 us communication cycle
  set_vl(1, 0x0101, KMM_CLS_TT, 3);
  set_vl(2, 0x0202, KMM_CLS_RC, 3);
  set_vl(3, 0x0303, KMM_CLS_RC, 3);
  cfg.vl[3].deliver_all = 1;
  set_vl(4, 0x0404, KMM_CLS_TT, 1);
  cfg.vl[4].mfs = 100;
  cfg.disp[0][0] = (kmm_disp_t){.offset = 5000, .vl = 1, .mode = KMM_TTM_RESERVE};
  cfg.disp[0][1] = (kmm_disp_t){.offset = 15000, .vl = 4, .mode = KMM_TTM_RESERVE};
  cfg.disp_n[0] = 2;
  cfg.disp[1][0] = (kmm_disp_t){.offset = 6000, .vl = 1, .mode = KMM_TTM_SHUFFLE};
  cfg.disp_n[1] = 1;
  cfg.acc[0][0] = (kmm_acc_t){.open = 2000, .close = 3000, .vl = 1};
  cfg.acc_n[0] = 1;
  cfg.acc[1][0] = (kmm_acc_t){.open = 2000, .close = 3000, .vl = 1};
  cfg.acc_n[1] = 1;
  kmm_es_init(&es, &cfg);
  es.cc_known = 1;
  es.cc_origin = 0;
}

static void test_frame_helpers(void) {
  CHECK(kmm_crc32((const uint8_t *)"123456789", 9) == 0xCBF43926u, "CRC-32 check value");
  kmm_frame_t f;
  peer_frame(&f, 0x0101, 7);
  CHECK(f.len == 64 && kmm_fcs_ok(&f), "peer frame 64 bytes with good FCS");
  f.b[20] ^= 1;
  CHECK(!kmm_fcs_ok(&f), "corrupt byte detected by FCS");
  CHECK(kmm_sn_next(255) == 1 && kmm_sn_next(0) == 1 && kmm_sn_next(9) == 10, "SN sequence");
  CHECK(kmm_sn_dist(255, 1) == 1 && kmm_sn_dist(254, 2) == 3 && kmm_sn_dist(0, 5) == 5,
        "SN distance across the wrap");
  CHECK(kmm_sn_dist(5, 5) == 0 && kmm_sn_dist(5, 0) == -1, "SN distance same and zero");
  CHECK(kmm_wire_ns(KMM_RATE_10G, 64) == 68 && kmm_wire_ns(KMM_RATE_1G, 64) == 672 &&
            kmm_wire_ns(KMM_RATE_100M, 1518) == 123040,
        "wire time of preamble + frame + IFG");
}

static void test_host_tx(void) {
  setup();
  kmm_frame_t f;
  vl_frame(&f, 0x0101, 40, 0);
  CHECK(kmm_es_host_tx(&es, KMM_CLS_TT, 1, &f, 100) == KMM_TX_OK, "TT frame admitted");
  CHECK(kmm_es_host_tx(&es, KMM_CLS_TT, 1, &f, 200) == KMM_TX_OK, "second TT frame admitted");
  CHECK(es.ring[0][1].n == 2 && es.ring[1][1].n == 2, "replicated into both channel rings");
  CHECK(es.ring[0][1].f[0].len == 64 && es.ring[0][1].f[0].b[59] == 0 &&
            es.ring[0][1].f[1].b[59] == 1,
        "padded to 59, SN 0 then 1, FCS: 64 bytes");
  CHECK(kmm_fcs_ok(&es.ring[0][1].f[0]), "host frame FCS");
  CHECK(kmm_es_host_tx(&es, KMM_CLS_TT, 1, &f, 300) == KMM_TX_OK, "third frame admitted");
  CHECK(es.pc[0][KMM_PC_Q_DROP] == 1 && es.pc[1][KMM_PC_Q_DROP] == 1,
        "full TT ring drops the replica per channel");
  CHECK(kmm_es_host_tx(&es, KMM_CLS_RC, 1, &f, 300) == KMM_TX_BAD_CLASS, "class mismatch");
  vl_frame(&f, 0x0102, 40, 0);
  CHECK(kmm_es_host_tx(&es, KMM_CLS_TT, 1, &f, 300) == KMM_TX_BAD_DEST, "dest not CT || VL ID");
  vl_frame(&f, 0x0404, 96, 0);
  CHECK(kmm_es_host_tx(&es, KMM_CLS_TT, 4, &f, 300) == KMM_TX_MFS,
        "96 + SN + FCS = 101 > MFS 100");
  vl_frame(&f, 0x0404, 95, 0);
  CHECK(kmm_es_host_tx(&es, KMM_CLS_TT, 4, &f, 300) == KMM_TX_OK, "95 + 5 = MFS 100 admitted");
  vl_frame(&f, 0x0101, 40, 0);
  f.b[12] = 0x89;
  f.b[13] = 0x1D;
  CHECK(kmm_es_host_tx(&es, KMM_CLS_TT, 1, &f, 300) == KMM_TX_PCF_ETH, "Ethertype 0x891D refused");
  CHECK(es.vc[1][KMM_VC_TX_DROP] == 3 && es.vc[4][KMM_VC_TX_DROP] == 1, "tx_drop counted per VL");
  // BE: PCF destination refused, channel mask, MAC pad
  vl_frame(&f, 0xFFFF, 40, 0);
  CHECK(kmm_es_host_tx(&es, KMM_CLS_BE, 3, &f, 300) == KMM_TX_BAD_DEST, "BE to PCF dest refused");
  vl_frame(&f, 0x0000, 30, 0);
  kmm_put_mac(f.b, 0x020000000002ull);
  CHECK(kmm_es_host_tx(&es, KMM_CLS_BE, 2, &f, 300) == KMM_TX_OK, "BE admitted");
  CHECK(es.be_exp[0].n == 0 && es.be_exp[1].n == 1 && es.be_exp[1].head->f.len == 64,
        "BE on channel 1 only, padded to 60 + FCS");
  kmm_es_free(&es);
}

static void test_tt_dispatch(void) {
  setup();
  kmm_frame_t f;
  vl_frame(&f, 0x0101, 59, 0);
  kmm_es_host_tx(&es, KMM_CLS_TT, 1, &f, 1000);   // before 5000 - LEAD: goes in cycle 0
  kmm_es_host_tx(&es, KMM_CLS_TT, 1, &f, 4000);   // after ch0's stage at 3000, before ch1's 4000
  kmm_es_advance(&es, 60000);
  kmm_txq_t *q0 = &es.tt_exp[0], *q1 = &es.tt_exp[1];
  CHECK(q0->n == 2 && q0->head->t_min == 5000 && q0->head->next->t_min == 25000,
        "ch0 dispatches at 5000 and 25000 (n=%d)", q0->n);
  CHECK(q1->n == 2 && q1->head->t_min == 6000 && q1->head->next->t_min == 26000,
        "ch1 dispatches at 6000 and 26000 (n=%d)", q1->n);
  CHECK(q0->head->sn == 0 && q0->head->next->sn == 1, "oldest first");
  // slots: ch0 VL1 at 5000, 25000, 45000 (3 by 60000 + lead) and VL4 at 15000, 35000, 55000
  CHECK(es.pc[0][KMM_PC_TT_EMPTY] == 4, "ch0 empty slots counted (%llu)",
        (unsigned long long)es.pc[0][KMM_PC_TT_EMPTY]);
  CHECK(es.pc[1][KMM_PC_TT_EMPTY] == 1, "ch1 empty slots counted (%llu)",
        (unsigned long long)es.pc[1][KMM_PC_TT_EMPTY]);
  kmm_es_free(&es);
}

/* A commit moves VL 1 from both channels to ch1 and turns VL 4 (ch0) into RC on ch1: a frame
 * staged on ch1 only leaves its ch0 copy flushed; unstarted frames follow the new bank. */
static void test_tt_move(void) {
  setup();
  kmm_cfg_t nb = cfg;
  nb.disp_n[0] = 0;  // ch0 no longer dispatches VL 1 or VL 4
  nb.vl[1].mask = 2;
  nb.vl[4].cls = KMM_CLS_RC;
  nb.vl[4].mask = 2;
  nb.vl[4].prio = 1;
  kmm_frame_t f;
  vl_frame(&f, 0x0101, 70, 1);
  kmm_es_host_tx(&es, KMM_CLS_TT, 1, &f, 3500);  // after ch0's stage (3000), before ch1's (4000)
  vl_frame(&f, 0x0101, 80, 2);
  kmm_es_host_tx(&es, KMM_CLS_TT, 1, &f, 5500);  // after both stages: not started
  vl_frame(&f, 0x0404, 90, 3);
  kmm_es_host_tx(&es, KMM_CLS_TT, 4, &f, 16000);  // after VL 4's dispatch at 15000
  kmm_es_commit(&es, &nb, 1);
  kmm_es_advance(&es, 30000);
  kmm_txq_t *q0 = &es.tt_exp[0], *q1 = &es.tt_exp[1];
  CHECK(q0->n == 0, "nothing dispatched on ch0 (n=%d)", q0->n);
  CHECK(q1->n == 2 && q1->head->t_min == 6000 && q1->head->id == 1 &&
            q1->head->next->t_min == 26000 && q1->head->next->id == 2,
        "ch1: the started frame at 6000, the moved one at its first new dispatch 26000");
  CHECK(es.pc[0][KMM_PC_TT_FLUSH] == 1 && es.pc[1][KMM_PC_TT_FLUSH] == 0,
        "the started frame's ch0 copy flushed (%llu, %llu)",
        (unsigned long long)es.pc[0][KMM_PC_TT_FLUSH],
        (unsigned long long)es.pc[1][KMM_PC_TT_FLUSH]);
  CHECK(es.rc_exp[1][4].n == 1 && es.rc_exp[1][4].head->t_min == 20000 &&
            es.rc_exp[1][4].head->id == 3 && es.rc_exp[0][4].n == 0,
        "VL 4's frame released as RC on ch1 at the boundary");
  CHECK(es.pc[0][KMM_PC_TT_EMPTY] == 2 && es.pc[1][KMM_PC_TT_EMPTY] == 0,
        "empty slots: ch0 VL 1 at 5000 and VL 4 at 15000 (%llu, %llu)",
        (unsigned long long)es.pc[0][KMM_PC_TT_EMPTY],
        (unsigned long long)es.pc[1][KMM_PC_TT_EMPTY]);
  kmm_es_free(&es);
}

static void test_rc_elig(void) {
  setup();
  kmm_frame_t f;
  vl_frame(&f, 0x0202, 100, 0);
  for (int i = 0; i < 3; i++) kmm_es_host_tx(&es, KMM_CLS_RC, 2, &f, 10);
  kmm_es_host_tx(&es, KMM_CLS_RC, 2, &f, 9000);
  kmm_txexp_t *e = es.rc_exp[1][2].head;
  uint64_t want[4] = {10, 1010, 2010, 9000};
  for (int i = 0; i < 4; i++, e = e ? e->next : NULL)
    CHECK(e && e->t_min == want[i], "RC eligibility %d = max(prev + BAG, arrival) = %llu", i,
          (unsigned long long)want[i]);
  kmm_es_free(&es);
}

static int rx(int ch, kmm_frame_t *f, uint64_t t) { return kmm_es_rx(&es, ch, 0, f, t, 0); }

static void test_rx_mac_checks(void) {
  setup();
  kmm_frame_t f;
  peer_frame(&f, 0x0202, 0);
  f.b[30] ^= 0x40;
  CHECK(rx(0, &f, 100) == KMM_RX_FCS, "FCS error");
  vl_frame(&f, 0x0202, 56, 0);
  kmm_fcs_append(&f);
  CHECK(rx(0, &f, 200) == KMM_RX_RUNT, "60-byte frame is a runt");
  vl_frame(&f, 0x0202, 1519, 0);
  kmm_fcs_append(&f);
  CHECK(rx(0, &f, 300) == KMM_RX_OVERSIZE, "1523-byte frame is oversize");
  peer_frame(&f, 0x0202, 0);
  CHECK(kmm_es_rx(&es, 0, 0, &f, 400, 1) == KMM_RX_PHY, "PHY error");
  memset(&f, 0, sizeof(f));
  kmm_put_mac(f.b, 0x0180C2000001ull);
  f.b[12] = 0x88;
  f.b[13] = 0x08;
  f.b[15] = 1;
  f.b[17] = 10;
  f.len = 60;
  kmm_fcs_append(&f);
  CHECK(rx(1, &f, 500) == KMM_RX_PAUSE, "PAUSE consumed");
  peer_frame(&f, 0x0505, 0);
  CHECK(rx(1, &f, 600) == KMM_RX_UNKNOWN_VL, "VL 0x0505 not configured");
  peer_frame(&f, 0x4002, 0);  // index 2, tag mismatch
  CHECK(rx(1, &f, 700) == KMM_RX_UNKNOWN_VL, "same index, other VL ID");
  memset(&f, 0, sizeof(f));
  kmm_put_mac(f.b, 0x020000000099ull);
  f.len = 60;
  kmm_fcs_append(&f);
  CHECK(rx(1, &f, 800) == KMM_RX_ADDR, "BE to another station");
  kmm_put_mac(f.b, cfg.station_mac);
  f.len = 60;
  kmm_fcs_append(&f);
  CHECK(rx(1, &f, 900) == KMM_RX_DELIVER, "BE to the station");
  CHECK(es.rx_exp[KMM_CLS_BE].n == 1 && es.rx_exp[KMM_CLS_BE].head->f.len == 60, "BE delivered, FCS stripped");
  CHECK(es.pc[0][KMM_PC_FCS_ERR] == 1 && es.pc[0][KMM_PC_RUNT] == 1 &&
            es.pc[0][KMM_PC_OVERSIZE] == 1 && es.pc[0][KMM_PC_PHY_ERR] == 1 &&
            es.pc[1][KMM_PC_PAUSE_RX] == 1 && es.pc[1][KMM_PC_UNKNOWN_VL] == 2 &&
            es.pc[1][KMM_PC_ADDR_DROP] == 1 && es.pc[0][KMM_PC_RX] == 4 && es.pc[1][KMM_PC_RX] == 5,
        "port counters");
  vl_frame(&f, 0x0404, 200, 0);
  f.b[f.len++] = 0;
  kmm_fcs_append(&f);
  CHECK(rx(0, &f, 2500) == KMM_RX_MFS && es.vc[4][KMM_VC_MFS_DROP] == 1, "MFS drop");
  kmm_es_free(&es);
}

static void test_rx_tt_windows(void) {
  setup();
  cfg.vl[1].skew_max = 50000;  // copies one cycle apart stay redundant
  es.cfg = cfg;
  kmm_frame_t f;
  peer_frame(&f, 0x0101, 0);
  CHECK(rx(0, &f, 1999) == KMM_RX_TT_WINDOW, "before the window opens");
  CHECK(rx(0, &f, 2500) == KMM_RX_DELIVER, "inside the window");
  peer_frame(&f, 0x0101, 1);
  CHECK(rx(0, &f, 2600) == KMM_RX_TT_WINDOW, "window closed by the accepted frame [R6]");
  CHECK(rx(1, &f, 2600) == KMM_RX_DELIVER, "first copy of SN 1 on ch1 wins");
  // the refused copy set ch0's PSN to 1, so a repeat of SN 1 fails integrity
  CHECK(rx(0, &f, 22500) == KMM_RX_INTEGRITY, "ch0 repeat of the SN its refused frame set");
  peer_frame(&f, 0x0101, 2);
  CHECK(rx(1, &f, 23100) == KMM_RX_TT_WINDOW, "after close");
  CHECK(es.vc[1][KMM_VC_TT_DROP] == 3 && es.vc[1][KMM_VC_TT_RX] == 2 &&
            es.vc[1][KMM_VC_INTEGRITY] == 1 && es.vc[1][KMM_VC_RX_OK] == 2,
        "TT counters");
  kmm_es_free(&es);
}

static void test_rx_babbler(void) {
  setup();
  kmm_frame_t f;
  // BAG 1000, JITTER_TOL 100: GCRA accept if t >= TAT - 100
  uint64_t t[6] = {0, 1000, 1950, 2900, 2910, 4000};
  int want[6] = {KMM_RX_DELIVER, KMM_RX_DELIVER, KMM_RX_DELIVER, KMM_RX_DELIVER, KMM_RX_BAG,
                 KMM_RX_DELIVER};
  for (int i = 0, sn = 0; i < 6; i++) {
    peer_frame(&f, 0x0202, sn);
    int v = rx(0, &f, 10000 + t[i]);
    CHECK(v == want[i], "babbler frame %d at +%llu: %s, want %s", i, (unsigned long long)t[i],
          kmm_rx_name[v], kmm_rx_name[want[i]]);
    sn = kmm_sn_next(sn);  // the sender numbers every frame; a refused one resynchronizes PSN
  }
  CHECK(es.vc[2][KMM_VC_BAG_VIOL] == 1, "one BAG violation");
  kmm_es_free(&es);
}

/* BAG 128 us -> 1 us at a commit, JITTER_TOL 0.5 us: the last old frame 1 us before the
 * boundary, then one every 1 us; the base time takes the new BAG at once. Back to 128 us: the old
 * 1 us set passes during TRANSITION only. */
static void test_rx_bag_commit(void) {
  setup();
  cfg.vl[2].bag = 128000;
  cfg.vl[2].jitter_tol = 500;
  cfg.vl[2].integrity = 0;
  es.cfg = cfg;
  es.transition = 10000;
  kmm_cfg_t fast = cfg;
  fast.vl[2].bag = 1000;
  kmm_frame_t f;
  uint64_t boundary = 20 * 20000;
  int sn = 0, bad = 0;
  for (int i = 2; i >= 0; i--, sn = kmm_sn_next(sn)) {
    peer_frame(&f, 0x0202, sn);
    bad += rx(0, &f, boundary - 1000 - (uint64_t)i * 128000) != KMM_RX_DELIVER;
  }
  kmm_es_commit(&es, &fast, 20);
  for (int i = 1; i <= 130; i++, sn = kmm_sn_next(sn)) {
    peer_frame(&f, 0x0202, sn);
    bad += rx(0, &f, boundary + (uint64_t)i * 1000) != KMM_RX_DELIVER;
  }
  CHECK(bad == 0 && es.vc[2][KMM_VC_BAG_VIOL] == 0,
        "BAG 128 us -> 1 us: every frame at the new rate passes (%d refused)", bad);
  kmm_es_commit(&es, &cfg, 30);
  boundary = 30 * 20000;
  int pass_trans = 0, pass_after = 0;
  for (int i = 1; i <= 20; i++, sn = kmm_sn_next(sn)) {
    uint64_t t = boundary + (uint64_t)i * 1000;
    peer_frame(&f, 0x0202, sn);
    int v = rx(0, &f, t);
    if (t < boundary + 10000) pass_trans += v == KMM_RX_DELIVER;
    else pass_after += v == KMM_RX_DELIVER;
  }
  CHECK(pass_trans == 9 && pass_after == 0,
        "1 us -> 128 us: the old set passes in TRANSITION only (%d, %d)", pass_trans, pass_after);
  kmm_es_free(&es);
}

static void test_rx_sn_wrap(void) {
  setup();
  cfg.vl[2].bag = 0;
  cfg.vl[2].jitter_tol = 0;
  es.cfg = cfg;
  kmm_frame_t f;
  // SN 253, 254, 255, 1, 2 on both channels; 255 lost on ch1 only
  int sns[5] = {253, 254, 255, 1, 2};
  uint64_t t = 100000;
  int delivered = 0, redundant = 0, integ = 0;
  for (int i = 0; i < 5; i++, t += 1000) {
    peer_frame(&f, 0x0202, sns[i]);
    int v0 = rx(0, &f, t);
    int v1 = sns[i] == 255 ? -1 : rx(1, &f, t + 10);
    delivered += (v0 == KMM_RX_DELIVER) + (v1 == KMM_RX_DELIVER);
    redundant += (v0 == KMM_RX_REDUNDANT) + (v1 == KMM_RX_REDUNDANT);
    integ += (v0 == KMM_RX_INTEGRITY) + (v1 == KMM_RX_INTEGRITY);
  }
  CHECK(delivered == 5 && redundant == 4 && integ == 0,
        "wrap with a loss on one channel: 5 delivered, 4 redundant (%d %d %d)", delivered,
        redundant, integ);
  peer_frame(&f, 0x0202, 5);
  CHECK(rx(1, &f, t) == KMM_RX_DELIVER, "2 -> 5 is within PSN+1..PSN+1+MCFL");
  // a jump beyond MCFL (2) on ch1: 5 -> 9 skips 3 frames; the refused 9 becomes PSN
  peer_frame(&f, 0x0202, 9);
  CHECK(rx(1, &f, t + 5) == KMM_RX_INTEGRITY, "SN jump past MCFL fails integrity");
  peer_frame(&f, 0x0202, 10);
  CHECK(rx(1, &f, t + 10) == KMM_RX_DELIVER, "the SN after the refused one: resynchronized");
  peer_frame(&f, 0x0202, 0);
  CHECK(rx(0, &f, t + 20) == KMM_RX_DELIVER, "SN 0: sender restart is new");
  CHECK(rx(1, &f, t + 30) == KMM_RX_REDUNDANT, "second 0 within SKEW_MAX is redundant");
  peer_frame(&f, 0x0303, 9);
  CHECK(rx(0, &f, t) == KMM_RX_DELIVER && rx(1, &f, t + 5) == KMM_RX_DELIVER,
        "deliver-all passes every copy");
  CHECK(es.rx_exp[KMM_CLS_RC].tail->ch == 1, "copy carries its channel");
  kmm_es_free(&es);
}

static void test_pcf(void) {
  setup();
  cfg.sync_domain = 5;
  es.cfg = cfg;
  kmm_pcf_t p = {.ic = 0x01020304, .membership = 0x80000001u, .prio = 7, .domain = 5,
                 .type = KMM_PCF_IN, .tc = 1000ull << 16};
  kmm_frame_t f;
  kmm_pcf_build(&f, CT, 0xFFFF, 0x020000000077ull, &p);
  CHECK(f.len == 64 && kmm_fcs_ok(&f) && kmm_ethertype(&f) == 0x891D, "PCF shape");
  CHECK(f.b[14] == 1 && f.b[17] == 4 && f.b[18] == 0x80 && f.b[22] == 7 && f.b[23] == 5 &&
            f.b[24] == 1 && f.b[34] == 0x03 && f.b[35] == 0xE8,
        "PCF field layout, network order");
  kmm_pcf_t q;
  CHECK(kmm_pcf_accept(&cfg, &f, &q) && q.ic == p.ic && q.membership == p.membership &&
            q.tc == p.tc,
        "PCF round trip");
  CHECK(rx(0, &f, 100) == KMM_RX_PCF, "PCF accepted");
  p.domain = 6;
  kmm_pcf_build(&f, CT, 0xFFFF, 0x020000000077ull, &p);
  CHECK(rx(0, &f, 200) == KMM_RX_PCF_DROP, "other domain refused [S10]");
  p.domain = 5;
  p.type = 4;
  kmm_pcf_build(&f, CT, 0xFFFF, 0x020000000077ull, &p);
  CHECK(rx(0, &f, 300) == KMM_RX_PCF_DROP, "invalid type refused");
  p.type = KMM_PCF_CS;
  p.tc = (uint64_t)(cfg.max_tx_delay + 1) << 16;
  kmm_pcf_build(&f, CT, 0xFFFF, 0x020000000077ull, &p);
  CHECK(rx(0, &f, 400) == KMM_RX_PCF_DROP, "tc > MAX_TX_DELAY refused");
  CHECK(es.pc[0][KMM_PC_PCF_RX] == 1 && es.pc[0][KMM_PC_PCF_DROP] == 3, "PCF counters");
  // permanence: rx + MAX_TX_DELAY - (tc + wire + rx_delay)
  cfg.wire_delay[1] = 30;
  cfg.rx_delay[1][KMM_RATE_1G] = 20;
  int64_t pp = kmm_permanence_x16(&cfg, 1, KMM_RATE_1G, 50000, 1000ull << 16);
  CHECK(pp == ((int64_t)(50000 + 10000 - 1050) << 16), "permanence point");
  kmm_es_free(&es);
}

/* Two SMs send IN at global 1000 (A) and 1100 (B); A crosses two slow switches, B one fast
 * switch, so B arrives first. The permanence points restore A before B. */
static void test_permanence_order(void) {
  kmm_net_t net;
  kmm_net_init(&net, 2, CT, 0xFFFF, 5);
  net.rate[0] = KMM_RATE_1G;
  kmm_cfg_default(&cfg, 2, NUM_VL, 32, 32, 16384);
  cfg.max_tx_delay = 20000;
  kmm_pcf_t a = {.ic = 1, .membership = 1, .domain = 5, .type = KMM_PCF_IN, .tc = 0};
  kmm_pcf_t b = a;
  b.membership = 2;
  kmm_frame_t fa, fb;
  kmm_pcf_build(&fa, CT, 0xFFFF, 0xA, &a);
  kmm_pcf_build(&fb, CT, 0xFFFF, 0xB, &b);
  // A: two hops of 5 us switches; B: one hop of 1 us
  uint64_t t_a = 1000, t_b = 1100;
  net.sw_delay[0] = 5000;
  uint64_t a1 = kmm_net_switch_out(&net, 0, fa.len, t_a + 50) + 50;
  uint64_t a2 = kmm_net_switch_out(&net, 0, fa.len, a1) + 50;
  net.sw_delay[0] = 1000;
  uint64_t b1 = kmm_net_switch_out(&net, 0, fb.len, t_b + 50) + 50;
  CHECK(b1 < a2, "B arrives before A (%llu < %llu)", (unsigned long long)b1, (unsigned long long)a2);
  uint64_t tc_a = (a2 - 50 - t_a) << 16, tc_b = (b1 - 50 - t_b) << 16;
  cfg.wire_delay[0] = 50;
  int64_t pa = kmm_permanence_x16(&cfg, 0, KMM_RATE_1G, a2, tc_a);
  int64_t pb = kmm_permanence_x16(&cfg, 0, KMM_RATE_1G, b1, tc_b);
  CHECK(pa < pb && pb - pa == (100 << 16), "permanence restores send order, 100 ns apart");
  // through the network model: the switch's transparent clock reaches the receiver
  kmm_peer_t sm = {.kind = KMM_PEER_ES, .ch_mask = 1, .mac = 0xA};
  int k = kmm_net_add_peer(&net, &sm);
  kmm_net_peer_send(&net, k, 0, &fa, 1000, 0);
  kmm_net_run(&net, 100000);
  kmm_net_ev_t ev;
  CHECK(kmm_net_to_es(&net, 0, 100000, &ev), "PCF reaches the block");
  kmm_pcf_t q;
  kmm_pcf_parse(&ev.f, &q);
  CHECK(ev.t - 1000 - 50 == (q.tc >> 16), "tc = path delay before the last link (%llu vs %llu)",
        (unsigned long long)(ev.t - 1050), (unsigned long long)(q.tc >> 16));
  CHECK(kmm_fcs_ok(&ev.f), "FCS rebuilt after the tc update");
  kmm_net_free(&net);
}

static void test_correction(void) {
  int64_t x = 1 << 16;
  int64_t perm[4] = {1000 * x, 1010 * x, 990 * x, 1200 * x};
  uint32_t mem[4] = {3, 3, 3, 7};
  int64_t c = 0;
  // 1200 is out of schedule (precision 40) despite more membership
  int n = kmm_sync_correction(perm, mem, 4, 1000 * x, 40 * x, &c);
  CHECK(n == 3 && c == 0, "median of three in-schedule INs (n=%d c=%lld)", n, (long long)(c / x));
  n = kmm_sync_correction(perm, mem, 2, 1000 * x, 40 * x, &c);
  CHECK(n == 2 && c == -5 * x, "mean of two");
  mem[1] = 1;
  n = kmm_sync_correction(perm, mem, 3, 1005 * x, 40 * x, &c);
  CHECK(n == 2 && c == 10 * x, "most membership bits first, then mean (c=%lld)", (long long)(c / x));
  mem[0] = 1;
  mem[2] = 1;
  n = kmm_sync_correction(perm, mem, 1, 1005 * x, 40 * x, &c);
  CHECK(n == 1 && c == 5 * x, "single value");
}

static void test_pcf_launch(void) {
  CHECK(kmm_pcf_launch(1000, 500) == 1000 && kmm_pcf_launch(1000, 13300) == 13300,
        "PCF launch: slot on an idle line, else the line-free time");
  CHECK(kmm_pcf_tc_sent(5ull << 16, 1000, 13300) == (5ull + 12300) << 16 &&
            kmm_pcf_tc_sent(5ull << 16, 1000, 1000) == 5ull << 16,
        "PCF transparent clock: static delay plus the wait");
}

/* The block's IN (1000) and a peer's (1030) through one switch: the compressed IN's permanence
 * point at the block is their mean, its membership the OR. */
static void test_compression(void) {
  kmm_net_t net;
  kmm_net_init(&net, 1, CT, 0xFFFF, 0);
  net.max_tx_delay = 10000;
  kmm_peer_t cm = {.kind = KMM_PEER_CM, .ch_mask = 1, .mac = 0x31, .prio = 7, .period = 3000};
  kmm_peer_t sm = {.kind = KMM_PEER_ES, .ch_mask = 1, .mac = 0x21};
  kmm_net_add_peer(&net, &cm);
  int k = kmm_net_add_peer(&net, &sm);
  kmm_frame_t f;
  kmm_pcf_t p = {.ic = 7, .membership = 4, .domain = 0, .type = KMM_PCF_IN};
  kmm_pcf_build(&f, CT, 0xFFFF, 0x01, &p);
  kmm_net_from_es(&net, 0, &f, 1000);
  p.membership = 1;
  kmm_pcf_build(&f, CT, 0xFFFF, 0x21, &p);
  kmm_net_peer_send(&net, k, 0, &f, 1030, 0);
  kmm_net_run(&net, 100000);
  kmm_net_ev_t ev;
  int found = 0;
  while (kmm_net_to_es(&net, 0, 100000, &ev))
    if (ev.src == 0) {
      found = 1;
      break;
    }
  CHECK(found, "compressed IN reaches the block");
  if (!found) return;
  kmm_pcf_parse(&ev.f, &p);
  int64_t perm = ((int64_t)ev.t << 16) + (10000ll << 16) - (int64_t)p.tc - (50ll << 16);
  CHECK(p.membership == 5 && p.ic == 7 && p.type == KMM_PCF_IN && p.prio == 7,
        "compressed IN: membership 0x%x ic %u", p.membership, p.ic);
  CHECK(perm == (11015ll << 16), "compressed permanence point %.2f ns, the mean 11015",
        (double)perm / 65536.0);
  kmm_net_free(&net);
}


/* Two INs 10 ns apart into one switch egress port: the second waits for the first (frame and
 * IFG) and the wait is in its transparent clock, so the permanence points stay 10 ns apart. */
static void test_switch_queue(void) {
  kmm_net_t net;
  kmm_net_init(&net, 1, CT, 0xFFFF, 0);
  net.rate[0] = KMM_RATE_10G;
  net.max_tx_delay = 10000;
  kmm_peer_t a = {.kind = KMM_PEER_ES, .ch_mask = 1, .mac = 0xA};
  kmm_peer_t b = {.kind = KMM_PEER_ES, .ch_mask = 1, .mac = 0xB};
  int ka = kmm_net_add_peer(&net, &a), kb = kmm_net_add_peer(&net, &b);
  kmm_pcf_t p = {.ic = 3, .membership = 1, .domain = 0, .type = KMM_PCF_IN};
  kmm_frame_t fa, fb;
  kmm_pcf_build(&fa, CT, 0xFFFF, 0xA, &p);
  p.membership = 2;
  kmm_pcf_build(&fb, CT, 0xFFFF, 0xB, &p);
  kmm_net_peer_send(&net, ka, 0, &fa, 1000, 0);
  kmm_net_peer_send(&net, kb, 0, &fb, 1010, 0);
  kmm_net_run(&net, 100000);
  kmm_net_ev_t e1, e2;
  int got = kmm_net_to_es(&net, 0, 100000, &e1) && kmm_net_to_es(&net, 0, 100000, &e2);
  CHECK(got, "both INs reach the block");
  if (!got) return;
  kmm_pcf_t q1, q2;
  kmm_pcf_parse(&e1.f, &q1);
  kmm_pcf_parse(&e2.f, &q2);
  uint64_t slot = kmm_wire_ns(KMM_RATE_10G, 64);  // preamble, frame and IFG: 68 ns
  CHECK(e2.t - e1.t == slot, "second IN leaves one frame slot after the first (%llu ns)",
        (unsigned long long)(e2.t - e1.t));
  int64_t p1 = ((int64_t)(e1.t - 50) << 16) - (int64_t)q1.tc;
  int64_t p2 = ((int64_t)(e2.t - 50) << 16) - (int64_t)q2.tc;
  CHECK(p2 - p1 == (10 << 16), "queueing delay in tc: points %.2f ns apart",
        (double)(p2 - p1) / 65536.0);
  CHECK(net.queued == 1 && net.queue_wait_max == slot - 10, "one frame queued %llu ns",
        (unsigned long long)net.queue_wait_max);
  kmm_net_free(&net);
}

/* A compression master with a delay: INs of the block (1000) and a peer (1030) of cycle 0
 * compress to their mean permanence point 11,015; the compressed IN leaves at 11,015 + 2,000 and
 * is permanent at the block at 23,015 with the union of the memberships; the SMs' own INs go
 * to the compression master only. */
static void test_compression_delay(void) {
  kmm_net_t net;
  kmm_net_init(&net, 1, CT, 0xFFFF, 0);
  net.max_tx_delay = 10000;
  net.ic_dur = 20000;
  net.sm_dispatch = 1000;
  net.precision = 40;
  kmm_peer_t cm = {.kind = KMM_PEER_CM, .ch_mask = 1, .mac = 0x31, .prio = 7, .period = 500,
                   .cm_delay = 2000};
  kmm_peer_t sm = {.kind = KMM_PEER_ES, .ch_mask = 1, .mac = 0x21};
  kmm_net_add_peer(&net, &cm);
  int k = kmm_net_add_peer(&net, &sm);
  kmm_frame_t f;
  kmm_pcf_t p = {.ic = 0, .membership = 4, .domain = 0, .type = KMM_PCF_IN};
  kmm_pcf_build(&f, CT, 0xFFFF, 0x01, &p);
  kmm_net_from_es(&net, 0, &f, 1000);
  p.membership = 1;
  kmm_pcf_build(&f, CT, 0xFFFF, 0x21, &p);
  kmm_net_peer_send(&net, k, 0, &f, 1030, 0);
  kmm_net_ev_t ev;
  int found = 0, raw = 0;
  for (uint64_t t = 0; t < 60000; t += 100) {
    kmm_net_run(&net, t);
    while (kmm_net_to_es(&net, 0, t, &ev)) {
      if (ev.src == 0) found = 1;
      else raw++;
      if (found) break;
    }
    if (found) break;
  }
  CHECK(found && raw == 0, "only the compressed IN reaches the block (%d raw)", raw);
  if (!found) return;
  kmm_pcf_parse(&ev.f, &p);
  int64_t perm = ((int64_t)ev.t << 16) + (10000ll << 16) - (int64_t)p.tc - (50ll << 16);
  CHECK(p.membership == 5 && p.ic == 0 && p.prio == 7, "compressed IN: membership 0x%x",
        p.membership);
  CHECK(perm == (23015ll << 16), "compressed IN permanent at %.2f ns, 11015 + 2000 + 10000",
        (double)perm / 65536.0);
  kmm_net_free(&net);
}

/* Two synchronizing SMs at +80 and -60 ppm hear each other's INs: each corrects by the mean of
 * its own point and the other's, so they stay within one cycle's drift (2.8 ns) of each other,
 * and global time, their mean, runs at their mean rate (+10 ppm). */
static void test_peer_sync(void) {
  kmm_net_t net;
  kmm_net_init(&net, 1, CT, 0xFFFF, 0);
  net.rate[0] = KMM_RATE_10G;
  net.max_tx_delay = 10000;
  net.ic_dur = 20000;
  net.sm_dispatch = 1000;
  net.expected_pit = 11000;
  net.precision = 40;
  net.sw_delay[0] = 800;
  kmm_peer_t a = {.kind = KMM_PEER_SM, .ch_mask = 1, .mac = 0xA, .ppm = 80.0, .membership = 1,
                  .period = 20000, .phase = 1000, .sync = 1};
  kmm_peer_t b = a;
  b.mac = 0xB;
  b.membership = 2;
  b.ppm = -60.0;
  kmm_net_add_peer(&net, &a);
  kmm_net_add_peer(&net, &b);
  double worst = 0.0;
  for (uint64_t t = 0; t < 2000000; t += 100) {
    kmm_net_run(&net, t);
    kmm_net_ev_t ev;
    while (kmm_net_to_es(&net, 0, t, &ev)) {
    }
    if (t > 200000 && t % 20000 == 12000) {  // after each correction has slewed in
      double d = kmm_peer_local(&net.peer[0], (double)t) - kmm_peer_local(&net.peer[1], (double)t);
      if (fabs(d) > worst) worst = fabs(d);
    }
  }
  CHECK(net.peer[0].corrections > 90 && net.peer[1].corrections > 90,
        "both SMs correct every cycle (%llu, %llu)", (unsigned long long)net.peer[0].corrections,
        (unsigned long long)net.peer[1].corrections);
  CHECK(worst < 4.0, "the SMs' clocks stay within %.2f ns of each other", worst);
  double g = kmm_net_global(&net, 2000000.0);
  CHECK(fabs(g - 2000000.0 * (1.0 + 10e-6)) < 5.0, "global time runs at the mean rate (%.1f)",
        g - 2000000.0);
  kmm_net_free(&net);
}

static void test_echo_peer(void) {
  kmm_net_t net;
  kmm_net_init(&net, 2, CT, 0xFFFF, 0);
  net.rate[1] = KMM_RATE_10G;
  kmm_peer_t echo = {.kind = KMM_PEER_ECHO, .ch_mask = 3, .mac = 0x020000000002ull,
                     .echo_delay = 500};
  kmm_net_add_peer(&net, &echo);
  kmm_frame_t f;
  memset(&f, 0, sizeof(f));
  kmm_put_mac(f.b, 0x020000000002ull);
  kmm_put_mac(f.b + 6, 0x020000000001ull);
  f.len = 100;
  kmm_fcs_append(&f);
  kmm_net_from_es(&net, 1, &f, 10000);
  kmm_net_run(&net, 50000);
  kmm_net_ev_t ev;
  CHECK(kmm_net_to_es(&net, 1, 50000, &ev), "echo reaches the block on the same channel");
  CHECK(kmm_dest(&ev.f) == 0x020000000001ull && kmm_fcs_ok(&ev.f) && ev.f.len == 104,
        "echo addressed back to the sender");
  // path: 50 link + frame (8 + 104) x 0.8 = 90 + 1000 switch + 50 link, echo 500 after the
  // frame's end, and back the same way
  uint64_t hop = 50 + 90 + 1000 + 50;
  CHECK(ev.t == 10000 + hop + 90 + 500 + hop, "echo time %llu", (unsigned long long)ev.t);
  CHECK(!kmm_net_to_es(&net, 0, 50000, &ev), "nothing on channel 0");
  kmm_net_free(&net);
}

/* four frames and the manifest the tshark check compares them with */
static FILE *manifest;
static void pcap_put(FILE *fp, uint64_t t_ps, const kmm_frame_t *f) {
  km_pcap_write(fp, t_ps, f->b, f->len);
  if (manifest)
    fprintf(manifest, "%012llx %04x %d %d\n", (unsigned long long)kmm_dest(f), kmm_ethertype(f),
            kmm_fcs_ok(f), f->len);
}

static void test_pcap(const char *path) {
  FILE *fp = km_pcap_open(path);
  CHECK(fp != NULL, "pcap open %s", path);
  if (!fp) return;
  char mpath[512];
  snprintf(mpath, sizeof(mpath), "%.*s.txt", (int)strlen(path) - 5, path);
  manifest = fopen(mpath, "w");
  CHECK(manifest != NULL, "manifest open %s", mpath);
  if (manifest) fprintf(manifest, "# ct_marker %08x pcf_vl_id ffff\n# vl 0101\n", CT);
  kmm_frame_t f;
  peer_frame(&f, 0x0101, 1);
  pcap_put(fp, 1000000, &f);
  kmm_pcf_t p = {.ic = 1, .membership = 1, .domain = 0, .type = KMM_PCF_IN};
  kmm_pcf_build(&f, CT, 0xFFFF, 0x02000000000Aull, &p);
  pcap_put(fp, 2000000, &f);
  memset(&f, 0, sizeof(f));
  kmm_put_mac(f.b, 0x020000000001ull);
  kmm_put_mac(f.b + 6, 0x020000000002ull);
  f.b[12] = 0x08;
  f.b[13] = 0x00;
  f.len = 60;
  kmm_fcs_append(&f);
  pcap_put(fp, 3000000, &f);
  f.b[f.len - 1] ^= 0xFF;  // bad FCS
  pcap_put(fp, 4000000, &f);
  km_pcap_close(fp);
  if (manifest) fclose(manifest);
}

#ifdef __cplusplus
extern "C" int kmm_selftest_run(const char *pcap_path);
#endif

int kmm_selftest_run(const char *pcap_path) {
  errors = checks = 0;
  test_frame_helpers();
  test_host_tx();
  test_tt_dispatch();
  test_rc_elig();
  test_tt_move();
  test_rx_mac_checks();
  test_rx_tt_windows();
  test_rx_babbler();
  test_rx_sn_wrap();
  test_rx_bag_commit();
  test_pcf();
  test_permanence_order();
  test_correction();
  test_pcf_launch();
  test_compression();
  test_switch_queue();
  test_compression_delay();
  test_peer_sync();
  test_echo_peer();
  test_pcap(pcap_path);
  printf("kmm selftest: %d checks, %d errors\n", checks, errors);
  return errors;
}
