// km_phy_byte_tx at GMII: frames from a first-word fall-through FIFO model, held and not held;
// every frame on the line as sent, and a held frame's first byte only after its launch, at the
// third PHY edge after the launch count changes.
module tb_phy_byte_tx;
  import km_pkg::*;
  import km_phy_pkg::*;

  localparam int FRAMES = 300;
  localparam int PERIOD = 8;  // GMII, ns
  localparam int LAUNCH_EDGES_MIN = 3;
  localparam int LAUNCH_EDGES_MAX = 4;
  localparam int FRAME_TIMEOUT = 400;  // PHY cycles

  logic                           clk = 1'b0;
  logic                           rst_n = 1'b1;
  logic                           fifo_rvalid;
  logic                           fifo_rready;
  km_phy_tx_byte_t                fifo_rdata;
  logic            [LAUNCH_W-1:0] launch_cnt;
  logic            [LAUNCH_W-1:0] launch_gray;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                           flush;
  logic                           underrun_tgl;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [         7:0] txd;
  logic                           tx_en;
  logic                           tx_er;

  typedef struct {
    logic held;
    byte unsigned bytes[$];  // on the line: 0x55 for /S/, then the data bytes
  } frame_t;

  km_phy_tx_byte_t                fifo_q          [$];
  frame_t                         expect_q        [$];
  byte unsigned                   line_bytes      [$];
  logic                           tx_en_prev = 1'b0;
  realtime                        launch_time = -1;
  int                             sent = 0;
  int                             errors = 0;

  always #(PERIOD / 2) clk = ~clk;

  assign launch_gray = launch_cnt ^ (launch_cnt >> 1);

  km_phy_byte_tx #(
      .LINE_W(8)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_rvalid_i (fifo_rvalid),
      .fifo_rready_o (fifo_rready),
      .fifo_rdata_i  (fifo_rdata),
      .launch_gray_i (launch_gray),
      .skip_gray_i   ('0),
      .flush_req_n_i (1'b1),
      .flush_o       (flush),
      .underrun_tgl_o(underrun_tgl),
      .txd_o         (txd),
      .tx_en_o       (tx_en),
      .tx_er_o       (tx_er)
  );

  // FIFO model: the head as of this edge, after the pop the DUT asked for
  always @(posedge clk) begin
    if (rst_n && fifo_rready) void'(fifo_q.pop_front());
    fifo_rvalid <= rst_n && fifo_q.size() > 0;
    fifo_rdata  <= (fifo_q.size() > 0) ? fifo_q[0] : '0;
  end

  // the line, sampled between edges
  always @(negedge clk) begin
    if (rst_n) begin
      if (tx_en && !tx_en_prev) begin
        if (expect_q.size() == 0) begin
          $display("ERROR: %0t frame on the line with none queued", $time);
          errors++;
        end else if (expect_q[0].held) begin
          int edges;
          if (launch_time < 0) begin
            $display("ERROR: %0t held frame %0d left before its launch", $time, sent);
            errors++;
          end else begin
            edges = int'(($realtime - launch_time - PERIOD / 2) / PERIOD);
            if (edges < LAUNCH_EDGES_MIN || edges > LAUNCH_EDGES_MAX) begin
              $display("ERROR: held frame %0d left %0d edges after its launch", sent, edges);
              errors++;
            end
          end
        end
      end
      if (tx_en) begin
        if (tx_er) begin
          $display("ERROR: %0t TX_ER in frame %0d", $time, sent);
          errors++;
        end
        line_bytes.push_back(txd);
      end
      if (!tx_en && tx_en_prev && expect_q.size() > 0) begin
        frame_t f;
        f = expect_q.pop_front();
        if (line_bytes != f.bytes) begin
          $display("ERROR: frame %0d: %0d bytes on the line, %0d expected, or a byte differs",
                   sent, line_bytes.size(), f.bytes.size());
          errors++;
        end
        line_bytes.delete();
        launch_time = -1;
        sent++;
      end
      tx_en_prev = tx_en;
    end
  end

  // /S/ (held or not), data, /T/, then idle lanes; the whole frame enters the FIFO at once
  task automatic queue_frame(input logic held, input int len, input int idles);
    frame_t f;
    f.held = held;
    f.bytes.push_back(ETH_PREAMBLE);
    fifo_q.push_back('{hold: held, ctrl: 1'b1, data: XGMII_START});
    for (int i = 0; i < len; i++) begin
      byte unsigned b;
      b = 8'($urandom);
      f.bytes.push_back(b);
      fifo_q.push_back('{hold: 1'b0, ctrl: 1'b0, data: b});
    end
    fifo_q.push_back('{hold: 1'b0, ctrl: 1'b1, data: XGMII_TERM});
    for (int i = 0; i < idles; i++) fifo_q.push_back('{hold: 1'b0, ctrl: 1'b1, data: XGMII_IDLE});
    expect_q.push_back(f);
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    launch_cnt  = '0;
    fifo_rvalid = 1'b0;
    fifo_rdata  = '0;
    #1 rst_n = 1'b0;  // falls after time 0: the asynchronous resets act from any initial state
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    for (int k = 0; k < FRAMES; k++) begin
      logic held;
      int   target;
      int   waited;
      held   = ($urandom_range(0, 1) == 0);
      target = sent + 1;
      queue_frame(held, $urandom_range(1, 40), $urandom_range(0, 4));
      if (held) begin
        // the frame waits at the FIFO head, the line idle, until the launch count steps
        waited = 0;
        while (!(fifo_q.size() > 0 && fifo_q[0].hold) && waited < FRAME_TIMEOUT) begin
          @(posedge clk);
          waited++;
        end
        repeat ($urandom_range(0, 12)) @(posedge clk);
        launch_time = $realtime;
        launch_cnt <= launch_cnt + 1'b1;
      end
      waited = 0;
      while (sent < target && waited < FRAME_TIMEOUT) begin
        @(posedge clk);
        waited++;
      end
      if (sent < target) begin
        $display("ERROR: frame %0d (held %0b) never sent", k, held);
        errors++;
        break;
      end
    end
    $display("tb_phy_byte_tx: %0d frames sent, %0d errors", sent, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end
endmodule
