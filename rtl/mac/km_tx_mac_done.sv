// Transmit MAC frame records: from the end of framing to the /T/ word on the line, then done with
// the start-of-frame time, the tx and abort events and the diagnostic-frame pulse.
module km_tx_mac_done
  import km_pkg::*;
  import km_mac_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_RATE-1:0][15:0] path_lat_i,  // MAC-to-pin latency per rate, ns
    input km_ns_t now_ns_i,
    input logic rec_push_i,  // framing of a frame ended
    input km_txrec_t rec_i,
    input logic word_acc_i,  // a line word accepted by the PHY interface
    input logic word_sof_i,
    input logic word_eof_i,
    input km_rate_e word_rate_i,
    output logic done_vld_o,
    output km_txdone_t done_o,
    output km_port_evt_t evt_o,
    output logic diag_sent_o
);

  localparam int REC_DEPTH = 2;  // frames between framing end and their /T/ word: at most one

  km_txrec_t [REC_DEPTH-1:0] rec_q;
  logic rec_wr_ptr_q;
  logic rec_rd_ptr_q;
  logic [1:0] rec_cnt_q;
  logic rec_pop;
  km_txrec_t rec_head;
  logic [15:0] path_lat;
  logic [32:0] start_lo_q;
  logic [31:0] start_hi_q;
  logic done_vld_q;
  km_txdone_t done_q;
  km_port_evt_t evt_q;
  logic diag_sent_q;

  assign rec_pop  = word_acc_i && word_eof_i;
  assign rec_head = rec_q[rec_rd_ptr_q];

  always_ff @(posedge clk) begin
    if (rec_push_i) begin
      rec_q[rec_wr_ptr_q] <= rec_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_wr_ptr_q <= 1'b0;
      rec_rd_ptr_q <= 1'b0;
      rec_cnt_q <= '0;
    end else begin
      if (rec_push_i) rec_wr_ptr_q <= !rec_wr_ptr_q;
      if (rec_pop) rec_rd_ptr_q <= !rec_rd_ptr_q;
      if (rec_push_i != rec_pop) rec_cnt_q <= rec_push_i ? rec_cnt_q + 2'd1 : rec_cnt_q - 2'd1;
    end
  end

  always_comb begin
    unique case (word_rate_i)
      KM_RATE_1G: path_lat = path_lat_i[KM_RATE_1G];
      KM_RATE_100M: path_lat = path_lat_i[KM_RATE_100M];
      default: path_lat = path_lat_i[KM_RATE_10G];
    endcase
  end

  // start time: the low half is added when /S/ is accepted, the high half at the /T/ word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_lo_q <= '0;
      start_hi_q <= '0;
    end else if (word_acc_i && word_sof_i) begin
      start_lo_q <= {1'b0, now_ns_i[31:0]} + 33'(path_lat);
      start_hi_q <= now_ns_i[63:32];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_vld_q <= 1'b0;
      done_q <= '0;
      evt_q <= '0;
      diag_sent_q <= 1'b0;
    end else begin
      done_vld_q <= rec_pop;
      evt_q <= '0;
      diag_sent_q <= rec_pop && rec_head.diag && !rec_head.aborted;
      if (rec_pop) begin
        done_q <= '{
            aborted: rec_head.aborted,
            src: rec_head.src,
            head: rec_head.head,
            len: rec_head.len,
            start_ns: {start_hi_q + 32'(start_lo_q[32]), start_lo_q[31:0]}
        };
        evt_q.tx <= !rec_head.aborted;
        evt_q.tx_octets <= rec_head.aborted ? '0 : rec_head.octets;
        evt_q.abort <= rec_head.aborted;
      end
    end
  end

  assign done_vld_o  = done_vld_q;
  assign done_o      = done_q;
  assign evt_o       = evt_q;
  assign diag_sent_o = diag_sent_q;

endmodule
