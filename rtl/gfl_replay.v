// Replay buffer: flit store, ack retirement and selective replay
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
    ex_peer_ack_strict,
    ex_nak_rx_valid,
    ex_nak_rx_base,
    ex_nak_rx_map,
    rb_rp_valid,
    sp_rb_rp_ready,
    rb_rp_seq,
    rb_rp_flit,
    rb_ev_nak_drop,
    rb_ev_ack_timeout,
    rb_ev_ack_err
);

  `include "gfl_defs.vh"

  localparam integer PORTS = 2;

  input wire clk;
  input wire rst_n;
  input wire lc_flush;
  input wire [GFL_TIMER_W-1:0] cfg_holdoff_period;
  input wire [GFL_TIMER_W-1:0] cfg_ack_timeout;
  input wire [PORTS-1:0] sp_rb_wr_valid;
  // A flit's slot is seq[9:0], so the top bits of a write number are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PORTS*GFL_SEQ_W-1:0] sp_rb_wr_seq;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [PORTS*GFL_FLIT_W-1:0] sp_rb_wr_flit;
  input wire [GFL_SEQ_W-1:0] sp_next_seq;
  output wire [GFL_SEQ_W-1:0] rb_oldest;
  input wire [PORTS-1:0] ex_peer_ack_valid;
  input wire [PORTS*GFL_SEQ_W-1:0] ex_peer_ack;
  input wire [PORTS-1:0] ex_peer_ack_strict;
  input wire ex_nak_rx_valid;
  input wire [GFL_SEQ_W-1:0] ex_nak_rx_base;
  input wire [GFL_NAK_MAP_W-1:0] ex_nak_rx_map;
  output wire [PORTS-1:0] rb_rp_valid;
  input wire [PORTS-1:0] sp_rb_rp_ready;
  output wire [PORTS*GFL_SEQ_W-1:0] rb_rp_seq;
  output wire [PORTS*GFL_FLIT_W-1:0] rb_rp_flit;
  output wire rb_ev_nak_drop;
  output wire rb_ev_ack_timeout;
  output wire rb_ev_ack_err;

  // CONTROL
  wire [GFL_WINDOW_MAX-1:0] held;
  wire cand_valid;
  wire [GFL_SEQ_W-1:0] cand_seq;
  wire cand_done;
  wire nak_drop;
  wire [GFL_BANKS-1:0] write_busy;
  wire out_room;
  wire issue;
  wire [GFL_SEQ_W-1:0] read_seq;

  gfl_replay_ctrl u_ctrl (
      .clk               (clk),
      .rst_n             (rst_n),
      .lc_flush          (lc_flush),
      .cfg_holdoff_period(cfg_holdoff_period),
      .cfg_ack_timeout   (cfg_ack_timeout),
      .sp_next_seq       (sp_next_seq),
      .ex_peer_ack_valid (ex_peer_ack_valid),
      .ex_peer_ack       (ex_peer_ack),
      .ex_peer_ack_strict(ex_peer_ack_strict),
      .cand_valid        (cand_valid),
      .cand_seq          (cand_seq),
      .nak_drop          (nak_drop),
      .write_busy        (write_busy),
      .out_room          (out_room),
      .oldest            (rb_oldest),
      .held              (held),
      .cand_done         (cand_done),
      .issue             (issue),
      .read_seq          (read_seq),
      .rb_ev_nak_drop    (rb_ev_nak_drop),
      .rb_ev_ack_timeout (rb_ev_ack_timeout),
      .rb_ev_ack_err     (rb_ev_ack_err)
  );

  // NAK RECORDS AND SCAN
  gfl_replay_nak u_nak (
      .clk            (clk),
      .rst_n          (rst_n),
      .lc_flush       (lc_flush),
      .ex_nak_rx_valid(ex_nak_rx_valid),
      .ex_nak_rx_base (ex_nak_rx_base),
      .ex_nak_rx_map  (ex_nak_rx_map),
      .rb_oldest      (rb_oldest),
      .sp_next_seq    (sp_next_seq),
      .rb_held        (held),
      .rb_cand_done   (cand_done),
      .rb_cand_valid  (cand_valid),
      .rb_cand_seq    (cand_seq),
      .rb_nak_drop    (nak_drop)
  );

  // FLIT STORE
  wire [PORTS*GFL_WIN_IDX_W-1:0] wr_slot = {
    sp_rb_wr_seq[GFL_SEQ_W+:GFL_WIN_IDX_W], sp_rb_wr_seq[0+:GFL_WIN_IDX_W]
  };
  wire [GFL_BANKS*GFL_FLIT_W-1:0] bank_rdata;

  genvar bank;
  generate
    for (bank = 0; bank < GFL_BANKS; bank = bank + 1) begin : g_bank
      gfl_replay_bank #(
          .BANK_ID(bank)
      ) u_bank (
          .clk      (clk),
          .wr_valid (sp_rb_wr_valid),
          .wr_slot  (wr_slot),
          .wr_flit  (sp_rb_wr_flit),
          .read     (issue),
          .read_slot(read_seq[GFL_WIN_IDX_W-1:0]),
          .wr_busy  (write_busy[bank]),
          .rdata    (bank_rdata[bank*GFL_FLIT_W+:GFL_FLIT_W])
      );
    end
  endgenerate

  // OUTPUT QUEUE
  gfl_replay_output u_output (
      .clk           (clk),
      .rst_n         (rst_n),
      .lc_flush      (lc_flush),
      .issue         (issue),
      .read_seq      (read_seq),
      .bank_rdata    (bank_rdata),
      .out_room      (out_room),
      .rb_rp_valid   (rb_rp_valid),
      .sp_rb_rp_ready(sp_rb_rp_ready),
      .rb_rp_seq     (rb_rp_seq),
      .rb_rp_flit    (rb_rp_flit)
  );

endmodule
