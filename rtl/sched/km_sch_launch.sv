// Launch events of km_tt_sched [T1]: one per held frame pushed to the MAC, at dispatch -
// launch_comp[rate], as one step of the Gray count of the adapter for the frame's rate; a
// frame whose /S/ the MAC put on lane 4 steps 4 byte times earlier.
module km_sch_launch
  import km_pkg::*;
#(
    parameter int DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_RATE-1:0][15:0] launch_comp_i,
    input km_sch_pkg::tcmp_t now_i,
    input logic push_i,
    input km_sch_pkg::tcmp_t push_t_i,  // dispatch time
    input km_rate_e push_rate_i,
    // the MAC started the oldest held frame it had not reported, /S/ on lane 4 or not
    input logic held_sop_i,
    input logic sop_lane4_i,
    output logic room_o,
    output logic hold_o,  // the last frame pushed may still wait in the PHY hold
    output logic step_o,  // a launch step this cycle
    output logic step_early_o,  // that step was brought forward for a lane-4 /S/
    output logic [NUM_ADAPTER-1:0][LAUNCH_W-1:0] gray_o
);

  import km_sch_pkg::*;

  localparam int PTR_W = $clog2(DEPTH);
  // the Gray count changes two core cycles after the compare: the registered compare, then the
  // Gray register
  localparam int CORE_NS = 4;
  // /S/ on lane 4 leaves 4 byte times (3.2 ns at 10G) after its word's edge; the compare sees
  // time in 2 ns steps, so 3 ns is the nearest mean
  localparam int LANE4_NS = 3;
  localparam int CNT_W = PTR_W + 1;
  localparam int OPEN_W = CNT_W + 1;
  localparam logic [OPEN_W-1:0] OPEN_MAX = '1;

  typedef struct packed {
    tcmp_t    t;     // launch time
    km_rate_e rate;
  } launch_t;

  launch_t                                 push_entry;
  launch_t                                 head;
  logic                                    not_empty;
  logic                                    full;
  logic    [      CNT_W-1:0]               used;
  // slot of each entry in push order, for the early flags beside the FIFO (a lane-4 /S/ can
  // mark any queued entry); the FIFO keeps the same order
  logic    [      PTR_W-1:0]               wptr_q;
  logic    [      PTR_W-1:0]               rptr_q;
  logic    [      DEPTH-1:0]               early_q;
  // entries pushed whose start the MAC has not reported yet; saturates if the MAC never reports
  logic    [     OPEN_W-1:0]               open_q;
  logic    [      PTR_W-1:0]               sop_ptr;
  logic                                    sop_in_queue;
  logic                                    bring_forward;
  logic                                    head_early;
  // the head's compares of the last cycle, used while that head stays the head
  logic                                    head_kept_q;
  logic                                    due_plain_q;
  logic                                    due_early_q;
  logic                                    due;
  logic    [NUM_ADAPTER-1:0][LAUNCH_W-1:0] bin_q;
  logic    [NUM_ADAPTER-1:0][LAUNCH_W-1:0] gray_q;

  assign push_entry = '{
          t: push_t_i - tcmp_t'(launch_comp_i[push_rate_i]) - tcmp_t'(CORE_NS),
          rate: push_rate_i
      };

  km_fifo_sync #(
      .WIDTH($bits(launch_t)),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push_i),
      .push_data(push_entry),
      .pop      (due),
      .not_empty(not_empty),
      .full     (full),
      .count    (used),
      .head     (head)
  );

  // Frames leave in dispatch order, so only the oldest needs a compare; an entry brought
  // forward is due LANE4_NS early, now + LANE4_NS >= t being now >= t - LANE4_NS. The compares
  // are registered, so the pop and the FIFO behind it start from flops. A head compared last
  // cycle is still the head unless it was popped; a new head steps from its first compare on.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_kept_q <= 1'b0;
      due_plain_q <= 1'b0;
      due_early_q <= 1'b0;
    end else begin
      head_kept_q <= not_empty && !due;
      due_plain_q <= t_ge(now_i, head.t);
      due_early_q <= t_ge_add(now_i, tcmp_t'(LANE4_NS), head.t);
    end
  end

  assign head_early = early_q[rptr_q];
  assign due = head_kept_q && (head_early ? due_early_q : due_plain_q);
  assign room_o = !full;
  assign step_o = due;
  assign step_early_o = head_early;

  // The reported frame is the oldest open one: open_q entries back from the write pointer. One
  // that has already stepped is no longer queued and needs nothing.
  assign sop_ptr = wptr_q - PTR_W'(open_q);
  assign sop_in_queue  = (open_q != '0) && (open_q <= OPEN_W'(used))
                      && !(due && (sop_ptr == rptr_q));
  assign bring_forward = held_sop_i && sop_lane4_i && sop_in_queue;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_q <= '0;
    end else begin
      if (push_i) early_q[wptr_q] <= 1'b0;
      if (bring_forward) early_q[sop_ptr] <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
    end else if (push_i && !(held_sop_i && (open_q != '0))) begin
      open_q <= (open_q == OPEN_MAX) ? open_q : open_q + OPEN_W'(1);
    end else if (!push_i && held_sop_i && (open_q != '0)) begin
      open_q <= open_q - OPEN_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wptr_q <= '0;
      rptr_q <= '0;
    end else begin
      if (push_i) begin
        wptr_q <= wptr_q + PTR_W'(1);
      end
      if (due) begin
        rptr_q <= rptr_q + PTR_W'(1);
      end
    end
  end

  // Binary count per adapter, sent Gray-coded from a register so one bit changes per step.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bin_q  <= '0;
      gray_q <= '0;
    end else begin
      for (int a = 0; a < NUM_ADAPTER; a++) begin
        if (due && head.rate == km_rate_e'(a)) begin
          bin_q[a]  <= bin_q[a] + LAUNCH_W'(1);
          gray_q[a] <= (bin_q[a] + LAUNCH_W'(1)) ^ ((bin_q[a] + LAUNCH_W'(1)) >> 1);
        end
      end
    end
  end

  assign gray_o = gray_q;

  // Its /S/ has left the hold by its launch time plus the launch error; frames launch in push
  // order, so the last one pushed is the last to leave.
  logic  hold_q;
  tcmp_t release_t_q;
  tcmp_t release_t_pick;

  // The push rate comes late (bank select), so the spread is added for every rate and the sum
  // picked after the carry chain. AND-OR, not a mux: synthesis folds a mux of sums with a
  // shared operand back into one adder.
  always_comb begin
    release_t_pick = '0;
    for (int r = 0; r < NUM_RATE; r++) begin
      release_t_pick = release_t_pick | ((push_t_i + tcmp_t'(LAUNCH_SPREAD_NS[r])) &
                                         {TCMP_W{push_rate_i == km_rate_e'(r)}});
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q      <= 1'b0;
      release_t_q <= '0;
    end else if (push_i) begin
      hold_q      <= 1'b1;
      release_t_q <= release_t_pick;
    end else if (hold_q && t_ge(now_i, release_t_q)) begin
      hold_q <= 1'b0;
    end
  end

  assign hold_o = hold_q;

endmodule
