// Packet SRAM: two banks by word parity within a cell, one arbiter per bank.
// Line clients (TX readers, RX writers) first in round robin; host clients round robin after.
module km_buf_sram
  import km_pkg::*;
  import km_buf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_SRAM_CL-1:0] req_vld_i,
    input km_sram_req_t [NUM_SRAM_CL-1:0] req_i,
    output logic [NUM_SRAM_CL-1:0] gnt_o,
    output logic [NUM_SRAM_CL-1:0] rvld_o,  // read data for this client, two cycles after grant
    output logic [NUM_SRAM_CL-1:0] rbank_o,  // bank holding that read data
    output logic [WORDS_PER_CELL-1:0][WORD_W-1:0] rdata_o
);
  localparam int NUM_HOST_CL = NUM_SRAM_CL - NUM_LINE_CL;

  logic [WORDS_PER_CELL-1:0][NUM_SRAM_CL-1:0] bank_gnt;
  logic [WORDS_PER_CELL-1:0][NUM_SRAM_CL-1:0] bank_rd_s2;  // read data returns to these clients

  for (genvar b = 0; b < WORDS_PER_CELL; b++) begin : g_bank
    logic         [NUM_LINE_CL-1:0] line_req;
    logic         [NUM_LINE_CL-1:0] line_gnt;
    logic         [NUM_HOST_CL-1:0] host_req;
    logic         [NUM_HOST_CL-1:0] host_gnt;
    logic                           line_any;
    // access registered in front of the macro
    logic                           en_s1;
    logic                           we_s1;
    km_cell_t                       addr_s1;
    logic         [     WORD_W-1:0] wdata_s1;
    logic         [NUM_SRAM_CL-1:0] rd_client_s1;
    km_sram_req_t                   sel_req;

    for (genvar c = 0; c < NUM_SRAM_CL; c++) begin : g_req
      if (c < NUM_LINE_CL) begin : g_line
        assign line_req[c] = req_vld_i[c] && (req_i[c].bank == 1'(b));
      end else begin : g_host
        assign host_req[c-NUM_LINE_CL] = req_vld_i[c] && (req_i[c].bank == 1'(b));
      end
    end
    assign line_any = |line_req;

    km_buf_rr #(
        .N(NUM_LINE_CL)
    ) u_line_rr (
        .clk  (clk),
        .rst_n(rst_n),
        .req  (line_req),
        .adv  (1'b1),
        .gnt  (line_gnt)
    );

    km_buf_rr #(
        .N(NUM_HOST_CL)
    ) u_host_rr (
        .clk  (clk),
        .rst_n(rst_n),
        .req  (host_req & {NUM_HOST_CL{!line_any}}),
        .adv  (1'b1),
        .gnt  (host_gnt)
    );

    assign bank_gnt[b] = {host_gnt, line_gnt};

    always_comb begin
      sel_req = '0;
      for (int c = 0; c < NUM_SRAM_CL; c++) begin
        if (bank_gnt[b][c]) sel_req = sel_req | req_i[c];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        en_s1 <= 1'b0;
        rd_client_s1 <= '0;
        bank_rd_s2[b] <= '0;
      end else begin
        en_s1 <= |bank_gnt[b];
        rd_client_s1 <= sel_req.we ? '0 : bank_gnt[b];
        bank_rd_s2[b] <= rd_client_s1;
      end
    end

    // datapath, qualified by en_s1
    always_ff @(posedge clk) begin
      we_s1 <= sel_req.we;
      addr_s1 <= sel_req.addr;
      wdata_s1 <= sel_req.wdata;
    end

    km_ram_1p #(
        .DEPTH(NUM_CELLS),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk(clk),
        .rst_n(rst_n),
        .en(en_s1),
        .we(we_s1),
        .addr(addr_s1),
        .wdata(wdata_s1),
        .rdata(rdata_o[b])
    );

  end

  always_comb begin
    gnt_o   = '0;
    rvld_o  = '0;
    rbank_o = '0;
    for (int b = 0; b < WORDS_PER_CELL; b++) begin
      gnt_o = gnt_o | bank_gnt[b];
    end
    for (int c = 0; c < NUM_SRAM_CL; c++) begin
      rvld_o[c]  = bank_rd_s2[0][c] | bank_rd_s2[1][c];
      rbank_o[c] = bank_rd_s2[1][c];
    end
  end
endmodule
