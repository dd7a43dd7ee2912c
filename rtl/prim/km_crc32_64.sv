// CRC-32 (IEEE 802.3) next state over up to 8 bytes, lanes enabled from lane 0 upward.
module km_crc32_64 (
    input  logic [31:0] crc_i,   // reflected (poly 32'hEDB88320, LSB first), start 32'hFFFFFFFF
    input  logic [63:0] data_i,  // byte 0 in [7:0] first on the wire
    input  logic [ 7:0] be_i,    // byte enables, contiguous from lane 0
    output logic [31:0] crc_o    // zlib crc32 = ~crc_o; FCS on the wire = ~crc_o, bits [7:0] first
);

  localparam int CRC_W = 32;
  localparam int NUM_LANES = 8;
  localparam int DATA_W = 8 * NUM_LANES;
  localparam int CRC_LANES = CRC_W / 8;
  localparam int SHIFT_W = $clog2(NUM_LANES);
  localparam logic [CRC_W-1:0] POLY = 32'hEDB8_8320;

  typedef logic [CRC_W-1:0] crc_t;
  typedef logic [DATA_W-1:0] data_t;
  typedef logic [$clog2(CRC_W)-1:0] crc_bit_t;

  // Bit-serial reference step; only called on constants to build the masks below.
  function automatic crc_t crc_serial(crc_t crc, data_t data, int num_bytes);
    crc_t c = crc;
    for (int b = 0; b < 8 * num_bytes; b++) begin
      c = (c >> 1) ^ ({CRC_W{c[0] ^ data[b]}} & POLY);
    end
    return c;
  endfunction

  // The update from state 0 is linear over GF(2): output bit j after eight bytes is the XOR of
  // the data bits whose single-bit response has bit j set.
  function automatic data_t data_mask(crc_bit_t j);
    data_t mask = '0;
    for (int k = 0; k < DATA_W; k++) begin
      crc_t r = crc_serial('0, data_t'(1) << k, NUM_LANES);
      mask[k] = r[j];
    end
    return mask;
  endfunction

  // As in the table-driven CRC, the state folds onto the first four data bytes, and what is not
  // yet shifted out (fewer than four bytes) passes on as crc >> 8n. From state 0, leading zero
  // bytes leave the state 0, so n bytes moved up to end at lane 7 give the n-byte update: one
  // eight-byte XOR tree serves every byte count.
  logic  [SHIFT_W-1:0] pad_lanes;  // 8 - n, the lanes above the top enabled one
  data_t               fold;
  data_t               aligned;
  crc_t                tree;
  crc_t                carry;

  always_comb begin
    pad_lanes = '0;
    for (int n = 0; n < NUM_LANES; n++) begin
      pad_lanes = pad_lanes + SHIFT_W'(!be_i[n]);
    end
  end

  assign fold    = data_i ^ data_t'(crc_i);
  assign aligned = fold << (8 * pad_lanes);

  for (genvar j = 0; j < CRC_W; j++) begin : g_bit
    localparam data_t DATA_MASK = data_mask(crc_bit_t'(j));
    assign tree[j] = ^(aligned & DATA_MASK);
  end

  always_comb begin
    carry = '0;
    for (int n = 0; n < CRC_LANES - 1; n++) begin
      carry |= {CRC_W{be_i[n] & ~be_i[n+1]}} & (crc_i >> (8 * (n + 1)));
    end
  end

  assign crc_o = be_i[0] ? (tree ^ carry) : crc_i;

endmodule
