// Table-bus monitor: core cycles from each per-VL counter request to the statistics unit's
// answer, against the unit's bound for VL counter requests [R5]. On with +tbus_mon.
module km_tb_tbus_mon
  import km_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input km_tbus_req_t req,
    input km_tbus_rsp_t rsp
);
  localparam int VL_ACK_MAX = 8;  // statistics unit: VL requests acked within 8 cycles

  bit on;
  string test_name;
  int waiting;
  int wait_cycles;
  int worst;
  longint reads;

  initial begin
    on = $test$plusargs("tbus_mon");
    if (!$value$plusargs("test=%s", test_name)) test_name = "tb";
    waiting = 0;
    worst   = 0;
    reads   = 0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      waiting <= 0;
    end else if (on) begin
      if (waiting != 0) begin
        if (rsp.ack) begin
          if (wait_cycles > worst) worst = wait_cycles;
          if (wait_cycles > VL_ACK_MAX)
            $error(
                "tbus_mon: VL counter read answered after %0d core cycles (bound %0d)",
                wait_cycles,
                VL_ACK_MAX
            );
          waiting <= 0;
        end else begin
          wait_cycles <= wait_cycles + 1;
        end
      end
      if (req.vld && req.tbl == KM_TBL_STAT && !req.we && !req.addr[15]) begin
        waiting <= 1;
        wait_cycles <= 1;
        reads++;
      end
    end
  end

  final begin
    if (on) begin
      $display(
          "MEASURED run_%s vl_counter_read_latency_max = %0d core cycles (target %0d), %0d reads",
          test_name, worst, VL_ACK_MAX, reads);
      if (reads == 0) $error("tbus_mon: no VL counter read seen");
    end
  end
endmodule
