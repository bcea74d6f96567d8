// Flit CRC-32 over header and payload, combinational
module gfl_crc32 (
    data,
    crc
);

  `include "gfl_defs.vh"
  `include "gfl_crc_tables.vh"

  input wire [GFL_CRC_DATA_W-1:0] data;  // flit bits 991:0
  output wire [GFL_CRC_W-1:0] crc;  // flit bits 1023:992

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < GFL_CRC_W; bit_index = bit_index + 1) begin : g_bit
      assign crc[bit_index] = GFL_CRC_ZERO[bit_index] ^
          (^(data & GFL_CRC_MASKS[bit_index*GFL_CRC_DATA_W+:GFL_CRC_DATA_W]));
    end
  endgenerate

endmodule
