// Resequencer: flit store by sequence number and in-order release
module gfl_reseq (
    clk,
    rst_n,
    lc_flush,
    lc_link_up,
    ex_rs_wr_valid,
    ex_rs_wr_seq,
    ex_rs_wr_payload,
    rs_expected,
    rs_entered,
    rs_delivered_ack,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tuser,
    rs_ev_rx_flits,
    rs_ev_dup,
    rs_ev_seq_err
);

  `include "gfl_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire lc_flush;
  input wire lc_link_up;
  input wire [2-1:0] ex_rs_wr_valid;
  input wire [2*GFL_SEQ_W-1:0] ex_rs_wr_seq;
  input wire [2*GFL_PAYLOAD_W-1:0] ex_rs_wr_payload;
  output wire [GFL_SEQ_W-1:0] rs_expected;
  output wire [GFL_WINDOW_MAX-1:0] rs_entered;
  output wire [GFL_SEQ_W-1:0] rs_delivered_ack;
  output wire m_axis_tvalid;
  input wire m_axis_tready;
  output wire [GFL_CLIENT_W-1:0] m_axis_tdata;
  output wire [GFL_SLOTS-1:0] m_axis_tuser;
  output wire [2-1:0] rs_ev_rx_flits;
  output wire [2-1:0] rs_ev_dup;
  output wire [2-1:0] rs_ev_seq_err;

  assign rs_expected = 0;
  assign rs_entered = 0;
  assign rs_delivered_ack = 0;
  assign m_axis_tvalid = 0;
  assign m_axis_tdata = 0;
  assign m_axis_tuser = 0;
  assign rs_ev_rx_flits = 0;
  assign rs_ev_dup = 0;
  assign rs_ev_seq_err = 0;

endmodule
