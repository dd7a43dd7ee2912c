// One shape of km_fifo_sync against the reference queue: count, full, not_empty and head
// checked every cycle; push into empty, pushes behind a storage read, full and empty runs,
// pop every cycle and reset in mid-stream, with cover counts.
module tb_fifo_sync_shape #(
    parameter string NAME = "",
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,
    parameter string MACRO_TYPE = "",  // the area rule's macro for the storage, "" for flops
    parameter int MACRO_COUNT = 0,
    localparam int CNT_W = $clog2(DEPTH + 1)
) ();

  typedef logic [WIDTH-1:0] word_t;

  localparam int RANDOM_CYCLES_DEFAULT = 20000;

  logic             clk = 1'b0;
  logic             rst_n = 1'b0;
  logic             push = 1'b0;
  logic [WIDTH-1:0] push_data = '0;
  logic             pop = 1'b0;
  logic             not_empty;
  logic             full;
  logic [CNT_W-1:0] count;
  logic [WIDTH-1:0] head;

  km_fifo_sync #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_data),
      .pop      (pop),
      .not_empty(not_empty),
      .full     (full),
      .count    (count),
      .head     (head)
  );

  tb_ram_ref_pkg::tb_rng rng;
  tb_fifo_ref_pkg::fifo_ref #(WIDTH, DEPTH) model;

  int errors = 0;
  longint cycles = 0;
  longint pops = 0;
  bit prev_pop = 1'b0;
  int prev_count = 0;
  int pop_run = 0;
  int push_run = 0;
  int cover_hits[string];
  bit cover_required[string];

  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) $display("ERROR %s cycle %0d: %s", NAME, cycles, msg);
  endtask

  function automatic void cover_hit(input string name);
    cover_hits[name] = cover_hits.exists(name) ? cover_hits[name] + 1 : 1;
  endfunction

  function automatic void cover_need(input string name);
    cover_required[name] = 1'b1;
    if (!cover_hits.exists(name)) cover_hits[name] = 0;
  endfunction

  function automatic word_t random_word();
    word_t word;
    for (int i = 0; i < WIDTH; i += 64) begin
      bit [63:0] chunk = rng.next();
      for (int b = 0; b < 64 && i + b < WIDTH; b++) word[i+b] = chunk[b];
    end
    return word;
  endfunction

  // At a falling edge the outputs show the state after the last rising edge.
  task automatic check_outputs();
    if (int'(count) != model.count()) fail($sformatf("count %0d, expected %0d", count, model.count()));
    if (full != model.full()) fail($sformatf("full %0d, expected %0d (count %0d)", full, model.full(), model.count()));
    if (not_empty != model.not_empty()) begin
      fail($sformatf("not_empty %0d, expected %0d (count %0d)", not_empty, model.not_empty(), model.count()));
    end
    if (model.not_empty() && head != model.head()) begin
      fail($sformatf("head %h, expected %h (count %0d, word %0d popped next)", head, model.head(), model.count(),
                     pops));
    end
  endtask

  function automatic void cover_edge(input bit do_push, input bit do_pop);
    int n = model.count();
    if (do_push && n == 0) cover_hit("push_into_empty");
    if (do_push && do_pop) cover_hit("push_and_pop");
    if (do_push && do_pop && n == 1) cover_hit("push_and_pop_at_one");
    // the word behind the output stage is on its way out of storage when the push lands
    if (do_push && prev_pop && prev_count >= 3 && n <= 3) cover_hit("push_behind_storage_read");
    if (do_push && do_pop && prev_pop && prev_count >= 3 && n <= 3) cover_hit("push_pop_behind_storage_read");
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

  // one cycle: check, drive (within the user's contract), rising edge (model), falling edge
  task automatic step(input bit want_push, input bit want_pop);
    bit    do_push;
    bit    do_pop;
    word_t data = random_word();
    check_outputs();
    do_pop = want_pop && model.not_empty();
    do_push = want_push && !model.full();
    push = do_push;
    pop = do_pop;
    push_data = data;  // changes on idle cycles too
    @(posedge clk);
    cycles++;
    cover_edge(do_push, do_pop);
    if (do_pop) pops++;
    if (!model.clock_edge(do_push, data, do_pop)) fail("bench broke the push/pop contract");
    @(negedge clk);
  endtask

  // asynchronous reset between edges, no traffic while low; the queue is empty after it
  task automatic reset_mid(input int low_cycles);
    check_outputs();
    if (model.count() > 0) cover_hit("reset_not_empty");
    if (model.full()) cover_hit("reset_full");
    rst_n = 1'b0;
    push  = 1'b0;
    pop   = 1'b0;
    model.forget();
    repeat (low_cycles) begin
      @(posedge clk);
      cycles++;
      @(negedge clk);
      check_outputs();
    end
    rst_n = 1'b1;
    prev_pop = 1'b0;
    pop_run = 0;
    push_run = 0;
  endtask

  task automatic fill_to(input int n);
    while (model.count() < n) step(1'b1, 1'b0);
  endtask

  task automatic drain();
    while (model.count() > 0) step(1'b0, 1'b1);
  endtask

  task automatic directed();
    // push into empty: head one cycle later, popped at once
    repeat (3) begin
      step(1'b1, 1'b0);
      step(1'b0, 1'b1);
    end
    // push into empty, push and pop every cycle from there
    step(1'b1, 1'b0);
    repeat (2 * DEPTH) step(1'b1, 1'b1);
    drain();
    // a pop with k words queued, then a push on the next edge, alone or with a pop
    for (int k = 1; k <= DEPTH && k <= 6; k++) begin
      fill_to(k);
      step(1'b0, 1'b1);
      step(1'b1, 1'b0);
      step(1'b0, 1'b1);
      step(1'b1, 1'b1);
      step(1'b1, 1'b1);
      drain();
    end
    // full, pop at full with a push on the next edge, back to full, then empty every cycle
    fill_to(DEPTH);
    step(1'b1, 1'b0);  // refused by the bench at full: no push is driven
    step(1'b0, 1'b1);
    step(1'b1, 1'b0);
    step(1'b0, 1'b1);
    step(1'b1, 1'b1);
    drain();
    step(1'b0, 1'b1);  // pop when empty is not driven either
    // reset when full and when half full, then traffic again
    fill_to(DEPTH);
    reset_mid(2);
    step(1'b1, 1'b0);
    fill_to(DEPTH / 2 + 1);
    step(1'b0, 1'b1);
    reset_mid(3);
    step(1'b1, 1'b0);
    step(1'b1, 1'b1);
    drain();
  endtask

  task automatic random_traffic(input int n);
    // push and pop percentages: balanced, near full, near empty, every cycle, pop every cycle
    int push_prob[6] = '{50, 85, 25, 100, 60, 95};
    int pop_prob[6] = '{50, 30, 85, 100, 100, 70};
    for (int seg = 0; seg < 6; seg++) begin
      for (int i = 0; i < n / 6; i++) begin
        step(rng.percent(push_prob[seg]), rng.percent(pop_prob[seg]));
        if (seg == 1 && i == n / 12) reset_mid(2 + rng.below(3));
      end
    end
  endtask

  task automatic check_tiling();
`ifdef KM_ASAP7_MACROS
    string scope = {".u_", NAME, "."};  // the top names each shape's instance u_<NAME>
    int total = tb_macro_pkg::count_under(scope, "");
    int of_type = (MACRO_TYPE == "") ? 0 : tb_macro_pkg::count_under(scope, MACRO_TYPE);
    $display("%s storage: %0d macros, %0d of %s (area rule: %0d of %s)", NAME, total, of_type,
             MACRO_TYPE == "" ? "-" : MACRO_TYPE, MACRO_COUNT, MACRO_TYPE == "" ? "flops" : MACRO_TYPE);
    if (total != MACRO_COUNT || of_type != MACRO_COUNT) begin
      fail($sformatf("storage has %0d macros (%0d of the rule's type), the area rule gives %0d %s",
                     total, of_type, MACRO_COUNT, MACRO_TYPE == "" ? "(flops)" : MACRO_TYPE));
    end
`endif
  endtask

  task automatic report();
    int missed = 0;
    foreach (cover_hits[name]) begin
      bit needed = cover_required.exists(name);
      $display("cover %-30s %8d%s", name, cover_hits[name], needed ? "" : "  (not required)");
      if (needed && cover_hits[name] == 0) missed++;
    end
    if (missed > 0) fail($sformatf("%0d required cover points not hit", missed));
    $display("%s: %0d cycles, %0d words popped, %0d errors", NAME, cycles, pops, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
  endtask

  task automatic run();
    longint unsigned seed = 1;
    int random_cycles = RANDOM_CYCLES_DEFAULT;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", random_cycles));
    rng   = new(64'(seed) ^ 64'(DEPTH * 7919 + WIDTH));
    model = new();
    $display("%s: km_fifo_sync %0d x %0d, seed %0d", NAME, DEPTH, WIDTH, seed);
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
    fork
      forever #5 clk = ~clk;
    join_none
    repeat (4) @(negedge clk);
    check_outputs();
    rst_n = 1'b1;
    directed();
    random_traffic(random_cycles);
    drain();
    check_outputs();
    check_tiling();
    report();
    $finish;
  endtask

  initial begin
    string shape;
    if ($value$plusargs("shape=%s", shape) && shape == NAME) begin
      tb_fifo_ref_pkg::shapes_started++;
      run();
    end
  end

endmodule
