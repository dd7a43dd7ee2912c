// Reference model for the RAM wrapper benches: contents with a mask of the bits written, one
// read port and one masked write port per clock edge (the read sees the old word), and a small
// random number generator so that stimulus does not depend on the design's own $urandom calls.
package tb_ram_ref_pkg;

  int shapes_started = 0;  // the bench instances that matched +shape

  // xorshift64*: the benches' only source of randomness, seeded from +seed
  class tb_rng;
    bit [63:0] state;

    function new(bit [63:0] seed);
      state = (seed == 0) ? 64'h9e37_79b9_7f4a_7c15 : seed;
      for (int i = 0; i < 4; i++) void'(next());
    endfunction

    function bit [63:0] next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545_f491_4f6c_dd1d;
    endfunction

    // uniform in [0, n)
    function int unsigned below(int unsigned n);
      return (n <= 1) ? 0 : int'(next() % 64'(n));
    endfunction

    function bit percent(int unsigned p);
      return below(100) < p;
    endfunction
  endclass

  // Word memory of the specification: bits not written since the last reset are unknown.
  class ram_ref #(
      int DEPTH = 16,
      int WIDTH = 8
  );
    typedef logic [WIDTH-1:0] word_t;
    word_t data [DEPTH];
    word_t known[DEPTH];

    function new();
      forget();
    endfunction

    // contents need not survive a reset
    function void forget();
      for (int i = 0; i < DEPTH; i++) begin
        data[i]  = '0;
        known[i] = '0;
      end
    endfunction

    // One clock edge. The read is taken before the write, so a read of the address written on
    // the same edge returns the old word.
    function void clock_edge(input bit wen, input int waddr, input word_t wdata, input word_t wmask,
                             input bit ren, input int raddr, output word_t rd_word,
                             output word_t rd_known);
      rd_word  = '0;
      rd_known = '0;
      if (ren) begin
        rd_word  = data[raddr];
        rd_known = known[raddr];
      end
      if (wen) begin
        data[waddr]  = (data[waddr] & ~wmask) | (wdata & wmask);
        known[waddr] = known[waddr] | wmask;
      end
    endfunction
  endclass

endpackage
