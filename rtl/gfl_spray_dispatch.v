// TX dispatch: lane eligibility, weighted deficit lane choice and the lane mark
module gfl_spray_dispatch #(
    parameter integer NUM_LANES = 8
) (
    clk,
    rst_n,
    lc_flush,
    lc_reinit_next,
    cfg_lane_tx_en,
    cfg_lane_data_en,
    cfg_lane_rate,
    cfg_lane_rst,
    ex_far_locked,
    ex_far_healthy,
    ex_far_last,
    enc_slot_req,
    enc_next_count,
    lane_count,
    lane_count_next,
    ctrl_busy,
    ctrl_busy_next,
    lane_tail_banks,
    lane_tail_banks_next,
    new_count,
    new_flit,
    new_pop,
    rb_rp_valid,
    sp_rb_rp_ready,
    rb_rp_flit,
    lane_running,
    lane_nak_ok,
    data_write,
    data_select,
    first_flit,
    first_replay,
    second_flit,
    second_replay,
    lane_mark,
    sp_next_seq,
    sp_ev_replay_flits,
    sp_ev_lane_data
);

  `include "gfl_defs.vh"

  localparam integer NL = NUM_LANES;
  localparam integer QUEUE_COUNT_W = 2;
  localparam integer BUF_COUNT_W = 4;
  localparam integer DEFICIT_W = 2;
  localparam integer COUNT_W = GFL_LF_COUNT_W;
  localparam integer LAST_W = GFL_STATUS_LAST_W;
  localparam [COUNT_W-1:0] SPAN_MAX = {1'b1, {(COUNT_W - 1) {1'b0}}};
  localparam [QUEUE_COUNT_W-1:0] QUEUE_DEPTH = 2;
  localparam [DEFICIT_W-1:0] WEIGHT_PAM4 = 2;
  localparam [DEFICIT_W-1:0] WEIGHT_NRZ = 1;

  input wire clk;
  input wire rst_n;
  input wire lc_flush;
  input wire lc_reinit_next;
  input wire [NL-1:0] cfg_lane_tx_en;
  input wire [NL-1:0] cfg_lane_data_en;
  input wire [NL-1:0] cfg_lane_rate;
  input wire [NL-1:0] cfg_lane_rst;
  input wire [GFL_STATUS_MASK_W-1:0] ex_far_locked;
  input wire [GFL_STATUS_MASK_W-1:0] ex_far_healthy;
  input wire [GFL_STATUS_LASTS_W-1:0] ex_far_last;
  input wire [NL-1:0] enc_slot_req;
  input wire [NL*GFL_LF_COUNT_W-1:0] enc_next_count;
  input wire [NL*QUEUE_COUNT_W-1:0] lane_count;
  input wire [NL*QUEUE_COUNT_W-1:0] lane_count_next;
  input wire [NL-1:0] ctrl_busy;  // lanes held for a waiting control flit
  input wire [NL-1:0] ctrl_busy_next;
  input wire [NL*GFL_BANKS-1:0] lane_tail_banks;  // lane tail is DATA of the bank
  input wire [NL*GFL_BANKS-1:0] lane_tail_banks_next;
  input wire [BUF_COUNT_W-1:0] new_count;
  input wire [2*GFL_FLIT_W-1:0] new_flit;
  output wire [1:0] new_pop;
  input wire [2-1:0] rb_rp_valid;
  output wire [2-1:0] sp_rb_rp_ready;
  input wire [2*GFL_FLIT_W-1:0] rb_rp_flit;
  output wire [NL-1:0] lane_running;
  output wire [NL-1:0] lane_nak_ok;
  output wire [NL-1:0] data_write;
  output wire [NL-1:0] data_select;  // 1 takes the second flit
  output wire [GFL_FLIT_W-1:0] first_flit;
  output wire first_replay;
  output wire [GFL_FLIT_W-1:0] second_flit;
  output wire second_replay;
  output wire [GFL_SEQ_W-1:0] lane_mark;  // G
  output wire [GFL_SEQ_W-1:0] sp_next_seq;  // G + 1
  output wire [GFL_EVENT_COUNT_W-1:0] sp_ev_replay_flits;
  output wire [NL-1:0] sp_ev_lane_data;  // DATA written into the lane's queue

  // LANE PICK
  function automatic [NL-1:0] lowest;
    input [NL-1:0] mask;
    begin
      lowest = mask & (~mask + 1'b1);
    end
  endfunction

  // Round robin from the pointer, which is held as the set of lanes at or after it
  function automatic [NL-1:0] rotate_pick;
    input [NL-1:0] mask;
    input [NL-1:0] from;
    begin
      rotate_pick = (|(mask & from)) ? lowest(mask & from) : lowest(mask);
    end
  endfunction

  // Lanes whose slot is due with an empty queue go first, then lanes with deficit left
  function automatic [NL-1:0] tier_pick;
    input [NL-1:0] mask;
    input [NL-1:0] due;
    input [NL-1:0] left;
    input [NL-1:0] from;
    begin
      if (|(mask & due)) begin
        tier_pick = rotate_pick(mask & due, from);
      end else if (|(mask & left)) begin
        tier_pick = rotate_pick(mask & left, from);
      end else begin
        tier_pick = rotate_pick(mask, from);
      end
    end
  endfunction

  // ELIGIBILITY
  reg  [NL-1:0] running_q;
  reg  [NL-1:0] new_ok_q;
  reg  [NL-1:0] replay_ok_q;
  reg  [NL-1:0] nak_ok_q;
  reg  [NL-1:0] nrz_q;
  reg  [NL-1:0] relock_wait_q;  // stopped lanes not yet seen relocked by the far RX

  wire [NL-1:0] running = cfg_lane_tx_en & ~cfg_lane_rst;
  wire [NL-1:0] far_locked = running & ex_far_locked[NL-1:0] & ~relock_wait_q;
  wire [NL-1:0] data_lanes = far_locked & cfg_lane_data_en;
  wire [NL-1:0] data_healthy = data_lanes & ex_far_healthy[NL-1:0];
  wire [NL-1:0] replay_ok = (|data_healthy) ? data_healthy : data_lanes;
  wire [NL-1:0] nak_ok = (|data_lanes) ? replay_ok : far_locked;

  // RELOCK WAIT
  // A far RX that has not yet seen a lane stop still reports it locked to the
  // old stream, and may never lose lock when the zeros fill the cut codeword
  // exactly. A stopped lane is held back from DATA and NAK until a STATUS
  // names a codeword of the restarted stream, a last count from the base up
  // to one below the framer's next count. Counts run on across a stop, so
  // every count of the old stream lies below the base. The base trails the
  // framer by at most half the count range, so a long wait cannot wrap it.
  wire [NL-1:0] relocked;

  genvar lane_index;
  generate
    for (lane_index = 0; lane_index < NL; lane_index = lane_index + 1) begin : g_relock
      reg [COUNT_W-1:0] base_q;
      wire [COUNT_W-1:0] next_count = enc_next_count[lane_index*COUNT_W+:COUNT_W];
      wire [LAST_W-1:0] far_last = ex_far_last[lane_index*LAST_W+:LAST_W];
      wire [COUNT_W-1:0] far_count = far_last[COUNT_W-1:0];
      wire [COUNT_W-1:0] span = next_count - base_q;
      wire [COUNT_W-1:0] far_ahead = far_count - base_q;

      assign relocked[lane_index] = ex_far_locked[lane_index] &&
          far_last[GFL_STATUS_LAST_VALID_BIT] && (far_ahead < span);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          base_q <= {COUNT_W{1'b0}};
        end else if (!running[lane_index]) begin
          base_q <= next_count;
        end else if (span > SPAN_MAX) begin
          base_q <= base_q + 1'b1;
        end
      end
    end
  endgenerate

  wire [NL-1:0] stopping = running_q & ~running;
  wire [NL-1:0] relock_wait_next = stopping | (relock_wait_q & ~(running & relocked));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q     <= {NL{1'b0}};
      relock_wait_q <= {NL{1'b0}};
      new_ok_q      <= {NL{1'b0}};
      replay_ok_q   <= {NL{1'b0}};
      nak_ok_q      <= {NL{1'b0}};
      nrz_q         <= {NL{1'b0}};
    end else begin
      running_q     <= running;
      relock_wait_q <= relock_wait_next;
      new_ok_q      <= data_lanes;
      replay_ok_q   <= replay_ok;
      nak_ok_q      <= nak_ok;
      nrz_q         <= cfg_lane_rate;
    end
  end

  assign lane_running = running_q;
  assign lane_nak_ok  = nak_ok_q;

  // FREE LANES
  reg     [NL-1:0] room;
  reg     [NL-1:0] room_next;
  reg     [NL-1:0] empty;
  integer          lane;

  always @(*) begin
    for (lane = 0; lane < NL; lane = lane + 1) begin
      room[lane]      = lane_count[lane*QUEUE_COUNT_W+:QUEUE_COUNT_W] != QUEUE_DEPTH;
      room_next[lane] = lane_count_next[lane*QUEUE_COUNT_W+:QUEUE_COUNT_W] != QUEUE_DEPTH;
      empty[lane]     = lane_count[lane*QUEUE_COUNT_W+:QUEUE_COUNT_W] == {QUEUE_COUNT_W{1'b0}};
    end
  end

  wire [NL-1:0] credit;  // lanes with deficit left
  reg [NL-1:0] from_q;

  wire [NL-1:0] free = running_q & room & ~ctrl_busy & {NL{!lc_flush}};
  wire [NL-1:0] urgent = enc_slot_req & empty;
  wire [NL-1:0] replay_mask = replay_ok_q & free;
  wire [NL-1:0] new_mask = new_ok_q & free;

  // SLOT ALTERNATION
  // A DATA flit never goes behind DATA of its own bank on a lane, so lanes
  // are opened per bank from their tails.
  wire [NL-1:0] open_now[0:GFL_BANKS-1];
  wire [NL-1:0] open_next[0:GFL_BANKS-1];

  genvar bank;
  genvar tail_lane;
  generate
    for (bank = 0; bank < GFL_BANKS; bank = bank + 1) begin : g_bank
      for (tail_lane = 0; tail_lane < NL; tail_lane = tail_lane + 1) begin : g_tail
        assign open_now[bank][tail_lane]  = !lane_tail_banks[tail_lane*GFL_BANKS+bank];
        assign open_next[bank][tail_lane] = !lane_tail_banks_next[tail_lane*GFL_BANKS+bank];
      end
    end
  endgenerate

  wire [GFL_BANK_W-1:0] replay_bank0 = rb_rp_flit[GFL_HDR_SEQ_LSB+:GFL_BANK_W];
  wire [GFL_BANK_W-1:0] replay_bank1 = rb_rp_flit[GFL_FLIT_W+GFL_HDR_SEQ_LSB+:GFL_BANK_W];
  wire [GFL_BANK_W-1:0] new_bank0 = new_flit[GFL_HDR_SEQ_LSB+:GFL_BANK_W];
  wire [GFL_BANK_W-1:0] new_bank1 = new_flit[GFL_FLIT_W+GFL_HDR_SEQ_LSB+:GFL_BANK_W];

  wire [NL-1:0] replay_open0 = replay_mask & open_now[replay_bank0];
  wire [NL-1:0] replay_open1 = replay_mask & open_now[replay_bank1];
  wire [NL-1:0] new_open = new_mask & open_now[new_bank0];
  wire [NL-1:0] new_open1 = new_mask & open_now[new_bank1];

  // CANDIDATE LANES
  wire [NL-1:0] replay_first = tier_pick(replay_open0, urgent, credit, from_q);
  wire [NL-1:0] replay_second = tier_pick(replay_open1 & ~replay_first, urgent, credit, from_q);
  wire [NL-1:0] new_first = tier_pick(new_open, urgent, credit, from_q);
  wire [NL-1:0] new_second = tier_pick(new_open1 & ~new_first, urgent, credit, from_q);
  wire [NL-1:0] new_after_replay = tier_pick(new_open & ~replay_first, urgent, credit, from_q);

  // REPLAY READY
  // Ready is worked out a cycle ahead from the lanes that will be free for a
  // replay after this edge and open for its bank, so it leaves from a flop
  // and a lane is sure to be there when the offer is taken. An offer not
  // taken now is offered again, so its bank is known. Any other offer may
  // have any bank, and every bank then needs its lanes. A flush coming or
  // ending holds ready low.
  reg [1:0] ready_q;
  wire [NL-1:0] replay_next = replay_ok & running & room_next & ~ctrl_busy_next;
  wire [GFL_BANKS-1:0] bank_one;  // a free lane open for the bank
  wire [GFL_BANKS-1:0] bank_two;  // two of them

  generate
    for (bank = 0; bank < GFL_BANKS; bank = bank + 1) begin : g_ready
      wire [NL-1:0] admit = replay_next & open_next[bank];

      assign bank_one[bank] = |admit;
      assign bank_two[bank] = |(admit & (admit - 1'b1));
    end
  endgenerate

  // ORDER OF SERVICE
  // Replays go ahead of new flits. Each source stays in order, so port 1 and
  // the second new flit move only behind their first.
  wire new_avail0 = new_count != {BUF_COUNT_W{1'b0}};
  wire new_avail1 = new_count > {{(BUF_COUNT_W - 1) {1'b0}}, 1'b1};
  wire ready0 = ready_q[0];
  wire ready1 = ready_q[1];
  wire take_replay0 = rb_rp_valid[0] && ready0;
  wire take_replay1 = take_replay0 && rb_rp_valid[1] && ready1;
  wire take_new_after = take_replay0 && !take_replay1 && new_avail0 && (|new_after_replay);
  wire take_new0 = !take_replay0 && new_avail0 && (|new_first);
  wire take_new1 = take_new0 && new_avail1 && (|new_second);

  wire [NL-1:0] first_lane = take_replay0 ? replay_first : (take_new0 ? new_first : {NL{1'b0}});
  wire [          NL-1:0] second_lane = take_replay1 ? replay_second :
      (take_new_after ? new_after_replay : (take_new1 ? new_second : {NL{1'b0}}));

  assign data_write     = first_lane | second_lane;
  assign data_select    = second_lane;
  assign sp_rb_rp_ready = {ready1, ready0};
  assign new_pop        = {1'b0, take_new0 || take_new_after} + {1'b0, take_new1};

  // READY REGISTER
  wire offer_stays = rb_rp_valid[0] && !take_replay0;
  wire offer_pair_stays = offer_stays && rb_rp_valid[1];
  wire ready0_next = offer_stays ? bank_one[replay_bank0] : (&bank_one);
  wire ready1_next = offer_pair_stays ? (bank_one[replay_bank0] && bank_two[replay_bank1]) :
      (&bank_two);
  wire ready_allowed = !lc_flush && !lc_reinit_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 2'b00;
    end else begin
      ready_q <= {ready_allowed && ready1_next, ready_allowed && ready0_next};
    end
  end

  // FLIT SELECTION
  wire [GFL_FLIT_W-1:0] new_flit0 = new_flit[0+:GFL_FLIT_W];
  wire [GFL_FLIT_W-1:0] new_flit1 = new_flit[GFL_FLIT_W+:GFL_FLIT_W];
  wire [GFL_FLIT_W-1:0] replay_flit0 = rb_rp_flit[0+:GFL_FLIT_W];
  wire [GFL_FLIT_W-1:0] replay_flit1 = rb_rp_flit[GFL_FLIT_W+:GFL_FLIT_W];

  assign first_flit    = take_replay0 ? replay_flit0 : new_flit0;
  assign first_replay  = take_replay0;
  assign second_flit   = take_replay1 ? replay_flit1 : (take_replay0 ? new_flit0 : new_flit1);
  assign second_replay = take_replay1;

  // LANE MARK
  // G follows the newest first transmission written into any lane queue.
  // The sent bound G + 1 for the replay buffer is kept in its own register.
  reg  [GFL_SEQ_W-1:0] mark_q;
  reg  [GFL_SEQ_W-1:0] sent_next_q;
  wire [GFL_SEQ_W-1:0] new_seq0 = new_flit0[GFL_HDR_SEQ_LSB+:GFL_SEQ_W];
  wire [GFL_SEQ_W-1:0] new_seq1 = new_flit1[GFL_HDR_SEQ_LSB+:GFL_SEQ_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_q <= GFL_SEQ_NONE;
      sent_next_q <= {GFL_SEQ_W{1'b0}};
    end else if (lc_flush) begin
      mark_q <= GFL_SEQ_NONE;
      sent_next_q <= {GFL_SEQ_W{1'b0}};
    end else if (take_new1) begin
      mark_q <= new_seq1;
      sent_next_q <= new_seq1 + 1'b1;
    end else if (take_new0 || take_new_after) begin
      mark_q <= new_seq0;
      sent_next_q <= new_seq0 + 1'b1;
    end
  end

  assign lane_mark   = mark_q;
  assign sp_next_seq = sent_next_q;

  // DEFICITS
  // Every lane is topped up to its weight once no lane with room has deficit left.
  wire [NL-1:0] picked = first_lane | second_lane;
  wire [NL-1:0] last_pick = (|second_lane) ? second_lane : first_lane;
  wire [NL-1:0] credit_after;
  wire refill = !(|((replay_mask | new_mask) & credit_after));

  generate
    for (lane_index = 0; lane_index < NL; lane_index = lane_index + 1) begin : g_deficit
      reg [DEFICIT_W-1:0] deficit_q;
      wire [DEFICIT_W-1:0] deficit_after = (picked[lane_index] && credit[lane_index]) ?
          deficit_q - 1'b1 : deficit_q;

      assign credit[lane_index] = deficit_q != {DEFICIT_W{1'b0}};
      assign credit_after[lane_index] = deficit_after != {DEFICIT_W{1'b0}};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          deficit_q <= {DEFICIT_W{1'b0}};
        end else if (lc_flush) begin
          deficit_q <= {DEFICIT_W{1'b0}};
        end else if (refill) begin
          deficit_q <= nrz_q[lane_index] ? WEIGHT_NRZ : WEIGHT_PAM4;
        end else begin
          deficit_q <= deficit_after;
        end
      end
    end
  endgenerate

  // ROUND ROBIN POINTER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      from_q <= {NL{1'b1}};
    end else if (lc_flush) begin
      from_q <= {NL{1'b1}};
    end else if (|picked) begin
      from_q <= ~(last_pick | (last_pick - 1'b1));
    end
  end

  // EVENTS
  reg [GFL_EVENT_COUNT_W-1:0] ev_replay_flits_q;
  reg [NL-1:0] ev_lane_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_replay_flits_q <= {GFL_EVENT_COUNT_W{1'b0}};
      ev_lane_data_q    <= {NL{1'b0}};
    end else begin
      ev_replay_flits_q <= {1'b0, take_replay0} + {1'b0, take_replay1};
      ev_lane_data_q    <= data_write;
    end
  end

  assign sp_ev_replay_flits = ev_replay_flits_q;
  assign sp_ev_lane_data    = ev_lane_data_q;

endmodule
