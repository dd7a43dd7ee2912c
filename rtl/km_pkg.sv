// Kintamani-MAC shared types and constants: every interface between units is defined here.
// All widths derive from km_cfg_pkg (one file per shipped configuration).
package km_pkg;
  /* verilator lint_off UNUSEDPARAM */  // shared constants: not every unit or configuration uses each
  // configuration, re-exported so that units import km_pkg only
  localparam string CFG_NAME = km_cfg_pkg::CFG_NAME;
  localparam int NUM_CH = km_cfg_pkg::NUM_CH;
  localparam int NUM_VL = km_cfg_pkg::NUM_VL;
  localparam int NUM_SCHED = km_cfg_pkg::NUM_SCHED;
  localparam int NUM_ACC = km_cfg_pkg::NUM_ACC;
  localparam int BUF_BYTES = km_cfg_pkg::BUF_BYTES;

  // ---------------------------------------------------------------- sizes
  localparam int CH_W = 2;                          // channel index (up to 3 channels)
  localparam int VL_W = $clog2(NUM_VL);             // VL index = low VL_W bits of the VL ID
  localparam int SCHED_W = $clog2(NUM_SCHED);
  localparam int ACC_W = $clog2(NUM_ACC);
  localparam int BEAT_BYTES = 8;                    // 64-bit frame paths
  localparam int WORD_BYTES = 32;                   // 256-bit packet SRAM word
  localparam int CELL_BYTES = 64;                   // two words per cell
  localparam int NUM_CELLS = BUF_BYTES / CELL_BYTES;
  localparam int CELL_W = $clog2(NUM_CELLS);
  localparam int CELL_CNT_W = CELL_W + 1;           // a count of cells, 0..NUM_CELLS
  localparam int LEN_W = 11;                        // frame length in bytes
  localparam int MIN_FRAME = 64;                    // destination through FCS
  localparam int MAX_FRAME = 1518;                  // destination through FCS
  localparam int MAX_STORED = MAX_FRAME - 4;        // buffer holds destination through SN, no FCS
  localparam int MAX_FRAME_CELLS = (MAX_STORED + CELL_BYTES - 1) / CELL_BYTES;  // 24
  localparam int VL_PAD_BYTES = 59;                 // TT/RC frames padded to 59 before the SN
  localparam int TT_RING = 2;                       // TT descriptors per VL per channel
  localparam int NUM_RC_LVL = 4;                    // RC priority levels
  localparam int NUM_WIN = 8;                       // open acceptance windows per channel
  localparam int NUM_RATE = 3;
  localparam int NUM_ADAPTER = 3;                   // XGMII, GMII, MII per channel
  localparam int LAUNCH_W = 4;                      // Gray launch count per adapter
  localparam int TCMP_W = 40;                       // wrap-safe time compares (18 minutes)
  localparam int FIFO_FILL_W = 5;                   // PHY TX FIFO fill, words
  localparam int PERM_LOG = 16;                     // permanence log entries readable by the host

  // ---------------------------------------------------------------- constants
  localparam logic [15:0] ETH_PCF = 16'h891D;
  localparam logic [15:0] ETH_PAUSE = 16'h8808;
  localparam logic [15:0] ETH_DIAG = 16'h88B5;         // diagnostic frame, local experimental
  localparam logic [7:0] DIAG_FORMAT = 8'd1;            // its first payload byte
  localparam logic [15:0] PAUSE_OPCODE = 16'h0001;
  localparam logic [47:0] PAUSE_DA = 48'h0180_C200_0001;
  localparam int PCF_BYTES = 64;                    // with FCS
  localparam logic [3:0] PCF_IN = 4'd1;
  localparam logic [3:0] PCF_CS = 4'd2;
  localparam logic [3:0] PCF_CA = 4'd3;
  localparam int IFG_BYTES = 12;
  localparam int PREAMBLE_BYTES = 8;                // preamble and SFD

  // XGMII control characters
  localparam logic [7:0] XGMII_IDLE = 8'h07;
  localparam logic [7:0] XGMII_START = 8'hFB;
  localparam logic [7:0] XGMII_TERM = 8'hFD;
  localparam logic [7:0] XGMII_ERROR = 8'hFE;
  localparam logic [7:0] ETH_PREAMBLE = 8'h55;
  localparam logic [7:0] ETH_SFD = 8'hD5;

  // ---------------------------------------------------------------- scalar types
  typedef logic [63:0] km_ns_t;                     // time in integer nanoseconds
  typedef logic [CH_W-1:0] km_ch_t;
  typedef logic [NUM_CH-1:0] km_chmask_t;
  typedef logic [VL_W-1:0] km_vl_idx_t;
  typedef logic [15:0] km_vl_id_t;
  typedef logic [CELL_W-1:0] km_cell_t;
  typedef logic [CELL_CNT_W-1:0] km_cell_cnt_t;
  typedef logic [LEN_W-1:0] km_len_t;

  typedef enum logic [1:0] {
    KM_RATE_10G  = 2'd0,
    KM_RATE_1G   = 2'd1,
    KM_RATE_100M = 2'd2
  } km_rate_e;

  typedef enum logic [1:0] {
    KM_CLS_TT  = 2'd0,
    KM_CLS_RC  = 2'd1,
    KM_CLS_BE  = 2'd2,
    KM_CLS_PCF = 2'd3
  } km_class_e;

  typedef enum logic [1:0] {
    KM_TTM_RESERVE = 2'd0,                          // length-aware guard window
    KM_TTM_SHUFFLE = 2'd1,                          // no guard, TT follows the frame on the line
    KM_TTM_PREEMPT = 2'd2                           // abort and requeue the blocking lower frame
  } km_ttmode_e;

  typedef enum logic [1:0] {
    KM_ROLE_FREE = 2'd0,                            // no synchronization master: local time defines cycles
    KM_ROLE_SM   = 2'd1,
    KM_ROLE_SC   = 2'd2
  } km_role_e;

  typedef enum logic [2:0] {
    KM_SS_INTEGRATE = 3'd0,
    KM_SS_LISTEN    = 3'd1,                         // SM: coldstart timeout running
    KM_SS_CS_WAIT   = 3'd2,                         // SM: CS sent or seen, CSO running
    KM_SS_CA_WAIT   = 3'd3,                         // SM: CA sent, CAO running
    KM_SS_SYNC      = 3'd4,
    KM_SS_STABLE    = 3'd5,
    KM_SS_FREE      = 3'd6                          // free-running role
  } km_sync_state_e;

  // Transmit queue a frame is read from
  typedef enum logic [2:0] {
    KM_SRC_TT  = 3'd0,
    KM_SRC_RC0 = 3'd1,
    KM_SRC_RC1 = 3'd2,
    KM_SRC_RC2 = 3'd3,
    KM_SRC_RC3 = 3'd4,
    KM_SRC_BE  = 3'd5,
    KM_SRC_PCF = 3'd6                               // built by km_tt_sched, not from the buffer
  } km_src_e;

  // ---------------------------------------------------------------- frame streams
  // byte 0 in data[7:0] is first on the wire; empty counts unused high bytes at eop
  typedef struct packed {
    logic [63:0] data;
    logic [2:0]  empty;
    logic        sop;
    logic        eop;
  } km_beat_t;

  // XGMII lane order: lane i = d[8i+7:8i], c[i]; hold marks the first word of a held frame
  typedef struct packed {
    logic        hold;
    logic [7:0]  c;
    logic [63:0] d;
  } km_xgmii_t;

  // ---------------------------------------------------------------- time
  // Broadcast by km_time_base to every unit, registered, one copy per cycle.
  typedef struct packed {
    km_ns_t      ns;                                // local time, strictly increasing
    logic [15:0] frac;                              // fraction of a ns
    logic        ic_valid;                          // integration-cycle origin set
    logic [31:0] ic_num;
    km_ns_t      ic_start;                          // local time at the current integration cycle start
    logic        ic_pulse;                          // one cycle: an integration cycle started
    logic        cc_valid;                          // first communication-cycle boundary passed [S7]
    logic [31:0] cc_num;                            // ic_num >> cc_log2 (kept incrementally)
    km_ns_t      cc_start;
    logic        cc_pulse;                          // one cycle: a communication cycle started
    logic        sync_ok;                           // SYNC, STABLE or free-running: TT staging allowed
  } km_time_t;

  // km_sync_engine -> km_time_base
  typedef struct packed {
    logic               rate_vld;                   // load a new INC trim
    logic signed [23:0] rate_adj;                   // INC trim, 2^-24 ns per core cycle
    logic               corr_vld;                   // overwrite the sync pending term [S3]
    logic signed [39:0] corr;                       // ns with 16 fraction bits
    logic               origin_vld;                 // set the integration-cycle origin [S6]
    logic [31:0]        origin_ic;
    km_ns_t             origin_start;
    logic               origin_clear;               // sync lost: cycles coast on local time to the next origin
    logic               sync_ok;                    // level: SYNC or STABLE
  } km_tctl_t;

  // ---------------------------------------------------------------- registers
  // Host register file contents, driven by km_host_if (clk_core) to every unit. *_we fields are
  // one-cycle pulses. Per-rate arrays are indexed by km_rate_e.
  typedef struct packed {
    // global
    logic                                 en;             // block enable
    km_chmask_t                           ch_en;          // channel enables
    logic                                 bank_sel;       // active bank, written while disabled
    logic [31:0]                          ct_marker;      // critical-traffic marker, destination[47:16]
    logic [15:0]                          pcf_vl_id;      // PCF destination low bytes
    logic [47:0]                          station_mac;    // BE station address and PCF source
    logic                                 be_promisc;     // BE station filter off
    // time and synchronization
    km_role_e                             role;
    logic [7:0]                           sync_domain;
    logic [7:0]                           sync_priority;
    logic [31:0]                          own_membership; // membership bit(s) this SM sends
    logic [31:0]                          ic_dur;         // integration cycle, ns
    logic [3:0]                           cc_log2;        // communication cycle = 2^cc_log2 ICs
    logic [31:0]                          max_tx_delay;   // ns
    logic [15:0]                          precision;      // ns
    logic [31:0]                          sm_dispatch;    // SM IN dispatch offset in the IC, ns
    logic [31:0]                          expected_pit;   // expected IN permanence offset in the IC, ns
    logic [31:0]                          coldstart_timeout; // ns
    logic [31:0]                          listen_timeout;    // ns
    logic [31:0]                          cs_offset;      // CSO, ns
    logic [31:0]                          ca_offset;      // CAO, ns
    logic [23:0]                          int_window;     // integration window, ns; 0: first IN
    logic [31:0]                          memb_ignore;    // membership bits not counted
    logic [5:0]                           sync_threshold;
    logic [5:0]                           async_threshold;
    logic [4:0]                           pi_kp_shift;
    logic [4:0]                           pi_ki_shift;
    logic [23:0]                          slew_max;       // 2^-24 ns per core cycle, below INC
    logic                                 host_corr_we;
    logic signed [31:0]                   host_corr;      // ns, added once to the host pending term
    logic [NUM_CH-1:0][15:0]              wire_delay;     // ns, per port
    logic [NUM_CH-1:0][NUM_RATE-1:0][15:0] tx_delay;      // static send delay per port and rate, ns
    logic [NUM_CH-1:0][NUM_RATE-1:0][15:0] rx_delay;      // static receive delay per port and rate, ns
    // transmit scheduling
    logic [23:0]                          lead;           // TT staging lead, ns
    logic [NUM_RATE-1:0][15:0]            launch_comp;    // launch event lead per rate, ns
    logic [NUM_RATE-1:0][15:0]            path_lat;       // MAC-to-pin latency per rate, ns
    logic [31:0]                          hol_timeout;    // ns
    // buffer
    logic [5:0][CELL_CNT_W-1:0]           pool_limit;     // TX tt/rc/be, RX tt/rc/be
    logic [NUM_CH-1:0][2:0][CELL_CNT_W-1:0] ref_limit;    // replicas per channel per class tt/rc/be
    // commit
    logic                                 commit_we;      // start a commit
    logic [31:0]                          commit_cycle;   // target communication cycle
    logic                                 commit_cycle_we;
    logic [31:0]                          commit_crc;
    logic [31:0]                          commit_lead;    // ns
    logic [31:0]                          transition;     // ns
    // statistics and diagnosis
    logic                                 diag_en;
    logic [15:0]                          diag_period;    // integration cycles
    logic                                 diag_rc;        // send on an RC VL, else BE
    km_vl_idx_t                           diag_vl;
    km_chmask_t                           diag_mask;      // BE channel mask
  } km_regs_t;

  // Bank control, driven by km_host_if. Units read their RAMs from bank 'active'; the table bus
  // always addresses the other (shadow) bank.
  typedef struct packed {
    logic        active;
    logic        armed;                             // a commit is armed
    logic [31:0] target_cc;                         // switch at the start of this communication cycle
    logic        swap;                              // one cycle: active flips now
    logic        transition;                        // inside TRANSITION after a swap: either bank accepts
  } km_bank_t;

  // ---------------------------------------------------------------- table bus
  typedef enum logic [2:0] {
    KM_TBL_DISP = 3'd0,                             // per channel, owner km_tt_sched
    KM_TBL_VL   = 3'd1,                             // split by word, see KM_VLW_*
    KM_TBL_ACC  = 3'd2,                             // per channel, owner km_ingress
    KM_TBL_STAT = 3'd3,                             // counters, owner km_stats (not banked)
    KM_TBL_SYNC = 3'd4                              // permanence log, owner km_sync_engine (not banked)
  } km_tbl_e;

  // Request tag, one-hot: vld carries it and the owner's ack echoes it. The master moves to the
  // next tag after each timeout, so a late answer is told from the current request's.
  localparam int TBUS_TAG_W = 4;
  typedef logic [TBUS_TAG_W-1:0] km_tbus_tag_t;

  // vld is a one-cycle pulse whose one set bit is the request's tag; one request outstanding;
  // the owner answers exactly once within TBUS_TIMEOUT cycles with ack equal to that tag (one
  // cycle); rdata is zero while ack is zero so responses are OR-ed.
  typedef struct packed {
    km_tbus_tag_t vld;
    logic         we;
    km_tbl_e      tbl;
    km_ch_t       ch;
    logic [15:0]  addr;                             // 32-bit word address within the table
    logic [31:0]  wdata;
  } km_tbus_req_t;

  typedef struct packed {
    km_tbus_tag_t ack;
    logic [31:0]  rdata;
  } km_tbus_rsp_t;

  localparam int TBUS_TIMEOUT = 16;
  localparam logic [15:0] TBL_COUNT_ADDR = 16'h0800;   // entry count word of DISP and ACC

  // DISP entry e: word 2e = offset in the communication cycle (ns); word 2e+1 = {mode[17:16], vl[15:0]}
  // ACC entry e:  word 4e = open offset (ns), 4e+1 = close offset (ns), 4e+2 = vl index[15:0]
  // VL entry v: word 8v+w, w = KM_VLW_*; each word has one owner that acks, others snoop writes
  localparam int VL_WORDS = 8;
  localparam int KM_VLW_FLAGS = 0;   // owner km_buf_mgr: {vl_id[31:16], flags[15:0]}
  localparam int KM_VLW_SIZE = 1;    // owner km_buf_mgr: {mcfl[31:24], rc_depth[23:16], mfs[10:0]}
  localparam int KM_VLW_BAG = 2;     // owner km_rc_shaper: BAG, ns
  localparam int KM_VLW_JIT = 3;     // owner km_ingress channel 0: receive jitter tolerance, ns
  localparam int KM_VLW_SKEW = 4;    // owner km_redundancy: SKEW_MAX, ns
  // flags bits
  localparam int VLF_VALID = 0;
  localparam int VLF_TX_EN = 1;
  localparam int VLF_RX_EN = 2;
  localparam int VLF_CLS_LO = 3;     // [4:3] class: 0 TT, 1 RC
  localparam int VLF_DELIVER_ALL = 5;
  localparam int VLF_INTEGRITY = 6;  // SN integrity checking on receive
  localparam int VLF_PRIO_LO = 8;    // [9:8] RC level
  localparam int VLF_MASK_LO = 12;   // [14:12] transmit channel mask

  // Decoded VL entry (each unit keeps the fields it needs)
  typedef struct packed {
    logic        valid;
    logic        tx_en;
    logic        rx_en;
    km_class_e   cls;
    logic        deliver_all;
    logic        integrity;
    logic [1:0]  prio;
    km_chmask_t  mask;
    km_vl_id_t   vl_id;
    km_len_t     mfs;                               // destination through FCS [R11]
    logic [7:0]  rc_depth;
    logic [7:0]  mcfl;
    logic [31:0] bag;
    logic [31:0] jitter_tol;
    logic [31:0] skew_max;
  } km_vl_entry_t;

  // ---------------------------------------------------------------- statistics events
  // Per-port counter events: each unit drives the fields it owns, the others stay zero, and
  // km_top ORs the sources per channel. Octets are valid with tx / rx.
  typedef struct packed {
    logic          tx;          // km_tx_mac: frame sent
    logic          rx;          // km_rx_mac: frame received, any verdict
    logic          fcs_err;     // km_rx_mac
    logic          runt;        // km_rx_mac
    logic          oversize;    // km_rx_mac
    logic          phy_err;     // km_rx_mac
    logic          pause_rx;    // km_rx_mac
    /* verilator lint_off SYMRSVDWORD */  // a struct field, never a C++ identifier in the model
    logic          abort;       // km_tx_mac
    /* verilator lint_on SYMRSVDWORD */
    logic          underrun;    // km_phy_if
    logic          no_buffer;   // km_ingress: no RX reservation
    logic          unknown_vl;  // km_ingress
    logic          addr_drop;   // km_ingress: BE station filter
    logic          pcf_rx;      // km_sync_engine: PCF accepted
    logic          pcf_drop;    // km_sync_engine: PCF refused
    logic          hol_drop;    // km_tt_sched
    logic          tt_empty;    // km_tt_sched: empty dispatch slot
    logic          tt_late;     // km_tt_sched
    logic          tt_flush;    // km_buf_mgr: TT ring entry flushed after a switch
    logic          q_drop;      // km_buf_mgr: replica over the reference limit or ring full
    logic          shuffle_late;  // km_tt_sched: SHUFFLE frame started past its launch bound
    logic          phy_dead;    // km_phy_if: frame dropped on a dead PHY clock
    logic          sfd_drop;    // km_phy_if: GMII/MII frame without SFD dropped
    logic          adapter_drop;  // km_phy_if: frame of the non-selected receive adapter
    logic          tx_vl_drop;  // km_buf_mgr: host frame with an out-of-range VL field
    km_len_t       tx_octets;
    km_len_t       rx_octets;
  } km_port_evt_t;

  localparam int NUM_PORT_CTR = 26;   // 24 event counters + tx and rx octets

  typedef enum logic [3:0] {
    KM_VC_TX        = 4'd0,
    KM_VC_TX_DROP   = 4'd1,
    KM_VC_RX_OK     = 4'd2,
    KM_VC_TT_RX     = 4'd3,
    KM_VC_TT_DROP   = 4'd4,         // outside an acceptance window
    KM_VC_BAG_VIOL  = 4'd5,
    KM_VC_INTEGRITY = 4'd6,
    KM_VC_REDUNDANT = 4'd7,
    KM_VC_MFS_DROP  = 4'd8
  } km_vl_ctr_e;

  localparam int NUM_VL_CTR = 9;
  localparam int NUM_VLEVT_SRC = 2 + NUM_CH;        // km_buf_mgr, km_redundancy, km_ingress per channel

  typedef struct packed {
    logic       vld;
    km_vl_ctr_e ctr;
    km_vl_idx_t vl;
  } km_vl_evt_t;

  // ---------------------------------------------------------------- transmit path
  // Descriptor bound at admission [T5]; its index is the head cell
  typedef struct packed {
    km_cell_t   head;
    km_len_t    len;                                // bytes stored: destination through SN
    km_class_e  cls;
    km_vl_idx_t vl;
    km_chmask_t mask;
    logic [1:0] prio;
  } km_txdesc_t;

  // Head of one channel queue, km_buf_mgr -> km_tt_sched: index 0..3 RC0..RC3, 4 BE
  typedef struct packed {
    logic    vld;
    km_len_t len;
  } km_qhead_t;

  // km_tt_sched -> km_buf_mgr: stage the oldest TT frame of a VL for this channel
  typedef struct packed {
    km_vl_idx_t vl;
    logic       nb;                                 // dispatch entry of the armed bank
  } km_tt_pop_t;

  typedef struct packed {
    logic     hit;                                  // ring not empty
    km_cell_t head;
    km_len_t  len;
  } km_tt_pop_rsp_t;

  // km_tt_sched -> km_buf_mgr reader: send or drop the head of a queue (TT: the staged cell)
  typedef struct packed {
    km_src_e  src;
    km_cell_t head;                                 // TT only
    logic     hold;                                 // TT: launch-held
    logic     drop;                                 // HOL timeout or flush: release, do not read
  } km_rd_cmd_t;

  // Metadata beside sop of a transmit stream
  typedef struct packed {
    km_src_e    src;
    km_cell_t   head;
    km_len_t    len;
    km_vl_idx_t vl;
    logic       hold;
    km_rate_e   rate;                               // port rate this frame is sent at (set by km_tt_sched)
  } km_txmeta_t;

  // km_tx_mac -> km_buf_mgr, km_tt_sched, km_stats: one per frame, in send order
  typedef struct packed {
    logic     aborted;                              // requeue at the head of its queue
    km_src_e  src;
    km_cell_t head;
    km_len_t  len;
    km_ns_t   start_ns;                             // start of frame at the PHY interface
  } km_txdone_t;

  // PCF fields, our layout
  typedef struct packed {
    logic [31:0] ic;
    logic [31:0] membership;
    logic [7:0]  prio;
    logic [7:0]  domain;
    logic [3:0]  pcf_type;
    logic [63:0] tc;                                // transparent clock, ns x 2^16
  } km_pcf_fields_t;

  // km_sync_engine -> km_tt_sched: one PCF slot for a channel
  typedef struct packed {
    km_ns_t         dispatch_ns;                    // start of frame at the PHY interface
    km_pcf_fields_t f;                              // tc = static send delay for the port and rate
  } km_pcf_slot_t;

  // PAUSE, km_rx_mac -> km_tx_mac of the same port
  typedef struct packed {
    logic [15:0] quanta;
  } km_pause_t;

  // ---------------------------------------------------------------- receive path
  // km_rx_mac -> km_ingress, one beat per valid, never backpressured; FCS stripped
  typedef struct packed {
    km_beat_t    beat;
    km_ns_t      sfd_ns;                            // valid with sop
    km_rate_e    rate;                              // valid with sop
    logic        fcs_err;                           // valid with eop
    logic        runt;
    logic        oversize;
    logic        phy_err;
  } km_rxmac_t;

  // km_ingress -> km_buf_mgr RX writer: reserve a maximum frame at sop [R7]
  typedef struct packed {
    km_class_e cls;                                 // pool: TT, RC or BE
  } km_rxw_rsv_t;

  typedef struct packed {
    logic     ok;
    km_cell_t head;                                 // head cell when ok
  } km_rxw_rsv_rsp_t;

  // km_ingress -> km_buf_mgr RX writer: end of frame; keep or free; unused cells return
  typedef struct packed {
    logic    keep;
    km_len_t len;  // unused by the buffer: the RX queue takes it from km_rxdesc_t
  } km_rxw_fin_t;

  // km_ingress -> km_redundancy -> km_buf_mgr
  typedef struct packed {
    km_cell_t   head;
    km_len_t    len;
    km_class_e  cls;
    km_vl_idx_t vl;
    km_vl_id_t  vl_id;
    km_ch_t     ch;
    logic [7:0] sn;
    km_ns_t     sfd_ns;
    logic       fresh;                              // receive state was fresh [R2]
  } km_rxdesc_t;

  typedef struct packed {
    logic       keep;                               // deliver, else free
    km_rxdesc_t desc;
  } km_rxdeliv_t;

  // km_ingress -> km_sync_engine: a PCF with destination, Ethertype, length and FCS good
  typedef struct packed {
    km_ch_t         ch;
    km_rate_e       rate;
    km_ns_t         rx_ns;                          // SFD time stamp
    km_pcf_fields_t f;
  } km_pcf_rx_t;

  // ---------------------------------------------------------------- host streams
  // Avalon-ST TX sink contents: channel = VL index (tt, rc) or channel mask (be)
  typedef struct packed {
    km_beat_t    beat;
    logic [15:0] channel;
  } km_avst_tx_t;

  // Avalon-ST RX source contents: sideband valid with sop
  typedef struct packed {
    km_beat_t  beat;
    km_ch_t    channel;                             // receive channel
    km_vl_id_t vl_id;
    km_ns_t    ts;                                  // SFD time stamp
  } km_avst_rx_t;

  // ---------------------------------------------------------------- status and interrupts
  typedef struct packed {
    km_sync_state_e     state;
    logic [31:0]        membership;                 // last selected in-schedule membership
    logic signed [31:0] last_corr;                  // ns
    logic [15:0]        clique_events;
    logic [15:0]        integrations;
    logic [4:0]         cfg_err;                    // SYNC_CFG: frame, pit low/high, window, async
  } km_sync_status_t;

  typedef struct packed {
    logic commit_done;
    logic commit_err;       // CRC or image check failed
    logic commit_late;      // target not COMMIT_LEAD ahead [T6]
    logic sync_change;      // sync state changed
    logic stats_ovf;        // an event FIFO overflowed (sticky)
    logic rx_avail;         // a frame is waiting in an RX queue
    logic diag_sent;
  } km_irq_src_t;

  // ---------------------------------------------------------------- helpers
  /* verilator lint_off UNUSEDSIGNAL */  // compares use the low bits only, by design
  // Wrap-safe compare on the truncated width: a is at or after b.
  function automatic logic km_time_ge(km_ns_t a, km_ns_t b);
    logic [TCMP_W-1:0] diff;
    diff = a[TCMP_W-1:0] - b[TCMP_W-1:0];
    return ~diff[TCMP_W-1];
  endfunction

  function automatic logic km_cyc_ge(logic [31:0] a, logic [31:0] b);
    logic [31:0] diff;
    diff = a - b;
    return ~diff[31];
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  function automatic km_vl_entry_t km_vl_decode(logic [VL_WORDS-1:0][31:0] w);
    km_vl_entry_t e;
    e.valid = w[KM_VLW_FLAGS][VLF_VALID];
    e.tx_en = w[KM_VLW_FLAGS][VLF_TX_EN];
    e.rx_en = w[KM_VLW_FLAGS][VLF_RX_EN];
    e.cls = km_class_e'(w[KM_VLW_FLAGS][VLF_CLS_LO+:2]);
    e.deliver_all = w[KM_VLW_FLAGS][VLF_DELIVER_ALL];
    e.integrity = w[KM_VLW_FLAGS][VLF_INTEGRITY];
    e.prio = w[KM_VLW_FLAGS][VLF_PRIO_LO+:2];
    e.mask = w[KM_VLW_FLAGS][VLF_MASK_LO+:NUM_CH];
    e.vl_id = w[KM_VLW_FLAGS][31:16];
    e.mfs = w[KM_VLW_SIZE][LEN_W-1:0];
    e.rc_depth = w[KM_VLW_SIZE][23:16];
    e.mcfl = w[KM_VLW_SIZE][31:24];
    e.bag = w[KM_VLW_BAG];
    e.jitter_tol = w[KM_VLW_JIT];
    e.skew_max = w[KM_VLW_SKEW];
    return e;
  endfunction

  // ---------------------------------------------------------------- shared receive VL table
  // One km_ing_vltab serves every channel's ingress in fixed slots (doc/units/ram.rst): a
  // request at s0 of a VL frame, its fields back a fixed VLT_LAT cycles later.
  localparam int VLT_LAT = 2 * NUM_CH + 2;

  // VL receive fields of one bank, as a lookup returns them
  typedef struct packed {
    logic        valid;       // FLAGS word written and VLF_VALID set
    logic        rx_en;
    km_class_e   cls;
    logic        integrity;
    km_vl_id_t   vl_id;
    km_len_t     mfs;
    logic [7:0]  mcfl;
    logic [31:0] bag;
    logic [31:0] jitter_tol;
  } km_vl_rx_t;

  // a lookup: the VL and the bank state sampled at s0, so the answer is what s0 would have read
  typedef struct packed {
    logic       vld;
    km_vl_idx_t idx;
    logic       active;
    logic       transition;
  } km_vlt_req_t;

  // its answer: the fields of the active bank and, during TRANSITION, of the old one
  typedef struct packed {
    logic      vld;
    km_vl_rx_t act;
    km_vl_rx_t old;
  } km_vlt_rsp_t;

  /* verilator lint_on UNUSEDPARAM */
endpackage
