// Per-channel RX writer: reservation and head cell at sop [R7], beats at line rate (never
// backpressured), descriptor at fin with the unused reservation returned, free when not kept.
module km_buf_rxw
  import km_pkg::*;
  import km_buf_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  logic            init_done_i,
    // ingress
    input  logic            rsv_vld_i,
    input  km_rxw_rsv_t     rsv_i,
    output logic            rsv_ack_o,
    output km_rxw_rsv_rsp_t rsv_rsp_o,
    input  logic            wr_vld_i,
    /* verilator lint_off UNUSEDSIGNAL */  // sop and empty are implied: the length comes with fin
    input  km_beat_t        wr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            fin_vld_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the RX length travels in the queue entry, not here
    input  km_rxw_fin_t     fin_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // cells
    output logic            rsv_req_o,
    output km_pool_t        rsv_pool_o,
    input  logic            rsv_gnt_i,
    input  logic            rsv_ok_i,
    output logic            cell_req_o,
    input  logic            cell_gnt_i,
    input  km_cell_t        cell_i,
    output logic            lw_req_o,
    output km_cell_t        lw_addr_o,
    output km_cell_t        lw_data_o,
    input  logic            lw_gnt_i,
    output logic            dw_req_o,
    output km_cell_t        dw_addr_o,
    output km_buf_desc_t    dw_data_o,
    input  logic            dw_gnt_i,
    output logic            free_vld_o,
    input  logic            free_rdy_i,
    output km_rel_req_t     free_o,
    // packet SRAM
    output logic            sram_vld_o,
    output km_sram_req_t    sram_o,
    input  logic            sram_gnt_i,
    // a fin is being finalized: deliveries from this channel wait for its descriptor
    output logic            busy_o,
    // checker visibility: a beat or fin arrived that could not be taken
    output logic            lost_o
);
  // ---------------------------------------------------------------- reservation
  logic     rsv_pend_q;
  km_pool_t rsv_pool_q;
  logic     eng_spare_vld;
  km_cell_t eng_spare;
  logic     frame_q;  // reserved, beats may come until fin
  logic     rsv_refuse;  // cells still being set up after reset: refuse at once

  assign rsv_req_o  = rsv_pend_q && eng_spare_vld && init_done_i;
  assign rsv_refuse = rsv_pend_q && !init_done_i;
  assign rsv_pool_o = rsv_pool_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsv_pend_q <= 1'b0;
      rsv_pool_q <= '0;
      rsv_ack_o <= 1'b0;
      rsv_rsp_o <= '0;
      frame_q <= 1'b0;
    end else begin
      rsv_ack_o <= rsv_gnt_i || rsv_refuse;
      if (rsv_gnt_i || rsv_refuse) begin
        rsv_rsp_o.ok   <= rsv_gnt_i && rsv_ok_i;
        rsv_rsp_o.head <= (rsv_gnt_i && rsv_ok_i) ? eng_spare : '0;
      end
      if (rsv_vld_i) begin
        rsv_pend_q <= 1'b1;
        rsv_pool_q <= km_pool_t'(RX_POOL_BASE) + km_pool_t'(rsv_i.cls);
      end else if (rsv_gnt_i || rsv_refuse) begin
        rsv_pend_q <= 1'b0;
      end
      if (rsv_gnt_i && rsv_ok_i) frame_q <= 1'b1;
      else if (fin_vld_i) frame_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------- engine
  logic      eng_rdy;
  logic      eng_vld;
  logic      eng_last;
  km_cell_t  eng_head;
  km_cell_t  eng_tail;
  km_ncell_t eng_ncells;
  logic      eng_done;
  logic      open_frame_q;  // engine holds an open frame (no last beat yet)

  // a fin without an eop beat still closes the engine with a dummy last beat
  assign eng_vld  = (wr_vld_i && frame_q) || (fin_vld_i && open_frame_q && !(wr_vld_i && wr_i.eop));
  assign eng_last = fin_vld_i || wr_i.eop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) open_frame_q <= 1'b0;
    else if (rsv_gnt_i && rsv_ok_i) open_frame_q <= 1'b1;
    else if (eng_vld && eng_last) open_frame_q <= 1'b0;
  end

  km_buf_wreng u_eng (
      .clk(clk),
      .rst_n(rst_n),
      .init_done_i(init_done_i),
      .cell_req_o(cell_req_o),
      .cell_gnt_i(cell_gnt_i),
      .cell_i(cell_i),
      .spare_vld_o(eng_spare_vld),
      .spare_o(eng_spare),
      .open_i(rsv_gnt_i && rsv_ok_i),
      .beat_vld_i(eng_vld),
      .beat_rdy_o(eng_rdy),
      .beat_data_i(wr_i.data),
      .beat_last_i(eng_last),
      .head_o(eng_head),
      .tail_o(eng_tail),
      .ncells_o(eng_ncells),
      .closed_done_o(eng_done),
      .lw_req_o(lw_req_o),
      .lw_addr_o(lw_addr_o),
      .lw_data_o(lw_data_o),
      .lw_gnt_i(lw_gnt_i),
      .sram_vld_o(sram_vld_o),
      .sram_o(sram_o),
      .sram_gnt_i(sram_gnt_i)
  );

  // ---------------------------------------------------------------- fin: descriptor, free
  logic     fin_pend_q;
  logic     fin_wait_q;  // one cycle for the last word to enter the FIFO
  logic     fin_keep_q;
  logic     desc_done_q;
  km_cell_t fin_head_q;
  km_pool_t fin_pool_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fin_pend_q  <= 1'b0;
      fin_wait_q  <= 1'b0;
      fin_keep_q  <= 1'b0;
      desc_done_q <= 1'b0;
      fin_head_q  <= '0;
      fin_pool_q  <= '0;
    end else begin
      fin_wait_q <= 1'b0;
      if (fin_vld_i && frame_q) begin
        fin_pend_q  <= 1'b1;
        fin_wait_q  <= 1'b1;
        fin_keep_q  <= fin_i.keep;
        fin_head_q  <= eng_head;
        fin_pool_q  <= rsv_pool_q;
        desc_done_q <= 1'b0;
      end else if (fin_pend_q) begin
        if (dw_gnt_i) desc_done_q <= 1'b1;
        if ((desc_done_q || dw_gnt_i) && (fin_keep_q || free_rdy_i)) begin
          fin_pend_q  <= 1'b0;
          desc_done_q <= 1'b0;
        end
      end
    end
  end

  assign dw_req_o  = fin_pend_q && !fin_wait_q && eng_done && !desc_done_q;
  assign dw_addr_o = fin_head_q;
  // len, vl and refcnt stay 0: only the release reads an RX descriptor (tail, ncells, pool)
  always_comb begin
    dw_data_o = '0;
    dw_data_o.tail = eng_tail;
    dw_data_o.ncells = eng_ncells;
    dw_data_o.pool = fin_pool_q;
  end
  assign free_vld_o = fin_pend_q && desc_done_q && !fin_keep_q;
  assign busy_o = fin_pend_q || fin_vld_i;
  assign free_o.free = 1'b1;
  assign free_o.head = fin_head_q;

  // the ingress never waits: a beat the engine cannot take, or a fin over a pending one, is lost
  assign lost_o = (eng_vld && !eng_rdy) || (fin_vld_i && frame_q && fin_pend_q);
endmodule
