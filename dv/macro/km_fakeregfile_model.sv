// Behavioural model of the ASAP7 fakeregfile macros (1R1W, per-bit write mask) after their Liberty
// files; rdata_out is X (random under +km_macro_random) after an rclk edge without ren_in.
// Assumed, not in the platform files: a read of the word written on the same edge gets the old one.
module km_fakeregfile_model #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 64,
    localparam int AW = $clog2(DEPTH)
) (
    input  logic             wclk,
    input  logic             wen_in,
    input  logic [   AW-1:0] waddr_in,
    input  logic [WIDTH-1:0] wdata_in,
    input  logic [WIDTH-1:0] wmask_in,
    input  logic             rclk,
    input  logic             ren_in,
    input  logic [   AW-1:0] raddr_in,
    output logic [WIDTH-1:0] rdata_out
);

  localparam int CHUNK_W = 32;  // bits per $urandom call

  logic [WIDTH-1:0] mem[DEPTH];
  bit random_mode;

  // A stale output must not look like data: X, or a fresh random word in two-state runs.
  function automatic logic [WIDTH-1:0] undefined_word();
    logic [  WIDTH-1:0] word;
    logic [CHUNK_W-1:0] chunk = '0;
    if (!random_mode) begin
      return 'x;
    end
    for (int i = 0; i < WIDTH; i++) begin
      if (i % CHUNK_W == 0) begin
        chunk = $urandom();
      end
      word[i] = chunk[i%CHUNK_W];
    end
    return word;
  endfunction

  initial begin
    random_mode = $test$plusargs("km_macro_random");
    for (int i = 0; i < DEPTH; i++) begin
      mem[i] = undefined_word();
    end
    rdata_out = undefined_word();
  end

  // Nonblocking on both ports: a read on the write's edge sees the old word (the assumption).
  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= undefined_word();
    end
  end

  a_wen_known :
  assert property (@(posedge wclk) !$isunknown(wen_in))
  else $error("%m: wen_in unknown");
  a_write_known :
  assert property (@(posedge wclk) wen_in |-> !$isunknown({waddr_in, wmask_in}))
  else $error("%m: waddr_in or wmask_in unknown on a write");
  a_ren_known :
  assert property (@(posedge rclk) !$isunknown(ren_in))
  else $error("%m: ren_in unknown");
  a_read_known :
  assert property (@(posedge rclk) ren_in |-> !$isunknown(raddr_in))
  else $error("%m: raddr_in unknown on a read");

endmodule
