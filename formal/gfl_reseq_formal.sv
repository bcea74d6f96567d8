// Resequencer proof harness at a reduced sequence space and window
module gfl_reseq_formal (
    clk,
    rst_n,
    lc_flush,
    lc_reinit_next,
    cfg_link_rst_set,
    lc_link_up,
    wr_valid,
    wr_seq,
    wr_extra,
    m_axis_tready,
    track
);

  `include "gfl_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire lc_flush;
  input wire lc_reinit_next;
  input wire cfg_link_rst_set;
  input wire lc_link_up;
  input wire [1:0] wr_valid;
  input wire [2*GFL_SEQ_W-1:0] wr_seq;
  input wire [1:0] wr_extra;
  input wire m_axis_tready;
  input wire [GFL_SEQ_W-1:0] track;  // the one number whose data is followed, held constant

  localparam integer SEQ_W = GFL_SEQ_W;
  localparam integer SPACE = GFL_SEQ_SPACE;
  localparam [SEQ_W-1:0] WINDOW = GFL_WINDOW_MAX;
  localparam [SEQ_W-1:0] HALF = GFL_SEQ_SPACE / 2;
  localparam [SEQ_W-1:0] WAITING_MAX = 6;  // flits between E and the client
  localparam integer IDLE_W = 4;
  localparam [IDLE_W-1:0] IDLE_LIMIT = 4'd6;  // idle cycles before the next flit must leave

  // DESIGN UNDER PROOF
  // Each payload carries its own number in the low bits and one free bit, so
  // a slot holding the wrong flit or a dropped write shows in the data.
  wire [SEQ_W-1:0] seq[0:1];
  assign seq[0] = wr_seq[0+:SEQ_W];
  assign seq[1] = wr_seq[SEQ_W+:SEQ_W];
  wire [2*GFL_PAYLOAD_W-1:0] wr_payload = {wr_extra[1], seq[1], wr_extra[0], seq[0]};

  wire [SEQ_W-1:0] rs_expected;
  wire [GFL_WINDOW_MAX-1:0] rs_entered;
  wire [SEQ_W-1:0] rs_delivered_ack;
  wire m_axis_tvalid;
  wire [GFL_CLIENT_W-1:0] m_axis_tdata;
  wire [GFL_SLOTS-1:0] m_axis_tuser;
  wire [1:0] rs_ev_rx_flits;
  wire [1:0] rs_ev_dup;
  wire [1:0] rs_ev_seq_err;

  gfl_reseq u_reseq (
      .clk             (clk),
      .rst_n           (rst_n),
      .lc_flush        (lc_flush),
      .lc_reinit_next  (lc_reinit_next),
      .cfg_link_rst_set(cfg_link_rst_set),
      .lc_link_up      (lc_link_up),
      .ex_rs_wr_valid  (wr_valid),
      .ex_rs_wr_seq    (wr_seq),
      .ex_rs_wr_payload(wr_payload),
      .rs_expected     (rs_expected),
      .rs_entered      (rs_entered),
      .rs_delivered_ack(rs_delivered_ack),
      .m_axis_tvalid   (m_axis_tvalid),
      .m_axis_tready   (m_axis_tready),
      .m_axis_tdata    (m_axis_tdata),
      .m_axis_tuser    (m_axis_tuser),
      .rs_ev_rx_flits  (rs_ev_rx_flits),
      .rs_ev_dup       (rs_ev_dup),
      .rs_ev_seq_err   (rs_ev_seq_err)
  );

`ifdef FORMAL

  // REFERENCE WINDOW
  // The reference keeps every number taken and not yet delivered, with its
  // free bit, and the next number the client must see.
  reg [SPACE-1:0] held_q;
  reg [SEQ_W-1:0] track_last_q;
  reg track_extra_q;
  reg [SEQ_W-1:0] next_q;
  reg stale_q;  // the beat on the port belongs to the session before a flush
  reg [1:0] dup_q;
  reg [1:0] error_q;
  reg [IDLE_W-1:0] idle_q;
  reg started_q;

  wire transfer = m_axis_tvalid && m_axis_tready;
  wire two = m_axis_tuser[1];
  wire [SEQ_W-1:0] next1 = next_q + 1'b1;
  wire checked = transfer && !stale_q;

  reg [1:0] take;
  reg [1:0] dup;
  reg [1:0] error;
  integer port;
  always @* begin
    for (port = 0; port < 2; port = port + 1) begin
      take[port]  = 1'b0;
      dup[port]   = 1'b0;
      error[port] = 1'b0;
      if (wr_valid[port] && !lc_flush) begin
        if (seq[port] - rs_expected < WINDOW) begin
          take[port] = !held_q[seq[port]];
          dup[port]  = held_q[seq[port]];
        end else if (seq[port] - rs_expected >= HALF) begin
          dup[port] = 1'b1;
        end else begin
          error[port] = 1'b1;
        end
      end
    end
  end

  integer number;
  always @(posedge clk) begin
    if (!rst_n) begin
      held_q  <= {SPACE{1'b0}};
      next_q  <= {SEQ_W{1'b0}};
      stale_q <= 1'b0;
      dup_q   <= 2'd0;
      error_q <= 2'd0;
    end else begin
      for (number = 0; number < SPACE; number = number + 1) begin
        if (checked && (number == next_q || (two && number == next1))) begin
          held_q[number] <= 1'b0;
        end
        if ((take[0] && number == seq[0]) || (take[1] && number == seq[1])) begin
          held_q[number] <= 1'b1;
        end
      end
      if (take[0] && seq[0] == track) track_extra_q <= wr_extra[0];
      if (take[1] && seq[1] == track) track_extra_q <= wr_extra[1];
      if (checked) begin
        next_q <= two ? next_q + 2'd2 : next1;
      end
      dup_q   <= {1'b0, dup[0]} + {1'b0, dup[1]};
      error_q <= {1'b0, error[0]} + {1'b0, error[1]};
      if (lc_flush) begin
        held_q  <= {SPACE{1'b0}};
        next_q  <= {SEQ_W{1'b0}};
        stale_q <= m_axis_tvalid && !m_axis_tready;
      end else if (transfer) begin
        stale_q <= 1'b0;
      end
    end
  end

  // Cycles in which the resequencer owes the client progress
  always @(posedge clk) begin
    if (!rst_n || lc_flush || lc_reinit_next || cfg_link_rst_set || !lc_link_up ||
        wr_valid != 2'd0 || !m_axis_tready || transfer) begin
      idle_q <= {IDLE_W{1'b0}};
    end else if (idle_q != {IDLE_W{1'b1}}) begin
      idle_q <= idle_q + 1'b1;
    end
  end

  reg flush_last_q;
  reg reinit_last_q;
  reg rst_set_last_q;
  reg link_up_last_q;
  initial started_q = 1'b0;
  always @(posedge clk) begin
    started_q      <= 1'b1;
    track_last_q   <= track;
    flush_last_q   <= lc_flush;
    reinit_last_q  <= lc_reinit_next;
    rst_set_last_q <= cfg_link_rst_set;
    link_up_last_q <= lc_link_up;
  end

  // INPUTS
  // rst_n is applied once at the start, and the extractor never writes one
  // bank from both ports in a cycle. As link control drives them,
  // lc_reinit_next is high exactly one cycle ahead of every edge where
  // lc_flush rises or lc_link_up falls, and follows cfg_link_rst_set unless
  // a flush is already on its way.
  always @* begin
    if (!started_q) begin
      assume (!rst_n);
      assume (!lc_flush && !lc_reinit_next && !lc_link_up);
    end else begin
      assume (rst_n);
      assume (!lc_flush || flush_last_q || reinit_last_q);
      assume (lc_flush || !reinit_last_q);
      assume (lc_link_up || !link_up_last_q || reinit_last_q);
      assume (lc_reinit_next || lc_flush || !rst_set_last_q);
    end
    if (started_q) assume (track == track_last_q);
    if (wr_valid == 2'b11) assume (seq[0][GFL_BANK_W-1:0] != seq[1][GFL_BANK_W-1:0]);
  end

  // PROPERTIES
  always @(posedge clk) begin
    if (started_q && rst_n) begin
`ifdef RESEQ_DATA
      // each slot carries the data written for its number
      if (checked && next_q == track) begin
        assert (m_axis_tdata[0+:GFL_PAYLOAD_W] == {track_extra_q, track});
      end
      if (checked && two && next1 == track) begin
        assert (m_axis_tdata[GFL_PAYLOAD_W+:GFL_PAYLOAD_W] == {track_extra_q, track});
      end
`endif

      // release in order, each number once
      if (checked) begin
        assert (held_q[next_q]);
        if (two) assert (held_q[next1]);
      end
      assert (m_axis_tuser == 2'b01 || m_axis_tuser == 2'b11 || !m_axis_tvalid);

      // nothing taken is lost
      assert (!(held_q[next_q] && idle_q >= IDLE_LIMIT && !stale_q));
      assert (rs_expected - next_q <= WAITING_MAX);

      // duplicates and window errors are dropped and counted
      assert (rs_ev_dup == dup_q);
      assert (rs_ev_seq_err == error_q);
      assert (rs_delivered_ack == next_q - 1'b1);
    end
  end

  // HELPER INVARIANTS
  // These tie the reference to the unit's own state so that induction closes.
  // They name internal registers and are not part of the checked behaviour.
  wire [SEQ_W-1:0] in_flight = {{(SEQ_W - 1) {1'b0}}, u_reseq.u_release.rd_valid_s1[0]} +
      {{(SEQ_W - 1) {1'b0}}, u_reseq.u_release.rd_valid_s1[1]};
  wire [SEQ_W-1:0] queued = {{(SEQ_W - 3) {1'b0}}, u_reseq.u_release.buffer_count_q} + in_flight;
  wire beat_live = u_reseq.u_release.out_valid_q && !u_reseq.u_release.out_stale_q;
  wire [SEQ_W-1:0] beat_flits = !beat_live ? {SEQ_W{1'b0}} :
      (u_reseq.u_release.out_user_q[1] ? 2'd2 : 2'd1);

  integer slot;
  always @(posedge clk) begin
    if (started_q && rst_n) begin
      assert (queued <= 4);
      assert (rs_expected - u_reseq.u_release.out_next_q == queued);
      assert (u_reseq.u_release.out_next_q - next_q == beat_flits);
      assert (!beat_live || u_reseq.u_release.out_last_q == u_reseq.u_release.out_next_q - 1'b1);
      assert (!beat_live || u_reseq.u_release.out_user_q == 2'b01 || u_reseq.u_release.out_user_q == 2'b11);
      assert (stale_q == (u_reseq.u_release.out_valid_q && u_reseq.u_release.out_stale_q));
      for (slot = 0; slot < SPACE; slot = slot + 1) begin
        if (slot[SEQ_W-1:0] - next_q < rs_expected - next_q) begin
          assert (held_q[slot]);
        end else if (slot[SEQ_W-1:0] - rs_expected < WINDOW) begin
          assert (held_q[slot] == rs_entered[slot[GFL_WIN_IDX_W-1:0]]);
        end else begin
          assert (!held_q[slot]);
        end
      end
    end
  end

`ifdef RESEQ_DATA
  // Where the followed flit's data sits, stage by stage
  wire [GFL_PAYLOAD_W-1:0] track_data = {track_extra_q, track};
  wire [SEQ_W-1:0] first_read = rs_expected - in_flight;
  wire [SEQ_W-1:0] buffered = {{(SEQ_W - 3) {1'b0}}, u_reseq.u_release.buffer_count_q};
  wire [GFL_WIN_IDX_W-1:0] track_index = track[GFL_WIN_IDX_W-1:0];

  genvar bank;
  genvar word;
  generate
    for (bank = 0; bank < GFL_BANKS; bank = bank + 1) begin : g_bank
      for (word = 0; word < GFL_BANK_DEPTH; word = word + 1) begin : g_word
        always @(posedge clk) begin
          if (started_q && rst_n && held_q[track] && track - rs_expected < WINDOW &&
              track_index == word * GFL_BANKS + bank) begin
            assert (u_reseq.g_bank[bank].u_bank.u_ram.mem[word] == track_data);
          end
        end
      end
    end
  endgenerate

  // Flits of the two output slices, put back together
  wire [GFL_PAYLOAD_W-1:0] rd_flit0_s1 = {
    u_reseq.g_slice[1].u_slice.rd_flit0_s1, u_reseq.g_slice[0].u_slice.rd_flit0_s1
  };
  wire [GFL_PAYLOAD_W-1:0] rd_flit1_s1 = {
    u_reseq.g_slice[1].u_slice.rd_flit1_s1, u_reseq.g_slice[0].u_slice.rd_flit1_s1
  };
  wire [GFL_PAYLOAD_W-1:0] buffer_entry[0:3];

  genvar entry;
  generate
    for (entry = 0; entry < 4; entry = entry + 1) begin : g_entry
      assign buffer_entry[entry] = {
        u_reseq.g_slice[1].u_slice.buffer_q[entry], u_reseq.g_slice[0].u_slice.buffer_q[entry]
      };
    end
  endgenerate

  integer position;
  always @(posedge clk) begin
    if (started_q && rst_n) begin
      if (u_reseq.u_release.rd_valid_s1 != 2'b00) begin
        assert (u_reseq.rd_bank_s1 == first_read[GFL_BANK_W-1:0]);
      end
      if (u_reseq.u_release.rd_valid_s1[0] && held_q[track] && track == first_read) begin
        assert (rd_flit0_s1 == track_data);
      end
      if (u_reseq.u_release.rd_valid_s1[1] && held_q[track] && track == first_read + 1'b1) begin
        assert (rd_flit1_s1 == track_data);
      end
      for (position = 0; position < 4; position = position + 1) begin
        if (position < buffered && held_q[track] &&
            track == u_reseq.u_release.out_next_q + position[SEQ_W-1:0]) begin
          assert (buffer_entry[u_reseq.u_release.buffer_head_q + position[1:0]] == track_data);
        end
      end
      if (beat_live && held_q[track] && track == next_q) begin
        assert (m_axis_tdata[0+:GFL_PAYLOAD_W] == track_data);
      end
      if (beat_live && u_reseq.u_release.out_user_q[1] && held_q[track] && track == next1) begin
        assert (m_axis_tdata[GFL_PAYLOAD_W+:GFL_PAYLOAD_W] == track_data);
      end
    end
  end

`endif

  // held port beat, and no beat rises during a flush
  reg was_valid_q;
  reg was_waiting_q;
  reg [GFL_CLIENT_W-1:0] was_data_q;
  reg [GFL_SLOTS-1:0] was_user_q;
  always @(posedge clk) begin
    was_valid_q   <= rst_n && m_axis_tvalid;
    was_waiting_q <= rst_n && m_axis_tvalid && !m_axis_tready;
    was_data_q    <= m_axis_tdata;
    was_user_q    <= m_axis_tuser;
    if (started_q && rst_n && was_waiting_q) begin
      assert (m_axis_tvalid && m_axis_tdata == was_data_q && m_axis_tuser == was_user_q);
    end
    if (started_q && rst_n && lc_flush) begin
      assert (was_valid_q || !m_axis_tvalid);
    end
  end

`endif

endmodule
