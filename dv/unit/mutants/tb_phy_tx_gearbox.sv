// km_phy_tx_gearbox: random XGMII words in, their lanes out as bytes, lane 0 first, hold on
// lane 0 only, and the held byte count (the gearbox's part of the fill) every cycle.
module tb_phy_tx_gearbox;
  import km_pkg::*;
  import km_phy_pkg::*;

  localparam int WORDS = 2000;

  logic                             clk = 1'b0;
  logic                             rst_n = 1'b1;
  logic                             in_vld;
  logic                             in_rdy;
  km_xgmii_t                        in_word;
  logic                             out_vld;
  logic                             out_rdy;
  km_phy_tx_byte_t                  out_byte;
  logic            [BYTE_CNT_W-1:0] bytes_held;

  km_phy_tx_byte_t                  expect_q     [$];
  km_xgmii_t                        stim_q       [$];
  int                               loaded = 0;
  int                               taken = 0;
  int                               errors = 0;

  always #1 clk = ~clk;

  km_phy_tx_gearbox u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_vld_i  (in_vld),
      .in_rdy_o  (in_rdy),
      .in_word_i (in_word),
      .out_vld_o (out_vld),
      .out_rdy_i (out_rdy),
      .out_byte_o(out_byte),
      .bytes_o   (bytes_held)
  );

  // the bytes of one word: lane 0 first, the word's hold on lane 0 only
  task automatic add_word();
    km_xgmii_t w;
    w.hold = ($urandom_range(0, 3) == 0);
    w.c    = 8'($urandom);
    w.d    = {$urandom, $urandom};
    stim_q.push_back(w);
    for (int lane = 0; lane < LANES; lane++) begin
      expect_q.push_back('{hold: (lane == 0) && w.hold, ctrl: w.c[lane], data: w.d[8*lane+:8]});
    end
  endtask

  // bytes held: loaded words' bytes not yet taken; checked before each edge
  always @(negedge clk) begin
    if (rst_n) begin
      if (32'(bytes_held) != LANES * loaded - taken) begin
        $display("ERROR: %0t bytes_o %0d, expected %0d", $time, bytes_held,
                 LANES * loaded - taken);
        errors++;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (in_vld && in_rdy) begin
        void'(stim_q.pop_front());
        loaded++;
      end
      if (out_vld && out_rdy) begin
        taken++;
        if (expect_q.size() == 0) begin
          $display("ERROR: byte %02h with none expected", out_byte.data);
          errors++;
        end else begin
          km_phy_tx_byte_t e;
          e = expect_q.pop_front();
          if (out_byte !== e) begin
            $display("ERROR: byte %0d hold %0b ctrl %0b data %02h, expected %0b %0b %02h", taken,
                     out_byte.hold, out_byte.ctrl, out_byte.data, e.hold, e.ctrl, e.data);
            errors++;
          end
        end
      end
      // an offered word stays until taken
      if (!in_vld || in_rdy) begin
        in_vld  <= (stim_q.size() > 0) && ($urandom_range(0, 3) != 0);
        in_word <= (stim_q.size() > 0) ? stim_q[0] : '0;
      end
      out_rdy <= ($urandom_range(0, 4) != 0);
    end
  end

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    in_vld  = 1'b0;
    in_word = '0;
    out_rdy = 1'b0;
    #1 rst_n = 1'b0;  // falls after time 0: the asynchronous resets act from any initial state
    repeat (5) @(posedge clk);
    for (int k = 0; k < WORDS; k++) add_word();
    rst_n <= 1'b1;
    wait (stim_q.size() == 0);
    repeat (40) @(posedge clk);
    if (expect_q.size() != 0) begin
      $display("ERROR: %0d bytes missing", expect_q.size());
      errors++;
    end
    $display("tb_phy_tx_gearbox: %0d words, %0d bytes, %0d errors", loaded, taken, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end
endmodule
