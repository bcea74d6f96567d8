// New-flit buffer proof harness: numbering, room, order and the window
module gfl_spray_ingress_formal (
    clk,
    rst_n,
    lc_flush,
    lc_reinit_next,
    cfg_link_rst_set,
    lc_link_up,
    lc_epoch,
    s_axis_tvalid,
    s_axis_tdata,
    s_axis_tuser,
    cfg_window,
    rb_oldest,
    new_pop,
    track
);

  `include "gfl_defs.vh"

  localparam integer TAG_W = 8;
  localparam [3:0] DEPTH = 8;
  localparam [GFL_SEQ_W-1:0] SEQ_ONE = 1;
  localparam [GFL_WINDOW_W-1:0] WINDOW_MIN = 2;

  input wire clk;
  input wire rst_n;
  input wire lc_flush;
  input wire lc_reinit_next;
  input wire cfg_link_rst_set;
  input wire lc_link_up;
  input wire [GFL_EPOCH_W-1:0] lc_epoch;
  input wire s_axis_tvalid;
  input wire [GFL_CLIENT_W-1:0] s_axis_tdata;
  input wire [GFL_SLOTS-1:0] s_axis_tuser;
  input wire [GFL_WINDOW_W-1:0] cfg_window;
  input wire [GFL_SEQ_W-1:0] rb_oldest;
  input wire [1:0] new_pop;
  input wire [GFL_SEQ_W-1:0] track;  // the one number whose payload is followed, held constant

  wire s_axis_tready;
  wire [1:0] sp_rb_wr_valid;
  wire [2*GFL_SEQ_W-1:0] sp_rb_wr_seq;
  wire [2*GFL_FLIT_W-1:0] sp_rb_wr_flit;
  wire [3:0] new_count;
  wire [2*GFL_FLIT_W-1:0] new_flit;
  wire [1:0] sp_ev_tx_flits;

  gfl_spray_ingress u_ingress (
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
      .sp_rb_wr_seq    (sp_rb_wr_seq),
      .sp_rb_wr_flit   (sp_rb_wr_flit),
      .new_count       (new_count),
      .new_flit        (new_flit),
      .new_pop         (new_pop),
      .sp_ev_tx_flits  (sp_ev_tx_flits)
  );

`ifdef FORMAL

  reg started_q;
  reg flush_last_q;
  reg reinit_last_q;
  reg link_up_last_q;
  initial started_q = 1'b0;
  always @(posedge clk) begin
    started_q      <= 1'b1;
    flush_last_q   <= lc_flush;
    reinit_last_q  <= lc_reinit_next;
    link_up_last_q <= lc_link_up;
  end

  // REFERENCE COUNTS
  // Numbers taken from the client, handed to dispatch and written to the
  // replay buffer since the last flush.
  reg [GFL_SEQ_W-1:0] taken_q;
  reg [GFL_SEQ_W-1:0] dispatched_q;
  reg [GFL_SEQ_W-1:0] stored_q;
  reg [GFL_SEQ_W-1:0] oldest_q;
  reg [GFL_SEQ_W-1:0] track_last_q;
  reg [GFL_WINDOW_W-1:0] window_last_q;
  reg track_seen_q;
  reg [TAG_W-1:0] track_tag_q;

  wire accept = s_axis_tvalid && s_axis_tready;
  wire [1:0] accept_count = accept ? ({1'b0, s_axis_tuser[0]} + {1'b0, s_axis_tuser[1]}) : 2'd0;
  wire [TAG_W-1:0] slot0_tag = s_axis_tdata[0+:TAG_W];
  wire [TAG_W-1:0] slot1_tag = s_axis_tdata[GFL_PAYLOAD_W+:TAG_W];
  wire [TAG_W-1:0] first_tag = s_axis_tuser[0] ? slot0_tag : slot1_tag;
  wire [GFL_SEQ_W-1:0] taken1 = taken_q + SEQ_ONE;
  wire [1:0] stored_count = {1'b0, sp_rb_wr_valid[0]} + {1'b0, sp_rb_wr_valid[1]};
  wire [GFL_WINDOW_W-1:0] window_eff = (cfg_window < WINDOW_MIN) ? WINDOW_MIN : cfg_window;

  function [GFL_SEQ_W-1:0] seq_of(input [GFL_FLIT_W-1:0] flit);
    seq_of = flit[GFL_HDR_SEQ_LSB+:GFL_SEQ_W];
  endfunction

  function [TAG_W-1:0] tag_of(input [GFL_FLIT_W-1:0] flit);
    tag_of = flit[GFL_PAYLOAD_LSB+:TAG_W];
  endfunction

  always @(posedge clk) begin
    track_last_q  <= track;
    window_last_q <= cfg_window;
    if (!rst_n || lc_flush) begin
      taken_q      <= {GFL_SEQ_W{1'b0}};
      dispatched_q <= {GFL_SEQ_W{1'b0}};
      stored_q     <= {GFL_SEQ_W{1'b0}};
      oldest_q     <= {GFL_SEQ_W{1'b0}};
      track_seen_q <= 1'b0;
    end else begin
      taken_q      <= taken_q + {{(GFL_SEQ_W - 2) {1'b0}}, accept_count};
      dispatched_q <= dispatched_q + {{(GFL_SEQ_W - 2) {1'b0}}, new_pop};
      stored_q     <= stored_q + {{(GFL_SEQ_W - 2) {1'b0}}, stored_count};
      oldest_q     <= rb_oldest;
      if (accept && s_axis_tuser != 2'b00 && track == taken_q) begin
        track_seen_q <= 1'b1;
        track_tag_q  <= first_tag;
      end
      if (accept && s_axis_tuser == 2'b11 && track == taken1) begin
        track_seen_q <= 1'b1;
        track_tag_q  <= slot1_tag;
      end
    end
  end

  // INPUTS
  // Dispatch takes only flits that are waiting, the replay buffer's oldest
  // number moves forward and never past the next number, and it is 0 after
  // rst_n and every flush, as the replay buffer keeps it.
  // Link control raises lc_reinit_next exactly one cycle ahead of every edge
  // where lc_flush rises or lc_link_up falls. cfg_link_rst_set is left free,
  // because it can only take tready down.
  always @* begin
    if (!started_q) begin
      assume (!rst_n);
      assume (!lc_flush && !lc_reinit_next && !lc_link_up);
    end else begin
      assume (rst_n);
      assume (track == track_last_q);
      assume (cfg_window == window_last_q);
      assume (!lc_flush || flush_last_q || reinit_last_q);
      assume (lc_flush || !reinit_last_q);
      assume (lc_link_up || !link_up_last_q || reinit_last_q);
    end
    assume (new_pop <= 2'd2);
    assume ({2'b00, new_pop} <= new_count);
    assume (rb_oldest - oldest_q <= taken_q - oldest_q);
  end

  // PROPERTIES
  always @(posedge clk) begin
    if (started_q && rst_n) begin
      // no overflow, the waiting flits in number order
      assert (new_count <= DEPTH);
      if (new_count != 4'd0) assert (seq_of(new_flit[0+:GFL_FLIT_W]) == dispatched_q);
      if (new_count >= 4'd2)
        assert (seq_of(new_flit[GFL_FLIT_W+:GFL_FLIT_W]) == dispatched_q + SEQ_ONE);

      // replay buffer writes in number order, port 0 first
      if (sp_rb_wr_valid[1]) assert (sp_rb_wr_valid[0]);
      if (sp_rb_wr_valid[0]) assert (sp_rb_wr_seq[0+:GFL_SEQ_W] == stored_q);
      if (sp_rb_wr_valid[1]) assert (sp_rb_wr_seq[GFL_SEQ_W+:GFL_SEQ_W] == stored_q + SEQ_ONE);

      // each flit keeps the payload the client gave its number
      if (track_seen_q && new_count != 4'd0 && dispatched_q == track) begin
        assert (tag_of(new_flit[0+:GFL_FLIT_W]) == track_tag_q);
      end
      if (track_seen_q && new_count >= 4'd2 && dispatched_q + SEQ_ONE == track) begin
        assert (tag_of(new_flit[GFL_FLIT_W+:GFL_FLIT_W]) == track_tag_q);
      end
      if (track_seen_q && sp_rb_wr_valid[0] && stored_q == track) begin
        assert (tag_of(sp_rb_wr_flit[0+:GFL_FLIT_W]) == track_tag_q);
      end
      if (track_seen_q && sp_rb_wr_valid[1] && stored_q + SEQ_ONE == track) begin
        assert (tag_of(sp_rb_wr_flit[GFL_FLIT_W+:GFL_FLIT_W]) == track_tag_q);
      end

      // the window and the link state gate the client
      assert ({1'b0, taken_q - rb_oldest} <= {1'b0, window_eff});
      if (s_axis_tready) assert (lc_link_up && !lc_flush);
      if (lc_flush) assert (sp_rb_wr_valid == 2'b00);
    end
  end

`ifdef INGRESS_HELPERS
  // HELPER INVARIANTS
  // Where each number sits, for induction. They name internal registers.
  wire [1:0] staged = {1'b0, u_ingress.u_intake.in_valid_q[0]} + {1'b0, u_ingress.u_intake.in_valid_q[1]};
  wire [1:0] presented = {1'b0, u_ingress.u_intake.rb_wr_valid_q[0]} + {1'b0, u_ingress.u_intake.rb_wr_valid_q[1]};
  wire [GFL_SEQ_W-1:0] buffered_next = taken_q - {{(GFL_SEQ_W - 2) {1'b0}}, staged};

  // The buffer entries gathered from the slices
  wire [GFL_NEWBUF_DEPTH*GFL_FLIT_W-1:0] buf_entries;

  genvar slice;
  genvar entry;
  for (slice = 0; slice < GFL_NEWBUF_SLICES; slice = slice + 1) begin : g_slice
    for (entry = 0; entry < GFL_NEWBUF_DEPTH; entry = entry + 1) begin : g_entry
      assign buf_entries[entry*GFL_FLIT_W+slice*GFL_NEWBUF_SLICE_W+:GFL_NEWBUF_SLICE_W] =
          u_ingress.g_newbuf[slice].u_newbuf.entries_q[entry*GFL_NEWBUF_SLICE_W+:GFL_NEWBUF_SLICE_W];
    end
  end

  function [GFL_FLIT_W-1:0] entry_of(input [2:0] index);
    entry_of = buf_entries[index*GFL_FLIT_W+:GFL_FLIT_W];
  endfunction

  integer position;
  always @(posedge clk) begin
    if (started_q && rst_n) begin
      assert (u_ingress.u_intake.next_seq_q == taken_q);
      assert (u_ingress.u_intake.in_valid_q != 2'b10);
      if (u_ingress.u_intake.in_valid_q[0]) assert (u_ingress.u_intake.in_seq_q == buffered_next);
      assert ({8'd0, new_count} == buffered_next - dispatched_q);
      assert (u_ingress.u_intake.buf_wr_ptr_q - u_ingress.u_intake.buf_rd_ptr_q == new_count[2:0]);
      // The write is dropped at the edge where a flush starts, and the flush
      // then clears both pointers.
      if (!lc_flush) begin
        assert (u_ingress.u_intake.rb_wr_ptr_q + {1'b0, presented} == u_ingress.u_intake.buf_wr_ptr_q);
        assert (stored_q + {{(GFL_SEQ_W - 2) {1'b0}}, presented} == buffered_next);
      end
      if (u_ingress.u_intake.tready_q) begin
        assert ({1'b0, new_count} + {3'd0, staged} <= 5'd6);
        assert ({1'b0, taken_q - oldest_q} + 13'd2 <= {2'b00, window_eff});
      end
      for (position = 0; position < 8; position = position + 1) begin
        if (position < new_count) begin
          assert (seq_of(
              entry_of(u_ingress.u_intake.buf_rd_ptr_q + position[2:0])
          ) == dispatched_q + position[GFL_SEQ_W-1:0]);
          if (track_seen_q && dispatched_q + position[GFL_SEQ_W-1:0] == track) begin
            assert (tag_of(entry_of(u_ingress.u_intake.buf_rd_ptr_q + position[2:0])) ==
                    track_tag_q);
          end
        end
        if (position < presented) begin
          assert (seq_of(
              entry_of(u_ingress.u_intake.rb_wr_ptr_q + position[2:0])
          ) == stored_q + position[GFL_SEQ_W-1:0]);
          if (track_seen_q && stored_q + position[GFL_SEQ_W-1:0] == track) begin
            assert (tag_of(entry_of(u_ingress.u_intake.rb_wr_ptr_q + position[2:0])) ==
                    track_tag_q);
          end
        end
      end
      if (track_seen_q && u_ingress.u_intake.in_valid_q[0] && u_ingress.u_intake.in_seq_q == track) begin
        assert (u_ingress.u_intake.in_payload0_q[0+:TAG_W] == track_tag_q);
      end
      if (track_seen_q && u_ingress.u_intake.in_valid_q[1] && u_ingress.u_intake.in_seq_q + SEQ_ONE == track) begin
        assert (u_ingress.u_intake.in_payload1_q[0+:TAG_W] == track_tag_q);
      end
    end
  end

`endif

`endif

endmodule
