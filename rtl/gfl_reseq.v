// Resequencer: flit store by sequence number and in-order release
module gfl_reseq (
    clk,
    rst_n,
    lc_flush,
    lc_reinit_next,
    cfg_link_rst_set,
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

  localparam integer PORTS = 2;
  localparam integer BUFFER_PTR_W = 2;
  localparam integer COUNT_W = 3;
  localparam integer SLICES = 2;
  localparam integer SLICE_W = GFL_PAYLOAD_W / SLICES;

  input wire clk;
  input wire rst_n;
  input wire lc_flush;
  input wire lc_reinit_next;
  input wire cfg_link_rst_set;
  input wire lc_link_up;
  input wire [PORTS-1:0] ex_rs_wr_valid;
  input wire [PORTS*GFL_SEQ_W-1:0] ex_rs_wr_seq;
  input wire [PORTS*GFL_PAYLOAD_W-1:0] ex_rs_wr_payload;
  output wire [GFL_SEQ_W-1:0] rs_expected;
  output wire [GFL_WINDOW_MAX-1:0] rs_entered;
  output wire [GFL_SEQ_W-1:0] rs_delivered_ack;
  output wire m_axis_tvalid;
  input wire m_axis_tready;
  output wire [GFL_CLIENT_W-1:0] m_axis_tdata;
  output wire [GFL_SLOTS-1:0] m_axis_tuser;
  output wire [GFL_EVENT_COUNT_W-1:0] rs_ev_rx_flits;
  output wire [GFL_EVENT_COUNT_W-1:0] rs_ev_dup;
  output wire [GFL_EVENT_COUNT_W-1:0] rs_ev_seq_err;

  // WINDOW
  wire [PORTS-1:0] wr_take;
  wire [PORTS-1:0] rd_take;
  wire [PORTS*GFL_WIN_IDX_W-1:0] rd_index;
  wire [PORTS-1:0] rd_room;
  wire [GFL_BANKS-1:0] bank_wr_busy;

  gfl_reseq_window u_window (
      .clk           (clk),
      .rst_n         (rst_n),
      .lc_flush      (lc_flush),
      .lc_link_up    (lc_link_up),
      .ex_rs_wr_valid(ex_rs_wr_valid),
      .ex_rs_wr_seq  (ex_rs_wr_seq),
      .bank_wr_busy  (bank_wr_busy),
      .rd_room       (rd_room),
      .expected      (rs_expected),
      .entered       (rs_entered),
      .wr_take       (wr_take),
      .rd_take       (rd_take),
      .rd_index      (rd_index),
      .ev_dup        (rs_ev_dup),
      .ev_seq_err    (rs_ev_seq_err)
  );

  // BANKS
  // Each bank sees only the index bits of the write numbers
  wire [PORTS*GFL_WIN_IDX_W-1:0] wr_index = {
    ex_rs_wr_seq[GFL_SEQ_W+:GFL_WIN_IDX_W], ex_rs_wr_seq[0+:GFL_WIN_IDX_W]
  };
  wire [GFL_BANKS*GFL_PAYLOAD_W-1:0] bank_rdata;

  genvar bank;
  generate
    for (bank = 0; bank < GFL_BANKS; bank = bank + 1) begin : g_bank
      gfl_reseq_bank #(
          .BANK_ID(bank)
      ) u_bank (
          .clk       (clk),
          .wr_valid  (ex_rs_wr_valid),
          .wr_take   (wr_take),
          .wr_index  (wr_index),
          .wr_payload(ex_rs_wr_payload),
          .rd_take   (rd_take),
          .rd_index  (rd_index),
          .wr_busy   (bank_wr_busy[bank]),
          .rdata     (bank_rdata[bank*GFL_PAYLOAD_W+:GFL_PAYLOAD_W])
      );
    end
  endgenerate

  // RELEASE CONTROL
  wire [GFL_BANK_W-1:0] rd_bank_s1;
  wire [BUFFER_PTR_W-1:0] buffer_head;
  wire [COUNT_W-1:0] buffer_count;
  wire [COUNT_W-1:0] from_read;
  wire [COUNT_W-1:0] push_count;
  wire load;

  gfl_reseq_release u_release (
      .clk             (clk),
      .rst_n           (rst_n),
      .lc_flush        (lc_flush),
      .lc_reinit_next  (lc_reinit_next),
      .cfg_link_rst_set(cfg_link_rst_set),
      .lc_link_up      (lc_link_up),
      .rd_take         (rd_take),
      .rd_bank         (rs_expected[GFL_BANK_W-1:0]),
      .rd_room         (rd_room),
      .rd_bank_s1      (rd_bank_s1),
      .buffer_head     (buffer_head),
      .buffer_count    (buffer_count),
      .from_read       (from_read),
      .push_count      (push_count),
      .load            (load),
      .m_axis_tvalid   (m_axis_tvalid),
      .m_axis_tready   (m_axis_tready),
      .m_axis_tuser    (m_axis_tuser),
      .delivered_ack   (rs_delivered_ack),
      .ev_rx_flits     (rs_ev_rx_flits)
  );

  // OUTPUT SLICES
  // The buffer and beat data path is cut into payload slices under one
  // control, so each slice is small enough for a layout run of its own.
  genvar slice;
  genvar slot;
  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
      wire [GFL_BANKS*SLICE_W-1:0] slice_rdata;
      wire [GFL_SLOTS*SLICE_W-1:0] slice_beat;

      for (bank = 0; bank < GFL_BANKS; bank = bank + 1) begin : g_bank_bits
        assign slice_rdata[bank*SLICE_W+:SLICE_W] =
            bank_rdata[bank*GFL_PAYLOAD_W+slice*SLICE_W+:SLICE_W];
      end

      for (slot = 0; slot < GFL_SLOTS; slot = slot + 1) begin : g_slot_bits
        assign m_axis_tdata[slot*GFL_PAYLOAD_W+slice*SLICE_W+:SLICE_W] =
            slice_beat[slot*SLICE_W+:SLICE_W];
      end

      gfl_reseq_slice #(
          .WIDTH(SLICE_W)
      ) u_slice (
          .clk         (clk),
          .rd_bank_s1  (rd_bank_s1),
          .buffer_head (buffer_head),
          .buffer_count(buffer_count),
          .from_read   (from_read),
          .push_count  (push_count),
          .load        (load),
          .bank_rdata  (slice_rdata),
          .beat_data   (slice_beat)
      );
    end
  endgenerate

endmodule
