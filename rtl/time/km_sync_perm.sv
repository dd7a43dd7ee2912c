// Permanence queue: registers sorted on insert by permanence point, at most one PCF per channel
// and type (IN: highest membership count then priority, CS/CA: earliest point), 3 x NUM_CH
// entries [S5]. The head is released when local time reaches its permanence point.
module km_sync_perm
  import km_pkg::*;
  import km_sync_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  km_ns_t                 now_i,
    input  logic      [NUM_CH-1:0] in_vld_i,
    input  sync_pcf_t [NUM_CH-1:0] in_i,
    output logic      [NUM_CH-1:0] in_rdy_o,
    output logic                   rel_vld_o,
    output sync_pcf_t              rel_o
);

  localparam int NUM_TYPES = 3;  // IN, CS, CA
  localparam int DEPTH = NUM_TYPES * NUM_CH;

  sync_pcf_t [ DEPTH-1:0] ent_q;
  logic      [ DEPTH-1:0] vld_q;

  // ---------------------------------------------------------------- candidate
  // One candidate at a time, taken from the channels in rotating order.
  logic                   cand_vld_q;
  sync_pcf_t              cand_q;
  logic                   cand_take;
  km_ch_t                 rr_q;
  logic      [NUM_CH-1:0] grant;

  always_comb begin
    grant = '0;
    for (int k = NUM_CH - 1; k >= 0; k--) begin
      int c;
      c = int'(rr_q) + k;
      if (c >= NUM_CH) c -= NUM_CH;
      if (in_vld_i[c]) grant = NUM_CH'(1) << c;
    end
    if (cand_vld_q && !cand_take) grant = '0;
  end

  assign in_rdy_o = grant;

  // ---------------------------------------------------------------- queue operation
  logic                    head_due;
  logic   [     DEPTH-1:0] match;
  logic                    has_match;
  logic                    keep_old;
  logic   [           7:0] old_prio;
  logic   [MEMB_CNT_W-1:0] old_cnt;
  km_ns_t                  old_perm;
  logic                    do_pop;
  logic                    do_remove;
  logic                    do_insert;
  logic                    do_discard;

  assign head_due = vld_q[0] && km_time_ge(now_i, ent_q[0].perm_ns);

  always_comb begin
    match    = '0;
    old_prio = '0;
    old_cnt  = '0;
    old_perm = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (vld_q[i] && (ent_q[i].ch == cand_q.ch) && (ent_q[i].pcf_type == cand_q.pcf_type)) begin
        match[i] = 1'b1;
        old_prio = ent_q[i].prio;
        old_cnt  = ent_q[i].cnt;
        old_perm = ent_q[i].perm_ns;
      end
    end
  end

  assign has_match = |match;
  // IN: the higher key stays (membership count, then priority; a tie keeps the first);
  // CS, CA: the earlier point stays
  assign keep_old = (cand_q.pcf_type == PCF_IN) ? (sync_in_key(
      old_cnt, old_prio
  ) >= sync_in_key(
      cand_q.cnt, cand_q.prio
  )) : km_time_ge(
      cand_q.perm_ns, old_perm
  );

  // release first; a candidate replacing an entry takes two cycles: remove, then insert
  assign do_pop = head_due;
  assign do_discard = !do_pop && cand_vld_q && has_match && keep_old;
  assign do_remove = !do_pop && cand_vld_q && has_match && !keep_old;
  assign do_insert = !do_pop && cand_vld_q && !has_match;
  assign cand_take = do_discard || do_insert;

  // shift left over a removed slot (pop removes slot 0)
  logic [DEPTH-1:0] gone;
  logic [DEPTH-1:0] after_gone;
  assign gone = do_pop ? DEPTH'(1) : (do_remove ? match : '0);
  for (genvar i = 0; i < DEPTH; i++) begin : g_after
    assign after_gone[i] = |gone[i:0];
  end

  // insert position: entries at or before the candidate stay
  logic [DEPTH-1:0] stay;
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      stay[i] = vld_q[i] && km_time_ge(cand_q.perm_ns, ent_q[i].perm_ns);
    end
  end

  sync_pcf_t [DEPTH-1:0] ent_nxt;
  logic [DEPTH-1:0] vld_nxt;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      ent_nxt[i] = ent_q[i];
      vld_nxt[i] = vld_q[i];
      if (do_pop || do_remove) begin
        if (after_gone[i]) begin
          ent_nxt[i] = (i < DEPTH - 1) ? ent_q[(i+1)%DEPTH] : ent_q[i];
          vld_nxt[i] = (i < DEPTH - 1) ? vld_q[(i+1)%DEPTH] : 1'b0;
        end
      end else if (do_insert) begin
        if (!stay[i]) begin
          if (i == 0 || stay[(i+DEPTH-1)%DEPTH]) begin
            ent_nxt[i] = cand_q;
            vld_nxt[i] = 1'b1;
          end else begin
            ent_nxt[i] = ent_q[(i+DEPTH-1)%DEPTH];
            vld_nxt[i] = vld_q[(i+DEPTH-1)%DEPTH];
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_q      <= '0;
      cand_vld_q <= 1'b0;
      rr_q       <= '0;
      rel_vld_o  <= 1'b0;
    end else begin
      vld_q     <= vld_nxt;
      rel_vld_o <= do_pop;
      if (|grant) begin
        cand_vld_q <= 1'b1;
        for (int c = 0; c < NUM_CH; c++) begin
          if (grant[c]) rr_q <= (c == NUM_CH - 1) ? '0 : km_ch_t'(c + 1);
        end
      end else if (cand_take) begin
        cand_vld_q <= 1'b0;
      end
    end
  end

  // entries are datapath, qualified by vld_q
  always_ff @(posedge clk) begin
    ent_q <= ent_nxt;
    for (int c = 0; c < NUM_CH; c++) begin
      if (grant[c]) cand_q <= in_i[c];
    end
    if (do_pop) rel_o <= ent_q[0];
  end

endmodule
