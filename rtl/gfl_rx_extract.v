// RX flit extractor: merge, CRC check, classification and loss detection
module gfl_rx_extract #(
    parameter integer NUM_LANES = 8
) (
    clk,
    rst_n,
    lc_flush,
    lc_link_up,
    lc_peer_epoch,
    lc_peer_epoch_valid,
    cfg_lane_rst,
    cfg_nak_period,
    cfg_health_window,
    cfg_health_uncorr,
    al_locked,
    dec_valid,
    dec_data,
    dec_first,
    dec_last,
    dec_clean,
    dec_uncorr,
    dec_lane_field,
    ex_rs_wr_valid,
    ex_rs_wr_seq,
    ex_rs_wr_payload,
    rs_expected,
    rs_entered,
    ex_peer_ack_valid,
    ex_peer_ack,
    ex_nak_rx_valid,
    ex_nak_rx_base,
    ex_nak_rx_map,
    ex_nak_req_valid,
    sp_nak_req_ready,
    ex_nak_req_base,
    ex_nak_req_map,
    ex_far_locked,
    ex_far_healthy,
    ex_local_locked,
    ex_local_healthy,
    ex_lane_healthy,
    ex_lane_id,
    ex_init_rx_valid,
    ex_init_rx_epoch,
    ex_init_rx_echo_valid,
    ex_init_rx_echo_epoch,
    ex_init_rx_sender_up,
    ex_ev_crc_err,
    ex_ev_stale,
    ex_ev_not_up_drop,
    ex_ev_nak_rx,
    ex_ev_lost
);

  `include "gfl_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire lc_flush;
  input wire lc_link_up;
  input wire [GFL_EPOCH_W-1:0] lc_peer_epoch;
  input wire lc_peer_epoch_valid;
  input wire [NUM_LANES-1:0] cfg_lane_rst;
  input wire [GFL_TIMER_W-1:0] cfg_nak_period;
  input wire [12-1:0] cfg_health_window;
  input wire [8-1:0] cfg_health_uncorr;
  input wire [NUM_LANES-1:0] al_locked;
  input wire [NUM_LANES-1:0] dec_valid;
  input wire [NUM_LANES*GFL_BEAT_W-1:0] dec_data;
  input wire [NUM_LANES-1:0] dec_first;
  input wire [NUM_LANES-1:0] dec_last;
  input wire [NUM_LANES-1:0] dec_clean;
  input wire [NUM_LANES-1:0] dec_uncorr;
  input wire [NUM_LANES*GFL_LF_W-1:0] dec_lane_field;
  output wire [2-1:0] ex_rs_wr_valid;
  output wire [2*GFL_SEQ_W-1:0] ex_rs_wr_seq;
  output wire [2*GFL_PAYLOAD_W-1:0] ex_rs_wr_payload;
  input wire [GFL_SEQ_W-1:0] rs_expected;
  input wire [GFL_WINDOW_MAX-1:0] rs_entered;
  output wire [2-1:0] ex_peer_ack_valid;
  output wire [2*GFL_SEQ_W-1:0] ex_peer_ack;
  output wire ex_nak_rx_valid;
  output wire [GFL_SEQ_W-1:0] ex_nak_rx_base;
  output wire [GFL_NAK_MAP_W-1:0] ex_nak_rx_map;
  output wire ex_nak_req_valid;
  input wire sp_nak_req_ready;
  output wire [GFL_SEQ_W-1:0] ex_nak_req_base;
  output wire [GFL_NAK_MAP_W-1:0] ex_nak_req_map;
  output wire [GFL_STATUS_MASK_W-1:0] ex_far_locked;
  output wire [GFL_STATUS_MASK_W-1:0] ex_far_healthy;
  output wire [GFL_STATUS_MASK_W-1:0] ex_local_locked;
  output wire [GFL_STATUS_MASK_W-1:0] ex_local_healthy;
  output wire [NUM_LANES-1:0] ex_lane_healthy;
  output wire [NUM_LANES*GFL_LANE_W-1:0] ex_lane_id;
  output wire ex_init_rx_valid;
  output wire [GFL_EPOCH_W-1:0] ex_init_rx_epoch;
  output wire ex_init_rx_echo_valid;
  output wire [GFL_EPOCH_W-1:0] ex_init_rx_echo_epoch;
  output wire ex_init_rx_sender_up;
  output wire [2-1:0] ex_ev_crc_err;
  output wire [2-1:0] ex_ev_stale;
  output wire [2-1:0] ex_ev_not_up_drop;
  output wire ex_ev_nak_rx;
  output wire [11-1:0] ex_ev_lost;

  assign ex_rs_wr_valid = 0;
  assign ex_rs_wr_seq = 0;
  assign ex_rs_wr_payload = 0;
  assign ex_peer_ack_valid = 0;
  assign ex_peer_ack = 0;
  assign ex_nak_rx_valid = 0;
  assign ex_nak_rx_base = 0;
  assign ex_nak_rx_map = 0;
  assign ex_nak_req_valid = 0;
  assign ex_nak_req_base = 0;
  assign ex_nak_req_map = 0;
  assign ex_far_locked = 0;
  assign ex_far_healthy = 0;
  assign ex_local_locked = 0;
  assign ex_local_healthy = 0;
  assign ex_lane_healthy = 0;
  assign ex_lane_id = 0;
  assign ex_init_rx_valid = 0;
  assign ex_init_rx_epoch = 0;
  assign ex_init_rx_echo_valid = 0;
  assign ex_init_rx_echo_epoch = 0;
  assign ex_init_rx_sender_up = 0;
  assign ex_ev_crc_err = 0;
  assign ex_ev_stale = 0;
  assign ex_ev_not_up_drop = 0;
  assign ex_ev_nak_rx = 0;
  assign ex_ev_lost = 0;

endmodule
