// Replay buffer proof harness at a reduced sequence space and flit width
module gfl_replay_formal (
    clk,
    rst_n,
    lc_flush,
    cfg_holdoff_period,
    cfg_ack_timeout,
    wr_valid,
    wr_tag,
    sp_next_seq,
    ex_peer_ack_valid,
    ex_peer_ack,
    ex_peer_ack_strict,
    ex_nak_rx_valid,
    ex_nak_rx_base,
    ex_nak_rx_map,
    sp_rb_rp_ready,
    track
);

  `include "gfl_defs.vh"

  localparam integer SEQ_W = GFL_SEQ_W;
  localparam integer TAG_W = GFL_FLIT_W - GFL_SEQ_W;
  localparam integer SLOTS = GFL_WINDOW_MAX;
  localparam [SEQ_W:0] WINDOW = GFL_WINDOW_MAX;
  localparam [SEQ_W-1:0] SEQ_ONE = 1;

  input wire clk;
  input wire rst_n;
  input wire lc_flush;
  input wire [GFL_TIMER_W-1:0] cfg_holdoff_period;
  input wire [GFL_TIMER_W-1:0] cfg_ack_timeout;
  input wire [1:0] wr_valid;
  input wire [2*TAG_W-1:0] wr_tag;
  input wire [SEQ_W-1:0] sp_next_seq;
  input wire [1:0] ex_peer_ack_valid;
  input wire [2*SEQ_W-1:0] ex_peer_ack;
  input wire [1:0] ex_peer_ack_strict;
  input wire ex_nak_rx_valid;
  input wire [SEQ_W-1:0] ex_nak_rx_base;
  input wire [GFL_NAK_MAP_W-1:0] ex_nak_rx_map;
  input wire [1:0] sp_rb_rp_ready;
  input wire [SEQ_W-1:0] track;  // the one number whose payload is followed, held constant

  // DESIGN UNDER PROOF
  // The sprayer writes the numbers in order from 0 after every flush. Each
  // flit carries its own number in the low bits and a free tag above it.
  reg [SEQ_W-1:0] stored_q;  // next number to be written
  wire [SEQ_W-1:0] stored1 = stored_q + SEQ_ONE;
  wire [2*SEQ_W-1:0] wr_seq = {stored1, stored_q};
  wire [2*GFL_FLIT_W-1:0] wr_flit = {wr_tag[TAG_W+:TAG_W], stored1, wr_tag[0+:TAG_W], stored_q};

  wire [SEQ_W-1:0] rb_oldest;
  wire [1:0] rb_rp_valid;
  wire [2*SEQ_W-1:0] rb_rp_seq;
  wire [2*GFL_FLIT_W-1:0] rb_rp_flit;
  wire rb_ev_nak_drop;
  wire rb_ev_ack_timeout;
  wire rb_ev_ack_err;

  gfl_replay u_replay (
      .clk               (clk),
      .rst_n             (rst_n),
      .lc_flush          (lc_flush),
      .cfg_holdoff_period(cfg_holdoff_period),
      .cfg_ack_timeout   (cfg_ack_timeout),
      .sp_rb_wr_valid    (wr_valid),
      .sp_rb_wr_seq      (wr_seq),
      .sp_rb_wr_flit     (wr_flit),
      .sp_next_seq       (sp_next_seq),
      .rb_oldest         (rb_oldest),
      .ex_peer_ack_valid (ex_peer_ack_valid),
      .ex_peer_ack       (ex_peer_ack),
      .ex_peer_ack_strict(ex_peer_ack_strict),
      .ex_nak_rx_valid   (ex_nak_rx_valid),
      .ex_nak_rx_base    (ex_nak_rx_base),
      .ex_nak_rx_map     (ex_nak_rx_map),
      .rb_rp_valid       (rb_rp_valid),
      .sp_rb_rp_ready    (sp_rb_rp_ready),
      .rb_rp_seq         (rb_rp_seq),
      .rb_rp_flit        (rb_rp_flit),
      .rb_ev_nak_drop    (rb_ev_nak_drop),
      .rb_ev_ack_timeout (rb_ev_ack_timeout),
      .rb_ev_ack_err     (rb_ev_ack_err)
  );

`ifdef FORMAL

  // REFERENCE
  // Numbers written since the flush, the number each slot was last written
  // with, and the tag of the followed number's first write.
  reg started_q;
  reg [SEQ_W-1:0] track_last_q;
  reg [SEQ_W-1:0] next_last_q;
  reg [SLOTS-1:0] slot_valid_q;
  reg [SEQ_W-1:0] slot_seq_q[0:SLOTS-1];
  reg track_seen_q;
  reg track_again_q;  // written a second time, so a replay may carry either flit
  reg [TAG_W-1:0] track_tag_q;

  wire [1:0] wr_count = {1'b0, wr_valid[0]} + {1'b0, wr_valid[1]};
  wire [GFL_WIN_IDX_W-1:0] slot0 = stored_q[GFL_WIN_IDX_W-1:0];
  wire [GFL_WIN_IDX_W-1:0] slot1 = stored1[GFL_WIN_IDX_W-1:0];

  initial started_q = 1'b0;
  always @(posedge clk) begin
    started_q    <= 1'b1;
    track_last_q <= track;
  end

  integer slot;
  always @(posedge clk) begin
    if (!rst_n || lc_flush) begin
      stored_q      <= {SEQ_W{1'b0}};
      next_last_q   <= {SEQ_W{1'b0}};
      slot_valid_q  <= {SLOTS{1'b0}};
      track_seen_q  <= 1'b0;
      track_again_q <= 1'b0;
    end else begin
      stored_q    <= stored_q + {{(SEQ_W - 2) {1'b0}}, wr_count};
      next_last_q <= sp_next_seq;
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if ((wr_valid[0] && slot0 == slot) || (wr_valid[1] && slot1 == slot)) begin
          slot_valid_q[slot] <= 1'b1;
        end
      end
      if (wr_valid[0] && stored_q == track) begin
        track_seen_q  <= 1'b1;
        track_again_q <= track_seen_q;
        if (!track_seen_q) track_tag_q <= wr_tag[0+:TAG_W];
      end
      if (wr_valid[1] && stored1 == track) begin
        track_seen_q  <= 1'b1;
        track_again_q <= track_seen_q;
        if (!track_seen_q) track_tag_q <= wr_tag[TAG_W+:TAG_W];
      end
    end
    if (wr_valid[0]) slot_seq_q[slot0] <= stored_q;
    if (wr_valid[1]) slot_seq_q[slot1] <= stored1;
  end

  // INPUTS
  // rst_n is applied once at the start. The sprayer writes nothing during a
  // flush, keeps every written number within the window of O, and moves N
  // forward over written numbers only. Port 1 of the replay is taken only
  // with port 0.
  always @* begin
    if (!started_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
      assume (track == track_last_q);
    end
    assume (wr_valid != 2'b10);
    assume (!lc_flush || wr_valid == 2'b00);
    assume ({1'b0, stored_q - rb_oldest} + {{(SEQ_W - 1) {1'b0}}, wr_count} <= WINDOW);
    assume (sp_next_seq - next_last_q <= stored_q - next_last_q);
    assume (!sp_rb_rp_ready[1] || sp_rb_rp_ready[0]);
  end

  // PROPERTIES
  reg flush_q;
  reg [SEQ_W-1:0] oldest_q;
  reg [SEQ_W-1:0] span_q;
  reg [1:0] ack_valid_q;
  reg [2*SEQ_W-1:0] ack_q;
  always @(posedge clk) begin
    flush_q     <= !rst_n || lc_flush;
    oldest_q    <= rb_oldest;
    span_q      <= sp_next_seq - rb_oldest;
    ack_valid_q <= ex_peer_ack_valid;
    ack_q       <= ex_peer_ack;
  end

  wire [SEQ_W-1:0] new_last = rb_oldest - SEQ_ONE;
  wire [SEQ_W-1:0] ack0_q = ack_q[0+:SEQ_W];
  wire [SEQ_W-1:0] ack1_q = ack_q[SEQ_W+:SEQ_W];
  wire covered = (ack_valid_q[0] && ack0_q == new_last) || (ack_valid_q[1] && ack1_q == new_last);

  wire [SEQ_W-1:0] rp_seq0 = rb_rp_seq[0+:SEQ_W];
  wire [SEQ_W-1:0] rp_seq1 = rb_rp_seq[SEQ_W+:SEQ_W];
  wire [GFL_FLIT_W-1:0] rp_flit0 = rb_rp_flit[0+:GFL_FLIT_W];
  wire [GFL_FLIT_W-1:0] rp_flit1 = rb_rp_flit[GFL_FLIT_W+:GFL_FLIT_W];
  wire track_known = track_seen_q && !track_again_q;

  wire [GFL_WIN_IDX_W-1:0] read_slot = u_replay.read_seq[GFL_WIN_IDX_W-1:0];
  wire [GFL_BANK_W-1:0] read_bank = u_replay.read_seq[GFL_BANK_W-1:0];
  wire bank_written = (wr_valid[0] && stored_q[GFL_BANK_W-1:0] == read_bank) ||
      (wr_valid[1] && stored1[GFL_BANK_W-1:0] == read_bank);

  always @(posedge clk) begin
    if (started_q && rst_n) begin
      // O moves only to one past a cumulative ack of the last cycle in [O, N-1]
      if (flush_q) begin
        assert (rb_oldest == {SEQ_W{1'b0}});
      end else if (rb_oldest != oldest_q) begin
        assert (covered && new_last - oldest_q < span_q);
      end

      // a replay carries the flit stored for its number
      if (rb_rp_valid[1]) assert (rb_rp_valid[0]);
      if (rb_rp_valid[0]) assert (rp_flit0[0+:SEQ_W] == rp_seq0);
      if (rb_rp_valid[1]) assert (rp_flit1[0+:SEQ_W] == rp_seq1);
      if (rb_rp_valid[0] && track_known && rp_seq0 == track) begin
        assert (rp_flit0[SEQ_W+:TAG_W] == track_tag_q);
      end
      if (rb_rp_valid[1] && track_known && rp_seq1 == track) begin
        assert (rp_flit1[SEQ_W+:TAG_W] == track_tag_q);
      end

      // a read finds its slot holding its own number, with no write beside it
      if (u_replay.issue) begin
        assert (!lc_flush);
        assert (slot_valid_q[read_slot] && slot_seq_q[read_slot] == u_replay.read_seq);
        assert (!bank_written);
      end
    end
  end

  // CANDIDATE CHECK
  // A candidate is read only while it is in [O, N), with O after this cycle's
  // acks and N as it stands, and its holdoff bit is clear. One that fails the
  // check is skipped without a read, and one that passes is never dropped.
  reg cand_issue_q;
  reg cand_skip_q;
  reg cand_wait_q;
  reg [SEQ_W-1:0] cand_seq_q;
  reg [SEQ_W-1:0] cand_next_q;
  reg cand_held_q;
  always @(posedge clk) begin
    cand_issue_q <= rst_n && !lc_flush && u_replay.u_ctrl.cand_issue;
    cand_skip_q  <= rst_n && !lc_flush && u_replay.cand_done && !u_replay.u_ctrl.cand_issue;
    cand_wait_q  <= rst_n && !lc_flush && u_replay.cand_valid && !u_replay.cand_done;
    cand_seq_q   <= u_replay.cand_seq;
    cand_next_q  <= sp_next_seq;
    cand_held_q  <= u_replay.held[u_replay.cand_seq[GFL_WIN_IDX_W-1:0]];
  end

  wire cand_live = cand_seq_q - rb_oldest < cand_next_q - rb_oldest;

  always @(posedge clk) begin
    if (started_q && rst_n) begin
      if (cand_issue_q || cand_wait_q) assert (cand_live && !cand_held_q);
      if (cand_skip_q) assert (!cand_live || cand_held_q);
    end
  end

  // HELPER INVARIANTS
  // These tie the reference to the unit's own state so that induction closes.
  // They name internal registers and are not part of the checked behaviour.
  localparam integer OUT_DEPTH = 4;

  wire [SEQ_W-1:0] outstanding = stored_q - rb_oldest;
  wire [GFL_FLIT_W-1:0] landing = u_replay.u_output.land_flit;
  wire [2:0] out_full = u_replay.u_output.out_full_q;
  wire [1:0] out_head = u_replay.u_output.out_head_q;

  function automatic flit_ok(input [GFL_FLIT_W-1:0] flit, input [SEQ_W-1:0] number);
    flit_ok = flit[0+:SEQ_W] == number && (number != track || track_seen_q) &&
        (!track_known || number != track || flit[SEQ_W+:TAG_W] == track_tag_q);
  endfunction

  integer offset;
  integer entry;
  reg [SEQ_W-1:0] number;
  reg [1:0] position;
  always @(posedge clk) begin
    if (started_q && rst_n) begin
      assert ({1'b0, outstanding} <= WINDOW);
      assert (next_last_q - rb_oldest <= outstanding);
      for (offset = 0; offset < SLOTS; offset = offset + 1) begin
        number = rb_oldest + offset[SEQ_W-1:0];
        if (offset[SEQ_W-1:0] < outstanding) begin
          assert (slot_valid_q[number[GFL_WIN_IDX_W-1:0]]);
          assert (slot_seq_q[number[GFL_WIN_IDX_W-1:0]] == number);
        end
      end
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (slot_valid_q[slot]) begin
          assert (slot_seq_q[slot][GFL_WIN_IDX_W-1:0] == slot[GFL_WIN_IDX_W-1:0]);
        end
      end

      if (u_replay.u_output.read_valid_q) assert (flit_ok(landing, u_replay.u_output.read_seq_q));

      assert (out_full <= OUT_DEPTH);
      assert (u_replay.u_output.out_count_q <= OUT_DEPTH);
      assert ({1'b0, u_replay.u_output.out_count_q} == {1'b0, out_full} + {3'b000, u_replay.u_output.read_valid_q});
      assert (u_replay.u_output.out_tail_q == out_head + out_full[1:0]);
      assert (u_replay.u_output.out_second_q == out_head + {1'b0, u_replay.u_output.copy_q});
      assert (!u_replay.u_output.copy_q || out_full != 3'd0);
      assert (u_replay.u_output.offer_q[0] == (out_full != 3'd0));
      assert (u_replay.u_output.offer_q[1] == (out_full > 3'd1 || (out_full == 3'd1 && !u_replay.u_output.copy_q)));
      for (entry = 0; entry < OUT_DEPTH; entry = entry + 1) begin
        position = entry[1:0] - out_head;
        if ({1'b0, position} < out_full) begin
          assert (flit_ok(
              u_replay.u_output.out_flit_q[entry*GFL_FLIT_W+:GFL_FLIT_W],
              u_replay.u_output.out_seq_q[entry*SEQ_W+:SEQ_W]
          ));
        end
      end
    end
  end

  // Each stored word against the slot it serves
  genvar bank;
  genvar word;
  generate
    for (bank = 0; bank < GFL_BANKS; bank = bank + 1) begin : g_bank
      for (word = 0; word < GFL_BANK_DEPTH; word = word + 1) begin : g_word
        localparam integer SLOT = word * GFL_BANKS + bank;
        always @(posedge clk) begin
          if (started_q && rst_n && slot_valid_q[SLOT]) begin
            assert (flit_ok(u_replay.g_bank[bank].u_bank.u_ram.mem[word], slot_seq_q[SLOT]));
          end
        end
      end
    end
  endgenerate

`endif

endmodule
