// Register file, APB slave and interrupts
module gfl_regs #(
    parameter integer NUM_LANES = 8
) (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    prdata,
    pready,
    pslverr,
    irq,
    cfg_lane_tx_en,
    cfg_lane_data_en,
    cfg_lane_rate,
    cfg_lane_rst,
    cfg_link_rst,
    cfg_window,
    cfg_marker_ivl,
    cfg_lock_good,
    cfg_loss_bad,
    cfg_loss_uncorr,
    cfg_nobeat_timeout,
    cfg_nak_period,
    cfg_holdoff_period,
    cfg_ack_timeout,
    cfg_status_period,
    cfg_init_period,
    cfg_linkdown_timeout,
    cfg_init_guard,
    cfg_health_window,
    cfg_health_uncorr,
    sts_lane_locked,
    sts_lane_healthy,
    sts_lane_id,
    sts_link_state,
    sts_epoch,
    sts_peer_epoch,
    sts_peer_epoch_valid,
    sts_far_locked,
    sts_far_healthy,
    ev_lane_cw,
    ev_lane_uncorr,
    ev_lane_corr_count,
    ev_lane_lock_loss,
    ev_link_up,
    ev_link_down,
    ev_reinit,
    ev_tx_flits,
    ev_replay_flits,
    ev_nak_tx,
    ev_goback,
    ev_ack_timeout,
    ev_ack_err,
    ev_nak_rx,
    ev_crc_err,
    ev_stale,
    ev_not_up_drop,
    ev_lost,
    ev_rx_flits,
    ev_dup,
    ev_seq_err
);

  `include "gfl_defs.vh"
  `include "gfl_regs.vh"

  input wire clk;
  input wire rst_n;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [12-1:0] paddr;
  input wire [32-1:0] pwdata;
  output wire [32-1:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire irq;
  output wire [NUM_LANES-1:0] cfg_lane_tx_en;
  output wire [NUM_LANES-1:0] cfg_lane_data_en;
  output wire [NUM_LANES-1:0] cfg_lane_rate;
  output wire [NUM_LANES-1:0] cfg_lane_rst;
  output wire cfg_link_rst;
  output wire [GFL_WINDOW_W-1:0] cfg_window;
  output wire [12-1:0] cfg_marker_ivl;
  output wire [4-1:0] cfg_lock_good;
  output wire [4-1:0] cfg_loss_bad;
  output wire [8-1:0] cfg_loss_uncorr;
  output wire [GFL_TIMER_W-1:0] cfg_nobeat_timeout;
  output wire [GFL_TIMER_W-1:0] cfg_nak_period;
  output wire [GFL_TIMER_W-1:0] cfg_holdoff_period;
  output wire [GFL_TIMER_W-1:0] cfg_ack_timeout;
  output wire [GFL_TIMER_W-1:0] cfg_status_period;
  output wire [GFL_TIMER_W-1:0] cfg_init_period;
  output wire [GFL_TIMER_W-1:0] cfg_linkdown_timeout;
  output wire [GFL_TIMER_W-1:0] cfg_init_guard;
  output wire [12-1:0] cfg_health_window;
  output wire [8-1:0] cfg_health_uncorr;
  input wire [NUM_LANES-1:0] sts_lane_locked;
  input wire [NUM_LANES-1:0] sts_lane_healthy;
  input wire [NUM_LANES*GFL_LANE_W-1:0] sts_lane_id;
  input wire [2-1:0] sts_link_state;
  input wire [GFL_EPOCH_W-1:0] sts_epoch;
  input wire [GFL_EPOCH_W-1:0] sts_peer_epoch;
  input wire sts_peer_epoch_valid;
  input wire [GFL_STATUS_MASK_W-1:0] sts_far_locked;
  input wire [GFL_STATUS_MASK_W-1:0] sts_far_healthy;
  input wire [NUM_LANES-1:0] ev_lane_cw;
  input wire [NUM_LANES-1:0] ev_lane_uncorr;
  input wire [NUM_LANES*5-1:0] ev_lane_corr_count;
  input wire [NUM_LANES-1:0] ev_lane_lock_loss;
  input wire ev_link_up;
  input wire ev_link_down;
  input wire ev_reinit;
  input wire [2-1:0] ev_tx_flits;
  input wire [2-1:0] ev_replay_flits;
  input wire ev_nak_tx;
  input wire ev_goback;
  input wire ev_ack_timeout;
  input wire ev_ack_err;
  input wire ev_nak_rx;
  input wire [2-1:0] ev_crc_err;
  input wire [2-1:0] ev_stale;
  input wire [2-1:0] ev_not_up_drop;
  input wire [11-1:0] ev_lost;
  input wire [2-1:0] ev_rx_flits;
  input wire [2-1:0] ev_dup;
  input wire [2-1:0] ev_seq_err;

  assign prdata = 0;
  assign pready = 0;
  assign pslverr = 0;
  assign irq = 0;
  assign cfg_lane_tx_en = 0;
  assign cfg_lane_data_en = 0;
  assign cfg_lane_rate = 0;
  assign cfg_lane_rst = 0;
  assign cfg_link_rst = 0;
  assign cfg_window = 0;
  assign cfg_marker_ivl = 0;
  assign cfg_lock_good = 0;
  assign cfg_loss_bad = 0;
  assign cfg_loss_uncorr = 0;
  assign cfg_nobeat_timeout = 0;
  assign cfg_nak_period = 0;
  assign cfg_holdoff_period = 0;
  assign cfg_ack_timeout = 0;
  assign cfg_status_period = 0;
  assign cfg_init_period = 0;
  assign cfg_linkdown_timeout = 0;
  assign cfg_init_guard = 0;
  assign cfg_health_window = 0;
  assign cfg_health_uncorr = 0;

endmodule
