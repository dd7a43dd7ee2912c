// Output FIFO of km_rc_shaper with its credits: released frames and drops to the buffer.
// Credits count free entries less reservations: a sweep step reserves at its decision, an
// arriving descriptor at acceptance (it may be a drop) and returns it when it is queued.
module km_rcs_out
  import km_pkg::*;
#(
    parameter int DEPTH  = 4,
    parameter int CRED_W = $clog2(DEPTH) + 1
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    push_i,
    input  km_txdesc_t              push_desc_i,
    input  logic                    push_drop_i,
    input  logic                    take_enq_i,    // an enqueue accepted
    input  logic                    take_sweep_i,  // a sweep release decided
    input  logic                    give_enq_i,    // the enqueue was queued, not dropped
    output logic       [CRED_W-1:0] credit_o,
    output logic       [CRED_W-1:0] used_o,
    output logic                    rel_vld_o,
    input  logic                    rel_rdy_i,
    output km_txdesc_t              rel_o,
    output logic                    rel_drop_o
);

  localparam int CNT_W = $clog2(DEPTH + 1);

  typedef struct packed {
    km_txdesc_t desc;
    logic       drop;
  } out_t;

  out_t              push_word;
  out_t              head;
  logic              not_empty;
  logic [ CNT_W-1:0] used;
  logic [CRED_W-1:0] credit_q;
  logic              pop;
  /* verilator lint_off UNUSEDSIGNAL */
  logic              full;  // unused: credits keep the FIFO from overflowing (asserted there)
  /* verilator lint_on UNUSEDSIGNAL */

  assign push_word  = '{desc: push_desc_i, drop: push_drop_i};
  assign pop        = not_empty && rel_rdy_i;
  assign rel_vld_o  = not_empty;
  assign rel_o      = head.desc;
  assign rel_drop_o = head.drop;
  assign credit_o   = credit_q;
  assign used_o     = CRED_W'(used);

  km_fifo_sync #(
      .WIDTH($bits(out_t)),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push_i),
      .push_data(push_word),
      .pop      (pop),
      .not_empty(not_empty),
      .full     (full),
      .count    (used),
      .head     (head)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= CRED_W'(DEPTH);
    end else begin
      credit_q <= credit_q - CRED_W'(take_enq_i) - CRED_W'(take_sweep_i) + CRED_W'(give_enq_i) +
                  CRED_W'(pop);
    end
  end

endmodule
