// TX ingress: the intake logic and the four slices of the new-flit buffer
module gfl_spray_ingress (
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
    cfg_window,
    rb_oldest,
    sp_rb_wr_valid,
    sp_rb_wr_seq,
    sp_rb_wr_flit,
    new_count,
    new_flit,
    new_pop,
    sp_ev_tx_flits
);

  `include "gfl_defs.vh"

  localparam integer BUF_DEPTH = GFL_NEWBUF_DEPTH;
  localparam integer BUF_PTR_W = GFL_NEWBUF_PTR_W;
  localparam integer BUF_COUNT_W = 4;
  localparam integer SLICE_W = GFL_NEWBUF_SLICE_W;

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
  input wire [GFL_WINDOW_W-1:0] cfg_window;
  input wire [GFL_SEQ_W-1:0] rb_oldest;
  output wire [2-1:0] sp_rb_wr_valid;
  output wire [2*GFL_SEQ_W-1:0] sp_rb_wr_seq;
  output wire [2*GFL_FLIT_W-1:0] sp_rb_wr_flit;
  output wire [BUF_COUNT_W-1:0] new_count;  // flits waiting for dispatch
  output wire [2*GFL_FLIT_W-1:0] new_flit;  // oldest two, older in the low half
  input wire [1:0] new_pop;  // flits dispatch takes this cycle, 0 to 2
  output wire [1:0] sp_ev_tx_flits;

  // NEW-FLIT BUFFER BUSES
  wire [ BUF_DEPTH-1:0] buf_write0_sel;
  wire [ BUF_DEPTH-1:0] buf_write1_sel;
  wire [GFL_FLIT_W-1:0] buf_write0_data;
  wire [GFL_FLIT_W-1:0] buf_write1_data;
  wire [ BUF_PTR_W-1:0] buf_read_ptr0;
  wire [ BUF_PTR_W-1:0] buf_read_ptr1;
  wire [ BUF_PTR_W-1:0] buf_store_ptr0;
  wire [ BUF_PTR_W-1:0] buf_store_ptr1;

  // INTAKE
  gfl_spray_intake u_intake (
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
      .new_count       (new_count),
      .new_pop         (new_pop),
      .sp_ev_tx_flits  (sp_ev_tx_flits),
      .buf_write0_sel  (buf_write0_sel),
      .buf_write1_sel  (buf_write1_sel),
      .buf_write0_data (buf_write0_data),
      .buf_write1_data (buf_write1_data),
      .buf_read_ptr0   (buf_read_ptr0),
      .buf_read_ptr1   (buf_read_ptr1),
      .buf_store_ptr0  (buf_store_ptr0),
      .buf_store_ptr1  (buf_store_ptr1)
  );

  // NEW-FLIT BUFFER SLICES
  // The slices drive the flit outputs directly, so that no flit passes back
  // through the intake and its die needs no pins for them.
  genvar slice;
  generate
    for (slice = 0; slice < GFL_NEWBUF_SLICES; slice = slice + 1) begin : g_newbuf
      gfl_spray_newbuf u_newbuf (
          .clk        (clk),
          .write0_sel (buf_write0_sel),
          .write1_sel (buf_write1_sel),
          .write0_data(buf_write0_data[slice*SLICE_W+:SLICE_W]),
          .write1_data(buf_write1_data[slice*SLICE_W+:SLICE_W]),
          .read_ptr0  (buf_read_ptr0),
          .read_ptr1  (buf_read_ptr1),
          .store_ptr0 (buf_store_ptr0),
          .store_ptr1 (buf_store_ptr1),
          .read_data0 (new_flit[slice*SLICE_W+:SLICE_W]),
          .read_data1 (new_flit[GFL_FLIT_W+slice*SLICE_W+:SLICE_W]),
          .store_data0(sp_rb_wr_flit[slice*SLICE_W+:SLICE_W]),
          .store_data1(sp_rb_wr_flit[GFL_FLIT_W+slice*SLICE_W+:SLICE_W])
      );
    end
  endgenerate

  // REPLAY BUFFER WRITE NUMBERS
  assign sp_rb_wr_seq = {
    sp_rb_wr_flit[GFL_FLIT_W+GFL_HDR_SEQ_LSB+:GFL_SEQ_W], sp_rb_wr_flit[GFL_HDR_SEQ_LSB+:GFL_SEQ_W]
  };

endmodule
