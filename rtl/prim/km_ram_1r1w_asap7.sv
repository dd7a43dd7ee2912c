// ASAP7 mapping of km_ram_1r1w (and of km_ram_1p on regfiles): a tiling of one fakeregfile macro
// as km_ram_map_pkg picks it, FOLD words per macro row, a row write buffer when folded.
// Compiled only with KM_ASAP7_MACROS.
`ifdef KM_ASAP7_MACROS
module km_ram_1r1w_asap7
  import km_ram_map_pkg::*;
#(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32,
    parameter bit ONE_PORT = 1'b0,  // under km_ram_1p: never a read and a write in one cycle
    localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             wen,
    input  logic [   AW-1:0] waddr,
    input  logic [WIDTH-1:0] wdata,
    input  logic [WIDTH-1:0] wmask,
    input  logic             ren,
    input  logic [   AW-1:0] raddr,
    output logic [WIDTH-1:0] rdata
);

  localparam km_ram_tiling_t TILING = km_ram_tiling(ONE_PORT, DEPTH, WIDTH);
  localparam km_macro_e MACRO = TILING.macro;
  localparam int FOLD = TILING.fold;
  localparam int ROWS = TILING.rows;  // depth tiles
  localparam int COLS = TILING.cols;  // width tiles, 1 when folded
  localparam int M_DEPTH = MACRO_GEOM[MACRO].depth;
  localparam int M_WIDTH = MACRO_GEOM[MACRO].width;
  localparam int M_AW = $clog2(M_DEPTH);
  localparam int SLOT_SHIFT = $clog2(FOLD);
  localparam int SLOT_W = (FOLD > 1) ? SLOT_SHIFT : 1;
  localparam int TILE_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int RA_W = M_AW + TILE_W;  // macro row address: macro address, then tile
  localparam int PAD_W = COLS * M_WIDTH;  // one macro row across the columns
  localparam bit WBUF = FOLD > 1 && !ONE_PORT;

  if (!is_regfile(MACRO)) begin : g_not_regfile
    $fatal(1, "km_ram_1r1w_asap7: the tiling is not on a regfile");
  end

  // Row and fold slot of a word address; a row address keeps every bit of an in-range address.
  function automatic logic [RA_W-1:0] row_of(logic [AW-1:0] addr);
    return RA_W'(addr >> SLOT_SHIFT);
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */  // the slot is the low bits only
  function automatic logic [SLOT_W-1:0] slot_of(logic [AW-1:0] addr);
    return (FOLD > 1) ? SLOT_W'(addr) : '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic [RA_W-1:0] wr_row;
  logic [RA_W-1:0] rd_row;
  logic [SLOT_W-1:0] wr_slot;
  logic [SLOT_W-1:0] rd_slot;
  logic [PAD_W-1:0] user_row_wdata;  // the word in every slot, the mask in its own slot only
  logic [PAD_W-1:0] user_row_wmask;

  // What the macros see: one row write (the user's or the buffer's) and the user's read.
  logic mac_wen;
  logic [RA_W-1:0] mac_wrow;
  logic [PAD_W-1:0] mac_wdata;
  logic [PAD_W-1:0] mac_wmask;

  // Row write buffer state (constant when not folded) and the read-side overlay from it.
  logic buf_valid;
  logic [RA_W-1:0] buf_row;
  logic ovl_hit_q;
  logic [WIDTH-1:0] ovl_data_q;
  logic [WIDTH-1:0] ovl_mask_q;

  logic read_q;
  logic [TILE_W-1:0] read_tile_q;
  logic [SLOT_W-1:0] read_slot_q;
  logic [WIDTH-1:0] rdata_hold_q;
  /* verilator lint_off UNUSEDSIGNAL */  // pad bits of the last column are never read
  logic [PAD_W-1:0] row_rdata[ROWS];
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WIDTH-1:0] macro_word;

  assign wr_row  = row_of(waddr);
  assign rd_row  = row_of(raddr);
  assign wr_slot = slot_of(waddr);
  assign rd_slot = slot_of(raddr);

  always_comb begin
    user_row_wdata = '0;
    user_row_wmask = '0;
    for (int s = 0; s < FOLD; s++) begin
      user_row_wdata[s*WIDTH+:WIDTH] = wdata;
      if (wr_slot == SLOT_W'(s)) user_row_wmask[s*WIDTH+:WIDTH] = wmask;
    end
  end

  if (WBUF) begin : g_wbuf
    // A write to the cycle's read row would put a read and a write of one row on the macro,
    // which the platform does not define: it waits in this one-row buffer instead.
    logic buf_valid_q;
    logic [RA_W-1:0] buf_row_q;
    logic [PAD_W-1:0] buf_data_q;
    logic [PAD_W-1:0] buf_mask_q;
    logic buf_hit;  // the write is to the buffered row: merge, the new mask wins
    logic conflict;  // the write is to the read row: into the buffer
    logic direct;  // the write goes straight to the macro
    logic drain;  // the buffer goes to the macro: write port free, its row not being read
    logic ovl_hit;
    logic [PAD_W-1:0] merged_data;
    logic [PAD_W-1:0] merged_mask;
    logic [WIDTH-1:0] buf_slot_data[FOLD];
    logic [WIDTH-1:0] buf_slot_mask[FOLD];

    assign buf_hit = wen && buf_valid_q && (wr_row == buf_row_q);
    assign conflict = wen && ren && (wr_row == rd_row);
    assign direct = wen && !conflict && !buf_hit;
    // A conflicting write to another row drains the old one: its row is not the read row.
    assign drain = buf_valid_q && !direct && !(ren && (rd_row == buf_row_q));
    assign merged_data = (buf_data_q & ~user_row_wmask) | (user_row_wdata & user_row_wmask);
    assign merged_mask = buf_mask_q | user_row_wmask;

    assign mac_wen = direct || drain;
    assign mac_wrow = direct ? wr_row : buf_row_q;
    assign mac_wdata = direct ? user_row_wdata : (buf_hit ? merged_data : buf_data_q);
    assign mac_wmask = direct ? user_row_wmask : (buf_hit ? merged_mask : buf_mask_q);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        buf_valid_q <= 1'b0;
      end else if (conflict) begin
        buf_valid_q <= 1'b1;
      end else if (drain) begin
        buf_valid_q <= 1'b0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        buf_row_q <= '0;
      end else if (conflict) begin
        buf_row_q <= wr_row;
      end
    end

    // Data and mask, loaded whole whenever the buffer fills; used only while it is valid.
    always_ff @(posedge clk) begin
      if (conflict) begin
        buf_data_q <= buf_hit ? merged_data : user_row_wdata;
        buf_mask_q <= buf_hit ? merged_mask : user_row_wmask;
      end
    end

    // A read of the buffered row takes the buffer as it was before this cycle's write, which
    // keeps the old-word rule; the macro supplies the bits the buffer does not hold.
    for (genvar s = 0; s < FOLD; s++) begin : g_slot
      assign buf_slot_data[s] = buf_data_q[s*WIDTH+:WIDTH];
      assign buf_slot_mask[s] = buf_mask_q[s*WIDTH+:WIDTH];
    end

    assign ovl_hit = ren && buf_valid_q && (rd_row == buf_row_q);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ovl_hit_q <= 1'b0;
      end else begin
        ovl_hit_q <= ovl_hit;
      end
    end

    always_ff @(posedge clk) begin
      if (ovl_hit) begin
        ovl_data_q <= buf_slot_data[rd_slot];
        ovl_mask_q <= buf_slot_mask[rd_slot];
      end
    end

    assign buf_valid = buf_valid_q;
    assign buf_row   = buf_row_q;
  end else begin : g_direct
    // Unfolded (a row is one word) or one port: the user's write goes straight to the macro.
    assign mac_wen    = wen;
    assign mac_wrow   = wr_row;
    assign mac_wdata  = user_row_wdata;
    assign mac_wmask  = user_row_wmask;
    assign buf_valid  = 1'b0;
    assign buf_row    = '0;
    assign ovl_hit_q  = 1'b0;
    assign ovl_data_q = '0;
    assign ovl_mask_q = '0;
  end

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    logic tile_wen;
    logic tile_ren;
    logic [M_AW-1:0] tile_waddr;
    logic [M_AW-1:0] tile_raddr;

    assign tile_wen   = mac_wen && (ROWS == 1 || mac_wrow[RA_W-1:M_AW] == TILE_W'(r));
    assign tile_ren   = ren && (ROWS == 1 || rd_row[RA_W-1:M_AW] == TILE_W'(r));
    assign tile_waddr = mac_wrow[M_AW-1:0];
    assign tile_raddr = rd_row[M_AW-1:0];

    for (genvar c = 0; c < COLS; c++) begin : g_col
      logic [M_WIDTH-1:0] tile_wdata;
      logic [M_WIDTH-1:0] tile_wmask;
      logic [M_WIDTH-1:0] tile_rdata;

      assign tile_wdata = mac_wdata[c*M_WIDTH+:M_WIDTH];
      assign tile_wmask = mac_wmask[c*M_WIDTH+:M_WIDTH];
      assign row_rdata[r][c*M_WIDTH+:M_WIDTH] = tile_rdata;

      // Both ports on the one core clock; the bit mask writes only the slot.
      case (MACRO)
        FAKEREGFILE_32X46: begin : g_m
          fakeregfile_32x46 u_macro (
              .wclk     (clk),
              .wen_in   (tile_wen),
              .waddr_in (tile_waddr),
              .wdata_in (tile_wdata),
              .wmask_in (tile_wmask),
              .rclk     (clk),
              .ren_in   (tile_ren),
              .raddr_in (tile_raddr),
              .rdata_out(tile_rdata)
          );
        end
        FAKEREGFILE_64X64: begin : g_m
          fakeregfile_64x64 u_macro (
              .wclk     (clk),
              .wen_in   (tile_wen),
              .waddr_in (tile_waddr),
              .wdata_in (tile_wdata),
              .wmask_in (tile_wmask),
              .rclk     (clk),
              .ren_in   (tile_ren),
              .raddr_in (tile_raddr),
              .rdata_out(tile_rdata)
          );
        end
        FAKEREGFILE_128X64: begin : g_m
          fakeregfile_128x64 u_macro (
              .wclk     (clk),
              .wen_in   (tile_wen),
              .waddr_in (tile_waddr),
              .wdata_in (tile_wdata),
              .wmask_in (tile_wmask),
              .rclk     (clk),
              .ren_in   (tile_ren),
              .raddr_in (tile_raddr),
              .rdata_out(tile_rdata)
          );
        end
        default:  // not reached: g_not_regfile stops elaboration
        ;
      endcase
    end
  end

  // Read select: reset, so that rdata comes from the hold register, never from an undefined
  // macro row, until the first read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= 1'b0;
    end else begin
      read_q <= ren;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_tile_q <= '0;
      read_slot_q <= '0;
    end else if (ren) begin
      read_tile_q <= (ROWS > 1) ? rd_row[RA_W-1:M_AW] : '0;
      read_slot_q <= rd_slot;
    end
  end

  if (FOLD > 1) begin : g_fold_mux
    logic [WIDTH-1:0] slot_rdata[FOLD];
    for (genvar s = 0; s < FOLD; s++) begin : g_slot
      assign slot_rdata[s] = row_rdata[read_tile_q][s*WIDTH+:WIDTH];
    end
    assign macro_word = slot_rdata[read_slot_q];
  end else begin : g_no_fold
    assign macro_word = row_rdata[read_tile_q][WIDTH-1:0];
  end

  // Keep the last read word: the macro output is not defined on idle cycles. Data only, not
  // reset: before the first read rdata is undefined, as in the flop model.
  always_ff @(posedge clk) begin
    if (read_q) begin
      rdata_hold_q <= rdata;
    end
  end

  always_comb begin
    if (!read_q) begin
      rdata = rdata_hold_q;
    end else if (ovl_hit_q) begin
      rdata = (macro_word & ~ovl_mask_q) | (ovl_data_q & ovl_mask_q);
    end else begin
      rdata = macro_word;
    end
  end

endmodule
`endif
