// NAK record queue stand-in whose candidate is left open to the proof
module gfl_replay_nak (
    clk,
    rst_n,
    lc_flush,
    ex_nak_rx_valid,
    ex_nak_rx_base,
    ex_nak_rx_map,
    rb_oldest,
    sp_next_seq,
    rb_held,
    rb_cand_done,
    rb_cand_valid,
    rb_cand_seq,
    rb_nak_drop
);

  `include "gfl_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire lc_flush;
  input wire ex_nak_rx_valid;
  input wire [GFL_SEQ_W-1:0] ex_nak_rx_base;
  input wire [GFL_NAK_MAP_W-1:0] ex_nak_rx_map;
  input wire [GFL_SEQ_W-1:0] rb_oldest;
  input wire [GFL_SEQ_W-1:0] sp_next_seq;
  input wire [GFL_WINDOW_MAX-1:0] rb_held;
  input wire rb_cand_done;
  output wire rb_cand_valid;
  output wire [GFL_SEQ_W-1:0] rb_cand_seq;
  output wire rb_nak_drop;

  // The harness drives the NAK inputs freely, and they pass straight through as
  // the candidate, so the proof holds for any number the record scan offers.
  assign rb_cand_valid = ex_nak_rx_valid;
  assign rb_cand_seq   = ex_nak_rx_base;
  assign rb_nak_drop   = ex_nak_rx_map[0];

endmodule
