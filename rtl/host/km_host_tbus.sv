// Table-bus master: one request outstanding, ack or timeout after TBUS_TIMEOUT cycles; the result
// is held until the requester takes it. Only an ack with the request's tag answers it.
module km_host_tbus
  import km_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                start_i,          // only while idle
    input  logic                we_i,
    input  km_tbl_e             tbl_i,
    input  km_ch_t              ch_i,
    input  logic         [15:0] addr_i,
    input  logic         [31:0] wdata_i,
    output logic                idle_o,
    output logic                done_o,           // result held until take_i
    output logic                timeout_o,
    output logic         [31:0] rdata_o,
    input  logic                take_i,
    output km_tbus_req_t        host_all_tbus_o,
    input  km_tbus_rsp_t        all_host_tbus_i
);

  localparam int CNT_W = $clog2(TBUS_TIMEOUT + 1);

  typedef enum logic [1:0] {
    TB_IDLE = 2'd0,
    TB_WAIT = 2'd1,
    TB_DONE = 2'd2
  } tb_state_e;

  tb_state_e                state_q;
  tb_state_e                state_nxt;
  logic                     state_en;
  logic         [CNT_W-1:0] wait_cnt_q;
  logic                     expired;
  logic                     own_ack;  // the answer to this request, not a late one to an earlier
  km_tbus_tag_t             tag_q;  // the tag of the request in flight, and of the next one
  km_tbus_req_t             req_q;
  logic                     req_en;
  logic                     timeout_q;
  logic         [     31:0] rdata_q;
  logic                     result_en;

  // the request cycle counts as wait cycle 0, so an ack is taken up to TBUS_TIMEOUT cycles later
  assign expired = wait_cnt_q == CNT_W'(TBUS_TIMEOUT);
  // A late answer carries its timed-out request's tag; one-hot tags also keep a late answer
  // OR-ed with the own one from matching either.
  assign own_ack = all_host_tbus_i.ack == tag_q;

  always_comb begin
    state_nxt = state_q;
    result_en = 1'b0;
    unique case (state_q)
      TB_IDLE: if (start_i) state_nxt = TB_WAIT;
      TB_WAIT: begin
        if (own_ack || expired) begin
          state_nxt = TB_DONE;
          result_en = 1'b1;
        end
      end
      TB_DONE: if (take_i) state_nxt = TB_IDLE;
      default: state_nxt = TB_IDLE;
    endcase
  end

  assign state_en = state_nxt != state_q;
  assign req_en   = (state_q == TB_IDLE && start_i) || (req_q.vld != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) state_q <= TB_IDLE;
    else if (state_en) state_q <= state_nxt;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wait_cnt_q <= '0;
    else if (state_q == TB_WAIT) wait_cnt_q <= wait_cnt_q + CNT_W'(1);
    else if (wait_cnt_q != '0) wait_cnt_q <= '0;
  end

  // Next tag after each timeout: a late answer then matches no later request while fewer than
  // TBUS_TAG_W timeouts lie between.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tag_q <= km_tbus_tag_t'(1);
    else if (state_q == TB_WAIT && expired && !own_ack) begin
      tag_q <= {tag_q[TBUS_TAG_W-2:0], tag_q[TBUS_TAG_W-1]};
    end
  end

  // vld is a one-cycle pulse of the tag; the other fields hold until the next request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q <= '0;
    end else if (req_en) begin
      req_q.vld <= (state_q == TB_IDLE && start_i) ? tag_q : '0;
      if (state_q == TB_IDLE && start_i) begin
        req_q.we    <= we_i;
        req_q.tbl   <= tbl_i;
        req_q.ch    <= ch_i;
        req_q.addr  <= addr_i;
        req_q.wdata <= wdata_i;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timeout_q <= 1'b0;
      rdata_q   <= '0;
    end else if (result_en) begin
      timeout_q <= !own_ack;
      rdata_q   <= own_ack ? all_host_tbus_i.rdata : '0;
    end
  end

  assign idle_o          = state_q == TB_IDLE;
  assign done_o          = state_q == TB_DONE;
  assign timeout_o       = timeout_q;
  assign rdata_o         = rdata_q;
  assign host_all_tbus_o = req_q;

endmodule
