// TX sprayer: sequence numbers, CRC, lane dispatch and slot stages
module gfl_spray #(
    parameter integer NUM_LANES = 8
) (
    clk,
    rst_n,
    lc_flush,
    lc_link_up,
    lc_epoch,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tdata,
    s_axis_tuser,
    cfg_lane_tx_en,
    cfg_lane_data_en,
    cfg_lane_rate,
    cfg_lane_rst,
    cfg_window,
    ex_far_locked,
    ex_far_healthy,
    sp_rb_wr_valid,
    sp_rb_wr_seq,
    sp_rb_wr_flit,
    sp_next_seq,
    rb_oldest,
    rb_rp_valid,
    sp_rb_rp_ready,
    rb_rp_seq,
    rb_rp_flit,
    rs_delivered_ack,
    ex_nak_req_valid,
    sp_nak_req_ready,
    ex_nak_req_base,
    ex_nak_req_map,
    lc_status_send,
    ex_local_locked,
    ex_local_healthy,
    lc_init_send,
    lc_init_echo_valid,
    lc_init_echo_epoch,
    lc_init_sender_up,
    enc_slot_req,
    sp_slot_valid,
    sp_slot_flit,
    sp_ev_tx_flits,
    sp_ev_replay_flits,
    sp_ev_nak_tx
);

  `include "gfl_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire lc_flush;
  input wire lc_link_up;
  input wire [GFL_EPOCH_W-1:0] lc_epoch;
  input wire s_axis_tvalid;
  output wire s_axis_tready;
  input wire [GFL_CLIENT_W-1:0] s_axis_tdata;
  input wire [GFL_SLOTS-1:0] s_axis_tuser;
  input wire [NUM_LANES-1:0] cfg_lane_tx_en;
  input wire [NUM_LANES-1:0] cfg_lane_data_en;
  input wire [NUM_LANES-1:0] cfg_lane_rate;
  input wire [NUM_LANES-1:0] cfg_lane_rst;
  input wire [GFL_WINDOW_W-1:0] cfg_window;
  input wire [GFL_STATUS_MASK_W-1:0] ex_far_locked;
  input wire [GFL_STATUS_MASK_W-1:0] ex_far_healthy;
  output wire [2-1:0] sp_rb_wr_valid;
  output wire [2*GFL_SEQ_W-1:0] sp_rb_wr_seq;
  output wire [2*GFL_FLIT_W-1:0] sp_rb_wr_flit;
  output wire [GFL_SEQ_W-1:0] sp_next_seq;
  input wire [GFL_SEQ_W-1:0] rb_oldest;
  input wire [2-1:0] rb_rp_valid;
  output wire [2-1:0] sp_rb_rp_ready;
  input wire [2*GFL_SEQ_W-1:0] rb_rp_seq;
  input wire [2*GFL_FLIT_W-1:0] rb_rp_flit;
  input wire [GFL_SEQ_W-1:0] rs_delivered_ack;
  input wire ex_nak_req_valid;
  output wire sp_nak_req_ready;
  input wire [GFL_SEQ_W-1:0] ex_nak_req_base;
  input wire [GFL_NAK_MAP_W-1:0] ex_nak_req_map;
  input wire lc_status_send;
  input wire [GFL_STATUS_MASK_W-1:0] ex_local_locked;
  input wire [GFL_STATUS_MASK_W-1:0] ex_local_healthy;
  input wire lc_init_send;
  input wire lc_init_echo_valid;
  input wire [GFL_EPOCH_W-1:0] lc_init_echo_epoch;
  input wire lc_init_sender_up;
  input wire [NUM_LANES-1:0] enc_slot_req;
  output wire [NUM_LANES-1:0] sp_slot_valid;
  output wire [NUM_LANES*GFL_FLIT_W-1:0] sp_slot_flit;
  output wire [2-1:0] sp_ev_tx_flits;
  output wire [2-1:0] sp_ev_replay_flits;
  output wire sp_ev_nak_tx;

  assign s_axis_tready = 0;
  assign sp_rb_wr_valid = 0;
  assign sp_rb_wr_seq = 0;
  assign sp_rb_wr_flit = 0;
  assign sp_next_seq = 0;
  assign sp_rb_rp_ready = 0;
  assign sp_nak_req_ready = 0;
  assign sp_slot_valid = 0;
  assign sp_slot_flit = 0;
  assign sp_ev_tx_flits = 0;
  assign sp_ev_replay_flits = 0;
  assign sp_ev_nak_tx = 0;

endmodule
