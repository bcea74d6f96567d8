// Replay buffer retirement, window, replay read and stored data invariants
module gfl_replay_checker (
    input wire          clk,
    input wire          rst_n,
    input wire          lc_flush,
    input wire [  19:0] cfg_holdoff_period,
    input wire [   1:0] sp_rb_wr_valid,
    input wire [  23:0] sp_rb_wr_seq,
    input wire [2047:0] sp_rb_wr_flit,
    input wire [  11:0] sp_next_seq,
    input wire [  11:0] rb_oldest,
    input wire [  11:0] oldest_d,
    input wire [   1:0] ex_peer_ack_valid,
    input wire [  23:0] ex_peer_ack,
    input wire [   1:0] rb_rp_valid,
    input wire [   1:0] sp_rb_rp_ready,
    input wire [  23:0] rb_rp_seq,
    input wire [2047:0] rb_rp_flit,
    input wire          rb_ev_nak_drop,
    input wire          rb_ev_ack_timeout,
    input wire          rb_ev_ack_err,
    input wire          nak_drop,
    input wire          issue,
    input wire          timeout_issue,
    input wire          cand_issue,
    input wire [  11:0] read_seq,
    input wire          read_valid_q,
    input wire [1023:0] land_flit,
    input wire          timeout,
    input wire          timeout_want,
    input wire          timeout_req_q,
    input wire          cand_valid,
    input wire          cand_held,
    input wire [   3:0] write_busy,
    input wire [1023:0] hold_now_q,
    input wire [1023:0] hold_last_q,
    input wire [1023:0] hold_clear,
    input wire          copy_q
);

  wire [11:0] wr_seq0 = sp_rb_wr_seq[11:0];
  wire [11:0] wr_seq1 = sp_rb_wr_seq[23:12];
  wire [11:0] ack0 = ex_peer_ack[11:0];
  wire [11:0] ack1 = ex_peer_ack[23:12];

  // WINDOW
  // The window may count the ack of the same cycle, so both checks use the
  // O that this cycle's acks leave. A write of S needs S-1024 retired by then.
  wire [11:0] span_after = sp_next_seq - oldest_d;

  assert property (@(posedge clk) disable iff (!rst_n || lc_flush) span_after <= 12'd1024)
  else $error("window exceeded: N %0d O %0d", sp_next_seq, oldest_d);

  assert property (@(posedge clk) disable iff (!rst_n || lc_flush)
      sp_rb_wr_valid[0] |-> 12'(wr_seq0 - oldest_d) < 12'd1024)
  else $error("write of %0d over an outstanding flit, O %0d", wr_seq0, oldest_d);

  assert property (@(posedge clk) disable iff (!rst_n || lc_flush)
      sp_rb_wr_valid[1] |-> 12'(wr_seq1 - oldest_d) < 12'd1024)
  else $error("write of %0d over an outstanding flit, O %0d", wr_seq1, oldest_d);

  // RETIREMENT
  // O moves only to one past a peer ack of the previous cycle that lay in
  // [O, N-1], so a slot is freed only once a cumulative ack covers it.
  logic        flush_q;
  logic [11:0] oldest_q;
  logic [11:0] next_seq_q;
  logic [ 1:0] ack_valid_q;
  logic [11:0] ack0_q;
  logic [11:0] ack1_q;

  always_ff @(posedge clk) begin
    flush_q     <= lc_flush;
    oldest_q    <= rb_oldest;
    next_seq_q  <= sp_next_seq;
    ack_valid_q <= ex_peer_ack_valid;
    ack0_q      <= ack0;
    ack1_q      <= ack1;
  end

  wire [11:0] new_last = rb_oldest - 12'd1;
  wire [11:0] old_span = next_seq_q - oldest_q;
  wire from_ack0 = ack_valid_q[0] && (ack0_q == new_last);
  wire from_ack1 = ack_valid_q[1] && (ack1_q == new_last);
  wire covered = 12'(new_last - oldest_q) < old_span;

  assert property (@(posedge clk) disable iff (!rst_n || lc_flush || flush_q)
      rb_oldest != oldest_q |-> (from_ack0 || from_ack1) && covered)
  else $error("O moved from %0d to %0d without an ack in [O, N-1]", oldest_q, rb_oldest);

  // REPLAY READS
  // Every read lies in [O, N) of its own cycle, O taken after that cycle's
  // acks, and never in a bank the sprayer writes in the same cycle.
  assert property (@(posedge clk) disable iff (!rst_n)
      issue |-> !lc_flush && 12'(read_seq - oldest_d) < span_after)
  else $error("replay read of %0d outside [O, N), O %0d N %0d", read_seq, oldest_d, sp_next_seq);

  assert property (@(posedge clk) disable iff (!rst_n) issue |-> !write_busy[read_seq[1:0]])
  else $error("replay read of %0d in a bank written in the same cycle", read_seq);

  assert property (@(posedge clk) disable iff (!rst_n || lc_flush)
      timeout_issue |-> read_seq == rb_oldest && !cand_issue)
  else $error("ack timeout read of %0d, O %0d", read_seq, rb_oldest);

  assert property (@(posedge clk) disable iff (!rst_n || lc_flush)
      timeout_want && cand_valid |-> !cand_issue)
  else $error("NAK record read ahead of the ack timeout request");

  // ACK TIMEOUT
  assert property (@(posedge clk) disable iff (!rst_n) timeout |=> rb_ev_ack_timeout && timeout_req_q)
  else $error("ack timeout not counted or not requested");

  assert property (@(posedge clk) disable iff (!rst_n) timeout |-> sp_next_seq != rb_oldest)
  else $error("ack timeout with nothing outstanding");

  // HOLDOFF
  // A number read for a NAK record is not read again for a NAK record within
  // one holdoff period of its last read. The checker keeps its own read
  // history, so this does not lean on the holdoff vectors.
  logic          [1023:0] history_valid;
  logic          [  11:0] history_seq    [1024];
  longint unsigned        history_cycle  [1024];
  logic          [  19:0] history_period [1024];
  longint unsigned        cycle;
  logic                   repeat_early;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_valid <= '0;
    end else if (lc_flush) begin
      history_valid <= '0;
    end else if (issue) begin
      history_valid[read_seq[9:0]] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      history_seq[read_seq[9:0]]    <= read_seq;
      history_cycle[read_seq[9:0]]  <= cycle;
      history_period[read_seq[9:0]] <= cfg_holdoff_period;
    end
  end

  always_comb begin
    logic [19:0] period;
    period = history_period[read_seq[9:0]];
    if (cfg_holdoff_period < period) begin
      period = cfg_holdoff_period;
    end
    repeat_early = history_valid[read_seq[9:0]] && history_seq[read_seq[9:0]] == read_seq &&
        cycle - history_cycle[read_seq[9:0]] < longint'(period);
  end

  assert property (@(posedge clk) disable iff (!rst_n || lc_flush) cand_issue |-> !repeat_early)
  else $error("replay read of %0d again within its holdoff period", read_seq);

  assert property (@(posedge clk) disable iff (!rst_n || lc_flush) cand_issue |-> !cand_held)
  else $error("replay read of %0d with its holdoff bit set", read_seq);

  // A read loses its bit only to an ack clear of the same slot
  wire read_sets = issue && !hold_clear[read_seq[9:0]];

  assert property (@(posedge clk) disable iff (!rst_n || lc_flush)
      read_sets |=> hold_now_q[$past(read_seq[9:0])])
  else $error("replay read did not set its holdoff bit");

  assert property (@(posedge clk) disable iff (!rst_n || lc_flush)
      hold_clear != '0 |=> ($past(hold_clear) & (hold_now_q | hold_last_q)) == '0)
  else $error("holdoff bit of a retired number survived its clear");

  // Every set holdoff bit belongs to a number in [O, N). The ack's clear lands
  // in the cycle after O moves, so a bit it clears in this cycle is allowed.
  // Bits left behind by a clear are caught in the next cycle.
  function automatic logic [1023:0] window_slots(input logic [11:0] from, input logic [11:0] to);
    logic [11:0] span;
    logic [ 9:0] offset;
    span = to - from;
    for (int k = 0; k < 1024; k++) begin
      offset = 10'(k) - from[9:0];
      window_slots[k] = span >= 12'd1024 || {2'b00, offset} < span;
    end
  endfunction

  logic [1023:0] hold_stray;
  int            stray_slot;

  always_comb begin
    hold_stray = (hold_now_q | hold_last_q) & ~hold_clear & ~window_slots(rb_oldest, sp_next_seq);
    stray_slot = -1;
    for (int k = 1023; k >= 0; k--) begin
      if (hold_stray[k]) stray_slot = k;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || lc_flush) hold_stray == '0)
  else
    $error(
        "holdoff bit of slot %0d (now %0d last %0d) outside [O, N), O %0d N %0d",
        stray_slot,
        hold_now_q[stray_slot[9:0]],
        hold_last_q[stray_slot[9:0]],
        rb_oldest,
        sp_next_seq
    );

  // STORED DATA
  // A shadow of what was written at each slot in this session gives the data
  // a read must return: the flit of that exact number.
  logic [1023:0] shadow_valid;
  logic [  11:0] shadow_seq   [1024];
  logic [  31:0] shadow_crc   [1024];
  logic [  11:0] expect_seq;
  logic [  31:0] expect_crc;
  logic          expect_known;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valid <= '0;
    end else if (lc_flush) begin
      shadow_valid <= '0;
    end else begin
      if (sp_rb_wr_valid[0]) begin
        shadow_valid[wr_seq0[9:0]] <= 1'b1;
      end
      if (sp_rb_wr_valid[1]) begin
        shadow_valid[wr_seq1[9:0]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sp_rb_wr_valid[0]) begin
      shadow_seq[wr_seq0[9:0]] <= wr_seq0;
      shadow_crc[wr_seq0[9:0]] <= sp_rb_wr_flit[1023:992];
    end
    if (sp_rb_wr_valid[1]) begin
      shadow_seq[wr_seq1[9:0]] <= wr_seq1;
      shadow_crc[wr_seq1[9:0]] <= sp_rb_wr_flit[2047:2016];
    end
    expect_seq   <= read_seq;
    expect_crc   <= shadow_crc[read_seq[9:0]];
    expect_known <= shadow_valid[read_seq[9:0]] && shadow_seq[read_seq[9:0]] == read_seq;
  end

  assert property (@(posedge clk) disable iff (!rst_n || lc_flush) issue |=> expect_known)
  else $error("replay read of %0d, which was not written at its number", expect_seq);

  assert property (@(posedge clk) disable iff (!rst_n || lc_flush)
      read_valid_q |-> land_flit[11:0] == expect_seq && land_flit[1023:992] == expect_crc)
  else $error("replay read of %0d returned another flit", expect_seq);

  // OFFERS
  logic          offer_q;
  logic          ready_q;
  logic [  11:0] offer_seq_q;
  logic [1023:0] offer_flit_q;

  always_ff @(posedge clk) begin
    offer_q      <= rb_rp_valid[0];
    ready_q      <= sp_rb_rp_ready[0];
    offer_seq_q  <= rb_rp_seq[11:0];
    offer_flit_q <= rb_rp_flit[1023:0];
  end

  assert property (@(posedge clk) disable iff (!rst_n) rb_rp_valid[1] |-> rb_rp_valid[0])
  else $error("replay port 1 valid without port 0");

  // Offers leave in the order the reads were issued, each read twice
  logic [11:0] landed[$];
  logic [11:0] landed_head;
  logic [11:0] landed_next;
  logic [ 1:0] landed_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      landed.delete();
    end else if (lc_flush) begin
      landed.delete();
    end else begin
      if (rb_rp_valid[0] && sp_rb_rp_ready[0]) begin
        void'(landed.pop_front());
        if (rb_rp_valid[1] && sp_rb_rp_ready[1]) begin
          void'(landed.pop_front());
        end
      end
      if (read_valid_q) begin
        landed.push_back(expect_seq);
        landed.push_back(expect_seq);
      end
    end
  end

  always_comb begin
    landed_count = (landed.size() > 1) ? 2'd2 : 2'(landed.size());
    landed_head  = (landed.size() > 0) ? landed[0] : 12'd0;
    landed_next  = (landed.size() > 1) ? landed[1] : 12'd0;
  end

  assert property (@(posedge clk) disable iff (!rst_n || lc_flush)
      rb_rp_valid[0] |-> landed_count != 2'd0 && rb_rp_seq[11:0] == landed_head)
  else $error("replay offer of %0d out of read order, expected %0d", rb_rp_seq[11:0], landed_head);

  assert property (@(posedge clk) disable iff (!rst_n || lc_flush)
      rb_rp_valid[1] |-> landed_count == 2'd2 && rb_rp_seq[23:12] == landed_next)
  else $error("replay offer of %0d out of read order, expected %0d", rb_rp_seq[23:12], landed_next);

  assert property (@(posedge clk) disable iff (!rst_n || lc_flush)
      rb_rp_valid[0] |-> rb_rp_flit[11:0] == rb_rp_seq[11:0])
  else $error("replay offer of %0d carries the flit of %0d", rb_rp_seq[11:0], rb_rp_flit[11:0]);

  assert property (@(posedge clk) disable iff (!rst_n || lc_flush)
      rb_rp_valid[1] |-> rb_rp_flit[1035:1024] == rb_rp_seq[23:12])
  else $error("replay offer of %0d carries another flit", rb_rp_seq[23:12]);

  assert property (@(posedge clk) disable iff (!rst_n || lc_flush || flush_q)
      offer_q && !ready_q |-> rb_rp_valid[0] && rb_rp_seq[11:0] == offer_seq_q &&
      rb_rp_flit[1023:0] == offer_flit_q)
  else $error("replay offer of %0d withdrawn or changed before it was taken", offer_seq_q);

  // FLUSH AND EVENTS
  assert property (@(posedge clk) disable iff (!rst_n)
      lc_flush |=> rb_rp_valid == 2'b00 && !read_valid_q && !cand_valid && !timeout_req_q &&
      hold_now_q == '0 && hold_last_q == '0)
  else $error("replay state survived a flush");

  assert property (@(posedge clk) disable iff (!rst_n) nak_drop |=> rb_ev_nak_drop)
  else $error("dropped NAK record not counted");

  assert property (@(posedge clk) disable iff (!rst_n) rb_ev_nak_drop |-> $past(nak_drop))
  else $error("NAK drop counted without a drop");

  // COVER POINTS
  cover property (@(posedge clk) disable iff (!rst_n) timeout);
  cover property (@(posedge clk) disable iff (!rst_n) timeout_want && cand_valid);
  cover property (@(posedge clk) disable iff (!rst_n) cand_valid && cand_held);
  cover property (@(posedge clk) disable iff (!rst_n) cand_valid && !cand_issue && !timeout_want);
  cover property (@(posedge clk) disable iff (!rst_n) nak_drop);
  cover property (@(posedge clk) disable iff (!rst_n) rb_ev_ack_err);
  cover property (@(posedge clk) disable iff (!rst_n) cand_valid && write_busy[read_seq[1:0]]);
  cover property (@(posedge clk) disable iff (!rst_n) ex_peer_ack_valid == 2'b11);
  cover property (@(posedge clk) disable iff (!rst_n) |hold_last_q && |hold_now_q);
  cover property (@(posedge clk) disable iff (!rst_n) rb_rp_valid == 2'b11);
  cover property (@(posedge clk) disable iff (!rst_n) copy_q && rb_rp_valid == 2'b11 &&
      sp_rb_rp_ready == 2'b11);
  cover property (@(posedge clk) disable iff (!rst_n) rb_rp_valid[0] && sp_rb_rp_ready == 2'b01);

endmodule

// The retirement, timeout and holdoff state is held in the control block and
// the landing read in the output queue
bind gfl_replay gfl_replay_checker u_chk (
    .oldest_d(u_ctrl.oldest_d),
    .timeout_issue(u_ctrl.timeout_issue),
    .cand_issue(u_ctrl.cand_issue),
    .timeout(u_ctrl.timeout),
    .timeout_want(u_ctrl.timeout_want),
    .timeout_req_q(u_ctrl.timeout_req_q),
    .cand_held(u_ctrl.cand_held),
    .hold_now_q(u_ctrl.hold_now_q),
    .hold_last_q(u_ctrl.hold_last_q),
    .hold_clear(u_ctrl.hold_clear),
    .read_valid_q(u_output.read_valid_q),
    .land_flit(u_output.land_flit),
    .copy_q(u_output.copy_q),
    .*
);
