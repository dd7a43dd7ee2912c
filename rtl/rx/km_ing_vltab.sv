// Ingress copy of the VL receive fields, two banks: snoops FLAGS, SIZE and BAG writes, owns JIT
// on channel 0. Lookup results (active bank, and the old bank during transition) are registered
// two cycles after the request.
module km_ing_vltab
  import km_pkg::*;
  import km_ing_pkg::*;
#(
    parameter int CH = 0
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         bank_active_i,
    input  logic         transition_i,
    input  km_tbus_req_t tbus_req_i,
    output km_tbus_rsp_t tbus_rsp_o,
    input  logic         lookup_vld_i,
    input  km_vl_idx_t   lookup_idx_i,
    output ing_vl_t      lookup_s2_o,     // active bank
    output ing_vl_t      lookup_old_s2_o  // old bank; valid only for a lookup during transition
);

  localparam int NUM_BANK = 2;
  localparam int DEPTH = NUM_BANK * NUM_VL;  // flop vectors: bank bit on top
  localparam int ADDR_W = VL_W + 1;
  localparam int FLAGS_W = 16 + 5;  // vl_id, integrity, cls, rx_en, valid
  localparam int SIZE_W = 8 + LEN_W;  // mcfl, mfs
  localparam bit OWN_JIT = (CH == 0);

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

  // ---------------------------------------------------------------- table bus decode
  logic                    vl_hit;
  logic       [       2:0] vl_word;
  km_vl_idx_t              vl_entry;
  logic       [ADDR_W-1:0] shadow_addr;
  logic                    wr_flags;
  logic                    wr_size;
  logic                    wr_bag;
  logic                    wr_jit;

  // VL words are not per channel: the channel field of the request is not used
  /* verilator lint_off UNUSEDSIGNAL */
  km_ch_t                  unused_ch;
  assign unused_ch = tbus_req_i.ch;
  /* verilator lint_on UNUSEDSIGNAL */

  assign vl_hit = (tbus_req_i.vld != '0) && (tbus_req_i.tbl == KM_TBL_VL)
      && ((tbus_req_i.addr >> 3) < 16'(NUM_VL));
  assign vl_word = tbus_req_i.addr[2:0];
  assign vl_entry = tbus_req_i.addr[3+:VL_W];
  assign shadow_addr = {~bank_active_i, vl_entry};
  assign wr_flags = vl_hit && tbus_req_i.we && (vl_word == 3'(KM_VLW_FLAGS));
  assign wr_size = vl_hit && tbus_req_i.we && (vl_word == 3'(KM_VLW_SIZE));
  assign wr_bag = vl_hit && tbus_req_i.we && (vl_word == 3'(KM_VLW_BAG));
  assign wr_jit = vl_hit && tbus_req_i.we && (vl_word == 3'(KM_VLW_JIT));

  flags_t flags_wdata;
  size_t  size_wdata;
  assign flags_wdata = '{
          vl_id: tbus_req_i.wdata[31:16],
          integrity: tbus_req_i.wdata[VLF_INTEGRITY],
          cls: km_class_e'(tbus_req_i.wdata[VLF_CLS_LO+:2]),
          rx_en: tbus_req_i.wdata[VLF_RX_EN],
          valid: tbus_req_i.wdata[VLF_VALID]
      };
  assign size_wdata = '{mcfl: tbus_req_i.wdata[31:24], mfs: tbus_req_i.wdata[LEN_W-1:0]};

  // RAM contents are not reset: an entry counts only once its FLAGS word was written.
  logic [DEPTH-1:0] flags_written_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) flags_written_q <= '0;
    else if (wr_flags) flags_written_q[shadow_addr] <= 1'b1;
  end

  // ---------------------------------------------------------------- JIT read-back (channel 0)
  logic                      jit_rd_pend_q;
  logic         [ADDR_W-1:0] jit_rd_addr_q;
  logic                      jit_rd_issue;
  logic                      jit_rd_data_q;  // rdata of the read-back is on the RAM output
  km_tbus_tag_t              jit_rd_tag_q;  // the pending read's tag, echoed with its answer
  km_tbus_tag_t              jit_data_tag_q;
  km_tbus_tag_t              rsp_ack_q;
  logic         [      31:0] rsp_rdata_q;
  logic         [      31:0] jit_rdata;

  assign jit_rd_issue = OWN_JIT && jit_rd_pend_q && !lookup_vld_i;  // lookups never wait

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jit_rd_pend_q  <= 1'b0;
      jit_rd_addr_q  <= '0;
      jit_rd_data_q  <= 1'b0;
      jit_rd_tag_q   <= '0;
      jit_data_tag_q <= '0;
      rsp_ack_q      <= '0;
      rsp_rdata_q    <= '0;
    end else begin
      if (OWN_JIT && vl_hit && !tbus_req_i.we && (vl_word == 3'(KM_VLW_JIT))) begin
        jit_rd_pend_q <= 1'b1;
        jit_rd_addr_q <= shadow_addr;
        jit_rd_tag_q  <= tbus_req_i.vld;
      end else if (jit_rd_issue) begin
        jit_rd_pend_q <= 1'b0;
      end
      jit_rd_data_q <= jit_rd_issue;
      if (jit_rd_issue) jit_data_tag_q <= jit_rd_tag_q;
      if (jit_rd_data_q) rsp_ack_q <= jit_data_tag_q;
      else if (OWN_JIT && wr_jit) rsp_ack_q <= tbus_req_i.vld;
      else rsp_ack_q <= '0;
      rsp_rdata_q <= jit_rd_data_q ? jit_rdata : '0;
    end
  end

  assign tbus_rsp_o = '{ack: rsp_ack_q, rdata: rsp_rdata_q};

  // ---------------------------------------------------------------- RAMs, one per bank
  // Two RAMs rather than a bank address bit: during transition both banks are read at once.
  logic   [NUM_BANK-1:0] ram_ren;
  logic   [NUM_BANK-1:0] ram_wen_flags;
  logic   [NUM_BANK-1:0] ram_wen_size;
  logic   [NUM_BANK-1:0] ram_wen_bag;
  logic   [NUM_BANK-1:0] ram_wen_jit;
  logic   [NUM_BANK-1:0] jit_ren;
  flags_t                flags_rdata   [NUM_BANK];
  size_t                 size_rdata    [NUM_BANK];
  logic   [        31:0] bag_rdata     [NUM_BANK];
  logic   [        31:0] jit_bank_rdata[NUM_BANK];
  logic                  jit_rd_bank_q;
  logic                  shadow_bank;

  assign shadow_bank = ~bank_active_i;

  for (genvar b = 0; b < NUM_BANK; b++) begin : g_bank
    assign ram_ren[b] = lookup_vld_i && ((b == int'(bank_active_i)) || transition_i);
    assign ram_wen_flags[b] = wr_flags && (b == int'(shadow_bank));
    assign ram_wen_size[b] = wr_size && (b == int'(shadow_bank));
    assign ram_wen_bag[b] = wr_bag && (b == int'(shadow_bank));
    assign ram_wen_jit[b] = wr_jit && (b == int'(shadow_bank));
    assign jit_ren[b] = ram_ren[b] || (jit_rd_issue && (b == int'(jit_rd_addr_q[VL_W])));

    km_ram_1r1w #(
        .DEPTH(NUM_VL),
        .WIDTH(FLAGS_W)
    ) u_flags_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .wen  (ram_wen_flags[b]),
        .waddr(vl_entry),
        .wdata(flags_wdata),
        .wmask('1),
        .ren  (ram_ren[b]),
        .raddr(lookup_idx_i),
        .rdata(flags_rdata[b])
    );

    km_ram_1r1w #(
        .DEPTH(NUM_VL),
        .WIDTH(SIZE_W)
    ) u_size_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .wen  (ram_wen_size[b]),
        .waddr(vl_entry),
        .wdata(size_wdata),
        .wmask('1),
        .ren  (ram_ren[b]),
        .raddr(lookup_idx_i),
        .rdata(size_rdata[b])
    );

    km_ram_1r1w #(
        .DEPTH(NUM_VL),
        .WIDTH(32)
    ) u_bag_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .wen  (ram_wen_bag[b]),
        .waddr(vl_entry),
        .wdata(tbus_req_i.wdata),
        .wmask('1),
        .ren  (ram_ren[b]),
        .raddr(lookup_idx_i),
        .rdata(bag_rdata[b])
    );

    km_ram_1r1w #(
        .DEPTH(NUM_VL),
        .WIDTH(32)
    ) u_jit_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .wen  (ram_wen_jit[b]),
        .waddr(vl_entry),
        .wdata(tbus_req_i.wdata),
        .wmask('1),
        .ren  (jit_ren[b]),
        .raddr(lookup_vld_i ? lookup_idx_i : jit_rd_addr_q[VL_W-1:0]),
        .rdata(jit_bank_rdata[b])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) jit_rd_bank_q <= 1'b0;
    else if (jit_rd_issue) jit_rd_bank_q <= jit_rd_addr_q[VL_W];
  end

  assign jit_rdata = jit_bank_rdata[jit_rd_bank_q];

  // ---------------------------------------------------------------- lookup pipeline
  logic [ADDR_W-1:0] lookup_addr;
  logic [ADDR_W-1:0] lookup_old_addr;
  logic              lookup_s1_q;
  logic              bank_s1_q;  // active bank at the lookup: active may flip before the data
  logic              old_vld_s1_q;
  logic              written_s1_q;
  logic              written_old_s1_q;

  assign lookup_addr = {bank_active_i, lookup_idx_i};
  assign lookup_old_addr = {shadow_bank, lookup_idx_i};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_s1_q      <= 1'b0;
      bank_s1_q        <= 1'b0;
      old_vld_s1_q     <= 1'b0;
      written_s1_q     <= 1'b0;
      written_old_s1_q <= 1'b0;
    end else begin
      lookup_s1_q <= lookup_vld_i;
      if (lookup_vld_i) begin
        bank_s1_q        <= bank_active_i;
        old_vld_s1_q     <= transition_i;
        written_s1_q     <= flags_written_q[lookup_addr];
        written_old_s1_q <= flags_written_q[lookup_old_addr];
      end
    end
  end

  function automatic ing_vl_t vl_fields(logic written, flags_t flags, size_t size, logic [31:0] bag,
                                        logic [31:0] jit);
    return
    '{
        valid: written && flags.valid,
        rx_en: flags.rx_en,
        cls: flags.cls,
        integrity: flags.integrity,
        vl_id: flags.vl_id,
        mfs: size.mfs,
        mcfl: size.mcfl,
        bag: bag,
        jitter_tol: jit
    }
    ;
  endfunction

  logic act_s1;
  logic old_s1;
  assign act_s1 = bank_s1_q;
  assign old_s1 = ~bank_s1_q;

  // RAM outputs registered before any compare
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_s2_o     <= '0;
      lookup_old_s2_o <= '0;
    end else if (lookup_s1_q) begin
      lookup_s2_o <= vl_fields(
          written_s1_q,
          flags_rdata[act_s1],
          size_rdata[act_s1],
          bag_rdata[act_s1],
          jit_bank_rdata[act_s1]
      );
      lookup_old_s2_o <= vl_fields(
          old_vld_s1_q && written_old_s1_q,
          flags_rdata[old_s1],
          size_rdata[old_s1],
          bag_rdata[old_s1],
          jit_bank_rdata[old_s1]
      );
    end
  end

endmodule
