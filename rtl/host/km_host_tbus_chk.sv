// Assertions for km_host_tbus: one request outstanding, exactly one answer (ack or timeout) per
// request, owners acknowledge only a request in flight and with its tag.
module km_host_tbus_chk
  import km_pkg::*;
(
    input logic         clk,
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the async reset; checker only
    input logic         rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic         start_i,
    input logic         idle_o,
    input logic         done_o,
    /* verilator lint_off UNUSEDSIGNAL */  // only vld (the tag) is checked
    input km_tbus_req_t host_all_tbus_o,
    /* verilator lint_on UNUSEDSIGNAL */
    input km_tbus_rsp_t all_host_tbus_i
);

  logic         req_vld;
  logic         ack;
  logic         in_flight_q;  // from the vld pulse up to the ack or the timeout
  km_tbus_tag_t tag_q;  // tag of the last request

  assign req_vld = host_all_tbus_o.vld != '0;
  assign ack     = all_host_tbus_i.ack != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_flight_q <= 1'b0;
    else if (req_vld) in_flight_q <= 1'b1;
    else if (done_o) in_flight_q <= 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tag_q <= '0;
    else if (req_vld) tag_q <= host_all_tbus_o.vld;
  end

  a_start_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start_i |-> idle_o);

  a_vld_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) req_vld |=> !req_vld);

  a_vld_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(host_all_tbus_o.vld));

  a_one_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) req_vld |-> !in_flight_q);

  // a late ack (after the timeout) or a second ack breaks the OR-ed bus
  a_ack_only_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) ack |-> (in_flight_q || req_vld) && !done_o);

  a_ack_own_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
    ack |-> all_host_tbus_i.ack == (req_vld ? host_all_tbus_o.vld : tag_q));

  a_rdata_zero_without_ack :
  assert property (@(posedge clk) disable iff (!rst_n) !ack |-> all_host_tbus_i.rdata == '0);

  a_answer_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) req_vld |-> ##[1:TBUS_TIMEOUT+1] done_o);

endmodule

bind km_host_tbus km_host_tbus_chk u_km_host_tbus_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .start_i        (start_i),
    .idle_o         (idle_o),
    .done_o         (done_o),
    .host_all_tbus_o(host_all_tbus_o),
    .all_host_tbus_i(all_host_tbus_i)
);
