// Table-bus monitor: core cycles from each watched read request to its answer, against a bound.
// Default: per-VL counter reads of the statistics unit [R5], on with +tbus_mon; WATCH_VL: reads
// of the VL table (JIT apart), answered on the OR-ed bus within TBUS_TIMEOUT, on with +vl_tbus_mon.
module km_tb_tbus_mon
  import km_pkg::*;
#(
    parameter bit WATCH_VL = 1'b0,
    parameter int ACK_MAX  = 8        // statistics unit: VL requests acked within 8 cycles
) (
    input logic         clk,
    input logic         rst_n,
    input km_tbus_req_t req,
    input km_tbus_rsp_t rsp
);
  localparam string WHAT = WATCH_VL ? "VL table read" : "VL counter read";

  bit on;
  string test_name;
  int waiting;
  int wait_cycles;
  int worst;
  int worst_jit;
  bit is_jit;
  km_tbus_tag_t tag;
  longint reads;
  longint jit_reads;

  initial begin
    // $test$plusargs matches a prefix: the two names share none
    on = WATCH_VL ? $test$plusargs("vl_tbus_mon") : $test$plusargs("tbus_mon");
    if (!$value$plusargs("test=%s", test_name)) test_name = "tb";
    waiting   = 0;
    worst     = 0;
    worst_jit = 0;
    reads     = 0;
    jit_reads = 0;
  end

  function automatic bit watched(km_tbus_req_t r);
    if (r.vld == '0 || r.we) return 1'b0;
    if (WATCH_VL) return r.tbl == KM_TBL_VL;
    return r.tbl == KM_TBL_STAT && !r.addr[15];
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      waiting <= 0;
    end else if (on) begin
      if (waiting != 0) begin
        if (rsp.ack != '0) begin
          if (wait_cycles > worst) worst = wait_cycles;
          if (is_jit && wait_cycles > worst_jit) worst_jit = wait_cycles;
          if (wait_cycles > ACK_MAX)
            $error("tbus_mon: %s answered after %0d core cycles (bound %0d)", WHAT, wait_cycles,
                   ACK_MAX);
          if (WATCH_VL && rsp.ack != tag)
            $error("tbus_mon: %s answered with tag %b, request %b", WHAT, rsp.ack, tag);
          waiting <= 0;
        end else if (WATCH_VL && wait_cycles > ACK_MAX) begin
          $error("tbus_mon: %s not answered in %0d core cycles", WHAT, ACK_MAX);
          waiting <= 0;
        end else begin
          wait_cycles <= wait_cycles + 1;
        end
      end
      if (watched(req)) begin
        waiting <= 1;
        wait_cycles <= 1;
        tag <= req.vld;
        is_jit <= WATCH_VL && req.addr[2:0] == 3'(KM_VLW_JIT);
        reads++;
        if (WATCH_VL && req.addr[2:0] == 3'(KM_VLW_JIT)) jit_reads++;
      end
    end
  end

  final begin
    if (on) begin
      if (WATCH_VL)
        $display(
            "MEASURED run_%s vl_table_read_latency_max = %0d core cycles (target %0d), JIT %0d, %0d reads, %0d JIT",
            test_name, worst, ACK_MAX, worst_jit, reads, jit_reads);
      else
        $display(
            "MEASURED run_%s vl_counter_read_latency_max = %0d core cycles (target %0d), %0d reads",
            test_name, worst, ACK_MAX, reads);
      if (reads == 0) $error("tbus_mon: no %s seen", WHAT);
    end
  end
endmodule
