// Shared VL receive table: two bank RAMs serve every ingress channel in fixed slots, snoop FLAGS,
// SIZE and BAG writes and own JIT. A lookup's fields reach its channel within VLT_LAT cycles of s0.
module km_ing_vltab
  import km_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic bank_active_i,
    input km_tbus_req_t tbus_req_i,
    output km_tbus_rsp_t tbus_rsp_o,
    input km_vlt_req_t [NUM_CH-1:0] ing_vlt_req_i,  // s0 of a VL sop, per channel
    output km_vlt_rsp_t [NUM_CH-1:0] vlt_ing_rsp_o,  // into the channel's result FIFO
    output logic vlt_old_busy_o  // a queued lookup reads a bank the host may write
);

  localparam int NUM_BANK = 2;
  localparam int REQ_DEPTH = 2;
  localparam int SLOT_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  localparam int FLAGS_W = 16 + 5;  // vl_id, integrity, cls, rx_en, valid
  localparam int SIZE_W = 8 + LEN_W;  // mcfl, mfs
  localparam int WORD_W = FLAGS_W + SIZE_W + 32 + 32;

  typedef struct packed {
    km_vl_id_t vl_id;
    logic      integrity;
    km_class_e cls;
    logic      rx_en;
    logic      valid;
  } flags_t;

  typedef struct packed {
    logic [7:0] mcfl;
    km_len_t    mfs;
  } size_t;

  // one RAM word per VL and bank, written one field at a time under the mask
  typedef struct packed {
    logic [31:0] jit;
    logic [31:0] bag;
    size_t       size;
    flags_t      flags;
  } word_t;

  // ---------------------------------------------------------------- table bus decode
  logic             vl_hit;
  logic       [2:0] vl_word;
  km_vl_idx_t       vl_entry;
  logic             shadow_bank;
  logic             wr_flags;
  logic             wr_size;
  logic             wr_bag;
  logic             wr_jit;
  logic             rd_jit;

  // VL words are not per channel: the channel field of the request is not used
  /* verilator lint_off UNUSEDSIGNAL */
  km_ch_t           unused_ch;
  assign unused_ch = tbus_req_i.ch;
  /* verilator lint_on UNUSEDSIGNAL */

  assign vl_hit = (tbus_req_i.vld != '0) && (tbus_req_i.tbl == KM_TBL_VL)
      && ((tbus_req_i.addr >> 3) < 16'(NUM_VL));
  assign vl_word = tbus_req_i.addr[2:0];
  assign vl_entry = tbus_req_i.addr[3+:VL_W];
  assign shadow_bank = ~bank_active_i;
  assign wr_flags = vl_hit && tbus_req_i.we && (vl_word == 3'(KM_VLW_FLAGS));
  assign wr_size = vl_hit && tbus_req_i.we && (vl_word == 3'(KM_VLW_SIZE));
  assign wr_bag = vl_hit && tbus_req_i.we && (vl_word == 3'(KM_VLW_BAG));
  assign wr_jit = vl_hit && tbus_req_i.we && (vl_word == 3'(KM_VLW_JIT));
  assign rd_jit = vl_hit && !tbus_req_i.we && (vl_word == 3'(KM_VLW_JIT));

  word_t wdata;
  word_t wmask;
  assign wdata = '{
          jit: tbus_req_i.wdata,
          bag: tbus_req_i.wdata,
          size: '{mcfl: tbus_req_i.wdata[31:24], mfs: tbus_req_i.wdata[LEN_W-1:0]},
          flags: '{
              vl_id: tbus_req_i.wdata[31:16],
              integrity: tbus_req_i.wdata[VLF_INTEGRITY],
              cls: km_class_e'(tbus_req_i.wdata[VLF_CLS_LO+:2]),
              rx_en: tbus_req_i.wdata[VLF_RX_EN],
              valid: tbus_req_i.wdata[VLF_VALID]
          }
      };
  assign wmask = '{
          jit: {32{wr_jit}},
          bag: {32{wr_bag}},
          size: {SIZE_W{wr_size}},
          flags: {FLAGS_W{wr_flags}}
      };

  // RAM contents are not reset: an entry counts only once its FLAGS word was written. Index: bank
  // bit on top of the VL index.
  logic [2*NUM_VL-1:0] flags_written_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) flags_written_q <= '0;
    else if (wr_flags) flags_written_q[{shadow_bank, vl_entry}] <= 1'b1;
  end

  // ---------------------------------------------------------------- request FIFOs, 2 per channel
  // Entry 0 is the head; a pop shifts entry 1 down. The request keeps the bank state of its s0.
  km_vlt_req_t [NUM_CH-1:0][REQ_DEPTH-1:0] req_q;
  logic        [SLOT_W-1:0]                slot_q;
  logic        [NUM_CH-1:0]                req_pop;
  logic        [NUM_CH-1:0]                req_full;
  logic        [NUM_CH-1:0]                req_stale;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) slot_q <= '0;
    else slot_q <= (slot_q == SLOT_W'(NUM_CH - 1)) ? '0 : slot_q + 1'b1;
  end

  for (genvar c = 0; c < NUM_CH; c++) begin : g_req
    km_vlt_req_t push_req;
    logic [REQ_DEPTH-1:0] stale;

    assign req_pop[c] = (slot_q == SLOT_W'(c)) && req_q[c][0].vld;
    assign req_full[c] = req_q[c][REQ_DEPTH-1].vld;
    // a push into a full FIFO is lost (asserted never to happen)
    assign push_req = ing_vlt_req_i[c].vld && !req_full[c] ? ing_vlt_req_i[c] : '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        req_q[c] <= '0;
      end else if (req_pop[c]) begin
        req_q[c][0] <= req_q[c][1].vld ? req_q[c][1] : push_req;
        req_q[c][1] <= req_q[c][1].vld ? push_req : '0;
      end else if (push_req.vld) begin
        if (req_q[c][0].vld) req_q[c][1] <= push_req;
        else req_q[c][0] <= push_req;
      end
    end

    // reads a bank other than the current active one: the old bank, or its own after a swap
    for (genvar e = 0; e < REQ_DEPTH; e++) begin : g_stale
      assign stale[e] = req_q[c][e].vld
          && (req_q[c][e].transition || (req_q[c][e].active != bank_active_i));
    end
    assign req_stale[c] = (|stale) || (ing_vlt_req_i[c].vld
        && (ing_vlt_req_i[c].transition || (ing_vlt_req_i[c].active != bank_active_i)));
  end

  // the host may write the shadow bank once this is low: no queued or incoming lookup reads it
  assign vlt_old_busy_o = |req_stale;

  // ---------------------------------------------------------------- slot: one read a cycle
  // The slot's channel reads the head of its FIFO; a slot whose FIFO is empty serves a pending
  // JIT read-back.
  km_vlt_req_t  slot_req;
  logic         jit_pend_q;
  km_vl_idx_t   jit_idx_q;
  logic         jit_bank_q;
  km_tbus_tag_t jit_tag_q;
  logic         jit_issue;

  assign slot_req  = req_q[slot_q][0];
  assign jit_issue = jit_pend_q && !slot_req.vld;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jit_pend_q <= 1'b0;
      jit_idx_q  <= '0;
      jit_bank_q <= 1'b0;
      jit_tag_q  <= '0;
    end else if (rd_jit) begin
      jit_pend_q <= 1'b1;
      jit_idx_q  <= vl_entry;
      jit_bank_q <= shadow_bank;
      jit_tag_q  <= tbus_req_i.vld;
    end else if (jit_issue) begin
      jit_pend_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------- bank RAMs
  // One RAM per bank rather than a bank address bit: a lookup in TRANSITION reads both at once.
  logic       [NUM_BANK-1:0] ram_wen;
  logic       [NUM_BANK-1:0] ram_ren;
  km_vl_idx_t                ram_raddr;
  word_t                     ram_rdata  [NUM_BANK];
  logic       [NUM_BANK-1:0] written_rd;

  assign ram_raddr = slot_req.vld ? slot_req.idx : jit_idx_q;

  for (genvar b = 0; b < NUM_BANK; b++) begin : g_bank
    assign ram_wen[b] = (wr_flags || wr_size || wr_bag || wr_jit) && (b == int'(shadow_bank));
    assign ram_ren[b] = (slot_req.vld && ((b == int'(slot_req.active)) || slot_req.transition))
        || (jit_issue && (b == int'(jit_bank_q)));
    assign written_rd[b] = flags_written_q[{1'(b), slot_req.idx}];

    km_ram_1r1w #(
        .DEPTH(NUM_VL),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .wen  (ram_wen[b]),
        .waddr(vl_entry),
        .wdata(wdata),
        .wmask(wmask),
        .ren  (ram_ren[b]),
        .raddr(ram_raddr),
        .rdata(ram_rdata[b])
    );
  end

  // ---------------------------------------------------------------- read stage: bank select
  logic                rd_vld_q;
  logic [  SLOT_W-1:0] rd_ch_q;
  logic                rd_active_q;
  logic                rd_transition_q;
  logic [NUM_BANK-1:0] rd_written_q;
  logic                rd_jit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_vld_q        <= 1'b0;
      rd_ch_q         <= '0;
      rd_active_q     <= 1'b0;
      rd_transition_q <= 1'b0;
      rd_written_q    <= '0;
      rd_jit_q        <= 1'b0;
    end else begin
      rd_vld_q <= slot_req.vld;
      rd_jit_q <= jit_issue;
      if (slot_req.vld) begin
        rd_ch_q         <= slot_q;
        rd_active_q     <= slot_req.active;
        rd_transition_q <= slot_req.transition;
        rd_written_q    <= written_rd;
      end
    end
  end

  function automatic km_vl_rx_t vl_fields(logic written, word_t w);
    return
    '{
        valid: written && w.flags.valid,
        rx_en: w.flags.rx_en,
        cls: w.flags.cls,
        integrity: w.flags.integrity,
        vl_id: w.flags.vl_id,
        mfs: w.size.mfs,
        mcfl: w.size.mcfl,
        bag: w.bag,
        jitter_tol: w.jit
    }
    ;
  endfunction

  // the fields go to every channel; only the slot's channel takes them, into its result FIFO
  km_vl_rx_t act_fields;
  km_vl_rx_t old_fields;
  assign act_fields = vl_fields(rd_written_q[rd_active_q], ram_rdata[rd_active_q]);
  assign old_fields = vl_fields(
      rd_transition_q && rd_written_q[~rd_active_q], ram_rdata[~rd_active_q]
  );

  for (genvar c = 0; c < NUM_CH; c++) begin : g_rsp
    assign vlt_ing_rsp_o[c] = '{
            vld: rd_vld_q && (rd_ch_q == SLOT_W'(c)),
            act: act_fields,
            old: old_fields
        };
  end

  // ---------------------------------------------------------------- table-bus answers
  // JIT writes are acked the next cycle; a read-back answers the cycle after its RAM data.
  km_tbus_tag_t        jit_data_tag_q;
  logic                jit_data_bank_q;
  km_tbus_tag_t        rsp_ack_q;
  logic         [31:0] rsp_rdata_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jit_data_tag_q  <= '0;
      jit_data_bank_q <= 1'b0;
      rsp_ack_q       <= '0;
      rsp_rdata_q     <= '0;
    end else begin
      if (jit_issue) begin
        jit_data_tag_q  <= jit_tag_q;
        jit_data_bank_q <= jit_bank_q;
      end
      if (rd_jit_q) rsp_ack_q <= jit_data_tag_q;
      else if (wr_jit) rsp_ack_q <= tbus_req_i.vld;
      else rsp_ack_q <= '0;
      rsp_rdata_q <= rd_jit_q ? ram_rdata[jit_data_bank_q].jit : '0;
    end
  end

  assign tbus_rsp_o = '{ack: rsp_ack_q, rdata: rsp_rdata_q};

endmodule
