// km_phy_rx_mux at one port rate (10G adapter open): frames with idles between them, each SFD
// toggle a few cycles before or after its start word; every frame out whole and one SFD pulse
// per frame.
module tb_phy_rx_mux;
  import km_pkg::*;
  import km_phy_pkg::*;

  localparam int FRAMES = 200;
  localparam int ADP = int'(KM_RATE_10G);
  localparam int SFD_SKEW_MAX = 3;  // cycles between a toggle and its start word, either way

  logic                              clk = 1'b0;
  logic                              rst_n = 1'b1;
  logic      [NUM_ADAPTER-1:0]       vld;
  logic      [NUM_ADAPTER-1:0]       hold;
  km_xgmii_t [NUM_ADAPTER-1:0]       word;
  logic      [NUM_ADAPTER-1:0]       sfd_tgl;
  logic                              out_vld;
  km_xgmii_t                         out_word;
  /* verilator lint_off UNUSEDSIGNAL */
  km_rate_e                          out_rate;
  logic      [NUM_ADAPTER-1:0]       open_adp;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              out_sfd;
  logic      [NUM_ADAPTER-1:0]       drop;

  km_xgmii_t                         stim_q       [$];
  int                                toggle_at_q  [$];  // stimulus index at which a toggle flips
  km_xgmii_t                         expect_q     [$];
  int                                pulses = 0;
  int                                words = 0;
  int                                drops = 0;
  int                                errors = 0;

  always #1 clk = ~clk;

  km_phy_rx_mux u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .rate_i      (KM_RATE_10G),
      .transition_i(1'b0),
      .vld_i       (vld),
      .hold_o      (hold),
      .word_i      (word),
      .sfd_tgl_i   (sfd_tgl),
      .dead_i      ('0),
      .wait_full_i ('0),
      .vld_o       (out_vld),
      .word_o      (out_word),
      .rate_o      (out_rate),
      .sfd_o       (out_sfd),
      .open_o      (open_adp),
      .drop_o      (drop)
  );

  function automatic km_xgmii_t idle_word();
    return '{hold: 1'b0, c: 8'hFF, d: {LANES{XGMII_IDLE}}};
  endfunction

  // start word, data words, the last bytes with /T/ and idles, then idle words
  task automatic add_frame(input int data_words, input int tail_bytes, input int gap);
    km_xgmii_t w;
    int start_idx;
    start_idx = stim_q.size();
    w = '{hold: 1'b0, c: 8'h01, d: {ETH_SFD, {(LANES - 2) {ETH_PREAMBLE}}, XGMII_START}};
    stim_q.push_back(w);
    expect_q.push_back(w);
    for (int i = 0; i < data_words; i++) begin
      w = '{hold: 1'b0, c: 8'h00, d: {$urandom, $urandom}};
      stim_q.push_back(w);
      expect_q.push_back(w);
    end
    w.hold = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane < tail_bytes) begin
        w.c[lane]       = 1'b0;
        w.d[8*lane+:8] = 8'($urandom);
      end else begin
        w.c[lane]       = 1'b1;
        w.d[8*lane+:8] = (lane == tail_bytes) ? XGMII_TERM : XGMII_IDLE;
      end
    end
    stim_q.push_back(w);
    expect_q.push_back(w);
    for (int i = 0; i < gap; i++) stim_q.push_back(idle_word());
    toggle_at_q.push_back(start_idx + $urandom_range(0, 2 * SFD_SKEW_MAX) - SFD_SKEW_MAX);
  endtask

  // one input word per cycle unless the mux holds a start word; toggles by stimulus index
  int sent_idx = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      if (vld[ADP] && !hold[ADP]) begin
        void'(stim_q.pop_front());
        sent_idx++;
      end
      if (toggle_at_q.size() > 0 && sent_idx >= toggle_at_q[0]) begin
        sfd_tgl[ADP] <= !sfd_tgl[ADP];
        void'(toggle_at_q.pop_front());
      end
      vld[ADP]  <= stim_q.size() > 0;
      word[ADP] <= (stim_q.size() > 0) ? stim_q[0] : idle_word();
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (out_sfd) pulses++;
      if (drop != '0) drops++;
      if (out_vld) begin
        words++;
        if (expect_q.size() == 0) begin
          $display("ERROR: word c %02h d %016h with none expected", out_word.c, out_word.d);
          errors++;
        end else begin
          km_xgmii_t e;
          e = expect_q.pop_front();
          if (out_word.c != e.c || out_word.d != e.d) begin
            $display("ERROR: word %0d c %02h d %016h, expected c %02h d %016h", words,
                     out_word.c, out_word.d, e.c, e.d);
            errors++;
          end
        end
      end
    end
  end

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    vld     = '0;
    word    = '0;
    sfd_tgl = '0;
    for (int a = 0; a < NUM_ADAPTER; a++) word[a] = idle_word();
    for (int i = 0; i < 2 * SFD_SKEW_MAX + 2; i++) stim_q.push_back(idle_word());
    for (int k = 0; k < FRAMES; k++) begin
      add_frame($urandom_range(0, 12), $urandom_range(0, LANES - 1),
                $urandom_range(2 * SFD_SKEW_MAX + 2, 2 * SFD_SKEW_MAX + 6));
    end
    #1 rst_n = 1'b0;  // falls after time 0: the asynchronous resets act from any initial state
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    for (int t = 0; t < 100000 && (stim_q.size() != 0 || toggle_at_q.size() != 0); t++) begin
      @(posedge clk);
    end
    if (stim_q.size() != 0) begin
      $display("ERROR: input stalled, %0d words not taken", stim_q.size());
      errors++;
    end
    repeat (20) @(posedge clk);
    if (expect_q.size() != 0) begin
      $display("ERROR: %0d words missing", expect_q.size());
      errors++;
    end
    if (pulses != FRAMES) begin
      $display("ERROR: %0d SFD pulses for %0d frames", pulses, FRAMES);
      errors++;
    end
    if (drops != 0) begin
      $display("ERROR: %0d start words dropped", drops);
      errors++;
    end
    $display("tb_phy_rx_mux: %0d frames, %0d words, %0d pulses, %0d errors", FRAMES, words,
             pulses, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end
endmodule
