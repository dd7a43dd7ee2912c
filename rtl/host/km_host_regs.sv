// Host register file in clk_core: every km_regs_t field, read-only status, the banked port-rate
// table, the BANK write strobe, the TIME_HI latch and interrupt register strobes.
module km_host_regs
  import km_pkg::*;
  import km_host_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // one register access, held by the request stage: decoded in its first cycle, executed when
    // acc_fire_i comes (not before the second cycle)
    input logic acc_vld_i,
    input logic [15:0] acc_off_i,  // byte offset in window 0
    input logic acc_we_i,
    input logic [31:0] acc_wdata_i,
    input logic [3:0] acc_sel_i,
    input logic acc_fire_i,  // take the access's effects now
    output logic acc_err_o,  // valid from the second cycle
    output logic [31:0] acc_rdata_o,  // valid from the second cycle
    input logic shadow_locked_i,
    // bank: the commit controller keeps the active bank; bank_o is the BANK register alone
    input logic active_i,
    input km_commit_status_t commit_status_i,
    output logic bank_we_o,
    output logic bank_wdata_o,
    // state
    output km_regs_t regs_o,
    output km_bank_t bank_o,
    output km_rate_e [NUM_CH-1:0] rate_o,
    output km_rate_e [NUM_CH-1:0] rate_shadow_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input km_time_t time_i,  // ns, cycle numbers, flags read
    /* verilator lint_on UNUSEDSIGNAL */
    input km_sync_status_t sync_status_i,
    input logic [$bits(km_irq_src_t)-1:0] irq_status_i,
    input logic [$bits(km_irq_src_t)-1:0] irq_enable_i,
    output logic irq_clear_we_o,
    output logic [$bits(km_irq_src_t)-1:0] irq_clear_mask_o,
    output logic irq_enable_we_o,
    output logic [$bits(km_irq_src_t)-1:0] irq_enable_o
);

  localparam int IRQ_W = $bits(km_irq_src_t);
  localparam int RATE_W = $bits(km_rate_e);
  localparam int ROLE_W = $bits(km_role_e);
  localparam int NUM_BANK = 2;
  localparam int unsigned IC_DUR_RESET = 20000;
  localparam int unsigned MAX_TX_DELAY_RESET = 5000;
  localparam int unsigned PRECISION_RESET = 40;
  localparam int unsigned EXPECTED_PIT_RESET = 5000;
  localparam int unsigned COLDSTART_RESET = 60000;
  localparam int unsigned LISTEN_RESET = 100000;
  localparam int unsigned CS_OFFSET_RESET = 5000;
  localparam int unsigned CA_OFFSET_RESET = 5000;
  localparam int unsigned SYNC_THRESHOLD_RESET = 1;
  localparam int unsigned ASYNC_THRESHOLD_RESET = 2;
  localparam int unsigned KP_SHIFT_RESET = 2;
  localparam int unsigned KI_SHIFT_RESET = 4;
  localparam int unsigned SLEW_MAX_RESET = 131072;  // INC / 256: 2 ns / 256 in 2^-24 ns
  localparam int unsigned LEAD_RESET = 2000;
  localparam int unsigned HOL_TIMEOUT_RESET = 1000000;
  localparam int unsigned POOL_LIMIT_RESET = NUM_CELLS / NUM_POOL;  // fair share
  localparam int unsigned REF_LIMIT_RESET = NUM_CELLS;
  localparam int unsigned COMMIT_LEAD_RESET = 200000;
  localparam int unsigned TRANSITION_RESET = 10000;
  localparam int unsigned DIAG_PERIOD_RESET = 1000;
  localparam logic [RATE_W-1:0] RATE_RESERVED = 2'd3;
  localparam logic [ROLE_W-1:0] ROLE_RESERVED = 2'd3;

  // Reset leaves the block disabled: en and ch_en clear, every pulse low.
  function automatic km_regs_t regs_reset();
    km_regs_t r;
    r                   = '0;
    r.role              = KM_ROLE_FREE;
    r.ic_dur            = 32'(IC_DUR_RESET);
    r.max_tx_delay      = 32'(MAX_TX_DELAY_RESET);
    r.precision         = 16'(PRECISION_RESET);
    r.expected_pit      = 32'(EXPECTED_PIT_RESET);
    r.coldstart_timeout = 32'(COLDSTART_RESET);
    r.listen_timeout    = 32'(LISTEN_RESET);
    r.cs_offset         = 32'(CS_OFFSET_RESET);
    r.ca_offset         = 32'(CA_OFFSET_RESET);
    r.sync_threshold    = 6'(SYNC_THRESHOLD_RESET);
    r.async_threshold   = 6'(ASYNC_THRESHOLD_RESET);
    r.pi_kp_shift       = 5'(KP_SHIFT_RESET);
    r.pi_ki_shift       = 5'(KI_SHIFT_RESET);
    r.slew_max          = 24'(SLEW_MAX_RESET);
    r.lead              = 24'(LEAD_RESET);
    r.hol_timeout       = 32'(HOL_TIMEOUT_RESET);
    for (int i = 0; i < NUM_POOL; i++) r.pool_limit[i] = CELL_CNT_W'(POOL_LIMIT_RESET);
    for (int c = 0; c < NUM_CH; c++) begin
      for (int k = 0; k < NUM_REF_CLS; k++) r.ref_limit[c][k] = CELL_CNT_W'(REF_LIMIT_RESET);
    end
    r.commit_lead = 32'(COMMIT_LEAD_RESET);
    r.transition  = 32'(TRANSITION_RESET);
    r.diag_period = 16'(DIAG_PERIOD_RESET);
    return r;
  endfunction

  localparam km_regs_t REGS_RESET = regs_reset();

  km_regs_t                            regs_q;
  km_regs_t                            regs_nxt;
  logic                                regs_en;
  logic                                host_corr_we_q;
  logic                                commit_we_q;
  logic                                commit_cycle_we_q;
  logic                                swap_q;
  logic                                pulse_en;
  km_rate_e [NUM_BANK-1:0][NUM_CH-1:0] rate_q;
  km_rate_e [  NUM_CH-1:0]             rate_nxt;
  logic                                rate_en;
  logic     [        31:0]             time_hi_q;
  logic                                time_hi_en;
  logic     [        31:0]             time_hi_dec_q;
  logic     [        31:0]             rdata_dec_q;
  logic                                hit_dec_q;
  logic                                read_only_dec_q;
  logic                                shadow;
  logic     [        31:0]             wmask;
  logic     [        31:0]             merged;
  logic     [        31:0]             rdata;
  logic                                hit;
  logic                                read_only;
  logic                                write_bad;
  logic     [        31:0]             rate_shadow_word;
  logic     [        31:0]             rate_active_word;
  logic                                wr_fire;

  assign shadow = !active_i;
  assign wmask  = {{8{acc_sel_i[3]}}, {8{acc_sel_i[2]}}, {8{acc_sel_i[1]}}, {8{acc_sel_i[0]}}};
  // byte selects merge into the contents read in the decode cycle; nothing else writes between
  assign merged = (rdata_dec_q & ~wmask) | (acc_wdata_i & wmask);

  always_comb begin
    rate_shadow_word = '0;
    rate_active_word = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      rate_shadow_word[RATE_W*c+:RATE_W] = rate_q[shadow][c];
      rate_active_word[RATE_W*c+:RATE_W] = rate_q[active_i][c];
    end
  end

  // ---------------------------------------------------------------- read mux and decode
  always_comb begin
    hit       = 1'b1;
    read_only = 1'b0;
    rdata     = '0;
    unique case (acc_off_i)
      R_ID: begin
        read_only = 1'b1;
        rdata     = ID_VALUE;
      end
      R_VERSION: begin
        read_only = 1'b1;
        rdata     = VERSION_VALUE;
      end
      R_CFG0: begin
        read_only    = 1'b1;
        rdata[7:0]   = 8'(NUM_CH);
        rdata[31:16] = 16'(NUM_VL);
      end
      R_CFG1: begin
        read_only    = 1'b1;
        rdata[15:0]  = 16'(NUM_SCHED);
        rdata[31:16] = 16'(NUM_ACC);
      end
      R_CFG2: begin
        read_only = 1'b1;
        rdata     = 32'(BUF_BYTES);
      end
      R_CTRL: begin
        rdata[0] = regs_q.en;
        rdata[1] = regs_q.be_promisc;
      end
      R_CH_EN:             rdata[NUM_CH-1:0] = regs_q.ch_en;
      R_BANK:              rdata[0] = active_i;
      R_RATE:              rdata = rate_shadow_word;
      R_RATE_ACTIVE: begin
        read_only = 1'b1;
        rdata     = rate_active_word;
      end
      R_CT_MARKER:         rdata = regs_q.ct_marker;
      R_PCF_VL_ID:         rdata[15:0] = regs_q.pcf_vl_id;
      R_STATION_MAC_LO:    rdata = regs_q.station_mac[31:0];
      R_STATION_MAC_HI:    rdata[15:0] = regs_q.station_mac[47:32];
      R_SYNC_CTRL: begin
        rdata[ROLE_W-1:0] = regs_q.role;
        rdata[15:8]       = regs_q.sync_domain;
        rdata[23:16]      = regs_q.sync_priority;
      end
      R_OWN_MEMBERSHIP:    rdata = regs_q.own_membership;
      R_IC_DUR:            rdata = regs_q.ic_dur;
      R_CC_LOG2:           rdata[3:0] = regs_q.cc_log2;
      R_MAX_TX_DELAY:      rdata = regs_q.max_tx_delay;
      R_PRECISION:         rdata[15:0] = regs_q.precision;
      R_SM_DISPATCH:       rdata = regs_q.sm_dispatch;
      R_EXPECTED_PIT:      rdata = regs_q.expected_pit;
      R_COLDSTART_TIMEOUT: rdata = regs_q.coldstart_timeout;
      R_LISTEN_TIMEOUT:    rdata = regs_q.listen_timeout;
      R_CS_OFFSET:         rdata = regs_q.cs_offset;
      R_CA_OFFSET:         rdata = regs_q.ca_offset;
      R_INT_WINDOW:        rdata[23:0] = regs_q.int_window;
      R_MEMB_IGNORE:       rdata = regs_q.memb_ignore;
      R_THRESHOLDS: begin
        rdata[5:0]  = regs_q.sync_threshold;
        rdata[13:8] = regs_q.async_threshold;
      end
      R_PI_SHIFT: begin
        rdata[4:0]  = regs_q.pi_kp_shift;
        rdata[12:8] = regs_q.pi_ki_shift;
      end
      R_SLEW_MAX:          rdata[23:0] = regs_q.slew_max;
      R_HOST_CORR:         rdata = regs_q.host_corr;
      R_TIME_LO: begin
        read_only = 1'b1;
        rdata     = time_i.ns[31:0];
      end
      R_TIME_HI: begin
        read_only = 1'b1;
        rdata     = time_hi_q;
      end
      R_IC_NUM: begin
        read_only = 1'b1;
        rdata     = time_i.ic_num;
      end
      R_CC_NUM: begin
        read_only = 1'b1;
        rdata     = time_i.cc_num;
      end
      R_TIME_STATUS: begin
        read_only = 1'b1;
        rdata[0]  = time_i.ic_valid;
        rdata[1]  = time_i.cc_valid;
        rdata[2]  = time_i.sync_ok;
      end
      R_SYNC_STATE: begin
        read_only  = 1'b1;
        rdata[2:0] = sync_status_i.state;
      end
      R_SYNC_MEMBERSHIP: begin
        read_only = 1'b1;
        rdata     = sync_status_i.membership;
      end
      R_SYNC_LAST_CORR: begin
        read_only = 1'b1;
        rdata     = sync_status_i.last_corr;
      end
      R_SYNC_EVENTS: begin
        read_only    = 1'b1;
        rdata[15:0]  = sync_status_i.clique_events;
        rdata[31:16] = sync_status_i.integrations;
      end
      R_SYNC_CFG: begin
        read_only  = 1'b1;
        rdata[4:0] = sync_status_i.cfg_err;
      end
      R_LEAD:              rdata[23:0] = regs_q.lead;
      R_HOL_TIMEOUT:       rdata = regs_q.hol_timeout;
      R_COMMIT:            rdata = '0;  // write-only pulse
      R_COMMIT_CYCLE:      rdata = regs_q.commit_cycle;
      R_COMMIT_CRC:        rdata = regs_q.commit_crc;
      R_COMMIT_LEAD:       rdata = regs_q.commit_lead;
      R_TRANSITION:        rdata = regs_q.transition;
      R_COMMIT_STATUS: begin
        read_only                                   = 1'b1;
        rdata[CST_ARMED]                            = commit_status_i.armed;
        rdata[CST_LOCKED]                           = commit_status_i.locked;
        rdata[CST_TRANSITION]                       = commit_status_i.in_transition;
        rdata[CST_CHECKING]                         = commit_status_i.checking;
        rdata[CST_DONE]                             = commit_status_i.done;
        rdata[CST_FAILED]                           = commit_status_i.failed;
        rdata[CST_FROZEN]                           = commit_status_i.frozen;
        rdata[CST_ACTIVE]                           = active_i;
        rdata[CST_CODE_LO+:$bits(km_commit_code_e)] = commit_status_i.code;
        rdata[CST_CH_LO+:CH_W]                      = commit_status_i.err_ch;
        rdata[CST_ENTRY_LO+:CST_ENTRY_W]            = commit_status_i.err_entry;
      end
      R_IRQ_STATUS:        rdata[IRQ_W-1:0] = irq_status_i;
      R_IRQ_ENABLE:        rdata[IRQ_W-1:0] = irq_enable_i;
      R_DIAG_CTRL: begin
        rdata[0]         = regs_q.diag_en;
        rdata[1]         = regs_q.diag_rc;
        rdata[8+:NUM_CH] = regs_q.diag_mask;
        rdata[16+:VL_W]  = regs_q.diag_vl;
      end
      R_DIAG_PERIOD:       rdata[15:0] = regs_q.diag_period;
      default:             hit = 1'b0;
    endcase
    // per-port, per-rate and per-pool arrays
    for (int c = 0; c < NUM_CH; c++) begin
      if (acc_off_i == R_WIRE_DELAY + 16'(RATE_STRIDE * c)) begin
        hit         = 1'b1;
        rdata[15:0] = regs_q.wire_delay[c];
      end
      for (int r = 0; r < NUM_RATE; r++) begin
        if (acc_off_i == R_TX_DELAY + 16'(PORT_STRIDE * c + RATE_STRIDE * r)) begin
          hit         = 1'b1;
          rdata[15:0] = regs_q.tx_delay[c][r];
        end
        if (acc_off_i == R_RX_DELAY + 16'(PORT_STRIDE * c + RATE_STRIDE * r)) begin
          hit         = 1'b1;
          rdata[15:0] = regs_q.rx_delay[c][r];
        end
      end
      for (int k = 0; k < NUM_REF_CLS; k++) begin
        if (acc_off_i == R_REF_LIMIT + 16'(PORT_STRIDE * c + RATE_STRIDE * k)) begin
          hit                   = 1'b1;
          rdata[CELL_CNT_W-1:0] = regs_q.ref_limit[c][k];
        end
      end
    end
    for (int r = 0; r < NUM_RATE; r++) begin
      if (acc_off_i == R_LAUNCH_COMP + 16'(RATE_STRIDE * r)) begin
        hit         = 1'b1;
        rdata[15:0] = regs_q.launch_comp[r];
      end
      if (acc_off_i == R_PATH_LAT + 16'(RATE_STRIDE * r)) begin
        hit         = 1'b1;
        rdata[15:0] = regs_q.path_lat[r];
      end
    end
    for (int i = 0; i < NUM_POOL; i++) begin
      if (acc_off_i == R_POOL_LIMIT + 16'(RATE_STRIDE * i)) begin
        hit                   = 1'b1;
        rdata[CELL_CNT_W-1:0] = regs_q.pool_limit[i];
      end
    end
  end

  // decode cycle: the read mux is registered before the merge and the write enables
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdata_dec_q     <= '0;
      hit_dec_q       <= 1'b0;
      read_only_dec_q <= 1'b0;
      time_hi_dec_q   <= '0;
    end else if (acc_vld_i) begin
      rdata_dec_q     <= rdata;
      hit_dec_q       <= hit;
      read_only_dec_q <= read_only;
      time_hi_dec_q   <= time_i.ns[63:32];  // same sample as the TIME_LO read data
    end
  end

  localparam int SYNC_CFG_REFUSE_W = 3;  // SYNC_CFG bits that refuse enabling: frame, pit
  logic sync_cfg_bad;
  assign sync_cfg_bad = |sync_status_i.cfg_err[SYNC_CFG_REFUSE_W-1:0];

  function automatic logic role_synced(km_role_e role);
    return role == KM_ROLE_SM || role == KM_ROLE_SC;
  endfunction

  // writes that are refused: read-only, bank switch while enabled, locked shadow, reserved codes
  always_comb begin
    write_bad = read_only_dec_q;
    // while enabled, or while a commit holds the banks, the bank changes only through COMMIT
    if (acc_off_i == R_BANK && (regs_q.en || shadow_locked_i)) write_bad = 1'b1;
    // one commit at a time; commit_we_q covers the cycle before the lock shows
    if (acc_off_i == R_COMMIT && merged[0] && (shadow_locked_i || commit_we_q)) write_bad = 1'b1;
    // past the commit's point of no return its target and cycle length stay
    if (commit_status_i.frozen && (acc_off_i inside {R_COMMIT_CYCLE, R_IC_DUR, R_CC_LOG2}))
      write_bad = 1'b1;
    if (acc_off_i == R_RATE) begin
      if (shadow_locked_i) write_bad = 1'b1;
      for (int c = 0; c < NUM_CH; c++) begin
        if (merged[RATE_W*c+:RATE_W] == RATE_RESERVED) write_bad = 1'b1;
      end
    end
    if (acc_off_i == R_SYNC_CTRL && merged[ROLE_W-1:0] == ROLE_RESERVED) write_bad = 1'b1;
    // the sync engine is not enabled as SM or SC on a configuration that fails its checks
    if (sync_cfg_bad) begin
      if (acc_off_i == R_CTRL && merged[0] && !regs_q.en && role_synced(regs_q.role)) begin
        write_bad = 1'b1;
      end
      if (acc_off_i == R_SYNC_CTRL && regs_q.en && role_synced(
              km_role_e'(merged[ROLE_W-1:0])
          ) && km_role_e'(merged[ROLE_W-1:0]) != regs_q.role) begin
        write_bad = 1'b1;
      end
    end
  end

  assign acc_err_o   = !hit_dec_q || (acc_we_i && write_bad);
  assign acc_rdata_o = acc_err_o ? '0 : rdata_dec_q;
  assign wr_fire     = acc_fire_i && acc_we_i && !acc_err_o;

  // ---------------------------------------------------------------- writes
  always_comb begin
    regs_nxt = regs_q;
    unique case (acc_off_i)
      R_CTRL: begin
        regs_nxt.en         = merged[0];
        regs_nxt.be_promisc = merged[1];
      end
      R_CH_EN:             regs_nxt.ch_en = merged[NUM_CH-1:0];
      R_BANK:              regs_nxt.bank_sel = merged[0];
      R_CT_MARKER:         regs_nxt.ct_marker = merged;
      R_PCF_VL_ID:         regs_nxt.pcf_vl_id = merged[15:0];
      R_STATION_MAC_LO:    regs_nxt.station_mac[31:0] = merged;
      R_STATION_MAC_HI:    regs_nxt.station_mac[47:32] = merged[15:0];
      R_SYNC_CTRL: begin
        regs_nxt.role          = km_role_e'(merged[ROLE_W-1:0]);
        regs_nxt.sync_domain   = merged[15:8];
        regs_nxt.sync_priority = merged[23:16];
      end
      R_OWN_MEMBERSHIP:    regs_nxt.own_membership = merged;
      R_IC_DUR:            regs_nxt.ic_dur = merged;
      R_CC_LOG2:           regs_nxt.cc_log2 = merged[3:0];
      R_MAX_TX_DELAY:      regs_nxt.max_tx_delay = merged;
      R_PRECISION:         regs_nxt.precision = merged[15:0];
      R_SM_DISPATCH:       regs_nxt.sm_dispatch = merged;
      R_EXPECTED_PIT:      regs_nxt.expected_pit = merged;
      R_COLDSTART_TIMEOUT: regs_nxt.coldstart_timeout = merged;
      R_LISTEN_TIMEOUT:    regs_nxt.listen_timeout = merged;
      R_CS_OFFSET:         regs_nxt.cs_offset = merged;
      R_CA_OFFSET:         regs_nxt.ca_offset = merged;
      R_INT_WINDOW:        regs_nxt.int_window = merged[23:0];
      R_MEMB_IGNORE:       regs_nxt.memb_ignore = merged;
      R_THRESHOLDS: begin
        regs_nxt.sync_threshold  = merged[5:0];
        regs_nxt.async_threshold = merged[13:8];
      end
      R_PI_SHIFT: begin
        regs_nxt.pi_kp_shift = merged[4:0];
        regs_nxt.pi_ki_shift = merged[12:8];
      end
      R_SLEW_MAX:          regs_nxt.slew_max = merged[23:0];
      R_HOST_CORR:         regs_nxt.host_corr = merged;
      R_LEAD:              regs_nxt.lead = merged[23:0];
      R_HOL_TIMEOUT:       regs_nxt.hol_timeout = merged;
      R_COMMIT_CYCLE:      regs_nxt.commit_cycle = merged;
      R_COMMIT_CRC:        regs_nxt.commit_crc = merged;
      R_COMMIT_LEAD:       regs_nxt.commit_lead = merged;
      R_TRANSITION:        regs_nxt.transition = merged;
      R_DIAG_CTRL: begin
        regs_nxt.diag_en   = merged[0];
        regs_nxt.diag_rc   = merged[1];
        regs_nxt.diag_mask = merged[8+:NUM_CH];
        regs_nxt.diag_vl   = merged[16+:VL_W];
      end
      R_DIAG_PERIOD:       regs_nxt.diag_period = merged[15:0];
      default:             ;
    endcase
    for (int c = 0; c < NUM_CH; c++) begin
      if (acc_off_i == R_WIRE_DELAY + 16'(RATE_STRIDE * c)) regs_nxt.wire_delay[c] = merged[15:0];
      for (int r = 0; r < NUM_RATE; r++) begin
        if (acc_off_i == R_TX_DELAY + 16'(PORT_STRIDE * c + RATE_STRIDE * r)) begin
          regs_nxt.tx_delay[c][r] = merged[15:0];
        end
        if (acc_off_i == R_RX_DELAY + 16'(PORT_STRIDE * c + RATE_STRIDE * r)) begin
          regs_nxt.rx_delay[c][r] = merged[15:0];
        end
      end
      for (int k = 0; k < NUM_REF_CLS; k++) begin
        if (acc_off_i == R_REF_LIMIT + 16'(PORT_STRIDE * c + RATE_STRIDE * k)) begin
          regs_nxt.ref_limit[c][k] = merged[CELL_CNT_W-1:0];
        end
      end
    end
    for (int r = 0; r < NUM_RATE; r++) begin
      if (acc_off_i == R_LAUNCH_COMP + 16'(RATE_STRIDE * r)) regs_nxt.launch_comp[r] = merged[15:0];
      if (acc_off_i == R_PATH_LAT + 16'(RATE_STRIDE * r)) regs_nxt.path_lat[r] = merged[15:0];
    end
    for (int i = 0; i < NUM_POOL; i++) begin
      if (acc_off_i == R_POOL_LIMIT + 16'(RATE_STRIDE * i)) begin
        regs_nxt.pool_limit[i] = merged[CELL_CNT_W-1:0];
      end
    end
    // pulses live in their own flops
    regs_nxt.host_corr_we    = 1'b0;
    regs_nxt.commit_we       = 1'b0;
    regs_nxt.commit_cycle_we = 1'b0;
  end

  assign regs_en = wr_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) regs_q <= REGS_RESET;
    else if (regs_en) regs_q <= regs_nxt;
  end

  // one-cycle pulses on the write; swap when the active bank changes
  assign pulse_en = wr_fire || host_corr_we_q || commit_we_q || commit_cycle_we_q || swap_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_corr_we_q    <= 1'b0;
      commit_we_q       <= 1'b0;
      commit_cycle_we_q <= 1'b0;
      swap_q            <= 1'b0;
    end else if (pulse_en) begin
      host_corr_we_q    <= wr_fire && acc_off_i == R_HOST_CORR;
      commit_we_q       <= wr_fire && acc_off_i == R_COMMIT && merged[0];
      commit_cycle_we_q <= wr_fire && acc_off_i == R_COMMIT_CYCLE;
      swap_q            <= wr_fire && acc_off_i == R_BANK && merged[0] != regs_q.bank_sel;
    end
  end

  // port-rate table: the host writes the shadow bank
  always_comb begin
    for (int c = 0; c < NUM_CH; c++) rate_nxt[c] = km_rate_e'(merged[RATE_W*c+:RATE_W]);
  end

  assign rate_en = wr_fire && acc_off_i == R_RATE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rate_q <= '{default: '{default: KM_RATE_10G}};
    else if (rate_en) rate_q[shadow] <= rate_nxt;
  end

  // TIME_LO read latches the upper half so a LO, HI pair is one sample
  assign time_hi_en = acc_fire_i && !acc_we_i && acc_off_i == R_TIME_LO;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) time_hi_q <= '0;
    else if (time_hi_en) time_hi_q <= time_hi_dec_q;
  end

  assign irq_clear_we_o   = wr_fire && acc_off_i == R_IRQ_STATUS;
  assign irq_clear_mask_o = acc_wdata_i[IRQ_W-1:0] & wmask[IRQ_W-1:0];
  assign irq_enable_we_o  = wr_fire && acc_off_i == R_IRQ_ENABLE;
  assign irq_enable_o     = merged[IRQ_W-1:0];

  always_comb begin
    regs_o                 = regs_q;
    regs_o.host_corr_we    = host_corr_we_q;
    regs_o.commit_we       = commit_we_q;
    regs_o.commit_cycle_we = commit_cycle_we_q;
  end

  // BANK register view: direct writes only (km_host_commit drives the bank every unit sees)
  always_comb begin
    bank_o            = '0;
    bank_o.active     = regs_q.bank_sel;
    bank_o.armed      = 1'b0;
    bank_o.target_cc  = regs_q.commit_cycle;
    bank_o.swap       = swap_q;
    bank_o.transition = 1'b0;
  end

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      rate_o[c]        = rate_q[active_i][c];
      rate_shadow_o[c] = rate_q[shadow][c];
    end
  end

  assign bank_we_o    = wr_fire && acc_off_i == R_BANK;
  assign bank_wdata_o = merged[0];

endmodule
