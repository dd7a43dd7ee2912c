// Avalon-ST source for one host TX port (readyLatency 0): frames from the C side, random gaps
// and case-chosen stalls, valid and data held until the block takes the beat.
module km_tb_avst_src #(
    parameter int CLS = 0
) (
    input  logic        clk,
    input  logic        rst_n,
    output logic [63:0] data,
    output logic        valid,
    input  logic        ready,
    output logic        sop,
    output logic        eop,
    output logic [ 2:0] empty,
    output logic [15:0] channel
);
  timeunit 1ns; timeprecision 1fs;
  import km_tb_dpi_pkg::*;

  localparam int BEAT_BYTES = 8;

  int active;
  int frame_len;
  int frame_channel;
  int pos;
  int held;  // case-chosen stall before this beat

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid <= 1'b0;
      sop   <= 1'b0;
      eop   <= 1'b0;
      if (active != 0) km_tb_host_tx_abort(CLS);
      active = 0;
    end else begin
      if (valid && ready && eop) begin
        km_tb_host_tx_done(CLS, dut_now());
        active = 0;
      end
      if (!valid || ready) begin
        if (active == 0 && km_tb_host_tx_poll(CLS, frame_channel, frame_len) != 0) begin
          active = 1;
          pos = 0;
        end
        held = active != 0 ? km_tb_host_tx_hold(CLS, pos) : 0;
        if (active != 0 && pos < frame_len && held == 0 && !km_tb_rand_pct(km_tb_bp(0))) begin
          logic [63:0] beat;
          int n;
          n = frame_len - pos < BEAT_BYTES ? frame_len - pos : BEAT_BYTES;
          beat = '0;
          for (int i = 0; i < n; i++) beat[8*i+:8] = 8'(km_tb_host_tx_byte(CLS, pos + i));
          data <= beat;
          sop <= pos == 0;
          eop <= pos + n >= frame_len;
          empty <= 3'(BEAT_BYTES - n);
          channel <= 16'(frame_channel);
          valid <= 1'b1;
          pos += n;
        end else begin
          valid <= 1'b0;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ready))
  else $error("avst tx %0d: ready unknown", CLS);
endmodule
