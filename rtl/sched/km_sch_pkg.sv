// Types and helpers shared by the km_tt_sched sub-modules.
package km_sch_pkg;
  import km_pkg::*;

  typedef logic [TCMP_W-1:0] tcmp_t;  // truncated time, wrap-safe compares

  localparam int NUM_LOWER = 5;  // lower queues in buf_sch_qhead_i: RC0..RC3, BE
  localparam int LOWER_W = $clog2(NUM_LOWER);
  localparam int BE_IDX = 4;
  localparam int DUR_W = 20;  // line time of one frame, ns: up to 1,538 bytes x 80 ns
  localparam int LAT_W = 20;  // latencies and leads, ns
  localparam int SETTLE = 6;  // cycles for the projection and guard pipes before a decision
  localparam int PCF_WAIT_W = 24;  // a PCF's wait for the line, ns: up to 16.7 ms, saturating

  // The MAC packs frames into 8-byte words: a held frame starts on lane 0, and a frame after an
  // idle line follows the partly idle IFG word still in the packer, so either may go up to
  // 7 byte times after the plain projection; one more byte time covers the PHY clock phase.
  // 100M, 1G, 10G.
  localparam logic [NUM_RATE-1:0][LAT_W-1:0] LANE_PAD_NS = {LAT_W'(640), LAT_W'(64), LAT_W'(7)};
  // Line time after an abort decision: the MAC waits up to one word for an output slot, then
  // /E/ /T/ (16 bytes) and the IFG (12), plus 16 ns of our pipeline and the lane pad of the
  // held frame after it. 100M, 1G, 10G.
  localparam logic [NUM_RATE-1:0][LAT_W-1:0] ABORT_TAIL_NS = {
    LAT_W'(2896 + 640), LAT_W'(304 + 64), LAT_W'(45 + 7)
  };
  // Launch-error bound in silicon (spec, launch): a TT frame starting later than dispatch + this
  // is counted late. 100M, 1G, 10G.
  localparam logic [NUM_RATE-1:0][LAT_W-1:0] LAUNCH_BOUND_NS = {LAT_W'(48), LAT_W'(24), LAT_W'(16)};
  // Launch error in silicon, T / 2 + 1 ns rounded up (units/sched.rst, launch): a held frame's /S/
  // has left the PHY hold by its launch time + this. 100M, 1G, 10G.
  localparam logic [NUM_RATE-1:0][LAT_W-1:0] LAUNCH_SPREAD_NS = {LAT_W'(21), LAT_W'(5), LAT_W'(5)};
  // Abort trigger margins: on the trigger itself, and for the restart of the stream (discard).
  localparam int ABORT_EARLY_NS = 16;
  localparam int STREAM_LAT_NS = 16;

  // Earliest dispatch of one guard kind
  typedef struct packed {
    logic  vld;
    tcmp_t t;
  } guard_t;

  // A held frame: a staged TT frame (head, len, vl) or a PCF slot (fields)
  typedef struct packed {
    tcmp_t          t;       // dispatch time, start of frame at the PHY
    guard_t         res;     // TT: free-by times of the next RESERVE and PREEMPT entry
    guard_t         pre;
    logic           is_pcf;
    km_ttmode_e     mode;    // TT entries only
    km_cell_t       head;
    km_len_t        len;
    km_vl_idx_t     vl;
    logic           bank;    // TT: its entry's bank; goes at that bank's port rate
    km_pcf_fields_t pcf;
  } held_t;

  function automatic logic t_ge(tcmp_t a, tcmp_t b);
    tcmp_t diff;
    diff = a - b;
    return ~diff[TCMP_W-1];
  endfunction

  // sign of a - b - c and of a + b - c: one carry-save step and one carry chain each
  function automatic logic t_ge_sum(tcmp_t a, tcmp_t b, tcmp_t c);
    tcmp_t diff;
    diff = a - b - c;
    return ~diff[TCMP_W-1];
  endfunction

  function automatic logic t_ge_add(tcmp_t a, tcmp_t b, tcmp_t c);
    tcmp_t diff;
    diff = a + b - c;
    return ~diff[TCMP_W-1];
  endfunction

  function automatic guard_t guard_min(guard_t a, guard_t b);
    if (!a.vld || (b.vld && !t_ge(b.t, a.t))) begin
      return b;
    end
    return a;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */  // the helpers look at the sort key fields only
  // a leaves before b: earlier dispatch, or TT before PCF on equal times [T4]
  function automatic logic held_precedes(held_t a, held_t b);
    return !t_ge(a.t, b.t) || ((a.t == b.t) && !a.is_pcf && b.is_pcf);
  endfunction

  // Only RESERVE entries guard the line; a PCF leaves late instead and carries its wait in tc
  function automatic logic held_guards(held_t a);
    return !a.is_pcf && (a.mode == KM_TTM_RESERVE);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
