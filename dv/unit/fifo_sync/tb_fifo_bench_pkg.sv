// Stimulus, checks and cover points of the km_fifo_sync bench, one class per shape: a plan of
// steps, fills, drains and resets run one cycle at a time by the module. In a class so that the
// sequences are compiled once, not inlined at every call.
package tb_fifo_bench_pkg;

  typedef enum {
    STEP,     // one cycle with push and pop wanted as given (driven only within the contract)
    FILL_TO,  // push until n words are queued
    DRAIN,    // pop until empty
    RESET     // reset held for n cycles
  } item_kind_e;

  typedef struct {
    item_kind_e kind;
    bit         push;
    bit         pop;
    int         n;
  } item_t;

  class fifo_bench #(
      int WIDTH = 8,
      int DEPTH = 4
  );
    typedef logic [WIDTH-1:0] word_t;

    string name;
    tb_ram_ref_pkg::tb_rng rng;
    tb_fifo_ref_pkg::fifo_ref #(WIDTH, DEPTH) model;
    item_t plan_q[$];

    // the cycle being driven
    bit do_push;
    bit do_pop;
    word_t push_data;

    int errors = 0;
    longint cycles = 0;
    longint pops = 0;
    bit prev_pop = 1'b0;
    int prev_count = 0;
    int pop_run = 0;
    int push_run = 0;
    int cover_hits[string];
    bit cover_required[string];

    function new(string shape_name, bit [63:0] seed);
      name  = shape_name;
      rng   = new(seed ^ 64'(DEPTH * 7919 + WIDTH));
      model = new();
      cover_need("push_into_empty");
      cover_need("push_and_pop");
      cover_need("push_and_pop_at_one");
      cover_need("push_behind_storage_read");
      cover_need("push_pop_behind_storage_read");
      cover_need("push_to_full");
      cover_need("pop_at_full");
      cover_need("pop_to_empty");
      cover_need("pop_every_cycle_run");
      cover_need("push_every_cycle_run");
      cover_need("reset_not_empty");
      cover_need("reset_full");
    endfunction

    function void fail(string msg);
      errors++;
      if (errors <= 20) $display("ERROR %s cycle %0d: %s", name, cycles, msg);
    endfunction

    function void cover_hit(string point);
      cover_hits[point] = cover_hits.exists(point) ? cover_hits[point] + 1 : 1;
    endfunction

    function void cover_need(string point);
      cover_required[point] = 1'b1;
      if (!cover_hits.exists(point)) cover_hits[point] = 0;
    endfunction

    function word_t random_word();
      word_t word;
      for (int i = 0; i < WIDTH; i += 64) begin
        bit [63:0] chunk = rng.next();
        for (int b = 0; b < 64 && i + b < WIDTH; b++) word[i+b] = chunk[b];
      end
      return word;
    endfunction

    // ---------------------------------------------------------------- the plan

    function void add(item_kind_e kind, bit push, bit pop, int n);
      item_t item;
      item.kind = kind;
      item.push = push;
      item.pop  = pop;
      item.n    = n;
      plan_q.push_back(item);
    endfunction

    function void step(bit push, bit pop);
      add(STEP, push, pop, 0);
    endfunction

    function void directed();
      // push into empty: head one cycle later, popped at once
      repeat (3) begin
        step(1'b1, 1'b0);
        step(1'b0, 1'b1);
      end
      // push into empty, push and pop every cycle from there
      step(1'b1, 1'b0);
      repeat (2 * DEPTH) step(1'b1, 1'b1);
      add(DRAIN, 1'b0, 1'b0, 0);
      // a pop with k words queued, then a push on the next edge, alone or with a pop
      for (int k = 1; k <= DEPTH && k <= 6; k++) begin
        add(FILL_TO, 1'b0, 1'b0, k);
        step(1'b0, 1'b1);
        step(1'b1, 1'b0);
        step(1'b0, 1'b1);
        step(1'b1, 1'b1);
        step(1'b1, 1'b1);
        add(DRAIN, 1'b0, 1'b0, 0);
      end
      // full, pop at full with a push on the next edge, back to full, then empty every cycle
      add(FILL_TO, 1'b0, 1'b0, DEPTH);
      step(1'b1, 1'b0);  // refused by the bench at full: no push is driven
      step(1'b0, 1'b1);
      step(1'b1, 1'b0);
      step(1'b0, 1'b1);
      step(1'b1, 1'b1);
      add(DRAIN, 1'b0, 1'b0, 0);
      step(1'b0, 1'b1);  // pop when empty is not driven either
      // reset when full and when half full, then traffic again
      add(FILL_TO, 1'b0, 1'b0, DEPTH);
      add(RESET, 1'b0, 1'b0, 2);
      step(1'b1, 1'b0);
      add(FILL_TO, 1'b0, 1'b0, DEPTH / 2 + 1);
      step(1'b0, 1'b1);
      add(RESET, 1'b0, 1'b0, 3);
      step(1'b1, 1'b0);
      step(1'b1, 1'b1);
      add(DRAIN, 1'b0, 1'b0, 0);
    endfunction

    // push and pop percentages: balanced, near full, near empty, every cycle, pop every cycle
    function void random_traffic(int n);
      int push_prob[6] = '{50, 85, 25, 100, 60, 95};
      int pop_prob[6] = '{50, 30, 85, 100, 100, 70};
      for (int seg = 0; seg < 6; seg++) begin
        for (int i = 0; i < n / 6; i++) begin
          step(rng.percent(push_prob[seg]), rng.percent(pop_prob[seg]));
          if (seg == 1 && i == n / 12) add(RESET, 1'b0, 1'b0, 2 + rng.below(3));
        end
      end
    endfunction

    function void plan(int random_cycles);
      directed();
      random_traffic(random_cycles);
      add(DRAIN, 1'b0, 1'b0, 0);
    endfunction

    // the next cycle's item: fills and drains expand on the queue as it is now
    function bit next(output item_t item);
      while (plan_q.size() > 0) begin
        item = plan_q[0];
        if (item.kind == FILL_TO && model.count() < item.n) begin
          item.kind = STEP;
          item.push = 1'b1;
          item.pop  = 1'b0;
          return 1'b1;
        end
        if (item.kind == DRAIN && model.count() > 0) begin
          item.kind = STEP;
          item.push = 1'b0;
          item.pop  = 1'b1;
          return 1'b1;
        end
        void'(plan_q.pop_front());
        if (item.kind == STEP || item.kind == RESET) return 1'b1;
      end
      return 1'b0;
    endfunction

    // ---------------------------------------------------------------- checks

    // At a falling edge the outputs show the state after the last rising edge.
    function void check(int count, bit full, bit not_empty, word_t head);
      if (count != model.count()) fail($sformatf("count %0d, expected %0d", count, model.count()));
      if (full != model.full()) begin
        fail($sformatf("full %0d, expected %0d (count %0d)", full, model.full(), model.count()));
      end
      if (not_empty != model.not_empty()) begin
        fail($sformatf("not_empty %0d, expected %0d (count %0d)", not_empty, model.not_empty(),
                       model.count()));
      end
      if (model.not_empty() && head != model.head()) begin
        fail($sformatf("head %h, expected %h (count %0d, word %0d popped next)", head, model.head(),
                       model.count(), pops));
      end
    endfunction

    // what the bench drives for a step: only within the user's contract
    function void decide(bit want_push, bit want_pop);
      do_pop    = want_pop && model.not_empty();
      do_push   = want_push && !model.full();
      push_data = random_word();  // changes on idle cycles too
    endfunction

    function void cover_edge();
      int n = model.count();
      if (do_push && n == 0) cover_hit("push_into_empty");
      if (do_push && do_pop) cover_hit("push_and_pop");
      if (do_push && do_pop && n == 1) cover_hit("push_and_pop_at_one");
      // the word behind the output stage is on its way out of storage when the push lands
      if (do_push && prev_pop && prev_count >= 3 && n <= 3) cover_hit("push_behind_storage_read");
      if (do_push && do_pop && prev_pop && prev_count >= 3 && n <= 3) begin
        cover_hit("push_pop_behind_storage_read");
      end
      if (do_push && n == DEPTH - 1) cover_hit("push_to_full");
      if (do_pop && n == DEPTH) cover_hit("pop_at_full");
      if (do_pop && !do_push && n == 1) cover_hit("pop_to_empty");
      pop_run  = do_pop ? pop_run + 1 : 0;
      push_run = do_push ? push_run + 1 : 0;
      if (pop_run == 2 * DEPTH) cover_hit("pop_every_cycle_run");
      if (push_run == DEPTH) cover_hit("push_every_cycle_run");
      prev_pop   = do_pop;
      prev_count = n;
    endfunction

    // a rising edge with the decided push and pop
    function void clock_edge();
      cycles++;
      cover_edge();
      if (do_pop) pops++;
      if (!model.clock_edge(do_push, push_data, do_pop)) fail("bench broke the push/pop contract");
    endfunction

    // asynchronous reset between edges, no traffic while low; the queue is empty after it
    function void reset_begin();
      if (model.count() > 0) cover_hit("reset_not_empty");
      if (model.full()) cover_hit("reset_full");
      model.forget();
    endfunction

    function void reset_cycle();
      cycles++;
    endfunction

    function void reset_end();
      prev_pop = 1'b0;
      pop_run  = 0;
      push_run = 0;
    endfunction

    // the storage tiling of this shape's instance against the area rule's
    function void check_tiling(string scope, string macro_type, int macro_count);
      int total = tb_macro_pkg::count_under(scope, "");
      int of_type = (macro_type == "") ? 0 : tb_macro_pkg::count_under(scope, macro_type);
      $display("%s storage: %0d macros, %0d of %s (area rule: %0d %s)", name, total, of_type,
               macro_type == "" ? "-" : macro_type, macro_count, macro_type == "" ? "(flops)" : macro_type);
      if (total != macro_count || of_type != macro_count) begin
        fail($sformatf("storage has %0d macros (%0d of the rule's type), the area rule gives %0d %s",
                       total, of_type, macro_count, macro_type == "" ? "(flops)" : macro_type));
      end
    endfunction

    function void report();
      int missed = 0;
      foreach (cover_hits[point]) begin
        bit needed = cover_required.exists(point);
        $display("cover %-30s %8d%s", point, cover_hits[point], needed ? "" : "  (not required)");
        if (needed && cover_hits[point] == 0) missed++;
      end
      if (missed > 0) fail($sformatf("%0d required cover points not hit", missed));
      $display("%s: %0d cycles, %0d words popped, %0d errors", name, cycles, pops, errors);
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED");
    endfunction
  endclass

endpackage
