// Acceptance table of one channel (two banks, owner of KM_TBL_ACC for this channel) and the
// walker that offers its entries, in table order, as absolute windows of the current cycle.
module km_ing_acc
  import km_pkg::*;
  import km_ing_pkg::*;
#(
    parameter int CH = 0
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         bank_active_i,
    input  logic         bank_swap_i,
    input  logic         cc_valid_i,
    input  logic         cc_pulse_i,
    input  ing_tcmp_t    cc_start_i,
    input  km_tbus_req_t tbus_req_i,
    output km_tbus_rsp_t tbus_rsp_o,
    // next window, held until taken
    output logic         nxt_vld_o,
    output ing_win_t     nxt_o,
    input  logic         nxt_rdy_i
);

  localparam int DEPTH = 2 * NUM_ACC;  // bank bit on top
  localparam int ADDR_W = ACC_W + 1;
  localparam int CNT_W = ACC_W + 1;  // 0..NUM_ACC
  localparam int WORDS_PER_ENTRY = 4;
  localparam int WORD_OPEN = 0;
  localparam int WORD_CLOSE = 1;
  localparam int WORD_VL = 2;

  // ---------------------------------------------------------------- table bus
  logic              acc_hit;
  logic              entry_hit;
  logic              count_hit;
  logic [       1:0] acc_word;
  logic [ADDR_W-1:0] shadow_addr;
  logic [ CNT_W-1:0] count_q     [2];  // the walk's count, at most NUM_ACC
  logic [      31:0] count_word_q[2];  // as the host wrote it, for the commit's count check

  assign acc_hit = (tbus_req_i.vld != '0) && (tbus_req_i.tbl == KM_TBL_ACC)
      && (tbus_req_i.ch == km_ch_t'(CH));
  assign count_hit = acc_hit && (tbus_req_i.addr == TBL_COUNT_ADDR);
  assign entry_hit = acc_hit && (tbus_req_i.addr < 16'(WORDS_PER_ENTRY * NUM_ACC));
  assign acc_word = tbus_req_i.addr[1:0];
  assign shadow_addr = {~bank_active_i, tbus_req_i.addr[2+:ACC_W]};

  logic wr_open;
  logic wr_close;
  logic wr_vl;
  assign wr_open = entry_hit && tbus_req_i.we && (acc_word == 2'(WORD_OPEN));
  assign wr_close = entry_hit && tbus_req_i.we && (acc_word == 2'(WORD_CLOSE));
  assign wr_vl = entry_hit && tbus_req_i.we && (acc_word == 2'(WORD_VL));

  // A count past the table is refused by the commit, which reads the word back; a bank set
  // active without a commit still walks no further than the table.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q[0]      <= '0;
      count_q[1]      <= '0;
      count_word_q[0] <= '0;
      count_word_q[1] <= '0;
    end else if (count_hit && tbus_req_i.we) begin
      count_q[~bank_active_i] <= (tbus_req_i.wdata > 32'(NUM_ACC)) ? CNT_W'(NUM_ACC)
          : tbus_req_i.wdata[CNT_W-1:0];
      count_word_q[~bank_active_i] <= tbus_req_i.wdata;
    end
  end

  // Reads: a table word waits for the RAM port (host first), answered two cycles later.
  logic                      rd_pend_q;
  logic         [ADDR_W-1:0] rd_addr_q;
  logic         [       1:0] rd_word_q;
  logic                      rd_issue;
  logic                      rd_data_q;
  logic         [       1:0] rd_data_word_q;
  km_tbus_tag_t              rd_tag_q;  // held with the address, as the read is
  km_tbus_tag_t              rsp_ack_q;  // the answered request's tag
  logic         [      31:0] rsp_rdata_q;
  logic         [      31:0] open_rdata;
  logic         [      31:0] close_rdata;
  km_vl_idx_t                vl_rdata;
  logic         [      31:0] table_word;

  assign rd_issue = rd_pend_q;

  always_comb begin
    unique case (rd_data_word_q)
      2'(WORD_OPEN): table_word = open_rdata;
      2'(WORD_CLOSE): table_word = close_rdata;
      2'(WORD_VL): table_word = 32'(vl_rdata);
      default: table_word = '0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_pend_q      <= 1'b0;
      rd_addr_q      <= '0;
      rd_word_q      <= '0;
      rd_data_q      <= 1'b0;
      rd_data_word_q <= '0;
      rd_tag_q       <= '0;
      rsp_ack_q      <= '0;
      rsp_rdata_q    <= '0;
    end else begin
      rd_pend_q <= entry_hit && !tbus_req_i.we;
      if (entry_hit) begin
        rd_addr_q <= shadow_addr;
        rd_word_q <= acc_word;
        rd_tag_q  <= tbus_req_i.vld;
      end
      rd_data_q      <= rd_issue;
      rd_data_word_q <= rd_word_q;
      if (rd_data_q) rsp_ack_q <= rd_tag_q;
      else if (acc_hit && (tbus_req_i.we || !entry_hit)) rsp_ack_q <= tbus_req_i.vld;
      else rsp_ack_q <= '0;
      if (rd_data_q) rsp_rdata_q <= table_word;
      else if (count_hit && !tbus_req_i.we) rsp_rdata_q <= count_word_q[~bank_active_i];
      else rsp_rdata_q <= '0;
    end
  end

  assign tbus_rsp_o = '{ack: rsp_ack_q, rdata: rsp_rdata_q};

  // ---------------------------------------------------------------- walker
  typedef enum logic [2:0] {
    W_IDLE,
    W_START,  // take the new cycle's start
    W_READ,
    W_DATA,
    W_SUM,
    W_HOLD
  } walk_state_e;

  walk_state_e             walk_state_q;
  walk_state_e             walk_state_nxt;
  logic        [ACC_W-1:0] walk_idx_q;
  logic                    walk_bank_q;
  ing_tcmp_t               walk_base_q;
  logic        [     31:0] open_off_q;
  logic        [     31:0] close_off_q;
  km_vl_idx_t              vl_q;
  ing_win_t                nxt_q;
  logic                    walk_read;
  logic                    cc_valid_q;
  logic                    restart;
  logic        [CNT_W-1:0] walk_count;
  logic                    walk_last;

  // A swap restarts the walk on the new bank, whatever the pulse-to-swap latency. Windows
  // already loaded from the old bank stay in the registers until they close [S1].
  assign restart = cc_pulse_i || (cc_valid_i && !cc_valid_q) || bank_swap_i;
  assign walk_read = (walk_state_q == W_READ) && !rd_issue;  // the host read goes first
  assign walk_count = count_q[walk_bank_q];
  assign walk_last = (CNT_W'(walk_idx_q) + 1'b1) >= walk_count;

  always_comb begin
    walk_state_nxt = walk_state_q;
    unique case (walk_state_q)
      W_IDLE:  walk_state_nxt = W_IDLE;
      W_START: walk_state_nxt = (count_q[bank_active_i] != '0) ? W_READ : W_IDLE;
      W_READ:  if (walk_read) walk_state_nxt = W_DATA;
      W_DATA:  walk_state_nxt = W_SUM;
      W_SUM:   walk_state_nxt = W_HOLD;
      W_HOLD:  if (nxt_rdy_i) walk_state_nxt = walk_last ? W_IDLE : W_READ;
      default: walk_state_nxt = W_IDLE;
    endcase
    if (!cc_valid_i) walk_state_nxt = W_IDLE;
    else if (restart) walk_state_nxt = W_START;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_state_q <= W_IDLE;
      cc_valid_q   <= 1'b0;
      walk_idx_q   <= '0;
      walk_bank_q  <= 1'b0;
      walk_base_q  <= '0;
    end else begin
      walk_state_q <= walk_state_nxt;
      cc_valid_q   <= cc_valid_i;
      // cc_start is stable for the whole cycle: take it one cycle after the pulse
      if (walk_state_q == W_START) begin
        walk_idx_q  <= '0;
        walk_bank_q <= bank_active_i;
        walk_base_q <= cc_start_i;
      end else if ((walk_state_q == W_HOLD) && nxt_rdy_i && !walk_last) begin
        walk_idx_q <= walk_idx_q + 1'b1;
      end
    end
  end

  // Window datapath: qualified by the walker state
  always_ff @(posedge clk) begin
    if (walk_state_q == W_DATA) begin
      open_off_q  <= open_rdata;
      close_off_q <= close_rdata;
      vl_q        <= vl_rdata;
    end
    if (walk_state_q == W_SUM) begin
      nxt_q.open_ns  <= walk_base_q + ing_tcmp_t'(open_off_q);
      nxt_q.close_ns <= walk_base_q + ing_tcmp_t'(close_off_q);
      nxt_q.vl       <= vl_q;
    end
  end

  assign nxt_vld_o = (walk_state_q == W_HOLD);
  assign nxt_o = nxt_q;

  // ---------------------------------------------------------------- RAM
  // One entry per word: open, close and VL are read together at one address, and a table-bus
  // write sets one lane at shadow_addr, so one write address per cycle.
  typedef struct packed {
    logic [31:0] open_off;
    logic [31:0] close_off;
    km_vl_idx_t  vl;
  } acc_ent_t;

  acc_ent_t              ram_wdata;
  acc_ent_t              ram_wmask;
  acc_ent_t              ram_rdata;
  logic                  ram_wen;
  logic     [ADDR_W-1:0] ram_raddr;
  logic                  ram_ren;
  assign ram_ren = rd_issue || walk_read;
  assign ram_raddr = rd_issue ? rd_addr_q : {walk_bank_q, walk_idx_q};
  assign ram_wen = wr_open || wr_close || wr_vl;
  assign ram_wdata = '{
          open_off: tbus_req_i.wdata,
          close_off: tbus_req_i.wdata,
          vl: tbus_req_i.wdata[VL_W-1:0]
      };
  assign ram_wmask = '{open_off: {32{wr_open}}, close_off: {32{wr_close}}, vl: {VL_W{wr_vl}}};

  km_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(acc_ent_t))
  ) u_acc_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .wen  (ram_wen),
      .waddr(shadow_addr),
      .wdata(ram_wdata),
      .wmask(ram_wmask),
      .ren  (ram_ren),
      .raddr(ram_raddr),
      .rdata(ram_rdata)
  );

  assign open_rdata  = ram_rdata.open_off;
  assign close_rdata = ram_rdata.close_off;
  assign vl_rdata    = ram_rdata.vl;

endmodule
