/* Top-level testbench, C side: shared state of the DPI glue, case loader, register programming
 * and scoreboard. */
#ifndef KM_TB_H
#define KM_TB_H

#include <stdint.h>
#include <stdio.h>

#include "kmm.h"

#ifdef __cplusplus
extern "C" {
#endif

#define TB_LAUNCH_FRAMES 10000  /* TT frames the launch targets are measured over */
#define TB_MAX_NET 8192
#define TB_PHYQ 256
#define TB_MAX_WB 65536
#define TB_MAX_MEAS 65536

enum { TB_P_RESET, TB_P_PROGRAM, TB_P_WAIT_PROG, TB_P_WAIT_EN, TB_P_WAIT_CC, TB_P_RUN, TB_P_DRAIN,
       TB_P_READBACK, TB_P_DONE };

typedef struct {
  int cls, channel;
  uint64_t t_rel;
  int hold_at;                      /* source stall before this byte (a beat start), 0 none */
  uint64_t hold_ns;                 /* for this long */
  kmm_frame_t f;
} tb_host_frame_t;

typedef struct {
  int ch, lane4, err_at;
  int rate;                         /* -1: the partner's rate; else forced (rate=) */
  uint64_t t_rel;
  kmm_frame_t f;
} tb_net_frame_t;

typedef struct {                    /* a frame waiting for a channel's receive PHY */
  double due;                       /* DUT ns */
  int lane4, err_at;
  int rate;                         /* adapter that gets it; -1 the active rate at the time */
  double t_model;                   /* sim ns of its SOF at the pins in the network model; <0 none */
  double sfd_pred;                  /* sim ns its SFD is due at, once the PHY took it */
  kmm_frame_t f;
} tb_phyq_ent_t;

typedef struct {
  int n, head;
  tb_phyq_ent_t e[TB_PHYQ];
} tb_phyq_t;

enum { TB_RD_ID, TB_RD_CFG0, TB_RD_PORT, TB_RD_VL, TB_RD_STATS, TB_RD_IGNORE, TB_RD_COMMIT,
       TB_RD_RATE_ACTIVE, TB_RD_PERM_LOG, TB_RD_POLL, TB_RD_DIAG, TB_RD_EARLY, TB_RD_SYNC, TB_WR_EXPECT_ERR,
       TB_RD_RESET, TB_RD_VLPOLL };

/* Bank commits and the permanence log check (km_tb_commit.c). */
#define TB_MAX_BANK 16
#define TB_MAX_COMMIT 128
#define TB_MAX_PCF 64
#define TB_TRANS_POLL 64

enum { TB_COMMIT_OK, TB_COMMIT_LATE, TB_COMMIT_CRC, TB_COMMIT_WIN, TB_COMMIT_RECHECK,
       TB_COMMIT_NOCYCLE, TB_COMMIT_MOVEFAIL, TB_COMMIT_CC_LEN, TB_COMMIT_CODE,
       TB_COMMIT_SYNCLOST };
/* WIN: too many windows; MOVEFAIL: armed, then a COMMIT_CYCLE write fails the re-check; CC_LEN:
 * armed, then IC_DUR written to another value and back (code 13); CODE: refused, err_code;
 * SYNCLOST: no sync_ok at the point of no return (code 14) */

typedef struct {                    /* 'commit' record: shadow load and commit at t_rel */
  uint64_t t_rel;
  double check_at;                  /* DUT ns of the status read */
  int bank, cycle_rel, kind, issued, checked;
  int64_t target;                   /* absolute communication cycle */
  int exp_active;
  uint32_t exp_rate;
  uint64_t check_rel;               /* recheck, nocycle: status read at t0 + this, 0 default */
  double arm_check_at;              /* recheck: ARMED read before the jump */
  int arm_checked;
  int err_ch, err_entry;             /* TB_COMMIT_WIN: the table error's channel and entry */
  int status_bad;                   /* COMMIT_STATUS or RATE_ACTIVE not as expected */
  uint64_t move_rel;                /* move: COMMIT_CYCLE rewritten at t0 + this while armed */
  int move_cycle_rel, moved;
  int frozen;                       /* move_rel is past the point of no return: writes answer ERR */
  uint32_t frozen_ic_dur;           /* frozen: IC_DUR written (refused) after COMMIT_CYCLE */
  int err_code;                     /* TB_COMMIT_CODE; err_entry -1 not checked */
  int bad_next;                     /* the image's RESERVE free-by word of err_ch is off */
  int bad_entry, bad_ns;            /* by bad_ns ns, at entry bad_entry */
  double trans_next;                /* trans_poll: next read, DUT ns */
  int trans_set_n, trans_clear_n;   /* reads inside TRANSITION, and after it */
  int trans_late;                   /* reads after it that showed TRANSITION set */
  double trans_last_set, trans_first_clear;  /* latest push read set, earliest answer clear */
} tb_commit_t;

typedef struct {                    /* an accepted PCF as the model sees it */
  int64_t perm_x16;
  double sfd;
  int ch, type, prio;
  uint32_t ic, membership;
} tb_pcf_seen_t;

typedef struct {
  kmm_cfg_t *bank[TB_MAX_BANK];     /* bank n's tables; 0 is the initial configuration */
  kmm_cfg_t *load_cfg;              /* case records after 'bank n' fill bank n */
  int ncommit, active_bank;
  int regs_written;                 /* COMMIT_LEAD and TRANSITION written since the last reset */
  int swaps, swaps_nosync, swap_nosync_min;  /* bank swaps seen; opt swap_nosync */
  tb_commit_t commit[TB_MAX_COMMIT];
  uint32_t commit_lead, transition;
  uint32_t trans_poll;              /* opt trans_poll <ns>: COMMIT_STATUS read this often */
  double trans_poll_push[TB_TRANS_POLL];  /* push time of each poll read in flight, by slot */
  int trans_poll_slot;
  int perm_log_check, npcf;
  tb_pcf_seen_t pcf[TB_MAX_PCF];
  uint32_t perm_log[65];
  int bad_next_ch, bad_next_entry;  /* entry whose RESERVE free-by word the image corrupts, -1 none */
  int bad_next_ns;                  /* by how much */
  int bad_count_ch, bad_count_code; /* channel whose dispatch or acceptance count the image puts
                                       one past its table, -1 none */
} tb_commit_state_t;

typedef struct {
  int kind, a, b;
} tb_wb_tag_t;

/* Transmit-side checks, each turned on by a case option (see dv/tests/gen/README.rst). */
#define TB_MAX_PAUSE 256
#define TB_MAX_SENT 65536

typedef struct {
  double start, end;                /* PAUSE frame end at the pins, end of its quanta (DUT ns) */
  double first_be;                  /* first BE start on this channel after the hold, 0 none */
  uint64_t other_be;                /* BE frames started on other channels inside the hold */
  double last_in;                   /* latest BE start inside the hold after its start, -1 none */
  double last_slack;                /* the reaction bound at that start's port rate */
} tb_pause_t;

typedef struct {
  int ch, level, vl;
  double elig, sof;
} tb_sent_t;

typedef struct {
  int jitter_bound;                 /* opt jitter_bound: per-VL bound from the configuration */
  double bound[KMM_MAX_CH];         /* ns: 40 us + sum (20 + MFS) x 8 / bandwidth, capped */
  double jit_max[KMM_MAX_VL];       /* worst start after eligibility, ns */
  uint64_t jit_n[KMM_MAX_VL];
  int prio_check;                   /* opt prio_check 1; slack from the pipeline (txchk) */
  uint64_t prio_viol;
  int tie_check;                    /* opt tie_check <pass ns>: same-level order by pass, VL */
  int nsent;
  tb_sent_t *sent;
  int pause_check;                  /* opt pause_check <release slack ns>; hold from the pipeline */
  double pause_slack;
  int pause_sweep;                  /* opt pause_sweep 1: worst start in a hold MEASURED, no
                                       BE required on the other channel meanwhile */
  int npause[KMM_MAX_CH];
  tb_pause_t pause[KMM_MAX_CH][TB_MAX_PAUSE];
  int pause_rate_case;              /* opt pause_rate_case 1: a BE frame decided behind an
                                       old-rate frame across a swap must start inside a hold
                                       that ends after the swap */
  double swap_t;                    /* the model's last rate boundary seen, DUT ns */
  int behind_old[KMM_MAX_CH];       /* an old-rate TT frame was on the pins at that boundary */
  int first_new_seen[KMM_MAX_CH];   /* the first frame at the new rate has started since */
  int first_new_be[KMM_MAX_CH];     /* it is BE and not yet judged against the holds */
  int rate_case_n;
  double rate_case_worst;           /* latest such start after its PAUSE end, ns */
  int be_drop;                      /* opt be_drop 1 q_drop, 2 hol_drop: missing BE replicas */
  int be_drop_len;                  /* opt be_drop_len: only frames at least this long */
  uint64_t be_dropped[KMM_MAX_CH];
  double shuffle_late_max, shuffle_late_ok;
  uint64_t shuffle_n, shuffle_late_n;
  int expect_abort;                 /* opt expect_abort <channel mask>: preemption must cut */
  double *jit_seq[KMM_MAX_VL];      /* per-VL jitter in send order, for the backlog check */
  int jit_cap[KMM_MAX_VL];
} tb_txchk_t;

/* Cycles of a synchronization client from the model's integration rule (km_tb_sync.c). */
typedef struct {
  int on;                           /* opt sc_cycles 1 */
  int synced;                       /* the model has integrated and sees INs in schedule */
  int lost;                         /* an out-of-schedule IN released: cycles uncertain */
  int64_t cand_perm;                /* earliest IN waiting for release, ns; -1 none */
  uint32_t cand_ic;
  int64_t ic_origin, ic_base;       /* local start of integration cycle ic_base */
  int64_t first_cc;                 /* first communication cycle after the integration [S7] */
  int64_t first_cc_start;
  int integrations, probe_checks;
  int64_t expect_ic;                /* opt expect_ic: cycle number of the first integration */
  double lost_at;
  int prev_cc_valid, prev_ic_valid;
  uint32_t ic_jump;                 /* a peer SM's cycle-number jump, for the sync measure */
  uint64_t tt_empty_slack[KMM_MAX_CH];
  uint64_t enable_at;               /* opt enable_at: sim ns before which CTRL.EN stays 0 */
} tb_sc_t;

/* Synchronization checks (km_tb_syncchk.c): status at the end, losses of the cycle counters,
 * host corrections, and the PHY lag that joins the transparent clock of network PCFs. */
#define TB_MAX_HOST_CORR 16
typedef struct {
  int check_status;                 /* read SYNC_MEMBERSHIP and SYNC_EVENTS at the end */
  uint32_t expect_membership;       /* opt expect_membership; 0 not checked */
  int expect_integrations;          /* opt expect_integrations; -1 not checked */
  int expect_cliques;               /* opt expect_cliques; -1 not checked */
  int min_cliques;                  /* opt min_cliques: at least this many clique events */
  int ic_losses, prev_ic_valid, ic_seen;
  int max_ic_losses;                /* opt max_ic_losses; -1 not checked */
  double sync_tol;                  /* opt sync_tol: |mean error| limit, ns; 0 none */
  int expect_coldstart;             /* opt expect_coldstart: the block's CS and CA seen */
  uint32_t int_window;              /* reg int_window: 0 not written */
  /* host corrections: opt host_corr <ns> at <ns after the first sync sample> */
  int ncorr, corr_next;
  int64_t corr_val[TB_MAX_HOST_CORR];
  uint64_t corr_at[TB_MAX_HOST_CORR];
  int corr_active;                  /* -1 none: the correction being followed */
  double corr_base, corr_start_time, corr_settle;
  uint64_t corr_cycle0;
  double corr_prev_time;
  uint64_t corr_prev_cycle;
  int corr_done;
  double corr_step_max;
  double lag_min, lag_max, lag_sum;  /* PHY lag of network-model PCFs, ns */
  uint64_t lag_n;
} tb_syncchk_t;

/* Counter reads under load (opt ctr_poll <reads in flight>) [R5]; with opt ctr_clear the reads
 * run with READ_CLEAR over VL and port counters and each value adds to its counter's sum. */
typedef struct {
  int on, next_vl, next_k;
  uint64_t reads;
  uint32_t last[KMM_MAX_VL][KMM_NUM_VC];
  int clear, clear_set, on_ports, next_ch, next_pk;
  uint32_t octet_lo[KMM_MAX_CH][KMM_NUM_PC];
  uint64_t cleared_vl[KMM_MAX_VL][KMM_NUM_VC];
  uint64_t cleared_pc[KMM_MAX_CH][KMM_NUM_PC];
} tb_poll_t;

/* Counter readback in the sync roles, where PCFs never stop (km_tb.c): it starts on a quiet
 * line, since the block counts a frame at MAC done or MAC end and the model at the pins. */
typedef struct {
  int tx_on[KMM_MAX_CH][KMM_NUM_RATE];  /* a frame on the transmit pins */
  double idle_since;                /* DUT ns of the last frame end on any pin */
  double wait_from;                 /* DUT ns the drain ended and the wait for quiet began */
  int ic_valid;
  int64_t ic_start;
  int watch;                        /* readback issued: no frame may start on the pins */
  int port_out;                     /* port counter reads not yet answered */
  double start, port_end;           /* first request, last port answer (0 not yet) */
} tb_quiet_t;

typedef struct {
  /* configuration of the build and run */
  char test[64], outdir[256];
  uint32_t seed;
  int have_probe;
  kmm_cfg_t cfg;                    /* what the tb programs; es.cfg follows its enable */
  kmm_es_t es;
  kmm_net_t net;
  /* stimulus */
  int nhost, host_cap;
  tb_host_frame_t *host;
  int host_next[3];                 /* per class, index into the sorted host list */
  int host_cur[3];                  /* frame on the Avalon-ST source, -1 none */
  double host_hold_from[3];         /* the current frame's stall began, 0 not yet */
  int nnet, net_next;
  tb_net_frame_t *netf;
  tb_phyq_t phyq[KMM_MAX_CH];
  tb_phyq_ent_t phy_cur[KMM_MAX_CH];
  int phy_busy[KMM_MAX_CH];
  uint8_t txbuf[KMM_MAX_CH][KMM_NUM_RATE][2048];
  uint8_t rxbuf[3][2048];
  uint64_t last_stim;               /* latest stimulus time, relative to t0 */
  /* options */
  int bp_tx, bp_rx;                 /* host backpressure, percent */
  uint64_t drain_ns, run_ns;
  uint64_t reset_at;                /* relative to t0, 0 none */
  uint64_t rc_jitter;               /* latest RC start after eligibility, 0 model default */
  int reset_done, in_reset_grace;
  double tol_tt[KMM_NUM_RATE];
  double tol_ts[KMM_NUM_RATE];
  int check_counters;
  int rx_no_drop;                   /* no VL drop counter may count, in the block or the model */
  int reset_regs;                   /* read every register's reset value before programming */
  int max_cycles;
  int sync_after;                   /* integration cycles before the sync error is measured */
  int64_t sync_first_ic;
  double sync_err_max, sync_err_sum;
  uint64_t sync_samples;
  int sync_ic_last, sync_steps_back, sync_trace;
  int host_sync, host_synced;       /* opt host_sync n: host frames from an IC start n ICs in */
  double sync_last_time;
  /* phase */
  int phase;
  double now_dut, now_sim;
  uint64_t core_cycle;
  double enable_dut;
  uint64_t t0;
  int64_t phase_cycle;
  int rst_seen;
  /* wishbone */
  int wb_out;
  int wb_ntag;
  tb_wb_tag_t *wb_tag;
  /* results */
  int errors, err_reported;
  uint64_t tx_seen[KMM_MAX_CH][KMM_NUM_CLS], rx_seen[3], tx_aborted[KMM_MAX_CH];
  uint64_t be_absent[KMM_MAX_CH];   /* BE deliveries missing: the RX pool rule judges them */
  int nmeas;
  double *meas;                     /* TT start-of-frame errors, ns */
  int meas_rate;
  FILE *pcap[KMM_MAX_CH][2];
  FILE *manifest[KMM_MAX_CH][2];
  tb_txchk_t txchk;
  tb_commit_state_t cm;
  tb_sc_t sc;
  tb_poll_t poll;
  tb_syncchk_t sy;
  tb_quiet_t quiet;
} tb_t;

extern tb_t tb;

void tb_error(const char *fmt, ...);
int tb_load_case(const char *path);
void tb_program(void);              /* queue every register and table write, block disabled */
void tb_enable(void);
void tb_readback(void);
void tb_quiet_port_answer(void);    /* a port counter or status read of the readback answered */
void tb_wb_write(uint32_t addr, uint32_t data);
void tb_wb_write_expect_err(uint32_t addr, uint32_t data);
void tb_wb_read(uint32_t addr, int kind, int a, int b);
void tb_wb_read_done(const tb_wb_tag_t *t, uint32_t data, int err);
void tb_sb_tx(int ch, int rate, const kmm_frame_t *f, double sof_dut, int err);
void tb_sb_rx(int cls, int ch, int vl, uint64_t ts, const kmm_frame_t *f, double free_lo);
int tb_sb_pending(double now_dut);  /* expectations not yet met and not yet overdue */
void tb_sb_final(void);
void tb_sb_reset_snapshot(void);    /* frames expected as a block reset begins */
void tb_sb_be_absent(void);         /* pending BE deliveries are lost: account them */
void tb_sb_pools(void);             /* judge every RX reservation by the pool rule */
uint32_t tb_rand(void);
double km_tb_clock_ppm(int seed, int id);  /* -100 .. +100 ppm from the seed */
void tb_commit_poll(void);          /* issue due commits and their status reads */
void tb_commit_reset(uint64_t shift); /* a block reset: commits in flight end, later ones shift */
void tb_commit_swap(int sync_ok);   /* a bank swap seen in the block */
void tb_commit_read_done(const tb_wb_tag_t *t, uint32_t data);
void tb_pcf_seen(int ch, int rate, const kmm_frame_t *f, double sfd_dut);
void tb_commit_readback(void);      /* permanence log and the last commit's state */
void tb_commit_final(void);
void tb_txchk_init(void);           /* after the case is loaded */
void tb_txchk_pause_rx(int ch, int rate, const kmm_frame_t *f, double sfd_dut);
void tb_txchk_be_dropped(void);     /* before the counter readback */
void tb_txchk_final(void);
void tb_txchk_be(int ch, double sof, const kmm_frame_t *f);
void tb_txchk_rc(int ch, int vl, const kmm_txexp_t *e, double sof, const kmm_frame_t *f);
int tb_txchk_tt_shuffle_ok(int ch, int vl, uint64_t dispatch, double d, int rate);
int tb_txchk_be_may_drop(int ch, const kmm_txexp_t *m);
int tb_pcfchk_opt(const char *name, uint64_t v);  /* 1: a PCF-check option */
void tb_pcfchk_tick(int ic_valid, uint32_t ic_num, double ic_start);
void tb_pcfchk_tx(int ch, int rate, const kmm_frame_t *f, double sof, int err);
void tb_pcfchk_final(void);
int tb_order_opt(const char *name, uint64_t v);  /* 1: a held-order or sync-TT option */
void tb_order_tick(int cc_valid, int cc_num, long long cc_start);
void tb_order_held(int ch, int kind, double dispatch, double sof, int rate);
void tb_order_be(int ch, double sof);
void tb_order_final(void);
/* dead PHY clocks and the link partner's rate (km_tb_phy.c) */
int tb_phy_opt(const char *name, const char *line);
/* diagnostic frame and interrupts (km_tb_diag.c) */
int tb_diag_opt(const char *name, const char *line);
void tb_diag_enable(void);
void tb_diag_tx_head(int ch, const uint8_t *b);
int tb_diag_tx(int ch, const kmm_frame_t *f, double sof);
void tb_diag_read_done(const tb_wb_tag_t *t, uint32_t data);
void tb_diag_readback(void);
void tb_diag_final(void);
void tb_phy_tx_byte(int ch, int rate, int i);
int tb_phy_tx_frame(int ch, int rate, double sof, const kmm_frame_t *f);
int tb_phy_may_lose(int ch, const kmm_txexp_t *e, double later);
void tb_phy_sent(int ch, const kmm_txexp_t *e, double sof);  /* a queue's frame reached the pins */
uint64_t tb_phy_ctr_slack(int ch, int k);
void tb_line_lower(int ch, int rate, int cls, const kmm_frame_t *f, double sof, int aborted);
void tb_line_pcf(int ch, int rate, const kmm_frame_t *f, double sof);
int tb_line_tt(int ch, int rate, int vl, const kmm_txexp_t *e, double sof, const kmm_frame_t *f);
uint64_t tb_line_ctr_slack(int ch, int k);
void tb_line_final(void);
void tb_line_sim_sof(int ch, double sof_sim);  /* every frame at the transmit pins */
int tb_line_opt(const char *name, uint64_t v);  /* 1: a line-check option */
/* DPI: a start of frame at the transmit pins with the IFG before it (km_tb_line.c) */
void km_tb_phy_tx_gap(int ch, int rate, int symbols, int lane, double sof_sim);
void tb_line_pin_end(int ch, int rate, double sof_sim, const kmm_frame_t *f);  /* at the pins */
void tb_line_reset(void);           /* a block reset begins */
uint32_t tb_disp_write(const kmm_cfg_t *b, int ch, uint32_t crc,
                       uint32_t (*crc_word)(uint32_t, uint32_t));
int tb_phy_rx_cut(int ch, int rate, double sfd, int len);
int tb_phy_rx_stale(int ch, int rate, double sfd);
void tb_partner_send(int ch, double *t, int *rate, int len);
int tb_partner_on(void);
double tb_phy_ts_tol(int ch, int rate, double dts);
void tb_phy_final(void);
void tb_txchk_poll(void);           /* BE reference limit and HOL timeout (opt be_drop 3) */
void tb_txchk_be_taken(int ch, double sof);
void tb_txchk_sof(int ch, int rate);  /* destination of a frame starting on the pins */
void tb_sc_pcf(int ch, int rate, const kmm_frame_t *f, double sfd_dut);
void tb_sc_tick(int cc_valid, unsigned cc_num, long long cc_start, int ic_valid, unsigned ic_num,
                long long ic_start);
void tb_sc_final(void);
void tb_syncchk_init(void);
int tb_syncchk_opt(const char *name, const char *line);  /* 1: a sync-check option */
int tb_syncchk_reg(const char *name, const char *val);   /* 1: int_window or slew_max */
void tb_syncchk_program(void);      /* registers the case adds to the sync set */
void tb_syncchk_tick(int ic_valid);
void tb_syncchk_readback(void);
void tb_syncchk_read_done(const tb_wb_tag_t *t, uint32_t data);
void tb_syncchk_final(void);
/* a network PCF leaves the PHY model lag ns after the model has it at the pins: the lag joins
 * its transparent clock, as a switch egress would count it */
void tb_syncchk_lag(tb_phyq_ent_t *e, int rate, double sample_sim);
void tb_syncchk_sfd(const tb_phyq_ent_t *e, int ch, double sfd_sim);
void tb_poll_tick(void);            /* counter reads while traffic runs */
void tb_poll_read_done(const tb_wb_tag_t *t, uint32_t data);
extern const uint32_t tb_port_word[KMM_NUM_PC];  /* port counter words in model order */
/* commits on their named cycle and line load (km_tb_cmtload.c) */
int tb_cmtload_opt(const char *name, uint64_t v);
void tb_cmtload_line(int ch, int rate, const kmm_frame_t *f, double sof, int err);
void tb_cmtload_tt(int ch, int vl, uint64_t dispatch);
void tb_cmtload_final(void);
/* host accesses right after reset (km_tb_early.c) */
int tb_early_opt(const char *name, uint64_t v);
void tb_early_issue(void);
void tb_early_issue_in_reset(void);  /* needs +wb_live_reset */
void tb_early_done(const tb_wb_tag_t *t, uint32_t data, int err);
void tb_early_final(void);
/* VL-table reads and writes under traffic, direct BANK flip (km_tb_vlpoll.c) */
int tb_vlpoll_opt(const char *name, uint64_t v);
void tb_vlpoll_tick(int cc_valid, int cc_num, long long cc_start);
void tb_vlpoll_read_done(const tb_wb_tag_t *t, uint32_t data, int err);
void tb_vlpoll_final(void);
uint32_t tb_vl_flags(const kmm_vl_t *v);  /* VL word 0 of an entry */
/* CH_EN writes under traffic (km_tb_chen.c) */
int tb_chen_opt(const char *name, uint64_t v);
void tb_chen_add(const char *t, int mask, const char *sweep);
void tb_chen_poll(void);
void tb_chen_sent(int ch, const kmm_txexp_t *e);
void tb_chen_final(void);
/* aborted frames against the frame behind them (km_tb_preempt.c) */
void tb_preempt_add(const char *line);
void tb_preempt_line(int ch, const kmm_frame_t *f, double sof, int err);
void tb_preempt_final(void);
int tb_preempt_opt(const char *name, uint64_t v);
/* DPI: one cut's window from km_tb_preempt_mon.sv */
void km_tb_preempt_window(int ch, int lower_idx, double t_abort, double t_end, double t_done,
                          double t_miss, double t_shown, double t_due, int due_cycles, int decided,
                          int dec_pick, double t_dec);

#ifdef __cplusplus
}
#endif

#endif
