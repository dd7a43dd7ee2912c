// km_ing_vltab (bench configuration): table-bus writes of every VL's words 0-3 into the shadow
// bank, JIT read-back, then lookups on each channel after a bank swap and during TRANSITION
// against the entries written (specification Tables section: VL words and flags).
module tb_ing_vltab;
  import km_pkg::*;

  localparam int TBUS_WAIT = 16;
  localparam int LOOKUP_WAIT = 16;

  typedef struct {
    logic        valid;
    logic        rx_en;
    logic [1:0]  cls;
    logic        integrity;
    logic [15:0] vl_id;
    logic [7:0]  mcfl;
    logic [10:0] mfs;
    logic [31:0] bag;
    logic [31:0] jit;
  } entry_t;

  logic                          clk = 1'b0;
  logic                          rst_n = 1'b1;
  logic                          bank_active;
  km_tbus_req_t                  tbus_req;
  km_tbus_rsp_t                  tbus_rsp;
  km_vlt_req_t  [NUM_CH-1:0]     lookup_req;
  km_vlt_rsp_t  [NUM_CH-1:0]     lookup_rsp;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                          old_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  entry_t                        bank_model   [2][NUM_VL];
  km_tbus_tag_t                  tag = km_tbus_tag_t'(1);
  int                            errors = 0;
  int                            lookups = 0;

  always #1 clk = ~clk;

  km_ing_vltab u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .bank_active_i (bank_active),
      .tbus_req_i    (tbus_req),
      .tbus_rsp_o    (tbus_rsp),
      .ing_vlt_req_i (lookup_req),
      .vlt_ing_rsp_o (lookup_rsp),
      .vlt_old_busy_o(old_busy)
  );

  // one request, its tag a one-hot pulse; JIT words are answered here, the others by other units
  task automatic tbus(input logic we, input int vl, input int word, input logic [31:0] wdata,
                      output logic [31:0] rdata);
    int waited;
    tbus_req <= '{
        vld: tag,
        we: we,
        tbl: KM_TBL_VL,
        ch: '0,
        addr: 16'(8 * vl + word),
        wdata: wdata
    };
    @(posedge clk);
    tbus_req <= '0;
    rdata = '0;
    if (word == KM_VLW_JIT) begin
      waited = 0;
      while (tbus_rsp.ack != tag && waited < TBUS_WAIT) begin
        @(posedge clk);
        waited++;
      end
      if (tbus_rsp.ack != tag) begin
        $display("ERROR: VL %0d word %0d %s not answered", vl, word, we ? "write" : "read");
        errors++;
      end
      rdata = tbus_rsp.rdata;
    end
    @(posedge clk);
    tag = {tag[TBUS_TAG_W-2:0], tag[TBUS_TAG_W-1]};
  endtask

  task automatic write_entry(input int bank, input int vl);
    entry_t e;
    logic [31:0] rdata;
    e.valid = ($urandom_range(0, 7) != 0);
    e.rx_en = 1'($urandom);
    e.cls = 2'($urandom_range(0, 1));
    e.integrity = 1'($urandom);
    e.vl_id = 16'($urandom);
    e.mcfl = 8'($urandom);
    e.mfs = 11'($urandom);
    e.bag = $urandom;
    e.jit = $urandom;
    bank_model[bank][vl] = e;
    tbus(1'b1, vl, KM_VLW_FLAGS, {e.vl_id, 9'($urandom), e.integrity, 1'($urandom), e.cls,
                                  e.rx_en, 1'($urandom), e.valid}, rdata);
    tbus(1'b1, vl, KM_VLW_SIZE, {e.mcfl, 8'($urandom), 5'($urandom), e.mfs}, rdata);
    tbus(1'b1, vl, KM_VLW_BAG, e.bag, rdata);
    tbus(1'b1, vl, KM_VLW_JIT, e.jit, rdata);
  endtask

  task automatic check_fields(input string what, input int vl, input km_vl_rx_t got,
                              input entry_t e, input logic counted);
    logic ok;
    ok = got.valid == (counted && e.valid);
    if (counted) begin
      ok &= got.rx_en == e.rx_en && got.cls == km_class_e'(e.cls) && got.integrity == e.integrity;
      ok &= got.vl_id == e.vl_id && got.mfs == e.mfs && got.mcfl == e.mcfl;
      ok &= got.bag == e.bag && got.jitter_tol == e.jit;
    end
    if (!ok) begin
      $display("ERROR: VL %0d %s: valid %0b vl_id %04h mfs %0d bag %08h jit %08h, expected %0b %04h %0d %08h %08h",
               vl, what, got.valid, got.vl_id, got.mfs, got.bag, got.jitter_tol,
               counted && e.valid, e.vl_id, e.mfs, e.bag, e.jit);
      errors++;
    end
  endtask

  // one lookup on channel c with the bank state of its s0
  task automatic lookup(input int c, input int vl, input logic both_banks,
                        input logic act_written, input logic old_written);
    km_vlt_req_t req;
    int waited;
    req.vld = 1'b1;
    req.idx = km_vl_idx_t'(vl);
    req.active = bank_active;
    req.transition = both_banks;
    lookup_req[c] <= req;
    @(posedge clk);
    lookup_req[c] <= '0;
    waited = 0;
    while (!lookup_rsp[c].vld && waited < LOOKUP_WAIT) begin
      @(posedge clk);
      waited++;
    end
    lookups++;
    if (!lookup_rsp[c].vld) begin
      $display("ERROR: VL %0d lookup on channel %0d not answered", vl, c);
      errors++;
    end else begin
      check_fields("active", vl, lookup_rsp[c].act, bank_model[bank_active][vl], act_written);
      if (both_banks) begin
        check_fields("old", vl, lookup_rsp[c].old, bank_model[!bank_active][vl], old_written);
      end
    end
    @(posedge clk);
  endtask

  initial begin
    int unsigned seed;
    logic [31:0] rdata;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    bank_active = 1'b0;
    tbus_req    = '0;
    lookup_req  = '0;
    #1 rst_n = 1'b0;  // falls after time 0: the asynchronous resets act from any initial state
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    // load bank 1, the shadow, while bank 0 is active and empty
    for (int v = 0; v < NUM_VL; v++) write_entry(1, v);
    for (int v = 0; v < NUM_VL; v++) begin
      tbus(1'b0, v, KM_VLW_JIT, '0, rdata);
      if (rdata != bank_model[1][v].jit) begin
        $display("ERROR: VL %0d JIT read-back %08h, expected %08h", v, rdata, bank_model[1][v].jit);
        errors++;
      end
    end
    for (int v = 0; v < NUM_VL; v++) lookup(v % NUM_CH, v, 1'b0, 1'b0, 1'b0);
    // swap: bank 1 active
    bank_active <= 1'b1;
    repeat (2) @(posedge clk);
    for (int v = 0; v < NUM_VL; v++) lookup((v + 1) % NUM_CH, v, 1'b0, 1'b1, 1'b0);
    // load bank 0, then swap back and look up in TRANSITION: both banks
    for (int v = 0; v < NUM_VL; v++) write_entry(0, v);
    bank_active <= 1'b0;
    repeat (2) @(posedge clk);
    for (int v = 0; v < NUM_VL; v++) lookup(v % NUM_CH, v, 1'b1, 1'b1, 1'b1);
    for (int v = 0; v < NUM_VL; v++) lookup((v + 1) % NUM_CH, v, 1'b0, 1'b1, 1'b1);
    $display("tb_ing_vltab: %0d lookups, %0d errors", lookups, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end
endmodule
