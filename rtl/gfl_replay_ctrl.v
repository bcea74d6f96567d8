// Replay buffer control: ack retirement, ack timeout, holdoff and read issue
module gfl_replay_ctrl (
    clk,
    rst_n,
    lc_flush,
    cfg_holdoff_period,
    cfg_ack_timeout,
    sp_next_seq,
    ex_peer_ack_valid,
    ex_peer_ack,
    ex_peer_ack_strict,
    cand_valid,
    cand_seq,
    nak_drop,
    write_busy,
    out_room,
    oldest,
    held,
    cand_done,
    issue,
    read_seq,
    rb_ev_nak_drop,
    rb_ev_ack_timeout,
    rb_ev_ack_err
);

  `include "gfl_defs.vh"

  localparam integer PORTS = 2;
  localparam [GFL_SEQ_W-1:0] SEQ_ZERO = {GFL_SEQ_W{1'b0}};
  localparam [GFL_SEQ_W-1:0] SEQ_ONE = {{(GFL_SEQ_W - 1) {1'b0}}, 1'b1};
  localparam [GFL_SEQ_W-1:0] SEQ_HALF = {1'b1, {(GFL_SEQ_W - 1) {1'b0}}};
  localparam [GFL_WINDOW_MAX-1:0] INDEX_NONE = {GFL_WINDOW_MAX{1'b0}};
  localparam [GFL_WINDOW_MAX-1:0] INDEX_ONE = {{(GFL_WINDOW_MAX - 1) {1'b0}}, 1'b1};
  localparam [GFL_TIMER_W:0] TIMER_STEP = {{GFL_TIMER_W{1'b0}}, 1'b1};

  // MASK HELPERS
  function automatic [GFL_WINDOW_MAX-1:0] index_at_or_above;
    input [GFL_WIN_IDX_W-1:0] from;
    integer k;
    begin
      for (k = 0; k < GFL_WINDOW_MAX; k = k + 1) begin
        index_at_or_above[k] = (k[GFL_WIN_IDX_W-1:0] >= from);
      end
    end
  endfunction

  // Indices from up to but not including to, modulo 1024
  function automatic [GFL_WINDOW_MAX-1:0] index_range;
    input [GFL_WIN_IDX_W-1:0] from;
    input [GFL_WIN_IDX_W-1:0] to;
    input full;
    reg [GFL_WINDOW_MAX-1:0] upper;
    reg [GFL_WINDOW_MAX-1:0] lower;
    begin
      upper = index_at_or_above(from);
      lower = ~index_at_or_above(to);
      if (full) begin
        index_range = ~INDEX_NONE;
      end else if (from <= to) begin
        index_range = upper & lower;
      end else begin
        index_range = upper | lower;
      end
    end
  endfunction

  input wire clk;
  input wire rst_n;
  input wire lc_flush;
  input wire [GFL_TIMER_W-1:0] cfg_holdoff_period;
  input wire [GFL_TIMER_W-1:0] cfg_ack_timeout;
  input wire [GFL_SEQ_W-1:0] sp_next_seq;
  input wire [PORTS-1:0] ex_peer_ack_valid;
  input wire [PORTS*GFL_SEQ_W-1:0] ex_peer_ack;
  input wire [PORTS-1:0] ex_peer_ack_strict;
  input wire cand_valid;
  input wire [GFL_SEQ_W-1:0] cand_seq;
  input wire nak_drop;
  input wire [GFL_BANKS-1:0] write_busy;
  input wire out_room;
  output wire [GFL_SEQ_W-1:0] oldest;
  output wire [GFL_WINDOW_MAX-1:0] held;
  output wire cand_done;
  output wire issue;
  output wire [GFL_SEQ_W-1:0] read_seq;
  output wire rb_ev_nak_drop;
  output wire rb_ev_ack_timeout;
  output wire rb_ev_ack_err;

  // STATE
  reg [GFL_SEQ_W-1:0] oldest_q;  // O
  reg [GFL_WINDOW_MAX-1:0] hold_now_q;  // replayed this holdoff period
  reg [GFL_WINDOW_MAX-1:0] hold_last_q;  // replayed last holdoff period
  reg [GFL_TIMER_W-1:0] hold_timer_q;
  reg [GFL_TIMER_W-1:0] ack_timer_q;
  reg timeout_req_q;  // O waits for its read
  reg clear_valid_q;
  reg [GFL_WIN_IDX_W-1:0] clear_from_q;
  reg clear_full_q;
  reg ev_nak_drop_q;
  reg ev_ack_timeout_q;
  reg ev_ack_err_q;

  wire [GFL_SEQ_W-1:0] span = sp_next_seq - oldest_q;  // N - O

  // PEER ACKS
  // Port 1 is judged against O as it stands and against port 0's ack, and the
  // choice waits for port 0, so two acks cost one compare in depth.
  wire [GFL_SEQ_W-1:0] ack0 = ex_peer_ack[0+:GFL_SEQ_W];
  wire [GFL_SEQ_W-1:0] ack1 = ex_peer_ack[GFL_SEQ_W+:GFL_SEQ_W];
  wire [GFL_SEQ_W-1:0] last_ack = oldest_q - SEQ_ONE;
  wire [GFL_SEQ_W-1:0] newest = sp_next_seq - SEQ_ONE;
  wire ack_valid0 = ex_peer_ack_valid[0] && !lc_flush;
  wire ack_valid1 = ex_peer_ack_valid[1] && !lc_flush;

  wire [GFL_SEQ_W-1:0] step0 = ack0 - last_ack;
  wire [GFL_SEQ_W-1:0] step1 = ack1 - last_ack;
  wire [GFL_SEQ_W-1:0] step1_after0 = ack1 - ack0;
  wire [GFL_SEQ_W-1:0] span_after0 = newest - ack0;
  wire ack_take0 = ack_valid0 && (step0 != SEQ_ZERO) && (step0 <= span);
  wire take1_alone = (step1 != SEQ_ZERO) && (step1 <= span);
  wire take1_after0 = (step1_after0 != SEQ_ZERO) && (step1_after0 <= span_after0);
  wire ack_take1 = ack_valid1 && (ack_take0 ? take1_after0 : take1_alone);
  wire ack_taken = ack_take0 || ack_take1;

  wire [GFL_SEQ_W-1:0] oldest_d = ack_take1 ? ack1 + SEQ_ONE :
      (ack_take0 ? ack0 + SEQ_ONE : oldest_q);
  wire [GFL_SEQ_W-1:0] retired = oldest_d - oldest_q;

  // An ack up to half the sequence space ahead of O-1 but past N-1 is an
  // error. One further ahead is read as older, like one behind O-1. NULL and
  // STATUS flits also leave a side that is not UP, so only an ack carried by
  // DATA or NAK can be an error.
  wire ack_err0 = ack_valid0 && ex_peer_ack_strict[0] && (step0 > span) && (step0 <= SEQ_HALF);
  wire err1_alone = (step1 > span) && (step1 <= SEQ_HALF);
  wire err1_after0 = (step1_after0 > span_after0) && (step1_after0 <= SEQ_HALF);
  wire ack_err1 = ack_valid1 && ex_peer_ack_strict[1] && (ack_take0 ? err1_after0 : err1_alone);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oldest_q      <= SEQ_ZERO;
      clear_valid_q <= 1'b0;
      clear_from_q  <= {GFL_WIN_IDX_W{1'b0}};
      clear_full_q  <= 1'b0;
    end else if (lc_flush) begin
      oldest_q      <= SEQ_ZERO;
      clear_valid_q <= 1'b0;
      clear_from_q  <= {GFL_WIN_IDX_W{1'b0}};
      clear_full_q  <= 1'b0;
    end else begin
      oldest_q      <= oldest_d;
      clear_valid_q <= ack_taken;
      clear_from_q  <= oldest_q[GFL_WIN_IDX_W-1:0];
      clear_full_q  <= retired[GFL_WIN_IDX_W];
    end
  end

  // ACK TIMEOUT
  // The request waits while its bank is written or the output queue is full,
  // and is dropped once an ack moves O, since the timer restarts then.
  wire idle = (span == SEQ_ZERO);
  wire [GFL_TIMER_W:0] ack_timer_next = {1'b0, ack_timer_q} + TIMER_STEP;
  wire ack_timer_hold = lc_flush || ack_taken || idle;
  wire timeout = !ack_timer_hold && (ack_timer_next >= {1'b0, cfg_ack_timeout});
  wire timeout_want = timeout_req_q && !ack_taken && !idle && !lc_flush;
  wire timeout_issue;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_timer_q <= {GFL_TIMER_W{1'b0}};
    end else if (ack_timer_hold || timeout) begin
      ack_timer_q <= {GFL_TIMER_W{1'b0}};
    end else begin
      ack_timer_q <= ack_timer_next[GFL_TIMER_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timeout_req_q <= 1'b0;
    end else begin
      timeout_req_q <= timeout || (timeout_want && !timeout_issue);
    end
  end

  // HELD NUMBERS
  assign held = hold_now_q | hold_last_q;

  // ISSUE
  // The candidate is judged against O after this cycle's acks. Each taken
  // ack is compared with the candidate directly, beside the O compare, so the
  // check does not wait for the new O.
  wire [GFL_SEQ_W-1:0] cand_off = cand_seq - oldest_q;
  wire [GFL_SEQ_W-1:0] reach0 = ack0 - oldest_q;
  wire [GFL_SEQ_W-1:0] reach1 = ack1 - oldest_q;
  wire cand_acked0 = ack_take0 && (cand_off <= reach0);
  wire cand_acked1 = ack_valid1 && take1_alone && (cand_off <= reach1);
  wire cand_live = (cand_off < span) && !cand_acked0 && !cand_acked1;
  wire cand_held = held[cand_seq[GFL_WIN_IDX_W-1:0]];
  wire cand_ok = cand_valid && cand_live && !cand_held && !lc_flush;

  assign read_seq = timeout_want ? oldest_q : cand_seq;
  wire [GFL_BANK_W-1:0] read_bank = read_seq[GFL_BANK_W-1:0];
  wire read_free = out_room && !write_busy[read_bank];
  assign timeout_issue = timeout_want && read_free;
  wire cand_issue = cand_ok && !timeout_want && read_free;
  assign issue = timeout_issue || cand_issue;
  assign cand_done = cand_valid && (!cand_ok || cand_issue);

  // HOLDOFF
  // An ack clears the numbers it retires a cycle later, from the old O up to
  // the new one, before any of them can come back as S+1024. The clear wins
  // over a read of the same slot. Reads are only issued inside [O, N) after
  // this cycle's acks, so a read can only meet the clear for S+1024, which then
  // loses its holdoff and at worst is replayed once more.
  wire [GFL_WIN_IDX_W-1:0] read_slot = read_seq[GFL_WIN_IDX_W-1:0];
  wire [GFL_WINDOW_MAX-1:0] hold_set = issue ? INDEX_ONE << read_slot : INDEX_NONE;
  wire [GFL_WIN_IDX_W-1:0] oldest_slot = oldest_q[GFL_WIN_IDX_W-1:0];
  wire [GFL_WINDOW_MAX-1:0] retired_range = index_range(clear_from_q, oldest_slot, clear_full_q);
  wire [GFL_WINDOW_MAX-1:0] hold_clear = clear_valid_q ? retired_range : INDEX_NONE;
  wire [GFL_TIMER_W:0] hold_timer_next = {1'b0, hold_timer_q} + TIMER_STEP;
  wire hold_rotate = hold_timer_next >= {1'b0, cfg_holdoff_period};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_now_q   <= INDEX_NONE;
      hold_last_q  <= INDEX_NONE;
      hold_timer_q <= {GFL_TIMER_W{1'b0}};
    end else if (lc_flush) begin
      hold_now_q   <= INDEX_NONE;
      hold_last_q  <= INDEX_NONE;
      hold_timer_q <= {GFL_TIMER_W{1'b0}};
    end else if (hold_rotate) begin
      hold_now_q   <= hold_set & ~hold_clear;
      hold_last_q  <= hold_now_q & ~hold_clear;
      hold_timer_q <= {GFL_TIMER_W{1'b0}};
    end else begin
      hold_now_q   <= (hold_now_q | hold_set) & ~hold_clear;
      hold_last_q  <= hold_last_q & ~hold_clear;
      hold_timer_q <= hold_timer_next[GFL_TIMER_W-1:0];
    end
  end

  // EVENTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_nak_drop_q    <= 1'b0;
      ev_ack_timeout_q <= 1'b0;
      ev_ack_err_q     <= 1'b0;
    end else begin
      ev_nak_drop_q    <= nak_drop;
      ev_ack_timeout_q <= timeout;
      ev_ack_err_q     <= ack_err0 || ack_err1;
    end
  end

  assign oldest = oldest_q;
  assign rb_ev_nak_drop = ev_nak_drop_q;
  assign rb_ev_ack_timeout = ev_ack_timeout_q;
  assign rb_ev_ack_err = ev_ack_err_q;

endmodule
