// Types shared by the ingress sub-modules.
package km_ing_pkg;
  import km_pkg::*;

  typedef logic [TCMP_W-1:0] ing_tcmp_t;  // truncated time for wrap-safe compares

  // VL receive fields kept by each ingress channel (the shared table's answer type)
  typedef km_vl_rx_t ing_vl_t;

  // One acceptance window, absolute times
  typedef struct packed {
    ing_tcmp_t  open_ns;
    ing_tcmp_t  close_ns;
    km_vl_idx_t vl;
  } ing_win_t;

  typedef enum logic [2:0] {
    ING_OK      = 3'd0,
    ING_MAC_ERR = 3'd1,  // already counted by the MAC
    ING_NOBUF   = 3'd2,  // beat FIFO overflow inside the frame
    ING_MFS     = 3'd3,
    ING_TT      = 3'd4,
    ING_BAG     = 3'd5,
    ING_SN      = 3'd6
  } ing_reason_e;

  // Rule set of one bank, taken at sop. During TRANSITION the old bank's set rides beside the
  // active one and a frame passes if either set passes [S1]; otherwise the old set is not ok.
  localparam int NUM_RULE = 2;
  // km_redundancy compiles this package too and uses no rule index
  /* verilator lint_off UNUSEDPARAM */
  localparam int RULE_ACT = 0;  // active bank
  localparam int RULE_OLD = 1;  // the bank before the last swap, only while transition
  /* verilator lint_on UNUSEDPARAM */

  typedef struct packed {
    logic        ok;          // entry valid, rx_en, tag match, TT or RC
    km_class_e   cls;
    logic        integrity;
    km_len_t     mfs;
    logic [7:0]  mcfl;
    logic [31:0] bag;
    ing_tcmp_t   t_plus_jit;  // SFD time + jitter tolerance, for the GCRA test
  } ing_rule_t;

  // Frame context from sop, carried to the verdict
  typedef struct packed {
    logic                     is_vl;   // some rule set knows the VL
    km_class_e                cls;     // pool and queue: the active set's class if it knows the VL
    km_vl_idx_t               vl;
    km_vl_id_t                vl_id;
    ing_rule_t [NUM_RULE-1:0] rule;
    logic                     win_ok;  // TT: an open window of this VL took the frame
    km_ns_t                   sfd_ns;
  } ing_ctx_t;

  // End-of-frame facts joined with the context
  typedef struct packed {
    ing_ctx_t   ctx;
    km_len_t    len;
    logic [7:0] sn;
    logic       mac_err;
    logic       trunc;
  } ing_eof_t;

  typedef struct packed {
    ing_reason_e reason;
    logic        is_vl;
    km_class_e   cls;
    km_vl_idx_t  vl;
    km_vl_id_t   vl_id;
    km_len_t     len;
    logic [7:0]  sn;
    km_ns_t      sfd_ns;
    logic        fresh;
  } ing_verdict_t;

  // A beat in the ingress delay line from s1 to the frame stage, with its s0 classification
  typedef struct packed {
    km_rxmac_t mac;
    logic      is_ct;    // destination has CT_MARKER
    logic      is_pcf;   // destination is the PCF VL
    logic      be_pass;  // station, broadcast or promiscuous
  } ing_stage_t;

  // Beat FIFO entry: the pool class rides with sop
  typedef struct packed {
    km_beat_t  beat;
    km_class_e cls;
  } ing_fbeat_t;

endpackage
