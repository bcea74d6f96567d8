// NAK record queue depth, drops and scan order invariants
module gfl_replay_nak_checker (
    input wire          clk,
    input wire          rst_n,
    input wire          lc_flush,
    input wire          ex_nak_rx_valid,
    input wire          rb_nak_drop,
    input wire [   2:0] queue_count_q,
    input wire [   1:0] queue_head_q,
    input wire [   1:0] queue_tail_q,
    input wire [  11:0] ex_nak_rx_base,
    input wire [ 511:0] ex_nak_rx_map,
    input wire          queue_push,
    input wire          queue_pop,
    input wire [ 511:0] scan_q,
    input wire [  11:0] head_base,
    input wire [ 511:0] head_map,
    input wire [ 511:0] head_wanted,
    input wire [   6:0] scan_group_q,
    input wire          advance,
    input wire          scan_any,
    input wire [  11:0] pick_seq,
    input wire [  11:0] rb_oldest,
    input wire [  11:0] sp_next_seq,
    input wire [1023:0] rb_held,
    input wire          rb_cand_valid,
    input wire [  11:0] rb_cand_seq,
    input wire          rb_cand_done
);

  // RECORD COUNT
  // The checker counts records itself: one in for every NAK taken while the
  // queue holds fewer than 4, one out for every load.
  logic [2:0] records;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      records <= 3'd0;
    end else if (lc_flush) begin
      records <= 3'd0;
    end else begin
      records <= records + 3'(ex_nak_rx_valid && records < 3'd4) - 3'(queue_pop);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) queue_count_q <= 3'd4)
  else $error("NAK record queue holds %0d records", queue_count_q);

  assert property (@(posedge clk) disable iff (!rst_n) queue_count_q == records)
  else $error("NAK record queue holds %0d records, expected %0d", queue_count_q, records);

  assert property (@(posedge clk) disable iff (!rst_n)
      rb_nak_drop == (ex_nak_rx_valid && !lc_flush && records == 3'd4))
  else $error("NAK record drop flagged wrongly, %0d records held", records);

  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> records != 3'd0)
  else $error("NAK record loaded from an empty queue");

  // RECORD ORDER
  // The ring pointers stay in step with the count, so a queue with no record
  // has its head at its tail. Records are kept here as they arrive, and each
  // load must take the oldest one of the current session.
  logic [518:0] arrived[$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrived.delete();
    end else if (lc_flush) begin
      arrived.delete();
    end else begin
      if (queue_pop && arrived.size() != 0) void'(arrived.pop_front());
      if (ex_nak_rx_valid && records < 3'd4) begin
        arrived.push_back({ex_nak_rx_base[11:5], ex_nak_rx_map});
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      2'(queue_tail_q - queue_head_q) == queue_count_q[1:0])
  else $error("NAK record queue head %0d and tail %0d disagree with %0d records", queue_head_q,
              queue_tail_q, queue_count_q);

  assert property (@(posedge clk) disable iff (!rst_n) $fell(lc_flush) |->
      queue_count_q == 3'd0 && queue_head_q == queue_tail_q && scan_q == '0 && !rb_cand_valid)
  else $error("NAK record queue not empty after a flush");

  logic [518:0] oldest;
  logic         oldest_valid;

  always_comb begin
    oldest_valid = arrived.size() != 0;
    oldest = oldest_valid ? arrived[0] : '0;
  end

  assert property (@(posedge clk) disable iff (!rst_n || lc_flush)
      queue_pop |-> oldest_valid && {head_base[11:5], head_map} == oldest)
  else $error("NAK record with base %0d loaded out of arrival order", head_base);

  // LOAD AND SCAN
  // A loaded record holds only outstanding numbers that are not held off,
  // and the scan takes them lowest map position first.
  wire [11:0] span = sp_next_seq - rb_oldest;
  logic [11:0] pick_prev;
  logic        pick_prev_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_prev_valid <= 1'b0;
    end else if (lc_flush || queue_pop) begin
      pick_prev_valid <= 1'b0;
    end else if (advance && scan_any) begin
      pick_prev_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && scan_any) begin
      pick_prev <= pick_seq;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || lc_flush)
      advance && scan_any && pick_prev_valid |-> 12'(pick_seq - pick_prev) < 12'd512 &&
      pick_seq != pick_prev)
  else $error("scan took %0d after %0d, out of map order", pick_seq, pick_prev);

  wire [11:0] scan_base = {scan_group_q, 5'd0};
  wire [11:0] pick_position = pick_seq - scan_base;

  assert property (@(posedge clk) disable iff (!rst_n || lc_flush)
      advance && scan_any |-> pick_position < 12'd512 && scan_q[pick_position[8:0]] &&
      (scan_q & ((512'd1 << pick_position[8:0]) - 512'd1)) == '0)
  else $error("scan took %0d, not the first bit left", pick_seq);

  assert property (@(posedge clk) disable iff (!rst_n || lc_flush)
      advance && scan_any && !queue_pop |=> $countones(scan_q) == $countones($past(scan_q)) - 1)
  else $error("scan cleared other than one bit");

  // The loaded bits are exactly the map bits in [O, N) without holdoff
  logic load_wrong;
  logic [11:0] load_seq;

  always_comb begin
    load_wrong = 1'b0;
    for (int i = 0; i < 512; i++) begin
      load_seq = head_base + 12'(i);
      if (head_wanted[i] != (head_map[i] && 12'(load_seq - rb_oldest) < span &&
          !rb_held[load_seq[9:0]])) begin
        load_wrong = 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || lc_flush) queue_pop |-> !load_wrong)
  else $error("NAK record with base %0d loaded with the wrong numbers", head_base);

  assert property (@(posedge clk) disable iff (!rst_n) lc_flush |=> !rb_cand_valid && scan_q == '0)
  else $error("NAK scan survived a flush");

  // OFFERS
  // A number taken by the scan is offered from the next cycle, so this
  // reference steps one cycle behind the scan. pend_q holds the numbers of
  // the loaded record not yet offered, as map positions from pend_base_q, and
  // an offer is a candidate that was not left waiting in the last cycle.
  logic         flush_q;
  logic         load_q;
  logic [511:0] wanted_q;
  logic [ 11:0] wanted_base_q;
  logic [  2:0] count_q;
  logic         waiting_q;
  logic [ 11:0] waiting_seq_q;
  logic         advance_q;
  logic [511:0] pend_q;
  logic [ 11:0] pend_base_q;

  wire  [ 11:0] front_base = {oldest[518:512], 5'd0};
  wire          offer = rb_cand_valid && !waiting_q;
  wire  [ 11:0] offer_position = rb_cand_seq - pend_base_q;
  wire  [511:0] offer_bit = offer ? 512'd1 << offer_position[8:0] : '0;
  wire  [511:0] pend_after = pend_q & ~offer_bit;
  wire  [511:0] pend_lowest = pend_q & (~pend_q + 512'd1);
  wire          pend_none = pend_q == '0;
  wire          pend_single = !pend_none && pend_lowest == pend_q;

  // Map bits of the oldest record in [O, N) and not held off now
  function automatic logic [511:0] wanted_now();
    logic [11:0] number;
    for (int i = 0; i < 512; i++) begin
      number = front_base + 12'(i);
      wanted_now[i] = oldest[i] && 12'(number - rb_oldest) < span && !rb_held[number[9:0]];
    end
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q     <= 1'b1;
      load_q      <= 1'b0;
      count_q     <= 3'd0;
      waiting_q   <= 1'b0;
      advance_q   <= 1'b1;
      pend_q      <= '0;
      pend_base_q <= '0;
    end else begin
      flush_q   <= lc_flush;
      load_q    <= queue_pop && !lc_flush;
      count_q   <= records;
      waiting_q <= !lc_flush && rb_cand_valid && !rb_cand_done;
      advance_q <= !rb_cand_valid || rb_cand_done;
      if (flush_q) begin
        pend_q      <= '0;
        pend_base_q <= '0;
      end else if (load_q) begin
        pend_q      <= wanted_q;
        pend_base_q <= wanted_base_q;
      end else begin
        pend_q <= pend_after;
      end
    end
  end

  always_ff @(posedge clk) begin
    waiting_seq_q <= rb_cand_seq;
    if (queue_pop) begin
      wanted_q      <= wanted_now();
      wanted_base_q <= front_base;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      waiting_q && !flush_q |-> rb_cand_valid && rb_cand_seq == waiting_seq_q)
  else $error("NAK candidate %0d changed or left before it was accepted", waiting_seq_q);

  assert property (@(posedge clk) disable iff (!rst_n)
      offer && !flush_q |-> !pend_none && offer_position < 12'd512 && offer_bit == pend_lowest)
  else $error("NAK candidate %0d offered, not the lowest number of its record left", rb_cand_seq);

  assert property (@(posedge clk) disable iff (!rst_n) load_q && !flush_q |-> pend_after == '0)
  else $error("NAK record loaded with %0d numbers of the last one not offered", $countones(pend_after));

  assert property (@(posedge clk) disable iff (!rst_n) !flush_q && advance_q && !pend_none |-> offer)
  else $error("NAK scan held a number back from a free candidate register");

  assert property (@(posedge clk) disable iff (!rst_n)
      !flush_q && count_q != 3'd0 && (pend_none || (pend_single && advance_q)) |-> load_q)
  else $error("NAK record waited in the queue after the last number of its predecessor left");

  // COVER POINTS
  cover property (@(posedge clk) disable iff (!rst_n) rb_nak_drop);
  cover property (@(posedge clk) disable iff (!rst_n) queue_pop && scan_any);
  cover property (@(posedge clk) disable iff (!rst_n) queue_pop && head_wanted == '0);
  cover property (@(posedge clk) disable iff (!rst_n) queue_count_q == 3'd4);

endmodule

bind gfl_replay_nak gfl_replay_nak_checker u_chk (.*);

// Replay candidate check against O, N and holdoff in the cycle of the read
module gfl_replay_cand_checker (
    input wire          clk,
    input wire          rst_n,
    input wire          lc_flush,
    input wire          cand_valid,
    input wire [  11:0] cand_seq,
    input wire          cand_done,
    input wire          cand_issue,
    input wire [1023:0] held,
    input wire [  11:0] sp_next_seq,
    input wire [  11:0] rb_oldest
);

  // O is the one after this cycle's acks, which the next cycle shows
  logic [11:0] seq_q;
  logic [11:0] next_q;
  logic        held_q;

  always_ff @(posedge clk) begin
    seq_q  <= cand_seq;
    next_q <= sp_next_seq;
    held_q <= held[cand_seq[9:0]];
  end

  wire passes = 12'(seq_q - rb_oldest) < 12'(next_q - rb_oldest) && !held_q;

  assert property (@(posedge clk) disable iff (!rst_n) !lc_flush && cand_issue |=> passes)
  else $error("replay read for candidate %0d outside [O, N) or held off", seq_q);

  assert property (@(posedge clk) disable iff (!rst_n)
      !lc_flush && cand_valid && !cand_done |=> passes)
  else $error("replay candidate %0d kept waiting though it fails the check", seq_q);

  assert property (@(posedge clk) disable iff (!rst_n)
      !lc_flush && cand_valid && cand_done && !cand_issue |=> !passes)
  else $error("replay candidate %0d skipped though it passes the check", seq_q);

endmodule

bind gfl_replay gfl_replay_cand_checker u_cand_chk (
    .cand_issue(u_ctrl.cand_issue),
    .*
);
