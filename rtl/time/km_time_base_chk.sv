// Assertions for km_time_base (simulation and lint only), bound into every instance.
module km_time_base_chk
  import km_pkg::*;
(
    input logic     clk,
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the async reset; checker only
    input logic     rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input km_time_t time_all_time_o,
    input logic     origin_apply,     // an origin taken into the counters
    input logic     sync_busy,
    input logic     host_busy,
    input logic     host_amt_vld,
    input logic     host_we
);

  /* verilator lint_off UNUSEDSIGNAL */  // cycle numbers beyond ic_num are not checked here
  km_time_t t;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     past_vld_q;  // $past is meaningful once the output register holds a counted time
  logic     out_vld_q;

  assign t = time_all_time_o;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_vld_q  <= 1'b0;
      past_vld_q <= 1'b0;
    end else begin
      out_vld_q  <= 1'b1;
      past_vld_q <= out_vld_q;
    end
  end

  // Time strictly increases, fraction included, and never steps.
  a_time_rises :
  assert property (@(posedge clk) disable iff (!rst_n) past_vld_q |-> {t.ns, t.frac} > $past(
      {t.ns, t.frac}
  ))
  else $error("km_time_base: time did not increase");

  a_time_step :
  assert property (@(posedge clk) disable iff (!rst_n) past_vld_q |-> (t.ns - $past(t.ns)) <= 64'd4)
  else $error("km_time_base: time stepped");

  // A communication cycle is a whole number of integration cycles.
  a_cc_implies_ic :
  assert property (@(posedge clk) disable iff (!rst_n) t.cc_valid |-> t.ic_valid)
  else $error("km_time_base: cc_valid without ic_valid");

  a_cc_pulse_on_ic :
  assert property (@(posedge clk) disable iff (!rst_n) t.cc_pulse |-> t.ic_pulse)
  else $error("km_time_base: cc_pulse without ic_pulse");

  a_cc_start_is_ic_start :
  assert property (@(posedge clk) disable iff (!rst_n) t.cc_pulse |-> t.cc_start == t.ic_start)
  else $error("km_time_base: cc_start differs from ic_start at a cc boundary");

  // Away from an origin load, the cycle start never runs ahead of time.
  a_ic_start_past :
  assert property (@(posedge clk) disable iff (!rst_n) past_vld_q && t.ic_pulse && !$past(
      origin_apply
  ) |-> km_time_ge(
      t.ns, t.ic_start
  ))
  else $error("km_time_base: ic_start after time at a boundary");

  a_ic_count :
  assert property (@(posedge clk) disable iff (!rst_n) past_vld_q && t.ic_pulse && !$past(
      origin_apply
  ) |-> t.ic_num == $past(
      t.ic_num
  ) + 32'd1)
  else $error("km_time_base: integration cycle number skipped");

  // The host term drains only when the sync term is idle, so the slew stays within slew_max.
  a_one_term :
  assert property (@(posedge clk) disable iff (!rst_n) host_amt_vld |-> !$past(sync_busy))
  else $error("km_time_base: both correction terms drained in one cycle");

  // a host write is added to the rest of the term in two cycles: writes come at least two apart
  a_host_we_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) host_we |=> !host_we)
  else $error("km_time_base: HOST_CORR written on consecutive cycles");

  c_host_drain :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(host_busy));

endmodule

bind km_time_base km_time_base_chk u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .time_all_time_o(time_all_time_o),
    .origin_apply   (origin_apply),
    .sync_busy      (sync_busy),
    .host_busy      (host_busy),
    .host_amt_vld   (host_amt_vld),
    .host_we        (host_all_regs_i.host_corr_we)
);
