// Lane RS(544,514) decoder
module gfl_rs_dec (
    clk,
    rst_n,
    cfg_lane_rst,
    al_valid,
    al_start,
    al_data,
    dec_valid,
    dec_data,
    dec_first,
    dec_last,
    dec_clean,
    dec_uncorr,
    dec_corr_count,
    dec_lane_field
);

  `include "gfl_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire cfg_lane_rst;
  input wire al_valid;
  input wire al_start;
  input wire [GFL_BEAT_W-1:0] al_data;
  output wire dec_valid;
  output wire [GFL_BEAT_W-1:0] dec_data;
  output wire dec_first;
  output wire dec_last;
  output wire dec_clean;
  output wire dec_uncorr;
  output wire [5-1:0] dec_corr_count;
  output wire [GFL_LF_W-1:0] dec_lane_field;

  assign dec_valid = 0;
  assign dec_data = 0;
  assign dec_first = 0;
  assign dec_last = 0;
  assign dec_clean = 0;
  assign dec_uncorr = 0;
  assign dec_corr_count = 0;
  assign dec_lane_field = 0;

endmodule
