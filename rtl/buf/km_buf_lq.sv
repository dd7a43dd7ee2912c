// Set of linked frame queues over one queue-link RAM indexed by head cell: push, push to the
// front (requeue) and pop; head and tail in flops. A pop takes the next cycle to load the new head.
module km_buf_lq
  import km_pkg::*;
  import km_buf_pkg::*;
#(
    parameter int NQ = 5,
    parameter int INFO_W = LEN_W,
    localparam int Q_W = (NQ > 1) ? $clog2(NQ) : 1
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  op_vld_i,
    output logic                                  op_rdy_o,
    input  km_lq_op_e                             op_i,
    input  logic         [   Q_W-1:0]             op_q_i,
    input  km_cell_t                              op_cell_i,
    input  logic         [INFO_W-1:0]             op_info_i,
    // popped entry, the cycle after the pop
    output logic                                  pop_vld_o,
    output km_cell_t                              pop_cell_o,
    output logic         [INFO_W-1:0]             pop_info_o,
    // queue heads
    output logic         [    NQ-1:0]             head_vld_o,
    output km_cell_t     [    NQ-1:0]             head_cell_o,
    output logic         [    NQ-1:0][INFO_W-1:0] head_info_o,
    output km_cell_cnt_t [    NQ-1:0]             cnt_o
);
  localparam int ENT_W = CELL_W + INFO_W;

  km_cell_t     [   NQ-1:0]             head_q;
  logic         [   NQ-1:0][INFO_W-1:0] head_info_q;
  km_cell_t     [   NQ-1:0]             tail_q;
  km_cell_cnt_t [   NQ-1:0]             cnt_q;
  logic                                 busy_q;  // pop in flight: new head loads now
  logic         [  Q_W-1:0]             busy_qi_q;
  logic                                 op_acc;
  logic                                 ram_wen;
  km_cell_t                             ram_waddr;
  logic         [ENT_W-1:0]             ram_wdata;
  logic         [ENT_W-1:0]             ram_rdata;
  logic                                 q_empty;

  assign op_rdy_o = !busy_q;
  assign op_acc   = op_vld_i && !busy_q;
  assign q_empty  = (cnt_q[op_q_i] == '0);

  // push: link the tail to the new entry; push to the front: link the new entry to the head
  always_comb begin
    ram_wen   = 1'b0;
    ram_waddr = tail_q[op_q_i];
    ram_wdata = {op_cell_i, op_info_i};
    if (op_acc && !q_empty) begin
      if (op_i == LQ_PUSH) begin
        ram_wen = 1'b1;
      end else if (op_i == LQ_PUSH_FRONT) begin
        ram_wen   = 1'b1;
        ram_waddr = op_cell_i;
        ram_wdata = {head_q[op_q_i], head_info_q[op_q_i]};
      end
    end
  end

  km_ram_1r1w #(
      .DEPTH(NUM_CELLS),
      .WIDTH(ENT_W)
  ) u_qlink_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .wen  (ram_wen),
      .waddr(ram_waddr),
      .wdata(ram_wdata),
      .wmask('1),
      .ren  (op_acc && (op_i == LQ_POP) && (cnt_q[op_q_i] > km_cell_cnt_t'(1))),
      .raddr(head_q[op_q_i]),
      .rdata(ram_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
      head_info_q <= '0;
      tail_q <= '0;
      cnt_q <= '0;
      busy_q <= 1'b0;
      busy_qi_q <= '0;
      pop_vld_o <= 1'b0;
      pop_cell_o <= '0;
      pop_info_o <= '0;
    end else begin
      pop_vld_o <= 1'b0;
      busy_q <= 1'b0;
      if (busy_q && (cnt_q[busy_qi_q] != '0)) begin
        {head_q[busy_qi_q], head_info_q[busy_qi_q]} <= ram_rdata;
      end
      if (op_acc) begin
        unique case (op_i)
          LQ_PUSH: begin
            cnt_q[op_q_i]  <= cnt_q[op_q_i] + 1'b1;
            tail_q[op_q_i] <= op_cell_i;
            if (q_empty) begin
              head_q[op_q_i] <= op_cell_i;
              head_info_q[op_q_i] <= op_info_i;
            end
          end
          LQ_PUSH_FRONT: begin
            cnt_q[op_q_i] <= cnt_q[op_q_i] + 1'b1;
            head_q[op_q_i] <= op_cell_i;
            head_info_q[op_q_i] <= op_info_i;
            if (q_empty) tail_q[op_q_i] <= op_cell_i;
          end
          LQ_POP: begin
            if (!q_empty) begin
              cnt_q[op_q_i] <= cnt_q[op_q_i] - 1'b1;
              pop_vld_o <= 1'b1;
              pop_cell_o <= head_q[op_q_i];
              pop_info_o <= head_info_q[op_q_i];
              busy_q <= 1'b1;
              busy_qi_q <= op_q_i;
            end
          end
          default: ;
        endcase
      end
    end
  end

  for (genvar q = 0; q < NQ; q++) begin : g_head
    // a queue whose head is being reloaded shows empty for that cycle
    assign head_vld_o[q] = (cnt_q[q] != '0) && !(busy_q && (busy_qi_q == Q_W'(q)));
    assign head_cell_o[q] = head_q[q];
    assign head_info_o[q] = head_info_q[q];
    assign cnt_o[q] = cnt_q[q];
  end
endmodule
