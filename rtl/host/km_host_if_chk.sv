// Assertions for km_host_if: the table-bus contract as the block's owners keep it. Every word the
// request stage sends has one owner that answers once and in time, so no request times out.
module km_host_if_chk
  import km_pkg::*;
(
    input logic         clk,
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the async reset; checker only
    input logic         rst_n,
    /* verilator lint_on SYNCASYNCNET */
    /* verilator lint_off UNUSEDSIGNAL */  // only vld and ack are checked
    input km_tbus_req_t host_all_tbus_o,
    input km_tbus_rsp_t all_host_tbus_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  // one cycle short of the master's last wait cycle, so an answer never races the timeout
  localparam int ACK_MAX = TBUS_TIMEOUT - 1;
  localparam int AGE_W = $clog2(TBUS_TIMEOUT + 2);

  logic             req_vld;
  logic             ack;
  logic             open_q;  // a request sent and not yet answered
  logic [AGE_W-1:0] age_q;  // cycles since the open request's vld

  assign req_vld = host_all_tbus_o.vld != '0;
  assign ack     = all_host_tbus_i.ack != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      age_q  <= '0;
    end else begin
      open_q <= (req_vld || open_q) && !ack;
      if (req_vld) age_q <= AGE_W'(1);
      else if (open_q && age_q <= AGE_W'(ACK_MAX)) age_q <= age_q + 1'b1;
    end
  end

  // an owner still busy past the bound, or no owner for the word: the master would time out
  a_answer_bound :
  assert property (@(posedge clk) disable iff (!rst_n) open_q |-> age_q <= AGE_W'(ACK_MAX));

  // a second answer to one request (two owners of a word, or one answering twice): it would end
  // the next request, whose tag is the same
  a_one_answer :
  assert property (@(posedge clk) disable iff (!rst_n) ack |-> req_vld || open_q);

endmodule

bind km_host_if km_host_if_chk u_km_host_if_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .host_all_tbus_o(host_all_tbus_o),
    .all_host_tbus_i(all_host_tbus_i)
);
