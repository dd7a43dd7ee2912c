// km_rx_mac against the receive error table of units/mac.rst: fragments of 1 to 12 bytes, runts,
// oversize frames to one past the length field's longest and good and bad frames at 10 Gbit/s
// with /S/ on lane 0, FCS from zlib.
module tb_rx_mac;
  import km_pkg::*;

  localparam int MAX_LEN = 2048;
  localparam int FCS_BYTES = 4;
  localparam int MIN_FRAME = 64;
  localparam int MAX_FRAME = 1518;
  localparam int MAX_STORED = MAX_FRAME - FCS_BYTES;  // an oversize frame is cut here
  localparam int LEN_FIELD_MAX = 2047;  // the event's 11-bit octet count saturates here
  localparam int GAP_WORDS = 3;
  localparam int DRAIN_CYCLES = 40;
  import "DPI-C" function int unsigned ref_crc32(
    input byte unsigned bytes[MAX_LEN],
    input int len
  );

  logic         clk = 1'b0;
  logic         rst_n = 1'b1;
  logic         phy_vld;
  km_xgmii_t    phy_word;
  logic         phy_sfd;
  logic         ing_vld;
  km_rxmac_t    ing;
  logic         pause_vld;
  km_pause_t    pause;
  km_port_evt_t evt;
  km_regs_t     regs;
  km_time_t     now;

  always #1 clk = ~clk;  // 500 MHz

  km_rx_mac #(
      .CH(0)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .host_all_regs_i    (regs),
      .time_all_time_i    (now),
      .phy_rxm_vld_i      (phy_vld),
      .phy_rxm_xgmii_i    (phy_word),
      .phy_rxm_rate_i     (KM_RATE_10G),
      .phy_rxm_sfd_i      (phy_sfd),
      .rxm_ing_vld_o      (ing_vld),
      .rxm_ing_o          (ing),
      .rxm_txm_pause_vld_o(pause_vld),
      .rxm_txm_pause_o    (pause),
      .rxm_sta_evt_o      (evt)
  );

  // expected per frame, from the table: every frame counts rx and its octets as received; a
  // frame under 64 bytes is a runt (FCS not checked) and is delivered flagged unless it has 4
  // bytes or fewer; one over 1,518 is oversize, delivered cut to 1,514 bytes (FCS not checked)
  typedef struct {
    int len;
    int octets;
    bit deliver;
    bit runt;
    bit oversize;
    bit fcs_err;
    byte unsigned bytes[$];
  } expect_t;

  expect_t      exp_evt       [$];
  expect_t      exp_out       [$];
  byte unsigned got_bytes     [$];
  int           errors = 0;
  int           frames = 0;
  int           delivered = 0;

  task automatic put_word(input logic [63:0] d, input logic [7:0] c, input logic sfd);
    phy_word <= '{hold: 1'b0, c: c, d: d};
    phy_vld  <= 1'b1;
    phy_sfd  <= sfd;
    @(posedge clk);
  endtask

  task automatic idle_words(input int n);
    repeat (n) put_word({8{XGMII_IDLE}}, 8'hFF, 1'b0);
  endtask

  // a frame of len bytes (destination through FCS); bad_fcs flips a bit of the FCS
  task automatic send_frame(input int len, input bit bad_fcs);
    byte unsigned frame[MAX_LEN];
    byte unsigned on_line[$];
    expect_t e;
    int unsigned crc;
    int body;
    logic [63:0] d;
    logic [7:0] c;
    body = (len > FCS_BYTES) ? len - FCS_BYTES : 0;
    for (int i = 0; i < MAX_LEN; i++) frame[i] = 8'h00;
    for (int i = 0; i < body; i++) frame[i] = 8'($urandom);
    crc = ref_crc32(frame, body);
    if (bad_fcs) crc ^= 32'h0000_0100;
    for (int i = 0; i < len; i++) begin
      if (i < body) on_line.push_back(frame[i]);
      else on_line.push_back(8'(crc >> (8 * (i - body))));  // FCS least significant byte first
    end
    e.len = len;
    e.octets = len < LEN_FIELD_MAX ? len : LEN_FIELD_MAX;
    e.runt = len < MIN_FRAME;
    e.oversize = len > MAX_FRAME;
    e.deliver = len > FCS_BYTES;
    e.fcs_err = !e.runt && !e.oversize && bad_fcs;
    for (int i = 0; i < (e.oversize ? MAX_STORED : len - FCS_BYTES); i++)
      e.bytes.push_back(on_line[i]);
    exp_evt.push_back(e);
    if (e.deliver) exp_out.push_back(e);
    frames++;
    // /S/, six preamble bytes and the SFD, then the frame, /T/ and idles
    put_word({ETH_SFD, {6{ETH_PREAMBLE}}, XGMII_START}, 8'h01, 1'b1);
    for (int pos = 0; pos <= len; pos += 8) begin
      for (int lane = 0; lane < 8; lane++) begin
        if (pos + lane < len) begin
          d[8*lane+:8] = on_line[pos+lane];
          c[lane] = 1'b0;
        end else if (pos + lane == len) begin
          d[8*lane+:8] = XGMII_TERM;
          c[lane] = 1'b1;
        end else begin
          d[8*lane+:8] = XGMII_IDLE;
          c[lane] = 1'b1;
        end
      end
      put_word(d, c, 1'b0);
    end
    idle_words(GAP_WORDS);
  endtask

  // every rx event against the next frame sent
  always @(posedge clk) begin
    if (rst_n && evt.rx) begin
      if (exp_evt.size() == 0) begin
        $display("ERROR: rx event with no frame outstanding");
        errors++;
      end else begin
        expect_t e;
        e = exp_evt.pop_front();
        if (32'(evt.rx_octets) != 32'(e.octets) || evt.runt != e.runt || evt.fcs_err != e.fcs_err ||
            evt.phy_err || evt.oversize != e.oversize) begin
          $display(
              "ERROR: frame of %0d bytes: event octets %0d runt %0b fcs_err %0b phy_err %0b oversize %0b, expected octets %0d runt %0b fcs_err %0b oversize %0b",
              e.len, evt.rx_octets, evt.runt, evt.fcs_err, evt.phy_err, evt.oversize, e.octets,
              e.runt, e.fcs_err, e.oversize);
          errors++;
        end
      end
    end
  end

  // beats to the ingress against the frames that must be delivered
  always @(posedge clk) begin
    if (rst_n && ing_vld) begin
      int n;
      n = 8 - int'(ing.beat.empty);
      if (ing.beat.sop) got_bytes.delete();
      for (int i = 0; i < (ing.beat.eop ? n : 8); i++) got_bytes.push_back(ing.beat.data[8*i+:8]);
      if (ing.beat.eop) begin
        if (exp_out.size() == 0) begin
          $display("ERROR: frame of %0d bytes delivered, none expected", got_bytes.size());
          errors++;
        end else begin
          expect_t e;
          e = exp_out.pop_front();
          delivered++;
          // a runt's beat flag for the FCS is not judged: the table fixes the counted error only,
          // and the ingress drops a frame on any flag
          if (got_bytes != e.bytes || ing.runt != e.runt ||
              (!e.runt && !e.oversize && ing.fcs_err != e.fcs_err) || ing.phy_err ||
              ing.oversize != e.oversize) begin
            $display(
                "ERROR: frame of %0d bytes: delivered %0d bytes (runt %0b fcs_err %0b oversize %0b), expected %0d bytes (runt %0b fcs_err %0b oversize %0b)",
                e.len, got_bytes.size(), ing.runt, ing.fcs_err, ing.oversize, e.bytes.size(),
                e.runt, e.fcs_err, e.oversize);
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
    regs     = '0;
    now      = '0;
    phy_vld  = 1'b0;
    phy_word = '0;
    phy_sfd  = 1'b0;
    #1 rst_n = 1'b0;  // falls after time 0: the asynchronous resets act from any initial state
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    idle_words(8);
    // fragments of 1-4 bytes (nothing delivered) and of 5 and more, each before a good frame
    for (int len = 1; len <= 12; len++) begin
      send_frame(len, 1'b0);
      send_frame(64, 1'b0);
    end
    send_frame(63, 1'b1);  // runts: FCS not checked
    send_frame(60, 1'b1);
    send_frame(20, 1'b1);
    send_frame(64, 1'b1);
    send_frame(65, 1'b0);
    send_frame(100, 1'b1);
    send_frame(1518, 1'b0);
    // oversize: every end lane past the cut, then up to the length field's longest, each
    // followed by a good frame; a bad FCS on some, as it is not checked
    for (int len = MAX_FRAME + 1; len <= MAX_FRAME + 16; len++) begin
      send_frame(len, 1'(len % 3 == 0));
      send_frame(64, 1'b0);
    end
    for (int len = 1600; len <= 2000; len += 37) send_frame(len, 1'b0);
    send_frame(2000, 1'b0);
    send_frame(LEN_FIELD_MAX - 1, 1'b0);
    send_frame(LEN_FIELD_MAX, 1'b1);
    send_frame(LEN_FIELD_MAX + 1, 1'b0);  // one past: saturates (register map)
    send_frame(1518, 1'b0);
    idle_words(DRAIN_CYCLES);
    if (exp_evt.size() != 0 || exp_out.size() != 0) begin
      $display("ERROR: %0d events and %0d deliveries missing", exp_evt.size(), exp_out.size());
      errors++;
    end
    $display("tb_rx_mac: %0d frames, %0d delivered, %0d errors", frames, delivered, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  always @(posedge clk) now.ns <= now.ns + km_ns_t'(2);
endmodule
