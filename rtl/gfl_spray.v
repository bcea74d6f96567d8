// TX sprayer: sequence numbers, CRC, lane dispatch and slot stages
// Waiver: rb_rp_seq is not used, because every replayed flit carries its number in its header.
// verilog_format: off
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-port"
// verilog_format: on
module gfl_spray #(
    parameter integer NUM_LANES = 8
) (
    clk,
    rst_n,
    lc_flush,
    lc_reinit_next,
    cfg_link_rst_set,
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
    ex_far_last,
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
    lc_status_num,
    ex_local_locked,
    ex_local_healthy,
    ex_local_last,
    lc_init_send,
    lc_init_echo_valid,
    lc_init_echo_epoch,
    lc_init_sender_up,
    enc_slot_req,
    enc_next_count,
    sp_slot_valid,
    sp_slot_flit,
    sp_ev_tx_flits,
    sp_ev_replay_flits,
    sp_ev_nak_tx,
    sp_ev_lane_data
);

  `include "gfl_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire lc_flush;
  input wire lc_reinit_next;
  input wire cfg_link_rst_set;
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
  input wire [GFL_STATUS_LASTS_W-1:0] ex_far_last;
  output wire [2-1:0] sp_rb_wr_valid;
  output wire [2*GFL_SEQ_W-1:0] sp_rb_wr_seq;
  output wire [2*GFL_FLIT_W-1:0] sp_rb_wr_flit;
  output wire [GFL_SEQ_W-1:0] sp_next_seq;
  input wire [GFL_SEQ_W-1:0] rb_oldest;
  input wire [2-1:0] rb_rp_valid;
  output wire [2-1:0] sp_rb_rp_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [2*GFL_SEQ_W-1:0] rb_rp_seq;  // see the waiver at the top
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [2*GFL_FLIT_W-1:0] rb_rp_flit;
  input wire [GFL_SEQ_W-1:0] rs_delivered_ack;
  input wire ex_nak_req_valid;
  output wire sp_nak_req_ready;
  input wire [GFL_SEQ_W-1:0] ex_nak_req_base;
  input wire [GFL_NAK_MAP_W-1:0] ex_nak_req_map;
  input wire lc_status_send;
  input wire [GFL_STATUS_NUM_W-1:0] lc_status_num;
  input wire [GFL_STATUS_MASK_W-1:0] ex_local_locked;
  input wire [GFL_STATUS_MASK_W-1:0] ex_local_healthy;
  input wire [GFL_STATUS_LASTS_W-1:0] ex_local_last;
  input wire lc_init_send;
  input wire lc_init_echo_valid;
  input wire [GFL_EPOCH_W-1:0] lc_init_echo_epoch;
  input wire lc_init_sender_up;
  input wire [NUM_LANES-1:0] enc_slot_req;
  input wire [NUM_LANES*GFL_LF_COUNT_W-1:0] enc_next_count;
  output wire [NUM_LANES-1:0] sp_slot_valid;
  output wire [NUM_LANES*GFL_FLIT_W-1:0] sp_slot_flit;
  output wire [GFL_EVENT_COUNT_W-1:0] sp_ev_tx_flits;
  output wire [GFL_EVENT_COUNT_W-1:0] sp_ev_replay_flits;
  output wire sp_ev_nak_tx;
  output wire [NUM_LANES-1:0] sp_ev_lane_data;

  localparam integer NL = NUM_LANES;
  localparam integer QUEUE_COUNT_W = 2;
  localparam integer BUF_COUNT_W = 4;

  // INTERNAL BUSES
  wire [     BUF_COUNT_W-1:0] new_count;
  wire [    2*GFL_FLIT_W-1:0] new_flit;
  wire [                 1:0] new_pop;
  wire [              NL-1:0] lane_running;
  wire [              NL-1:0] lane_nak_ok;
  wire [NL*QUEUE_COUNT_W-1:0] lane_count;
  wire [NL*QUEUE_COUNT_W-1:0] lane_count_next;
  wire [       GFL_SEQ_W-1:0] lane_mark;
  wire [              NL-1:0] data_write;
  wire [              NL-1:0] data_select;
  wire [      GFL_FLIT_W-1:0] first_flit;
  wire                        first_replay;
  wire [      GFL_FLIT_W-1:0] second_flit;
  wire                        second_replay;
  wire [              NL-1:0] write_nak;
  wire [              NL-1:0] write_init;
  wire [              NL-1:0] write_status;
  wire [      GFL_FLIT_W-1:0] nak_flit;
  wire [      GFL_FLIT_W-1:0] init_flit;
  wire [      GFL_FLIT_W-1:0] status_flit;
  wire                        fill_init;
  wire [      GFL_FLIT_W-1:0] fill_flit;
  wire [              NL-1:0] ctrl_busy;
  wire [              NL-1:0] ctrl_busy_next;
  wire [    NL*GFL_BANKS-1:0] lane_tail_banks;
  wire [    NL*GFL_BANKS-1:0] lane_tail_banks_next;
  wire [              NL-1:0] lane_tail_nak;
  wire [              NL-1:0] lane_tail_nak_next;
  wire [              NL-1:0] lane_tail_init;
  wire [              NL-1:0] lane_tail_init_next;

  // INGRESS
  gfl_spray_ingress u_ingress (
      .clk             (clk),
      .rst_n           (rst_n),
      .lc_flush        (lc_flush),
      .lc_reinit_next  (lc_reinit_next),
      .cfg_link_rst_set(cfg_link_rst_set),
      .lc_link_up      (lc_link_up),
      .lc_epoch        (lc_epoch),
      .s_axis_tvalid   (s_axis_tvalid),
      .s_axis_tready   (s_axis_tready),
      .s_axis_tdata    (s_axis_tdata),
      .s_axis_tuser    (s_axis_tuser),
      .cfg_window      (cfg_window),
      .rb_oldest       (rb_oldest),
      .sp_rb_wr_valid  (sp_rb_wr_valid),
      .sp_rb_wr_seq    (sp_rb_wr_seq),
      .sp_rb_wr_flit   (sp_rb_wr_flit),
      .new_count       (new_count),
      .new_flit        (new_flit),
      .new_pop         (new_pop),
      .sp_ev_tx_flits  (sp_ev_tx_flits)
  );

  // DISPATCH
  gfl_spray_dispatch #(
      .NUM_LANES(NL)
  ) u_dispatch (
      .clk                 (clk),
      .rst_n               (rst_n),
      .lc_flush            (lc_flush),
      .lc_reinit_next      (lc_reinit_next),
      .cfg_lane_tx_en      (cfg_lane_tx_en),
      .cfg_lane_data_en    (cfg_lane_data_en),
      .cfg_lane_rate       (cfg_lane_rate),
      .cfg_lane_rst        (cfg_lane_rst),
      .ex_far_locked       (ex_far_locked),
      .ex_far_healthy      (ex_far_healthy),
      .ex_far_last         (ex_far_last),
      .enc_slot_req        (enc_slot_req),
      .enc_next_count      (enc_next_count),
      .lane_count          (lane_count),
      .lane_count_next     (lane_count_next),
      .ctrl_busy           (ctrl_busy),
      .ctrl_busy_next      (ctrl_busy_next),
      .lane_tail_banks     (lane_tail_banks),
      .lane_tail_banks_next(lane_tail_banks_next),
      .new_count           (new_count),
      .new_flit            (new_flit),
      .new_pop             (new_pop),
      .rb_rp_valid         (rb_rp_valid),
      .sp_rb_rp_ready      (sp_rb_rp_ready),
      .rb_rp_flit          (rb_rp_flit),
      .lane_running        (lane_running),
      .lane_nak_ok         (lane_nak_ok),
      .data_write          (data_write),
      .data_select         (data_select),
      .first_flit          (first_flit),
      .first_replay        (first_replay),
      .second_flit         (second_flit),
      .second_replay       (second_replay),
      .lane_mark           (lane_mark),
      .sp_next_seq         (sp_next_seq),
      .sp_ev_replay_flits  (sp_ev_replay_flits),
      .sp_ev_lane_data     (sp_ev_lane_data)
  );

  // CONTROL FLITS
  gfl_spray_ctrl #(
      .NUM_LANES(NL)
  ) u_ctrl (
      .clk                (clk),
      .rst_n              (rst_n),
      .lc_flush           (lc_flush),
      .lc_reinit_next     (lc_reinit_next),
      .lc_epoch           (lc_epoch),
      .lc_init_send       (lc_init_send),
      .lc_init_echo_valid (lc_init_echo_valid),
      .lc_init_echo_epoch (lc_init_echo_epoch),
      .lc_init_sender_up  (lc_init_sender_up),
      .lc_status_send     (lc_status_send),
      .lc_status_num      (lc_status_num),
      .ex_local_locked    (ex_local_locked),
      .ex_local_healthy   (ex_local_healthy),
      .ex_local_last      (ex_local_last),
      .ex_nak_req_valid   (ex_nak_req_valid),
      .sp_nak_req_ready   (sp_nak_req_ready),
      .ex_nak_req_base    (ex_nak_req_base),
      .ex_nak_req_map     (ex_nak_req_map),
      .lane_running       (lane_running),
      .lane_nak_ok        (lane_nak_ok),
      .lane_count         (lane_count),
      .lane_tail_nak      (lane_tail_nak),
      .lane_tail_nak_next (lane_tail_nak_next),
      .lane_tail_init     (lane_tail_init),
      .lane_tail_init_next(lane_tail_init_next),
      .lane_mark          (lane_mark),
      .write_nak          (write_nak),
      .write_init         (write_init),
      .write_status       (write_status),
      .ctrl_busy          (ctrl_busy),
      .ctrl_busy_next     (ctrl_busy_next),
      .nak_flit           (nak_flit),
      .init_flit          (init_flit),
      .status_flit        (status_flit),
      .fill_init          (fill_init),
      .fill_flit          (fill_flit),
      .sp_ev_nak_tx       (sp_ev_nak_tx)
  );

  // LANE QUEUES AND SLOT STAGES
  genvar lane;
  generate
    for (lane = 0; lane < NL; lane = lane + 1) begin : g_lane
      gfl_spray_lane u_lane (
          .clk             (clk),
          .rst_n           (rst_n),
          .lc_flush        (lc_flush),
          .lc_epoch        (lc_epoch),
          .rs_delivered_ack(rs_delivered_ack),
          .lane_running    (lane_running[lane]),
          .lane_mark       (lane_mark),
          .write_nak       (write_nak[lane]),
          .write_init      (write_init[lane]),
          .write_status    (write_status[lane]),
          .nak_flit        (nak_flit),
          .init_flit       (init_flit),
          .status_flit     (status_flit),
          .fill_init       (fill_init),
          .fill_flit       (fill_flit),
          .data_write      (data_write[lane]),
          .data_select     (data_select[lane]),
          .first_flit      (first_flit),
          .first_replay    (first_replay),
          .second_flit     (second_flit),
          .second_replay   (second_replay),
          .queue_count     (lane_count[lane*QUEUE_COUNT_W+:QUEUE_COUNT_W]),
          .queue_count_next(lane_count_next[lane*QUEUE_COUNT_W+:QUEUE_COUNT_W]),
          .tail_banks      (lane_tail_banks[lane*GFL_BANKS+:GFL_BANKS]),
          .tail_banks_next (lane_tail_banks_next[lane*GFL_BANKS+:GFL_BANKS]),
          .tail_nak        (lane_tail_nak[lane]),
          .tail_nak_next   (lane_tail_nak_next[lane]),
          .tail_init       (lane_tail_init[lane]),
          .tail_init_next  (lane_tail_init_next[lane]),
          .enc_slot_req    (enc_slot_req[lane]),
          .sp_slot_valid   (sp_slot_valid[lane]),
          .sp_slot_flit    (sp_slot_flit[lane*GFL_FLIT_W+:GFL_FLIT_W])
      );
    end
  endgenerate

endmodule
// verilog_format: off
`pragma diagnostic pop
// verilog_format: on
