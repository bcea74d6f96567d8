// TX ingress logic: sequence numbers, window, CRC engines and new-flit buffer addressing
module gfl_spray_intake (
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
    new_count,
    new_pop,
    sp_ev_tx_flits,
    buf_write0_sel,
    buf_write1_sel,
    buf_write0_data,
    buf_write1_data,
    buf_read_ptr0,
    buf_read_ptr1,
    buf_store_ptr0,
    buf_store_ptr1
);

  `include "gfl_defs.vh"

  localparam integer BUF_DEPTH = GFL_NEWBUF_DEPTH;
  localparam integer BUF_PTR_W = GFL_NEWBUF_PTR_W;
  localparam integer BUF_COUNT_W = 4;
  localparam [GFL_WINDOW_W-1:0] WINDOW_MIN = 2;
  localparam [BUF_COUNT_W:0] BUF_ROOM_NEEDED = BUF_DEPTH[BUF_COUNT_W:0] - GFL_SLOTS[BUF_COUNT_W:0];
  localparam [GFL_SEQ_W:0] WINDOW_BEAT = GFL_SLOTS[GFL_SEQ_W:0];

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
  output wire [BUF_COUNT_W-1:0] new_count;  // flits waiting for dispatch
  input wire [1:0] new_pop;  // flits dispatch takes this cycle, 0 to 2
  output wire [1:0] sp_ev_tx_flits;
  output wire [BUF_DEPTH-1:0] buf_write0_sel;  // one entry or none
  output wire [BUF_DEPTH-1:0] buf_write1_sel;
  output wire [GFL_FLIT_W-1:0] buf_write0_data;
  output wire [GFL_FLIT_W-1:0] buf_write1_data;
  output wire [BUF_PTR_W-1:0] buf_read_ptr0;  // dispatch, oldest flit
  output wire [BUF_PTR_W-1:0] buf_read_ptr1;
  output wire [BUF_PTR_W-1:0] buf_store_ptr0;  // replay buffer write
  output wire [BUF_PTR_W-1:0] buf_store_ptr1;

  // ACCEPTANCE
  reg tready_q;
  reg [GFL_SEQ_W-1:0] next_seq_q;  // N

  wire accept = s_axis_tvalid && s_axis_tready;
  wire [1:0] accept_count = accept ? ({1'b0, s_axis_tuser[0]} + {1'b0, s_axis_tuser[1]}) : 2'd0;
  wire [GFL_SEQ_W-1:0] next_seq_d = next_seq_q + {{(GFL_SEQ_W - 2) {1'b0}}, accept_count};

  assign s_axis_tready = tready_q;

  // INGRESS STAGE
  reg [              1:0] in_valid_q;
  reg [    GFL_SEQ_W-1:0] in_seq_q;
  reg [  GFL_EPOCH_W-1:0] in_epoch_q;
  reg [GFL_PAYLOAD_W-1:0] in_payload0_q;
  reg [GFL_PAYLOAD_W-1:0] in_payload1_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_seq_q <= {GFL_SEQ_W{1'b0}};
      in_valid_q <= 2'b00;
    end else if (lc_flush) begin
      next_seq_q <= {GFL_SEQ_W{1'b0}};
      in_valid_q <= 2'b00;
    end else begin
      next_seq_q <= next_seq_d;
      in_valid_q <= accept ? {&s_axis_tuser, |s_axis_tuser} : 2'b00;
    end
  end

  // A beat with only slot 1 valid moves it to port 0, so port 0 always holds the older flit
  always @(posedge clk) begin
    if (accept) begin
      in_seq_q <= next_seq_q;
      in_epoch_q <= lc_epoch;
      in_payload0_q <= s_axis_tuser[0] ? s_axis_tdata[GFL_PAYLOAD_W-1:0] :
          s_axis_tdata[GFL_CLIENT_W-1:GFL_PAYLOAD_W];
      in_payload1_q <= s_axis_tdata[GFL_CLIENT_W-1:GFL_PAYLOAD_W];
    end
  end

  // CRC ENGINES
  wire [GFL_SEQ_W-1:0] in_seq1 = in_seq_q + 1'b1;
  wire [GFL_HDR_W-1:0] in_hdr0 = {
    2'b00, in_epoch_q, 1'b0, GFL_TYPE_DATA, {GFL_SEQ_W{1'b0}}, in_seq_q
  };
  wire [GFL_HDR_W-1:0] in_hdr1 = {
    2'b00, in_epoch_q, 1'b0, GFL_TYPE_DATA, {GFL_SEQ_W{1'b0}}, in_seq1
  };
  wire [GFL_CRC_DATA_W-1:0] in_data0 = {in_payload0_q, in_hdr0};
  wire [GFL_CRC_DATA_W-1:0] in_data1 = {in_payload1_q, in_hdr1};
  wire [GFL_CRC_W-1:0] in_crc0;
  wire [GFL_CRC_W-1:0] in_crc1;

  gfl_crc32 u_crc0 (
      .data(in_data0),
      .crc (in_crc0)
  );

  gfl_crc32 u_crc1 (
      .data(in_data1),
      .crc (in_crc1)
  );

  // BUFFER POINTERS
  reg [BUF_PTR_W-1:0] buf_wr_ptr_q;
  reg [BUF_PTR_W-1:0] buf_rd_ptr_q;
  reg [BUF_COUNT_W-1:0] buf_count_q;

  wire [1:0] push_count = lc_flush ? 2'd0 : ({1'b0, in_valid_q[0]} + {1'b0, in_valid_q[1]});
  wire [BUF_PTR_W-1:0] buf_wr_ptr1 = buf_wr_ptr_q + 1'b1;
  wire [BUF_PTR_W-1:0] buf_rd_ptr1 = buf_rd_ptr_q + 1'b1;
  wire [   BUF_COUNT_W-1:0] buf_count_d = buf_count_q + {{(BUF_COUNT_W - 2) {1'b0}}, push_count} -
      {{(BUF_COUNT_W - 2) {1'b0}}, new_pop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_wr_ptr_q <= {BUF_PTR_W{1'b0}};
      buf_rd_ptr_q <= {BUF_PTR_W{1'b0}};
      buf_count_q  <= {BUF_COUNT_W{1'b0}};
    end else if (lc_flush) begin
      buf_wr_ptr_q <= {BUF_PTR_W{1'b0}};
      buf_rd_ptr_q <= {BUF_PTR_W{1'b0}};
      buf_count_q  <= {BUF_COUNT_W{1'b0}};
    end else begin
      buf_wr_ptr_q <= buf_wr_ptr_q + {{(BUF_PTR_W - 2) {1'b0}}, push_count};
      buf_rd_ptr_q <= buf_rd_ptr_q + {{(BUF_PTR_W - 2) {1'b0}}, new_pop};
      buf_count_q  <= buf_count_d;
    end
  end

  assign new_count = buf_count_q;

  // READY FOR THE NEXT BEAT
  // Space is reserved for the flits still in the ingress stage, because the
  // CRC stage can't stall. The beat is counted as two flits whatever tuser says.
  wire [BUF_COUNT_W:0] held_d = {1'b0, buf_count_d} + {{(BUF_COUNT_W - 1) {1'b0}}, accept_count};
  wire [GFL_SEQ_W-1:0] outstanding_d = next_seq_d - rb_oldest;
  wire [GFL_WINDOW_W-1:0] window_eff = (cfg_window < WINDOW_MIN) ? WINDOW_MIN : cfg_window;
  wire window_open_d = ({1'b0, outstanding_d} + WINDOW_BEAT) <= {2'b00, window_eff};
  wire room_d = held_d <= BUF_ROOM_NEEDED;

  // The notices of a coming flush or link soft reset drop tready at the edge
  // where it starts.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tready_q <= 1'b0;
    end else if (lc_reinit_next || cfg_link_rst_set) begin
      tready_q <= 1'b0;
    end else begin
      tready_q <= lc_link_up && !lc_flush && window_open_d && room_d;
    end
  end

  // REPLAY BUFFER WRITE
  // The write is presented from the buffer entries just filled, one cycle
  // after the CRC stage.
  reg  [          1:0] rb_wr_valid_q;
  reg  [BUF_PTR_W-1:0] rb_wr_ptr_q;
  wire [BUF_PTR_W-1:0] rb_wr_ptr1 = rb_wr_ptr_q + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rb_wr_valid_q <= 2'b00;
      rb_wr_ptr_q   <= {BUF_PTR_W{1'b0}};
    end else if (lc_flush) begin
      rb_wr_valid_q <= 2'b00;
      rb_wr_ptr_q   <= {BUF_PTR_W{1'b0}};
    end else begin
      rb_wr_valid_q <= lc_reinit_next ? 2'b00 : in_valid_q;
      rb_wr_ptr_q   <= buf_wr_ptr_q;
    end
  end

  assign sp_rb_wr_valid = rb_wr_valid_q;

  // NEW-FLIT BUFFER ADDRESSING
  // Every gfl_spray_newbuf slice takes the same pointers and write selects, so
  // they are formed once here and the slices keep the same layout.
  genvar entry;
  generate
    for (entry = 0; entry < BUF_DEPTH; entry = entry + 1) begin : g_buf_sel
      localparam [BUF_PTR_W-1:0] INDEX = entry;
      assign buf_write0_sel[entry] = in_valid_q[0] && !lc_flush && (buf_wr_ptr_q == INDEX);
      assign buf_write1_sel[entry] = in_valid_q[1] && !lc_flush && (buf_wr_ptr1 == INDEX);
    end
  endgenerate

  assign buf_write0_data = {in_crc0, in_data0};
  assign buf_write1_data = {in_crc1, in_data1};
  assign buf_read_ptr0   = buf_rd_ptr_q;
  assign buf_read_ptr1   = buf_rd_ptr1;
  assign buf_store_ptr0  = rb_wr_ptr_q;
  assign buf_store_ptr1  = rb_wr_ptr1;

  // EVENTS
  reg [1:0] ev_tx_flits_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_tx_flits_q <= 2'd0;
    end else begin
      ev_tx_flits_q <= accept_count;
    end
  end

  assign sp_ev_tx_flits = ev_tx_flits_q;

endmodule
