// Host interface address map: window decode, register offsets and the statistics table split
// (km_host_if and km_stats both decode from here; include/km_regs.h is the software view).
package km_host_pkg;
  import km_pkg::*;

  localparam int WB_ADR_W = 18;  // wb_adr_i[19:2]
  localparam int WIN_W = 4;  // A[19:16]
  localparam int WIN_WORD_W = 14;  // A[15:2]
  localparam int CH_WORD_W = 12;  // DISP, ACC: A[13:2]

  typedef enum logic [WIN_W-1:0] {
    WIN_REGS     = 4'd0,
    WIN_VL       = 4'd1,
    WIN_DISP     = 4'd2,
    WIN_ACC      = 4'd3,
    WIN_VL_CTR   = 4'd4,
    WIN_PORT_CTR = 4'd5,
    WIN_PERM_LOG = 4'd6
  } km_win_e;

  // Wishbone request and response as they cross the clock boundary
  typedef struct packed {
    logic                we;
    logic [WB_ADR_W-1:0] adr;    // word address, A[19:2]
    logic [31:0]         wdata;
    logic [3:0]          sel;
  } km_host_req_t;

  typedef struct packed {
    logic        err;
    logic [31:0] rdata;
  } km_host_rsp_t;

  // KM_TBL_STAT word address: bit 15 clear = per-VL counter 16 * vl + ctr, set = port side
  localparam int STAT_PORT_BIT = 15;
  localparam int VL_CTR_STRIDE_LOG2 = 4;  // 16 words per VL, NUM_VL_CTR used
  localparam int PORT_STRIDE_LOG2 = 5;  // 32 words per port
  localparam int NUM_PORT_WORDS = 28;  // 19 event counters, octets lo/hi, 5 more event counters
  localparam int PORT_EVT2_BASE = 23;  // word of the 20th event counter (shuffle_late)
  localparam int PORT_TX_OCT_LO = 19;
  localparam int PORT_TX_OCT_HI = 20;
  localparam int PORT_RX_OCT_LO = 21;
  localparam int PORT_RX_OCT_HI = 22;
  localparam logic [15:0] STAT_STATUS_WORD = 16'h8100;  // [0] sticky event FIFO overflow

  // register offsets (bytes, window 0)
  localparam logic [15:0] R_ID = 16'h0000;
  localparam logic [15:0] R_VERSION = 16'h0004;
  localparam logic [15:0] R_CFG0 = 16'h0008;
  localparam logic [15:0] R_CFG1 = 16'h000C;
  localparam logic [15:0] R_CFG2 = 16'h0010;
  localparam logic [15:0] R_CTRL = 16'h0020;
  localparam logic [15:0] R_CH_EN = 16'h0024;
  localparam logic [15:0] R_BANK = 16'h0028;
  localparam logic [15:0] R_RATE = 16'h002C;
  localparam logic [15:0] R_RATE_ACTIVE = 16'h0030;
  localparam logic [15:0] R_CT_MARKER = 16'h0034;
  localparam logic [15:0] R_PCF_VL_ID = 16'h0038;
  localparam logic [15:0] R_STATION_MAC_LO = 16'h003C;
  localparam logic [15:0] R_STATION_MAC_HI = 16'h0040;
  localparam logic [15:0] R_SYNC_CTRL = 16'h0100;
  localparam logic [15:0] R_OWN_MEMBERSHIP = 16'h0104;
  localparam logic [15:0] R_IC_DUR = 16'h0108;
  localparam logic [15:0] R_CC_LOG2 = 16'h010C;
  localparam logic [15:0] R_MAX_TX_DELAY = 16'h0110;
  localparam logic [15:0] R_PRECISION = 16'h0114;
  localparam logic [15:0] R_SM_DISPATCH = 16'h0118;
  localparam logic [15:0] R_EXPECTED_PIT = 16'h011C;
  localparam logic [15:0] R_COLDSTART_TIMEOUT = 16'h0120;
  localparam logic [15:0] R_LISTEN_TIMEOUT = 16'h0124;
  localparam logic [15:0] R_CS_OFFSET = 16'h0128;
  localparam logic [15:0] R_CA_OFFSET = 16'h012C;
  localparam logic [15:0] R_THRESHOLDS = 16'h0130;
  localparam logic [15:0] R_PI_SHIFT = 16'h0134;
  localparam logic [15:0] R_SLEW_MAX = 16'h0138;
  localparam logic [15:0] R_HOST_CORR = 16'h013C;
  localparam logic [15:0] R_WIRE_DELAY = 16'h0140;  // + 4 * port
  localparam logic [15:0] R_TX_DELAY = 16'h0150;  // + 16 * port + 4 * rate
  localparam logic [15:0] R_RX_DELAY = 16'h0180;  // + 16 * port + 4 * rate
  localparam logic [15:0] R_TIME_LO = 16'h01C0;
  localparam logic [15:0] R_TIME_HI = 16'h01C4;
  localparam logic [15:0] R_IC_NUM = 16'h01C8;
  localparam logic [15:0] R_CC_NUM = 16'h01CC;
  localparam logic [15:0] R_TIME_STATUS = 16'h01D0;
  localparam logic [15:0] R_SYNC_STATE = 16'h01D4;
  localparam logic [15:0] R_SYNC_MEMBERSHIP = 16'h01D8;
  localparam logic [15:0] R_SYNC_LAST_CORR = 16'h01DC;
  localparam logic [15:0] R_SYNC_EVENTS = 16'h01E0;
  localparam logic [15:0] R_INT_WINDOW = 16'h01E4;
  localparam logic [15:0] R_MEMB_IGNORE = 16'h01E8;
  localparam logic [15:0] R_SYNC_CFG = 16'h01EC;
  localparam logic [15:0] R_LEAD = 16'h0200;
  localparam logic [15:0] R_HOL_TIMEOUT = 16'h0204;
  localparam logic [15:0] R_LAUNCH_COMP = 16'h0210;  // + 4 * rate
  localparam logic [15:0] R_PATH_LAT = 16'h0220;  // + 4 * rate
  localparam logic [15:0] R_POOL_LIMIT = 16'h0300;  // + 4 * pool
  localparam logic [15:0] R_REF_LIMIT = 16'h0320;  // + 16 * channel + 4 * class
  localparam logic [15:0] R_COMMIT = 16'h0400;
  localparam logic [15:0] R_COMMIT_CYCLE = 16'h0404;
  localparam logic [15:0] R_COMMIT_CRC = 16'h0408;
  localparam logic [15:0] R_COMMIT_LEAD = 16'h040C;
  localparam logic [15:0] R_TRANSITION = 16'h0410;
  localparam logic [15:0] R_COMMIT_STATUS = 16'h0414;
  localparam logic [15:0] R_IRQ_STATUS = 16'h0500;
  localparam logic [15:0] R_IRQ_ENABLE = 16'h0504;
  localparam logic [15:0] R_DIAG_CTRL = 16'h0600;
  localparam logic [15:0] R_DIAG_PERIOD = 16'h0604;

  localparam int PORT_STRIDE = 16;  // bytes between ports in the per-port delay and limit arrays
  localparam int RATE_STRIDE = 4;
  localparam int NUM_POOL = 6;
  localparam int NUM_REF_CLS = 3;

  // COMMIT_STATUS fields
  localparam int CST_ARMED = 0;
  localparam int CST_LOCKED = 1;
  localparam int CST_TRANSITION = 2;
  localparam int CST_CHECKING = 3;
  localparam int CST_DONE = 4;
  localparam int CST_FAILED = 5;
  localparam int CST_FROZEN = 6;  // past the point of no return: the swap lands on the target
  localparam int CST_ACTIVE = 8;
  localparam int CST_CODE_LO = 12;  // [16:12] km_commit_code_e
  localparam int CST_CH_LO = 20;  // [21:20] channel of a table error
  localparam int CST_ENTRY_LO = 24;  // [31:24] entry index of a table error, low 8 bits
  localparam int CST_ENTRY_W = 8;

  // why the last commit failed
  typedef enum logic [4:0] {
    KM_CMT_OK          = 5'd0,
    KM_CMT_CRC         = 5'd1,   // image CRC differs from COMMIT_CRC
    KM_CMT_DISP_COUNT  = 5'd2,   // dispatch count above NUM_SCHED
    KM_CMT_DISP_ORDER  = 5'd3,   // offset not above the previous entry's
    KM_CMT_DISP_RANGE  = 5'd4,   // offset not below the communication-cycle length
    KM_CMT_ACC_COUNT   = 5'd5,   // acceptance count above NUM_ACC
    KM_CMT_ACC_ORDER   = 5'd6,   // open offset below the previous entry's
    KM_CMT_ACC_EMPTY   = 5'd7,   // open not below close
    KM_CMT_ACC_WINDOWS = 5'd8,   // more than NUM_WIN windows occupied at once [R8]
    KM_CMT_BUS         = 5'd9,   // table-bus timeout while reading the image
    KM_CMT_LATE        = 5'd10,  // target not COMMIT_LEAD ahead when arming [T6]
    KM_CMT_RECHECK     = 5'd11,  // COMMIT_CYCLE write or cycle jump while armed: lead lost [S4]
    KM_CMT_NO_CYCLE    = 5'd12,  // no communication-cycle origin (cc_valid low)
    KM_CMT_CC_LEN      = 5'd13,  // IC_DUR or CC_LOG2 changed between COMMIT and the swap
    KM_CMT_SYNC_LOST   = 5'd14,  // target cycle reached without sync_ok
    KM_CMT_NEXT_FIELD  = 5'd15,  // dispatch selector or free-by time wrong
    KM_CMT_LEAD_SHORT  = 5'd16   // LEAD or COMMIT_LEAD too short for the port rate
  } km_commit_code_e;

  typedef struct packed {
    logic            armed;
    logic            locked;
    logic            in_transition;
    logic            checking;
    logic            frozen;
    logic            done;
    logic            failed;
    km_commit_code_e code;
    km_ch_t          err_ch;
    logic [7:0]      err_entry;
  } km_commit_status_t;

  // commit image read through the host table-bus master (reads only)
  typedef struct packed {
    km_tbl_e     tbl;
    km_ch_t      ch;
    logic [15:0] addr;
  } km_tb_rd_t;

  // what an image word is, for the checks
  typedef enum logic [2:0] {
    KM_IMG_PLAIN      = 3'd0,  // CRC only
    KM_IMG_DISP_CNT   = 3'd1,
    KM_IMG_DISP_OFF   = 3'd2,
    KM_IMG_ACC_CNT    = 3'd3,
    KM_IMG_ACC_OPEN   = 3'd4,
    KM_IMG_ACC_CLOSE  = 3'd5,
    KM_IMG_WRAP_OPEN  = 3'd6,  // second look at a window, as it recurs in the next cycle: no CRC
    KM_IMG_WRAP_CLOSE = 3'd7
  } km_img_kind_e;

  localparam int IMG_ENT_W = (SCHED_W > ACC_W) ? SCHED_W : ACC_W;  // dispatch or acceptance entry
  localparam int CC_LEN_W = 48;  // ic_dur << cc_log2: 32 + 15 bits

  // ingress window retire lag per rate, for the commit's window-register check
  localparam int RETIRE_LAG_10G_NS = 128;
  localparam int RETIRE_LAG_1G_NS = 512;
  localparam int RETIRE_LAG_100M_NS = 4096;

  localparam logic [31:0] ID_VALUE = 32'h4B4D_4143;  // "KMAC"
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

endpackage
