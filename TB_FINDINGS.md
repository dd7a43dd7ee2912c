# Testbench findings from the design side

Changes the verification side has to make after a design change. Nothing in dv/ was edited.

## dv/formal/host_tbus: the owner model must echo the table-bus tag

The table bus now tags each request (`km_pkg`, spec "Table bus"): `km_tbus_req_t.vld` and
`km_tbus_rsp_t.ack` are `km_tbus_tag_t` (4 bits, one-hot). `vld` is a one-cycle pulse whose set
bit is the request's tag; the owner answers with `ack` equal to that tag (zero otherwise).
`km_host_tbus` starts at tag `4'b0001`, rotates it left after each timeout, and ends a request
only on an ack equal to the current tag. A late answer carries its own, older tag and is
ignored.

The harness still treats `vld` and `ack` as single bits: `req_vld = host_all_tbus_o.vld` keeps
bit 0 only, the formal owner's `ack` is free (any non-zero value counts as an answer), and the
random run drives `ack = 1'b1` (tag `0001`) whatever the request's tag. So the master rejects
the model's answers once the tag has moved, or at once in the formal runs. Results of the
unchanged harness on this design:

| check | result |
|---|---|
| make formal_host_tbus.prove | FAIL: `a_done`, `l_state` at base-case step 4 |
| make formal_host_tbus.prove_late | FAIL: `a_done`, `l_state` at base-case step 4 |
| make formal_host_tbus.cover | FAIL: `c_late_ack_waiting` unreached |
| make run_formal_sva_host_tbus | FAIL: `a_req_from_start` at 445 ns (seed 17) |
| make run_formal_sva_host_tbus_late | FAIL: `a_req_from_start` at 185 ns (seed 19) |

All five are listed in dv/known_failures.txt and doc/known_issues.rst until the harness
changes.

What the harness must change (the diff below was run on a private copy; results further down):

1. `km_host_tbus_fv.sv`
   - `req_vld = host_all_tbus_o.vld != '0`; `own_ack` and `late_ack` from `ack != '0`;
     `m_rdata_zero` on `ack != '0`;
   - keep the tag of the outstanding request (`cur_tag`: `vld` in its vld cycle, else the
     registered one) and of the request that timed out last (`late_tag_q`, loaded on `expired`);
   - assume the echo: an own ack equals `cur_tag` (`m_tag_own`), a late ack equals `late_tag_q`
     (`m_tag_late`);
   - take the master's `tag_q` as an input and add the induction lemma `l_tag`: `tag_q` one-hot,
     `cur_tag == tag_q` while a request is outstanding, and with `late_q` set `late_tag_q` is
     `tag_q` rotated right by one (written without `$onehot`, which read_slang in Yosys does
     not take).
2. `km_host_tbus_fv_top.sv` and `tb_host_tbus_sva.sv`: connect `.tag_q(u_ctl.u_tbus.tag_q)`.
3. `tb_host_tbus_sva.sv`: test `vld != '0`; keep the tag of each request; drive
   `ack = !ack ? '0 : late ? late_tag : req_tag`, where `late_tag` is the tag of the request
   chosen to answer late, moved to `u_fv.late_tag_q` if another request times out first (the
   environment has the owner of the last timed-out request answer late).

Limit of the design, for the environment: the tag repeats after `TBUS_TAG_W` (4) timeouts, so a
late answer is ignored only while fewer than four timeouts lie between its request and the
answer. The environment above (one late answer at a time, from the request that timed out
last) is inside that limit.

Private runs of the patched copy against this design: sby prove, prove_late and cover tasks all PASS
(bitwuzla, depths as in host_tbus.sby); the random runs PASS with seed 17 (in-contract owners,
with km_host_tbus_chk) and seed 19 (+late_acks: 2,543 timeouts, 415 late answers while a
request waited, all ignored). With the master's tag compare removed (any non-zero ack taken)
the patched prove_late FAILs on `a_result` and `l_state`, so the patched harness still catches
the fault it was written for.

Diff (against dv/formal/host_tbus at the commit this file lands with):

```diff
diff -ru dv/formal/host_tbus/km_host_tbus_fv.sv dv/formal/host_tbus/km_host_tbus_fv.sv
--- dv/formal/host_tbus/km_host_tbus_fv.sv
+++ dv/formal/host_tbus/km_host_tbus_fv.sv
@@ -28,7 +28,8 @@
     input km_tbus_rsp_t all_host_tbus_i,
     // master state, for the induction lemmas
     input logic [STATE_W-1:0] state_q,
-    input logic [CNT_W-1:0] wait_cnt_q
+    input logic [CNT_W-1:0] wait_cnt_q,
+    input km_tbus_tag_t tag_q
 );
 
   localparam logic [STATE_W-1:0] ST_IDLE = 2'd0;  // km_host_tbus state encoding
@@ -69,11 +70,15 @@
   logic                exp_timeout_q;
   logic    [     31:0] exp_rdata_q;
   logic                late_q;  // a timed-out request whose owner may still answer
+  km_tbus_tag_t        cur_tag;  // tag of the outstanding request
+  km_tbus_tag_t        req_tag_q;
+  km_tbus_tag_t        late_tag_q;  // tag of the request that timed out last
   logic                taken_q;  // a result was taken in the previous cycle
 
-  assign req_vld = host_all_tbus_o.vld;
-  assign own_ack = all_host_tbus_i.ack && !ack_late;
-  assign late_ack = all_host_tbus_i.ack && ack_late;
+  assign req_vld = host_all_tbus_o.vld != '0;
+  assign own_ack = (all_host_tbus_i.ack != '0) && !ack_late;
+  assign late_ack = (all_host_tbus_i.ack != '0) && ack_late;
+  assign cur_tag = req_vld ? host_all_tbus_o.vld : req_tag_q;
   assign cur = req_vld || out_q;
   assign cur_age = req_vld ? '0 : age_q;
   assign answered = cur && own_ack;
@@ -100,8 +105,12 @@
       exp_timeout_q  <= 1'b0;
       exp_rdata_q    <= '0;
       late_q         <= 1'b0;
+      req_tag_q      <= '0;
+      late_tag_q     <= '0;
       taken_q        <= 1'b0;
     end else begin
+      if (req_vld) req_tag_q <= host_all_tbus_o.vld;
+      if (expired) late_tag_q <= cur_tag;
       open_q         <= tbus_open_i;
       start_q        <= start_i && idle_o;
       start_fields_q <= start_fields;
@@ -133,7 +142,13 @@
   assume property (@(posedge clk) disable iff (!rst_n) !late_ack || late_q);
   m_rdata_zero :
   assume property (@(posedge clk) disable iff (!rst_n)
-      all_host_tbus_i.ack || (all_host_tbus_i.rdata == '0));
+      (all_host_tbus_i.ack != '0) || (all_host_tbus_i.rdata == '0));
+  // owners echo the tag of the request they answer
+  m_tag_own :
+  assume property (@(posedge clk) disable iff (!rst_n) !own_ack || (all_host_tbus_i.ack == cur_tag));
+  m_tag_late :
+  assume property (@(posedge clk) disable iff (!rst_n)
+      !late_ack || (all_host_tbus_i.ack == late_tag_q));
   // bus contract (km_pkg): no answer after TBUS_TIMEOUT
   m_in_time :
   assume property (@(posedge clk) disable iff (!rst_n) !late_ack || late_answers);
@@ -171,6 +186,13 @@
       (!cur || (wait_cnt_q == CNT_W'(cur_age))) && ((state_q != ST_IDLE) || (wait_cnt_q == '0))
       && (!out_q || ((age_q != '0) && (age_q <= LAST_AGE))));
 
+  // tags: one-hot, the outstanding request's is the master's current one, the late one the one
+  // before it
+  l_tag :
+  assert property (@(posedge clk) disable iff (!rst_n)
+      (tag_q != '0) && ((tag_q & (tag_q - 1'b1)) == '0) && (!cur || (cur_tag == tag_q))
+      && (!late_q || (late_tag_q == {tag_q[0], tag_q[TBUS_TAG_W-1:1]})));
+
   // ---------------------------------------------------------------- covers
   c_ack_at_vld :
   cover property (@(posedge clk) rst_n && req_vld && own_ack);
diff -ru dv/formal/host_tbus/km_host_tbus_fv_top.sv dv/formal/host_tbus/km_host_tbus_fv_top.sv
--- dv/formal/host_tbus/km_host_tbus_fv_top.sv
+++ dv/formal/host_tbus/km_host_tbus_fv_top.sv
@@ -96,7 +96,8 @@
       .host_all_tbus_o(host_all_tbus_o),
       .all_host_tbus_i(all_host_tbus_i),
       .state_q        (u_ctl.u_tbus.state_q),
-      .wait_cnt_q     (u_ctl.u_tbus.wait_cnt_q)
+      .wait_cnt_q     (u_ctl.u_tbus.wait_cnt_q),
+      .tag_q          (u_ctl.u_tbus.tag_q)
   );
 
 endmodule
diff -ru dv/formal/host_tbus/tb_host_tbus_sva.sv dv/formal/host_tbus/tb_host_tbus_sva.sv
--- dv/formal/host_tbus/tb_host_tbus_sva.sv
+++ dv/formal/host_tbus/tb_host_tbus_sva.sv
@@ -53,6 +53,8 @@
   // owner of the request in flight: cycles left to its answer, -1 never
   int                  own_wait;
   int                  late_wait;  // cycles to a late answer of a timed-out request, -1 none
+  km_tbus_tag_t        req_tag;  // tag of the last request
+  km_tbus_tag_t        late_tag;  // tag of the request to be answered late
   bit                  cmt_busy;  // commit read taken, waiting for its done
 
   always #1 clk = ~clk;
@@ -106,7 +108,8 @@
       .host_all_tbus_o(host_all_tbus_o),
       .all_host_tbus_i(all_host_tbus_i),
       .state_q        (u_ctl.u_tbus.state_q),
-      .wait_cnt_q     (u_ctl.u_tbus.wait_cnt_q)
+      .wait_cnt_q     (u_ctl.u_tbus.wait_cnt_q),
+      .tag_q          (u_ctl.u_tbus.tag_q)
   );
 
   // Mostly table windows, so that most requests reach the bus; some registers and bad words.
@@ -157,11 +160,13 @@
       cmt_busy  = 1'b0;
     end else begin
       if (epoch_cycles >= open_at) tbus_open_i <= 1'b1;
-      if (host_all_tbus_o.vld) begin
+      if (host_all_tbus_o.vld != '0) begin
+        req_tag  = host_all_tbus_o.vld;
         own_wait = own_latency();
         if (own_wait == -2) begin  // answered after the timeout instead
           own_wait  = -1;
           late_wait = TBUS_TIMEOUT + 1 + $urandom % LATE_MAX;
+          late_tag  = req_tag;
         end
       end
       if (own_wait == 0) begin
@@ -170,6 +175,9 @@
       end else if (own_wait > 0) begin
         own_wait--;
       end
+      // a later timeout before the late answer: it answers for the request that timed out last,
+      // the one whose tag the properties' environment expects
+      if (late_wait >= 0 && u_fv.late_q) late_tag = u_fv.late_tag_q;
       if (late_wait == 0) begin
         late_wait = -1;
         if (!ack) begin  // a collision with an own answer would be two acks on the OR-ed bus
@@ -193,7 +201,7 @@
         cmt_tb_i     <= km_tb_rd_t'($urandom);
       end
     end
-    all_host_tbus_i.ack = ack;
+    all_host_tbus_i.ack = !ack ? '0 : late ? late_tag : req_tag;
     all_host_tbus_i.rdata = ack ? $urandom : '0;
     ack_late = late;
     rsp_rdy_i <= ($urandom % 100) < 70;
@@ -205,7 +213,7 @@
   // the own answer in the vld cycle: the owner sees vld combinationally
   always @(posedge clk) begin
     if (rst_n) begin
-      if (host_all_tbus_o.vld) requests++;
+      if (host_all_tbus_o.vld != '0) requests++;
       if (u_fv.req_vld && u_fv.own_ack) acks_at_vld++;
       if (u_fv.answered && (u_fv.cur_age == u_fv.LAST_AGE)) acks_last++;
       if (u_fv.expired) timeouts++;
```
