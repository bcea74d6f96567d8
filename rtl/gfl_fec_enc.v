// Lane framer and systematic RS(544,514) encoder
module gfl_fec_enc #(
    parameter integer LANE_ID = 0
) (
    clk,
    rst_n,
    cfg_lane_rst,
    cfg_lane_tx_en,
    cfg_marker_ivl,
    enc_slot_req,
    sp_slot_valid,
    sp_slot_flit,
    pma_tx_strobe,
    pma_tx_data
);

  `include "gfl_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire cfg_lane_rst;
  input wire cfg_lane_tx_en;
  input wire [12-1:0] cfg_marker_ivl;
  output wire enc_slot_req;
  input wire sp_slot_valid;
  input wire [GFL_FLIT_W-1:0] sp_slot_flit;
  input wire pma_tx_strobe;
  output wire [GFL_BEAT_W-1:0] pma_tx_data;

  assign enc_slot_req = 0;
  assign pma_tx_data  = 0;

endmodule
