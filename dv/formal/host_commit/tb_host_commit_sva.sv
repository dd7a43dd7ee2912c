// Random run of km_host_commit with the formal properties as concurrent SVA: commits with empty
// tables and random VL words (CRC from the spec's image order), good and bad CRCs, near and far
// targets, target moves, sync drops, settle passes, direct BANK writes, resets.
`timescale 1ns / 1ps
module tb_host_commit_sva;
  import km_pkg::*;
  import km_host_pkg::*;

  localparam int CYCLES = 400_000;
  localparam int WATCHDOG_CYCLES = CYCLES + 100_000;  // the last epoch may overrun CYCLES
  localparam int NS_PER_CYCLE = 2;
  localparam int VL_IMG_WORDS = KM_VLW_SKEW + 1;  // VL words 0 .. 4 are in the image

  logic clk = 1'b0;
  logic rst_n;
  km_regs_t regs_i;
  km_time_t time_i;
  logic bank_we_i;
  logic bank_wdata_i;
  km_rate_e [NUM_CH-1:0] rate_shadow_i;
  logic tb_vld_o;
  logic tb_rdy_i;
  km_tb_rd_t tb_o;
  logic tb_done_i;
  logic tb_timeout_i;
  logic [31:0] tb_rdata_i;
  logic settle_busy_i;
  logic old_busy_i;
  km_bank_t bank_o;
  logic shadow_locked_o;
  km_commit_status_t status_o;
  km_irq_src_t irq_o;

  int unsigned seed;
  longint cycles = 0;
  longint commits = 0;
  longint commit_swaps = 0;
  longint direct_swaps = 0;
  longint plain_hits = 0;  // target cycle starts that must swap
  longint ends = 0;  // TRANSITION ends
  longint dones = 0;  // releases of the retired bank
  longint ends_held = 0;  // cycles TRANSITION was over and a settle or old entry held DONE
  longint failures = 0;
  longint resets = 0;
  logic [31:0] vl_word[NUM_VL][VL_IMG_WORDS];
  logic [31:0] cc_len;
  km_ns_t next_start;
  int answer_wait;  // cycles to the answer of the read in flight
  logic tb_take_q;  // the last edge took a read
  int settle_wait;  // cycles settle_busy stays high
  int old_wait;  // cycles old_busy stays high
  int sync_wait;  // cycles sync_ok stays low

  always #1 clk = ~clk;

  km_host_commit u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .regs_i         (regs_i),
      .time_i         (time_i),
      .bank_we_i      (bank_we_i),
      .bank_wdata_i   (bank_wdata_i),
      .rate_shadow_i  (rate_shadow_i),
      .tb_vld_o       (tb_vld_o),
      .tb_rdy_i       (tb_rdy_i),
      .tb_o           (tb_o),
      .tb_done_i      (tb_done_i),
      .tb_timeout_i   (tb_timeout_i),
      .tb_rdata_i     (tb_rdata_i),
      .settle_busy_i  (settle_busy_i),
      .old_busy_i     (old_busy_i),
      .bank_o         (bank_o),
      .shadow_locked_o(shadow_locked_o),
      .status_o       (status_o),
      .irq_o          (irq_o)
  );

  km_host_commit_fv u_fv (
      .clk            (clk),
      .rst_n          (rst_n),
      .regs_i         (regs_i),
      .time_i         (time_i),
      .bank_we_i      (bank_we_i),
      .bank_wdata_i   (bank_wdata_i),
      .settle_busy_i  (settle_busy_i),
      .old_busy_i     (old_busy_i),
      .bank_o         (bank_o),
      .shadow_locked_o(shadow_locked_o),
      .status_o       (status_o),
      .irq_o          (irq_o),
      .swap_q         (u_dut.u_seq.swap_q),
      .recheck_q      (u_dut.u_seq.recheck_q),
      .trans_end_q    (u_dut.u_seq.trans_end_q),
      .trans_over_q   (u_dut.u_seq.trans_over_q),
      .trans_state    (u_dut.u_seq.trans_i)
  );

  // CRC-32 (IEEE, reflected), one 32-bit word as four bytes, least significant first
  function automatic logic [31:0] crc_word(logic [31:0] crc, logic [31:0] word);
    for (int b = 0; b < 32; b++) begin
      crc = ((crc ^ 32'(word[b])) & 32'd1) != 0 ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
    end
    return crc;
  endfunction

  // the commit image in the spec's order: empty tables, the VL words, the shadow port rates
  function automatic logic [31:0] image_crc();
    logic [31:0] crc = 32'hFFFF_FFFF;
    for (int c = 0; c < NUM_CH; c++) begin
      crc = crc_word(crc, 32'd0);  // dispatch count
      crc = crc_word(crc, 32'd0);  // acceptance count
    end
    for (int v = 0; v < NUM_VL; v++) begin
      for (int w = 0; w < VL_IMG_WORDS; w++) crc = crc_word(crc, vl_word[v][w]);
    end
    for (int c = 0; c < NUM_CH; c++) crc = crc_word(crc, 32'(rate_shadow_i[c]));
    return ~crc;
  endfunction

  function automatic logic [31:0] read_word(km_tb_rd_t rd);
    if (rd.addr == TBL_COUNT_ADDR) return '0;
    if (rd.tbl == KM_TBL_VL) begin
      return vl_word[32'(rd.addr)/VL_WORDS%NUM_VL][32'(rd.addr)%VL_WORDS%VL_IMG_WORDS];
    end
    return '0;
  endfunction

  // new shadow contents, only while unlocked
  task automatic new_image();
    for (int v = 0; v < NUM_VL; v++) begin
      for (int w = 0; w < VL_IMG_WORDS; w++) vl_word[v][w] = $urandom;
    end
    for (int c = 0; c < NUM_CH; c++) rate_shadow_i[c] = km_rate_e'($urandom % 3);
  endtask

  // time base: 2 ns a cycle, communication cycles of cc_len from the first boundary on
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_i.ns       <= km_ns_t'({$urandom, $urandom}) & 64'h0000_00FF_FFFF_FFFF;
      time_i.cc_valid <= 1'b0;
      time_i.cc_pulse <= 1'b0;
      time_i.cc_num   <= $urandom;
      next_start      <= '0;
    end else begin
      time_i.ns       <= time_i.ns + km_ns_t'(NS_PER_CYCLE);
      time_i.cc_pulse <= 1'b0;
      if (!time_i.cc_valid) begin
        if (cycles % 64 == 0) begin
          time_i.cc_valid <= 1'b1;
          time_i.cc_pulse <= 1'b1;
          time_i.cc_start <= time_i.ns + km_ns_t'(NS_PER_CYCLE);
          next_start      <= time_i.ns + km_ns_t'(NS_PER_CYCLE) + km_ns_t'(cc_len);
        end
      end else if (time_i.ns + km_ns_t'(NS_PER_CYCLE) >= next_start) begin
        time_i.cc_pulse <= 1'b1;
        time_i.cc_num   <= time_i.cc_num + 32'd1;
        time_i.cc_start <= next_start;
        next_start      <= next_start + km_ns_t'(cc_len);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tb_take_q <= 1'b0;
    else tb_take_q <= tb_vld_o && tb_rdy_i;
  end

  // registers, table-bus answers, settle passes, sync, driven between edges
  always @(negedge clk) begin
    cycles++;
    regs_i.commit_we <= 1'b0;
    regs_i.commit_cycle_we <= 1'b0;
    bank_we_i <= 1'b0;
    tb_done_i <= 1'b0;
    tb_timeout_i <= 1'b0;
    tb_rdata_i <= '0;
    if (!rst_n) begin
      tb_rdy_i <= 1'b0;
      answer_wait = -1;
      settle_wait = 0;
      old_wait    = 0;
      sync_wait   = 0;
      settle_busy_i  <= 1'b0;
      old_busy_i     <= 1'b0;
      time_i.sync_ok <= 1'b1;
    end else begin
      // image reads: ready after a random wait, answer 1 .. 4 cycles after the take
      tb_rdy_i <= tb_vld_o && ($urandom % 3 != 0) && answer_wait < 0;
      if (tb_take_q) answer_wait = $urandom % 4;
      if (answer_wait == 0) begin
        tb_done_i <= 1'b1;
        tb_timeout_i <= ($urandom % 2000) == 0;
        tb_rdata_i <= read_word(tb_o);
        answer_wait = -1;
      end else if (answer_wait > 0) begin
        answer_wait--;
      end
      // the buffer's settle pass after a swap, and now and then for an undo
      if (bank_o.swap || ($urandom % 5000 == 0)) settle_wait = $urandom % 3000;
      settle_busy_i <= settle_wait > 0;
      if (settle_wait > 0) settle_wait--;
      // a retired-bank TT entry still held by a scheduler, now and then past the settle
      if (bank_o.swap && ($urandom % 2 == 0)) old_wait = settle_wait + 1 + $urandom % 2000;
      old_busy_i <= old_wait > 0;
      if (old_wait > 0) old_wait--;
      if ($urandom % 20000 == 0) sync_wait = $urandom % 2000;
      time_i.sync_ok <= sync_wait == 0;
      if (sync_wait > 0) sync_wait--;
      if (!shadow_locked_o && ($urandom % 1000 == 0)) begin
        if ($urandom % 4 == 0) new_image();
        regs_i.commit_crc <= ($urandom % 8 == 0) ? $urandom : image_crc();
        regs_i.commit_cycle <= time_i.cc_num + 32'(1 + $urandom % 6);
        regs_i.commit_we <= 1'b1;
      end else if (bank_o.armed && !status_o.frozen && ($urandom % 20000 == 0)) begin
        regs_i.commit_cycle <= time_i.cc_num + 32'($urandom % 6);  // a move, near or far
        regs_i.commit_cycle_we <= 1'b1;
      end else if (!shadow_locked_o && !regs_i.en && ($urandom % 500 == 0)) begin
        bank_we_i <= 1'b1;
        bank_wdata_i <= 1'($urandom);
      end
      if (!shadow_locked_o && ($urandom % 5000 == 0)) regs_i.en <= !regs_i.en;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (regs_i.commit_we) commits++;
      if (bank_o.swap && !u_fv.direct_q) commit_swaps++;
      if (bank_o.swap && u_fv.direct_q) direct_swaps++;
      if (u_fv.trans_fell) ends++;
      if (u_fv.release_q) dones++;
      if (u_fv.plain_hit) plain_hits++;
      if (u_fv.time_over && (settle_busy_i || old_busy_i)) ends_held++;
      if (irq_o.commit_err || irq_o.commit_late) failures++;
    end
    if (cycles > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog");
      $finish;
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    regs_i = '0;
    regs_i.ic_dur = 32'd2000;
    regs_i.cc_log2 = 4'd1;
    regs_i.lead = 24'd1000;
    regs_i.commit_lead = 32'd3000;
    regs_i.transition = 32'd1500;
    regs_i.en = 1'b1;
    cc_len = regs_i.ic_dur << regs_i.cc_log2;
    time_i = '0;
    bank_we_i = 1'b0;
    bank_wdata_i = 1'b0;
    new_image();
    // an edge on the reset from random initial state, so asynchronous-reset flops see it
    rst_n = 1'b1;
    #0.001;
    rst_n = 1'b0;
    #10;
    rst_n = 1'b1;
    while (cycles < CYCLES) begin
      #(2 * (20000 + $urandom % 60000));
      // reset in the middle of a commit, between edges
      #0.5;
      rst_n = 1'b0;
      resets++;
      regs_i.transition  = 32'(500 + $urandom % 4000);
      regs_i.commit_lead = 32'(1000 + $urandom % 6000);
      #(3 + $urandom % 5);
      rst_n = 1'b1;
    end
    $display("commits %0d, commit swaps %0d, TRANSITION ends %0d, releases %0d, failures %0d",
             commits, commit_swaps, ends, dones, failures);
    $display("direct swaps %0d, plain target hits %0d, resets %0d", direct_swaps, plain_hits,
             resets);
    $display("cycles a settle pass or old entry held DONE after TRANSITION %0d", ends_held);
    if (commit_swaps == 0 || ends == 0 || dones == 0 || direct_swaps == 0 || ends_held == 0 ||
        failures == 0 || plain_hits == 0 || resets == 0) begin
      $display("TEST FAILED: a cover point was not hit");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
