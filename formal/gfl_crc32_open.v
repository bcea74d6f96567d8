// CRC-32 stand-in for proofs that never look at the CRC field
module gfl_crc32 (
    data,
    crc
);

  `include "gfl_defs.vh"

  input wire [GFL_CRC_DATA_W-1:0] data;
  output wire [GFL_CRC_W-1:0] crc;

  assign crc = {GFL_CRC_W{1'b0}};

endmodule
