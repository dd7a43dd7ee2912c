// Assertions for km_sch_next_in (simulation and lint only), bound into every instance.
// The next IN is counted once: never beside its held slot, never after it left for the line.
module km_sch_next_in_chk
  import km_pkg::*;
  import km_sch_pkg::*;
#(
    parameter int HELD_N = 4
) (
    input logic             clk,
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the async reset; checker only
    input logic             rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input tcmp_t            now_i,
    input logic             head_pcf_i,
    input tcmp_t            head_t_i,
    input logic             pop_i,
    input logic  [HELD_N:0] pcf_vld_o,
    input tcmp_t [HELD_N:0] pcf_t_o
);

  localparam int AGE_NS = 16;  // the output trails now by a few cycles

  for (genvar i = 0; i < HELD_N; i++) begin : g_once
    a_not_twice :
    assert property (@(posedge clk) disable iff (!rst_n)
      pcf_vld_o[HELD_N] && pcf_vld_o[i] |-> pcf_t_o[i] != pcf_t_o[HELD_N])
    else $error("km_sch_next_in: next IN counted beside its held slot");
  end

  // A PCF that left for the line is not counted again as the next IN (from the cycle the held
  // list drops it).
  logic popped_vld_q;
  tcmp_t popped_t_q;
  logic [2:0] popped_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      popped_vld_q <= 1'b0;
      popped_t_q   <= '0;
      popped_age_q <= '0;
    end else if (pop_i && head_pcf_i) begin
      popped_vld_q <= 1'b1;
      popped_t_q   <= head_t_i;
      popped_age_q <= '0;
    end else if (popped_age_q != 3'd7) begin
      popped_age_q <= popped_age_q + 1'b1;
    end
  end

  a_no_phantom :
  assert property (@(posedge clk) disable iff (!rst_n)
    popped_vld_q && popped_age_q >= 3'd2 && pcf_vld_o[HELD_N] |-> pcf_t_o[HELD_N] != popped_t_q)
  else $error("km_sch_next_in: an IN already sent is counted as the next IN");

  a_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) pcf_vld_o[HELD_N] |-> t_ge(
      pcf_t_o[HELD_N] + tcmp_t'(AGE_NS), now_i
  ))
  else $error("km_sch_next_in: next IN counted after its time");

endmodule

bind km_sch_next_in km_sch_next_in_chk #(
    .HELD_N(HELD_N)
) u_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .now_i     (now_i),
    .head_pcf_i(head_pcf_i),
    .head_t_i  (head_t_i),
    .pop_i     (pop_i),
    .pcf_vld_o (pcf_vld_o),
    .pcf_t_o   (pcf_t_o)
);
