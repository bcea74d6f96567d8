// Link state, INIT handshake and control flit scheduling
module gfl_link_ctrl (
    clk,
    rst_n,
    cfg_link_rst,
    cfg_init_period,
    cfg_status_period,
    cfg_linkdown_timeout,
    cfg_init_guard,
    al_any_locked,
    ex_local_locked,
    ex_init_rx_valid,
    ex_init_rx_epoch,
    ex_init_rx_echo_valid,
    ex_init_rx_echo_epoch,
    ex_init_rx_sender_up,
    lc_link_up,
    lc_link_state,
    lc_flush,
    lc_epoch,
    lc_peer_epoch,
    lc_peer_epoch_valid,
    lc_init_send,
    lc_init_echo_valid,
    lc_init_echo_epoch,
    lc_init_sender_up,
    lc_status_send,
    lc_ev_link_up,
    lc_ev_link_down,
    lc_ev_reinit
);

  `include "gfl_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire cfg_link_rst;
  input wire [GFL_TIMER_W-1:0] cfg_init_period;
  input wire [GFL_TIMER_W-1:0] cfg_status_period;
  input wire [GFL_TIMER_W-1:0] cfg_linkdown_timeout;
  input wire [GFL_TIMER_W-1:0] cfg_init_guard;
  input wire al_any_locked;
  input wire [GFL_STATUS_MASK_W-1:0] ex_local_locked;
  input wire ex_init_rx_valid;
  input wire [GFL_EPOCH_W-1:0] ex_init_rx_epoch;
  input wire ex_init_rx_echo_valid;
  input wire [GFL_EPOCH_W-1:0] ex_init_rx_echo_epoch;
  input wire ex_init_rx_sender_up;
  output wire lc_link_up;
  output wire [2-1:0] lc_link_state;
  output wire lc_flush;
  output wire [GFL_EPOCH_W-1:0] lc_epoch;
  output wire [GFL_EPOCH_W-1:0] lc_peer_epoch;
  output wire lc_peer_epoch_valid;
  output wire lc_init_send;
  output wire lc_init_echo_valid;
  output wire [GFL_EPOCH_W-1:0] lc_init_echo_epoch;
  output wire lc_init_sender_up;
  output wire lc_status_send;
  output wire lc_ev_link_up;
  output wire lc_ev_link_down;
  output wire lc_ev_reinit;

  assign lc_link_up = 0;
  assign lc_link_state = 0;
  assign lc_flush = 0;
  assign lc_epoch = 0;
  assign lc_peer_epoch = 0;
  assign lc_peer_epoch_valid = 0;
  assign lc_init_send = 0;
  assign lc_init_echo_valid = 0;
  assign lc_init_echo_epoch = 0;
  assign lc_init_sender_up = 0;
  assign lc_status_send = 0;
  assign lc_ev_link_up = 0;
  assign lc_ev_link_down = 0;
  assign lc_ev_reinit = 0;

endmodule
