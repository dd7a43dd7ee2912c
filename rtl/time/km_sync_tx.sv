// PCF transmit: one slot per enabled channel into the schedulers, dispatch time fixed before the
// PCF is built. IN at ic_start + sm_dispatch; CS and CA at the first time at least lead ahead at
// which every enabled channel's line is free. tc = static send delay of the port at its rate.
module km_sync_tx
  import km_pkg::*;
  import km_sync_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  km_regs_t                  regs_i,
    input  km_rate_e     [NUM_CH-1:0] rate_i,
    input  km_time_t                  time_i,
    // requests from the protocol
    input  logic                      in_req_i,    // IN for the current integration cycle
    input  sync_tx_req_e              uns_req_i,   // unscheduled CS or CA
    output logic                      busy_o,
    // scheduler PCF slots
    output logic         [NUM_CH-1:0] slot_vld_o,
    input  logic         [NUM_CH-1:0] slot_rdy_i,
    output km_pcf_slot_t [NUM_CH-1:0] slot_o,
    input  km_ns_t       [NUM_CH-1:0] line_free_i
);

  localparam int TC_FRAC_W = 16;

  typedef enum logic [3:0] {
    T_IDLE,
    T_IN_LO,    // ic_start + sm_dispatch, low half
    T_IN_HI,
    T_IN_CHK,   // a slot already passed sends no IN
    T_LEAD_LO,  // now + lead, low half
    T_LEAD_HI,
    T_MAX,      // max over the enabled channels' line-free times, one per cycle
    T_LOAD,
    T_WAIT      // slots out until every channel took its PCF
  } tx_state_e;

  tx_state_e           state_q;
  logic                in_pend_q;
  sync_tx_req_e        uns_pend_q;
  logic         [ 3:0] type_q;
  logic         [31:0] ic_q;
  km_ns_t              base_q;  // ic_start or now, sampled once
  logic         [31:0] offset_q;  // sm_dispatch or lead
  logic         [31:0] sum_lo_q;
  logic                carry_q;
  km_ns_t              dispatch_q;
  km_ch_t              max_idx_q;
  logic                last_ch;
  logic                slots_free;

  logic                sel_en;
  km_ns_t              sel_line_free;
  always_comb begin
    sel_en = 1'b0;
    sel_line_free = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      if (max_idx_q == km_ch_t'(c)) begin
        sel_en = regs_i.ch_en[c];
        sel_line_free = line_free_i[c];
      end
    end
  end

  assign slots_free = slot_vld_o == '0;
  assign last_ch = max_idx_q == km_ch_t'(NUM_CH - 1);
  assign busy_o = state_q != T_IDLE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q    <= T_IDLE;
      in_pend_q  <= 1'b0;
      uns_pend_q <= SYNC_TX_NONE;
      type_q     <= '0;
      ic_q       <= '0;
      base_q     <= '0;
      offset_q   <= '0;
      sum_lo_q   <= '0;
      carry_q    <= 1'b0;
      dispatch_q <= '0;
      max_idx_q  <= '0;
    end else begin
      if (in_req_i) in_pend_q <= 1'b1;
      if (uns_req_i != SYNC_TX_NONE) uns_pend_q <= uns_req_i;
      unique case (state_q)
        T_IDLE: begin
          // IN first: its dispatch time is fixed by the schedule
          if (in_pend_q && !in_req_i) begin
            in_pend_q <= 1'b0;
            type_q    <= PCF_IN;
            ic_q      <= time_i.ic_num;
            base_q    <= time_i.ic_start;
            offset_q  <= regs_i.sm_dispatch;
            state_q   <= T_IN_LO;
          end else if (uns_pend_q != SYNC_TX_NONE && uns_req_i == SYNC_TX_NONE) begin
            uns_pend_q <= SYNC_TX_NONE;
            type_q     <= (uns_pend_q == SYNC_TX_CS) ? PCF_CS : PCF_CA;
            ic_q       <= time_i.ic_valid ? time_i.ic_num : '0;
            base_q     <= time_i.ns;
            offset_q   <= 32'(regs_i.lead);
            state_q    <= T_LEAD_LO;
          end
        end
        T_IN_LO, T_LEAD_LO: begin
          {carry_q, sum_lo_q} <= 33'(base_q[31:0]) + 33'(offset_q);
          state_q <= (state_q == T_IN_LO) ? T_IN_HI : T_LEAD_HI;
        end
        T_IN_HI: begin
          dispatch_q <= {base_q[63:32] + 32'(carry_q), sum_lo_q};
          state_q    <= T_IN_CHK;
        end
        // Integration may set the cycle origin back past this cycle's dispatch time: that IN
        // would leave late with a transparent clock beyond MAX_TX_DELAY, so it is not sent.
        T_IN_CHK: state_q <= km_time_ge(time_i.ns, dispatch_q) ? T_IDLE : T_LOAD;
        T_LEAD_HI: begin
          dispatch_q <= {base_q[63:32] + 32'(carry_q), sum_lo_q};
          max_idx_q  <= '0;
          state_q    <= T_MAX;
        end
        T_MAX: begin
          if (sel_en && km_time_ge(sel_line_free, dispatch_q)) dispatch_q <= sel_line_free;
          if (last_ch) state_q <= T_LOAD;
          else max_idx_q <= max_idx_q + 1'b1;
        end
        T_LOAD:   state_q <= T_WAIT;
        T_WAIT:   if (slots_free) state_q <= T_IDLE;
        default:  state_q <= T_IDLE;
      endcase
    end
  end

  // one slot per enabled channel, held until the scheduler takes it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_vld_o <= '0;
      slot_o     <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (state_q == T_LOAD && regs_i.ch_en[c]) begin
          slot_vld_o[c] <= 1'b1;
          slot_o[c] <= '{
              dispatch_ns: dispatch_q,
              f: '{
                  ic: ic_q,
                  membership: regs_i.own_membership,
                  prio: regs_i.sync_priority,
                  domain: regs_i.sync_domain,
                  pcf_type: type_q,
                  tc: 64'(regs_i.tx_delay[c][rate_i[c]]) << TC_FRAC_W
              }
          };
        end else if (slot_rdy_i[c] || !regs_i.ch_en[c]) begin
          // a channel disabled meanwhile never takes its slot
          slot_vld_o[c] <= 1'b0;
        end
      end
    end
  end

  // fields of the broadcast structs not used here
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{regs_i, time_i};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
