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

  localparam int PTR_W = $clog2(DEPTH);

  typedef struct packed {
    km_txdesc_t desc;
    logic       drop;
  } out_t;

  out_t              mem_q    [DEPTH];
  logic [ PTR_W-1:0] wptr_q;
  logic [ PTR_W-1:0] rptr_q;
  logic [CRED_W-1:0] used_q;
  logic [CRED_W-1:0] credit_q;
  logic              pop;

  assign pop        = (used_q != '0) && rel_rdy_i;
  assign rel_vld_o  = used_q != '0;
  assign rel_o      = mem_q[rptr_q].desc;
  assign rel_drop_o = mem_q[rptr_q].drop;
  assign credit_o   = credit_q;
  assign used_o     = used_q;

  always_ff @(posedge clk) begin
    if (push_i) begin
      mem_q[wptr_q] <= '{desc: push_desc_i, drop: push_drop_i};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wptr_q   <= '0;
      rptr_q   <= '0;
      used_q   <= '0;
      credit_q <= CRED_W'(DEPTH);
    end else begin
      if (push_i) begin
        wptr_q <= wptr_q + PTR_W'(1);
      end
      if (pop) begin
        rptr_q <= rptr_q + PTR_W'(1);
      end
      used_q <= used_q + CRED_W'(push_i) - CRED_W'(pop);
      credit_q <= credit_q - CRED_W'(take_enq_i) - CRED_W'(take_sweep_i) + CRED_W'(give_enq_i) +
                  CRED_W'(pop);
    end
  end

endmodule
