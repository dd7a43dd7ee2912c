// Synchronous first-word fall-through FIFO: storage in km_ram_1r1w behind a two-entry output
// stage, so that head is a flop. At the ports it behaves as a flop FIFO: a push into an empty
// FIFO is at head the next cycle, a push when full and a pop when empty are ignored.
module km_fifo_sync #(
    parameter  int WIDTH = 8,
    parameter  int DEPTH = 4,
    localparam int CNT_W = $clog2(DEPTH + 1)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             push,
    input  logic [WIDTH-1:0] push_data,
    input  logic             pop,
    output logic             not_empty,
    output logic             full,
    output logic [CNT_W-1:0] count,
    output logic [WIDTH-1:0] head
);

  localparam int STAGE_N = 2;  // output stage entries
  localparam int STAGE_W = 2;  // stage count 0..2, plus a read in flight fits too
  localparam bit HAS_RAM = DEPTH > STAGE_N;
  localparam int RAM_DEPTH = HAS_RAM ? DEPTH - STAGE_N : 1;
  localparam int RAM_AW = (RAM_DEPTH > 1) ? $clog2(RAM_DEPTH) : 1;
  localparam int RAM_CNT_W = $clog2(RAM_DEPTH + 1);

  logic [CNT_W-1:0] count_q;
  logic do_push;
  logic do_pop;

  // output stage: entry 0 is head; entries below stage_cnt_q hold the oldest words
  logic [WIDTH-1:0] stage_q[STAGE_N];
  logic [STAGE_W-1:0] stage_cnt_q;
  logic [STAGE_W-1:0] stage_keep;  // entries left after this cycle's pop
  logic stage_room;  // the stage takes a word next cycle
  logic [WIDTH-1:0] stage_nxt[STAGE_N];
  logic [STAGE_N-1:0] stage_load;

  // storage: words behind the stage and the read in flight
  logic [RAM_CNT_W-1:0] ram_cnt_q;  // written and not yet read
  logic ram_empty;
  logic rd_pend_q;  // a storage read was issued last cycle: ram_rdata is valid
  logic [WIDTH-1:0] ram_rdata;
  logic ram_wen;
  logic ram_ren;
  logic bypass;

  // words arriving at the stage this cycle, oldest first: the read in flight, then a bypass
  logic in0_vld;
  logic [WIDTH-1:0] in0;
  logic in1_vld;

  assign do_push    = push && !full;
  assign do_pop     = pop && not_empty;
  assign not_empty  = count_q != '0;
  assign full       = count_q == CNT_W'(DEPTH);
  assign count      = count_q;
  assign head       = stage_q[0];

  assign stage_keep = stage_cnt_q - STAGE_W'(do_pop);
  assign stage_room = (stage_keep + STAGE_W'(rd_pend_q)) < STAGE_W'(STAGE_N);

  // A push goes straight to the stage only with no older word in storage; it lands behind a
  // word still in flight from the storage, so order holds. Whenever storage holds a word, the
  // stage and the read in flight hold two, so head is valid whenever count is not zero.
  assign ram_empty  = ram_cnt_q == '0;
  assign bypass     = do_push && ram_empty && stage_room;
  assign ram_wen    = do_push && !bypass;
  assign ram_ren    = !ram_empty && stage_room;

  assign in0_vld    = rd_pend_q || bypass;
  assign in0        = rd_pend_q ? ram_rdata : push_data;
  assign in1_vld    = rd_pend_q && bypass;

  always_comb begin
    stage_nxt  = stage_q;
    stage_load = '0;
    unique case (stage_keep)
      STAGE_W'(0): begin
        stage_load[0] = in0_vld;
        stage_nxt[0]  = in0;
        stage_load[1] = in1_vld;
        stage_nxt[1]  = push_data;
      end
      STAGE_W'(1): begin
        stage_load[0] = do_pop;  // two entries, one popped: entry 1 moves up
        stage_nxt[0]  = stage_q[1];
        stage_load[1] = in0_vld;
        stage_nxt[1]  = in0;
      end
      default: ;  // stage full and not popped: no room, nothing arrives
    endcase
  end

  // Stage words are datapath: only entries below stage_cnt_q are ever read.
  always_ff @(posedge clk) begin
    for (int e = 0; e < STAGE_N; e++) begin
      if (stage_load[e]) stage_q[e] <= stage_nxt[e];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q     <= '0;
      stage_cnt_q <= '0;
    end else begin
      if (do_push != do_pop) count_q <= do_push ? count_q + 1'b1 : count_q - 1'b1;
      stage_cnt_q <= stage_keep + STAGE_W'(in0_vld) + STAGE_W'(in1_vld);
    end
  end

  if (HAS_RAM) begin : g_ram
    logic [RAM_AW-1:0] wptr_q;
    logic [RAM_AW-1:0] rptr_q;

    function automatic logic [RAM_AW-1:0] ptr_inc(logic [RAM_AW-1:0] ptr);
      return (ptr == RAM_AW'(RAM_DEPTH - 1)) ? '0 : ptr + 1'b1;
    endfunction

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wptr_q    <= '0;
        rptr_q    <= '0;
        ram_cnt_q <= '0;
        rd_pend_q <= 1'b0;
      end else begin
        if (ram_wen) wptr_q <= ptr_inc(wptr_q);
        if (ram_ren) rptr_q <= ptr_inc(rptr_q);
        if (ram_wen != ram_ren) ram_cnt_q <= ram_wen ? ram_cnt_q + 1'b1 : ram_cnt_q - 1'b1;
        rd_pend_q <= ram_ren;
      end
    end

    // count never passes DEPTH, so a write never meets an unread word or the word being read
    km_ram_1r1w #(
        .DEPTH(RAM_DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .wen  (ram_wen),
        .waddr(wptr_q),
        .wdata(push_data),
        .wmask({WIDTH{1'b1}}),
        .ren  (ram_ren),
        .raddr(rptr_q),
        .rdata(ram_rdata)
    );
  end else begin : g_no_ram
    // DEPTH of two or less: the stage is the whole FIFO
    assign ram_cnt_q = '0;
    assign rd_pend_q = 1'b0;
    assign ram_rdata = '0;
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_ram;
    assign unused_ram = ram_wen ^ ram_ren;
    /* verilator lint_on UNUSEDSIGNAL */
  end

endmodule
