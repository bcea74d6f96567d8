// TX control flits: NAK, INIT and STATUS forming and their lane writes
module gfl_spray_ctrl #(
    parameter integer NUM_LANES = 8
) (
    clk,
    rst_n,
    lc_flush,
    lc_reinit_next,
    lc_epoch,
    lc_init_send,
    lc_init_echo_valid,
    lc_init_echo_epoch,
    lc_init_sender_up,
    lc_status_send,
    lc_status_num,
    ex_local_locked,
    ex_local_healthy,
    ex_local_last,
    ex_nak_req_valid,
    sp_nak_req_ready,
    ex_nak_req_base,
    ex_nak_req_map,
    lane_running,
    lane_nak_ok,
    lane_count,
    lane_tail_nak,
    lane_tail_nak_next,
    lane_tail_init,
    lane_tail_init_next,
    lane_mark,
    write_nak,
    write_init,
    write_status,
    ctrl_busy,
    ctrl_busy_next,
    nak_flit,
    init_flit,
    status_flit,
    fill_init,
    fill_flit,
    sp_ev_nak_tx
);

  `include "gfl_defs.vh"

  localparam integer NL = NUM_LANES;
  localparam integer QUEUE_COUNT_W = 2;
  localparam [QUEUE_COUNT_W-1:0] QUEUE_DEPTH = 2;
  localparam integer INIT_FIELDS_W = 6;
  localparam integer STATUS_FIELDS_W = GFL_STATUS_LAST_LSB + GFL_STATUS_LASTS_W;  // last counts, number, masks
  localparam integer STATUS_PAYLOAD_W = GFL_STATUS_LAST_LSB + GFL_STATUS_MASK_W * GFL_STATUS_LAST_STRIDE;
  localparam integer LAST_GAP_W = GFL_STATUS_LAST_STRIDE - GFL_STATUS_LAST_W;

  input wire clk;
  input wire rst_n;
  input wire lc_flush;
  input wire lc_reinit_next;
  input wire [GFL_EPOCH_W-1:0] lc_epoch;
  input wire lc_init_send;
  input wire lc_init_echo_valid;
  input wire [GFL_EPOCH_W-1:0] lc_init_echo_epoch;
  input wire lc_init_sender_up;
  input wire lc_status_send;
  input wire [GFL_STATUS_NUM_W-1:0] lc_status_num;
  input wire [GFL_STATUS_MASK_W-1:0] ex_local_locked;
  input wire [GFL_STATUS_MASK_W-1:0] ex_local_healthy;
  input wire [GFL_STATUS_LASTS_W-1:0] ex_local_last;
  input wire ex_nak_req_valid;
  output wire sp_nak_req_ready;
  input wire [GFL_SEQ_W-1:0] ex_nak_req_base;
  input wire [GFL_NAK_MAP_W-1:0] ex_nak_req_map;
  input wire [NL-1:0] lane_running;
  input wire [NL-1:0] lane_nak_ok;
  input wire [NL*QUEUE_COUNT_W-1:0] lane_count;
  input wire [NL-1:0] lane_tail_nak;  // lanes whose tail is a NAK
  input wire [NL-1:0] lane_tail_nak_next;
  input wire [NL-1:0] lane_tail_init;
  input wire [NL-1:0] lane_tail_init_next;
  input wire [GFL_SEQ_W-1:0] lane_mark;
  output wire [NL-1:0] write_nak;
  output wire [NL-1:0] write_init;
  output wire [NL-1:0] write_status;
  output wire [NL-1:0] ctrl_busy;
  output wire [NL-1:0] ctrl_busy_next;  // ctrl_busy after this edge
  output wire [GFL_FLIT_W-1:0] nak_flit;
  output wire [GFL_FLIT_W-1:0] init_flit;
  output wire [GFL_FLIT_W-1:0] status_flit;
  output wire fill_init;  // a slot with nothing queued is an INIT
  output wire [GFL_FLIT_W-1:0] fill_flit;
  output wire sp_ev_nak_tx;

  reg     [NL-1:0] room;
  integer          lane;

  always @(*) begin
    for (lane = 0; lane < NL; lane = lane + 1) begin
      room[lane] = lane_count[lane*QUEUE_COUNT_W+:QUEUE_COUNT_W] != QUEUE_DEPTH;
    end
  end

  // NAK REQUEST
  reg                      nak_pending_q;
  reg  [    GFL_SEQ_W-1:0] nak_base_q;
  reg  [GFL_NAK_MAP_W-1:0] nak_map_q;
  reg  [           NL-1:0] nak_lane_q;  // lane chosen for the pending NAK
  reg                      nak_second_q;  // the copy waiting is the first of two
  reg  [           NL-1:0] nak_used_q;  // lane that took the first copy
  reg  [           NL-1:0] nak_from_q;
  reg                      nak_ready_q;

  wire                     nak_accept = ex_nak_req_valid && sp_nak_req_ready;
  wire                     nak_written = |write_nak;

  assign sp_nak_req_ready = nak_ready_q;

  always @(posedge clk) begin
    if (nak_accept) begin
      nak_base_q <= ex_nak_req_base;
      nak_map_q  <= ex_nak_req_map;
    end
  end

  // The NAK keeps its lane while it waits, and dispatch leaves that lane
  // alone, so a stream of replays can't take every free entry first. A lane
  // with room is preferred when the choice is made.
  //
  // Every NAK is written twice, one copy at a time, so CNT_NAK_TX still sees
  // one event per cycle. The second copy avoids the first copy's lane unless
  // no other lane can take it.
  wire [NL-1:0] nak_eligible = lane_nak_ok & lane_running;
  wire [NL-1:0] nak_avoid = nak_written ? write_nak : nak_used_q;
  wire [NL-1:0] nak_other = nak_eligible & ~nak_avoid;
  wire [NL-1:0] nak_pool = (|nak_other) ? nak_other : nak_eligible;
  wire [NL-1:0] nak_roomy = nak_pool & room & ~lane_tail_nak;
  wire [NL-1:0] nak_choices = (|nak_roomy) ? nak_roomy : nak_pool;
  wire [NL-1:0] nak_upper = nak_choices & nak_from_q;
  wire [NL-1:0] nak_pick = (|nak_upper) ? (nak_upper & (~nak_upper + 1'b1)) :
      (nak_choices & (~nak_choices + 1'b1));
  wire nak_keep = nak_pending_q && (|(nak_lane_q & nak_eligible));

  wire nak_pending_step = nak_accept || (nak_pending_q && (!nak_written || nak_second_q));
  wire [NL-1:0] nak_lane_step = (!nak_keep || nak_written) ? nak_pick : nak_lane_q;
  wire nak_pending_next = !lc_flush && nak_pending_step;
  wire [NL-1:0] nak_lane_next = lc_flush ? {NL{1'b0}} : nak_lane_step;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nak_pending_q <= 1'b0;
      nak_lane_q    <= {NL{1'b0}};
      nak_second_q  <= 1'b0;
      nak_used_q    <= {NL{1'b0}};
      nak_from_q    <= {NL{1'b1}};
      nak_ready_q   <= 1'b0;
    end else begin
      nak_pending_q <= nak_pending_next;
      nak_lane_q    <= nak_lane_next;
      // Ready stays low in the cycle after a flush, since the register can't
      // see the flush end coming.
      nak_ready_q   <= !nak_pending_next && !lc_flush && !lc_reinit_next;
      if (lc_flush) begin
        nak_from_q <= {NL{1'b1}};
      end else if (nak_written) begin
        nak_from_q <= ~(write_nak | (write_nak - 1'b1));
      end
      if (lc_flush) begin
        nak_second_q <= 1'b0;
        nak_used_q   <= {NL{1'b0}};
      end else if (nak_accept) begin
        nak_second_q <= 1'b1;
        nak_used_q   <= {NL{1'b0}};
      end else if (nak_written) begin
        nak_second_q <= 1'b0;
        nak_used_q   <= nak_second_q ? write_nak : {NL{1'b0}};
      end
    end
  end

  // INIT AND STATUS BROADCAST
  // A pulse marks every running lane. A lane still holding an unsent copy
  // keeps one, which then carries the newer fields.
  reg [NL-1:0] init_pending_q;
  reg [NL-1:0] status_pending_q;
  reg [INIT_FIELDS_W-1:0] init_fields_q;
  reg [STATUS_FIELDS_W-1:0] status_fields_q;

  wire init_pulse = lc_init_send && !lc_flush;
  wire status_pulse = lc_status_send && !lc_flush;

  wire [NL-1:0] init_pending_next = {NL{!lc_flush}} & ((init_pending_q & ~write_init &
      lane_running) | (lane_running & {NL{init_pulse}}));
  wire [NL-1:0] status_pending_next = {NL{!lc_flush}} & ((status_pending_q & ~write_status &
      lane_running) | (lane_running & {NL{status_pulse}}));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_pending_q   <= {NL{1'b0}};
      status_pending_q <= {NL{1'b0}};
    end else begin
      init_pending_q   <= init_pending_next;
      status_pending_q <= status_pending_next;
    end
  end

  always @(posedge clk) begin
    if (init_pulse) begin
      init_fields_q <= {lc_init_sender_up, lc_init_echo_epoch, lc_init_echo_valid, lc_epoch};
    end
    if (status_pulse) begin
      status_fields_q <= {ex_local_last, lc_status_num, ex_local_healthy, ex_local_locked};
    end
  end

  // LANE WRITES
  // One control flit per lane and cycle, NAK first, then INIT, then STATUS.
  // A NAK or INIT never follows its own kind on a lane, and the lane is not
  // held for it meanwhile, so other flits or a NULL can break the run.
  wire [NL-1:0] ctrl_room = room & lane_running & {NL{!lc_flush}};
  wire [NL-1:0] nak_open = nak_lane_q & {NL{nak_pending_q}} & ~lane_tail_nak;
  wire [NL-1:0] init_open = init_pending_q & ~lane_tail_init;

  assign write_nak = nak_open & nak_eligible & ctrl_room;
  assign write_init = init_open & ctrl_room & ~write_nak;
  assign write_status = status_pending_q & ctrl_room & ~write_nak & ~init_open;

  // Lanes kept free of data for a waiting control flit
  assign ctrl_busy = nak_open | init_open | status_pending_q;
  assign ctrl_busy_next = (nak_lane_next & {NL{nak_pending_next}} & ~lane_tail_nak_next) |
      (init_pending_next & ~lane_tail_init_next) | status_pending_next;

  // FLIT BODIES
  // The seq field carries the mark, but the CRC is taken with seq zero
  // because the slot stage folds the mark in with the ack and epoch.
  localparam [GFL_SEQ_W-1:0] SEQ_ZERO = {GFL_SEQ_W{1'b0}};
  localparam [GFL_HDR_W-GFL_SEQ_W-1:0] NAK_HDR_HIGH = {
    2'b00, 2'b00, 1'b0, GFL_TYPE_NAK, {GFL_SEQ_W{1'b0}}
  };
  localparam [GFL_HDR_W-GFL_SEQ_W-1:0] INIT_HDR_HIGH = {
    2'b00, 2'b00, 1'b0, GFL_TYPE_INIT, {GFL_SEQ_W{1'b0}}
  };
  localparam [GFL_HDR_W-GFL_SEQ_W-1:0] STATUS_HDR_HIGH = {
    2'b00, 2'b00, 1'b0, GFL_TYPE_STATUS, {GFL_SEQ_W{1'b0}}
  };
  localparam integer NAK_GAP_W = GFL_NAK_MAP_LSB - GFL_SEQ_W;
  localparam integer NAK_TAIL_W = GFL_PAYLOAD_W - GFL_NAK_MAP_LSB - GFL_NAK_MAP_W;

  wire [GFL_PAYLOAD_W-1:0] nak_payload = {
    {NAK_TAIL_W{1'b0}}, nak_map_q, {NAK_GAP_W{1'b0}}, nak_base_q
  };
  wire [GFL_PAYLOAD_W-1:0] init_payload = {{(GFL_PAYLOAD_W - INIT_FIELDS_W) {1'b0}}, init_fields_q};

  // One 16-bit field per far lane ID for the last counts
  reg [STATUS_PAYLOAD_W-1:0] status_spread;
  integer id;

  always @* begin
    status_spread = {STATUS_PAYLOAD_W{1'b0}};
    status_spread[GFL_STATUS_LAST_LSB-1:0] = status_fields_q[GFL_STATUS_LAST_LSB-1:0];
    for (id = 0; id < GFL_STATUS_MASK_W; id = id + 1) begin
      status_spread[GFL_STATUS_LAST_LSB+id*GFL_STATUS_LAST_STRIDE+:GFL_STATUS_LAST_STRIDE] = {
        {LAST_GAP_W{1'b0}},
        status_fields_q[GFL_STATUS_LAST_LSB+id*GFL_STATUS_LAST_W+:GFL_STATUS_LAST_W]
      };
    end
  end

  wire [GFL_PAYLOAD_W-1:0] status_payload = {
    {(GFL_PAYLOAD_W - STATUS_PAYLOAD_W) {1'b0}}, status_spread
  };
  wire [GFL_CRC_W-1:0] nak_crc;
  wire [GFL_CRC_W-1:0] init_crc;
  wire [GFL_CRC_W-1:0] status_crc;

  // Most inputs of these engines are constant, and synthesis trims them to
  // the field bits.
  gfl_crc32 u_nak_crc (
      .data({nak_payload, NAK_HDR_HIGH, SEQ_ZERO}),
      .crc (nak_crc)
  );

  gfl_crc32 u_init_crc (
      .data({init_payload, INIT_HDR_HIGH, SEQ_ZERO}),
      .crc (init_crc)
  );

  gfl_crc32 u_status_crc (
      .data({status_payload, STATUS_HDR_HIGH, SEQ_ZERO}),
      .crc (status_crc)
  );

  assign nak_flit = {nak_crc, nak_payload, NAK_HDR_HIGH, lane_mark};
  assign init_flit = {init_crc, init_payload, INIT_HDR_HIGH, lane_mark};
  assign status_flit = {status_crc, status_payload, STATUS_HDR_HIGH, lane_mark};

  // EMPTY SLOTS
  // Out of UP an empty slot is an INIT with the fields of this cycle, never a
  // NULL, whose flushed mark and ack a peer still UP with our epoch would take
  // as current. After rst_n or four quick re-initializations the epoch can be
  // the one the peer stored. Fields sampled at an older pulse could carry the
  // epoch of a session already flushed.
  wire [INIT_FIELDS_W-1:0] fill_fields = {1'b0, lc_init_echo_epoch, lc_init_echo_valid, lc_epoch};
  wire [GFL_PAYLOAD_W-1:0] fill_payload = {{(GFL_PAYLOAD_W - INIT_FIELDS_W) {1'b0}}, fill_fields};
  wire [GFL_CRC_W-1:0] fill_crc;

  gfl_crc32 u_fill_crc (
      .data({fill_payload, INIT_HDR_HIGH, SEQ_ZERO}),
      .crc (fill_crc)
  );

  assign fill_init = !lc_init_sender_up;
  assign fill_flit = {fill_crc, fill_payload, INIT_HDR_HIGH, SEQ_ZERO};

  // EVENTS
  reg ev_nak_tx_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_nak_tx_q <= 1'b0;
    end else begin
      ev_nak_tx_q <= nak_written && !lc_flush;
    end
  end

  assign sp_ev_nak_tx = ev_nak_tx_q;

endmodule
