// Types and constants shared by the transmit and receive MAC and their sub-modules.
package km_mac_pkg;
  import km_pkg::*;

  /* verilator lint_off UNUSEDPARAM */  // shared constants: each importer uses some
  localparam int LANES = 8;  // XGMII lanes per word, bytes per beat
  localparam int LANE_W = $clog2(LANES);
  localparam int NBYTES_W = LANE_W + 1;  // a byte count 0..LANES
  localparam int HALF_LANES = LANES / 2;
  localparam int PACK_LANES = 2 * LANES;  // transmit packer window
  localparam int PACK_FILL_W = $clog2(PACK_LANES) + 1;  // 0..PACK_LANES

  localparam int FCS_BYTES = 4;
  localparam int MIN_PADDED = MIN_FRAME - FCS_BYTES;  // 60: destination through pad
  localparam int IFG_AFTER_T = IFG_BYTES - 1;  // /T/ counts as the first IFG byte
  localparam int DIC_MAX = 3;  // deficit idle count range 0..3 (802.3 clause 46)
  localparam int DIC_W = 2;
  // line bytes the MAC may still hold, framed or to frame, when it lets a lower-class frame be
  // decided: skid 16, chunk 8, packer 16, word 8, FCS 4, IFG 12 (units/mac.rst)
  localparam int AHEAD_MAX = 64;

  localparam logic [31:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam logic [31:0] CRC_RESIDUE = 32'hDEBB_20E3;  // register after data plus a good FCS

  // ---------------------------------------------------------------- transmit
  typedef enum logic [2:0] {
    FR_IDLE  = 3'd0,  // waiting for a sop
    FR_DATA  = 3'd1,  // frame beats
    FR_PAD   = 3'd2,  // zero pad up to 60 bytes
    FR_TAIL1 = 3'd3,  // FCS and /T/
    FR_TAIL2 = 3'd4   // rest of the IFG
  } km_txfr_e;

  typedef struct packed {
    logic       hold;  // /S/ lane of a launch-held frame
    logic       sof;   // /S/ lane
    logic       eof;   // /T/ lane: the frame's last word
    logic       c;
    logic [7:0] d;
  } km_txlane_t;

  localparam km_txlane_t TXLANE_IDLE = '{
      hold: 1'b0,
      sof: 1'b0,
      eof: 1'b0,
      c: 1'b1,
      d: XGMII_IDLE
  };

  typedef enum logic [2:0] {
    CK_PRE   = 3'd0,  // /S/, preamble, SFD
    CK_DATA  = 3'd1,  // frame bytes or pad, into the CRC
    CK_FCS   = 3'd2,  // FCS (filled in from the CRC), /T/, idles
    CK_IDLE  = 3'd3,  // rest of the IFG
    CK_ABORT = 3'd4   // /E/, /T/, idles
  } km_chunk_kind_e;

  // Up to LANES bytes from lane 0, written by the packer at its fill position (+ skip for CK_PRE)
  typedef struct packed {
    km_chunk_kind_e         kind;
    km_rate_e               rate;
    logic [LANE_W-1:0]      skip;
    logic [NBYTES_W-1:0]    n;
    km_txlane_t [LANES-1:0] lane;
  } km_txchunk_t;

  typedef struct packed {
    km_xgmii_t word;
    km_rate_e  rate;
    logic      has_sof;
    logic      has_eof;
  } km_txword_t;

  // ---------------------------------------------------------------- receive
  // Aligned word: a frame's /S/ is on lane 0; per-word classification computed by the aligner
  typedef struct packed {
    logic [63:0]         d;
    km_rate_e            rate;
    logic                odd;         // this /S/ arrived on lane 4
    logic                start;       // /S/ on lane 0
    logic                pre_ok;      // /S/, six 0x55, SFD
    logic [NBYTES_W-1:0] term;        // first control lane other than /E/, LANES if none
    logic                bad_end;     // the control at term is not /T/
    logic                ctl_err;     // an /E/ before term
    logic                da_hit;      // bytes 0-5 are the PAUSE destination
    logic                typeop_hit;  // bytes 4-7 are the PAUSE Ethertype and opcode
  } km_rxaw_t;

  // bytes enabled from lane 0
  function automatic logic [LANES-1:0] km_lane_mask(logic [NBYTES_W-1:0] n);
    logic [LANES-1:0] mask;
    for (int i = 0; i < LANES; i++) begin
      mask[i] = (NBYTES_W'(i) < n);
    end
    return mask;
  endfunction
  /* verilator lint_on UNUSEDPARAM */

  // transmit frame record, framing end to its /T/ word
  typedef struct packed {
    logic     aborted;
    logic     diag;     // the statistics unit's diagnostic frame
    km_src_e  src;
    km_cell_t head;
    km_len_t  len;
    km_len_t  octets;
  } km_txrec_t;

endpackage
