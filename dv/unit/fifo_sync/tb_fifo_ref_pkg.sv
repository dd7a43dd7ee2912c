// Reference model for the km_fifo_sync bench: a queue of DEPTH words, first-word fall-through;
// on one edge a pop takes the head and a push appends, and the outputs follow the new state.
package tb_fifo_ref_pkg;

  int shapes_started = 0;  // the bench instances that matched +shape

  class fifo_ref #(
      int WIDTH = 8,
      int DEPTH = 4
  );
    typedef logic [WIDTH-1:0] word_t;
    word_t words[$];

    function void forget();
      words.delete();
    endfunction

    function int count();
      return words.size();
    endfunction

    function bit not_empty();
      return words.size() != 0;
    endfunction

    function bit full();
      return words.size() == DEPTH;
    endfunction

    function word_t head();
      return (words.size() != 0) ? words[0] : '0;
    endfunction

    // the user's contract: no pop when empty, no push when full (both before the edge)
    function bit clock_edge(input bit push, input word_t push_data, input bit pop);
      if ((pop && !not_empty()) || (push && full())) return 1'b0;
      if (pop) void'(words.pop_front());
      if (push) words.push_back(push_data);
      return 1'b1;
    endfunction
  endclass

endpackage
