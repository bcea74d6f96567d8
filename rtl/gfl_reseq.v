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

  input wire clk;
  input wire rst_n;
  input wire lc_flush;
  input wire lc_reinit_next;
  input wire cfg_link_rst_set;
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

  localparam integer PORTS = 2;
  localparam integer BUFFER_DEPTH = 4;  // flits between the RAM and the client beat
  localparam integer BUFFER_PTR_W = 2;
  localparam integer COUNT_W = 3;  // holds 0 to BUFFER_DEPTH
  localparam integer DIST_TOP_W = GFL_SEQ_W - GFL_WIN_IDX_W;
  localparam [DIST_TOP_W-1:0] DIST_AHEAD = 2'b00;  // [E, E+1024)
  localparam [GFL_SEQ_W-1:0] SEQ_ONE = 1;
  localparam [GFL_WIN_IDX_W-1:0] INDEX_ONE = 1;
  localparam [GFL_BANK_W-1:0] BANK_ONE = 1;
  localparam [BUFFER_PTR_W-1:0] PTR_ONE = 1;
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam [COUNT_W-1:0] COUNT_TWO = 2;
  localparam [COUNT_W-1:0] COUNT_FULL = 3'd4;  // BUFFER_DEPTH flits
  localparam [GFL_WINDOW_MAX-1:0] BIT_ONE = 1;

  // WINDOW STATE
  reg [GFL_SEQ_W-1:0] expected_q;  // E, next number to read out of the RAM
  reg [GFL_WINDOW_MAX-1:0] entered_q;

  // WRITE CHECK
  // A write offered during a flush belongs to the old session, so it is
  // dropped without an event.
  wire [PORTS-1:0] wr_valid = lc_flush ? {PORTS{1'b0}} : ex_rs_wr_valid;
  wire [GFL_SEQ_W-1:0] wr_seq0 = ex_rs_wr_seq[0+:GFL_SEQ_W];
  wire [GFL_SEQ_W-1:0] wr_seq1 = ex_rs_wr_seq[GFL_SEQ_W+:GFL_SEQ_W];
  wire [GFL_PAYLOAD_W-1:0] wr_payload0 = ex_rs_wr_payload[0+:GFL_PAYLOAD_W];
  wire [GFL_PAYLOAD_W-1:0] wr_payload1 = ex_rs_wr_payload[GFL_PAYLOAD_W+:GFL_PAYLOAD_W];

  // Only the top two bits of (S - E) mod 4096 matter, and they are the
  // difference of the top bits less the borrow out of the index bits.
  wire [GFL_WIN_IDX_W-1:0] expected_index = expected_q[GFL_WIN_IDX_W-1:0];
  wire [DIST_TOP_W-1:0] expected_top = expected_q[GFL_SEQ_W-1-:DIST_TOP_W];
  wire [DIST_TOP_W-1:0] wr_top0 = wr_seq0[GFL_SEQ_W-1-:DIST_TOP_W] - expected_top -
      {{(DIST_TOP_W - 1) {1'b0}}, wr_seq0[GFL_WIN_IDX_W-1:0] < expected_index};
  wire [DIST_TOP_W-1:0] wr_top1 = wr_seq1[GFL_SEQ_W-1-:DIST_TOP_W] - expected_top -
      {{(DIST_TOP_W - 1) {1'b0}}, wr_seq1[GFL_WIN_IDX_W-1:0] < expected_index};
  wire [PORTS-1:0] wr_ahead = {wr_top1 == DIST_AHEAD, wr_top0 == DIST_AHEAD};
  // A replay can still be in flight after E has moved more than a window past
  // it, so the whole half of the sequence space behind E counts as duplicate.
  wire [PORTS-1:0] wr_behind = {wr_top1[1], wr_top0[1]};
  wire [PORTS-1:0] wr_seen = {
    entered_q[wr_seq1[GFL_WIN_IDX_W-1:0]], entered_q[wr_seq0[GFL_WIN_IDX_W-1:0]]
  };

  wire [PORTS-1:0] wr_take = wr_valid & wr_ahead & ~wr_seen;
  wire [PORTS-1:0] wr_dup = wr_valid & ((wr_ahead & wr_seen) | wr_behind);
  wire [PORTS-1:0] wr_error = wr_valid & ~wr_ahead & ~wr_behind;

  // RELEASE READS
  // A read waits whenever either write port addresses its bank, taken or not,
  // which keeps the window check out of the read enable path.
  reg [COUNT_W-1:0] buffer_count_q;
  reg [PORTS-1:0] rd_valid_s1;

  wire [GFL_WIN_IDX_W-1:0] rd_index0 = expected_index;
  wire [GFL_WIN_IDX_W-1:0] rd_index1 = expected_index + INDEX_ONE;
  wire [GFL_BANK_W-1:0] rd_bank0 = rd_index0[GFL_BANK_W-1:0];
  wire [GFL_BANK_W-1:0] rd_bank1 = rd_index1[GFL_BANK_W-1:0];

  wire [GFL_BANKS-1:0] bank_wr_busy;
  wire [COUNT_W-1:0] rd_in_flight = {{(COUNT_W - 1) {1'b0}}, rd_valid_s1[0]} +
      {{(COUNT_W - 1) {1'b0}}, rd_valid_s1[1]};
  wire [COUNT_W-1:0] committed = buffer_count_q + rd_in_flight;
  wire room_one = (committed < COUNT_FULL);
  wire room_two = (committed < COUNT_FULL - COUNT_ONE);
  wire rd_enable = lc_link_up && !lc_flush;

  wire [PORTS-1:0] rd_take;
  assign rd_take[0] = rd_enable && room_one && entered_q[rd_index0] && !bank_wr_busy[rd_bank0];
  assign rd_take[1] = rd_take[0] && room_two && entered_q[rd_index1] && !bank_wr_busy[rd_bank1];

  wire [GFL_SEQ_W-1:0] rd_count = {{(GFL_SEQ_W - 1) {1'b0}}, rd_take[0]} +
      {{(GFL_SEQ_W - 1) {1'b0}}, rd_take[1]};

  // OCCUPANCY
  // A number's bit clears when E passes it, so the same index then stands for
  // the number 1024 higher.
  wire [GFL_WINDOW_MAX-1:0] set_mask = ({GFL_WINDOW_MAX{wr_take[0]}} &
      (BIT_ONE << wr_seq0[GFL_WIN_IDX_W-1:0])) | ({GFL_WINDOW_MAX{wr_take[1]}} &
      (BIT_ONE << wr_seq1[GFL_WIN_IDX_W-1:0]));
  wire [GFL_WINDOW_MAX-1:0] clear_mask = ({GFL_WINDOW_MAX{rd_take[0]}} &
      (BIT_ONE << rd_index0)) | ({GFL_WINDOW_MAX{rd_take[1]}} &
      (BIT_ONE << rd_index1));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_q <= {GFL_SEQ_W{1'b0}};
      entered_q  <= {GFL_WINDOW_MAX{1'b0}};
    end else if (lc_flush) begin
      expected_q <= {GFL_SEQ_W{1'b0}};
      entered_q  <= {GFL_WINDOW_MAX{1'b0}};
    end else begin
      expected_q <= expected_q + rd_count;
      entered_q  <= (entered_q & ~clear_mask) | set_mask;
    end
  end

  // BANKS
  wire [GFL_PAYLOAD_W-1:0] bank_rdata[0:GFL_BANKS-1];

  genvar bank;
  generate
    for (bank = 0; bank < GFL_BANKS; bank = bank + 1) begin : g_bank
      localparam [GFL_BANK_W-1:0] BANK_ID = bank;
      wire hit0 = wr_take[0] && (wr_seq0[GFL_BANK_W-1:0] == BANK_ID);
      wire hit1 = wr_take[1] && (wr_seq1[GFL_BANK_W-1:0] == BANK_ID);
      wire write = hit0 || hit1;
      wire read0 = rd_take[0] && (rd_bank0 == BANK_ID);
      wire read1 = rd_take[1] && (rd_bank1 == BANK_ID);
      wire [GFL_BANK_ADDR_W-1:0] wr_addr = hit1 ? wr_seq1[GFL_WIN_IDX_W-1:GFL_BANK_W] :
          wr_seq0[GFL_WIN_IDX_W-1:GFL_BANK_W];
      wire [GFL_BANK_ADDR_W-1:0] rd_addr = read1 ? rd_index1[GFL_WIN_IDX_W-1:GFL_BANK_W] :
          rd_index0[GFL_WIN_IDX_W-1:GFL_BANK_W];

      assign bank_wr_busy[bank] = (ex_rs_wr_valid[0] && (wr_seq0[GFL_BANK_W-1:0] == BANK_ID)) ||
          (ex_rs_wr_valid[1] && (wr_seq1[GFL_BANK_W-1:0] == BANK_ID));

      gfl_ram_1rw #(
          .DEPTH (GFL_BANK_DEPTH),
          .WIDTH (GFL_PAYLOAD_W),
          .ADDR_W(GFL_BANK_ADDR_W)
      ) u_ram (
          .clk  (clk),
          .en   (write || read0 || read1),
          .we   (write),
          .addr (write ? wr_addr : rd_addr),
          .wdata(hit1 ? wr_payload1 : wr_payload0),
          .rdata(bank_rdata[bank])
      );
    end
  endgenerate

  // READ STAGE
  reg  [GFL_BANK_W-1:0] rd_bank_s1;
  wire [GFL_BANK_W-1:0] rd_bank1_s1 = rd_bank_s1 + BANK_ONE;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_s1 <= {PORTS{1'b0}};
      rd_bank_s1  <= {GFL_BANK_W{1'b0}};
    end else begin
      rd_valid_s1 <= lc_flush ? {PORTS{1'b0}} : rd_take;
      rd_bank_s1  <= rd_bank0;
    end
  end

  wire [GFL_PAYLOAD_W-1:0] rd_flit0_s1 = bank_rdata[rd_bank_s1];
  wire [GFL_PAYLOAD_W-1:0] rd_flit1_s1 = bank_rdata[rd_bank1_s1];

  // OUTPUT BUFFER AND CLIENT BEAT
  // The buffer and the flits arriving from the RAM form one queue in number
  // order, and the client beat takes up to two flits from its head.
  reg [GFL_PAYLOAD_W-1:0] buffer_q[0:BUFFER_DEPTH-1];
  reg [BUFFER_PTR_W-1:0] buffer_head_q;
  reg out_valid_q;
  reg [GFL_CLIENT_W-1:0] out_data_q;
  reg [GFL_SLOTS-1:0] out_user_q;
  reg [GFL_SEQ_W-1:0] out_last_q;  // highest number in the beat
  reg out_stale_q;  // beat held across a flush
  reg [GFL_SEQ_W-1:0] out_next_q;  // number of the queue head

  // No beat is loaded at the edge where a flush or a link soft reset starts,
  // so m_axis_tvalid never rises while either is in effect.
  wire out_stop = lc_flush || lc_reinit_next || cfg_link_rst_set;
  wire out_transfer = out_valid_q && m_axis_tready;
  wire out_free = !out_valid_q || m_axis_tready;
  wire out_load_ok = lc_link_up && !out_stop && out_free;

  wire [COUNT_W-1:0] load_count = !out_load_ok ? {COUNT_W{1'b0}} :
      (committed >= COUNT_TWO) ? COUNT_TWO : committed;
  wire [COUNT_W-1:0] from_read = (load_count > buffer_count_q) ? load_count - buffer_count_q :
      {COUNT_W{1'b0}};
  wire [COUNT_W-1:0] pop_count = load_count - from_read;
  wire [COUNT_W-1:0] push_count = rd_in_flight - from_read;

  wire [BUFFER_PTR_W-1:0] head_next = buffer_head_q + PTR_ONE;
  wire [BUFFER_PTR_W-1:0] tail = buffer_head_q + buffer_count_q[BUFFER_PTR_W-1:0];
  wire [BUFFER_PTR_W-1:0] tail_next = tail + PTR_ONE;

  wire [GFL_PAYLOAD_W-1:0] slot0 = (buffer_count_q != {COUNT_W{1'b0}}) ?
      buffer_q[buffer_head_q] : rd_flit0_s1;
  wire [GFL_PAYLOAD_W-1:0] slot1 = (buffer_count_q >= COUNT_TWO) ? buffer_q[head_next] :
      ((buffer_count_q == COUNT_ONE) ? rd_flit0_s1 : rd_flit1_s1);
  wire [GFL_PAYLOAD_W-1:0] push0 = (from_read == {COUNT_W{1'b0}}) ? rd_flit0_s1 : rd_flit1_s1;

  always @(posedge clk) begin
    if (push_count != {COUNT_W{1'b0}}) begin
      buffer_q[tail] <= push0;
    end
    if (push_count == COUNT_TWO) begin
      buffer_q[tail_next] <= rd_flit1_s1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_head_q  <= {BUFFER_PTR_W{1'b0}};
      buffer_count_q <= {COUNT_W{1'b0}};
      out_next_q     <= {GFL_SEQ_W{1'b0}};
    end else if (lc_flush) begin
      buffer_head_q  <= {BUFFER_PTR_W{1'b0}};
      buffer_count_q <= {COUNT_W{1'b0}};
      out_next_q     <= {GFL_SEQ_W{1'b0}};
    end else begin
      buffer_head_q  <= buffer_head_q + pop_count[BUFFER_PTR_W-1:0];
      buffer_count_q <= buffer_count_q + push_count - pop_count;
      out_next_q     <= out_next_q + {{(GFL_SEQ_W - COUNT_W) {1'b0}}, load_count};
    end
  end

  // A beat offered before a flush stays on the port until the client takes
  // it, and its numbers belong to the old session, so it never moves the
  // delivered ack.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_user_q  <= {GFL_SLOTS{1'b0}};
      out_last_q  <= {GFL_SEQ_W{1'b0}};
      out_stale_q <= 1'b0;
    end else if (lc_flush) begin
      out_valid_q <= out_valid_q && !m_axis_tready;
      out_stale_q <= 1'b1;
    end else if (out_free) begin
      out_valid_q <= (load_count != {COUNT_W{1'b0}});
      if (load_count != {COUNT_W{1'b0}}) begin
        out_user_q  <= (load_count == COUNT_TWO) ? 2'b11 : 2'b01;
        out_last_q  <= out_next_q + {{(GFL_SEQ_W - COUNT_W) {1'b0}}, load_count} - SEQ_ONE;
        out_stale_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (load_count != {COUNT_W{1'b0}}) begin
      out_data_q <= {slot1, slot0};
    end
  end

  // DELIVERED ACK AND EVENTS
  reg [GFL_SEQ_W-1:0] delivered_ack_q;
  reg [1:0] ev_rx_flits_q;
  reg [1:0] ev_dup_q;
  reg [1:0] ev_seq_err_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delivered_ack_q <= GFL_SEQ_NONE;
      ev_rx_flits_q   <= 2'd0;
      ev_dup_q        <= 2'd0;
      ev_seq_err_q    <= 2'd0;
    end else begin
      if (lc_flush) begin
        delivered_ack_q <= GFL_SEQ_NONE;
      end else if (out_transfer && !out_stale_q) begin
        delivered_ack_q <= out_last_q;
      end
      ev_rx_flits_q <= out_transfer ? (out_user_q[1] ? 2'd2 : 2'd1) : 2'd0;
      ev_dup_q      <= {1'b0, wr_dup[0]} + {1'b0, wr_dup[1]};
      ev_seq_err_q  <= {1'b0, wr_error[0]} + {1'b0, wr_error[1]};
    end
  end

  // OUTPUTS
  assign rs_expected = expected_q;
  assign rs_entered = entered_q;
  assign rs_delivered_ack = delivered_ack_q;
  assign m_axis_tvalid = out_valid_q;
  assign m_axis_tdata = out_data_q;
  assign m_axis_tuser = out_user_q;
  assign rs_ev_rx_flits = ev_rx_flits_q;
  assign rs_ev_dup = ev_dup_q;
  assign rs_ev_seq_err = ev_seq_err_q;

endmodule
