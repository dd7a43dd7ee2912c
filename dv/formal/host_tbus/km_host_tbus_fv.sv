// Properties of the table-bus master km_host_tbus inside km_host_ctl, shared by the SymbiYosys
// proof and the Verilator random run. Written from the host spec and the km_pkg bus contract.
module km_host_tbus_fv
  import km_pkg::*;
#(
    localparam int AGE_W   = $clog2(TBUS_TIMEOUT + 2),
    localparam int CNT_W   = $clog2(TBUS_TIMEOUT + 1),  // km_host_tbus wait count
    localparam int STATE_W = 2
) (
    input logic clk,
    input logic rst_n,
    input logic tbus_open_i,  // owners' tables cleared after reset
    input logic ack_late,  // environment: this ack answers an earlier, timed-out request
    input logic late_answers,  // owners may answer after the timeout (breaks the contract)
    input logic stale_answers,  // also after TBUS_TAG_W timeouts, past the design's limit
    // master ports
    input logic start_i,
    input logic we_i,
    input km_tbl_e tbl_i,
    input km_ch_t ch_i,
    input logic [15:0] addr_i,
    input logic [31:0] wdata_i,
    input logic idle_o,
    input logic done_o,
    input logic timeout_o,
    input logic [31:0] rdata_o,
    input logic take_i,
    input km_tbus_req_t host_all_tbus_o,
    input km_tbus_rsp_t all_host_tbus_i,
    // master state, for the induction lemmas
    input logic [STATE_W-1:0] state_q,
    input logic [CNT_W-1:0] wait_cnt_q,
    input km_tbus_tag_t tag_q
);

  localparam logic [STATE_W-1:0] ST_IDLE = 2'd0;  // km_host_tbus state encoding
  localparam logic [STATE_W-1:0] ST_WAIT = 2'd1;
  localparam logic [STATE_W-1:0] ST_DONE = 2'd2;
  localparam logic [STATE_W-1:0] ST_NONE = 2'd3;  // not used
  localparam logic [AGE_W-1:0] LAST_AGE = AGE_W'(TBUS_TIMEOUT);  // last cycle an ack is taken

  typedef struct packed {
    logic        we;
    km_tbl_e     tbl;
    km_ch_t      ch;
    logic [15:0] addr;
    logic [31:0] wdata;
  } fields_t;

  // ---------------------------------------------------------------- reference
  // A request is outstanding from its vld cycle (age 0) until its own owner's ack, or through
  // age TBUS_TIMEOUT; its result shows from the next cycle until taken. Each timeout moves the
  // tag on; a timed-out request's owner may answer late with its tag while fewer than
  // TBUS_TAG_W timeouts lie between its request and the answer (late_tags_q), after that only
  // with stale_answers (stale_tags_q). A late answer ends nothing, unless past the limit its
  // tag has come round to the waiting request's (tag_alias).
  logic                     req_vld;
  logic                     own_ack;  // the owner answers the outstanding request
  logic                     late_ack;
  km_tbus_tag_t             ack_tag;
  km_tbus_tag_t             cur_tag;  // tag of the outstanding request
  km_tbus_tag_t             next_tag;  // the tag after cur_tag's timeout
  km_tbus_tag_t             own_tag;  // cur_tag while a request is outstanding, else zero
  km_tbus_tag_t             late_avail;  // tags a late answer may carry
  logic                     tag_alias;
  logic                     cur;  // a request is outstanding this cycle
  logic         [AGE_W-1:0] cur_age;
  logic                     answered;
  logic                     expired;
  fields_t                  start_fields;
  fields_t                  req_fields;

  logic                     open_q;  // tbus_open_i in the previous cycle
  logic                     start_q;  // start while idle in the previous cycle
  fields_t                  start_fields_q;
  fields_t                  req_fields_q;
  logic                     req_vld_q;
  logic                     out_q;  // outstanding after its vld cycle
  logic         [AGE_W-1:0] age_q;
  logic                     res_q;  // result shown, not yet taken
  logic                     exp_timeout_q;
  logic         [     31:0] exp_rdata_q;
  km_tbus_tag_t             req_tag_q;
  km_tbus_tag_t             late_tags_q;  // timed-out requests whose owners may still answer
  km_tbus_tag_t             stale_tags_q;  // the same, TBUS_TAG_W or more timeouts back
  logic                     taken_q;  // a result was taken in the previous cycle

  assign req_vld = host_all_tbus_o.vld != '0;
  assign ack_tag = all_host_tbus_i.ack;
  assign own_ack = (ack_tag != '0) && !ack_late;
  assign late_ack = (ack_tag != '0) && ack_late;
  assign cur = req_vld || out_q;
  assign cur_age = req_vld ? '0 : age_q;
  assign cur_tag = req_vld ? host_all_tbus_o.vld : req_tag_q;
  assign next_tag = {cur_tag[TBUS_TAG_W-2:0], cur_tag[TBUS_TAG_W-1]};
  assign own_tag = cur ? cur_tag : '0;
  assign late_avail = late_tags_q | (stale_answers ? stale_tags_q : '0);
  assign tag_alias = cur && late_ack && (ack_tag == cur_tag);
  assign answered = cur && (own_ack || tag_alias);
  assign expired = cur && !answered && (cur_age == LAST_AGE);
  assign start_fields = '{we_i, tbl_i, ch_i, addr_i, wdata_i};
  assign req_fields = '{
          host_all_tbus_o.we,
          host_all_tbus_o.tbl,
          host_all_tbus_o.ch,
          host_all_tbus_o.addr,
          host_all_tbus_o.wdata
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q         <= 1'b0;
      start_q        <= 1'b0;
      start_fields_q <= '0;
      req_fields_q   <= '0;
      req_vld_q      <= 1'b0;
      out_q          <= 1'b0;
      age_q          <= '0;
      res_q          <= 1'b0;
      exp_timeout_q  <= 1'b0;
      exp_rdata_q    <= '0;
      req_tag_q      <= '0;
      late_tags_q    <= '0;
      stale_tags_q   <= '0;
      taken_q        <= 1'b0;
    end else begin
      open_q         <= tbus_open_i;
      start_q        <= start_i && idle_o;
      start_fields_q <= start_fields;
      req_fields_q   <= req_fields;
      req_vld_q      <= req_vld;
      out_q          <= cur && !answered && !expired;
      age_q          <= cur ? cur_age + 1'b1 : '0;
      if (answered || expired) begin
        res_q         <= 1'b1;
        exp_timeout_q <= expired;
        exp_rdata_q   <= answered ? all_host_tbus_i.rdata : '0;
      end else if (take_i) begin
        res_q <= 1'b0;
      end
      taken_q <= res_q && take_i;
      if (req_vld) req_tag_q <= host_all_tbus_o.vld;
      // a late owner answers once; a timeout adds its tag and puts the owner of the tag it moves
      // to past the limit
      late_tags_q <= ((late_tags_q & ~(late_ack ? ack_tag : '0)) | (expired ? cur_tag : '0))
          & ~(expired ? next_tag : '0);
      if (expired) stale_tags_q <= stale_tags_q | (late_tags_q & next_tag);
    end
  end

  // ---------------------------------------------------------------- environment
  // Owners answer once, from the vld cycle on (a combinational answer is the earliest), or
  // never; the OR-ed bus is zero without an ack. The buffer's clear ends once per reset.
  m_open_stays :
  assume property (@(posedge clk) disable iff (!rst_n) !open_q || tbus_open_i);
  m_ack_own :
  assume property (@(posedge clk) disable iff (!rst_n) !own_ack || cur);
  // owners echo the tag: the own answer carries the outstanding request's, a late one that of a
  // timed-out request whose owner has not answered yet, possibly OR-ed with the own answer
  m_tag_own :
  assume property (@(posedge clk) disable iff (!rst_n) !own_ack || (ack_tag == cur_tag));
  m_ack_late :
  assume property (@(posedge clk) disable iff (!rst_n)
      !late_ack || (((ack_tag & late_avail) != '0) && ((ack_tag & ~(late_avail | own_tag)) == '0)));
  m_rdata_zero :
  assume property (@(posedge clk) disable iff (!rst_n)
      (ack_tag != '0) || (all_host_tbus_i.rdata == '0));
  // bus contract (km_pkg): no answer after TBUS_TIMEOUT
  m_in_time :
  assume property (@(posedge clk) disable iff (!rst_n) !late_ack || late_answers);

  // ---------------------------------------------------------------- properties
  a_start_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !start_i || idle_o);
  a_no_req_before_open :
  assert property (@(posedge clk) disable iff (!rst_n) !req_vld || open_q);
  a_req_from_start :  // one vld per start, in the next cycle, and no other
  assert property (@(posedge clk) disable iff (!rst_n) req_vld == start_q);
  a_vld_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) !(req_vld && req_vld_q));
  a_req_fields :  // the request carries the start's fields and holds them until the next one
  assert property (@(posedge clk) disable iff (!rst_n)
      req_vld ? (req_fields == start_fields_q) : (req_fields == req_fields_q));
  a_one_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) !req_vld || (!out_q && !res_q));
  // done exactly at the reference time: the cycle after the own owner's ack, or after the last
  // wait cycle (TBUS_TIMEOUT cycles after the vld); a late ack ends no later request within the
  // limit
  a_done :
  assert property (@(posedge clk) disable iff (!rst_n) done_o == res_q);
  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n) idle_o == !(cur || res_q));
  a_result :  // the own ack's rdata, or timeout with zero; held until taken
  assert property (@(posedge clk) disable iff (!rst_n)
      !done_o || ((timeout_o == exp_timeout_q) && (rdata_o == exp_rdata_q)));

  // Induction lemmas: the state and wait count follow the reference.
  l_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((state_q == ST_WAIT) == cur) && ((state_q == ST_DONE) == res_q) && (state_q != ST_NONE));
  l_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!cur || (wait_cnt_q == CNT_W'(cur_age))) && ((state_q != ST_IDLE) || (wait_cnt_q == '0))
      && (!out_q || ((age_q != '0) && (age_q <= LAST_AGE))));
  // The master's tag is one-hot and the outstanding request's; the late tags are the earlier
  // ones, never the current.
  l_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tag_q != '0) && ((tag_q & (tag_q - 1'b1)) == '0) && (!cur || (cur_tag == tag_q))
      && ((late_tags_q & tag_q) == '0));

  // ---------------------------------------------------------------- covers
  c_ack_at_vld :
  cover property (@(posedge clk) rst_n && req_vld && own_ack);
  c_ack_last :
  cover property (@(posedge clk) rst_n && answered && (cur_age == LAST_AGE));
  c_timeout :
  cover property (@(posedge clk) rst_n && expired);
  c_back_to_back :  // a start in the cycle after the previous result was taken
  cover property (@(posedge clk) rst_n && start_i && idle_o && taken_q);
  c_late_ack_idle :  // a late ack while nothing waits: ignored
  cover property (@(posedge clk) rst_n && late_ack && !cur);
  c_late_ack_waiting :  // a late ack while a later request waits
  cover property (@(posedge clk) rst_n && late_ack && cur);
  c_late_ack_3_back :  // three timeouts between request and late ack, the most within the limit
  cover property (@(posedge clk) rst_n && late_ack && cur && (ack_tag == next_tag)
      && ((late_tags_q & next_tag) != '0));
  c_late_ack_collision :  // a late ack OR-ed with the own one: neither is taken
  cover property (@(posedge clk) rst_n && late_ack && cur && ((ack_tag & cur_tag) != '0)
      && (ack_tag != cur_tag));
  c_late_ack_past_limit :  // the limit: TBUS_TAG_W timeouts back, a late ack ends the request
  cover property (@(posedge clk) rst_n && tag_alias);

endmodule
