// Reference model for the km_buf_mgr unit bench, from the buffer's interface contract: admission,
// padding and SN, binding, TT rings and channel queues, refcounts, pool bounds and counters.
package tb_buf_mgr_model_pkg;
  import km_pkg::*;

  localparam int NUM_POOL = 6;  // TX tt/rc/be, RX tt/rc/be
  localparam int NUM_TXQ = 5;  // RC0..RC3, BE
  localparam int QI_BE = 4;
  localparam int SETTLE = 64;  // cycles a push or pop may take to show at the ports
  localparam int FREE_LAG = 64;  // cycles a release may take to reach the pool count
  localparam int NUM_VC = 2;  // counters the buffer owns: KM_VC_TX, KM_VC_TX_DROP

  // What a settle does with one TT ring copy it removes
  typedef enum int {
    COPY_KEEP_REF,  // RC move: the reference goes with the frame to the shaper
    COPY_RELEASE,  // release without count
    COPY_FLUSH  // release, tt_flush
  } copy_fate_e;

  // Frame bytes and their 64-bit beats (byte 0 in data[7:0], empty counted at eop)
  class byte_frame;
    byte unsigned data[$];

    function int len();
      return data.size();
    endfunction

    function int beats();
      return (data.size() + 7) / 8;
    endfunction

    function km_beat_t beat(int i);
      km_beat_t b = '0;
      for (int k = 0; k < 8; k++) if (8 * i + k < data.size()) b.data[8*k+:8] = data[8*i+k];
      b.sop   = i == 0;
      b.eop   = i == beats() - 1;
      b.empty = b.eop ? 3'((8 - data.size() % 8) % 8) : 3'd0;
      return b;
    endfunction

    // "" when beat i is right; else the first difference
    function string beat_diff(km_beat_t b, int i);
      for (int k = 0; k < 8; k++)
      if (8 * i + k < data.size() && b.data[8*k+:8] != data[8*i+k])
        return $sformatf("byte %0d is %02x, expected %02x", 8 * i + k, b.data[8*k+:8], data[8*i+k]);
      if (b.sop != (i == 0) || b.eop != (i == beats() - 1))
        return $sformatf("beat %0d of %0d has sop %0d eop %0d", i, beats(), b.sop, b.eop);
      if (b.eop && b.empty != 3'((8 - data.size() % 8) % 8))
        return $sformatf("empty %0d for %0d bytes", b.empty, data.size());
      return "";
    endfunction
  endclass

  // One stored frame: host TX (destination through SN) or RX (as written by ingress)
  class buf_frame extends byte_frame;
    int id;
    km_class_e cls;
    bit rx;
    int vl;
    int ncells;
    int pool;
    km_chmask_t mask;
    int prio;
    int refcnt;
    int head = -1;
    int reads;
    int aborts;
    km_chmask_t aborted_on;
    km_rxdesc_t desc;
    km_chmask_t sent_on = '0;  // channels that sent it to the end
    bit push_dropped;  // a TT copy refused at push: the frame counts as started
    bit moved;  // TT: staged for the armed bank by a settle, in commit moved_epoch
    int moved_epoch;
  endclass

  // A frame the host (or the diagnostic source) offers on one TX sink
  class tx_job extends byte_frame;
    int channel;
    int vl;  // TT/RC VL index, -1 for BE
  endclass

  // Bench bookkeeping: a read in flight, a done the MAC owes, an RX frame, a table-bus request
  class stream_item;
    buf_frame f;
    km_src_e  src;
    logic     hold;
  endclass

  class done_item;
    buf_frame    f;
    km_src_e     src;
    bit          aborted;
    int unsigned due;
  endclass

  class rx_job;
    km_class_e cls;
    int        len;
    bit        keep;
  endclass

  class tb_req;
    bit             we;
    km_tbl_e        tbl;
    logic    [15:0] addr;
    logic    [31:0] wdata;
    bit             expect_ack;
    logic    [31:0] expect_rdata;
  endclass

  typedef struct {
    int unsigned t;
    int          pool;
    int          n;
  } lag_t;

  class buf_model;
    int unsigned now;
    int errors;
    km_regs_t regs;
    km_bank_t bank;
    logic [31:0] vlw[2][NUM_VL][2];  // [bank][vl][FLAGS, SIZE]
    logic [7:0] sn[NUM_VL];
    buf_frame ring[NUM_CH][NUM_VL][$];
    int unsigned ring_change[NUM_CH][NUM_VL];
    int ring_busy[NUM_CH][$];  // VLs with a non-empty ring
    buf_frame txq[NUM_CH][NUM_TXQ][$];
    int unsigned txq_change[NUM_CH][NUM_TXQ];
    int held[NUM_CH][3];  // replicas held per class
    buf_frame shp_expect[$];
    buf_frame shp_moved[$];  // TT frames a commit made RC, owed to the shaper
    int epoch;  // commits armed so far
    int cnt_lo[NUM_POOL];  // lower bound of each pool count
    lag_t lagq[$];
    buf_frame head_owner[int];
    int live;
    int next_id;
    int exp_vc[NUM_VL][NUM_VC];
    int exp_qdrop[NUM_CH];
    int exp_flush[NUM_CH];
    int cov[string];
    int trace_ch = -1;  // print queue operations of this channel

    // qi -1: a TT ring
    function void trace(int ch, int qi, string what, buf_frame f);
      if (ch == trace_ch)
        $display(
            "TRACE @%0d ch%0d q%0d %s frame %0d len %0d head %0d",
            now,
            ch,
            qi,
            what,
            f == null ? -1 : f.id,
            f == null ? 0 : f.len(),
            f == null ? -1 : f.head
        );
    endfunction

    function new();
      reset();
    endfunction

    function void err(string msg);
      errors++;
      if (errors <= 40) $display("ERROR @%0d: %s", now, msg);
    endfunction

    function void hit(string name);
      if (cov.exists(name)) cov[name]++;
      else cov[name] = 1;
    endfunction

    // Everything is lost at reset; the buffer clears its VL words and SN counters.
    function void reset();
      for (int b = 0; b < 2; b++)
      for (int v = 0; v < NUM_VL; v++) begin
        vlw[b][v][0] = '0;
        vlw[b][v][1] = '0;
      end
      for (int v = 0; v < NUM_VL; v++) sn[v] = 8'd0;
      for (int c = 0; c < NUM_CH; c++) begin
        for (int v = 0; v < NUM_VL; v++) begin
          ring[c][v].delete();
          ring_change[c][v] = now;
        end
        ring_busy[c].delete();
        for (int q = 0; q < NUM_TXQ; q++) begin
          txq[c][q].delete();
          txq_change[c][q] = now;
        end
        for (int k = 0; k < 3; k++) held[c][k] = 0;
      end
      shp_expect.delete();
      shp_moved.delete();
      for (int p = 0; p < NUM_POOL; p++) cnt_lo[p] = 0;
      lagq.delete();
      head_owner.delete();
      live = 0;
      clear_counters();
    endfunction

    function void clear_counters();
      for (int v = 0; v < NUM_VL; v++) for (int k = 0; k < NUM_VC; k++) exp_vc[v][k] = 0;
      for (int c = 0; c < NUM_CH; c++) begin
        exp_qdrop[c] = 0;
        exp_flush[c] = 0;
      end
    endfunction

    // ------------------------------------------------------------ tables
    function void tbus_write(logic [15:0] addr, logic [31:0] data);
      int v = int'(addr) / VL_WORDS;
      int w = int'(addr) % VL_WORDS;
      if (v < NUM_VL && w <= KM_VLW_SIZE) vlw[~bank.active][v][w] = data;
    endfunction

    function km_vl_entry_t entry(int b, int v);
      logic [VL_WORDS-1:0][31:0] words = '0;
      words[KM_VLW_FLAGS] = vlw[b][v][0];
      words[KM_VLW_SIZE]  = vlw[b][v][1];
      return km_vl_decode(words);
    endfunction

    // ------------------------------------------------------------ pools
    function void pool_add(int p, int n);
      cnt_lo[p] += n;
    endfunction

    function void pool_sub(int p, int n);
      lag_t l;
      cnt_lo[p] -= n;
      if (cnt_lo[p] < 0) err($sformatf("model pool %0d below zero", p));
      l.t = now + FREE_LAG;
      l.pool = p;
      l.n = n;
      lagq.push_back(l);
    endfunction

    // Upper bound of a pool count: releases still on their way to the pool
    function int cnt_hi(int p);
      int s = cnt_lo[p];
      foreach (lagq[i]) if (lagq[i].pool == p) s += lagq[i].n;
      return s;
    endfunction

    function void tick(int unsigned cycle);
      now = cycle;
      while (lagq.size() > 0 && lagq[0].t <= now) void'(lagq.pop_front());
    endfunction

    function int limit(int p);
      return int'(regs.pool_limit[p]);
    endfunction

    // ------------------------------------------------------------ frames and heads
    function void learn_head(buf_frame f, int h, string where);
      if (f.head < 0) begin
        if (head_owner.exists(h) && head_owner[h] != f)
          err($sformatf(
              "%s: cell %0d given for frame %0d while frame %0d still holds it",
              where,
              h,
              f.id,
              head_owner[h].id
              ));
        f.head = h;
        head_owner[h] = f;
      end else if (f.head != h) begin
        err($sformatf("%s: frame %0d head %0d, expected %0d", where, f.id, h, f.head));
      end
    endfunction

    function void free(buf_frame f);
      pool_sub(f.pool, f.ncells);
      if (f.head >= 0 && head_owner.exists(f.head) && head_owner[f.head] == f)
        head_owner.delete(f.head);
      live--;
    endfunction

    // A replica refused at its push: it never was held by the channel
    function void drop_replica(buf_frame f);
      f.refcnt--;
      if (f.refcnt < 0) err($sformatf("frame %0d refcount below zero", f.id));
      if (f.refcnt == 0) free(f);
    endfunction

    function void put_replica(buf_frame f, int ch);
      held[ch][int'(f.cls)]--;
      drop_replica(f);
    endfunction

    // ------------------------------------------------------------ transmit queues
    function void push_q(buf_frame f, int ch, int qi);
      int k = int'(f.cls);
      if (!regs.ch_en[ch]) begin
        exp_qdrop[ch]++;
        hit("q_drop disabled channel");
        drop_replica(f);
      end else if (held[ch][k] >= int'(regs.ref_limit[ch][k])) begin
        exp_qdrop[ch]++;
        hit(k == 1 ? "q_drop rc ref limit" : "q_drop be ref limit");
        drop_replica(f);
      end else begin
        txq[ch][qi].push_back(f);
        txq_change[ch][qi] = now;
        held[ch][k]++;
        trace(ch, qi, "push", f);
      end
    endfunction

    function void push_tt(buf_frame f, int ch);
      if (ring[ch][f.vl].size() >= TT_RING) begin
        exp_qdrop[ch]++;
        hit("q_drop tt ring full");
        f.push_dropped = 1;
        drop_replica(f);
      end else if (held[ch][0] >= int'(regs.ref_limit[ch][0])) begin
        exp_qdrop[ch]++;
        hit("q_drop tt ref limit");
        f.push_dropped = 1;
        drop_replica(f);
      end else begin
        if (ring[ch][f.vl].size() == 0) ring_busy[ch].push_back(f.vl);
        trace(ch, -1, $sformatf("ring %0d push", f.vl), f);
        ring[ch][f.vl].push_back(f);
        ring_change[ch][f.vl] = now;
        held[ch][0]++;
      end
    endfunction

    function void ring_idle(int ch, int v);
      foreach (ring_busy[ch][i])
      if (ring_busy[ch][i] == v) begin
        ring_busy[ch].delete(i);
        break;
      end
    endfunction

    // ttpop: the oldest entry, or null when the ring is empty. While a commit is armed a pop
    // for the armed bank (nb) settles the VL first; an old-bank pop misses on a moved frame.
    function buf_frame tt_pop(int ch, int v, bit nb);
      buf_frame f;
      if (bank.armed && nb) settle(v, 0);
      ring_change[ch][v] = now;
      trace(ch, -1, $sformatf("ring %0d pop", v), ring[ch][v].size() > 0 ? ring[ch][v][0] : null);
      if (ring[ch][v].size() == 0) return null;
      if (bank.armed && !nb && is_moved(ring[ch][v][0])) begin
        hit("ttpop miss on a moved frame");
        return null;
      end
      f = ring[ch][v].pop_front();
      if (ring[ch][v].size() == 0) ring_idle(ch, v);
      return f;
    endfunction

    function bit ring_settled(int ch, int v);
      return now - ring_change[ch][v] >= SETTLE;
    endfunction

    function buf_frame txq_pop(int ch, int qi);
      txq_change[ch][qi] = now;
      if (txq[ch][qi].size() == 0) return null;
      trace(ch, qi, "pop", txq[ch][qi][0]);
      return txq[ch][qi].pop_front();
    endfunction

    // MAC abort: the replica keeps its reference and goes back to the head of its queue
    function void requeue(buf_frame f, int ch, int qi);
      f.aborts++;
      f.aborted_on[ch] = 1'b1;
      txq[ch][qi].push_front(f);
      txq_change[ch][qi] = now;
      trace(ch, qi, "requeue", f);
    endfunction

    function void flush_ring(int ch, int v);
      while (ring[ch][v].size() > 0) begin
        buf_frame f = ring[ch][v].pop_front();
        exp_flush[ch]++;
        hit("tt_flush");
        put_replica(f, ch);
      end
      ring_idle(ch, v);
      ring_change[ch][v] = now;
    endfunction

    // ------------------------------------------------------------ TT frames across a commit
    function bit is_moved(buf_frame f);
      return f.moved && f.moved_epoch == epoch;
    endfunction

    // Channels whose ring of f's VL holds f
    function km_chmask_t copies(buf_frame f);
      km_chmask_t on = '0;
      for (int c = 0; c < NUM_CH; c++)
      foreach (ring[c][f.vl][i]) if (ring[c][f.vl][i] == f) on[c] = 1;
      return on;
    endfunction

    function void remove_copy(buf_frame f, int ch, copy_fate_e fate);
      foreach (ring[ch][f.vl][i])
      if (ring[ch][f.vl][i] == f) begin
        ring[ch][f.vl].delete(i);
        break;
      end
      if (ring[ch][f.vl].size() == 0) ring_idle(ch, f.vl);
      ring_change[ch][f.vl] = now;
      trace(ch, -1, $sformatf("ring %0d settle remove (%s)", f.vl, fate.name()), f);
      case (fate)
        COPY_KEEP_REF: held[ch][0]--;
        COPY_RELEASE: begin
          hit("copy released without count");
          put_replica(f, ch);
        end
        default: begin
          exp_flush[ch]++;
          hit("tt_flush");
          put_replica(f, ch);
        end
      endcase
    endfunction

    // A copy added on a channel the new bank adds; not held to ref_limit
    function bit append_copy(buf_frame f, int ch);
      if (ring[ch][f.vl].size() >= TT_RING) begin
        exp_qdrop[ch]++;
        hit("q_drop append into a full ring");
        return 0;
      end
      if (ring[ch][f.vl].size() == 0) ring_busy[ch].push_back(f.vl);
      ring[ch][f.vl].push_back(f);
      ring_change[ch][f.vl] = now;
      held[ch][0]++;
      trace(ch, -1, $sformatf("ring %0d settle append", f.vl), f);
      return 1;
    endfunction

    // TT frames of VL v held in the rings, oldest first, against the new bank N: the shadow
    // while armed (after_swap = 0), the active bank after the swap.
    function void settle(int v, bit after_swap);
      km_vl_entry_t e = entry(after_swap ? bank.active : (bank.active ? 0 : 1), v);
      km_chmask_t new_mask = e.mask & regs.ch_en;
      bit new_tt = e.valid && e.cls == KM_CLS_TT && new_mask != '0;
      bit new_rc = e.valid && e.cls == KM_CLS_RC && new_mask != '0;
      buf_frame frames[$];
      for (int c = 0; c < NUM_CH; c++)
      foreach (ring[c][v][i]) begin
        buf_frame f = ring[c][v][i];
        int at = frames.size();
        bit known = 0;
        foreach (frames[k]) if (frames[k] == f) known = 1;
        if (known) continue;
        foreach (frames[k])
        if (frames[k].id > f.id) begin
          at = k;
          break;
        end
        frames.insert(at, f);
      end
      foreach (frames[k]) begin
        buf_frame f = frames[k];
        km_chmask_t on = copies(f);
        bit unstarted = !f.push_dropped && on == f.mask;
        if (is_moved(f)) begin
          if (after_swap)
            for (int c = 0; c < NUM_CH; c++)
            if (on[c] && !new_mask[c]) remove_copy(f, c, COPY_RELEASE);
        end else if (!new_tt && !new_rc) begin
          if (after_swap) begin
            hit("TT frame flushed: VL not sent under the new bank");
            for (int c = 0; c < NUM_CH; c++) if (on[c]) remove_copy(f, c, COPY_FLUSH);
          end
        end else if (unstarted && new_tt) begin
          int added = 0;
          for (int c = 0; c < NUM_CH; c++) if (new_mask[c] && !on[c]) added += append_copy(f, c);
          f.refcnt += added;
          if (added > 0) begin
            f.moved = 1;  // a second settle after the swap leaves it alone
            f.moved_epoch = epoch;
            hit(
                after_swap ? "TT frame added on a channel at the swap" :
                "TT frame moved before the swap");
          end
          if (after_swap)
            for (int c = 0; c < NUM_CH; c++)
            if (on[c] && !new_mask[c]) remove_copy(f, c, COPY_RELEASE);
        end else if (unstarted) begin
          if (after_swap) begin
            for (int c = 0; c < NUM_CH; c++) if (on[c]) remove_copy(f, c, COPY_KEEP_REF);
            f.cls    = KM_CLS_RC;
            f.mask   = new_mask;
            f.prio   = e.prio;
            f.refcnt = $countones(new_mask);
            shp_moved.push_back(f);
            hit("TT frame moved to RC");
          end
        end else if (after_swap) begin
          // started under the old bank: no copy where the new bank does not send it as TT
          for (int c = 0; c < NUM_CH; c++)
          if (on[c] && !(new_tt && new_mask[c])) begin
            hit("started TT frame flushed on a channel the new bank drops");
            remove_copy(f, c, COPY_FLUSH);
          end
        end
      end
    endfunction

    // Bank state each cycle: a commit arming starts a new epoch of moved bits; at the swap
    // every VL is settled against the new active bank.
    function void set_bank(km_bank_t b);
      if (b.armed && !bank.armed) epoch++;
      bank = b;
      if (b.swap) for (int v = 0; v < NUM_VL; v++) settle(v, 1);
    endfunction

    // ch_en fell: RC/BE replicas are dropped (q_drop), TT ring entries flushed (tt_flush)
    function void disable_channel(int ch);
      for (int q = 0; q < NUM_TXQ; q++) begin
        while (txq[ch][q].size() > 0) begin
          buf_frame f = txq[ch][q].pop_front();
          exp_qdrop[ch]++;
          hit("q_drop channel flush");
          put_replica(f, ch);
        end
        txq_change[ch][q] = now;
      end
      for (int v = 0; v < NUM_VL; v++) if (ring[ch][v].size() > 0) flush_ring(ch, v);
    endfunction

    // ------------------------------------------------------------ host TX admission
    function logic [47:0] dest(const ref byte unsigned d[$]);
      logic [47:0] a = '0;
      for (int i = 0; i < 6; i++) a = {a[39:0], d[i]};
      return a;
    endfunction

    function logic [15:0] ethertype(const ref byte unsigned d[$]);
      return {d[12], d[13]};
    endfunction

    function bit vl_pass(int b, km_class_e port_cls, int v, const ref byte unsigned d[$],
                         output string why);
      km_vl_entry_t e = entry(b, v);
      int padded = d.size() < VL_PAD_BYTES ? VL_PAD_BYTES : d.size();
      logic [47:0] da = dest(d);
      why = "";
      if (!e.valid) why = "invalid VL";
      else if (!e.tx_en) why = "tx disabled";
      else if (e.cls != port_cls) why = "class mismatch";
      else if (da == {regs.ct_marker, regs.pcf_vl_id}) why = "PCF destination";
      else if (da != {regs.ct_marker, e.vl_id}) why = "wrong destination";
      else if (ethertype(d) == ETH_PCF) why = "Ethertype 0x891D";
      else if (padded + 1 + 4 > int'(e.mfs)) why = "MFS exceeded";
      else if ((e.mask & regs.ch_en) == '0) why = "no channel";
      return why == "";
    endfunction

    // A host frame at its eop: returns the admitted frame or null when refused.
    function buf_frame host_frame(km_class_e port_cls, int channel, const ref byte unsigned d[$]);
      buf_frame   f;
      km_chmask_t mask;
      int         prio = 0;
      int         v = -1;
      int         p = int'(port_cls);
      string      why = "";
      if (port_cls == KM_CLS_BE) begin
        mask = km_chmask_t'(channel) & regs.ch_en;
        if (dest(d) == {regs.ct_marker, regs.pcf_vl_id}) why = "PCF destination";
        else if (ethertype(d) == ETH_PCF) why = "Ethertype 0x891D";
        else if (mask == '0) why = "no channel";
      end else begin
        string why_shadow;
        km_vl_entry_t e;
        int b;
        v = channel % NUM_VL;
        b = bank.active;
        if (!vl_pass(b, port_cls, v, d, why)) begin
          b = bank.active ? 0 : 1;
          if (!bank.armed || !vl_pass(b, port_cls, v, d, why_shadow)) b = -1;
          else hit("admitted under the armed shadow bank");
        end
        if (b >= 0) begin
          why = "";
          e = entry(b, v);
          mask = e.mask & regs.ch_en;
          prio = e.prio;
        end
      end
      if (why != "") begin
        hit({port_cls == KM_CLS_BE ? "be" : port_cls == KM_CLS_TT ? "tt" : "rc", " refused: ", why
            });
        if (v >= 0) exp_vc[v][KM_VC_TX_DROP]++;
        else for (int c = 0; c < NUM_CH; c++) if (channel[c]) exp_qdrop[c]++;
        pool_sub(p, MAX_FRAME_CELLS);
        return null;
      end
      f = new();
      f.id = ++next_id;
      f.cls = port_cls;
      f.vl = v;
      f.data = d;
      if (v >= 0) begin
        while (f.data.size() < VL_PAD_BYTES) f.data.push_back(8'h00);
        f.data.push_back(sn[v]);
        sn[v] = sn[v] == 8'd255 ? 8'd1 : sn[v] + 8'd1;
        exp_vc[v][KM_VC_TX]++;
      end
      f.ncells = (f.len() + CELL_BYTES - 1) / CELL_BYTES;
      f.pool   = p;
      f.mask   = mask;
      f.prio   = prio;
      f.refcnt = $countones(mask);
      live++;
      pool_sub(p, MAX_FRAME_CELLS - f.ncells);  // unused reservation returns at eop
      case (port_cls)
        KM_CLS_TT: for (int c = 0; c < NUM_CH; c++) if (mask[c]) push_tt(f, c);
        KM_CLS_BE: for (int c = 0; c < NUM_CH; c++) if (mask[c]) push_q(f, c, QI_BE);
        default:   shp_expect.push_back(f);
      endcase
      return f;
    endfunction

    // Shaper release: into level prio of every channel of the bound mask, or dropped whole
    function void shaper_release(buf_frame f, bit drop);
      if (drop) begin
        exp_vc[f.vl][KM_VC_TX_DROP]++;
        hit("shaper drop");
        f.refcnt = 0;
        free(f);
      end else begin
        for (int c = 0; c < NUM_CH; c++) if (f.mask[c]) push_q(f, c, f.prio);
      end
    endfunction

    // ------------------------------------------------------------ receive
    function buf_frame rx_reserved(int ch, km_class_e cls, int h);
      buf_frame f = new();
      f.id = ++next_id;
      f.rx = 1;
      f.cls = cls;
      f.pool = 3 + int'(cls);
      f.ncells = 0;
      live++;
      learn_head(f, h, $sformatf("RX reservation ch%0d", ch));
      pool_add(f.pool, MAX_FRAME_CELLS);
      return f;
    endfunction

    function void rx_fin(buf_frame f, bit keep);
      f.ncells = (f.len() + CELL_BYTES - 1) / CELL_BYTES;
      pool_sub(f.pool, MAX_FRAME_CELLS - f.ncells);
      if (!keep) free(f);
    endfunction
  endclass
endpackage
