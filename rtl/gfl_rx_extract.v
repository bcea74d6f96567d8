// RX flit extractor: merge, CRC check, classification and loss detection
// Waiver: dec_clean is not used, because every flit of a codeword not flagged uncorrectable is released at assembly.
// verilog_format: off
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-port"
// verilog_format: on
module gfl_rx_extract #(
    parameter integer NUM_LANES = 8
) (
    clk,
    rst_n,
    lc_flush,
    lc_link_up,
    lc_peer_epoch,
    lc_peer_epoch_valid,
    lc_lanes_idle,
    cfg_lane_rst,
    cfg_nak_period,
    cfg_health_window,
    cfg_health_uncorr,
    cfg_health_corr,
    cfg_health_clean,
    al_locked,
    al_ev_lock_loss,
    al_cw_stale,
    al_cw_kept,
    dec_valid,
    dec_data,
    dec_first,
    dec_last,
    dec_clean,
    dec_uncorr,
    dec_corr_count,
    dec_lane_field,
    ex_rs_wr_valid,
    ex_rs_wr_seq,
    ex_rs_wr_payload,
    rs_expected,
    rs_entered,
    ex_peer_ack_valid,
    ex_peer_ack,
    ex_peer_ack_strict,
    ex_nak_rx_valid,
    ex_nak_rx_base,
    ex_nak_rx_map,
    ex_nak_req_valid,
    sp_nak_req_ready,
    ex_nak_req_base,
    ex_nak_req_map,
    ex_far_locked,
    ex_far_healthy,
    ex_far_last,
    ex_local_locked,
    ex_local_healthy,
    ex_local_last,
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
  input wire lc_lanes_idle;
  input wire [NUM_LANES-1:0] cfg_lane_rst;
  input wire [GFL_TIMER_W-1:0] cfg_nak_period;
  input wire [GFL_HEALTH_WINDOW_W-1:0] cfg_health_window;
  input wire [GFL_HEALTH_UNCORR_W-1:0] cfg_health_uncorr;
  input wire [GFL_HEALTH_CORR_W-1:0] cfg_health_corr;
  input wire [GFL_HEALTH_CLEAN_W-1:0] cfg_health_clean;
  input wire [NUM_LANES-1:0] al_locked;
  input wire [NUM_LANES-1:0] al_ev_lock_loss;
  input wire [NUM_LANES-1:0] al_cw_stale;
  input wire [NUM_LANES-1:0] al_cw_kept;
  input wire [NUM_LANES-1:0] dec_valid;
  input wire [NUM_LANES*GFL_BEAT_W-1:0] dec_data;
  input wire [NUM_LANES-1:0] dec_first;
  input wire [NUM_LANES-1:0] dec_last;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [NUM_LANES-1:0] dec_clean;  // see the waiver at the top
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [NUM_LANES-1:0] dec_uncorr;
  input wire [NUM_LANES*GFL_CORR_COUNT_W-1:0] dec_corr_count;
  input wire [NUM_LANES*GFL_LF_W-1:0] dec_lane_field;
  output wire [2-1:0] ex_rs_wr_valid;
  output wire [2*GFL_SEQ_W-1:0] ex_rs_wr_seq;
  output wire [2*GFL_PAYLOAD_W-1:0] ex_rs_wr_payload;
  input wire [GFL_SEQ_W-1:0] rs_expected;
  input wire [GFL_WINDOW_MAX-1:0] rs_entered;
  output wire [2-1:0] ex_peer_ack_valid;
  output wire [2*GFL_SEQ_W-1:0] ex_peer_ack;
  output wire [2-1:0] ex_peer_ack_strict;
  output wire ex_nak_rx_valid;
  output wire [GFL_SEQ_W-1:0] ex_nak_rx_base;
  output wire [GFL_NAK_MAP_W-1:0] ex_nak_rx_map;
  output wire ex_nak_req_valid;
  input wire sp_nak_req_ready;
  output wire [GFL_SEQ_W-1:0] ex_nak_req_base;
  output wire [GFL_NAK_MAP_W-1:0] ex_nak_req_map;
  output wire [GFL_STATUS_MASK_W-1:0] ex_far_locked;
  output wire [GFL_STATUS_MASK_W-1:0] ex_far_healthy;
  output wire [GFL_STATUS_LASTS_W-1:0] ex_far_last;
  output wire [GFL_STATUS_MASK_W-1:0] ex_local_locked;
  output wire [GFL_STATUS_MASK_W-1:0] ex_local_healthy;
  output wire [GFL_STATUS_LASTS_W-1:0] ex_local_last;
  output wire [NUM_LANES-1:0] ex_lane_healthy;
  output wire [NUM_LANES*GFL_LANE_W-1:0] ex_lane_id;
  output wire ex_init_rx_valid;
  output wire [GFL_EPOCH_W-1:0] ex_init_rx_epoch;
  output wire ex_init_rx_echo_valid;
  output wire [GFL_EPOCH_W-1:0] ex_init_rx_echo_epoch;
  output wire ex_init_rx_sender_up;
  output wire [GFL_EVENT_COUNT_W-1:0] ex_ev_crc_err;
  output wire [GFL_EVENT_COUNT_W-1:0] ex_ev_stale;
  output wire [GFL_EVENT_COUNT_W-1:0] ex_ev_not_up_drop;
  output wire ex_ev_nak_rx;
  output wire [GFL_LOST_INC_W-1:0] ex_ev_lost;

  localparam integer NL = NUM_LANES;
  localparam integer SLOT_W = 3;

  // LANE ASSEMBLY AND QUEUES
  wire [NL-1:0] lane_pop;
  wire [NL-1:0] lane_head_valid;
  wire [NL*GFL_FLIT_W-1:0] lane_head_flit;
  wire [NL*SLOT_W-1:0] lane_head_slot;

  genvar lane;
  generate
    for (lane = 0; lane < NL; lane = lane + 1) begin : g_lane
      gfl_rx_lane u_lane (
          .clk         (clk),
          .rst_n       (rst_n),
          .cfg_lane_rst(cfg_lane_rst[lane]),
          .dec_valid   (dec_valid[lane]),
          .dec_data    (dec_data[lane*GFL_BEAT_W+:GFL_BEAT_W]),
          .dec_first   (dec_first[lane]),
          .dec_last    (dec_last[lane]),
          .dec_uncorr  (dec_uncorr[lane]),
          .pop         (lane_pop[lane]),
          .head_valid  (lane_head_valid[lane]),
          .head_flit   (lane_head_flit[lane*GFL_FLIT_W+:GFL_FLIT_W]),
          .head_slot   (lane_head_slot[lane*SLOT_W+:SLOT_W])
      );
    end
  endgenerate

  // MERGE
  wire [1:0] s1_valid;
  wire [2*GFL_FLIT_W-1:0] s1_flit;
  wire [2*GFL_LANE_W-1:0] s1_lane;

  gfl_rx_merge #(
      .NUM_LANES(NL)
  ) u_merge (
      .clk       (clk),
      .rst_n     (rst_n),
      .head_valid(lane_head_valid),
      .head_flit (lane_head_flit),
      .head_slot (lane_head_slot),
      .pop       (lane_pop),
      .s1_valid  (s1_valid),
      .s1_flit   (s1_flit),
      .s1_lane   (s1_lane)
  );

  // CRC CHECK AND CLASSIFICATION
  wire [1:0] mark_valid;
  wire [2*GFL_LANE_W-1:0] mark_lane;
  wire [2*GFL_SEQ_W-1:0] mark_value;

  gfl_rx_check u_check (
      .clk                  (clk),
      .rst_n                (rst_n),
      .lc_flush             (lc_flush),
      .lc_link_up           (lc_link_up),
      .lc_peer_epoch        (lc_peer_epoch),
      .lc_peer_epoch_valid  (lc_peer_epoch_valid),
      .lc_lanes_idle        (lc_lanes_idle),
      .rs_expected          (rs_expected),
      .s1_valid             (s1_valid),
      .s1_flit              (s1_flit),
      .s1_lane              (s1_lane),
      .ex_rs_wr_valid       (ex_rs_wr_valid),
      .ex_rs_wr_seq         (ex_rs_wr_seq),
      .ex_rs_wr_payload     (ex_rs_wr_payload),
      .ex_peer_ack_valid    (ex_peer_ack_valid),
      .ex_peer_ack          (ex_peer_ack),
      .ex_peer_ack_strict   (ex_peer_ack_strict),
      .ex_nak_rx_valid      (ex_nak_rx_valid),
      .ex_nak_rx_base       (ex_nak_rx_base),
      .ex_nak_rx_map        (ex_nak_rx_map),
      .ex_far_locked        (ex_far_locked),
      .ex_far_healthy       (ex_far_healthy),
      .ex_far_last          (ex_far_last),
      .ex_init_rx_valid     (ex_init_rx_valid),
      .ex_init_rx_epoch     (ex_init_rx_epoch),
      .ex_init_rx_echo_valid(ex_init_rx_echo_valid),
      .ex_init_rx_echo_epoch(ex_init_rx_echo_epoch),
      .ex_init_rx_sender_up (ex_init_rx_sender_up),
      .ex_ev_crc_err        (ex_ev_crc_err),
      .ex_ev_stale          (ex_ev_stale),
      .ex_ev_not_up_drop    (ex_ev_not_up_drop),
      .ex_ev_nak_rx         (ex_ev_nak_rx),
      .mark_valid           (mark_valid),
      .mark_lane            (mark_lane),
      .mark_value           (mark_value)
  );

  // LANE MARKS AND LOSS DETECTION
  wire [GFL_WINDOW_MAX-1:0] lost;
  wire [GFL_WINDOW_MAX-1:0] passed;

  gfl_rx_loss #(
      .NUM_LANES(NL)
  ) u_loss (
      .clk        (clk),
      .rst_n      (rst_n),
      .lc_flush   (lc_flush),
      .lc_link_up (lc_link_up),
      .al_locked  (al_locked),
      .mark_valid (mark_valid),
      .mark_lane  (mark_lane),
      .mark_value (mark_value),
      .rs_expected(rs_expected),
      .rs_entered (rs_entered),
      .lost       (lost),
      .passed     (passed),
      .ex_ev_lost (ex_ev_lost)
  );

  // NAK REQUESTS
  gfl_rx_nak u_nak (
      .clk             (clk),
      .rst_n           (rst_n),
      .lc_flush        (lc_flush),
      .cfg_nak_period  (cfg_nak_period),
      .rs_expected     (rs_expected),
      .rs_entered      (rs_entered),
      .lost            (lost),
      .passed          (passed),
      .ex_nak_req_valid(ex_nak_req_valid),
      .sp_nak_req_ready(sp_nak_req_ready),
      .ex_nak_req_base (ex_nak_req_base),
      .ex_nak_req_map  (ex_nak_req_map)
  );

  // LANE HEALTH
  gfl_rx_health #(
      .NUM_LANES(NL)
  ) u_health (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_lane_rst     (cfg_lane_rst),
      .cfg_health_window(cfg_health_window),
      .cfg_health_uncorr(cfg_health_uncorr),
      .cfg_health_corr  (cfg_health_corr),
      .cfg_health_clean (cfg_health_clean),
      .al_locked        (al_locked),
      .al_ev_lock_loss  (al_ev_lock_loss),
      .al_cw_stale      (al_cw_stale),
      .al_cw_kept       (al_cw_kept),
      .dec_valid        (dec_valid),
      .dec_last         (dec_last),
      .dec_uncorr       (dec_uncorr),
      .dec_corr_count   (dec_corr_count),
      .dec_lane_field   (dec_lane_field),
      .ex_lane_healthy  (ex_lane_healthy),
      .ex_lane_id       (ex_lane_id),
      .ex_local_locked  (ex_local_locked),
      .ex_local_healthy (ex_local_healthy),
      .ex_local_last    (ex_local_last)
  );

endmodule
// verilog_format: off
`pragma diagnostic pop
// verilog_format: on
