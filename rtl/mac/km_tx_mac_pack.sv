// Transmit lane packer: writes chunks of up to 8 bytes into a 16-lane window at any lane and
// emits full XGMII words into the output register. Lanes above the fill level stay idle.
module km_tx_mac_pack
  import km_pkg::*;
  import km_mac_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          chunk_vld_i,
    input  km_txchunk_t                   chunk_i,
    output logic                          chunk_take_o,
    output logic                          word_vld_o,
    input  logic                          word_rdy_i,
    output km_txword_t                    word_o,
    output logic        [PACK_FILL_W-1:0] fill_o,        // lanes in the window
    output km_rate_e                      rate_o         // their rate
);

  km_txlane_t [PACK_LANES-1:0] win_q;
  km_txlane_t [PACK_LANES-1:0] win_merged;
  km_txlane_t [PACK_LANES-1:0] win_nxt;
  km_txlane_t [PACK_LANES-1:0] chunk_shifted;
  logic [PACK_FILL_W-1:0] fill_q;
  logic [PACK_FILL_W-1:0] fill_nxt;
  logic [PACK_FILL_W-1:0] pos;
  logic [PACK_FILL_W-1:0] fill_end;
  logic [PACK_LANES-1:0] write_lane;
  logic win_en;
  logic out_free;
  logic emit;
  logic insert;
  km_rate_e rate_q;
  km_rate_e word_rate;

  logic word_vld_q;
  km_txword_t word_q;
  km_txword_t word_nxt;

  assign out_free = !word_vld_q || word_rdy_i;

  // skip is non-zero only for CK_PRE; fill_q <= LANES and pos + n <= PACK_LANES by construction
  assign pos = fill_q + PACK_FILL_W'(chunk_i.skip);
  assign fill_end = pos + PACK_FILL_W'(chunk_i.n);

  // a chunk that completes a word needs the output register; one that does not goes in anyway
  assign chunk_take_o = chunk_vld_i && (out_free || (fill_end < PACK_FILL_W'(LANES)));
  assign insert = chunk_take_o;
  assign emit = out_free && ((insert && (fill_end >= PACK_FILL_W'(LANES)))
                             || (!insert && (fill_q >= PACK_FILL_W'(LANES))));

  always_comb begin
    chunk_shifted = '{default: TXLANE_IDLE};
    write_lane = '0;
    for (int i = 0; i < PACK_LANES; i++) begin
      for (int j = 0; j < LANES; j++) begin
        if (PACK_FILL_W'(i) == pos + PACK_FILL_W'(j)) begin
          chunk_shifted[i] = chunk_i.lane[j];
          write_lane[i] = (NBYTES_W'(j) < chunk_i.n);
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < PACK_LANES; i++) begin
      win_merged[i] = (insert && write_lane[i]) ? chunk_shifted[i] : win_q[i];
    end
  end

  // the word takes the new frame's rate only if its /S/ is in it (a rate change starts on lane 0)
  always_comb begin
    word_rate = rate_q;
    if (insert && (chunk_i.kind == CK_PRE) && (pos < PACK_FILL_W'(LANES))) begin
      word_rate = chunk_i.rate;
    end
  end

  always_comb begin
    word_nxt = '0;
    for (int i = 0; i < LANES; i++) begin
      word_nxt.word.d[8*i+:8] = win_merged[i].d;
      word_nxt.word.c[i] = win_merged[i].c;
      word_nxt.has_sof = word_nxt.has_sof | win_merged[i].sof;
      word_nxt.has_eof = word_nxt.has_eof | win_merged[i].eof;
      word_nxt.word.hold = word_nxt.word.hold | win_merged[i].hold;  // only ever on lane 0
    end
    word_nxt.rate = word_rate;
  end

  always_comb begin
    win_nxt  = win_merged;
    fill_nxt = insert ? fill_end : fill_q;
    if (emit) begin
      for (int i = 0; i < LANES; i++) begin
        win_nxt[i] = win_merged[i+LANES];
        win_nxt[i+LANES] = TXLANE_IDLE;
      end
      fill_nxt = fill_nxt - PACK_FILL_W'(LANES);
    end
  end

  assign win_en = insert || emit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_q  <= '{default: TXLANE_IDLE};
      fill_q <= '0;
    end else if (win_en) begin
      win_q  <= win_nxt;
      fill_q <= fill_nxt;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_q <= KM_RATE_10G;
    end else if (insert && (chunk_i.kind == CK_PRE)) begin
      rate_q <= chunk_i.rate;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_vld_q <= 1'b0;
    end else if (out_free) begin
      word_vld_q <= emit;
    end
  end

  // datapath register qualified by word_vld_q; the rate is reset because it is an output level
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q <= '0;
    end else if (emit) begin
      word_q <= word_nxt;
    end
  end

  assign word_vld_o = word_vld_q;
  assign word_o = word_q;
  assign fill_o = fill_q;
  assign rate_o = rate_q;

endmodule
