// Frame buffer manager internal types: client indices, descriptor format, queue and release requests.
package km_buf_pkg;
  import km_pkg::*;

  localparam int NUM_TXW = 3;  // host TX writers: tt, rc, be
  localparam int NUM_HRD = 3;  // host RX readers: tt, rc, be
  localparam int NUM_WR = NUM_TXW + NUM_CH;  // writers: TX 0..2, then RX per channel
  localparam int NUM_LRD = NUM_CH + NUM_HRD;  // link readers: TX readers, then host readers
  localparam int NUM_SRAM_CL = 2 * NUM_CH + NUM_TXW + NUM_HRD;
  localparam int NUM_LINE_CL = 2 * NUM_CH;  // packet SRAM line clients come first
  // release requesters: per-channel replica releases, writer frees, distributor, RX queues
  localparam int NUM_REL = NUM_CH + NUM_WR + 2;
  localparam int REL_DIST = NUM_CH + NUM_WR;
  localparam int REL_RXQ = NUM_CH + NUM_WR + 1;

  localparam int WORD_W = WORD_BYTES * 8;
  localparam int BEAT_W = BEAT_BYTES * 8;
  localparam int BEATS_PER_WORD = WORD_BYTES / BEAT_BYTES;
  localparam int BEATS_PER_CELL = CELL_BYTES / BEAT_BYTES;
  localparam int WORDS_PER_CELL = CELL_BYTES / WORD_BYTES;
  localparam int NCELL_W = $clog2(MAX_FRAME_CELLS + 1);
  localparam int REF_W = 2;  // refcount 0..3
  localparam int NUM_TXQ = NUM_RC_LVL + 1;  // RC0..RC3, BE
  localparam int TXQ_BE = NUM_RC_LVL;

  // pools: TX tt/rc/be, RX tt/rc/be
  localparam int NUM_POOL = 6;
  localparam int POOL_W = 3;
  localparam int POOL_TX_TT = 0;
  localparam int POOL_TX_RC = 1;
  localparam int POOL_TX_BE = 2;
  localparam int RX_POOL_BASE = 3;  // RX pool = 3 + class
  localparam int RSV_CELLS = MAX_FRAME_CELLS;  // cells reserved at every sop [R7]

  typedef logic [POOL_W-1:0] km_pool_t;
  typedef logic [NCELL_W-1:0] km_ncell_t;

  // Descriptor RAM entry, indexed by head cell. Class, mask and priority travel in queue entries.
  typedef struct packed {
    km_cell_t         tail;
    km_ncell_t        ncells;
    km_pool_t         pool;
    km_len_t          len;
    km_vl_idx_t       vl;
    logic [REF_W-1:0] refcnt;
  } km_buf_desc_t;

  // one 256-bit packet SRAM access
  typedef struct packed {
    logic              we;
    logic              bank;   // word parity within the cell
    km_cell_t          addr;
    logic [WORD_W-1:0] wdata;
  } km_sram_req_t;

  // release a replica (refcount - 1, free at zero) or free the whole frame
  typedef struct packed {
    logic     free;
    km_cell_t head;
  } km_rel_req_t;

  // push into a channel's queues
  typedef struct packed {
    km_class_e  cls;
    logic [1:0] lvl;
    km_vl_idx_t vl;
    km_chmask_t mask;  // bound mask (TT ring entry)
    km_cell_t   head;
    km_len_t    len;
  } km_txq_push_t;

  // commit epoch of the settle marks: steps at arming, a target move and a failure while armed
  localparam int EP_W = 2;
  typedef logic [EP_W-1:0] km_epoch_t;

  // TT ring entry and row (one row per VL per channel)
  typedef struct packed {
    km_cell_t   head;
    km_len_t    len;
    km_chmask_t mask;   // bound mask: the frame is unstarted while it is in all these rings
    logic       moved;  // copied for the armed bank: an old-bank pop leaves it
    logic       copy;   // appended by a settle: removed if its epoch ends without the swap
    km_epoch_t  ep;     // epoch of moved and copy: marks of another epoch are stale
  } km_ring_ent_t;

  typedef struct packed {
    logic [1:0]                 cnt;
    logic                       rd;
    km_ring_ent_t [TT_RING-1:0] ent;
  } km_ring_row_t;

  // settle action on one ring entry
  typedef enum logic [2:0] {
    SA_KEEP     = 3'd0,  // keep as is
    SA_KEEP_MV  = 3'd1,  // keep, moved set
    SA_REL      = 3'd2,  // remove and release
    SA_REL_CNT  = 3'd3,  // remove, release, count tt_flush
    SA_DROP     = 3'd4,  // remove, no release (reference moved to the RC copy)
    SA_KEEP_CLR = 3'd5   // keep, moved and copy cleared
  } km_stl_act_e;

  localparam int DELTA_W = REF_W + 1;  // signed refcount change

  // longest settle, cycles: 13 steps, 1 for the VL word register, 2 for two adds at one per 2
  // cycles, and 1 + NUM_CH for an add behind an issued release and the TX descriptor reads
  localparam int SETTLE_MAX = 17 + NUM_CH;

  // settle request to one channel: probe (answer the row) or write (actions and appends)
  typedef struct packed {
    logic                       probe;
    km_vl_idx_t                 vl;
    km_stl_act_e [TT_RING-1:0]  act;       // by age: 0 the oldest entry
    logic [1:0]                 app_n;
    km_ring_ent_t [TT_RING-1:0] app;
    logic [1:0]                 app_drop;  // appends that did not fit: q_drop
    km_epoch_t                  ep;        // epoch of the decision, for SA_KEEP_MV
  } km_stl_req_t;

  // read job for a channel reader
  typedef struct packed {
    km_src_e  src;
    km_cell_t head;
    logic     hold;
  } km_rd_job_t;

  // transmit done as km_buf_txq keeps it
  typedef struct packed {
    logic     aborted;
    km_src_e  src;
    km_cell_t head;
    km_len_t  len;
  } km_done_ent_t;

  // linked-queue operations
  typedef enum logic [1:0] {
    LQ_PUSH       = 2'd0,
    LQ_PUSH_FRONT = 2'd1,
    LQ_POP        = 2'd2
  } km_lq_op_e;

endpackage
