// Assertions for the RX flit extractor and its lane queues
module gfl_rx_lane_checker #(
    parameter int QUEUE_DEPTH = 2
) (
    input logic clk,
    input logic rst_n,
    input logic cfg_lane_rst,
    input logic dec_valid,
    input logic [159:0] dec_data,
    input logic dec_first,
    input logic dec_last,
    input logic dec_uncorr,
    input logic pop,
    input logic head_valid,
    input logic [1023:0] head_flit,
    input logic [2:0] head_slot,
    input logic flit_done
);

  localparam int FLIT_W = 1024;
  localparam int BEAT_W = 160;
  localparam int FLITS = 5;

  logic kept;
  int   count;

  // QUEUE LIMITS
  // Occupancy is counted here from the completed flits and the pops. Every
  // completed flit must find a free entry, whether it is kept or not.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) count <= 0;
    else count <= count + int'(flit_done && kept) - int'(pop && head_valid);
  end

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) flit_done |-> count < QUEUE_DEPTH)
  else $error("lane queue overflow, a completed flit found %0d flits queued", count);

  a_pop_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid)
  else $error("pop from an empty lane queue");

  a_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid == (count != 0))
  else $error("lane queue head valid with %0d flits queued", count);

  // LANE ORDER
  // The flits of every codeword are rebuilt here from the decoder beats. Each
  // one not flagged uncorrectable and not all zero must enter the queue with
  // its last beat and leave in lane order with its slot number.
  logic [FLITS*FLIT_W-1:0] codeword;
  logic [FLIT_W-1:0] expected[$];
  int expected_slot[$];
  logic in_codeword;
  int beat_index;
  logic order_ok;

  always_comb begin
    logic [FLITS*FLIT_W-1:0] built;
    int beat;
    kept  = 1'b0;
    beat  = dec_first ? 0 : beat_index;
    built = codeword;
    if (beat < 32) built[beat*BEAT_W+:BEAT_W] = dec_data;
    for (int k = 0; k < FLITS; k++) begin
      if (beat * BEAT_W < (k + 1) * FLIT_W && (beat + 1) * BEAT_W >= (k + 1) * FLIT_W &&
          !dec_uncorr && built[k*FLIT_W+:FLIT_W] != '0)
        kept = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected.delete();
      expected_slot.delete();
      in_codeword <= 1'b0;
      beat_index <= 0;
      order_ok <= 1'b1;
    end else begin
      int beat;
      order_ok <= 1'b1;
      if (pop && head_valid) begin
        if (expected.size() == 0 || expected[0] != head_flit || expected_slot[0] != int'(head_slot))
          order_ok <= 1'b0;
        if (expected.size() != 0) begin
          void'(expected.pop_front());
          void'(expected_slot.pop_front());
        end
      end
      if (cfg_lane_rst) begin
        in_codeword <= 1'b0;
      end else if (dec_valid && (dec_first || in_codeword)) begin
        logic [FLITS*FLIT_W-1:0] built;
        beat  = dec_first ? 0 : beat_index;
        built = codeword;
        if (beat < 32) begin
          built[beat*BEAT_W+:BEAT_W] = dec_data;
          for (int k = 0; k < FLITS; k++) begin
            if (beat * BEAT_W < (k + 1) * FLIT_W && (beat + 1) * BEAT_W >= (k + 1) * FLIT_W &&
                !dec_uncorr && built[k*FLIT_W+:FLIT_W] != '0) begin
              expected.push_back(built[k*FLIT_W+:FLIT_W]);
              expected_slot.push_back(k);
            end
          end
        end
        codeword <= built;
        beat_index <= beat + 1;
        in_codeword <= !(dec_last || beat == 33);
      end
    end
  end

  a_lane_order :
  assert property (@(posedge clk) disable iff (!rst_n) order_ok)
  else $error("lane queue released a flit out of order, with a wrong slot or never received");

endmodule

module gfl_rx_extract_checker #(
    parameter int NUM_LANES = 8
) (
    input logic clk,
    input logic rst_n,
    input logic lc_flush,
    input logic lc_link_up,
    input logic [1:0] lc_peer_epoch,
    input logic lc_peer_epoch_valid,
    input logic [11:0] rs_expected,
    input logic [NUM_LANES-1:0] al_locked,
    input logic [1:0] s1_valid,
    input logic [2047:0] s1_flit,
    input logic [5:0] s1_lane,
    input logic [1:0] mark_valid,
    input logic [5:0] mark_lane,
    input logic [1:0] ex_rs_wr_valid,
    input logic [23:0] ex_rs_wr_seq,
    input logic [1:0] ex_ev_crc_err,
    input logic [1:0] ex_peer_ack_valid,
    input logic ex_nak_rx_valid,
    input logic ex_init_rx_valid,
    input logic [1:0] ex_init_rx_epoch,
    input logic ex_init_rx_echo_valid,
    input logic [1:0] ex_init_rx_echo_epoch,
    input logic ex_init_rx_sender_up,
    input logic ex_nak_req_valid,
    input logic sp_nak_req_ready,
    input logic [11:0] ex_nak_req_base,
    input logic [511:0] ex_nak_req_map,
    input logic lc_lanes_idle,
    input logic [7:0] ex_far_locked,
    input logic [7:0] ex_far_healthy,
    input logic [103:0] ex_far_last,
    input logic [15:0] status_num_q,
    input logic status_num_valid_q,
    input logic [11:0] mark_q[NUM_LANES],
    input logic [NUM_LANES-1:0] marked_q,
    input logic [1023:0] newly_lost,
    input logic [10:0] ex_ev_lost
);

  localparam int NL = NUM_LANES;
  localparam int FLIT_W = 1024;

  // REFERENCE CRC
  // Bitwise reflected CRC-32, independent of the generated XOR tables.
  function automatic logic crc_good(input logic [FLIT_W-1:0] flit);
    logic [31:0] crc = 32'hffff_ffff;
    for (int i = 0; i < 992; i++) begin
      logic feedback = flit[i] ^ crc[0];
      crc = crc >> 1;
      if (feedback) crc = crc ^ 32'hedb8_8320;
    end
    return (crc ^ 32'hffff_ffff) == flit[1023:992];
  endfunction

  // MERGE RULES
  wire [FLIT_W-1:0] flit_first = s1_flit[0+:FLIT_W];
  wire [FLIT_W-1:0] flit_second = s1_flit[FLIT_W+:FLIT_W];
  wire [2:0] type_first = flit_first[26:24];
  wire [2:0] type_second = flit_second[26:24];

  a_merge_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_valid == 2'b11 |-> s1_lane[2:0] != s1_lane[5:3])
  else $error("two flits of one lane merged in one cycle");

  a_merge_single_nak :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_valid == 2'b11 |-> !(type_first == 3'd2 && type_second == 3'd2))
  else $error("two NAK flits merged in one cycle");

  a_merge_port_order :
  assert property (@(posedge clk) disable iff (!rst_n) s1_valid[1] |-> s1_valid[0])
  else $error("merge port 1 valid without port 0");

  // RESEQUENCER WRITES
  a_rs_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
      ex_rs_wr_valid == 2'b11 |-> ex_rs_wr_seq[1:0] != ex_rs_wr_seq[13:12])
  else $error("two resequencer writes in one bank");

  a_rs_packed :
  assert property (@(posedge clk) disable iff (!rst_n) ex_rs_wr_valid[1] |-> ex_rs_wr_valid[0])
  else $error("resequencer port 1 written without port 0");

  a_ack_packed :
  assert property (@(posedge clk) disable iff (!rst_n)
      ex_peer_ack_valid[1] |-> ex_peer_ack_valid[0])
  else $error("peer ack port 1 valid without port 0");

  // GOOD FLITS
  // What each merged flit may do is worked out here from its CRC, type and
  // epoch and the link state, and compared with what the extractor does a
  // cycle later.
  logic [1:0] crc_err;
  logic [1:0] allow_mark;
  logic [1:0] allow_data;
  logic [1:0] allow_ack;
  logic [1:0] allow_nak;
  logic [1:0] allow_init;
  logic [1:0] flit_good;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      logic [FLIT_W-1:0] flit;
      logic good;
      logic current;
      logic [2:0] kind;
      logic [11:0] ahead;
      logic data_far;
      flit = s1_flit[p*FLIT_W+:FLIT_W];
      good = s1_valid[p] && crc_good(flit);
      flit_good[p] = good;
      crc_err[p] = s1_valid[p] && !good && flit != '0;
      current = good && lc_link_up && lc_peer_epoch_valid && !lc_flush &&
          flit[29:28] == lc_peer_epoch;
      kind = flit[26:24];
      // A DATA flit moves the mark and carries the ack only when it is 0 to
      // 1023 ahead of E in this cycle
      ahead = flit[11:0] - rs_expected;
      data_far = kind == 3'd1 && ahead >= 12'd1024;
      allow_mark[p] = current && !data_far &&
          (kind == 3'd0 || (kind == 3'd1 && !flit[27]) || kind == 3'd2 || kind == 3'd3);
      allow_data[p] = current && kind == 3'd1;
      allow_ack[p] = current && !data_far && kind <= 3'd3;
      allow_nak[p] = current && kind == 3'd2;
      allow_init[p] = good && !lc_flush && kind == 3'd4;
    end
  end

  a_blank_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!s1_valid[0] || flit_first != '0) && (!s1_valid[1] || flit_second != '0))
  else $error("all-zero flit passed the lane queue");

  logic [1:0] allow_mark_q;
  logic [1:0] crc_err_count_q;
  logic [1:0] data_count_q;
  logic [1:0] ack_count_q;
  logic nak_q;
  logic init_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allow_mark_q <= 2'b00;
      crc_err_count_q <= 2'd0;
      data_count_q <= 2'd0;
      ack_count_q <= 2'd0;
      nak_q <= 1'b0;
      init_q <= 1'b0;
    end else begin
      allow_mark_q <= allow_mark;
      crc_err_count_q <= 2'(crc_err[0]) + 2'(crc_err[1]);
      data_count_q <= 2'(allow_data[0]) + 2'(allow_data[1]);
      ack_count_q <= 2'(allow_ack[0]) + 2'(allow_ack[1]);
      nak_q <= |allow_nak;
      init_q <= |allow_init;
    end
  end

  a_mark_good :
  assert property (@(posedge clk) disable iff (!rst_n) (mark_valid & ~allow_mark_q) == 2'b00)
  else $error("lane mark update from a flit that may not move a mark");

  a_mark_taken :
  assert property (@(posedge clk) disable iff (!rst_n) (allow_mark_q & ~mark_valid) == 2'b00)
  else $error("good flit did not update its lane mark");

  a_crc_err_count :
  assert property (@(posedge clk) disable iff (!rst_n) ex_ev_crc_err == crc_err_count_q)
  else $error("CRC error count %0d differs from the merged flits that fail", ex_ev_crc_err);

  a_data_good :
  assert property (@(posedge clk) disable iff (!rst_n)
      2'(ex_rs_wr_valid[0]) + 2'(ex_rs_wr_valid[1]) == data_count_q)
  else $error("resequencer writes differ from the good DATA flits");

  a_ack_good :
  assert property (@(posedge clk) disable iff (!rst_n)
      2'(ex_peer_ack_valid[0]) + 2'(ex_peer_ack_valid[1]) == ack_count_q)
  else $error("peer acks differ from the good flits that carry one");

  a_nak_good :
  assert property (@(posedge clk) disable iff (!rst_n) ex_nak_rx_valid == nak_q)
  else $error("NAK record differs from the good NAK flits");

  a_init_good :
  assert property (@(posedge clk) disable iff (!rst_n) ex_init_rx_valid == init_q)
  else $error("INIT record differs from the good INIT flits");

  // Two INIT flits can merge in one cycle, and the first port is kept
  a_init_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      allow_init[0] |=> {ex_init_rx_sender_up, ex_init_rx_echo_epoch, ex_init_rx_echo_valid,
                         ex_init_rx_epoch} == $past(
      flit_first[37:32]
  ))
  else $error("INIT record does not carry the first port's INIT");

  // DATA FAR FROM E
  // A DATA flit at the far edge of the window while E moves in the same
  // cycle is judged against the E of its classification cycle.
  logic [1:0] data_edge;
  logic [1:0] data_behind;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      logic [FLIT_W-1:0] flit;
      logic [11:0] ahead;
      flit = s1_flit[p*FLIT_W+:FLIT_W];
      ahead = flit[11:0] - rs_expected;
      data_edge[p] = allow_data[p] && !flit[27] && (ahead == 12'd2048 || ahead == 12'd2049);
      data_behind[p] = allow_data[p] && !flit[27] && ahead >= 12'd2048;
    end
  end

  c_data_edge_e_moving :
  cover property (@(posedge clk) disable iff (!rst_n) |data_edge ##1 rs_expected != $past(
      rs_expected
  ));

  c_data_first_behind :
  cover property (@(posedge clk) disable iff (!rst_n) |data_behind);

  // STATUS NUMBERS
  // The kept number is shadowed here from the rule as written: a STATUS of
  // the stored peer epoch passes when no number is kept or its number is 0
  // to 32767 ahead of the kept one, the newer of two passing is kept (the
  // second on equal numbers), and the kept number is forgotten at a flush, in
  // the cycle the stored peer epoch changes and while the lanes are idle.
  logic [15:0] shadow_num;
  logic shadow_valid;
  logic [1:0] peer_epoch_last;
  logic peer_valid_last;
  logic [1:0] status_good;
  logic [1:0] status_pass;
  logic [1:0] status_older;
  logic [15:0] status_num[2];
  logic [119:0] status_masks[2];  // last counts and both masks

  wire epoch_new = lc_peer_epoch_valid && (!peer_valid_last || peer_epoch_last != lc_peer_epoch);
  wire shadow_kept = shadow_valid && !epoch_new && !lc_lanes_idle;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      logic [FLIT_W-1:0] flit;
      logic [15:0] ahead;
      flit = s1_flit[p*FLIT_W+:FLIT_W];
      status_num[p] = flit[48+:16];
      for (int id = 7; id >= 0; id--) status_masks[p][16+id*13+:13] = flit[64+id*16+:13];
      status_masks[p][15:0] = flit[32+:16];
      status_good[p] = flit_good[p] && flit[26:24] == 3'd3 && !lc_flush &&
          lc_peer_epoch_valid && flit[29:28] == lc_peer_epoch;
      ahead = status_num[p] - shadow_num;
      status_pass[p] = status_good[p] && (!shadow_kept || !ahead[15]);
      status_older[p] = status_good[p] && shadow_kept && ahead[15];
    end
  end

  wire [15:0] second_ahead = status_num[1] - status_num[0];
  wire keep_second = status_pass[1] && (!status_pass[0] || !second_ahead[15]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_num <= '0;
      shadow_valid <= 1'b0;
      peer_epoch_last <= '0;
      peer_valid_last <= 1'b0;
    end else begin
      peer_epoch_last <= lc_peer_epoch;
      peer_valid_last <= lc_peer_epoch_valid;
      if (lc_flush) begin
        shadow_valid <= 1'b0;
      end else if (|status_pass) begin
        shadow_num   <= keep_second ? status_num[1] : status_num[0];
        shadow_valid <= 1'b1;
      end else if (!shadow_kept) begin
        shadow_valid <= 1'b0;
      end
    end
  end

  logic [119:0] far_last;
  logic [119:0] far_kept;
  logic far_update;
  logic flush_last;
  wire [119:0] far_now = {ex_far_last, ex_far_healthy, ex_far_locked};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far_last   <= '0;
      far_kept   <= '0;
      far_update <= 1'b0;
      flush_last <= 1'b0;
    end else begin
      far_last   <= far_now;
      far_kept   <= keep_second ? status_masks[1] : status_masks[0];
      far_update <= |status_pass;
      flush_last <= lc_flush;
    end
  end

  a_far_lanes_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      far_now != far_last |-> far_update || flush_last)
  else $error("FAR_LANES changed without a passing STATUS or a flush");

  a_far_lanes_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      far_update && !flush_last |-> far_now == far_kept)
  else $error("far masks and last counts %030h differ from the passing STATUS (%030h)", far_now, far_kept);

  a_far_lanes_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush_last |-> far_now == '0)
  else $error("FAR_LANES or the far last counts not cleared by a flush");

  a_status_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      status_num_valid_q == shadow_valid && (!shadow_valid || status_num_q == shadow_num))
  else
    $error(
        "kept STATUS number %0d (valid %b) differs from the rule (%0d, valid %b)",
        status_num_q,
        status_num_valid_q,
        shadow_num,
        shadow_valid
    );

  c_status_older :
  cover property (@(posedge clk) disable iff (!rst_n) |status_older && !(|status_pass));

  // LANE MARKS
  // A mark changes only through an update for its own lane in the cycle
  // before, and only forward, by less than half the sequence space.
  logic [11:0] mark_prev[NL];
  logic [NL-1:0] marked_prev;
  logic [NL-1:0] hit_prev;

  always_ff @(posedge clk) begin
    for (int l = 0; l < NL; l++) begin
      mark_prev[l] <= mark_q[l];
      hit_prev[l] <= (mark_valid[0] && mark_lane[2:0] == 3'(l)) ||
          (mark_valid[1] && mark_lane[5:3] == 3'(l));
    end
    marked_prev <= marked_q;
  end

  for (genvar l = 0; l < NL; l++) begin : g_mark
    wire moved = marked_q[l] && (!marked_prev[l] || mark_q[l] != mark_prev[l]);
    wire [11:0] step = mark_q[l] - mark_prev[l];

    a_mark_source :
    assert property (@(posedge clk) disable iff (!rst_n) moved |-> hit_prev[l])
    else $error("lane %0d mark moved without a good flit", l);

    a_mark_forward :
    assert property (@(posedge clk) disable iff (!rst_n)
        moved && marked_prev[l] |-> step < 12'd2048)
    else $error("lane %0d mark moved backwards", l);

    a_mark_locked :
    assert property (@(posedge clk) disable iff (!rst_n) marked_q[l] |-> $past(al_locked[l]))
    else $error("lane %0d marked while unlocked", l);
  end

  a_marks_flushed :
  assert property (@(posedge clk) disable iff (!rst_n) $past(lc_flush) |-> marked_q == '0)
  else $error("lane marks survived a flush");

  // LOSS COUNT
  logic [10:0] lost_count[4];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < 4; i++) lost_count[i] <= '0;
    end else begin
      lost_count[0] <= 11'($countones(newly_lost));
      for (int i = 1; i < 4; i++) lost_count[i] <= lost_count[i-1];
    end
  end

  a_lost_count :
  assert property (@(posedge clk) disable iff (!rst_n) ex_ev_lost == lost_count[3])
  else
    $error("lost count %0d differs from the numbers found lost (%0d)", ex_ev_lost, lost_count[3]);

  a_no_loss_unless_up :
  assert property (@(posedge clk) disable iff (!rst_n) !lc_link_up || lc_flush |-> newly_lost == '0)
  else $error("numbers found lost while the link is not UP");

  // NAK REQUESTS
  logic [523:0] nak_req_prev;

  always_ff @(posedge clk) nak_req_prev <= {ex_nak_req_base, ex_nak_req_map};

  a_nak_req_held :
  assert property (@(posedge clk) disable iff (!rst_n || lc_flush)
      ex_nak_req_valid && !sp_nak_req_ready |=>
      ex_nak_req_valid && {ex_nak_req_base, ex_nak_req_map} == nak_req_prev)
  else $error("NAK request withdrawn or changed before ready");

  a_nak_req_content :
  assert property (@(posedge clk) disable iff (!rst_n)
      ex_nak_req_valid |-> ex_nak_req_map != '0 && ex_nak_req_base[4:0] == 5'd0)
  else $error("NAK request with an empty map or a base off the 32 grid");

endmodule

bind gfl_rx_lane gfl_rx_lane_checker #(.QUEUE_DEPTH(QUEUE_DEPTH)) u_chk (.*);

bind gfl_rx_extract gfl_rx_extract_checker #(
    .NUM_LANES(NUM_LANES)
) u_chk (
    .status_num_q      (u_check.status_num_q),
    .status_num_valid_q(u_check.status_num_valid_q),
    .mark_q            (u_loss.mark_q),
    .marked_q          (u_loss.marked_q),
    .newly_lost        (u_loss.newly_lost),
    .*
);

// NAK timing of the RX request generator
module gfl_rx_nak_checker (
    input logic clk,
    input logic rst_n,
    input logic lc_flush,
    input logic [19:0] cfg_nak_period,
    input logic [11:0] rs_expected,
    input logic [1023:0] rs_entered,
    input logic [1023:0] lost,
    input logic [1023:0] passed,
    input logic ex_nak_req_valid,
    input logic sp_nak_req_ready,
    input logic [11:0] ex_nak_req_base,
    input logic [511:0] ex_nak_req_map
);

  // NAK PERIODS
  // Periods are counted from rst_n or the flush. A number is NAKed in the
  // period its request is accepted, and it is due again once neither that
  // period nor the next holds it, if it is still lost and not entered.
  logic [20:0] period_count;
  logic [1023:0] naked_now;  // NAKed in this period
  logic [1023:0] naked_last;  // NAKed in the last period
  logic [1023:0] accepted;

  wire accept = ex_nak_req_valid && sp_nak_req_ready;
  wire period_over = period_count + 21'd1 >= {1'b0, cfg_nak_period};
  wire [1023:0] lost_live = lost & ~passed;

  always_comb begin
    logic [11:0] number;
    accepted = '0;
    for (int i = 0; i < 512; i++) begin
      number = ex_nak_req_base + 12'(i);
      if (accept && ex_nak_req_map[i]) accepted[number[9:0]] = 1'b1;
    end
    accepted = accepted & lost_live;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_count <= '0;
      naked_now    <= '0;
      naked_last   <= '0;
    end else if (lc_flush) begin
      period_count <= '0;
      naked_now    <= '0;
      naked_last   <= '0;
    end else if (period_over) begin
      period_count <= '0;
      naked_now    <= accepted;
      naked_last   <= naked_now & ~passed;
    end else begin
      period_count <= period_count + 21'd1;
      naked_now    <= (naked_now & ~passed) | accepted;
      naked_last   <= naked_last & ~passed;
    end
  end

  // DUE NUMBERS
  // The two regions cover E rounded down to 32 onwards, so the indexes just
  // below E stand for numbers past the end of region 1 and wait.
  logic [1023:0] beyond;
  logic [1023:0] due;
  logic [1023:0] due_q;

  always_comb begin
    logic [9:0] index;
    beyond = '0;
    for (int i = 0; i < 32; i++) begin
      index = {rs_expected[9:5], 5'd0} + 10'(i);
      if (i < int'(rs_expected[4:0])) beyond[index] = 1'b1;
    end
    due = lost_live & ~rs_entered & ~(naked_now & ~passed) & ~(naked_last & ~passed) & ~beyond;
  end

  always_ff @(posedge clk) due_q <= due;

  // REQUESTS
  // With no request held, one is formed in the next cycle exactly when a
  // number is due, and it names only numbers that were due.
  logic [1023:0] named;

  always_comb begin
    logic [11:0] number;
    named = '0;
    for (int i = 0; i < 512; i++) begin
      number = ex_nak_req_base + 12'(i);
      if (ex_nak_req_map[i]) named[number[9:0]] = 1'b1;
    end
  end

  a_nak_due_requested :
  assert property (@(posedge clk) disable iff (!rst_n || lc_flush)
      !ex_nak_req_valid && due != '0 |=> ex_nak_req_valid)
  else $error("no NAK request in the cycle after a lost number fell due");

  a_nak_not_due :
  assert property (@(posedge clk) disable iff (!rst_n || lc_flush)
      !ex_nak_req_valid && due == '0 |=> !ex_nak_req_valid)
  else $error("NAK request formed with no number due");

  a_nak_names_due :
  assert property (@(posedge clk) disable iff (!rst_n || lc_flush)
      !ex_nak_req_valid ##1 ex_nak_req_valid |-> (named & ~due_q) == '0)
  else $error("NAK request with base %0d names a number that was not due", ex_nak_req_base);

endmodule

bind gfl_rx_nak gfl_rx_nak_checker u_chk (.*);
