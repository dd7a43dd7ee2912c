// Rate-constrained shaper: per-VL RC queues with depth limits and the BAG eligibility sweep.
module km_rc_shaper
  import km_pkg::*;
  import km_sch_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // broadcast register file: the shaper needs none of it
    input  km_regs_t     host_all_regs_i,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */  // only the active bank and the time in ns are used
    input  km_bank_t     host_all_bank_i,
    input  km_time_t     time_all_time_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  km_tbus_req_t host_all_tbus_i,
    output km_tbus_rsp_t shp_host_tbus_o,
    // admitted RC frames from the buffer's writers
    input  logic         buf_shp_desc_vld_i,
    output logic         shp_buf_desc_rdy_o,
    input  km_txdesc_t   buf_shp_desc_i,
    // released frames into the channel level FIFOs, or dropped (per-VL queue full)
    output logic         shp_buf_rel_vld_o,
    input  logic         buf_shp_rel_rdy_i,
    output km_txdesc_t   shp_buf_rel_o,
    output logic         shp_buf_rel_drop_o
);
  // Slots of two cycles: even cycles read the swept VL, odd cycles an arriving descriptor's VL.
  // RAM outputs are registered (D1) before the data stage (D2); writes that a read could not
  // see yet are forwarded at D2. Sweep writes land on odd cycles, enqueue writes on even.
  //
  //   cycle    2k        2k+1                2k+2                 2k+3        2k+4
  //   sweep v  R state   D1 register, step?  D2 decide, R link    W state,
  //                                                               pace, release
  //   enq u              R state, depth      D1 register          D2 merge,   W state, link,
  //                                                               full?       drop
  localparam int CNT_W = 8;  // per-VL queue count, limit rc_depth <= 255
  localparam int BAG_W = 32;
  localparam int OUT_DEPTH = 4;
  localparam int CRED_W = $clog2(OUT_DEPTH) + 1;
  localparam logic [VL_W-1:0] VL_LAST = VL_W'(NUM_VL - 1);


  typedef struct packed {
    km_cell_t         head;
    km_cell_t         tail;
    logic [CNT_W-1:0] count;
    tcmp_t            head_arr;  // time the head reached the head of the queue
  } vlq_t;

  typedef struct packed {
    logic  vld;   // last_elig holds a live pacing state
    tcmp_t last;  // eligibility of the last release [T3]
  } pace_t;

  typedef struct packed {
    km_len_t    len;
    km_class_e  cls;
    km_chmask_t mask;
    logic [1:0] prio;
  } cell_desc_t;

  typedef struct packed {
    km_txdesc_t desc;
    logic       drop;
  } out_t;

  tcmp_t now;
  logic  active;
  logic  phase_odd_q;
  assign now    = time_all_time_i.ns[TCMP_W-1:0];
  assign active = host_all_bank_i.active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_odd_q <= 1'b0;
    end else begin
      phase_odd_q <= !phase_odd_q;
    end
  end

  // ---------------------------------------------------------------- init: clear per-VL state
  logic            init_q;
  logic [VL_W-1:0] init_idx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_q     <= 1'b1;
      init_idx_q <= '0;
    end else if (init_q) begin
      init_idx_q <= init_idx_q + VL_W'(1);
      if (init_idx_q == VL_LAST) begin
        init_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------- RAMs
  logic                   q_wen;
  logic       [ VL_W-1:0] q_waddr;
  vlq_t                   q_wdata;
  logic                   q_ren;
  logic       [ VL_W-1:0] q_raddr;
  vlq_t                   q_rdata;

  logic                   pace_wen;
  logic       [ VL_W-1:0] pace_waddr;
  pace_t                  pace_wdata;
  pace_t                  pace_rdata;

  logic       [BAG_W-1:0] bag_rdata;
  logic       [CNT_W-1:0] depth_rdata;

  logic                   link_wen;
  km_cell_t               link_waddr;
  km_cell_t               link_wdata;
  logic                   link_ren;
  km_cell_t               link_raddr;
  km_cell_t               link_rdata;

  logic                   cdesc_wen;
  km_cell_t               cdesc_waddr;
  cell_desc_t             cdesc_wdata;
  cell_desc_t             cdesc_rdata;

  // Queue and pacing state of a VL in one word, both read at q_raddr. Writes of one cycle share
  // an address: init clears both lanes at init_idx_q, an enqueue writes vlq (even cycles), a
  // sweep step writes vlq and pace, or pace alone, at sw_vl_q (odd cycles).
  typedef struct packed {
    vlq_t  q;
    pace_t pace;
  } vl_state_t;

  logic                 st_wen;
  logic      [VL_W-1:0] st_waddr;
  vl_state_t            st_wdata;
  vl_state_t            st_wmask;
  vl_state_t            st_rdata;

  always_comb begin
    st_wen   = q_wen || pace_wen;
    st_waddr = q_wen ? q_waddr : pace_waddr;
    st_wdata = '{q: q_wdata, pace: pace_wdata};
    st_wmask = '{q: {$bits(vlq_t) {q_wen}}, pace: {$bits(pace_t) {pace_wen}}};
  end

  km_ram_1r1w #(
      .DEPTH(NUM_VL),
      .WIDTH($bits(vl_state_t))
  ) u_state_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .wen  (st_wen),
      .waddr(st_waddr),
      .wdata(st_wdata),
      .wmask(st_wmask),
      .ren  (q_ren),
      .raddr(q_raddr),
      .rdata(st_rdata)
  );

  assign q_rdata    = st_rdata.q;
  assign pace_rdata = st_rdata.pace;

  // Queue links and descriptor fields, indexed by head cell.
  km_ram_1r1w #(
      .DEPTH(NUM_CELLS),
      .WIDTH(CELL_W)
  ) u_link_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .wen  (link_wen),
      .waddr(link_waddr),
      .wdata(link_wdata),
      .wmask('1),
      .ren  (link_ren),
      .raddr(link_raddr),
      .rdata(link_rdata)
  );

  km_ram_1r1w #(
      .DEPTH(NUM_CELLS),
      .WIDTH($bits(cell_desc_t))
  ) u_cdesc_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .wen  (cdesc_wen),
      .waddr(cdesc_waddr),
      .wdata(cdesc_wdata),
      .wmask('1),
      .ren  (link_ren),
      .raddr(link_raddr),
      .rdata(cdesc_rdata)
  );

  // ---------------------------------------------------------------- output FIFO and credits
  logic [CRED_W-1:0] credit;
  logic [CRED_W-1:0] out_used;
  logic              out_push;
  out_t              out_push_data;
  logic              cred_take_enq;
  logic              cred_take_sweep;
  logic              cred_give_enq;

  km_rcs_out #(
      .DEPTH (OUT_DEPTH),
      .CRED_W(CRED_W)
  ) u_out (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_i      (out_push),
      .push_desc_i (out_push_data.desc),
      .push_drop_i (out_push_data.drop),
      .take_enq_i  (cred_take_enq),
      .take_sweep_i(cred_take_sweep),
      .give_enq_i  (cred_give_enq),
      .credit_o    (credit),
      .used_o      (out_used),
      .rel_vld_o   (shp_buf_rel_vld_o),
      .rel_rdy_i   (buf_shp_rel_rdy_i),
      .rel_o       (shp_buf_rel_o),
      .rel_drop_o  (shp_buf_rel_drop_o)
  );

  // ---------------------------------------------------------------- forwarding of queue writes
  // A read at cycle t sees writes up to t-1; at its D2 stage (t+2) the writes of cycles t, t+1
  // and t+2 are forwarded, the newest first.
  logic            qlast_vld_q;
  logic [VL_W-1:0] qlast_addr_q;
  vlq_t            qlast_data_q;
  logic            qlast2_vld_q;
  logic [VL_W-1:0] qlast2_addr_q;
  vlq_t            qlast2_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qlast_vld_q   <= 1'b0;
      qlast_addr_q  <= '0;
      qlast_data_q  <= '0;
      qlast2_vld_q  <= 1'b0;
      qlast2_addr_q <= '0;
      qlast2_data_q <= '0;
    end else begin
      qlast_vld_q  <= q_wen && !init_q;
      qlast2_vld_q <= qlast_vld_q;
      if (q_wen) begin
        qlast_addr_q <= q_waddr;
        qlast_data_q <= q_wdata;
      end
      if (qlast_vld_q) begin
        qlast2_addr_q <= qlast_addr_q;
        qlast2_data_q <= qlast_data_q;
      end
    end
  end

  function automatic vlq_t q_merge(logic [VL_W-1:0] addr, vlq_t ram, logic now_vld,
                                   logic [VL_W-1:0] now_addr, vlq_t now_data, logic last_vld,
                                   logic [VL_W-1:0] last_addr, vlq_t last_data, logic last2_vld,
                                   logic [VL_W-1:0] last2_addr, vlq_t last2_data);
    if (now_vld && now_addr == addr) begin
      return now_data;
    end else if (last_vld && last_addr == addr) begin
      return last_data;
    end else if (last2_vld && last2_addr == addr) begin
      return last2_data;
    end
    return ram;
  endfunction

  // ---------------------------------------------------------------- sweep
  logic       [ VL_W-1:0] sweep_idx_q;
  logic                   pass_new_q;
  tcmp_t                  pass_time_q;
  logic                   sweep_rd;

  logic                   s1_vld_q;  // D1: RAM data
  logic       [ VL_W-1:0] s1_vl_q;
  logic                   s1_step;
  logic                   sd_vld_q;  // D2: registered RAM data
  logic       [ VL_W-1:0] sd_vl_q;
  vlq_t                   sd_ram_q;
  pace_t                  sd_pace_q;
  logic       [BAG_W-1:0] sd_bag_q;
  vlq_t                   sd_q;
  logic                   sd_nonempty;
  logic                   sd_ge_arr;
  logic                   sd_ge_next;
  logic                   sd_next_after_arr;
  logic                   sd_fresh_head;
  logic                   sd_eligible;
  logic                   sd_release;
  logic                   sd_expire;

  logic                   sw_rel_q;  // write-back stage
  logic                   sw_expire_q;
  logic       [ VL_W-1:0] sw_vl_q;
  vlq_t                   sw_q_q;
  tcmp_t                  sw_next_q;  // last + BAG
  tcmp_t                  sw_arr_q;
  logic                   sw_use_next_q;
  vlq_t                   sw_qnew;

  logic                   ew_vld_q;  // enqueue write-back stage (declared early)
  logic                   ew_drop_q;
  logic       [ VL_W-1:0] ew_vl_q;
  vlq_t                   ew_qnew_q;
  logic                   ew_was_empty_q;
  logic                   ew_link_q;
  km_cell_t               ew_old_tail_q;
  km_txdesc_t             ew_desc_q;

  assign sweep_rd = !init_q && !phase_odd_q;
  // The sweep steps on only with an output credit, so the step judged at D2 never stalls: an
  // enqueue takes a credit only when two are left. Without one the VL is read again.
  assign s1_step  = s1_vld_q && (credit != '0);

  // A pass judges eligibility against the time at its start, so one pass releases its
  // eligible VLs in ascending index [T10].
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_idx_q <= '0;
      pass_new_q  <= 1'b1;
      pass_time_q <= '0;
    end else begin
      if (sweep_rd && pass_new_q) begin
        pass_time_q <= now;
        pass_new_q  <= 1'b0;
      end
      if (s1_step) begin
        sweep_idx_q <= (sweep_idx_q == VL_LAST) ? '0 : sweep_idx_q + VL_W'(1);
        if (sweep_idx_q == VL_LAST) begin
          pass_new_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_vld_q  <= 1'b0;
      s1_vl_q   <= '0;
      sd_vld_q  <= 1'b0;
      sd_vl_q   <= '0;
      sd_ram_q  <= '0;
      sd_pace_q <= '0;
      sd_bag_q  <= '0;
    end else begin
      s1_vld_q <= sweep_rd;
      if (sweep_rd) begin
        s1_vl_q <= sweep_idx_q;
      end
      sd_vld_q <= s1_step;
      if (s1_vld_q) begin
        sd_vl_q   <= s1_vl_q;
        sd_ram_q  <= q_rdata;
        sd_pace_q <= pace_rdata;
        sd_bag_q  <= bag_rdata;
      end
    end
  end

  // The enqueue writing this cycle is the newest write the sweep read missed.
  assign sd_q = q_merge(
      sd_vl_q,
      sd_ram_q,
      ew_vld_q && !ew_drop_q,
      ew_vl_q,
      ew_qnew_q,
      qlast_vld_q,
      qlast_addr_q,
      qlast_data_q,
      qlast2_vld_q,
      qlast2_addr_q,
      qlast2_data_q
  );
  // Its link and descriptor words land this cycle, too late for the read below: such a head
  // waits for the next pass (it arrived after this pass started anyway).
  assign sd_fresh_head = ew_vld_q && !ew_drop_q && ew_was_empty_q && (ew_vl_q == sd_vl_q);

  // Eligible at max(last eligibility + BAG, arrival at head) with the active bank's BAG, so a
  // BAG changed by a commit applies from the last release on [T3].
  assign sd_nonempty = sd_q.count != '0;
  assign sd_ge_arr = t_ge(pass_time_q, sd_q.head_arr);
  assign sd_ge_next = t_ge_sum(pass_time_q, sd_pace_q.last, tcmp_t'(sd_bag_q));
  assign sd_next_after_arr = t_ge_add(sd_pace_q.last, tcmp_t'(sd_bag_q), sd_q.head_arr);
  assign sd_eligible = sd_vld_q && sd_nonempty && !sd_fresh_head && sd_ge_arr &&
                       (!sd_pace_q.vld || sd_ge_next);
  assign sd_release = sd_eligible;
  // An idle VL's pacing state expires once passed, before the wrap-safe compare could alias.
  assign sd_expire = sd_vld_q && !sd_nonempty && sd_pace_q.vld && sd_ge_next;
  assign cred_take_sweep = sd_release;

  // read the head's link and fields every step: the enable does not wait for the decision
  assign link_ren = sd_vld_q;
  assign link_raddr = sd_q.head;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sw_rel_q      <= 1'b0;
      sw_expire_q   <= 1'b0;
      sw_vl_q       <= '0;
      sw_q_q        <= '0;
      sw_next_q     <= '0;
      sw_arr_q      <= '0;
      sw_use_next_q <= 1'b0;
    end else begin
      sw_rel_q    <= sd_release;
      sw_expire_q <= sd_expire;
      if (sd_vld_q) begin
        sw_vl_q       <= sd_vl_q;
        sw_q_q        <= sd_q;
        sw_next_q     <= sd_pace_q.last + tcmp_t'(sd_bag_q);
        sw_arr_q      <= sd_q.head_arr;
        sw_use_next_q <= sd_pace_q.vld && sd_next_after_arr;
      end
    end
  end

  // With two frames queued the second is the tail, whose link may still be in flight.
  always_comb begin
    sw_qnew          = sw_q_q;
    sw_qnew.count    = sw_q_q.count - CNT_W'(1);
    sw_qnew.head     = (sw_q_q.count == CNT_W'(2)) ? sw_q_q.tail : link_rdata;
    sw_qnew.head_arr = now;
  end

  // ---------------------------------------------------------------- enqueue
  logic                   enq_fire;
  logic                   e1_vld_q;  // D1: RAM data
  km_txdesc_t             e1_desc_q;
  logic                   ed_vld_q;  // D2: registered RAM data
  km_txdesc_t             ed_desc_q;
  vlq_t                   ed_ram_q;
  logic       [CNT_W-1:0] ed_depth_q;
  vlq_t                   ed_q;
  logic                   ed_full;
  logic                   ed_empty;
  vlq_t                   ed_qnew;

  // Even phase means the enqueue read lands on the odd cycle; two credits keep the sweep's.
  assign shp_buf_desc_rdy_o = !init_q && phase_odd_q && (credit >= CRED_W'(2));
  assign enq_fire = buf_shp_desc_vld_i && shp_buf_desc_rdy_o;
  assign cred_take_enq = enq_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e1_vld_q   <= 1'b0;
      e1_desc_q  <= '0;
      ed_vld_q   <= 1'b0;
      ed_desc_q  <= '0;
      ed_ram_q   <= '0;
      ed_depth_q <= '0;
    end else begin
      e1_vld_q <= enq_fire;
      if (enq_fire) begin
        e1_desc_q <= buf_shp_desc_i;
      end
      ed_vld_q <= e1_vld_q;
      if (e1_vld_q) begin
        ed_desc_q  <= e1_desc_q;
        ed_ram_q   <= q_rdata;
        ed_depth_q <= depth_rdata;
      end
    end
  end

  // The sweep step writing this cycle is the newest write the enqueue read missed.
  assign ed_q = q_merge(
      ed_desc_q.vl,
      ed_ram_q,
      sw_rel_q,
      sw_vl_q,
      sw_qnew,
      qlast_vld_q,
      qlast_addr_q,
      qlast_data_q,
      qlast2_vld_q,
      qlast2_addr_q,
      qlast2_data_q
  );
  assign ed_full = ed_q.count >= ed_depth_q;
  assign ed_empty = ed_q.count == '0;
  assign cred_give_enq = ed_vld_q && !ed_full;

  always_comb begin
    ed_qnew       = ed_q;
    ed_qnew.count = ed_q.count + CNT_W'(1);
    ed_qnew.tail  = ed_desc_q.head;
    if (ed_empty) begin
      ed_qnew.head     = ed_desc_q.head;
      ed_qnew.head_arr = now;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ew_vld_q       <= 1'b0;
      ew_drop_q      <= 1'b0;
      ew_vl_q        <= '0;
      ew_qnew_q      <= '0;
      ew_was_empty_q <= 1'b0;
      ew_link_q      <= 1'b0;
      ew_old_tail_q  <= '0;
      ew_desc_q      <= '0;
    end else begin
      ew_vld_q <= ed_vld_q;
      if (ed_vld_q) begin
        ew_drop_q      <= ed_full;
        ew_vl_q        <= ed_desc_q.vl;
        ew_qnew_q      <= ed_qnew;
        ew_was_empty_q <= ed_empty;
        ew_link_q      <= !ed_empty;
        ew_old_tail_q  <= ed_q.tail;
        ew_desc_q      <= ed_desc_q;
      end
    end
  end

  assign link_wen = ew_vld_q && !ew_drop_q && ew_link_q;
  assign link_waddr = ew_old_tail_q;
  assign link_wdata = ew_desc_q.head;
  assign cdesc_wen = ew_vld_q && !ew_drop_q;
  assign cdesc_waddr = ew_desc_q.head;
  assign cdesc_wdata = '{
          len: ew_desc_q.len,
          cls: ew_desc_q.cls,
          mask: ew_desc_q.mask,
          prio: ew_desc_q.prio
      };

  // ---------------------------------------------------------------- state RAM ports
  // Sweep writes are on odd cycles and enqueue writes on even, so they never meet (asserted):
  // pace is read with every vlq read, and its value at an enqueue read is not used.
  always_comb begin
    q_ren      = sweep_rd || enq_fire;
    q_raddr    = sweep_rd ? sweep_idx_q : buf_shp_desc_i.vl;
    q_wen      = 1'b0;
    q_waddr    = sw_vl_q;
    q_wdata    = sw_qnew;
    pace_wen   = 1'b0;
    pace_waddr = sw_vl_q;
    pace_wdata = '{vld: 1'b1, last: sw_use_next_q ? sw_next_q : sw_arr_q};
    if (init_q) begin
      q_wen      = 1'b1;
      q_waddr    = init_idx_q;
      q_wdata    = '0;
      pace_wen   = 1'b1;
      pace_waddr = init_idx_q;
      pace_wdata = '0;
    end else if (ew_vld_q && !ew_drop_q) begin
      q_wen   = 1'b1;
      q_waddr = ew_vl_q;
      q_wdata = ew_qnew_q;
    end else if (sw_rel_q) begin
      q_wen = 1'b1;
    end
    if (!init_q && sw_rel_q) begin
      pace_wen = 1'b1;
    end else if (!init_q && sw_expire_q) begin
      pace_wen   = 1'b1;
      pace_wdata = '0;
    end
  end

  always_comb begin
    out_push      = 1'b0;
    out_push_data = '{desc: ew_desc_q, drop: 1'b1};
    if (sw_rel_q) begin
      out_push = 1'b1;
      out_push_data.drop = 1'b0;
      out_push_data.desc = '{
          head: sw_q_q.head,
          len: cdesc_rdata.len,
          cls: cdesc_rdata.cls,
          vl: sw_vl_q,
          mask: cdesc_rdata.mask,
          prio: cdesc_rdata.prio
      };
    end else if (ew_vld_q && ew_drop_q) begin
      out_push = 1'b1;
    end
  end

  // ---------------------------------------------------------------- BAG, rc_depth, table bus
  km_rcs_tbl #(
      .BAG_W(BAG_W),
      .CNT_W(CNT_W)
  ) u_tbl (
      .clk            (clk),
      .rst_n          (rst_n),
      .active_i       (active),
      .phase_odd_i    (phase_odd_q),
      .host_all_tbus_i(host_all_tbus_i),
      .shp_host_tbus_o(shp_host_tbus_o),
      .bag_rd_i       (sweep_rd),
      .bag_vl_i       (sweep_idx_q),
      .bag_o          (bag_rdata),
      .depth_rd_i     (enq_fire),
      .depth_vl_i     (buf_shp_desc_i.vl),
      .depth_o        (depth_rdata)
  );

endmodule
