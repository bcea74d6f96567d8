// Replay buffer retirement, window, read order and stored data invariants
module gfl_replay_checker (
    input wire          clk,
    input wire          rst_n,
    input wire          lc_flush,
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
    input wire          rb_ev_goback,
    input wire          rb_ev_ack_timeout,
    input wire          rb_ev_ack_err,
    input wire          issue0,
    input wire          issue1,
    input wire [  11:0] first_seq,
    input wire [   1:0] read_valid_q,
    input wire [1023:0] land_flit0,
    input wire [1023:0] land_flit1,
    input wire          goback_q,
    input wire          start,
    input wire          nak_start,
    input wire          nak_valid_q,
    input wire [ 511:0] nak_wanted,
    input wire          timeout,
    input wire [   3:0] write_busy,
    input wire          has_first,
    input wire [1023:0] hold_now_q,
    input wire [1023:0] hold_last_q
);

  wire [11:0] wr_seq0 = sp_rb_wr_seq[11:0];
  wire [11:0] wr_seq1 = sp_rb_wr_seq[23:12];
  wire [11:0] ack0 = ex_peer_ack[11:0];
  wire [11:0] ack1 = ex_peer_ack[23:12];
  wire [11:0] span = sp_next_seq - rb_oldest;
  wire [11:0] second_seq = first_seq + 12'd1;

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
  // Reads run in order from O. A read is never below O and never past N-1,
  // and it follows the previous read unless the go-back restarted or an ack
  // moved O past the read pointer, in which case it reads O.
  logic        read_seen_q;
  logic [11:0] read_next_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_seen_q <= 1'b0;
      read_next_q <= 12'd0;
    end else if (lc_flush) begin
      read_seen_q <= 1'b0;
    end else if (issue0) begin
      read_seen_q <= 1'b1;
      read_next_q <= issue1 ? first_seq + 12'd2 : first_seq + 12'd1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || lc_flush)
      issue0 |-> 12'(first_seq - rb_oldest) < span)
  else $error("replay read of %0d outside [O, N), O %0d N %0d", first_seq, rb_oldest, sp_next_seq);

  assert property (@(posedge clk) disable iff (!rst_n || lc_flush)
      issue1 |-> 12'(second_seq - rb_oldest) < span)
  else $error("replay read of %0d outside [O, N)", second_seq);

  assert property (@(posedge clk) disable iff (!rst_n || lc_flush)
      issue0 && read_seen_q |-> first_seq == read_next_q || first_seq == rb_oldest)
  else $error("replay read of %0d out of order, expected %0d or O", first_seq, read_next_q);

  assert property (@(posedge clk) disable iff (!rst_n) issue0 |-> !write_busy[first_seq[1:0]])
  else $error("replay read in a bank written in the same cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
      issue1 |-> issue0 && !write_busy[second_seq[1:0]])
  else $error("second replay read without the first or in a written bank");

  // STORED DATA
  // A shadow of what was written at each slot in this session gives the data
  // a read must return: the flit of that exact number.
  logic [1023:0] shadow_valid;
  logic [  11:0] shadow_seq   [1024];
  logic [  31:0] shadow_crc   [1024];
  logic [  11:0] expect_seq   [   2];
  logic [  31:0] expect_crc   [   2];
  logic [   1:0] expect_known;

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
    expect_seq[0]   <= first_seq;
    expect_seq[1]   <= second_seq;
    expect_crc[0]   <= shadow_crc[first_seq[9:0]];
    expect_crc[1]   <= shadow_crc[second_seq[9:0]];
    expect_known[0] <= shadow_valid[first_seq[9:0]] && shadow_seq[first_seq[9:0]] == first_seq;
    expect_known[1] <= shadow_valid[second_seq[9:0]] && shadow_seq[second_seq[9:0]] == second_seq;
  end

  assert property (@(posedge clk) disable iff (!rst_n || lc_flush) issue0 |=> expect_known[0])
  else $error("replay read of %0d, which was not written at its number", expect_seq[0]);

  assert property (@(posedge clk) disable iff (!rst_n || lc_flush) issue1 |=> expect_known[1])
  else $error("replay read of %0d, which was not written at its number", expect_seq[1]);

  assert property (@(posedge clk) disable iff (!rst_n || lc_flush)
      read_valid_q[0] |->
      land_flit0[11:0] == expect_seq[0] && land_flit0[1023:992] == expect_crc[0])
  else $error("replay read of %0d returned another flit", expect_seq[0]);

  assert property (@(posedge clk) disable iff (!rst_n || lc_flush)
      read_valid_q[1] |->
      land_flit1[11:0] == expect_seq[1] && land_flit1[1023:992] == expect_crc[1])
  else $error("replay read of %0d returned another flit", expect_seq[1]);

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

  // Offers leave in the order the reads were issued. Port 1 follows port 0
  // by one except where a restarted go-back meets the reads before it.
  logic [11:0] landed[$];
  logic [11:0] landed_head;
  logic [11:0] landed_next;
  logic [1:0] landed_count;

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
      if (read_valid_q[0]) begin
        landed.push_back(expect_seq[0]);
      end
      if (read_valid_q[1]) begin
        landed.push_back(expect_seq[1]);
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

  // GO-BACK
  assert property (@(posedge clk) disable iff (!rst_n)
      lc_flush |=> !goback_q && rb_rp_valid == 2'b00)
  else $error("go-back or replay offer survived a flush");

  assert property (@(posedge clk) disable iff (!rst_n) start |=> rb_ev_goback)
  else $error("go-back start not counted");

  assert property (@(posedge clk) disable iff (!rst_n) timeout |=> rb_ev_ack_timeout && goback_q)
  else $error("ack timeout did not start a go-back");

  assert property (@(posedge clk) disable iff (!rst_n) timeout |-> !goback_q)
  else $error("ack timeout while a go-back runs");

  assert property (@(posedge clk) disable iff (!rst_n)
      goback_q && !has_first && !start |=> !goback_q)
  else $error("go-back kept running with nothing outstanding");

  // COVER POINTS
  cover property (@(posedge clk) disable iff (!rst_n) nak_start && !goback_q);
  cover property (@(posedge clk) disable iff (!rst_n) nak_start && goback_q);
  cover property (@(posedge clk) disable iff (!rst_n) timeout);
  cover property (@(posedge clk) disable iff (!rst_n) nak_valid_q && |nak_wanted && !nak_start);
  cover property (@(posedge clk) disable iff (!rst_n) rb_ev_ack_err);
  cover property (@(posedge clk) disable iff (!rst_n)
      goback_q && has_first && write_busy[first_seq[1:0]]);
  cover property (@(posedge clk) disable iff (!rst_n) issue1);
  cover property (@(posedge clk) disable iff (!rst_n) ex_peer_ack_valid == 2'b11);
  cover property (@(posedge clk) disable iff (!rst_n) |hold_last_q && |hold_now_q);

endmodule

bind gfl_replay gfl_replay_checker u_chk (.*);
