// Frame write engine: gathers 64-bit beats into 256-bit words for the packet SRAM, chains cells
// through the link RAM and keeps one spare cell so a cell boundary never waits for the allocator.
module km_buf_wreng
  import km_pkg::*;
  import km_buf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic init_done_i,
    // spare cell from the allocator
    output logic cell_req_o,
    input logic cell_gnt_i,
    input km_cell_t cell_i,
    output logic spare_vld_o,
    output km_cell_t spare_o,
    // frame: open in the spare cell, beats, the last beat closes it
    input logic open_i,
    input logic beat_vld_i,
    output logic beat_rdy_o,
    input logic [BEAT_W-1:0] beat_data_i,
    input logic beat_last_i,
    output km_cell_t head_o,  // of the open (or last closed) frame
    output km_cell_t tail_o,  // of the last closed frame
    output km_ncell_t ncells_o,  // of the last closed frame
    output logic closed_done_o,  // every word and link of the last closed frame written
    // link RAM write
    output logic lw_req_o,
    output km_cell_t lw_addr_o,
    output km_cell_t lw_data_o,
    input logic lw_gnt_i,
    // packet SRAM
    output logic sram_vld_o,
    output km_sram_req_t sram_o,
    input logic sram_gnt_i
);
  // A full word needs a slot below the last two; the slack absorbs a final partial word, so
  // ready never depends on the beat's last flag and a line client may wait 2 x NUM_CH - 1 cycles.
  localparam int WFIFO_DEPTH = 4;
  localparam int WFIFO_AW = $clog2(WFIFO_DEPTH);
  localparam int BIDX_W = $clog2(BEATS_PER_CELL);
  localparam int LANE_W = $clog2(BEATS_PER_WORD);

  // word FIFO slot: the beats gather in place, the rest is written with the word's last beat
  typedef struct packed {
    logic     tag;
    logic     bank;
    km_cell_t addr;
  } word_meta_t;

  // ---------------------------------------------------------------- spare cell
  logic     spare_vld_q;
  km_cell_t spare_q;
  logic     take_spare;

  assign cell_req_o = init_done_i && !spare_vld_q;
  assign spare_vld_o = spare_vld_q;
  assign spare_o = spare_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) spare_vld_q <= 1'b0;
    else if (cell_gnt_i) spare_vld_q <= 1'b1;
    else if (take_spare) spare_vld_q <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (cell_gnt_i) spare_q <= cell_i;
  end

  // ---------------------------------------------------------------- frame state
  logic                                                         open_q;
  logic                                                         tag_q;
  logic                                                         closed_tag_q;
  logic                                                         ovf_q;
  km_cell_t                                                     cur_cell_q;
  km_cell_t                                                     head_q;
  km_cell_t                                                     tail_q;
  logic       [     BIDX_W-1:0]                                 beat_idx_q;
  km_ncell_t                                                    ncells_q;
  km_ncell_t                                                    closed_ncells_q;
  logic       [     LANE_W-1:0]                                 lane;
  logic                                                         cell_end;
  logic                                                         next_cell;
  logic                                                         beat_acc;
  logic                                                         word_push;
  word_meta_t                                                   word_new;

  // link write pending
  logic                                                         lw_pend_q;
  logic                                                         lw_tag_q;
  km_cell_t                                                     lw_addr_q;
  km_cell_t                                                     lw_data_q;

  // word FIFO
  word_meta_t [WFIFO_DEPTH-1:0]                                 wfifo_q;
  logic       [WFIFO_DEPTH-1:0][BEATS_PER_WORD-1:0][BEAT_W-1:0] wdata_q;
  logic       [   WFIFO_AW-1:0]                                 wfifo_rd_q;
  logic       [   WFIFO_AW-1:0]                                 wfifo_wr_q;
  logic       [     WFIFO_AW:0]                                 wfifo_cnt_q;
  logic                                                         word_pop;

  assign lane = beat_idx_q[LANE_W-1:0];
  assign cell_end = (beat_idx_q == BIDX_W'(BEATS_PER_CELL - 1));
  // a cell boundary needs the spare and a free link-write slot
  assign beat_rdy_o = open_q && (wfifo_cnt_q != (WFIFO_AW + 1)'(WFIFO_DEPTH)) &&
      ((lane != LANE_W'(BEATS_PER_WORD - 1)) || (wfifo_cnt_q < (WFIFO_AW + 1)'(WFIFO_DEPTH - 1))) &&
      (!cell_end || ovf_q || (spare_vld_q && !lw_pend_q));
  assign beat_acc = beat_vld_i && beat_rdy_o;
  assign next_cell = beat_acc && cell_end && !beat_last_i && !ovf_q &&
      (ncells_q != km_ncell_t'(MAX_FRAME_CELLS));
  assign take_spare = open_i || next_cell;
  assign word_push = beat_acc && !ovf_q && ((lane == LANE_W'(BEATS_PER_WORD - 1)) || beat_last_i);

  always_comb begin
    word_new.tag  = tag_q;
    word_new.bank = beat_idx_q[BIDX_W-1];
    word_new.addr = cur_cell_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      tag_q <= 1'b0;
      closed_tag_q <= 1'b1;
      ovf_q <= 1'b0;
      cur_cell_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      beat_idx_q <= '0;
      ncells_q <= '0;
      closed_ncells_q <= '0;
    end else begin
      if (open_i) begin
        open_q <= 1'b1;
        tag_q <= !tag_q;
        ovf_q <= 1'b0;
        cur_cell_q <= spare_q;
        head_q <= spare_q;
        beat_idx_q <= '0;
        ncells_q <= km_ncell_t'(1);
      end else if (beat_acc) begin
        if (beat_last_i) begin
          open_q <= 1'b0;
          closed_tag_q <= tag_q;
          tail_q <= cur_cell_q;
          closed_ncells_q <= ncells_q;
        end else if (cell_end) begin
          if (next_cell) begin
            cur_cell_q <= spare_q;
            ncells_q   <= ncells_q + 1'b1;
            beat_idx_q <= '0;
          end else begin
            ovf_q <= 1'b1;  // over the reservation: the writer drops the frame
          end
        end else begin
          beat_idx_q <= beat_idx_q + 1'b1;
        end
      end
    end
  end

  // A beat is taken only below a full FIFO, so the slot at the write pointer is free: the word
  // gathers there and needs no register of its own.
  always_ff @(posedge clk) begin
    if (beat_acc) wdata_q[wfifo_wr_q][lane] <= beat_data_i;
  end

  // ---------------------------------------------------------------- link write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lw_pend_q <= 1'b0;
      lw_tag_q  <= 1'b0;
      lw_addr_q <= '0;
      lw_data_q <= '0;
    end else if (next_cell) begin
      lw_pend_q <= 1'b1;
      lw_tag_q  <= tag_q;
      lw_addr_q <= cur_cell_q;
      lw_data_q <= spare_q;
    end else if (lw_gnt_i) begin
      lw_pend_q <= 1'b0;
    end
  end
  assign lw_req_o   = lw_pend_q;
  assign lw_addr_o  = lw_addr_q;
  assign lw_data_o  = lw_data_q;

  // ---------------------------------------------------------------- word FIFO to the SRAM
  assign word_pop   = sram_gnt_i;
  assign sram_vld_o = (wfifo_cnt_q != '0);
  always_comb begin
    sram_o.we = 1'b1;
    sram_o.bank = wfifo_q[wfifo_rd_q].bank;
    sram_o.addr = wfifo_q[wfifo_rd_q].addr;
    sram_o.wdata = wdata_q[wfifo_rd_q];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wfifo_rd_q  <= '0;
      wfifo_wr_q  <= '0;
      wfifo_cnt_q <= '0;
    end else begin
      if (word_push) wfifo_wr_q <= wfifo_wr_q + 1'b1;
      if (word_pop) wfifo_rd_q <= wfifo_rd_q + 1'b1;
      wfifo_cnt_q <= wfifo_cnt_q + (WFIFO_AW + 1)'(word_push) - (WFIFO_AW + 1)'(word_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (word_push) wfifo_q[wfifo_wr_q] <= word_new;
  end

  // ---------------------------------------------------------------- closed-frame status
  always_comb begin
    closed_done_o = !(lw_pend_q && (lw_tag_q == closed_tag_q));
    for (int i = 0; i < WFIFO_DEPTH; i++) begin
      if (((WFIFO_AW + 1)'(i) < wfifo_cnt_q) &&
          (wfifo_q[WFIFO_AW'(wfifo_rd_q+WFIFO_AW'(i))].tag == closed_tag_q)) begin
        closed_done_o = 1'b0;
      end
    end
  end
  assign head_o   = head_q;
  assign tail_o   = tail_q;
  assign ncells_o = closed_ncells_q;
endmodule
