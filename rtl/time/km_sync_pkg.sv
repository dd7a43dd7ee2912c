// Types shared by the sync engine sub-modules.
package km_sync_pkg;
  import km_pkg::*;

  typedef logic [TCMP_W-1:0] sync_tcmp_t;

  localparam int MEMB_CNT_W = 6;  // 0..32 membership bits

  // Key of an IN: membership count first, then sync priority; a tie keeps the earlier IN
  function automatic logic [MEMB_CNT_W+7:0] sync_in_key(logic [MEMB_CNT_W-1:0] cnt,
                                                        logic [7:0] prio);
    return {cnt, prio};
  endfunction

  // An accepted PCF waiting for its permanence point
  typedef struct packed {
    km_ns_t                perm_ns;     // permanence point, local time
    km_ch_t                ch;
    logic [3:0]            pcf_type;
    logic [7:0]            prio;
    logic [31:0]           ic;
    logic [31:0]           membership;
    logic [MEMB_CNT_W-1:0] cnt;         // bits set in membership, ignored bits masked off
  } sync_pcf_t;

  // A released PCF with its place in the integration cycle
  typedef struct packed {
    sync_pcf_t          pcf;
    logic signed [31:0] position;   // permanence point - ic_start, ns
    logic signed [31:0] deviation;  // position - expected_pit, ns
    logic               in_sched;   // IN, cycle number matches, |deviation| <= precision
  } sync_eval_t;

  // PCF send request from the protocol
  typedef enum logic [1:0] {
    SYNC_TX_NONE = 2'd0,
    SYNC_TX_CS   = 2'd1,
    SYNC_TX_CA   = 2'd2
  } sync_tx_req_e;

endpackage
