// Per-VL counters in one single-port RAM: per-source event FIFOs, one read-modify-write every two
// cycles (read slot, write slot) with forwarding between back-to-back updates of a word, the
// host served first at each issue [R5], and a zeroing sweep after reset.
module km_stats_vl
  import km_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  km_vl_evt_t [NUM_VLEVT_SRC-1:0] vlevt_i,
    input  logic                           host_vld_i,    // one cycle
    input  logic                           host_we_i,     // write clears the counter
    input  logic                           read_clear_i,  // a read also clears the counter
    input  km_vl_idx_t                     host_vl_i,
    input  km_vl_ctr_e                     host_ctr_i,
    output logic                           host_ack_o,
    output logic       [             31:0] host_rdata_o,
    output logic                           ovf_o          // one cycle: an event was refused
);

  localparam int CTR_W = 32;
  localparam int DEPTH = NUM_VL * NUM_VL_CTR;
  localparam int AW = $clog2(DEPTH);
  localparam int EVQ_DEPTH_LOG2 = 3;
  localparam int SRC_W = $clog2(NUM_VLEVT_SRC);
  localparam int CTR_SHIFT = 3;  // vl * 9 = (vl << 3) + vl
  localparam logic [AW-1:0] LAST_ADDR = AW'(DEPTH - 1);

  // slot phase: reads only in PH_READ, writes only in PH_WRITE, so the port is never shared
  typedef enum logic {
    PH_READ  = 1'b0,
    PH_WRITE = 1'b1
  } phase_e;

  typedef struct packed {
    logic          vld;
    logic          host;   // answer the host with the value read
    logic          clear;  // write 0 (host write, or read-and-clear)
    logic          ret;    // answer the value read (host read)
    logic          zero;   // issued during the zeroing sweep: reads 0, writes nothing
    logic [AW-1:0] addr;
  } op_t;

  phase_e                                 phase_q;
  logic                                   init_q;
  logic       [           AW-1:0]         init_addr_q;
  logic                                   init_en;
  logic                                   host_pend_q;
  logic                                   host_pend_we_q;
  logic                                   host_pend_rc_q;
  km_vl_idx_t                             host_vl_q;
  km_vl_ctr_e                             host_ctr_q;
  logic                                   host_issue;
  logic       [NUM_VLEVT_SRC-1:0]         q_vld;
  logic       [NUM_VLEVT_SRC-1:0]         q_pop;
  logic       [NUM_VLEVT_SRC-1:0]         q_ovf;
  logic       [NUM_VLEVT_SRC-1:0][AW-1:0] q_addr;
  logic                                   evt_issue;
  logic       [        SRC_W-1:0]         evt_src;
  logic       [        SRC_W-1:0]         rr_last_q;
  op_t                                    iss_nxt;
  op_t                                    iss_q;
  op_t                                    rd_op_q;
  op_t                                    cmp_op_q;
  logic       [        CTR_W-1:0]         ram_rdata;
  logic       [        CTR_W-1:0]         cmp_data_q;
  logic                                   fwd_q;
  logic       [        CTR_W-1:0]         cur_val;
  logic       [        CTR_W-1:0]         new_val;
  logic                                   wr_we_q;
  logic       [           AW-1:0]         wr_addr_q;
  logic       [        CTR_W-1:0]         wr_data_q;
  logic                                   ram_en;
  logic                                   ram_we;
  logic       [           AW-1:0]         ram_addr;
  logic       [        CTR_W-1:0]         ram_wdata;
  logic                                   ack_q;
  logic       [        CTR_W-1:0]         rdata_q;

  function automatic logic [AW-1:0] ctr_addr(km_vl_idx_t vl, km_vl_ctr_e ctr);
    return (AW'(vl) << CTR_SHIFT) + AW'(vl) + AW'(ctr);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) phase_q <= PH_READ;
    else phase_q <= phase_e'(!phase_q);
  end

  // ---------------------------------------------------------------- zeroing sweep
  // RAM contents are unknown after reset: clear every word in the write slots before counting
  assign init_en = init_q && phase_q == PH_WRITE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_q      <= 1'b1;
      init_addr_q <= '0;
    end else if (init_en) begin
      init_q      <= init_addr_q != LAST_ADDR;
      init_addr_q <= init_addr_q + AW'(1);
    end
  end

  // ---------------------------------------------------------------- event FIFOs
  // FIFOs hold the RAM address, so the add is off the issue path
  for (genvar s = 0; s < NUM_VLEVT_SRC; s++) begin : g_src
    logic [AW-1:0] push_addr;
    logic          push;
    assign push_addr = ctr_addr(vlevt_i[s].vl, vlevt_i[s].ctr);
    // an undefined counter index would land in the next VL's words
    assign push      = vlevt_i[s].vld && 32'(vlevt_i[s].ctr) < NUM_VL_CTR;

    km_stats_evq #(
        .WIDTH     (AW),
        .DEPTH_LOG2(EVQ_DEPTH_LOG2)
    ) u_evq (
        .clk        (clk),
        .rst_n      (rst_n),
        .push_i     (push),
        .push_data_i(push_addr),
        .ovf_o      (q_ovf[s]),
        .vld_o      (q_vld[s]),
        .pop_i      (q_pop[s]),
        .data_o     (q_addr[s])
    );
  end

  assign ovf_o = |q_ovf;

  // ---------------------------------------------------------------- issue (write-slot cycle)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_pend_q    <= 1'b0;
      host_pend_we_q <= 1'b0;
      host_pend_rc_q <= 1'b0;
      host_vl_q      <= '0;
      host_ctr_q     <= KM_VC_TX;
    end else if (host_vld_i || host_issue) begin
      host_pend_q <= host_vld_i;
      if (host_vld_i) begin
        host_pend_we_q <= host_we_i;
        host_pend_rc_q <= read_clear_i && !host_we_i;
        host_vl_q      <= host_vl_i;
        host_ctr_q     <= host_ctr_i;
      end
    end
  end

  assign host_issue = host_pend_q && phase_q == PH_WRITE;

  // round robin over the sources, starting after the last one served
  always_comb begin
    evt_issue = 1'b0;
    evt_src   = rr_last_q;
    for (int i = NUM_VLEVT_SRC - 1; i >= 0; i--) begin
      if (q_vld[i] && SRC_W'(i) > rr_last_q) begin
        evt_issue = 1'b1;
        evt_src   = SRC_W'(i);
      end
    end
    if (!evt_issue) begin
      for (int i = NUM_VLEVT_SRC - 1; i >= 0; i--) begin
        if (q_vld[i]) begin
          evt_issue = 1'b1;
          evt_src   = SRC_W'(i);
        end
      end
    end
    // events wait while the host takes the slot or the RAM is being cleared
    if (phase_q != PH_WRITE || host_pend_q || init_q) evt_issue = 1'b0;
  end

  always_comb begin
    for (int s = 0; s < NUM_VLEVT_SRC; s++) q_pop[s] = evt_issue && evt_src == SRC_W'(s);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rr_last_q <= '0;
    else if (evt_issue) rr_last_q <= evt_src;
  end

  always_comb begin
    iss_nxt = '0;
    if (host_issue) begin
      iss_nxt.vld   = 1'b1;
      iss_nxt.host  = 1'b1;
      iss_nxt.clear = host_pend_we_q || host_pend_rc_q;
      iss_nxt.ret   = !host_pend_we_q;
      iss_nxt.zero  = init_q;
      iss_nxt.addr  = ctr_addr(host_vl_q, host_ctr_q);
    end else if (evt_issue) begin
      iss_nxt.vld  = 1'b1;
      iss_nxt.addr = q_addr[evt_src];
    end
  end

  // ---------------------------------------------------------------- RMW pipeline
  // issue (W) -> read (R) -> data (W, forward compare) -> compute (R) -> write (W)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) iss_q <= '0;
    else if (phase_q == PH_WRITE) iss_q <= iss_nxt;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rd_op_q <= '0;
    else if (phase_q == PH_READ) rd_op_q <= iss_q;
  end

  // the previous op writes in this same cycle, after our read: take its value instead
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_op_q <= '0;
      fwd_q    <= 1'b0;
    end else if (phase_q == PH_WRITE) begin
      cmp_op_q <= rd_op_q;
      fwd_q    <= rd_op_q.vld && wr_we_q && rd_op_q.addr == wr_addr_q;
    end
  end

  always_ff @(posedge clk) begin
    if (phase_q == PH_WRITE && rd_op_q.vld) cmp_data_q <= ram_rdata;
  end

  always_comb begin
    cur_val = fwd_q ? wr_data_q : cmp_data_q;
    if (cmp_op_q.zero) cur_val = '0;
    if (cmp_op_q.clear) new_val = '0;
    else if (cur_val == '1) new_val = cur_val;  // saturate
    else new_val = cur_val + CTR_W'(1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_we_q   <= 1'b0;
      wr_addr_q <= '0;
      wr_data_q <= '0;
    end else if (phase_q == PH_READ) begin
      wr_we_q   <= cmp_op_q.vld && !cmp_op_q.zero && (cmp_op_q.clear || !cmp_op_q.host);
      wr_addr_q <= cmp_op_q.addr;
      wr_data_q <= new_val;
    end
  end

  always_comb begin
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = iss_q.addr;
    ram_wdata = wr_data_q;
    if (phase_q == PH_READ) begin
      ram_en = iss_q.vld;
    end else if (init_q) begin
      ram_en    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = init_addr_q;
      ram_wdata = '0;
    end else begin
      ram_en   = wr_we_q;
      ram_we   = wr_we_q;
      ram_addr = wr_addr_q;
    end
  end

  km_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(CTR_W)
  ) u_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // host answer: a read returns the value before its own clear, a write reads 0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_q   <= 1'b0;
      rdata_q <= '0;
    end else if (ack_q || (phase_q == PH_READ && cmp_op_q.vld && cmp_op_q.host)) begin
      ack_q <= phase_q == PH_READ && cmp_op_q.vld && cmp_op_q.host;
      rdata_q <= (phase_q == PH_READ && cmp_op_q.vld && cmp_op_q.host && cmp_op_q.ret) ?
          cur_val : '0;
    end
  end

  assign host_ack_o   = ack_q;
  assign host_rdata_o = rdata_q;

endmodule
