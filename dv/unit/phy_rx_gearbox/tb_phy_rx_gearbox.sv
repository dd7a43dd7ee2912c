// km_phy_rx_gearbox against the XGMII word format: a start word, frame bytes from lane 0, /T/
// after the last byte and /I/ control characters in the lanes above it; random input gaps and
// output holds.
module tb_phy_rx_gearbox;
  import km_pkg::*;
  import km_phy_pkg::*;

  localparam int FRAMES = 200;
  localparam int MAX_BYTES = 80;

  logic            clk = 1'b0;
  logic            rst_n = 1'b1;
  logic            in_vld;
  logic            in_rdy;
  km_phy_rx_byte_t in_byte;
  logic            out_vld;
  logic            out_hold;
  km_xgmii_t       out_word;

  always #1 clk = ~clk;

  km_phy_rx_gearbox u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_vld_i  (in_vld),
      .in_rdy_o  (in_rdy),
      .in_byte_i (in_byte),
      .out_vld_o (out_vld),
      .out_hold_i(out_hold),
      .out_word_o(out_word)
  );

  km_xgmii_t       expect_q   [$];
  km_phy_rx_byte_t stim_q     [$];
  int              errors = 0;
  int              words = 0;

  // the words of one frame of n bytes, as 802.3 clause 46 lays them out from lane 0
  task automatic add_frame(input int n);
    byte unsigned bytes[$];
    km_xgmii_t w;
    for (int i = 0; i < n; i++) bytes.push_back(8'($urandom));
    stim_q.push_back('{kind: KM_RXB_START, data: 8'h00});
    foreach (bytes[i]) stim_q.push_back('{kind: KM_RXB_DATA, data: bytes[i]});
    stim_q.push_back('{kind: KM_RXB_END, data: 8'h00});
    expect_q.push_back('{hold: 1'b0, c: 8'h01, d: {ETH_SFD, {6{ETH_PREAMBLE}}, XGMII_START}});
    for (int pos = 0; pos <= n; pos += 8) begin
      if (pos + 8 > n) begin
        // closing word: the last bytes, /T/, then idles
        for (int lane = 0; lane < 8; lane++) begin
          if (pos + lane < n) begin
            w.d[8*lane+:8] = bytes[pos+lane];
            w.c[lane] = 1'b0;
          end else if (pos + lane == n) begin
            w.d[8*lane+:8] = XGMII_TERM;
            w.c[lane] = 1'b1;
          end else begin
            w.d[8*lane+:8] = XGMII_IDLE;
            w.c[lane] = 1'b1;
          end
        end
      end else begin
        for (int lane = 0; lane < 8; lane++) begin
          w.d[8*lane+:8] = bytes[pos+lane];
          w.c[lane] = 1'b0;
        end
      end
      w.hold = 1'b0;
      expect_q.push_back(w);
    end
  endtask

  // input: first-word fall-through with random gaps
  always @(posedge clk) begin
    if (rst_n) begin
      if (in_vld && in_rdy) void'(stim_q.pop_front());
      in_vld   <= (stim_q.size() > 0) && ($urandom_range(0, 3) != 0);
      in_byte  <= (stim_q.size() > 0) ? stim_q[0] : '0;
      out_hold <= ($urandom_range(0, 4) == 0);
    end
  end

  // a word is taken at an edge without hold
  always @(posedge clk) begin
    if (rst_n && out_vld && !out_hold) begin
      words++;
      if (expect_q.size() == 0) begin
        $display("ERROR: word %0d c %02h d %016h with none expected", words, out_word.c,
                 out_word.d);
        errors++;
      end else begin
        km_xgmii_t e;
        e = expect_q.pop_front();
        if (out_word.c != e.c || out_word.d != e.d) begin
          $display("ERROR: word %0d c %02h d %016h, expected c %02h d %016h", words, out_word.c,
                   out_word.d, e.c, e.d);
          errors++;
        end
      end
    end
  end

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    in_vld   = 1'b0;
    in_byte  = '0;
    out_hold = 1'b0;
    #1 rst_n = 1'b0;  // falls after time 0: the asynchronous resets act from any initial state
    repeat (5) @(posedge clk);
    for (int k = 0; k < FRAMES; k++)
    add_frame((k < 24) ? k + 1 : int'($urandom_range(1, MAX_BYTES)));
    rst_n <= 1'b1;
    wait (stim_q.size() == 0);
    repeat (20) @(posedge clk);
    if (expect_q.size() != 0) begin
      $display("ERROR: %0d words missing", expect_q.size());
      errors++;
    end
    $display("tb_phy_rx_gearbox: %0d frames, %0d words, %0d errors", FRAMES, words, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end
endmodule
