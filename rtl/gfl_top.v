// Flit-mode fabric link layer, one fabric port
module gfl_top #(
    parameter integer NUM_LANES = 8
) (
    clk,
    rst_n,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tdata,
    s_axis_tuser,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tuser,
    pma_tx_data,
    pma_tx_strobe,
    pma_rx_data,
    pma_rx_valid,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    prdata,
    pready,
    pslverr,
    irq
);

  `include "gfl_defs.vh"
  `include "gfl_regs.vh"

  input wire clk;
  input wire rst_n;

  // TX CLIENT
  input wire s_axis_tvalid;
  output wire s_axis_tready;
  input wire [GFL_CLIENT_W-1:0] s_axis_tdata;
  input wire [GFL_SLOTS-1:0] s_axis_tuser;

  // RX CLIENT
  output wire m_axis_tvalid;
  input wire m_axis_tready;
  output wire [GFL_CLIENT_W-1:0] m_axis_tdata;
  output wire [GFL_SLOTS-1:0] m_axis_tuser;

  // PMA LANES
  output wire [NUM_LANES*GFL_BEAT_W-1:0] pma_tx_data;
  input wire [NUM_LANES-1:0] pma_tx_strobe;
  input wire [NUM_LANES*GFL_BEAT_W-1:0] pma_rx_data;
  input wire [NUM_LANES-1:0] pma_rx_valid;

  // APB
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [GFL_APB_ADDR_W-1:0] paddr;
  input wire [GFL_APB_DATA_W-1:0] pwdata;
  output wire [GFL_APB_DATA_W-1:0] prdata;
  output wire pready;
  output wire pslverr;

  output wire irq;

  localparam integer NL = NUM_LANES;

  // RESET
  wire                           rst_sync_n;

  // CONFIGURATION
  wire [                 NL-1:0] cfg_lane_tx_en;
  wire [                 NL-1:0] cfg_lane_data_en;
  wire [                 NL-1:0] cfg_lane_rate;
  wire [                 NL-1:0] cfg_lane_rst;
  wire                           cfg_link_rst;
  wire                           cfg_link_rst_set;
  wire [       GFL_WINDOW_W-1:0] cfg_window;
  wire [   GFL_MARKER_IVL_W-1:0] cfg_marker_ivl;
  wire [ GFL_MARKER_COUNT_W-1:0] cfg_lock_good;
  wire [ GFL_MARKER_COUNT_W-1:0] cfg_loss_bad;
  wire [  GFL_LOSS_UNCORR_W-1:0] cfg_loss_uncorr;
  wire [        GFL_TIMER_W-1:0] cfg_nobeat_timeout;
  wire [        GFL_TIMER_W-1:0] cfg_nak_period;
  wire [        GFL_TIMER_W-1:0] cfg_holdoff_period;
  wire [        GFL_TIMER_W-1:0] cfg_ack_timeout;
  wire [        GFL_TIMER_W-1:0] cfg_status_period;
  wire [        GFL_TIMER_W-1:0] cfg_init_period;
  wire [        GFL_TIMER_W-1:0] cfg_linkdown_timeout;
  wire [        GFL_TIMER_W-1:0] cfg_init_guard;
  wire [GFL_HEALTH_WINDOW_W-1:0] cfg_health_window;
  wire [GFL_HEALTH_UNCORR_W-1:0] cfg_health_uncorr;
  wire [  GFL_HEALTH_CORR_W-1:0] cfg_health_corr;
  wire [ GFL_HEALTH_CLEAN_W-1:0] cfg_health_clean;

  // LINK CONTROL
  wire                           lc_link_up;
  wire [   GFL_LINK_STATE_W-1:0] lc_link_state;
  wire                           lc_flush;
  wire                           lc_reinit_next;
  wire [        GFL_EPOCH_W-1:0] lc_epoch;
  wire [        GFL_EPOCH_W-1:0] lc_peer_epoch;
  wire                           lc_peer_epoch_valid;
  wire                           lc_init_send;
  wire                           lc_init_echo_valid;
  wire [        GFL_EPOCH_W-1:0] lc_init_echo_epoch;
  wire                           lc_init_sender_up;
  wire                           lc_status_send;
  wire [   GFL_STATUS_NUM_W-1:0] lc_status_num;
  wire                           lc_lanes_idle;
  wire                           lc_ev_link_up;
  wire                           lc_ev_link_down;
  wire                           lc_ev_reinit;

  // TX SPRAYER
  wire [                    1:0] sp_rb_wr_valid;
  wire [        2*GFL_SEQ_W-1:0] sp_rb_wr_seq;
  wire [       2*GFL_FLIT_W-1:0] sp_rb_wr_flit;
  wire [          GFL_SEQ_W-1:0] sp_next_seq;
  wire [                    1:0] sp_rb_rp_ready;
  wire [                 NL-1:0] sp_slot_valid;
  wire [      NL*GFL_FLIT_W-1:0] sp_slot_flit;
  wire                           sp_nak_req_ready;
  wire [                    1:0] sp_ev_tx_flits;
  wire [                    1:0] sp_ev_replay_flits;
  wire                           sp_ev_nak_tx;
  wire [                 NL-1:0] sp_ev_lane_data;

  // REPLAY BUFFER
  wire [          GFL_SEQ_W-1:0] rb_oldest;
  wire [                    1:0] rb_rp_valid;
  wire [        2*GFL_SEQ_W-1:0] rb_rp_seq;
  wire [       2*GFL_FLIT_W-1:0] rb_rp_flit;
  wire                           rb_ev_nak_drop;
  wire                           rb_ev_ack_timeout;
  wire                           rb_ev_ack_err;

  // LANE TX
  wire [                 NL-1:0] enc_slot_req;
  wire [ NL*GFL_LF_COUNT_W-1:0] enc_next_count;

  // LANE RX
  wire [                 NL-1:0] al_valid;
  wire [                 NL-1:0] al_start;
  wire [      NL*GFL_BEAT_W-1:0] al_data;
  wire [                 NL-1:0] al_locked;
  wire [                 NL-1:0] al_ev_lock_loss;
  wire [                 NL-1:0] al_cw_stale;
  wire [                 NL-1:0] al_cw_kept;
  wire [                 NL-1:0] dec_valid;
  wire [      NL*GFL_BEAT_W-1:0] dec_data;
  wire [                 NL-1:0] dec_first;
  wire [                 NL-1:0] dec_last;
  wire [                 NL-1:0] dec_clean;
  wire [                 NL-1:0] dec_uncorr;
  wire [NL*GFL_CORR_COUNT_W-1:0] dec_corr_count;
  wire [        NL*GFL_LF_W-1:0] dec_lane_field;

  // RX EXTRACTOR
  wire [                    1:0] ex_rs_wr_valid;
  wire [        2*GFL_SEQ_W-1:0] ex_rs_wr_seq;
  wire [    2*GFL_PAYLOAD_W-1:0] ex_rs_wr_payload;
  wire [                    1:0] ex_peer_ack_valid;
  wire [        2*GFL_SEQ_W-1:0] ex_peer_ack;
  wire [                    1:0] ex_peer_ack_strict;
  wire                           ex_nak_rx_valid;
  wire [          GFL_SEQ_W-1:0] ex_nak_rx_base;
  wire [      GFL_NAK_MAP_W-1:0] ex_nak_rx_map;
  wire                           ex_nak_req_valid;
  wire [          GFL_SEQ_W-1:0] ex_nak_req_base;
  wire [      GFL_NAK_MAP_W-1:0] ex_nak_req_map;
  wire [  GFL_STATUS_MASK_W-1:0] ex_far_locked;
  wire [  GFL_STATUS_MASK_W-1:0] ex_far_healthy;
  wire [ GFL_STATUS_LASTS_W-1:0] ex_far_last;
  wire [  GFL_STATUS_MASK_W-1:0] ex_local_locked;
  wire [  GFL_STATUS_MASK_W-1:0] ex_local_healthy;
  wire [ GFL_STATUS_LASTS_W-1:0] ex_local_last;
  wire [                 NL-1:0] ex_lane_healthy;
  wire [      NL*GFL_LANE_W-1:0] ex_lane_id;
  wire                           ex_init_rx_valid;
  wire [        GFL_EPOCH_W-1:0] ex_init_rx_epoch;
  wire                           ex_init_rx_echo_valid;
  wire [        GFL_EPOCH_W-1:0] ex_init_rx_echo_epoch;
  wire                           ex_init_rx_sender_up;
  wire [                    1:0] ex_ev_crc_err;
  wire [                    1:0] ex_ev_stale;
  wire [                    1:0] ex_ev_not_up_drop;
  wire                           ex_ev_nak_rx;
  wire [     GFL_LOST_INC_W-1:0] ex_ev_lost;

  // RESEQUENCER
  wire [          GFL_SEQ_W-1:0] rs_expected;
  wire [     GFL_WINDOW_MAX-1:0] rs_entered;
  wire [          GFL_SEQ_W-1:0] rs_delivered_ack;
  wire [                    1:0] rs_ev_rx_flits;
  wire [                    1:0] rs_ev_dup;
  wire [                    1:0] rs_ev_seq_err;

  // RESET SYNCHRONIZER
  gfl_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // REGISTERS
  gfl_regs #(
      .NUM_LANES(NL)
  ) u_regs (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .psel                (psel),
      .penable             (penable),
      .pwrite              (pwrite),
      .paddr               (paddr),
      .pwdata              (pwdata),
      .prdata              (prdata),
      .pready              (pready),
      .pslverr             (pslverr),
      .irq                 (irq),
      .cfg_lane_tx_en      (cfg_lane_tx_en),
      .cfg_lane_data_en    (cfg_lane_data_en),
      .cfg_lane_rate       (cfg_lane_rate),
      .cfg_lane_rst        (cfg_lane_rst),
      .cfg_link_rst        (cfg_link_rst),
      .cfg_link_rst_set    (cfg_link_rst_set),
      .cfg_window          (cfg_window),
      .cfg_marker_ivl      (cfg_marker_ivl),
      .cfg_lock_good       (cfg_lock_good),
      .cfg_loss_bad        (cfg_loss_bad),
      .cfg_loss_uncorr     (cfg_loss_uncorr),
      .cfg_nobeat_timeout  (cfg_nobeat_timeout),
      .cfg_nak_period      (cfg_nak_period),
      .cfg_holdoff_period  (cfg_holdoff_period),
      .cfg_ack_timeout     (cfg_ack_timeout),
      .cfg_status_period   (cfg_status_period),
      .cfg_init_period     (cfg_init_period),
      .cfg_linkdown_timeout(cfg_linkdown_timeout),
      .cfg_init_guard      (cfg_init_guard),
      .cfg_health_window   (cfg_health_window),
      .cfg_health_uncorr   (cfg_health_uncorr),
      .cfg_health_corr     (cfg_health_corr),
      .cfg_health_clean    (cfg_health_clean),
      .sts_lane_locked     (al_locked),
      .sts_lane_healthy    (ex_lane_healthy),
      .sts_lane_id         (ex_lane_id),
      .sts_link_state      (lc_link_state),
      .sts_epoch           (lc_epoch),
      .sts_peer_epoch      (lc_peer_epoch),
      .sts_peer_epoch_valid(lc_peer_epoch_valid),
      .sts_far_locked      (ex_far_locked),
      .sts_far_healthy     (ex_far_healthy),
      .ev_lane_cw          (dec_valid & dec_last),
      .ev_lane_uncorr      (dec_valid & dec_last & dec_uncorr),
      .ev_lane_corr_count  (dec_corr_count),
      .ev_lane_lock_loss   (al_ev_lock_loss),
      .ev_lane_tx_data     (sp_ev_lane_data),
      .ev_link_up          (lc_ev_link_up),
      .ev_link_down        (lc_ev_link_down),
      .ev_reinit           (lc_ev_reinit),
      .ev_tx_flits         (sp_ev_tx_flits),
      .ev_replay_flits     (sp_ev_replay_flits),
      .ev_nak_tx           (sp_ev_nak_tx),
      .ev_nak_drop         (rb_ev_nak_drop),
      .ev_ack_timeout      (rb_ev_ack_timeout),
      .ev_ack_err          (rb_ev_ack_err),
      .ev_nak_rx           (ex_ev_nak_rx),
      .ev_crc_err          (ex_ev_crc_err),
      .ev_stale            (ex_ev_stale),
      .ev_not_up_drop      (ex_ev_not_up_drop),
      .ev_lost             (ex_ev_lost),
      .ev_rx_flits         (rs_ev_rx_flits),
      .ev_dup              (rs_ev_dup),
      .ev_seq_err          (rs_ev_seq_err)
  );

  // LINK CONTROL
  gfl_link_ctrl u_link_ctrl (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .cfg_link_rst         (cfg_link_rst),
      .cfg_link_rst_set     (cfg_link_rst_set),
      .cfg_init_period      (cfg_init_period),
      .cfg_status_period    (cfg_status_period),
      .cfg_linkdown_timeout (cfg_linkdown_timeout),
      .cfg_init_guard       (cfg_init_guard),
      .al_any_locked        (|al_locked),
      .ex_local_locked      (ex_local_locked),
      .ex_local_healthy     (ex_local_healthy),
      .ex_init_rx_valid     (ex_init_rx_valid),
      .ex_init_rx_epoch     (ex_init_rx_epoch),
      .ex_init_rx_echo_valid(ex_init_rx_echo_valid),
      .ex_init_rx_echo_epoch(ex_init_rx_echo_epoch),
      .ex_init_rx_sender_up (ex_init_rx_sender_up),
      .lc_link_up           (lc_link_up),
      .lc_link_state        (lc_link_state),
      .lc_flush             (lc_flush),
      .lc_reinit_next       (lc_reinit_next),
      .lc_epoch             (lc_epoch),
      .lc_peer_epoch        (lc_peer_epoch),
      .lc_peer_epoch_valid  (lc_peer_epoch_valid),
      .lc_init_send         (lc_init_send),
      .lc_init_echo_valid   (lc_init_echo_valid),
      .lc_init_echo_epoch   (lc_init_echo_epoch),
      .lc_init_sender_up    (lc_init_sender_up),
      .lc_status_send       (lc_status_send),
      .lc_status_num        (lc_status_num),
      .lc_lanes_idle        (lc_lanes_idle),
      .lc_ev_link_up        (lc_ev_link_up),
      .lc_ev_link_down      (lc_ev_link_down),
      .lc_ev_reinit         (lc_ev_reinit)
  );

  // TX SPRAYER
  gfl_spray #(
      .NUM_LANES(NL)
  ) u_spray (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .lc_flush          (lc_flush),
      .lc_reinit_next    (lc_reinit_next),
      .cfg_link_rst_set  (cfg_link_rst_set),
      .lc_link_up        (lc_link_up),
      .lc_epoch          (lc_epoch),
      .s_axis_tvalid     (s_axis_tvalid),
      .s_axis_tready     (s_axis_tready),
      .s_axis_tdata      (s_axis_tdata),
      .s_axis_tuser      (s_axis_tuser),
      .cfg_lane_tx_en    (cfg_lane_tx_en),
      .cfg_lane_data_en  (cfg_lane_data_en),
      .cfg_lane_rate     (cfg_lane_rate),
      .cfg_lane_rst      (cfg_lane_rst),
      .cfg_window        (cfg_window),
      .ex_far_locked     (ex_far_locked),
      .ex_far_healthy    (ex_far_healthy),
      .ex_far_last       (ex_far_last),
      .sp_rb_wr_valid    (sp_rb_wr_valid),
      .sp_rb_wr_seq      (sp_rb_wr_seq),
      .sp_rb_wr_flit     (sp_rb_wr_flit),
      .sp_next_seq       (sp_next_seq),
      .rb_oldest         (rb_oldest),
      .rb_rp_valid       (rb_rp_valid),
      .sp_rb_rp_ready    (sp_rb_rp_ready),
      .rb_rp_seq         (rb_rp_seq),
      .rb_rp_flit        (rb_rp_flit),
      .rs_delivered_ack  (rs_delivered_ack),
      .ex_nak_req_valid  (ex_nak_req_valid),
      .sp_nak_req_ready  (sp_nak_req_ready),
      .ex_nak_req_base   (ex_nak_req_base),
      .ex_nak_req_map    (ex_nak_req_map),
      .lc_status_send    (lc_status_send),
      .lc_status_num     (lc_status_num),
      .ex_local_locked   (ex_local_locked),
      .ex_local_healthy  (ex_local_healthy),
      .ex_local_last     (ex_local_last),
      .lc_init_send      (lc_init_send),
      .lc_init_echo_valid(lc_init_echo_valid),
      .lc_init_echo_epoch(lc_init_echo_epoch),
      .lc_init_sender_up (lc_init_sender_up),
      .enc_slot_req      (enc_slot_req),
      .enc_next_count    (enc_next_count),
      .sp_slot_valid     (sp_slot_valid),
      .sp_slot_flit      (sp_slot_flit),
      .sp_ev_tx_flits    (sp_ev_tx_flits),
      .sp_ev_replay_flits(sp_ev_replay_flits),
      .sp_ev_nak_tx      (sp_ev_nak_tx),
      .sp_ev_lane_data   (sp_ev_lane_data)
  );

  // REPLAY BUFFER
  gfl_replay u_replay (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .lc_flush          (lc_flush),
      .cfg_holdoff_period(cfg_holdoff_period),
      .cfg_ack_timeout   (cfg_ack_timeout),
      .sp_rb_wr_valid    (sp_rb_wr_valid),
      .sp_rb_wr_seq      (sp_rb_wr_seq),
      .sp_rb_wr_flit     (sp_rb_wr_flit),
      .sp_next_seq       (sp_next_seq),
      .rb_oldest         (rb_oldest),
      .ex_peer_ack_valid (ex_peer_ack_valid),
      .ex_peer_ack       (ex_peer_ack),
      .ex_peer_ack_strict(ex_peer_ack_strict),
      .ex_nak_rx_valid   (ex_nak_rx_valid),
      .ex_nak_rx_base    (ex_nak_rx_base),
      .ex_nak_rx_map     (ex_nak_rx_map),
      .rb_rp_valid       (rb_rp_valid),
      .sp_rb_rp_ready    (sp_rb_rp_ready),
      .rb_rp_seq         (rb_rp_seq),
      .rb_rp_flit        (rb_rp_flit),
      .rb_ev_nak_drop    (rb_ev_nak_drop),
      .rb_ev_ack_timeout (rb_ev_ack_timeout),
      .rb_ev_ack_err     (rb_ev_ack_err)
  );

  // LANES
  genvar lane;
  generate
    for (lane = 0; lane < NL; lane = lane + 1) begin : g_lane
      gfl_fec_enc #(
          .LANE_ID(lane)
      ) u_fec_enc (
          .clk           (clk),
          .rst_n         (rst_sync_n),
          .cfg_lane_rst  (cfg_lane_rst[lane]),
          .cfg_lane_tx_en(cfg_lane_tx_en[lane]),
          .cfg_marker_ivl(cfg_marker_ivl),
          .enc_slot_req  (enc_slot_req[lane]),
          .sp_slot_valid (sp_slot_valid[lane]),
          .sp_slot_flit  (sp_slot_flit[lane*GFL_FLIT_W+:GFL_FLIT_W]),
          .pma_tx_strobe (pma_tx_strobe[lane]),
          .pma_tx_data   (pma_tx_data[lane*GFL_BEAT_W+:GFL_BEAT_W]),
          .enc_next_count(enc_next_count[lane*GFL_LF_COUNT_W+:GFL_LF_COUNT_W])
      );

      gfl_align u_align (
          .clk               (clk),
          .rst_n             (rst_sync_n),
          .cfg_lane_rst      (cfg_lane_rst[lane]),
          .cfg_marker_ivl    (cfg_marker_ivl),
          .cfg_lock_good     (cfg_lock_good),
          .cfg_loss_bad      (cfg_loss_bad),
          .cfg_loss_uncorr   (cfg_loss_uncorr),
          .cfg_nobeat_timeout(cfg_nobeat_timeout),
          .pma_rx_valid      (pma_rx_valid[lane]),
          .pma_rx_data       (pma_rx_data[lane*GFL_BEAT_W+:GFL_BEAT_W]),
          .dec_cw_done       (dec_valid[lane] & dec_last[lane]),
          .dec_cw_uncorr     (dec_uncorr[lane]),
          .dec_cw_count      (dec_lane_field[lane*GFL_LF_W+GFL_LF_COUNT_LSB+:GFL_LF_COUNT_W]),
          .al_valid          (al_valid[lane]),
          .al_start          (al_start[lane]),
          .al_data           (al_data[lane*GFL_BEAT_W+:GFL_BEAT_W]),
          .al_locked         (al_locked[lane]),
          .al_ev_lock_loss   (al_ev_lock_loss[lane]),
          .al_cw_stale       (al_cw_stale[lane]),
          .al_cw_kept        (al_cw_kept[lane])
      );

      gfl_rs_dec u_rs_dec (
          .clk           (clk),
          .rst_n         (rst_sync_n),
          .cfg_lane_rst  (cfg_lane_rst[lane]),
          .al_valid      (al_valid[lane]),
          .al_start      (al_start[lane]),
          .al_data       (al_data[lane*GFL_BEAT_W+:GFL_BEAT_W]),
          .dec_valid     (dec_valid[lane]),
          .dec_data      (dec_data[lane*GFL_BEAT_W+:GFL_BEAT_W]),
          .dec_first     (dec_first[lane]),
          .dec_last      (dec_last[lane]),
          .dec_clean     (dec_clean[lane]),
          .dec_uncorr    (dec_uncorr[lane]),
          .dec_corr_count(dec_corr_count[lane*GFL_CORR_COUNT_W+:GFL_CORR_COUNT_W]),
          .dec_lane_field(dec_lane_field[lane*GFL_LF_W+:GFL_LF_W])
      );
    end
  endgenerate

  // RX EXTRACTOR
  gfl_rx_extract #(
      .NUM_LANES(NL)
  ) u_rx_extract (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .lc_flush             (lc_flush),
      .lc_link_up           (lc_link_up),
      .lc_peer_epoch        (lc_peer_epoch),
      .lc_peer_epoch_valid  (lc_peer_epoch_valid),
      .lc_lanes_idle        (lc_lanes_idle),
      .cfg_lane_rst         (cfg_lane_rst),
      .cfg_nak_period       (cfg_nak_period),
      .cfg_health_window    (cfg_health_window),
      .cfg_health_uncorr    (cfg_health_uncorr),
      .cfg_health_corr      (cfg_health_corr),
      .cfg_health_clean     (cfg_health_clean),
      .al_locked            (al_locked),
      .al_ev_lock_loss      (al_ev_lock_loss),
      .al_cw_stale          (al_cw_stale),
      .al_cw_kept           (al_cw_kept),
      .dec_valid            (dec_valid),
      .dec_data             (dec_data),
      .dec_first            (dec_first),
      .dec_last             (dec_last),
      .dec_clean            (dec_clean),
      .dec_uncorr           (dec_uncorr),
      .dec_corr_count       (dec_corr_count),
      .dec_lane_field       (dec_lane_field),
      .ex_rs_wr_valid       (ex_rs_wr_valid),
      .ex_rs_wr_seq         (ex_rs_wr_seq),
      .ex_rs_wr_payload     (ex_rs_wr_payload),
      .rs_expected          (rs_expected),
      .rs_entered           (rs_entered),
      .ex_peer_ack_valid    (ex_peer_ack_valid),
      .ex_peer_ack          (ex_peer_ack),
      .ex_peer_ack_strict   (ex_peer_ack_strict),
      .ex_nak_rx_valid      (ex_nak_rx_valid),
      .ex_nak_rx_base       (ex_nak_rx_base),
      .ex_nak_rx_map        (ex_nak_rx_map),
      .ex_nak_req_valid     (ex_nak_req_valid),
      .sp_nak_req_ready     (sp_nak_req_ready),
      .ex_nak_req_base      (ex_nak_req_base),
      .ex_nak_req_map       (ex_nak_req_map),
      .ex_far_locked        (ex_far_locked),
      .ex_far_healthy       (ex_far_healthy),
      .ex_far_last          (ex_far_last),
      .ex_local_locked      (ex_local_locked),
      .ex_local_healthy     (ex_local_healthy),
      .ex_local_last        (ex_local_last),
      .ex_lane_healthy      (ex_lane_healthy),
      .ex_lane_id           (ex_lane_id),
      .ex_init_rx_valid     (ex_init_rx_valid),
      .ex_init_rx_epoch     (ex_init_rx_epoch),
      .ex_init_rx_echo_valid(ex_init_rx_echo_valid),
      .ex_init_rx_echo_epoch(ex_init_rx_echo_epoch),
      .ex_init_rx_sender_up (ex_init_rx_sender_up),
      .ex_ev_crc_err        (ex_ev_crc_err),
      .ex_ev_stale          (ex_ev_stale),
      .ex_ev_not_up_drop    (ex_ev_not_up_drop),
      .ex_ev_nak_rx         (ex_ev_nak_rx),
      .ex_ev_lost           (ex_ev_lost)
  );

  // RESEQUENCER
  gfl_reseq u_reseq (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .lc_flush        (lc_flush),
      .lc_reinit_next  (lc_reinit_next),
      .cfg_link_rst_set(cfg_link_rst_set),
      .lc_link_up      (lc_link_up),
      .ex_rs_wr_valid  (ex_rs_wr_valid),
      .ex_rs_wr_seq    (ex_rs_wr_seq),
      .ex_rs_wr_payload(ex_rs_wr_payload),
      .rs_expected     (rs_expected),
      .rs_entered      (rs_entered),
      .rs_delivered_ack(rs_delivered_ack),
      .m_axis_tvalid   (m_axis_tvalid),
      .m_axis_tready   (m_axis_tready),
      .m_axis_tdata    (m_axis_tdata),
      .m_axis_tuser    (m_axis_tuser),
      .rs_ev_rx_flits  (rs_ev_rx_flits),
      .rs_ev_dup       (rs_ev_dup),
      .rs_ev_seq_err   (rs_ev_seq_err)
  );

endmodule
