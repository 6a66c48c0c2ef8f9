// Bitwise CRC-32 of the link frames, from the standard polynomial

package ngp_crc32_reference_pkg;

  localparam int COLUMN_BITS = 512;

  // The standard CRC-32 polynomial, taken bit-reversed for the reflected
  // order in which zlib feeds bit 0 of byte 0 first
  localparam logic [31:0] POLY_NORMAL = 32'h04C1_1DB7;
  localparam logic [31:0] INIT = 32'hFFFF_FFFF;

  function automatic logic [31:0] reflected_poly();
    logic [31:0] poly;
    for (int index = 0; index < 32; index++) begin
      poly[index] = POLY_NORMAL[31-index];
    end
    return poly;
  endfunction

  localparam logic [31:0] POLY = reflected_poly();

  // One bit at a time over the first BITS bits of a column
  function automatic logic [31:0] crc_bits(logic [31:0] state, logic [COLUMN_BITS-1:0] data, int bits);
    logic [31:0] result;
    logic        feedback;
    result = state;
    for (int index = 0; index < bits; index++) begin
      feedback = result[0] ^ data[index];
      result   = result >> 1;
      if (feedback) begin
        result ^= POLY;
      end
    end
    return result;
  endfunction

  // The loop is linear in register and data, so a column's step is the XOR
  // of the images of its set bits. Row j of a mask holds the bits that reach
  // register bit j, found by running the loop on each bit alone.
  typedef logic [31:0][COLUMN_BITS-1:0] data_masks_t;
  typedef logic [31:0][31:0] state_masks_t;

  function automatic data_masks_t data_masks();
    data_masks_t      masks;
    logic [31:0]      image;
    for (int index = 0; index < COLUMN_BITS; index++) begin
      image = crc_bits('0, COLUMN_BITS'(1) << index, COLUMN_BITS);
      for (int row = 0; row < 32; row++) begin
        masks[row][index] = image[row];
      end
    end
    return masks;
  endfunction

  function automatic state_masks_t state_masks();
    state_masks_t masks;
    logic [31:0]  image;
    for (int index = 0; index < 32; index++) begin
      image = crc_bits(32'(1) << index, '0, COLUMN_BITS);
      for (int row = 0; row < 32; row++) begin
        masks[row][index] = image[row];
      end
    end
    return masks;
  endfunction

  localparam data_masks_t DATA_MASKS = data_masks();
  localparam state_masks_t STATE_MASKS = state_masks();
  localparam logic [31:0] INIT_STEPPED = crc_bits(INIT, '0, COLUMN_BITS);

  function automatic logic [31:0] column_term(logic [COLUMN_BITS-1:0] data);
    logic [31:0] term;
    for (int row = 0; row < 32; row++) begin
      term[row] = ^(data & DATA_MASKS[row]);
    end
    return term;
  endfunction

  function automatic logic [31:0] state_step(logic [31:0] state);
    logic [31:0] result;
    for (int row = 0; row < 32; row++) begin
      result[row] = ^(state & STATE_MASKS[row]);
    end
    return result;
  endfunction

endpackage
