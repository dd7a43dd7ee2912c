// Behavioural model of the ASAP7 fakeram macros (one port, no write mask) after their Liberty
// files: rd_out one edge after a read (ce_in, not we_in); after a write or an idle cycle it is X
// (random under +km_macro_random, for two-state simulators), as are the contents at the start.
module km_fakeram_model #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32,
    localparam int AW = $clog2(DEPTH)
) (
    input  logic             clk,
    input  logic             ce_in,
    input  logic             we_in,
    input  logic [   AW-1:0] addr_in,
    input  logic [WIDTH-1:0] wd_in,
    output logic [WIDTH-1:0] rd_out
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
    rd_out = undefined_word();
  end

  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
  end

  always @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= undefined_word();
    end
  end

  // Controls are sampled on every edge (no clock gating in the macro), so they must be known.
  a_ctrl_known :
  assert property (@(posedge clk) !$isunknown(ce_in))
  else $error("%m: ce_in unknown");
  a_access_known :
  assert property (@(posedge clk) ce_in |-> !$isunknown({we_in, addr_in}))
  else $error("%m: we_in or addr_in unknown on an access");

endmodule
