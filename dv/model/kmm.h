/* Kintamani-MAC transaction-level reference model: end system, PCF layout and a small network.
 * Written from the architecture specification and km_pkg; times are in nanoseconds. */
#ifndef KMM_H
#define KMM_H

#include <stdint.h>
#include <stdio.h>

#ifdef __cplusplus
extern "C" {  // Verilator builds the C sources with the C++ compiler
#endif

#define KMM_MAX_CH 3
#define KMM_MAX_VL 1024
#define KMM_MAX_SCHED 256
#define KMM_MAX_FRAME 1518         /* destination through FCS */
#define KMM_FRAME_BUF 2064         /* longest frame a case sends: past the 11-bit length field */
#define KMM_RX_OCTETS_MAX 2047     /* RX_OCTETS per frame saturate at the event's 11-bit length */
#define KMM_MIN_FRAME 64
#define KMM_VL_PAD 59              /* TT/RC frames padded to this before the SN */
#define KMM_TT_RING 2
#define KMM_NUM_WIN 8
#define KMM_PCF_BYTES 64
#define KMM_ETH_PCF 0x891D
#define KMM_ETH_PAUSE 0x8808
#define KMM_IFG 12
#define KMM_PREAMBLE 8

enum { KMM_CLS_TT, KMM_CLS_RC, KMM_CLS_BE, KMM_CLS_PCF, KMM_NUM_CLS };
enum { KMM_RATE_10G, KMM_RATE_1G, KMM_RATE_100M, KMM_NUM_RATE };
enum { KMM_TTM_RESERVE, KMM_TTM_SHUFFLE, KMM_TTM_PREEMPT };
enum { KMM_ROLE_FREE, KMM_ROLE_SM, KMM_ROLE_SC };
enum { KMM_PCF_IN = 1, KMM_PCF_CS = 2, KMM_PCF_CA = 3 };

/* Port counters in km_port_evt_t field order, then the two octet counters. */
enum {
  KMM_PC_TX, KMM_PC_RX, KMM_PC_FCS_ERR, KMM_PC_RUNT, KMM_PC_OVERSIZE, KMM_PC_PHY_ERR,
  KMM_PC_PAUSE_RX, KMM_PC_ABORT, KMM_PC_UNDERRUN, KMM_PC_NO_BUFFER, KMM_PC_UNKNOWN_VL,
  KMM_PC_ADDR_DROP, KMM_PC_PCF_RX, KMM_PC_PCF_DROP, KMM_PC_HOL_DROP, KMM_PC_TT_EMPTY,
  KMM_PC_TT_LATE, KMM_PC_TT_FLUSH, KMM_PC_Q_DROP, KMM_PC_SHUFFLE_LATE, KMM_PC_PHY_DEAD,
  KMM_PC_SFD_DROP, KMM_PC_ADAPTER_DROP, KMM_PC_TX_VL_DROP, KMM_PC_TX_OCTETS, KMM_PC_RX_OCTETS,
  KMM_NUM_PC
};

/* Per-VL counters in km_vl_ctr_e order. */
enum {
  KMM_VC_TX, KMM_VC_TX_DROP, KMM_VC_RX_OK, KMM_VC_TT_RX, KMM_VC_TT_DROP, KMM_VC_BAG_VIOL,
  KMM_VC_INTEGRITY, KMM_VC_REDUNDANT, KMM_VC_MFS_DROP, KMM_NUM_VC
};

/* Receive verdicts: why a frame from the network was delivered or dropped. */
enum {
  KMM_RX_DELIVER, KMM_RX_FCS, KMM_RX_RUNT, KMM_RX_OVERSIZE, KMM_RX_PHY, KMM_RX_PAUSE,
  KMM_RX_PCF, KMM_RX_PCF_DROP, KMM_RX_UNKNOWN_VL, KMM_RX_ADDR, KMM_RX_MFS, KMM_RX_TT_WINDOW,
  KMM_RX_BAG, KMM_RX_INTEGRITY, KMM_RX_REDUNDANT, KMM_RX_DISABLED, KMM_RX_NO_BUFFER,
  KMM_NUM_RX
};

/* Host writer verdicts. */
enum {
  KMM_TX_OK, KMM_TX_BAD_VL, KMM_TX_BAD_CLASS, KMM_TX_DISABLED, KMM_TX_MFS, KMM_TX_BAD_DEST,
  KMM_TX_PCF_ETH, KMM_TX_TOO_LONG, KMM_TX_NO_CHANNEL, KMM_NUM_TX
};

extern const char *const kmm_rx_name[KMM_NUM_RX];
extern const char *const kmm_tx_name[KMM_NUM_TX];
extern const char *const kmm_pc_name[KMM_NUM_PC];
extern const char *const kmm_vc_name[KMM_NUM_VC];

typedef struct {
  int len;                          /* bytes: destination through FCS, or through SN on the host side */
  uint8_t b[KMM_FRAME_BUF];
} kmm_frame_t;

typedef struct {
  int valid, tx_en, rx_en, cls, deliver_all, integrity, prio, mask;
  uint16_t vl_id;
  int mfs, rc_depth, mcfl;
  uint32_t bag, jitter_tol, skew_max;
} kmm_vl_t;

typedef struct {
  uint32_t offset;
  int vl, mode;
} kmm_disp_t;

typedef struct {
  uint32_t open, close;
  int vl;
} kmm_acc_t;

/* Configuration: registers and the active bank's tables. */
typedef struct {
  int num_ch, num_vl, num_sched, num_acc, buf_bytes;
  int en, ch_en;
  uint32_t ct_marker;
  uint16_t pcf_vl_id;
  uint64_t station_mac;
  int be_promisc;
  int role;
  uint8_t sync_domain, sync_priority;
  uint32_t own_membership;
  uint32_t ic_dur, cc_log2, max_tx_delay, precision, sm_dispatch, expected_pit;
  uint32_t lead, hol_timeout;
  uint16_t launch_comp[KMM_NUM_RATE], path_lat[KMM_NUM_RATE];
  uint16_t wire_delay[KMM_MAX_CH];
  uint16_t tx_delay[KMM_MAX_CH][KMM_NUM_RATE], rx_delay[KMM_MAX_CH][KMM_NUM_RATE];
  int rate[KMM_MAX_CH];
  int ref_limit[KMM_MAX_CH][3];     /* replicas per channel per class tt/rc/be */
  int pool_limit[6];                /* cells: TX tt/rc/be, RX tt/rc/be; 0 keeps the reset value */
  kmm_vl_t vl[KMM_MAX_VL];
  kmm_disp_t disp[KMM_MAX_CH][KMM_MAX_SCHED];
  int disp_n[KMM_MAX_CH];
  kmm_acc_t acc[KMM_MAX_CH][KMM_MAX_SCHED];
  int acc_n[KMM_MAX_CH];
} kmm_cfg_t;

/* ---------------------------------------------------------------- end-system expectations */
/* A frame expected on a channel's transmit pins. TT: sof = dispatch time, exact. RC: earliest
 * start (eligibility) and a latest start. BE: order only. */
typedef struct kmm_txexp {
  struct kmm_txexp *next;
  int cls, vl, ch, sn;
  uint64_t t_min, t_max;
  uint64_t t_head;                  /* BE: since when it heads its queue (HOL timeout) */
  int on_wire;                      /* BE: its start of frame is out, so the timer stopped */
  uint64_t t_end;                   /* BE on the line: end of frame at the pins */
  int may_miss;                     /* BE: the rule allows either; missing counts q_drop */
  int flush_either;                 /* RC/BE queued at a channel disable: sent once or q_drop */
  int mode;                         /* TT: the dispatch entry's mode (KMM_TTM_*) */
  uint64_t id;                      /* host frame sequence number */
  kmm_frame_t f;                    /* as on the wire: destination through FCS */
} kmm_txexp_t;

typedef struct {
  kmm_txexp_t *head, *tail;
  int n;
} kmm_txq_t;

/* A frame expected on a host RX port. */
typedef struct kmm_rxexp {
  struct kmm_rxexp *next;
  int cls, ch, vl;
  uint16_t vl_id;
  uint64_t ts;                      /* SFD time */
  int rate;                         /* rate it was received at */
  kmm_frame_t f;                    /* destination through SN (FCS stripped) */
  int pool_rec;                     /* its reservation in the RX pool ledger */
} kmm_rxexp_t;

typedef struct {
  kmm_rxexp_t *head, *tail;
  int n;
} kmm_rxq_t;

typedef struct {
  int n;
  uint64_t id[KMM_TT_RING];
  uint64_t t_adm[KMM_TT_RING];
  int qmask[KMM_TT_RING];           /* channels the frame was queued on at admission */
  kmm_frame_t f[KMM_TT_RING];
} kmm_ring_t;

/* RX pool ledger (kmm_pool.c): every frame an RX writer reserves for, with time windows, since
 * the model sees the pins and the host ports but not the buffer's own cycles. */
enum { KMM_RES_UNSEEN, KMM_RES_HELD, KMM_RES_ABSENT };
enum { KMM_RES_EITHER, KMM_RES_ACCEPT, KMM_RES_REFUSE };
typedef struct {
  int pool, ch, cells, deliver;     /* deliver: the checks pass it to the host */
  int seen;                         /* KMM_RES_*: delivered, or missing at the host */
  int verdict;                      /* the pools' rule, once judged */
  uint64_t rsv_lo, rsv_hi;          /* reservation of 24 cells at sop */
  uint64_t eof_lo, eof_hi;          /* 24 - n returned at fin */
  uint64_t free_lo, free_hi;        /* n returned when the host reader has read it */
} kmm_rxres_t;

typedef struct {                    /* the last frame on a channel's transmit pins */
  int valid, cls, aborted, len;
  int pushed;                       /* TT: late behind a lower frame, or behind such a TT frame */
  double sof, free;                 /* start of frame; end of its IFG */
  double pfree;                     /* the latest line end the scheduler may have projected */
} kmm_line_t;

typedef struct {                    /* receive state per VL and channel, tagged with the VL ID [R2] */
  int fresh;
  uint16_t tag;
  int psn;
  int64_t base;                     /* policing base time, without the BAG */
  int win_used_cc;                  /* last communication cycle whose window accepted, per entry below */
} kmm_rxvl_t;

typedef struct {                    /* redundancy state per VL */
  int fresh;
  uint16_t tag;
  int last_sn;
  uint64_t last_t;
  int zero_seen;
  uint64_t zero_t;
} kmm_red_t;

typedef struct {
  kmm_cfg_t cfg;
  uint64_t cc_origin;               /* local time at which communication cycle cc_base starts */
  int cc_known;
  int64_t cc_base;                  /* cycle number at cc_origin: 0, or the first cycle after an
                                       integration */
  /* transmit */
  int tx_sn[KMM_MAX_VL];
  uint64_t host_id;
  kmm_ring_t ring[KMM_MAX_CH][KMM_MAX_VL];
  uint64_t rc_elig[KMM_MAX_VL];
  int rc_elig_valid[KMM_MAX_VL];
  uint64_t rc_jitter_max;           /* latest-start bound after eligibility */
  uint64_t stage_done_until[KMM_MAX_CH];  /* dispatch times up to this have been staged */
  uint64_t tt_from;                 /* no dispatch before this (enable time + margin) */
  kmm_txq_t tt_exp[KMM_MAX_CH];     /* in dispatch order */
  kmm_txq_t rc_exp[KMM_MAX_CH][KMM_MAX_VL];
  kmm_txq_t be_exp[KMM_MAX_CH];
  /* receive */
  kmm_rxvl_t rxvl[KMM_MAX_CH][KMM_MAX_VL];
  uint8_t win_used[KMM_MAX_CH][KMM_MAX_SCHED];  /* window entry accepted in cycle win_cc */
  uint64_t win_cc[KMM_MAX_CH][KMM_MAX_SCHED];
  kmm_red_t red[KMM_MAX_VL];
  kmm_rxq_t rx_exp[3];              /* per host RX class tt, rc, be */
  kmm_rxres_t *res;                 /* RX pool ledger, in SFD order */
  int nres, res_cap, res_judged;
  /* counters */
  uint64_t pc[KMM_MAX_CH][KMM_NUM_PC];
  uint64_t vc[KMM_MAX_VL][KMM_NUM_VC];
  uint64_t rx_octets_slack[KMM_MAX_CH];  /* bytes of frames cut by a stopped receive clock */
  uint64_t rx_verdicts[KMM_NUM_RX];
  uint64_t tx_verdicts[KMM_NUM_TX];
  int verbose;
  /* bank commit: tables of cycle pend_cc on come from pend_cfg; after the swap old_cfg keeps
   * the retired tables for the cycles before switch_cc (windows running past the boundary) */
  int pend, old_valid;
  int64_t pend_cc, switch_cc;
  uint64_t switch_t, trans_until;
  uint32_t transition;
  kmm_cfg_t *pend_cfg, *old_cfg;
  int rebound;                      /* the pending commit's moved TT VLs are rebound */
  uint8_t rebound_vl[KMM_MAX_VL];   /* per VL: rebound at its first new-bank staging */
  kmm_ring_t *snap;                 /* per channel and VL: rings before the early rebind */
  /* loss of sync: dispatches staged at or after tt_stop_at and before tt_resume_at are
   * skipped (TT staging only in SYNC/STABLE); 0 none */
  uint64_t tt_stop_at, tt_resume_at;
  /* BE queue rules (off by default): a replica over the reference limit drops for its channel,
   * counted q_drop [T9]; a head not started within HOL_TIMEOUT drops, counted hol_drop [T8] */
  int be_queue_rules;
  uint64_t be_hol_slack;            /* ns after the deadline before the model calls it dropped */
  uint64_t be_pop_lead[KMM_MAX_CH]; /* the block's release of a BE frame before its end at the pins */
  uint64_t be_either[KMM_MAX_CH];   /* pushes at the limit inside that window */
  /* transmit line: media reservation and TT lateness (kmm_line.c) */
  kmm_line_t line[KMM_MAX_CH];
  uint64_t late_slack[KMM_MAX_CH][2];  /* tt_late, shuffle_late the block may also count */
} kmm_es_t;

/* frame helpers */
uint32_t kmm_crc32(const uint8_t *p, int len);
void kmm_fcs_append(kmm_frame_t *f);
int kmm_fcs_ok(const kmm_frame_t *f);
uint16_t kmm_ethertype(const kmm_frame_t *f);
uint64_t kmm_dest(const kmm_frame_t *f);
void kmm_put_mac(uint8_t *p, uint64_t mac);
uint64_t kmm_byte_time_ps(int rate);
uint64_t kmm_wire_ns(int rate, int len);  /* preamble + frame + IFG, ns rounded up */
int kmm_sn_dist(int from, int to);       /* steps from 'from' to 'to' in the 0,1..255,1.. sequence */
int kmm_sn_next(int sn);

/* end system */
void kmm_cfg_default(kmm_cfg_t *c, int num_ch, int num_vl, int num_sched, int num_acc, int buf_bytes);
void kmm_es_init(kmm_es_t *es, const kmm_cfg_t *cfg);
void kmm_es_reset(kmm_es_t *es);  /* block reset: state and counters back to reset values */
uint64_t kmm_cc_dur(const kmm_es_t *es);
uint64_t kmm_cc_start(const kmm_es_t *es, int64_t n);
int64_t kmm_cc_index(const kmm_es_t *es, uint64_t t);  /* cycle containing t */
int kmm_es_host_tx(kmm_es_t *es, int cls, int channel, const kmm_frame_t *f, uint64_t t);
void kmm_es_advance(kmm_es_t *es, uint64_t now);    /* stage TT dispatches due by now + lead */
int kmm_es_rx(kmm_es_t *es, int ch, int rate, const kmm_frame_t *f, uint64_t sfd, int phy_err);
void kmm_es_phy_drop(kmm_es_t *es, int ch, int counter);  /* sfd_drop, adapter_drop, phy_dead */
void kmm_es_tx_done(kmm_es_t *es, int ch, int cls, int vl, int len);  /* count a sent frame */
/* RX pools (kmm_pool.c): reservations follow the buffer's rule, judged from time windows */
int kmm_pool_rx(kmm_es_t *es, int ch, int rate, const kmm_frame_t *f, uint64_t sfd, int deliver);
void kmm_pool_delivered(kmm_es_t *es, int rec, uint64_t free_lo, uint64_t free_hi);
void kmm_pool_absent(kmm_es_t *es, int rec);
int kmm_pool_judge(kmm_es_t *es, int count);  /* errors; count: refused frames into no_buffer */
void kmm_es_be_left(kmm_es_t *es, int ch, uint64_t sof);  /* the BE head started at sof */
void kmm_es_be_hol(kmm_es_t *es, uint64_t now);  /* drop BE heads past HOL_TIMEOUT + slack */
kmm_txexp_t *kmm_txq_pop(kmm_txq_t *q);
void kmm_txq_push(kmm_txq_t *q, kmm_txexp_t *e);
kmm_rxexp_t *kmm_rxq_take(kmm_rxq_t *q, kmm_rxexp_t *prev, kmm_rxexp_t *e);
void kmm_es_free(kmm_es_t *es);
/* commit: next's tables and rates from the start of communication cycle cc */
void kmm_es_commit(kmm_es_t *es, const kmm_cfg_t *next, int64_t cc);
void kmm_es_commit_apply(kmm_es_t *es, uint64_t now);
/* the pending commit's target moved or its re-check failed: undo the early rebinds */
void kmm_es_commit_undo(kmm_es_t *es);
const kmm_cfg_t *kmm_es_cfg_for_cc(const kmm_es_t *es, int64_t cc);

/* transmit line: a TT frame's expected start at the pins and its lateness [T1, T2] */
typedef struct {
  double lo, hi;                    /* start of frame allowed in [lo, hi] */
  int behind;                       /* what is still on the line at dispatch: -1 nothing, else a
                                       KMM_CLS_* */
  int chain;                        /* a lower frame delayed what is in front */
  double pstart;                    /* the latest start the scheduler may have projected */
} kmm_tt_launch_t;

typedef struct {                    /* a staged RESERVE or PREEMPT dispatch a lower frame ran across */
  uint64_t dispatch;
  int vl, mode;
  double over;                      /* ns of the lower frame past dispatch */
} kmm_resv_hit_t;

double kmm_line_ns(int rate, int len);  /* preamble + frame + IFG at the pins */
/* a lower frame (RC, BE; aborted or not) on the line from sof: the first staged RESERVE
 * dispatch, or PREEMPT unless it was cut, that it still covers bound ns after dispatch */
int kmm_resv_crossed(const kmm_es_t *es, int ch, int rate, double sof, int len, int aborted,
                     double bound, kmm_resv_hit_t *hit);
/* a TT frame of expectation e: its start window (tol ns around the expected start) from the line
 * in front, and its lateness past dispatch + late_bound counted (certain in pc, possible in
 * late_slack) */
void kmm_tt_launch(kmm_es_t *es, int ch, int rate, const kmm_txexp_t *e, double tol,
                   double late_bound, kmm_tt_launch_t *x);
void kmm_line_frame(kmm_es_t *es, int ch, int rate, int cls, double sof, int len, int aborted);

/* PCF layout and synchronization arithmetic */
typedef struct {
  uint32_t ic, membership;
  uint8_t prio, domain, type;
  uint64_t tc;                      /* ns x 2^16 */
} kmm_pcf_t;

void kmm_pcf_build(kmm_frame_t *f, uint32_t ct_marker, uint16_t pcf_vl_id, uint64_t src_mac,
                   const kmm_pcf_t *p);
int kmm_pcf_parse(const kmm_frame_t *f, kmm_pcf_t *p);  /* 0: not PCF-shaped */
int kmm_pcf_is_pcf_dest(const kmm_frame_t *f, uint32_t ct_marker, uint16_t pcf_vl_id);
int kmm_pcf_accept(const kmm_cfg_t *c, const kmm_frame_t *f, kmm_pcf_t *p);
/* permanence point of a PCF received at rx_ns (ns x 2^16) */
int64_t kmm_permanence_x16(const kmm_cfg_t *c, int ch, int rate, uint64_t rx_ns, uint64_t tc_x16);
/* 1/2/3 rule over in-schedule INs with the most membership bits; returns the count used */
int kmm_sync_correction(const int64_t *perm_x16, const uint32_t *membership, int n,
                        int64_t expected_x16, int64_t precision_x16, int64_t *corr_x16);
int kmm_popcount(uint32_t x);
/* PCFs have no guard: launch at the later of the slot and the line-free time (end of the frame
 * on the line + IFG); the wait joins the static send delay in the transparent clock */
uint64_t kmm_pcf_launch(uint64_t slot, uint64_t line_free);
uint64_t kmm_pcf_tc_sent(uint64_t tc_static_x16, uint64_t slot, uint64_t launch);

/* ---------------------------------------------------------------- network */
#define KMM_NET_MAX_PEER 16
#define KMM_NET_MAX_EV 65536
#define KMM_NET_SWITCH (-2)          /* event dst: a frame stored in a switch, ready to leave */
#define KMM_NET_SLEW_NS 2000.0       /* a peer slews each clock correction over this time */

enum { KMM_PEER_ES, KMM_PEER_ECHO, KMM_PEER_SM, KMM_PEER_CM };

/* A frame in flight on the network. t is the start of frame at the receiving port (global ns),
 * dst is the receiver: -1 the block, else a peer index; KMM_NET_SWITCH: t is when the frame
 * is ready to leave switch ch (stored and switched), t_in its start at the switch input. */
typedef struct {
  uint64_t t, t_in;
  int ch, dst, src, err, lane4;
  int64_t tc_x16_add;               /* transparent clock added on the path */
  kmm_frame_t f;
} kmm_net_ev_t;

/* A peer's local clock: local = t (1 + ppm 1e-6) + offset_ns + off + the part of slew done. */
typedef struct {
  double off, slew, slew_t0;
} kmm_clock_t;

typedef struct {                    /* an IN a synchronizing peer holds for its cycle */
  uint32_t ic, membership;
  double perm;                      /* permanence point, the peer's local ns */
  int src;
} kmm_net_in_t;

typedef struct {
  int kind, ch_mask;
  uint64_t mac;
  double ppm;                       /* local clock offset */
  int64_t offset_ns;
  kmm_clock_t clk;
  /* ES / SM traffic */
  uint32_t membership;
  uint8_t prio;
  uint64_t period, next, phase;
  int vl, cls, sn, len;
  kmm_frame_t tmpl;                 /* ES: the frame before padding, SN and FCS (scapy) */
  uint32_t echo_delay;
  uint64_t rx_count;
  /* SM: sync 1 corrects its clock each cycle from the INs it hears (the block's rule: most
   * membership bits, then one value, mean or median); faulty 1 keeps it out of global time */
  int sync, faulty;
  int nin;
  kmm_net_in_t in[KMM_NET_MAX_PEER];
  int64_t eval_ic;                  /* next cycle whose window close it judges */
  uint64_t corrections;
  double corr_max;
  /* compression master: the INs of one integration cycle collected until cm_close */
  int cm_n;
  uint32_t cm_ic;
  uint64_t cm_close;
  int64_t cm_perm_x16[KMM_NET_MAX_PEER];
  uint64_t cm_src[KMM_NET_MAX_PEER];
  uint64_t cm_sent;
  /* compression master with cm_delay > 0: compressed point from the permanence points of the
   * INs of a cycle inside the observation window (period) after the first, sent at that point
   * plus cm_delay on its own clock, which it corrects by the compressed point */
  uint32_t cm_delay;
  double cm_first;                  /* local ns */
  uint32_t cm_mem;
  double cm_pts[KMM_NET_MAX_PEER];
  uint64_t cm_late;                 /* compressed INs that left after their due time */
  int64_t quiet_from, quiet_to;     /* SM: no IN for integration cycles in [from, to) */
  uint64_t ic_jump_at;              /* SM: from this global time its INs carry ic + ic_jump */
  uint32_t ic_jump;
  uint64_t step_at;                 /* SM: at this global time its clock steps by step_ns */
  int64_t step_ns;
  int step_done;
  /* SM cold start (cold 1): silent in LISTEN; a CS opens CS_WAIT, at CSO end (its permanence
   * point + cs_offset) it sends a CA (lead ns later) and waits; the first CA's permanence point
   * + ca_offset starts integration cycle 0 on its clock, then it runs as a synchronizing SM */
  int cold, cold_state;
  uint32_t cs_offset, ca_offset, cs_lead;
  double cso_end, cao_end;          /* local ns; cao_end 0 none yet */
  int cm_synced;                    /* CM: its clock set from the first IN it took */
} kmm_peer_t;

typedef struct {
  uint32_t ct_marker;
  uint16_t pcf_vl_id;
  uint8_t domain;
  int num_ch;
  int rate[KMM_MAX_CH];             /* link rate of the block's port on each channel */
  uint32_t sw_delay[KMM_MAX_CH];    /* switch latency after store, ns */
  uint32_t link_delay[KMM_MAX_CH];  /* cable delay each way, ns */
  int npeer;
  kmm_peer_t peer[KMM_NET_MAX_PEER];
  int nev;
  kmm_net_ev_t *ev;                 /* pending deliveries, sorted by t */
  uint64_t delivered_to_es, forwarded;
  /* egress ports of each switch (a peer index; the block at KMM_NET_MAX_PEER): FIFO, busy
   * until this global time (frame and IFG); the wait is in the transparent clock */
  uint64_t port_free[KMM_MAX_CH][KMM_NET_MAX_PEER + 1];
  /* PCFs go first: they wait for earlier PCFs only, as if a lower frame on the line were
   * preempted; switch_fifo 1 makes them wait for every earlier frame */
  uint64_t pcf_free[KMM_MAX_CH][KMM_NET_MAX_PEER + 1];
  int switch_fifo;
  uint64_t queued, queue_wait_max;
  /* the peers' schedule: INs with permanence at ic x ic_dur + expected_pit (global ns) */
  uint32_t ic_dur, max_tx_delay, expected_pit, precision, sm_dispatch;
  int es_pcf_check;                 /* judge the block's INs at the SM and CM peers */
  uint64_t es_pcf_n, es_pcf_out;    /* judged, out of schedule */
  uint64_t es_cs_seen, es_ca_seen;  /* the block's CS and CA frames taken by cold-start SMs */
  double es_pcf_dev_max;            /* ns */
} kmm_net_t;

void kmm_net_init(kmm_net_t *n, int num_ch, uint32_t ct_marker, uint16_t pcf_vl_id, uint8_t domain);
void kmm_net_free(kmm_net_t *n);
int kmm_net_add_peer(kmm_net_t *n, const kmm_peer_t *p);
/* the block sent f on ch with start of frame at global time t */
void kmm_net_from_es(kmm_net_t *n, int ch, const kmm_frame_t *f, uint64_t t);
/* a peer sends f on ch at global time t (start of frame on its link) */
void kmm_net_peer_send(kmm_net_t *n, int peer, int ch, const kmm_frame_t *f, uint64_t t, int err);
/* run switches and periodic peers up to global time now */
void kmm_net_run(kmm_net_t *n, uint64_t now);
/* next frame for the block on ch due by now; returns 1 and fills ev */
int kmm_net_to_es(kmm_net_t *n, int ch, uint64_t now, kmm_net_ev_t *ev);
void kmm_net_insert(kmm_net_t *n, const kmm_net_ev_t *e);
/* frame f of a peer arriving at a switch input at t: ready to leave (stored and switched) */
uint64_t kmm_net_switch_out(const kmm_net_t *n, int ch, int len, uint64_t t_in);
/* a peer's local time at global time t, and back */
double kmm_peer_local(const kmm_peer_t *p, double t);
double kmm_peer_global(const kmm_peer_t *p, double local);
/* global time: the mean of the clocks of the SMs not marked faulty (simulation time when no
 * SM has a clock of its own) */
double kmm_net_global(const kmm_net_t *n, double t);
/* a compression master with a delay on ch: INs of SMs and the block go to it alone */
int kmm_net_cm_on(const kmm_net_t *n, int ch);

#ifdef __cplusplus
}
#endif

#endif
