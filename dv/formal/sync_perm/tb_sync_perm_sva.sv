// Random run of km_sync_perm with the formal properties as concurrent SVA: PCFs of every type on
// every channel, competing copies per channel and type, local time across the 40-bit wrap,
// resets in the middle of traffic.
`timescale 1ns / 1ps
module tb_sync_perm_sva;
  import km_pkg::*;
  import km_sync_pkg::*;

  localparam int STEP_MAX = 4;
  localparam int MARGIN = 64;
  localparam int SLACK = 256;  // ns an offer may wait for its turn
  localparam int DEPTH = 3 * NUM_CH;
  localparam int CYCLES = 300_000;
  localparam int WATCHDOG_CYCLES = CYCLES + 50_000;  // the last epoch may overrun CYCLES

  logic                     clk = 1'b0;
  logic                     rst_n;
  km_ns_t                   now_q;
  logic        [NUM_CH-1:0] in_vld_i;
  sync_pcf_t   [NUM_CH-1:0] in_i;
  logic        [NUM_CH-1:0] in_rdy_o;
  logic                     rel_vld_o;
  sync_pcf_t                rel_o;
  sync_pcf_t                watch;
  logic                     watch_pending;  // watch not yet accepted in this epoch

  int unsigned              seed;
  int unsigned              offer_pml = 50;  // per mille of cycles a channel offers a PCF
  longint                   cycles = 0;
  longint                   accepted = 0;
  longint                   releases = 0;
  longint                   full_cycles = 0;
  longint                   watch_released = 0;
  longint                   watch_beaten = 0;
  longint                   epochs = 0;

  always #1 clk = ~clk;

  km_sync_perm u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .now_i    (now_q),
      .in_vld_i (in_vld_i),
      .in_i     (in_i),
      .in_rdy_o (in_rdy_o),
      .rel_vld_o(rel_vld_o),
      .rel_o    (rel_o)
  );

  km_sync_perm_fv #(
      .STEP_MAX(STEP_MAX),
      .MARGIN  (MARGIN)
  ) u_fv (
      .clk       (clk),
      .rst_n     (rst_n),
      .now_i     (now_q),
      .in_vld_i  (in_vld_i),
      .in_i      (in_i),
      .in_rdy_o  (in_rdy_o),
      .rel_vld_o (rel_vld_o),
      .rel_o     (rel_o),
      .watch     (watch),
      .ent_q     (u_dut.ent_q),
      .vld_q     (u_dut.vld_q),
      .cand_vld_q(u_dut.cand_vld_q),
      .cand_q    (u_dut.cand_q),
      .rr_q      (u_dut.rr_q)
  );

  function automatic logic [3:0] random_type();
    case ($urandom % 3)
      0: return PCF_IN;
      1: return PCF_CS;
      default: return PCF_CA;
    endcase
  endfunction

  // Mostly near points so that the queue fills and drains, now and then one far ahead.
  function automatic sync_pcf_t random_pcf(int c);
    sync_pcf_t p;
    km_ns_t ahead;
    ahead = km_ns_t'(MARGIN + SLACK + $urandom % 1500);
    if ($urandom % 512 == 0) ahead += km_ns_t'($urandom % 65536);
    p.perm_ns = now_q + ahead;
    p.ch = km_ch_t'(c);
    p.pcf_type = random_type();
    p.prio = 8'($urandom % 4);  // few priorities, so ties are common
    p.ic = $urandom;
    p.membership = $urandom;
    p.cnt = '0;  // equal counts: priority decides (the count key is proved by formal_sync_perm)
    return p;
  endfunction

  // Local time: 0 to STEP_MAX ns per cycle, not reset (the time base keeps counting).
  always @(posedge clk) begin
    now_q <= now_q + km_ns_t'(($urandom % 8 == 0) ? $urandom % (STEP_MAX + 1) : 2);
  end

  // Ingress side: an offer waits for its turn; one too close to its point is withdrawn.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_vld_i <= '0;
      watch_pending <= 1'b1;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (in_vld_i[c] && in_rdy_o[c] && (in_i[c] == watch)) watch_pending <= 1'b0;
        if (!in_vld_i[c] || in_rdy_o[c]
            || ((in_i[c].perm_ns - now_q) < km_ns_t'(MARGIN + 2 * STEP_MAX))) begin
          if (watch_pending && (int'(watch.ch) == c) && !(in_vld_i[c] && (in_i[c] == watch))
              && ($urandom % 16 == 0)) begin
            watch.perm_ns = now_q + km_ns_t'(MARGIN + SLACK + $urandom % 500);
            // half of the time a tie with a queued entry of the same channel: same type and
            // count and priority, and for CS and CA the same point if it is far enough ahead
            for (int i = 0; i < DEPTH; i++) begin
              if (u_dut.vld_q[i] && (u_dut.ent_q[i].ch == watch.ch) && ($urandom % 2 == 0)) begin
                watch.pcf_type = u_dut.ent_q[i].pcf_type;
                watch.prio = u_dut.ent_q[i].prio;
                watch.cnt = u_dut.ent_q[i].cnt;
                if ((u_dut.ent_q[i].perm_ns - now_q) >= km_ns_t'(MARGIN + SLACK)) begin
                  watch.perm_ns = u_dut.ent_q[i].perm_ns;
                end
              end
            end
            in_i[c] <= watch;
            in_vld_i[c] <= 1'b1;
          end else begin
            in_i[c] <= random_pcf(c);
            in_vld_i[c] <= ($urandom % 1000) < offer_pml;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    cycles++;
    if (rst_n) begin
      accepted += $countones(in_vld_i & in_rdy_o);
      if (rel_vld_o) releases++;
      if (rel_vld_o && (rel_o == watch)) watch_released++;
      if (u_dut.vld_q == '1) full_cycles++;
      if (u_fv.watch_expect_q && u_fv.watch_beaten_q && !u_fv.watch_in_queue && !u_fv.watch_in_cand)
        watch_beaten++;
    end
    if (cycles > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog");
      $finish;
    end
  end

  task automatic new_epoch();
    // the watched PCF changes only while the queue is in reset; its point is set when offered
    watch = random_pcf($urandom % NUM_CH);
    // from a PCF now and then to every channel offering every cycle
    case ($urandom % 4)
      0: offer_pml = 2;
      1: offer_pml = 10;
      2: offer_pml = 50;
      default: offer_pml = 800;
    endcase
    epochs++;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    // start a few microseconds before the 40-bit compare range wraps
    now_q = (km_ns_t'(1) << TCMP_W) - km_ns_t'(5000 + $urandom % 5000) + (km_ns_t'($urandom) << 40);
    new_epoch();
    // an edge on the reset from random initial state, so asynchronous-reset flops see it
    rst_n = 1'b1;
    #0.001;
    rst_n = 1'b0;
    #10;
    rst_n = 1'b1;
    while (cycles < CYCLES) begin
      #(2 * (1000 + $urandom % 5000));
      // reset in the middle of traffic, between edges
      #0.5;
      rst_n = 1'b0;
      new_epoch();
      #(3 + $urandom % 5);
      rst_n = 1'b1;
    end
    $display("epochs %0d, accepted %0d, released %0d, cycles full %0d", epochs, accepted, releases,
             full_cycles);
    $display("watched PCF released in %0d epochs, beaten in %0d", watch_released, watch_beaten);
    if (releases == 0 || full_cycles == 0 || watch_released == 0 || watch_beaten == 0) begin
      $display("TEST FAILED: a cover point was not hit");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
