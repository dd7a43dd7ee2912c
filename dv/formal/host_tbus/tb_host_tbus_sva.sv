// Random run of km_host_ctl and its table-bus master with the formal properties as concurrent
// SVA: host and commit requests, owners answering in the vld cycle, later, at the last cycle or
// never (+late_acks: also after the timeout, with the timed-out request's tag, up to three
// timeouts later), the clear after reset of random length, resets.
`timescale 1ns / 1ps
module tb_host_tbus_sva;
  import km_pkg::*;
  import km_host_pkg::*;

  localparam int CYCLES = 200_000;
  localparam int WATCHDOG_CYCLES = CYCLES + 50_000;  // the last epoch may overrun CYCLES
  localparam int LATE_MAX = 100;  // cycles past the timeout a late answer may come

  typedef int tag_waits_t[TBUS_TAG_W];

  logic                clk = 1'b0;
  logic                rst_n;
  logic                req_vld_i;
  logic                req_rdy_o;
  km_host_req_t        req_i;
  logic                rsp_vld_o;
  logic                rsp_rdy_i;
  km_host_rsp_t        rsp_o;
  logic                reg_vld_o;
  logic         [15:0] reg_off_o;
  logic                reg_we_o;
  logic         [31:0] reg_wdata_o;
  logic         [ 3:0] reg_sel_o;
  logic                reg_fire_o;
  logic                reg_err_i;
  logic         [31:0] reg_rdata_i;
  logic                shadow_locked_i;
  logic                cmt_tb_vld_i;
  logic                cmt_tb_rdy_o;
  km_tb_rd_t           cmt_tb_i;
  logic                cmt_tb_done_o;
  logic                cmt_tb_timeout_o;
  logic         [31:0] cmt_tb_rdata_o;
  logic                tbus_open_i;
  km_tbus_req_t        host_all_tbus_o;
  km_tbus_rsp_t        all_host_tbus_i;
  logic                ack_late;

  int unsigned         seed;
  bit                  late_acks;
  longint              cycles = 0;
  longint              epoch_cycles = 0;
  int                  open_at = 0;  // cycle of the epoch the clear ends
  longint              requests = 0;
  longint              acks_at_vld = 0;
  longint              acks_last = 0;
  longint              timeouts = 0;
  longint              back_to_back = 0;
  longint              late_waiting = 0;
  longint              late_collisions = 0;  // late answer OR-ed with the own one
  longint              late_older = 0;  // two or three timeouts since their request
  longint              late_past_limit = 0;  // late answers not sent: TBUS_TAG_W timeouts came
  longint              resets = 0;
  // owner of the request in flight: cycles left to its answer, -1 never
  int                  own_wait;
  km_tbus_tag_t        req_tag;  // tag of the last request
  bit                  cmt_busy;  // commit read taken, waiting for its done
  // per tag bit: cycles to the late answer of the timed-out request with that tag, -1 none
  tag_waits_t          late_wait;

  always #1 clk = ~clk;

  km_host_ctl u_ctl (
      .clk             (clk),
      .rst_n           (rst_n),
      .req_vld_i       (req_vld_i),
      .req_rdy_o       (req_rdy_o),
      .req_i           (req_i),
      .rsp_vld_o       (rsp_vld_o),
      .rsp_rdy_i       (rsp_rdy_i),
      .rsp_o           (rsp_o),
      .reg_vld_o       (reg_vld_o),
      .reg_off_o       (reg_off_o),
      .reg_we_o        (reg_we_o),
      .reg_wdata_o     (reg_wdata_o),
      .reg_sel_o       (reg_sel_o),
      .reg_fire_o      (reg_fire_o),
      .reg_err_i       (reg_err_i),
      .reg_rdata_i     (reg_rdata_i),
      .shadow_locked_i (shadow_locked_i),
      .cmt_tb_vld_i    (cmt_tb_vld_i),
      .cmt_tb_rdy_o    (cmt_tb_rdy_o),
      .cmt_tb_i        (cmt_tb_i),
      .cmt_tb_done_o   (cmt_tb_done_o),
      .cmt_tb_timeout_o(cmt_tb_timeout_o),
      .cmt_tb_rdata_o  (cmt_tb_rdata_o),
      .tbus_open_i     (tbus_open_i),
      .vlt_old_busy_i  (1'b0),
      .host_all_tbus_o (host_all_tbus_o),
      .all_host_tbus_i (all_host_tbus_i)
  );

  km_host_tbus_fv u_fv (
      .clk            (clk),
      .rst_n          (rst_n),
      .tbus_open_i    (tbus_open_i),
      .ack_late       (ack_late),
      .late_answers   (late_acks),
      .stale_answers  (1'b0),
      .start_i        (u_ctl.u_tbus.start_i),
      .we_i           (u_ctl.u_tbus.we_i),
      .tbl_i          (u_ctl.u_tbus.tbl_i),
      .ch_i           (u_ctl.u_tbus.ch_i),
      .addr_i         (u_ctl.u_tbus.addr_i),
      .wdata_i        (u_ctl.u_tbus.wdata_i),
      .idle_o         (u_ctl.u_tbus.idle_o),
      .done_o         (u_ctl.u_tbus.done_o),
      .timeout_o      (u_ctl.u_tbus.timeout_o),
      .rdata_o        (u_ctl.u_tbus.rdata_o),
      .take_i         (u_ctl.u_tbus.take_i),
      .host_all_tbus_o(host_all_tbus_o),
      .all_host_tbus_i(all_host_tbus_i),
      .state_q        (u_ctl.u_tbus.state_q),
      .wait_cnt_q     (u_ctl.u_tbus.wait_cnt_q),
      .tag_q          (u_ctl.u_tbus.tag_q)
  );

  // Mostly table windows, so that most requests reach the bus; some registers and bad words.
  function automatic km_host_req_t random_req();
    km_host_req_t r;
    km_win_e      win;
    r = km_host_req_t'({$urandom, $urandom});
    case ($urandom % 8)
      0: win = WIN_REGS;
      1: win = WIN_DISP;
      2: win = WIN_ACC;
      3: win = WIN_VL_CTR;
      4: win = WIN_PERM_LOG;
      default: win = WIN_VL;
    endcase
    r.adr[WB_ADR_W-1-:WIN_W] = win;
    if ($urandom % 4 != 0) r.adr[WIN_WORD_W-1:0] = WIN_WORD_W'($urandom % 8);
    r.sel = ($urandom % 8 == 0) ? 4'($urandom) : 4'hF;
    return r;
  endfunction

  // how the owner of a new request answers: in its vld cycle, after 1 .. TBUS_TIMEOUT cycles, at
  // the last one, never, or (with +late_acks) after the timeout
  function automatic int own_latency();
    case ($urandom % 8)
      0: return 0;
      1: return TBUS_TIMEOUT;
      2: return -1;
      3: return late_acks ? -2 : -1;
      default: return 1 + $urandom % 3;
    endcase
  endfunction

  // Owners and requesters, driven between edges from what the last edge left.
  always @(negedge clk) begin
    logic         own;
    km_tbus_tag_t late_tags;
    cycles++;
    epoch_cycles++;
    own       = 1'b0;
    late_tags = '0;
    if (!rst_n) begin
      req_vld_i <= 1'b0;
      cmt_tb_vld_i <= 1'b0;
      tbus_open_i <= 1'b0;
      own_wait = -1;
      for (int i = 0; i < TBUS_TAG_W; i++) late_wait[i] = -1;
      req_tag  = '0;
      cmt_busy = 1'b0;
    end else begin
      if (epoch_cycles >= open_at) tbus_open_i <= 1'b1;
      if (host_all_tbus_o.vld != '0) begin
        req_tag  = host_all_tbus_o.vld;
        own_wait = own_latency();
        if (own_wait == -2) begin  // answered after the timeout instead
          own_wait = -1;
          for (int i = 0; i < TBUS_TAG_W; i++) begin
            if (req_tag[i]) late_wait[i] = TBUS_TIMEOUT + 1 + $urandom % LATE_MAX;
          end
        end
      end
      if (own_wait == 0) begin
        own = 1'b1;
        own_wait = -1;
      end else if (own_wait > 0) begin
        own_wait--;
      end
      // Late owners answer only within the design's limit: once the tag has come round, the
      // answer would be taken as the current request's.
      for (int i = 0; i < TBUS_TAG_W; i++) begin
        if (late_wait[i] == 0) begin
          late_wait[i] = -1;
          if (u_fv.late_tags_q[i]) late_tags[i] = 1'b1;
          else late_past_limit++;
        end else if (late_wait[i] > 0) begin
          late_wait[i]--;
        end
      end
      if (req_rdy_o) begin
        req_vld_i <= ($urandom % 100) < 40;
        req_i     <= random_req();
      end
      if (cmt_tb_rdy_o) begin
        cmt_tb_vld_i <= 1'b0;
        cmt_busy = 1'b1;
      end else if (cmt_busy && cmt_tb_done_o) begin
        cmt_busy = 1'b0;
      end else if (!cmt_busy && !cmt_tb_vld_i && ($urandom % 100) < 10) begin
        cmt_tb_vld_i <= 1'b1;
        cmt_tb_i     <= km_tb_rd_t'($urandom);
      end
    end
    // answers OR-ed on the bus: a late one with the own one matches neither tag
    all_host_tbus_i.ack = (own ? req_tag : '0) | late_tags;
    all_host_tbus_i.rdata = (all_host_tbus_i.ack != '0) ? $urandom : '0;
    ack_late = late_tags != '0;
    rsp_rdy_i <= ($urandom % 100) < 70;
    reg_err_i <= ($urandom % 8) == 0;
    reg_rdata_i <= $urandom;
    shadow_locked_i <= ($urandom % 4) == 0;
  end

  // the own answer in the vld cycle: the owner sees vld combinationally
  always @(posedge clk) begin
    if (rst_n) begin
      if (host_all_tbus_o.vld != '0) requests++;
      if (u_fv.req_vld && u_fv.own_ack) acks_at_vld++;
      if (u_fv.answered && (u_fv.cur_age == u_fv.LAST_AGE)) acks_last++;
      if (u_fv.expired) timeouts++;
      if (u_fv.start_i && u_fv.idle_o && u_fv.taken_q) back_to_back++;
      if (u_fv.late_ack && u_fv.cur) late_waiting++;
      if (u_fv.late_ack && ((u_fv.ack_tag & u_fv.own_tag) != '0)) late_collisions++;
      if (u_fv.late_ack && ((u_fv.ack_tag & ~u_fv.own_tag
          & ~{u_fv.tag_q[0], u_fv.tag_q[TBUS_TAG_W-1:1]}) != '0)) begin
        late_older++;
      end
    end
    if (cycles > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog");
      $finish;
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    late_acks = $test$plusargs("late_acks");
    void'($urandom(seed));
    all_host_tbus_i = '0;
    ack_late = 1'b0;
    // an edge on the reset from random initial state, so asynchronous-reset flops see it
    rst_n = 1'b1;
    #0.001;
    rst_n = 1'b0;
    #10;
    epoch_cycles = 0;
    open_at = $urandom % 100;
    rst_n = 1'b1;
    while (cycles < CYCLES) begin
      #(2 * (2000 + $urandom % 20000));
      // reset in the middle of traffic, between edges
      #0.5;
      rst_n = 1'b0;
      resets++;
      #(3 + $urandom % 5);
      epoch_cycles = 0;
      open_at = $urandom % 100;
      rst_n = 1'b1;
    end
    $display("requests %0d, answers in the vld cycle %0d, at the last cycle %0d, timeouts %0d",
             requests, acks_at_vld, acks_last, timeouts);
    $display("starts right after a take %0d, late answers while a request waits %0d, resets %0d",
             back_to_back, late_waiting, resets);
    $display("late answers OR-ed with the own one %0d, two or three timeouts back %0d",
             late_collisions, late_older);
    $display("late answers not sent past the tag's limit %0d", late_past_limit);
    if (acks_at_vld == 0 || acks_last == 0 || timeouts == 0 || back_to_back == 0 || resets == 0
        || (late_acks && (late_waiting == 0 || late_collisions == 0 || late_older == 0))) begin
      $display("TEST FAILED: a cover point was not hit");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
