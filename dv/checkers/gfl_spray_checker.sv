// TX sprayer queue, ordering, window and handshake invariants
module gfl_spray_checker #(
    parameter integer NUM_LANES = 8
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   lc_flush,
    input wire                   lc_reinit_next,
    input wire                   cfg_link_rst_set,
    input wire                   lc_link_up,
    input wire [            1:0] lc_epoch,
    input wire                   lc_init_send,
    input wire                   s_axis_tvalid,
    input wire                   s_axis_tready,
    input wire [         1919:0] s_axis_tdata,
    input wire [            1:0] s_axis_tuser,
    input wire [           10:0] cfg_window,
    input wire [  NUM_LANES-1:0] cfg_lane_tx_en,
    input wire [  NUM_LANES-1:0] cfg_lane_data_en,
    input wire [  NUM_LANES-1:0] cfg_lane_rst,
    input wire [            7:0] ex_far_locked,
    input wire [            7:0] ex_far_healthy,
    input wire [          103:0] ex_far_last,
    input wire [NUM_LANES*12-1:0] enc_next_count,
    input wire [            1:0] sp_rb_wr_valid,
    input wire [           23:0] sp_rb_wr_seq,
    input wire [           11:0] sp_next_seq,
    input wire [           11:0] rb_oldest,
    input wire [            1:0] rb_rp_valid,
    input wire [            1:0] sp_rb_rp_ready,
    input wire [         2047:0] rb_rp_flit,
    input wire                   ex_nak_req_valid,
    input wire                   sp_nak_req_ready,
    input wire [           11:0] ex_nak_req_base,
    input wire [          511:0] ex_nak_req_map,
    input wire [  NUM_LANES-1:0] enc_slot_req,
    input wire [  NUM_LANES-1:0] sp_slot_valid,
    input wire [ NUM_LANES*1024-1:0] sp_slot_flit,
    input wire [NUM_LANES*2-1:0] lane_count,
    input wire [  NUM_LANES-1:0] lane_running,
    input wire [  NUM_LANES-1:0] ctrl_busy,
    input wire [  NUM_LANES-1:0] data_write,
    input wire [  NUM_LANES-1:0] data_select,
    input wire [  NUM_LANES-1:0] write_nak,
    input wire [  NUM_LANES-1:0] write_init,
    input wire [  NUM_LANES-1:0] write_status,
    input wire [         1023:0] first_flit,
    input wire                   first_replay,
    input wire [         1023:0] second_flit,
    input wire                   second_replay,
    input wire [           11:0] lane_mark
);

  localparam integer NL = NUM_LANES;

  wire  [NL-1:0] ctrl_write = write_nak | write_init | write_status;

  // CLIENT ASSUMPTIONS
  // The previous cycle's beat and NAK request are kept here to check that
  // they stay unchanged while they wait.
  logic [1921:0] beat_q;
  logic [ 523:0] nak_req_q;

  always_ff @(posedge clk) begin
    beat_q    <= {s_axis_tuser, s_axis_tdata};
    nak_req_q <= {ex_nak_req_base, ex_nak_req_map};
  end

  wire beat_held = beat_q == {s_axis_tuser, s_axis_tdata};
  wire nak_req_held = nak_req_q == {ex_nak_req_base, ex_nak_req_map};

  assume property (@(posedge clk) disable iff (!rst_n)
      s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid && beat_held)
  else $error("client changed or dropped a beat before tready");

  // NEIGHBOUR ASSUMPTIONS
  assume property (@(posedge clk) disable iff (!rst_n) rb_rp_valid[1] |-> rb_rp_valid[0])
  else $error("replay port 1 valid without port 0");

  assume property (@(posedge clk) disable iff (!rst_n || lc_flush)
      ex_nak_req_valid && !sp_nak_req_ready |=> ex_nak_req_valid && nak_req_held)
  else $error("NAK request withdrawn or changed before ready");

  // READY RULES
  assert property (@(posedge clk) disable iff (!rst_n) lc_flush || !lc_link_up |-> !s_axis_tready)
  else $error("tready high while flushing or link down");

  assert property (@(posedge clk) disable iff (!rst_n)
      lc_reinit_next || cfg_link_rst_set |=> !s_axis_tready)
  else $error("tready high at the edge where a flush or link soft reset starts");

  assert property (@(posedge clk) disable iff (!rst_n) sp_rb_rp_ready[1] |-> sp_rb_rp_ready[0])
  else $error("replay port 1 ready without port 0");

  assert property (@(posedge clk) disable iff (!rst_n)
      lc_flush |-> sp_rb_rp_ready == 2'b00 && !sp_nak_req_ready && sp_rb_wr_valid == 2'b00)
  else $error("a port accepts or writes while flushing");

  // WINDOW
  // N is counted here from the accepted beats, independently of the design.
  logic [11:0] accepted_q;
  wire  [ 1:0] beat_flits = {1'b0, s_axis_tuser[0]} + {1'b0, s_axis_tuser[1]};
  wire  [10:0] window_eff = (cfg_window < 11'd2) ? 11'd2 : cfg_window;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_q <= 12'd0;
    end else if (lc_flush) begin
      accepted_q <= 12'd0;
    end else if (s_axis_tvalid && s_axis_tready) begin
      accepted_q <= accepted_q + {10'd0, beat_flits};
    end
  end

  // A window lowered with flits outstanding only holds back later beats, so
  // the check is made where a beat is taken, against the window of the cycle
  // that raised tready or of this one.
  logic [10:0] window_prev_q;

  always_ff @(posedge clk) window_prev_q <= window_eff;

  wire [10:0] window_allowed = (window_prev_q > window_eff) ? window_prev_q : window_eff;

  assert property (@(posedge clk) disable iff (!rst_n || lc_flush || !lc_link_up)
      s_axis_tvalid && s_axis_tready |->
      {1'b0, 12'(accepted_q + {10'd0, beat_flits} - rb_oldest)} <= {2'b00, window_allowed})
  else $error("window exceeded: N %0d O %0d W %0d", accepted_q, rb_oldest, window_eff);

  // REPLAY BUFFER WRITES
  // Every number is written once, in order from 0 after a flush.
  logic [11:0] written_q;
  wire  [11:0] wr_seq0 = sp_rb_wr_seq[11:0];
  wire  [11:0] wr_seq1 = sp_rb_wr_seq[23:12];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= 12'd0;
    end else if (lc_flush) begin
      written_q <= 12'd0;
    end else begin
      written_q <= written_q + {11'd0, sp_rb_wr_valid[0]} + {11'd0, sp_rb_wr_valid[1]};
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) sp_rb_wr_valid[1] |-> sp_rb_wr_valid[0])
  else $error("replay buffer write on port 1 without port 0");

  assert property (@(posedge clk) disable iff (!rst_n || lc_flush)
      sp_rb_wr_valid[0] |-> wr_seq0 == written_q)
  else $error("replay buffer write of %0d, expected %0d", wr_seq0, written_q);

  assert property (@(posedge clk) disable iff (!rst_n || lc_flush)
      sp_rb_wr_valid[1] |-> wr_seq1 == written_q + 12'd1)
  else $error("replay buffer port 1 write of %0d, expected %0d", wr_seq1, written_q + 12'd1);

  assert property (@(posedge clk) disable iff (!rst_n || lc_flush)
      12'(written_q - sp_next_seq) < 12'd1024)
  else $error("sp_next_seq %0d is ahead of the replay buffer writes (%0d)", sp_next_seq, written_q);

  assert property (@(posedge clk) disable iff (!rst_n || lc_flush)
      sp_rb_wr_valid[0] |-> 12'(wr_seq0 - rb_oldest) < 12'd1024)
  else $error("replay buffer write of %0d outside the window at O %0d", wr_seq0, rb_oldest);

  // FIRST TRANSMISSION ORDER
  // New flits enter the lane queues in sequence order, and G is the last one.
  logic [11:0] dispatched_q;
  wire         first_new = |(data_write & ~data_select) && !first_replay;
  wire         second_new = |(data_write & data_select) && !second_replay;
  wire  [11:0] first_seq = first_flit[11:0];
  wire  [11:0] second_seq = second_flit[11:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dispatched_q <= 12'd0;
    end else if (lc_flush) begin
      dispatched_q <= 12'd0;
    end else begin
      dispatched_q <= dispatched_q + {11'd0, first_new} + {11'd0, second_new};
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || lc_flush)
      first_new |-> first_seq == dispatched_q)
  else $error("new flit %0d dispatched out of order, expected %0d", first_seq, dispatched_q);

  assert property (@(posedge clk) disable iff (!rst_n || lc_flush)
      second_new |-> second_seq == dispatched_q + {11'd0, first_new})
  else $error("second new flit %0d dispatched out of order", second_seq);

  assert property (@(posedge clk) disable iff (!rst_n || lc_flush)
      lane_mark == dispatched_q - 12'd1)
  else $error("lane mark %0d is not the last new flit dispatched", lane_mark);

  assert property (@(posedge clk) disable iff (!rst_n)
      |(data_write & data_select) |-> |(data_write & ~data_select))
  else $error("second dispatch write without the first");

  assert property (@(posedge clk) disable iff (!rst_n) second_new && !first_new |-> first_replay)
  else $error("second write is new while the first is neither new nor a replay");

  // NOTHING WITH A MARK OUTSIDE UP
  // A slot formed in INIT is an INIT, queued or in place of a NULL, and
  // STATUS is queued only while UP. The slot stage forms the flit in the
  // cycle after the framer's request and presents it one cycle later.
  logic [NL-1:0] slot_req_p;
  logic [NL-1:0] slot_in_init_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_req_p     <= '0;
      slot_in_init_q <= '0;
    end else begin
      slot_req_p     <= enc_slot_req;
      slot_in_init_q <= slot_req_p & {NL{!lc_link_up && !lc_flush}};
    end
  end

  for (genvar lane = 0; lane < NL; lane++) begin : g_init_slot
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_in_init_q[lane] |-> sp_slot_valid[lane] && sp_slot_flit[lane*1024+24+:3] == 3'd4)
    else $error("lane %0d formed a slot of type %0d in INIT", lane, sp_slot_flit[lane*1024+24+:3]);
  end

  // A slot formed while DOWN is an INIT with the new epoch, no echo, not UP,
  // and mark and ack 4095, from the first cycle of the flush on.
  logic [NL-1:0] slot_in_down_q;
  logic [   1:0] down_epoch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_in_down_q <= '0;
    end else begin
      slot_in_down_q <= slot_req_p & {NL{lc_flush}};
    end
  end

  always_ff @(posedge clk) begin
    down_epoch_q <= lc_epoch;
  end

  for (genvar lane = 0; lane < NL; lane++) begin : g_down_slot
    wire [1023:0] flit = sp_slot_flit[lane*1024+:1024];

    assert property (@(posedge clk) disable iff (!rst_n)
        slot_in_down_q[lane] |-> sp_slot_valid[lane] && flit[26:24] == 3'd4 && flit[29:28] == down_epoch_q
        && flit[33:32] == down_epoch_q && !flit[34] && !flit[37])
    else $error("lane %0d formed a slot while DOWN that is not a fresh INIT", lane);

    assert property (@(posedge clk) disable iff (!rst_n)
        slot_in_down_q[lane] |-> flit[11:0] == 12'd4095 && flit[23:12] == 12'd4095)
    else $error("lane %0d INIT formed while DOWN carries mark %0d and ack %0d", lane, flit[11:0], flit[23:12]);
  end

  assert property (@(posedge clk) disable iff (!rst_n) write_status != '0 |-> lc_link_up)
  else $error("STATUS queued outside UP");

  // INIT SCHEDULE
  // Every INIT request of link control allows one queued INIT on each lane
  // running at that time. A flush or a lane that stops cancels what is owed.
  logic [NL-1:0] init_owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_owed_q <= '0;
    end else if (lc_flush) begin
      init_owed_q <= '0;
    end else begin
      init_owed_q <= ((init_owed_q & ~write_init) | {NL{lc_init_send}}) & lane_running;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) (write_init & ~init_owed_q) == '0)
  else $error("INIT queued on lanes %b without a request, owed on %b", write_init, init_owed_q);

  // LANE RULES
  // Eligibility is worked out here from the previous cycle's registers and
  // far lane masks, since a change applies to flits placed from the next
  // cycle.
  logic [NL-1:0] running_p;
  logic [NL-1:0] locked_p;
  logic [NL-1:0] healthy_p;
  logic [NL-1:0] data_en_p;
  logic [NL-1:0] unseen_q;  // stopped lanes not yet seen in a far last count
  logic [NL-1:0] unseen_p;
  logic [11:0] base[NL];  // oldest count of the restarted stream still awaited
  logic [NL-1:0] far_newer;

  wire  [NL-1:0] running_now = cfg_lane_tx_en & ~cfg_lane_rst;

  always_ff @(posedge clk) begin
    running_p <= running_now;
    locked_p  <= ex_far_locked[NL-1:0];
    healthy_p <= ex_far_healthy[NL-1:0];
    data_en_p <= cfg_lane_data_en;
    unseen_p  <= unseen_q;
  end

  // A far last count names the restarted stream when it lies from the base
  // up to one below the framer's next count
  always_comb begin
    for (int l = 0; l < NL; l++) begin
      logic [11:0] next;
      logic [11:0] far;
      next = enc_next_count[12*l+:12];
      far = ex_far_last[13*l+:12];
      far_newer[l] = ex_far_locked[l] && ex_far_last[13*l+12] &&
          (12'(far - base[l]) < 12'(next - base[l]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unseen_q <= '0;
      for (int l = 0; l < NL; l++) base[l] <= '0;
    end else begin
      unseen_q <= (unseen_q & ~(running_now & far_newer)) | (running_p & ~running_now);
      for (int l = 0; l < NL; l++) begin
        if (!running_now[l]) begin
          base[l] <= enc_next_count[12*l+:12];
        end else if (12'(enc_next_count[12*l+:12] - base[l]) > 12'd2048) begin
          base[l] <= base[l] + 1'b1;
        end
      end
    end
  end

  // Once the lane runs, the restarted stream's counts come after the base
  // and every old count lies below it
  for (genvar l = 0; l < NL; l++) begin : g_base
    a_base_span :
    assert property (@(posedge clk) disable iff (!rst_n)
        running_now[l] |-> 12'(enc_next_count[12*l+:12] - base[l]) <= 12'd2049)
    else $error("lane %0d framer count %0d more than 2049 past the base %0d", l,
                enc_next_count[12*l+:12], base[l]);
  end

  wire [NL-1:0] far_locked_p = running_p & locked_p & ~unseen_p;
  wire [NL-1:0] new_rule = far_locked_p & data_en_p;
  wire [NL-1:0] replay_healthy = new_rule & healthy_p;
  wire [NL-1:0] replay_rule = (|replay_healthy) ? replay_healthy : new_rule;
  wire [NL-1:0] nak_rule = (|new_rule) ? replay_rule : far_locked_p;
  wire [NL-1:0] first_lane = data_write & ~data_select;
  wire [NL-1:0] second_lane = data_write & data_select;
  wire [NL-1:0] new_lanes = (first_replay ? '0 : first_lane) | (second_replay ? '0 : second_lane);
  wire [NL-1:0] replay_lanes = (first_replay ? first_lane : '0) | (second_replay ? second_lane : '0);
  wire [NL-1:0] has_room;
  wire [NL-1:0] replay_free = replay_rule & running_p & has_room & ~ctrl_busy;
  logic settled_q;  // no flush in this or the last cycle, nor one announced

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= 1'b0;
    end else begin
      settled_q <= !lc_flush && !lc_reinit_next;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) ##1 lane_running == running_p)
  else $error("running lanes %b, LANE_TX_EN and LANE_RST give %b", lane_running, running_p);

  assert property (@(posedge clk) disable iff (!rst_n) ##1 (new_lanes & ~new_rule) == '0)
  else $error("new DATA on lanes %b, outside the data lanes %b", new_lanes, new_rule);

  assert property (@(posedge clk) disable iff (!rst_n) ##1 (replay_lanes & ~replay_rule) == '0)
  else $error("replay on lanes %b, outside the replay lanes %b", replay_lanes, replay_rule);

  assert property (@(posedge clk) disable iff (!rst_n) ##1 (write_nak & ~nak_rule) == '0)
  else $error("NAK on lanes %b, outside the NAK lanes %b", write_nak, nak_rule);

  assert property (@(posedge clk) disable iff (!rst_n)
      ##1 (|new_rule) |-> (write_nak & ~data_en_p) == '0)
  else $error("NAK on lanes %b, off the far-locked data lanes %b", write_nak, new_rule);

  // A restarted lane waits for a far last count of its restarted stream
  assert property (@(posedge clk) disable iff (!rst_n)
      ##1 ((data_write | write_nak) & unseen_p) == '0)
  else $error("DATA or NAK on lanes %b before the far RX reported the restarted stream",
               data_write | write_nak);

  // NAK COPIES
  // Every accepted NAK request is written exactly twice. The copies share a
  // lane only if, in some cycle between them, no other lane could take it.
  logic          nak_open_q;
  logic [   1:0] nak_copies_q;
  logic [NL-1:0] nak_first_q;
  logic          nak_other_q;  // another NAK lane existed in every cycle since the first copy
  wire           nak_accept = ex_nak_req_valid && sp_nak_req_ready;
  wire           nak_other_now = (nak_rule & ~nak_first_q) != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nak_open_q   <= 1'b0;
      nak_copies_q <= 2'd0;
      nak_first_q  <= '0;
      nak_other_q  <= 1'b0;
    end else if (lc_flush) begin
      nak_open_q   <= 1'b0;
      nak_copies_q <= 2'd0;
      nak_first_q  <= '0;
      nak_other_q  <= 1'b0;
    end else if (nak_accept) begin
      nak_open_q   <= 1'b1;
      nak_copies_q <= 2'd0;
      nak_first_q  <= '0;
      nak_other_q  <= 1'b0;
    end else if (write_nak != '0) begin
      nak_copies_q <= nak_copies_q + 2'd1;
      if (nak_copies_q == 2'd0) begin
        nak_first_q <= write_nak;
        nak_other_q <= (nak_rule & ~write_nak) != '0;
      end
    end else if (nak_copies_q == 2'd1) begin
      nak_other_q <= nak_other_q && nak_other_now;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || lc_flush)
      write_nak != '0 |-> nak_open_q && nak_copies_q < 2'd2)
  else $error("NAK written on lanes %b without a pending copy", write_nak);

  assert property (@(posedge clk) disable iff (!rst_n || lc_flush)
      nak_accept && nak_open_q |-> nak_copies_q == 2'd2)
  else $error("NAK request taken after %0d copies of the last one", nak_copies_q);

  assert property (@(posedge clk) disable iff (!rst_n || lc_flush)
      ##1 nak_copies_q == 2'd1 && write_nak != '0 && nak_other_q |->
      (write_nak & nak_first_q) == '0)
  else $error("both NAK copies on lane %b while lanes %b could take one", write_nak, nak_rule);

  // SLOT ALTERNATION
  // Each lane's tail kind is followed here from the queue writes and the
  // NULL slots: 0 to 3 for DATA of that bank, 4 for NAK, 5 for INIT and 7
  // for anything that pairs. No write may follow its own kind.
  localparam logic [2:0] KIND_NAK = 3'd4;
  localparam logic [2:0] KIND_INIT = 3'd5;
  localparam logic [2:0] KIND_FREE = 3'd7;

  logic [2:0] tail_q[NL];
  logic [2:0] written_kind[NL];
  logic [NL-1:0] replay_open[4];
  logic [3:0] open_one;
  logic [3:0] open_two;

  always_comb begin
    for (int l = 0; l < NL; l++) begin
      if (write_nak[l]) written_kind[l] = KIND_NAK;
      else if (write_init[l]) written_kind[l] = KIND_INIT;
      else if (write_status[l]) written_kind[l] = KIND_FREE;
      else written_kind[l] = {1'b0, data_select[l] ? second_flit[1:0] : first_flit[1:0]};
    end
    for (int b = 0; b < 4; b++) begin
      for (int l = 0; l < NL; l++) replay_open[b][l] = replay_free[l] && tail_q[l] != 3'(b);
      open_one[b] = replay_open[b] != '0;
      open_two[b] = (replay_open[b] & (replay_open[b] - 1'b1)) != '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int l = 0; l < NL; l++) tail_q[l] <= KIND_FREE;
    end else begin
      for (int l = 0; l < NL; l++) begin
        if (lc_flush || !lane_running[l]) tail_q[l] <= KIND_FREE;
        else if (data_write[l] || ctrl_write[l]) tail_q[l] <= written_kind[l];
        else if (enc_slot_req[l] && lane_count[2*l+:2] == 2'd0) tail_q[l] <= KIND_FREE;
      end
    end
  end

  for (genvar l = 0; l < NL; l++) begin : g_alternation
    assert property (@(posedge clk) disable iff (!rst_n || lc_flush)
        (data_write[l] || ctrl_write[l]) && lane_running[l] && written_kind[l] != KIND_FREE |->
        written_kind[l] != tail_q[l])
    else $error("lane %0d written with kind %0d behind its own kind", l, written_kind[l]);
  end

  // A replay never waits while a lane that may carry it has room and is
  // open for its bank, and ready is never given without such a lane. An
  // offer not taken in the last cycle is the same one, so its bank is known.
  // Otherwise every bank must have its lanes.
  logic offer_stays_q;
  logic offer_pair_stays_q;
  wire [1:0] offer_bank0 = rb_rp_flit[1:0];
  wire [1:0] offer_bank1 = rb_rp_flit[1025:1024];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_stays_q <= 1'b0;
      offer_pair_stays_q <= 1'b0;
    end else begin
      offer_stays_q <= rb_rp_valid[0] && !sp_rb_rp_ready[0];
      offer_pair_stays_q <= rb_rp_valid[0] && !sp_rb_rp_ready[0] && rb_rp_valid[1];
    end
  end

  wire ready0_rule = offer_stays_q ? open_one[offer_bank0] : (&open_one);
  wire ready1_rule = offer_pair_stays_q ? (open_one[offer_bank0] && open_two[offer_bank1]) :
      (&open_two);

  assert property (@(posedge clk) disable iff (!rst_n)
      ##1 settled_q |-> sp_rb_rp_ready[0] == ready0_rule)
  else $error("replay ready %b with free replay lanes %b", sp_rb_rp_ready, replay_free);

  assert property (@(posedge clk) disable iff (!rst_n)
      ##1 settled_q |-> sp_rb_rp_ready[1] == ready1_rule)
  else $error("replay port 1 ready %b with free replay lanes %b", sp_rb_rp_ready, replay_free);

  assert property (@(posedge clk) disable iff (!rst_n)
      rb_rp_valid[0] && sp_rb_rp_ready[0] |-> open_one[offer_bank0])
  else $error("replay ready with no free lane open for bank %0d", offer_bank0);

  assert property (@(posedge clk) disable iff (!rst_n)
      sp_rb_rp_ready[0] |-> !lc_flush && (replay_free != '0))
  else $error("replay ready without a free replay lane");

  assert property (@(posedge clk) disable iff (!rst_n)
      rb_rp_valid[0] && sp_rb_rp_ready[0] |-> first_replay && (first_lane != '0))
  else $error("replay offer taken but not written");

  assert property (@(posedge clk) disable iff (!rst_n)
      rb_rp_valid[1] && sp_rb_rp_ready[1] |-> second_replay && (second_lane != '0))
  else $error("replay offer on port 1 taken but not written");

  // LANE QUEUES
  genvar lane;
  generate
    for (lane = 0; lane < NL; lane = lane + 1) begin : g_lane
      wire [1:0] count = lane_count[2*lane+:2];

      assign has_room[lane] = count != 2'd2;

      // Flits queued on a lane that stops are discarded
      assert property (@(posedge clk) disable iff (!rst_n) !lane_running[lane] |=> count == 2'd0)
      else $error("lane %0d kept flits after it stopped", lane);

      assert property (@(posedge clk) disable iff (!rst_n) count <= 2'd2)
      else $error("lane %0d queue count %0d", lane, count);

      assert property (@(posedge clk) disable iff (!rst_n)
          count == 2'd2 |-> !data_write[lane] && !ctrl_write[lane])
      else $error("lane %0d queue written while full", lane);

      assert property (@(posedge clk) disable iff (!rst_n) !(data_write[lane] && ctrl_write[lane]))
      else $error("lane %0d written twice in a cycle", lane);

      assert property (@(posedge clk) disable iff (!rst_n)
          data_write[lane] || ctrl_write[lane] |-> lane_running[lane])
      else $error("lane %0d written while not running", lane);

      logic [1:0] request_q;  // slot requests one and two cycles back

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          request_q <= 2'b00;
        end else begin
          request_q <= {request_q[0], enc_slot_req[lane]};
        end
      end

      assert property (@(posedge clk) disable iff (!rst_n) sp_slot_valid[lane] |-> request_q[1])
      else $error("lane %0d slot valid without a request two cycles earlier", lane);
    end
  endgenerate

endmodule

bind gfl_spray gfl_spray_checker #(.NUM_LANES(NUM_LANES)) u_chk (.*);

// A waiting NAK keeps a lane that can take it
module gfl_spray_ctrl_checker #(
    parameter integer NUM_LANES = 8
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire                 lc_flush,
    input wire                 nak_pending_q,
    input wire [NUM_LANES-1:0] nak_lane_q,
    input wire [NUM_LANES-1:0] lane_nak_ok,
    input wire [NUM_LANES-1:0] lane_running,
    input wire [NUM_LANES-1:0] write_nak
);

  wire  [NUM_LANES-1:0] eligible = lane_nak_ok & lane_running;
  logic [NUM_LANES-1:0] eligible_q;

  always_ff @(posedge clk) eligible_q <= eligible;

  // The lane is picked again from the lanes of the last cycle, so a NAK
  // whose lane stops moves to another lane at once.
  assert property (@(posedge clk) disable iff (!rst_n || lc_flush)
      nak_pending_q && (write_nak == '0) && (eligible != '0) |=>
      $onehot(
      nak_lane_q
  ) && ((nak_lane_q & eligible_q) != '0))
  else $error("waiting NAK holds lane %b, eligible lanes were %b", nak_lane_q, eligible_q);

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(write_nak))
  else $error("NAK written on lanes %b", write_nak);

endmodule

bind gfl_spray_ctrl gfl_spray_ctrl_checker #(.NUM_LANES(NUM_LANES)) u_chk (.*);

// Weighted deficit round robin of the dispatch
module gfl_spray_dispatch_checker #(
    parameter integer NUM_LANES = 8
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire                 lc_flush,
    input wire [NUM_LANES-1:0] nrz_q,
    input wire [NUM_LANES-1:0] new_open,
    input wire [NUM_LANES-1:0] urgent,
    input wire [NUM_LANES-1:0] credit,
    input wire [NUM_LANES-1:0] new_first,
    input wire [NUM_LANES-1:0] picked,
    input wire                 take_new0,
    input wire                 refill
);

  // The first new flit goes to a lane whose slot is due with an empty queue,
  // else to a lane with deficit left, when there is one among the lanes open
  // for its bank.
  assert property (@(posedge clk) disable iff (!rst_n || lc_flush)
      take_new0 && ((new_open & urgent) != '0) |-> (new_first & urgent) != '0)
  else $error("new flit passed over a lane whose slot is due");

  assert property (@(posedge clk) disable iff (!rst_n || lc_flush)
      take_new0 && ((new_open & urgent) == '0) && ((new_open & credit) != '0) |->
      (new_first & credit) != '0)
  else $error("new flit went to a lane without deficit while one had some");

  // Between refills a lane is served from its deficit at most its weight
  // times, 2 for PAM4 and 1 for NRZ.
  genvar lane;
  generate
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_lane
      logic [1:0] used_q;
      logic [1:0] weight_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          used_q   <= 2'd0;
          weight_q <= 2'd0;
        end else if (lc_flush) begin
          used_q   <= 2'd0;
          weight_q <= 2'd0;
        end else if (refill) begin
          used_q   <= 2'd0;
          weight_q <= nrz_q[lane] ? 2'd1 : 2'd2;
        end else if (picked[lane] && credit[lane]) begin
          used_q <= used_q + 2'd1;
        end
      end

      assert property (@(posedge clk) disable iff (!rst_n || lc_flush)
          picked[lane] && credit[lane] |-> used_q < weight_q)
      else $error("lane %0d served from its deficit more often than its weight", lane);
    end
  endgenerate

endmodule

bind gfl_spray_dispatch gfl_spray_dispatch_checker #(.NUM_LANES(NUM_LANES)) u_chk (.*);
