// Replay buffer: flit store, ack retirement and go-back replay
module gfl_replay (
    clk,
    rst_n,
    lc_flush,
    cfg_holdoff_period,
    cfg_ack_timeout,
    sp_rb_wr_valid,
    sp_rb_wr_seq,
    sp_rb_wr_flit,
    sp_next_seq,
    rb_oldest,
    ex_peer_ack_valid,
    ex_peer_ack,
    ex_nak_rx_valid,
    ex_nak_rx_base,
    ex_nak_rx_map,
    rb_rp_valid,
    sp_rb_rp_ready,
    rb_rp_seq,
    rb_rp_flit,
    rb_ev_goback,
    rb_ev_ack_timeout,
    rb_ev_ack_err
);

  `include "gfl_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire lc_flush;
  input wire [GFL_TIMER_W-1:0] cfg_holdoff_period;
  input wire [GFL_TIMER_W-1:0] cfg_ack_timeout;
  input wire [2-1:0] sp_rb_wr_valid;
  input wire [2*GFL_SEQ_W-1:0] sp_rb_wr_seq;
  input wire [2*GFL_FLIT_W-1:0] sp_rb_wr_flit;
  input wire [GFL_SEQ_W-1:0] sp_next_seq;
  output wire [GFL_SEQ_W-1:0] rb_oldest;
  input wire [2-1:0] ex_peer_ack_valid;
  input wire [2*GFL_SEQ_W-1:0] ex_peer_ack;
  input wire ex_nak_rx_valid;
  input wire [GFL_SEQ_W-1:0] ex_nak_rx_base;
  input wire [GFL_NAK_MAP_W-1:0] ex_nak_rx_map;
  output wire [2-1:0] rb_rp_valid;
  input wire [2-1:0] sp_rb_rp_ready;
  output wire [2*GFL_SEQ_W-1:0] rb_rp_seq;
  output wire [2*GFL_FLIT_W-1:0] rb_rp_flit;
  output wire rb_ev_goback;
  output wire rb_ev_ack_timeout;
  output wire rb_ev_ack_err;

  assign rb_oldest = 0;
  assign rb_rp_valid = 0;
  assign rb_rp_seq = 0;
  assign rb_rp_flit = 0;
  assign rb_ev_goback = 0;
  assign rb_ev_ack_timeout = 0;
  assign rb_ev_ack_err = 0;

endmodule
