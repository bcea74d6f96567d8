// Resequencer release control: read stage, output buffer count and client beat
module gfl_reseq_release (
    clk,
    rst_n,
    lc_flush,
    lc_reinit_next,
    cfg_link_rst_set,
    lc_link_up,
    rd_take,
    rd_bank,
    rd_room,
    rd_bank_s1,
    buffer_head,
    buffer_count,
    from_read,
    push_count,
    load,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tuser,
    delivered_ack,
    ev_rx_flits
);

  `include "gfl_defs.vh"

  localparam integer PORTS = 2;
  localparam integer BUFFER_PTR_W = 2;
  localparam integer COUNT_W = 3;  // holds 0 to the buffer depth of 4
  localparam [GFL_SEQ_W-1:0] SEQ_ONE = 1;
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam [COUNT_W-1:0] COUNT_TWO = 2;
  localparam [COUNT_W-1:0] COUNT_FULL = 3'd4;
  localparam [GFL_EVENT_COUNT_W-1:0] EVENT_ONE = 1;
  localparam [GFL_EVENT_COUNT_W-1:0] EVENT_TWO = 2;

  input wire clk;
  input wire rst_n;
  input wire lc_flush;
  input wire lc_reinit_next;
  input wire cfg_link_rst_set;
  input wire lc_link_up;
  input wire [PORTS-1:0] rd_take;
  input wire [GFL_BANK_W-1:0] rd_bank;  // bank of the first read
  output wire [PORTS-1:0] rd_room;  // bit k: room for k+1 more flits
  output wire [GFL_BANK_W-1:0] rd_bank_s1;
  output wire [BUFFER_PTR_W-1:0] buffer_head;
  output wire [COUNT_W-1:0] buffer_count;
  output wire [COUNT_W-1:0] from_read;  // beat flits taken straight from the reads
  output wire [COUNT_W-1:0] push_count;
  output wire load;
  output wire m_axis_tvalid;
  input wire m_axis_tready;
  output wire [GFL_SLOTS-1:0] m_axis_tuser;
  output wire [GFL_SEQ_W-1:0] delivered_ack;
  output wire [GFL_EVENT_COUNT_W-1:0] ev_rx_flits;

  // STATE
  reg [PORTS-1:0] rd_valid_s1;
  reg [GFL_BANK_W-1:0] rd_bank_q;
  reg [BUFFER_PTR_W-1:0] buffer_head_q;
  reg [COUNT_W-1:0] buffer_count_q;

  // BUFFER ROOM
  wire [COUNT_W-1:0] rd_in_flight = {{(COUNT_W - 1) {1'b0}}, rd_valid_s1[0]} +
      {{(COUNT_W - 1) {1'b0}}, rd_valid_s1[1]};
  wire [COUNT_W-1:0] committed = buffer_count_q + rd_in_flight;

  assign rd_room = {committed < COUNT_FULL - COUNT_ONE, committed < COUNT_FULL};

  // READ STAGE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_s1 <= {PORTS{1'b0}};
      rd_bank_q   <= {GFL_BANK_W{1'b0}};
    end else begin
      rd_valid_s1 <= lc_flush ? {PORTS{1'b0}} : rd_take;
      rd_bank_q   <= rd_bank;
    end
  end

  // OUTPUT BUFFER AND CLIENT BEAT
  // The buffer and the flits arriving from the RAM form one queue in number
  // order, and the client beat takes up to two flits from its head.
  reg out_valid_q;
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
  assign from_read = (load_count > buffer_count_q) ? load_count - buffer_count_q : {COUNT_W{1'b0}};
  wire [COUNT_W-1:0] pop_count = load_count - from_read;
  assign push_count = rd_in_flight - from_read;
  assign load = (load_count != {COUNT_W{1'b0}});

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
      out_valid_q <= load;
      if (load) begin
        out_user_q  <= (load_count == COUNT_TWO) ? 2'b11 : 2'b01;
        out_last_q  <= out_next_q + {{(GFL_SEQ_W - COUNT_W) {1'b0}}, load_count} - SEQ_ONE;
        out_stale_q <= 1'b0;
      end
    end
  end

  // DELIVERED ACK AND EVENTS
  reg [GFL_SEQ_W-1:0] delivered_ack_q;
  reg [GFL_EVENT_COUNT_W-1:0] ev_rx_flits_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delivered_ack_q <= GFL_SEQ_NONE;
      ev_rx_flits_q   <= {GFL_EVENT_COUNT_W{1'b0}};
    end else begin
      if (lc_flush) begin
        delivered_ack_q <= GFL_SEQ_NONE;
      end else if (out_transfer && !out_stale_q) begin
        delivered_ack_q <= out_last_q;
      end
      ev_rx_flits_q <= !out_transfer ? {GFL_EVENT_COUNT_W{1'b0}} :
          (out_user_q[1] ? EVENT_TWO : EVENT_ONE);
    end
  end

  // OUTPUTS
  assign rd_bank_s1 = rd_bank_q;
  assign buffer_head = buffer_head_q;
  assign buffer_count = buffer_count_q;
  assign m_axis_tvalid = out_valid_q;
  assign m_axis_tuser = out_user_q;
  assign delivered_ack = delivered_ack_q;
  assign ev_rx_flits = ev_rx_flits_q;

endmodule
