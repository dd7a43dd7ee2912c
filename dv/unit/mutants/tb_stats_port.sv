// km_stats_port against the per-port counter map (bench configuration): random event bursts on
// every channel, then each counter word read in a quiet gap; octet LO/HI pairs, write clear and
// read-and-clear.
module tb_stats_port;
  import km_pkg::*;

  localparam int NUM_EVT = 24;
  localparam int NUM_WORDS = 28;  // counter words per port
  localparam int TX_OCT_LO = 19;
  localparam int TX_OCT_HI = 20;
  localparam int RX_OCT_LO = 21;
  localparam int RX_OCT_HI = 22;
  localparam int BURSTS = 12;
  localparam int BURST_CYCLES = 400;
  localparam int HOST_TIMEOUT = 16;

  // counter word of each event, in the order of evt_from_bits below
  localparam int EVT_WORD[NUM_EVT] = '{
      0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 23, 24, 25, 26, 27
  };

  logic                                   clk = 1'b0;
  logic                                   rst_n = 1'b1;
  km_port_evt_t [NUM_CH-1:0]              evt;
  logic                                   host_vld;
  logic                                   host_we;
  logic                                   read_clear;
  km_ch_t                                 host_ch;
  logic         [                    4:0] host_word;
  logic                                   host_ack;
  logic         [                   31:0] host_rdata;
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [NUM_CH-1:0][3:0][31:0] diag_ctr;
  /* verilator lint_on UNUSEDSIGNAL */

  // reference counts: events per word, octets 64 bits, the HI half latched by a LO read
  longint unsigned                        count       [NUM_CH][NUM_WORDS];
  longint unsigned                        hi_latch    [NUM_CH][2];
  int                                     errors = 0;
  int                                     reads = 0;

  always #1 clk = ~clk;

  km_stats_port u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .evt_i       (evt),
      .host_vld_i  (host_vld),
      .host_we_i   (host_we),
      .read_clear_i(read_clear),
      .host_ch_i   (host_ch),
      .host_word_i (host_word),
      .host_ack_o  (host_ack),
      .host_rdata_o(host_rdata),
      .diag_ctr_o  (diag_ctr)
  );

  function automatic km_port_evt_t evt_from_bits(logic [NUM_EVT-1:0] b, km_len_t tx_len,
                                                 km_len_t rx_len);
    km_port_evt_t e;
    e              = '0;
    e.tx           = b[0];
    e.rx           = b[1];
    e.fcs_err      = b[2];
    e.runt         = b[3];
    e.oversize     = b[4];
    e.phy_err      = b[5];
    e.pause_rx     = b[6];
    e.abort        = b[7];
    e.underrun     = b[8];
    e.no_buffer    = b[9];
    e.unknown_vl   = b[10];
    e.addr_drop    = b[11];
    e.pcf_rx       = b[12];
    e.pcf_drop     = b[13];
    e.hol_drop     = b[14];
    e.tt_empty     = b[15];
    e.tt_late      = b[16];
    e.tt_flush     = b[17];
    e.q_drop       = b[18];
    e.shuffle_late = b[19];
    e.phy_dead     = b[20];
    e.sfd_drop     = b[21];
    e.adapter_drop = b[22];
    e.tx_vl_drop   = b[23];
    e.tx_octets    = tx_len;
    e.rx_octets    = rx_len;
    return e;
  endfunction

  // random events on every channel for n cycles, counted as they are driven
  task automatic burst(input int n);
    for (int t = 0; t < n; t++) begin
      for (int c = 0; c < NUM_CH; c++) begin
        logic [NUM_EVT-1:0] b;
        km_len_t tx_len;
        km_len_t rx_len;
        for (int k = 0; k < NUM_EVT; k++) b[k] = ($urandom_range(0, 3) == 0);
        tx_len = km_len_t'($urandom_range(0, 2047));
        rx_len = km_len_t'($urandom_range(0, 2047));
        evt[c] <= evt_from_bits(b, tx_len, rx_len);
        for (int k = 0; k < NUM_EVT; k++) if (b[k]) count[c][EVT_WORD[k]]++;
        if (b[0]) count[c][TX_OCT_LO] += longint'(tx_len);
        if (b[1]) count[c][RX_OCT_LO] += longint'(rx_len);
      end
      @(posedge clk);
    end
    evt <= '0;
    repeat (4) @(posedge clk);
  endtask

  task automatic host_op(input km_ch_t ch, input int word, input logic we,
                         output logic [31:0] rdata);
    int wait_cycles;
    host_vld  <= 1'b1;
    host_we   <= we;
    host_ch   <= ch;
    host_word <= 5'(word);
    @(posedge clk);
    host_vld    <= 1'b0;
    wait_cycles = 0;
    while (!host_ack && wait_cycles < HOST_TIMEOUT) begin
      @(posedge clk);
      wait_cycles++;
    end
    rdata = host_rdata;
    if (!host_ack) begin
      $display("ERROR: ch %0d word %0d: no answer", ch, word);
      errors++;
    end
    @(posedge clk);
    repeat (2) @(posedge clk);  // the host interface issues at most one op per four cycles
  endtask

  // expected read of one word; a read with read-and-clear empties the counter
  function automatic logic [31:0] expect_read(int c, int word);
    if (word == TX_OCT_HI) return 32'(hi_latch[c][0]);
    if (word == RX_OCT_HI) return 32'(hi_latch[c][1]);
    if (word == TX_OCT_LO || word == RX_OCT_LO) return 32'(count[c][word]);
    return (count[c][word] > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : 32'(count[c][word]);
  endfunction

  task automatic read_word(input int c, input int word);
    logic [31:0] rdata;
    logic [31:0] expected;
    expected = expect_read(c, word);
    if (word == TX_OCT_LO) hi_latch[c][0] = count[c][word] >> 32;
    if (word == RX_OCT_LO) hi_latch[c][1] = count[c][word] >> 32;
    host_op(km_ch_t'(c), word, 1'b0, rdata);
    reads++;
    if (rdata !== expected) begin
      $display("ERROR: ch %0d word %0d read %08h, expected %08h", c, word, rdata, expected);
      errors++;
    end
    if (read_clear && word != TX_OCT_HI && word != RX_OCT_HI) count[c][word] = 0;
  endtask

  // LO before HI, as the register map asks
  task automatic read_all();
    for (int c = 0; c < NUM_CH; c++) begin
      for (int w = 0; w < NUM_WORDS; w++) read_word(c, w);
    end
  endtask

  task automatic clear_word(input int c, input int word);
    logic [31:0] rdata;
    host_op(km_ch_t'(c), word, 1'b1, rdata);
    if (word == TX_OCT_HI) count[c][TX_OCT_LO] = 0;
    else if (word == RX_OCT_HI) count[c][RX_OCT_LO] = 0;
    else count[c][word] = 0;
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    evt        = '0;
    host_vld   = 1'b0;
    host_we    = 1'b0;
    read_clear = 1'b0;
    host_ch    = '0;
    host_word  = '0;
    foreach (count[c, w]) count[c][w] = 0;
    foreach (hi_latch[c, o]) hi_latch[c][o] = 0;
    #1 rst_n = 1'b0;  // falls after time 0: the asynchronous resets act from any initial state
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    read_all();  // zero from reset
    for (int k = 0; k < BURSTS; k++) begin
      burst(BURST_CYCLES);
      read_all();
      // a write clears its counter; to a HI word, the whole octet counter
      clear_word($urandom_range(0, NUM_CH - 1), int'($urandom_range(0, NUM_WORDS - 1)));
      clear_word($urandom_range(0, NUM_CH - 1), (k % 2 == 0) ? TX_OCT_HI : RX_OCT_HI);
      if (k == BURSTS / 2) read_clear <= 1'b1;
    end
    read_all();
    $display("tb_stats_port: %0d reads, %0d errors", reads, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end
endmodule
