// Lane aligner: bit slip, marker lock and codeword framing
module gfl_align (
    clk,
    rst_n,
    cfg_lane_rst,
    cfg_marker_ivl,
    cfg_lock_good,
    cfg_loss_bad,
    cfg_loss_uncorr,
    cfg_nobeat_timeout,
    pma_rx_valid,
    pma_rx_data,
    dec_cw_done,
    dec_cw_uncorr,
    dec_cw_count,
    al_valid,
    al_start,
    al_data,
    al_locked,
    al_ev_lock_loss
);

  `include "gfl_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire cfg_lane_rst;
  input wire [12-1:0] cfg_marker_ivl;
  input wire [4-1:0] cfg_lock_good;
  input wire [4-1:0] cfg_loss_bad;
  input wire [8-1:0] cfg_loss_uncorr;
  input wire [GFL_TIMER_W-1:0] cfg_nobeat_timeout;
  input wire pma_rx_valid;
  input wire [GFL_BEAT_W-1:0] pma_rx_data;
  input wire dec_cw_done;
  input wire dec_cw_uncorr;
  input wire [GFL_LF_COUNT_W-1:0] dec_cw_count;
  output wire al_valid;
  output wire al_start;
  output wire [GFL_BEAT_W-1:0] al_data;
  output wire al_locked;
  output wire al_ev_lock_loss;

  assign al_valid = 0;
  assign al_start = 0;
  assign al_data = 0;
  assign al_locked = 0;
  assign al_ev_lock_loss = 0;

endmodule
