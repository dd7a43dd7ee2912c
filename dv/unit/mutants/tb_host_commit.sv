// km_host_commit with its image checker and sequencer (bench configuration, both ports at 1G, no
// cycle origin): commit images served by a table-bus model, each ending in the code the register
// map gives: count words over the table size, a wrong CRC, free-by words at the dmin edge, and
// good images that reach the arm step and fail it for want of a cycle origin.
module tb_host_commit;
  import km_pkg::*;
  import km_host_pkg::*;

  localparam int IMG_BYTES_MAX = 4096;

  import "DPI-C" function int unsigned ref_crc32(
    input byte unsigned bytes[IMG_BYTES_MAX],
    input int len
  );
  localparam int TB_LATENCY = 2;  // owner answer, cycles after the request is taken
  localparam int COMMIT_WAIT = 20000;
  localparam int IC_DUR = 100000;
  localparam int LEAD = 13000;
  localparam int COMMIT_LEAD = 40000;
  localparam int DMIN_1G = 736;  // 92 bytes at 1G, ns
  localparam int CODE_CRC = 1;
  localparam int CODE_DISP_COUNT = 2;
  localparam int CODE_ACC_COUNT = 5;
  localparam int CODE_NO_CYCLE = 12;
  localparam int CODE_NEXT_FIELD = 15;
  localparam int MODE_RESERVE = 0;
  localparam int MODE_SHUFFLE = 1;

  logic                          clk = 1'b0;
  logic                          rst_n = 1'b1;
  km_regs_t                      regs;
  km_time_t                      time_now;
  km_rate_e          [NUM_CH-1:0] rate_shadow;
  logic                          tb_vld;
  logic                          tb_rdy;
  km_tb_rd_t                     tb_req;
  logic                          tb_done;
  logic              [     31:0] tb_rdata;
  /* verilator lint_off UNUSEDSIGNAL */
  km_bank_t                      bank;
  logic                          shadow_locked;
  km_irq_src_t                   irq;
  /* verilator lint_on UNUSEDSIGNAL */
  km_commit_status_t             status;

  // the shadow tables as the owners hold them: {tbl, ch, word address} -> word
  logic              [     31:0] table_q      [int];
  km_tb_rd_t                     pend_req     [$];
  int                            pend_due     [$];
  int                            cycle = 0;
  int                            errors = 0;
  int                            commits = 0;

  always #1 clk = ~clk;

  km_host_commit u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .regs_i         (regs),
      .time_i         (time_now),
      .bank_we_i      (1'b0),
      .bank_wdata_i   (1'b0),
      .rate_shadow_i  (rate_shadow),
      .tb_vld_o       (tb_vld),
      .tb_rdy_i       (tb_rdy),
      .tb_o           (tb_req),
      .tb_done_i      (tb_done),
      .tb_timeout_i   (1'b0),
      .tb_rdata_i     (tb_rdata),
      .settle_busy_i  (1'b0),
      .old_busy_i     (1'b0),
      .bank_o         (bank),
      .shadow_locked_o(shadow_locked),
      .status_o       (status),
      .irq_o          (irq)
  );

  function automatic int key(km_tbl_e tbl, int ch, int addr);
    return (int'(tbl) << 24) | (ch << 16) | addr;
  endfunction

  function automatic logic [31:0] table_word(km_tbl_e tbl, int ch, int addr);
    int k;
    k = key(tbl, ch, addr);
    return table_q.exists(k) ? table_q[k] : 32'd0;
  endfunction

  // table-bus owner model: one request at a time, answered TB_LATENCY cycles after it is taken
  always @(posedge clk) begin
    if (!rst_n) begin
      tb_done  <= 1'b0;
      tb_rdata <= '0;
      tb_rdy   <= 1'b0;
    end else begin
      cycle++;
      if (tb_vld && tb_rdy) begin
        pend_req.push_back(tb_req);
        pend_due.push_back(cycle + TB_LATENCY - 1);
      end
      tb_done  <= 1'b0;
      tb_rdata <= '0;
      if (pend_due.size() > 0 && pend_due[0] <= cycle) begin
        km_tb_rd_t r;
        r = pend_req.pop_front();
        void'(pend_due.pop_front());
        tb_done  <= 1'b1;
        tb_rdata <= table_word(r.tbl, int'(r.ch), int'(r.addr));
      end
      tb_rdy <= ($urandom_range(0, 3) != 0);  // the host's own requests take the bus at times
    end
  end

  // zlib CRC-32 of the commit image in the specification's order (Tables section)
  function automatic logic [31:0] image_crc();
    byte unsigned bytes[IMG_BYTES_MAX];
    int n;
    logic [31:0] words[$];
    for (int c = 0; c < NUM_CH; c++) begin
      int cnt;
      cnt = int'(table_word(KM_TBL_DISP, c, int'(TBL_COUNT_ADDR)));
      words.push_back(32'(cnt));
      for (int w = 0; w < 4 * cnt; w++) words.push_back(table_word(KM_TBL_DISP, c, w));
      cnt = int'(table_word(KM_TBL_ACC, c, int'(TBL_COUNT_ADDR)));
      words.push_back(32'(cnt));
      for (int w = 0; w < 4 * cnt; w++) begin
        words.push_back((w % 4 == 3) ? 32'd0 : table_word(KM_TBL_ACC, c, w));
      end
    end
    for (int v = 0; v < NUM_VL; v++) begin
      for (int w = 0; w < 5; w++) words.push_back(table_word(KM_TBL_VL, 0, 8 * v + w));
    end
    for (int c = 0; c < NUM_CH; c++) words.push_back(32'(rate_shadow[c]));
    n = 0;
    foreach (words[i]) begin
      for (int b = 0; b < 4; b++) bytes[n++] = words[i][8*b+:8];
    end
    return ref_crc32(bytes, n);
  endfunction

  // every table empty, VL words random
  task automatic empty_image();
    table_q.delete();
    for (int c = 0; c < NUM_CH; c++) begin
      table_q[key(KM_TBL_DISP, c, int'(TBL_COUNT_ADDR))] = 0;
      table_q[key(KM_TBL_ACC, c, int'(TBL_COUNT_ADDR))]  = 0;
    end
    for (int v = 0; v < NUM_VL; v++) begin
      for (int w = 0; w < 5; w++) table_q[key(KM_TBL_VL, 0, 8 * v + w)] = $urandom;
    end
  endtask

  // dispatch entry e of channel c: w0 offset, w1 selectors, mode and VL, w2 res_by, w3 pre_by
  task automatic disp_entry(input int c, input int e, input int offset, input int mode,
                            input int vl, input int res_sel, input int res_by);
    table_q[key(KM_TBL_DISP, c, 4 * e + 0)] = offset;
    table_q[key(KM_TBL_DISP, c, 4 * e + 1)] = (res_sel << 18) | (mode << 16) | vl;
    table_q[key(KM_TBL_DISP, c, 4 * e + 2)] = res_by;
    table_q[key(KM_TBL_DISP, c, 4 * e + 3)] = 0;
  endtask

  task automatic end_test();
    $display("tb_host_commit: %0d commits, %0d errors", commits, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  endtask

  // COMMIT with START, then the status once the image is checked and the arm step decided
  task automatic commit(input string name, input logic [31:0] crc, input int code,
                        input int err_ch, input int err_entry, input logic check_entry);
    int waited;
    regs.commit_crc   <= crc;
    regs.commit_cycle <= 32'd5;
    @(posedge clk);
    regs.commit_we <= 1'b1;
    @(posedge clk);
    regs.commit_we <= 1'b0;
    repeat (2) @(posedge clk);
    waited = 0;
    while ((status.locked || status.checking) && waited < COMMIT_WAIT) begin
      @(posedge clk);
      waited++;
    end
    commits++;
    if (status.locked || status.checking) begin
      $display("ERROR: %s: commit still locked after %0d cycles (checking %0b)", name, waited,
               status.checking);
      errors++;
      end_test();  // a COMMIT while locked would be refused by the register file: stop here
    end else if (!status.failed || int'(status.code) != code || int'(status.err_ch) != err_ch ||
                 (check_entry && int'(status.err_entry) != err_entry)) begin
      $display("ERROR: %s: failed %0b done %0b code %0d ch %0d entry %0d, expected code %0d ch %0d entry %0d",
               name, status.failed, status.done, status.code, status.err_ch, status.err_entry,
               code, err_ch, err_entry);
      errors++;
    end else begin
      $display("%s: code %0d after %0d cycles", name, status.code, waited);
    end
    repeat (4) @(posedge clk);
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    regs             = '0;
    regs.ic_dur      = 32'(IC_DUR);
    regs.cc_log2     = '0;
    regs.lead        = 24'(LEAD);
    regs.commit_lead = 32'(COMMIT_LEAD);
    regs.transition  = 32'd10000;
    time_now         = '0;
    for (int c = 0; c < NUM_CH; c++) rate_shadow[c] = KM_RATE_1G;
    #1 rst_n = 1'b0;  // falls after time 0: the asynchronous resets act from any initial state
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    // count words one above the table size: codes 2 and 5, at their channel
    empty_image();
    table_q[key(KM_TBL_DISP, 0, int'(TBL_COUNT_ADDR))] = NUM_SCHED + 1;
    commit("dispatch count", image_crc(), CODE_DISP_COUNT, 0, 0, 1'b0);
    empty_image();
    table_q[key(KM_TBL_ACC, NUM_CH - 1, int'(TBL_COUNT_ADDR))] = NUM_ACC + 1;
    commit("acceptance count", image_crc(), CODE_ACC_COUNT, NUM_CH - 1, 0, 1'b0);

    // empty tables: a wrong CRC, then the right one (checks pass, no cycle origin to arm on)
    empty_image();
    commit("wrong CRC", ~image_crc(), CODE_CRC, 0, 0, 1'b0);
    commit("empty image", image_crc(), CODE_NO_CYCLE, 0, 0, 1'b0);

    // channel 0: SHUFFLE at 20 us, RESERVE at 30 us; the SHUFFLE's res_by may be at most
    // 30 us - dmin. One ns late: code 15 at channel 0, entry 0; exact: accepted.
    empty_image();
    table_q[key(KM_TBL_DISP, 0, int'(TBL_COUNT_ADDR))] = 2;
    disp_entry(0, 0, 20000, MODE_SHUFFLE, 1, 1, 30000 - DMIN_1G + 1);
    disp_entry(0, 1, 30000, MODE_RESERVE, 2, 1, 30000);
    commit("free-by 1 ns late", image_crc(), CODE_NEXT_FIELD, 0, 0, 1'b1);
    disp_entry(0, 0, 20000, MODE_SHUFFLE, 1, 1, 30000 - DMIN_1G);
    commit("free-by at dmin", image_crc(), CODE_NO_CYCLE, 0, 0, 1'b0);

    end_test();
  end
endmodule
