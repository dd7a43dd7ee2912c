// Bound checker for km_buf_settle: a settle takes at most SETTLE_MAX cycles, a pop held for a
// settle waits at most NUM_CH + 1 settles (the one in flight, then one per channel round robin),
// settle writes keep the epoch, no mark of another epoch is written back, the post-swap pass
// leaves none, and no swap steps the epoch.
module km_buf_settle_chk
  import km_pkg::*;
  import km_buf_pkg::*;
#(
    parameter int NE = NUM_CH * TT_RING  // ring entries of one VL over all channels
) (
    input logic                                  clk,
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the async reset; checker only
    input logic                                  rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic        [NUM_CH-1:0]              pop_need,
    input logic                                  st_busy,
    input logic                                  void_now,
    input logic                                  settle_start,
    input logic        [       3:0]              state,
    input logic        [NUM_CH-1:0]              stl_vld_o,
    input km_stl_req_t [NUM_CH-1:0]              stl_o,
    input km_epoch_t                             st_ep_q,
    input logic                                  swap,
    input logic                                  epoch_step,
    input logic                                  settle_busy_o,
    input logic                                  writing,
    input logic                                  st_clear_q,
    input logic        [    NE-1:0]              ent_in_q,
    input logic        [    NE-1:0]              stale_mk_q,
    input logic        [    NE-1:0]              marked_q,
    input km_stl_act_e [NUM_CH-1:0][TT_RING-1:0] act_q
);
  localparam int STEP_W = 2;
  localparam int STEP_MAX = 2;  // a pass's own step, then at most one failure
  localparam int CNT_W = 4;
  localparam int BOUND = NUM_CH + 1;
  localparam int CYC_W = $clog2(SETTLE_MAX + 2);

  // cycles of the settle in flight, its start cycle in IDLE included, and per state for the report
  logic        [CYC_W-1:0] cyc_q;
  int unsigned             in_state[16];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cyc_q <= '0;
    else if (settle_start) cyc_q <= CYC_W'(1);
    else if (st_busy && (cyc_q != '1)) cyc_q <= cyc_q + 1'b1;
  end

  always @(posedge clk) begin
    if (settle_start) for (int i = 0; i < 16; i++) in_state[i] <= 0;
    else if (st_busy) in_state[state] <= in_state[state] + 1;
  end

  // +km_settle_cycles_off: the unit bench's over-rate run, which pops past the specified rate,
  // measures the settle length instead of asserting it
  bit cycles_check_on;
  initial cycles_check_on = !$test$plusargs("km_settle_cycles_off");

  a_settle_cycles :
  assert property (@(posedge clk) disable iff (!rst_n || !cycles_check_on)
      st_busy |-> int'(cyc_q) < SETTLE_MAX)
  else
    $error(
        "settle past %0d cycles, per state from VLRD: %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
        SETTLE_MAX,
        in_state[1],
        in_state[2],
        in_state[3],
        in_state[4],
        in_state[5],
        in_state[6],
        in_state[7],
        in_state[8],
        in_state[9],
        in_state[10]
    );

  logic [NUM_CH-1:0][CNT_W-1:0] waited_q;  // settles seen by a held pop, the first one included

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waited_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        // a swap or an epoch step may settle a held pop twice: the bound is for steady operation
        if (!pop_need[c] || void_now) waited_q[c] <= '0;
        else if (waited_q[c] == '0) waited_q[c] <= CNT_W'(st_busy) + CNT_W'(settle_start);
        else if (settle_start && (waited_q[c] != '1)) waited_q[c] <= waited_q[c] + 1'b1;
      end
    end
  end

  // epoch steps while a pass runs: two bits of epoch stay unique while at most two fall in one
  logic [STEP_W-1:0] steps_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) steps_q <= '0;
    else if (!settle_busy_o && !epoch_step) steps_q <= '0;
    else if (epoch_step && (steps_q != '1)) steps_q <= steps_q + 1'b1;
  end

  a_steps_per_pass :
  assert property (@(posedge clk) disable iff (!rst_n) int'(steps_q) <= STEP_MAX);

  a_swap_no_step :
  assert property (@(posedge clk) disable iff (!rst_n) !(swap && epoch_step));

  for (genvar e = 0; e < NE; e++) begin : g_ent
    // a kept entry's mark of another epoch is cleared by whatever settle meets it
    a_no_stale_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
      writing && ent_in_q[e] && stale_mk_q[e] |-> act_q[e/TT_RING][e%TT_RING] != SA_KEEP);

    // the post-swap pass's settle of a VL is its last of the commit: no mark kept
    a_pass_clears :
    assert property (@(posedge clk) disable iff (!rst_n)
      writing && st_clear_q && ent_in_q[e] |->
      act_q[e/TT_RING][e%TT_RING] != SA_KEEP_MV &&
      !(marked_q[e] && act_q[e/TT_RING][e%TT_RING] == SA_KEEP));
  end

  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
    a_pop_wait_bound :
    assert property (@(posedge clk) disable iff (!rst_n) int'(waited_q[c]) <= BOUND);

    // a ring write marks in the epoch it was decided in
    a_write_epoch :
    assert property (@(posedge clk) disable iff (!rst_n)
      stl_vld_o[c] && !stl_o[c].probe |-> stl_o[c].ep == st_ep_q);
  end
endmodule

bind km_buf_settle km_buf_settle_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .pop_need(pop_need),
    .st_busy(st_busy),
    .void_now(void_now),
    .settle_start(st_state_q == ST_IDLE && (pop_start != '0 || pass_start) && !pass_restart_q),
    .state(st_state_q),
    .stl_vld_o(stl_vld_o),
    .stl_o(stl_o),
    .st_ep_q(st_ep_q),
    .swap(host_all_bank_i.swap),
    .epoch_step(epoch_step),
    .settle_busy_o(settle_busy_o),
    .writing(st_state_q == ST_WRITE),
    .st_clear_q(st_clear_q),
    .ent_in_q(ent_in_q),
    .stale_mk_q(stale_mk_q),
    .marked_q(marked_q),
    .act_q(act_q)
);
