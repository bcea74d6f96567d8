// Assertions for the resequencer
module gfl_reseq_checker (
    input logic clk,
    input logic rst_n,
    input logic lc_flush,
    input logic lc_link_up,
    input logic [1:0] ex_rs_wr_valid,
    input logic [23:0] ex_rs_wr_seq,
    input logic [1919:0] ex_rs_wr_payload,
    input logic [1:0] wr_take,
    input logic [1:0] rd_take,
    input logic [2:0] buffer_count_q,
    input logic [2:0] committed,
    input logic [2:0] load_count,
    input logic [11:0] rs_expected,
    input logic [1023:0] rs_entered,
    input logic [11:0] rs_delivered_ack,
    input logic m_axis_tvalid,
    input logic m_axis_tready,
    input logic [1919:0] m_axis_tdata,
    input logic [1:0] m_axis_tuser
);

  localparam int SEQ_SPACE = 4096;
  localparam logic [11:0] WINDOW = 12'd1024;
  localparam int PAYLOAD_W = 960;
  localparam int SIG_W = 32;
  localparam logic [2:0] BUFFER_DEPTH = 3'd4;
  localparam logic [11:0] SEQ_NONE = 12'hfff;

  function automatic logic [SIG_W-1:0] signature(input logic [PAYLOAD_W-1:0] payload);
    logic [SIG_W-1:0] sig = '0;
    for (int word = 0; word < PAYLOAD_W / SIG_W; word++) begin
      sig = {sig[SIG_W-2:0], sig[SIG_W-1]} ^ payload[word*SIG_W+:SIG_W];
    end
    return sig;
  endfunction

  wire [11:0] wr_seq[2];
  assign wr_seq[0] = ex_rs_wr_seq[11:0];
  assign wr_seq[1] = ex_rs_wr_seq[23:12];
  wire [11:0] wr_ahead[2];
  assign wr_ahead[0] = wr_seq[0] - rs_expected;
  assign wr_ahead[1] = wr_seq[1] - rs_expected;
  wire [11:0] expected_plus1 = rs_expected + 12'd1;
  wire transfer = m_axis_tvalid && m_axis_tready;

  // INPUT CONTRACT
  a_write_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
      ex_rs_wr_valid == 2'b11 |-> wr_seq[0][1:0] != wr_seq[1][1:0]);

  // WINDOW AND OCCUPANCY
  for (genvar port = 0; port < 2; port++) begin : g_port
    a_take_in_window :
    assert property (@(posedge clk) disable iff (!rst_n) wr_take[port] |-> wr_ahead[port] < WINDOW);

    a_take_new :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_take[port] |-> !rs_entered[wr_seq[port][9:0]]);

    a_take_offered :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_take[port] |-> ex_rs_wr_valid[port] && !lc_flush);
  end

  a_read_entered :
  assert property (@(posedge clk) disable iff (!rst_n) rd_take[0] |-> rs_entered[rs_expected[9:0]]);

  a_read_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_take[1] |-> rd_take[0] && rs_entered[expected_plus1[9:0]]);

  a_buffer_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      buffer_count_q <= BUFFER_DEPTH && committed <= BUFFER_DEPTH);

  // OUT OF UP
  // DATA is entered only while UP, and every flush empties the window, so a
  // side in INIT holds no entered number and E is back at 0.
  a_empty_out_of_up :
  assert property (@(posedge clk) disable iff (!rst_n)
      !lc_link_up && !lc_flush |-> rs_entered == '0 && rs_expected == '0);

  // CLIENT PORT
  a_axis_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=>
      m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tuser
  ));

  a_axis_user :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid |-> m_axis_tuser == 2'b01 || m_axis_tuser == 2'b11);

  a_no_offer_while_down :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lc_flush || !lc_link_up) && (!m_axis_tvalid || m_axis_tready) |=> !m_axis_tvalid);

  // SHADOW OF THE FLITS TAKEN
  // Every taken number keeps a signature of its payload until it is loaded
  // into the client beat, so each number leaves once, in order, intact.
  logic [SEQ_SPACE-1:0] held_q;
  logic [SIG_W-1:0] sig_q[SEQ_SPACE];
  logic [11:0] load_next_q;
  logic [11:0] beat_first_q;
  logic [1:0] beat_user_q;
  logic [SIG_W-1:0] beat_sig0_q;
  logic [SIG_W-1:0] beat_sig1_q;
  logic beat_stale_q;
  logic [11:0] delivered_q;

  wire loading = (load_count != 3'd0);
  wire [11:0] load_second = load_next_q + 12'd1;

  always_ff @(posedge clk) begin
    for (int port = 0; port < 2; port++) begin
      if (wr_take[port]) begin
        sig_q[wr_seq[port]] <= signature(ex_rs_wr_payload[port*PAYLOAD_W+:PAYLOAD_W]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      load_next_q <= '0;
      beat_first_q <= '0;
      beat_user_q <= 2'b00;
      beat_sig0_q <= '0;
      beat_sig1_q <= '0;
      beat_stale_q <= 1'b0;
      delivered_q <= SEQ_NONE;
    end else if (lc_flush) begin
      held_q <= '0;
      load_next_q <= '0;
      beat_stale_q <= 1'b1;
      delivered_q <= SEQ_NONE;
    end else begin
      for (int port = 0; port < 2; port++) begin
        if (wr_take[port]) begin
          held_q[wr_seq[port]] <= 1'b1;
        end
      end
      if (loading) begin
        held_q[load_next_q] <= 1'b0;
        if (load_count == 3'd2) begin
          held_q[load_second] <= 1'b0;
        end
        load_next_q  <= load_next_q + 12'(load_count);
        beat_first_q <= load_next_q;
        beat_user_q  <= (load_count == 3'd2) ? 2'b11 : 2'b01;
        beat_sig0_q  <= sig_q[load_next_q];
        beat_sig1_q  <= sig_q[load_second];
        beat_stale_q <= 1'b0;
      end
      if (transfer && !beat_stale_q) begin
        delivered_q <= beat_first_q + (m_axis_tuser[1] ? 12'd1 : 12'd0);
      end
    end
  end

  a_load_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      loading |-> held_q[load_next_q] && (load_count == 3'd1 || held_q[load_second]));

  a_load_count :
  assert property (@(posedge clk) disable iff (!rst_n) load_count <= 3'd2);

  a_beat_user :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid |-> m_axis_tuser == beat_user_q);

  a_beat_slot0 :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> signature(
      m_axis_tdata[0+:PAYLOAD_W]
  ) == beat_sig0_q);

  a_beat_slot1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && m_axis_tuser[1] |->
      signature(
      m_axis_tdata[PAYLOAD_W+:PAYLOAD_W]
  ) == beat_sig1_q);

  a_beat_follows_ack :
  assert property (@(posedge clk) disable iff (!rst_n)
      transfer && !beat_stale_q |-> beat_first_q == rs_delivered_ack + 12'd1);

  a_delivered_ack :
  assert property (@(posedge clk) disable iff (!rst_n) rs_delivered_ack == delivered_q);

  // COVER
  c_write_read_bank :
  cover property (@(posedge clk) disable iff (!rst_n)
      lc_link_up && rs_entered[rs_expected[9:0]] &&
      ((ex_rs_wr_valid[0] && wr_seq[0][1:0] == rs_expected[1:0]) ||
       (ex_rs_wr_valid[1] && wr_seq[1][1:0] == rs_expected[1:0])));

  c_two_flit_beat :
  cover property (@(posedge clk) disable iff (!rst_n) transfer && m_axis_tuser == 2'b11);

  c_beat_held_over_flush :
  cover property (@(posedge clk) disable iff (!rst_n) transfer && beat_stale_q);

endmodule

// The buffer counts are held in the release control
bind gfl_reseq gfl_reseq_checker u_chk (
    .buffer_count_q(u_release.buffer_count_q),
    .committed(u_release.committed),
    .load_count(u_release.load_count),
    .*
);
