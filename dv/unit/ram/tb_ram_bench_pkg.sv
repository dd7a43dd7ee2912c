// Stimulus, checks and cover points of the RAM wrapper bench, one class per shape. The plan is
// built up front (fill and read-back of every word, directed corners, random traffic on hot
// rows); the module runs it one cycle at a time. Kept in a class so that Verilator compiles the
// sequences once instead of inlining them at every call.
package tb_ram_bench_pkg;

  class ram_bench #(
      bit SINGLE_PORT = 1'b0,
      int DEPTH = 16,
      int WIDTH = 8,
      int FOLD = 1  // words per macro row in the area rule's tiling (1: unfolded, flops)
  );
    typedef logic [WIDTH-1:0] word_t;

    // One cycle of traffic, or a reset held for low_cycles. On km_ram_1p a read and a write
    // never meet: the generators give one or the other.
    typedef struct {
      bit    reset;
      int    low_cycles;
      bit    wen;
      int    waddr;
      word_t wdata;
      word_t wmask;
      bit    ren;
      int    raddr;
    } op_t;

    localparam word_t ONES = '1;
    localparam int ROWS = (DEPTH + FOLD - 1) / FOLD;

    string name;
    tb_ram_ref_pkg::tb_rng rng;
    tb_ram_ref_pkg::ram_ref #(DEPTH, WIDTH) model;
    op_t plan_q[$];
    op_t gen_prev;  // the op generated last, for the generators' address choices
    int hot_rows[4];

    int errors = 0;
    longint cycles = 0;
    word_t exp_word = '0;
    word_t exp_known = '0;
    bit read_last_edge = 1'b0;
    bit stable_ok = 1'b0;  // rdata must equal last_rdata unless a read was taken
    word_t last_rdata = '0;
    op_t prev_op;  // the op of the last edge
    // row write buffer as the specification runs it, tracked for the cover points only
    bit buf_valid = 1'b0;
    int buf_row = 0;
    int cover_hits[string];
    bit cover_required[string];

    function new(string shape_name, bit [63:0] seed);
      name = shape_name;
      rng = new(seed ^ 64'(DEPTH * 7919 + WIDTH));
      model = new();
      hot_rows = '{0, ROWS - 1, rng.below(ROWS), rng.below(ROWS)};
      gen_prev = idle_op();
      prev_op = gen_prev;
      need_covers();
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

    function void need_covers();
      cover_need("read_after_write");
      cover_need("write_last_word");
      cover_need("read_last_word");
      cover_need("all_words_written");
      cover_need("all_words_read");
      cover_need("rdata_held");
      cover_need("reset_read_pending");
      cover_need("reset_mid_traffic");
      if (FOLD > 1) begin
        cover_need("row_writes_back_to_back");
        cover_need("read_after_row_write");
      end
      if (!SINGLE_PORT) begin
        cover_need("same_addr_read_write");
        cover_need("write_mask_partial");
        cover_need("write_mask_none");
        if (FOLD > 1) begin
          cover_need("same_row_other_slot");
          cover_need("buf_fill");
          cover_need("buf_read_hit");
          cover_need("buf_read_hit_with_write");
          cover_need("buf_merge");
          cover_need("buf_replace");
          cover_need("buf_held_by_write");
          cover_need("buf_held_by_read");
          cover_need("buf_drain");
          cover_need("reset_buffer_full");
        end
      end
    endfunction

    // ---------------------------------------------------------------- generators

    function word_t random_word();
      word_t word;
      for (int i = 0; i < WIDTH; i += 64) begin
        bit [63:0] chunk = rng.next();
        for (int b = 0; b < 64 && i + b < WIDTH; b++) word[i+b] = chunk[b];
      end
      return word;
    endfunction

    // mostly partial masks, with ones, none and single bits in the mix
    function word_t random_mask();
      int unsigned pick = rng.below(100);
      if (pick < 30) return ONES;
      if (pick < 35) return '0;
      if (pick < 45) return word_t'(1) << rng.below(WIDTH);
      return random_word();
    endfunction

    function int row_of(int address);
      return address / FOLD;
    endfunction

    // word of a row and slot; the last row of a depth that is not a multiple of the fold is short
    function int word_at(int row, int slot);
      int address = row * FOLD + (slot % FOLD);
      return (address < DEPTH) ? address : DEPTH - 1;
    endfunction

    function int pick_addr();
      int unsigned pick = rng.below(100);
      if (pick < 50) return word_at(hot_rows[rng.below(4)], rng.below(FOLD));
      if (pick < 58) return DEPTH - 1;
      if (pick < 62) return 0;
      return rng.below(DEPTH);
    endfunction

    // idle ports still see changing addresses and data
    function op_t idle_op();
      op_t op;
      op.reset      = 1'b0;
      op.low_cycles = 0;
      op.wen        = 1'b0;
      op.ren        = 1'b0;
      op.waddr      = rng.below(DEPTH);
      op.raddr      = rng.below(DEPTH);
      op.wdata      = random_word();
      op.wmask      = random_mask();
      return op;
    endfunction

    function op_t write_op(op_t base, int address, word_t mask);
      op_t op = base;
      op.wen   = 1'b1;
      op.waddr = address;
      op.wdata = random_word();
      op.wmask = SINGLE_PORT ? ONES : mask;
      if (SINGLE_PORT) op.ren = 1'b0;
      return op;
    endfunction

    function op_t read_op(op_t base, int address);
      op_t op = base;
      op.ren   = 1'b1;
      op.raddr = address;
      if (SINGLE_PORT) op.wen = 1'b0;
      return op;
    endfunction

    function void add(op_t op);
      plan_q.push_back(op);
      gen_prev = op;
    endfunction

    function void add_idle();
      add(idle_op());
    endfunction

    function void add_w(int address, word_t mask);
      add(write_op(idle_op(), address, mask));
    endfunction

    function void add_r(int address);
      add(read_op(idle_op(), address));
    endfunction

    function void add_wr(int write_address, word_t mask, int read_address);
      add(read_op(write_op(idle_op(), write_address, mask), read_address));
    endfunction

    function void add_reset(int low_cycles);
      op_t op = idle_op();
      op.reset      = 1'b1;
      op.low_cycles = low_cycles;
      add(op);
    endfunction

    function op_t random_op(int wprob, int rprob);
      op_t op = idle_op();
      int unsigned pick = rng.below(100);
      op.ren   = rng.percent(rprob);
      op.wen   = rng.percent(wprob);
      op.raddr = pick_addr();
      if (pick < 20) op.waddr = op.raddr;
      else if (pick < 45 && FOLD > 1)
        op.waddr = word_at(row_of(op.raddr), op.raddr % FOLD + 1 + rng.below(FOLD - 1));
      else if (pick < 55) op.waddr = gen_prev.raddr;
      else op.waddr = pick_addr();
      if (gen_prev.wen && rng.percent(15)) op.raddr = gen_prev.waddr;
      else if (gen_prev.wen && FOLD > 1 && rng.percent(10))
        op.raddr = word_at(row_of(gen_prev.waddr), gen_prev.waddr % FOLD + 1);
      if (SINGLE_PORT) op.wmask = ONES;
      if (SINGLE_PORT && op.wen && op.ren) begin
        if (rng.percent(50)) op.wen = 1'b0;
        else op.ren = 1'b0;
      end
      return op;
    endfunction

    // ---------------------------------------------------------------- directed corners

    function void same_addr_corner(int address);
      add_w(address, ONES);
      add_wr(address, ONES, address);  // old word
      add_r(address);  // new word
      add_wr(address, random_mask(), address);
      add_r(address);
    endfunction

    function void mask_corner(int address);
      add_w(address, ONES);
      add_w(address, random_word());
      add_r(address);
      add_wr(address, random_word(), address);
      add_wr(address, '0, address);
      add_r(address);
      for (int b = 0; b < WIDTH; b += 1 + WIDTH / 8) add_w(address, word_t'(1) << b);
      add_r(address);
    endfunction

    // every slot of a row written back to back, each read on the next edge and at the end
    function void row_writes_corner(int row);
      for (int s = 0; s < FOLD; s++) add_w(word_at(row, s), ONES);
      for (int s = 0; s < FOLD; s++) add_wr(word_at(row, s), random_mask(), word_at(row, s + FOLD - 1));
      for (int s = 0; s < FOLD; s++) add_r(word_at(row, s));
    endfunction

    // a write meeting a read of its row: buffered, read back from the buffer, drained by an
    // idle cycle, then read from the macro
    function void buffer_fill_corner(int row);
      add_wr(word_at(row, 1), random_mask(), word_at(row, 0));
      add_r(word_at(row, 1));
      add_r(word_at(row, 0));
      add_idle();
      add_r(word_at(row, 1));
    endfunction

    // writes to the buffered row merge; a read of the buffered word on a merge edge gets the
    // old word
    function void buffer_merge_corner(int row);
      add_wr(word_at(row, 1), random_mask(), word_at(row, 0));
      add_wr(word_at(row, 2), random_mask(), word_at(row, 1));
      add_wr(word_at(row, 1), random_mask(), word_at(row, 1));
      add_wr(word_at(row, 1), random_mask(), word_at(row, 2));
      add_wr(word_at(row, 3), ONES, word_at(row, 3));
      for (int s = 0; s < FOLD; s++) add_r(word_at(row, s));
      add_r(word_at((row + 1) % ROWS, 0));
      for (int s = 0; s < FOLD; s++) add_r(word_at(row, s));
    endfunction

    // a second row takes the buffer: the first must reach the macro at once
    function void buffer_replace_corner(int row_a, int row_b);
      add_wr(word_at(row_a, 1), random_mask(), word_at(row_a, 0));
      add_wr(word_at(row_b, 1), random_mask(), word_at(row_b, 0));
      add_r(word_at(row_a, 1));
      add_wr(word_at(row_a, 2), random_mask(), word_at(row_b, 1));
      add_wr(word_at(row_a, 0), random_mask(), word_at(row_a, 3));
      add_wr(word_at(row_b, 0), random_mask(), word_at(row_b, 2));
      for (int s = 0; s < FOLD; s++) add_r(word_at(row_a, s));
      for (int s = 0; s < FOLD; s++) add_r(word_at(row_b, s));
    endfunction

    // the buffer cannot drain while every cycle has a direct write or reads its row
    function void buffer_held_corner(int row);
      add_wr(word_at(row, 0), random_mask(), word_at(row, 1));
      repeat (6) begin
        int other = (row + 1 + rng.below(ROWS - 1)) % ROWS;
        add_wr(word_at(other, rng.below(FOLD)), random_mask(), word_at(row, rng.below(FOLD)));
      end
      repeat (3) add_r(word_at(row, rng.below(FOLD)));
      add_wr(word_at(row, 0), random_mask(), word_at(row, 0));
      add_wr(word_at(row, 1), random_mask(), word_at(row, 0));
      add_idle();
      for (int s = 0; s < FOLD; s++) add_r(word_at(row, s));
    endfunction

    // reset with a buffered write and a read pending; then the row works from scratch
    function void reset_buffer_corner(int row);
      add_wr(word_at(row, 1), ONES, word_at(row, 0));
      add_r(word_at(row, 1));
      add_reset(3);
      repeat (2) add_idle();  // rdata held after reset
      for (int s = 0; s < FOLD; s++) add_w(word_at(row, s), ONES);
      for (int s = 0; s < FOLD; s++) add_r(word_at(row, s));
    endfunction

    // single port: writes of neighbouring slots and reads between them; rdata holds over writes
    function void single_port_corner(int row);
      int address = word_at(row, rng.below(FOLD));
      for (int s = 0; s < FOLD; s++) add_w(word_at(row, s), ONES);
      add_r(word_at(row, 0));
      add_w(word_at(row, 1), ONES);
      add_r(word_at(row, 1));
      add_r(word_at(row, 0));
      add_w(address, ONES);
      add_r(address);
      repeat (3) add_w(pick_addr(), ONES);
      add_idle();
      for (int s = 0; s < FOLD; s++) add_r(word_at(row, s));
      add_r(address);
      add_reset(2);
      repeat (2) add_idle();
      add_w(address, ONES);
      add_r(address);
    endfunction

    // ---------------------------------------------------------------- the plan

    // every word written in order, then every word read (with random writes beside on 1R1W)
    function void full_range();
      for (int a = 0; a < DEPTH; a++) begin
        op_t op = write_op(idle_op(), a, ONES);
        if (!SINGLE_PORT && a > 0) op = read_op(op, rng.percent(50) ? a - 1 : rng.below(a));
        add(op);
      end
      for (int a = 0; a < DEPTH; a++) begin
        op_t op = read_op(idle_op(), a);
        if (!SINGLE_PORT && rng.percent(50)) op = write_op(op, pick_addr(), random_mask());
        add(op);
      end
    endfunction

    function void directed();
      int rows_to_try[3];
      rows_to_try = '{0, ROWS - 1, rng.below(ROWS)};
      foreach (rows_to_try[i]) begin
        int row = rows_to_try[i];
        if (SINGLE_PORT) begin
          single_port_corner(row);
        end else begin
          same_addr_corner(word_at(row, 0));
          mask_corner(word_at(row, FOLD - 1));
          row_writes_corner(row);
          buffer_fill_corner(row);
          buffer_merge_corner(row);
          buffer_replace_corner(row, (row + 1 + rng.below(ROWS - 1)) % ROWS);
          buffer_held_corner(row);
        end
      end
      if (!SINGLE_PORT) reset_buffer_corner(rows_to_try[2]);
    endfunction

    // four mixes of write and read rates; a reset once in the second, right after a read
    function void random_traffic(int n);
      int wprob[4] = '{70, 90, 30, 100};
      int rprob[4] = '{70, 30, 90, 100};
      for (int seg = 0; seg < 4; seg++) begin
        for (int i = 0; i < n / 4; i++) begin
          add(random_op(wprob[seg], rprob[seg]));
          if (seg == 1 && i == n / 8) begin
            add_r(pick_addr());
            add_reset(2 + rng.below(3));
          end
        end
      end
    endfunction

    function void plan(int random_cycles);
      full_range();
      directed();
      random_traffic(random_cycles);
      repeat (2) add_idle();
    endfunction

    // ---------------------------------------------------------------- checks

    // At a falling edge: rdata is the word read at the last rising edge (on the bits written
    // since reset), else unchanged since the last check.
    function void check(word_t rdata);
      if (read_last_edge) begin
        if (((rdata ^ exp_word) & exp_known) != '0) begin
          fail($sformatf("read of 0x%0h: got %h, expected %h on bits %h", prev_op.raddr, rdata,
                         exp_word, exp_known));
        end
      end else if (stable_ok) begin
        if (rdata != last_rdata) fail($sformatf("rdata changed without a read: %h, was %h", rdata, last_rdata));
        else cover_hit("rdata_held");
      end
      last_rdata = rdata;
      stable_ok  = 1'b1;
    endfunction

    function void track_buffer(op_t op);
      int wrow = row_of(op.waddr);
      int rrow = row_of(op.raddr);
      bit read_hits = op.ren && buf_valid && rrow == buf_row;
      if (SINGLE_PORT || FOLD == 1) return;
      if (read_hits) cover_hit("buf_read_hit");
      if (read_hits && op.wen && wrow == buf_row) cover_hit("buf_read_hit_with_write");
      if (op.wen) begin
        if (buf_valid && wrow == buf_row) begin
          cover_hit("buf_merge");
        end else if (op.ren && wrow == rrow) begin
          if (buf_valid) cover_hit("buf_replace");
          cover_hit("buf_fill");
          buf_valid = 1'b1;
          buf_row   = wrow;
        end else if (buf_valid) begin
          cover_hit("buf_held_by_write");
        end
      end else if (buf_valid) begin
        if (op.ren && rrow == buf_row) begin
          cover_hit("buf_held_by_read");
        end else begin
          cover_hit("buf_drain");
          buf_valid = 1'b0;
        end
      end
    endfunction

    function void cover_edge(op_t op);
      if (op.wen && op.ren && op.waddr == op.raddr) cover_hit("same_addr_read_write");
      if (op.wen && op.wmask != ONES && op.wmask != '0) cover_hit("write_mask_partial");
      if (op.wen && op.wmask == '0) cover_hit("write_mask_none");
      if (op.ren && prev_op.wen && op.raddr == prev_op.waddr) cover_hit("read_after_write");
      if (op.wen && op.waddr == DEPTH - 1) cover_hit("write_last_word");
      if (op.ren && op.raddr == DEPTH - 1) cover_hit("read_last_word");
      if (FOLD > 1) begin
        if (op.wen && op.ren && row_of(op.waddr) == row_of(op.raddr) && op.waddr != op.raddr) begin
          cover_hit("same_row_other_slot");
        end
        if (op.wen && prev_op.wen && row_of(op.waddr) == row_of(prev_op.waddr) &&
            op.waddr != prev_op.waddr) begin
          cover_hit("row_writes_back_to_back");
        end
        if (op.ren && prev_op.wen && row_of(op.raddr) == row_of(prev_op.waddr) &&
            op.raddr != prev_op.waddr) begin
          cover_hit("read_after_row_write");
        end
      end
      track_buffer(op);
    endfunction

    // a rising edge with op on the ports
    function void clock_edge(op_t op);
      word_t rd_word;
      word_t rd_known;
      cycles++;
      cover_edge(op);
      model.clock_edge(op.wen, op.waddr, op.wdata, op.wmask, op.ren, op.raddr, rd_word, rd_known);
      if (op.ren) begin
        exp_word  = rd_word;
        exp_known = rd_known;
      end
      read_last_edge = op.ren;
      prev_op = op;
      written_once(op);
    endfunction

    // the full-range covers count words, not ops: every word written and read since the start
    bit written_words[int];
    bit read_words[int];
    function void written_once(op_t op);
      if (op.wen && !written_words.exists(op.waddr)) begin
        written_words[op.waddr] = 1'b1;
        if (written_words.num() == DEPTH) cover_hit("all_words_written");
      end
      if (op.ren && !read_words.exists(op.raddr)) begin
        read_words[op.raddr] = 1'b1;
        if (read_words.num() == DEPTH) cover_hit("all_words_read");
      end
    endfunction

    // Reset asserted between edges. Contents and a buffered write need not survive; rdata may
    // change on the assertion, then holds still until the next read.
    function void reset_begin();
      if (read_last_edge) cover_hit("reset_read_pending");
      if (buf_valid) cover_hit("reset_buffer_full");
      cover_hit("reset_mid_traffic");
      model.forget();
      buf_valid = 1'b0;
      stable_ok = 1'b0;
      read_last_edge = 1'b0;
    endfunction

    function void reset_end();
      prev_op = idle_op();
    endfunction

    function void reset_cycle();
      cycles++;
    endfunction

    // the macro tiling of this shape's instance against the area rule's
    function void check_tiling(string scope, string macro_type, int macro_count);
      int total = tb_macro_pkg::count_under(scope, "");
      int of_type = (macro_type == "") ? 0 : tb_macro_pkg::count_under(scope, macro_type);
      $display("%s tiling: %0d macros, %0d of %s (area rule: %0d %s)", name, total, of_type,
               macro_type == "" ? "-" : macro_type, macro_count, macro_type == "" ? "(flops)" : macro_type);
      if (total != macro_count || of_type != macro_count) begin
        fail($sformatf("tiling has %0d macros (%0d of the rule's type), the area rule gives %0d %s",
                       total, of_type, macro_count, macro_type == "" ? "(flops)" : macro_type));
      end
    endfunction

    function void report();
      int missed = 0;
      foreach (cover_hits[point]) begin
        bit needed = cover_required.exists(point);
        $display("cover %-26s %8d%s", point, cover_hits[point], needed ? "" : "  (not required)");
        if (needed && cover_hits[point] == 0) missed++;
      end
      if (missed > 0) fail($sformatf("%0d required cover points not hit", missed));
      $display("%s: %0d cycles, %0d errors", name, cycles, errors);
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED");
    endfunction
  endclass

endpackage
