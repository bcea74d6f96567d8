// Replay buffer: flit store, ack retirement and selective replay
module gfl_replay (
    clk,
    rst_n,
    lc_flush,
    cfg_holdoff_period,
    cfg_ack_timeout,
    sp_rb_wr_valid,
    sp_rb_wr_seq,
    sp_rb_wr_flit,
    sp_next_seq,
    rb_oldest,
    ex_peer_ack_valid,
    ex_peer_ack,
    ex_peer_ack_strict,
    ex_nak_rx_valid,
    ex_nak_rx_base,
    ex_nak_rx_map,
    rb_rp_valid,
    sp_rb_rp_ready,
    rb_rp_seq,
    rb_rp_flit,
    rb_ev_nak_drop,
    rb_ev_ack_timeout,
    rb_ev_ack_err
);

  `include "gfl_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire lc_flush;
  input wire [GFL_TIMER_W-1:0] cfg_holdoff_period;
  input wire [GFL_TIMER_W-1:0] cfg_ack_timeout;
  input wire [2-1:0] sp_rb_wr_valid;
  input wire [2*GFL_SEQ_W-1:0] sp_rb_wr_seq;
  input wire [2*GFL_FLIT_W-1:0] sp_rb_wr_flit;
  input wire [GFL_SEQ_W-1:0] sp_next_seq;
  output wire [GFL_SEQ_W-1:0] rb_oldest;
  input wire [2-1:0] ex_peer_ack_valid;
  input wire [2*GFL_SEQ_W-1:0] ex_peer_ack;
  input wire [2-1:0] ex_peer_ack_strict;
  input wire ex_nak_rx_valid;
  input wire [GFL_SEQ_W-1:0] ex_nak_rx_base;
  input wire [GFL_NAK_MAP_W-1:0] ex_nak_rx_map;
  output wire [2-1:0] rb_rp_valid;
  input wire [2-1:0] sp_rb_rp_ready;
  output wire [2*GFL_SEQ_W-1:0] rb_rp_seq;
  output wire [2*GFL_FLIT_W-1:0] rb_rp_flit;
  output wire rb_ev_nak_drop;
  output wire rb_ev_ack_timeout;
  output wire rb_ev_ack_err;

  // One entry offered, one read landing and one read issued, so replays
  // stream at one number (two copies) per cycle without looking at ready.
  localparam integer OUT_DEPTH = 4;
  localparam integer OUT_PTR_W = 2;
  localparam [OUT_PTR_W:0] OUT_FULL = 3'd4;
  localparam [OUT_PTR_W:0] OUT_NONE = 3'd0;
  localparam [OUT_PTR_W:0] OUT_ONE = 3'd1;
  localparam [OUT_PTR_W-1:0] PTR_ONE = 2'd1;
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

  function automatic [GFL_FLIT_W-1:0] bank_flit;
    input [GFL_BANKS*GFL_FLIT_W-1:0] rdata;
    input [GFL_BANK_W-1:0] index;
    integer b;
    begin
      bank_flit = rdata[0+:GFL_FLIT_W];
      for (b = 1; b < GFL_BANKS; b = b + 1) begin
        if (index == b[GFL_BANK_W-1:0]) begin
          bank_flit = rdata[b*GFL_FLIT_W+:GFL_FLIT_W];
        end
      end
    end
  endfunction

  function automatic [GFL_FLIT_W-1:0] out_flit;
    input [OUT_DEPTH*GFL_FLIT_W-1:0] entries;
    input [OUT_PTR_W-1:0] index;
    integer e;
    begin
      out_flit = entries[0+:GFL_FLIT_W];
      for (e = 1; e < OUT_DEPTH; e = e + 1) begin
        if (index == e[OUT_PTR_W-1:0]) begin
          out_flit = entries[e*GFL_FLIT_W+:GFL_FLIT_W];
        end
      end
    end
  endfunction

  function automatic [GFL_SEQ_W-1:0] out_seq;
    input [OUT_DEPTH*GFL_SEQ_W-1:0] entries;
    input [OUT_PTR_W-1:0] index;
    integer e;
    begin
      out_seq = entries[0+:GFL_SEQ_W];
      for (e = 1; e < OUT_DEPTH; e = e + 1) begin
        if (index == e[OUT_PTR_W-1:0]) begin
          out_seq = entries[e*GFL_SEQ_W+:GFL_SEQ_W];
        end
      end
    end
  endfunction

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

  assign rb_oldest = oldest_q;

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

  // NAK RECORDS AND SCAN
  wire [GFL_WINDOW_MAX-1:0] held = hold_now_q | hold_last_q;
  wire cand_valid;
  wire [GFL_SEQ_W-1:0] cand_seq;
  wire cand_done;
  wire nak_drop;

  gfl_replay_nak u_nak (
      .clk            (clk),
      .rst_n          (rst_n),
      .lc_flush       (lc_flush),
      .ex_nak_rx_valid(ex_nak_rx_valid),
      .ex_nak_rx_base (ex_nak_rx_base),
      .ex_nak_rx_map  (ex_nak_rx_map),
      .rb_oldest      (oldest_q),
      .sp_next_seq    (sp_next_seq),
      .rb_held        (held),
      .rb_cand_done   (cand_done),
      .rb_cand_valid  (cand_valid),
      .rb_cand_seq    (cand_seq),
      .rb_nak_drop    (nak_drop)
  );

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

  wire [GFL_BANKS-1:0] write_busy;
  reg [OUT_PTR_W:0] out_count_q;  // entries holding data or awaiting a read
  wire out_room = out_count_q != OUT_FULL;

  wire [GFL_SEQ_W-1:0] read_seq = timeout_want ? oldest_q : cand_seq;
  wire [GFL_BANK_W-1:0] read_bank = read_seq[GFL_BANK_W-1:0];
  wire read_free = out_room && !write_busy[read_bank];
  assign timeout_issue = timeout_want && read_free;
  wire cand_issue = cand_ok && !timeout_want && read_free;
  wire issue = timeout_issue || cand_issue;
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

  // FLIT STORE
  // A flit's slot is seq[9:0], so the top bits of a write number are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [GFL_SEQ_W-1:0] wr_seq0 = sp_rb_wr_seq[0+:GFL_SEQ_W];
  wire [GFL_SEQ_W-1:0] wr_seq1 = sp_rb_wr_seq[GFL_SEQ_W+:GFL_SEQ_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [GFL_FLIT_W-1:0] wr_flit0 = sp_rb_wr_flit[0+:GFL_FLIT_W];
  wire [GFL_FLIT_W-1:0] wr_flit1 = sp_rb_wr_flit[GFL_FLIT_W+:GFL_FLIT_W];
  wire [GFL_BANKS*GFL_FLIT_W-1:0] bank_rdata;

  genvar bank;
  generate
    for (bank = 0; bank < GFL_BANKS; bank = bank + 1) begin : g_bank
      localparam [GFL_BANK_W-1:0] BANK = bank;
      wire write0 = sp_rb_wr_valid[0] && (wr_seq0[GFL_BANK_W-1:0] == BANK);
      wire write1 = sp_rb_wr_valid[1] && (wr_seq1[GFL_BANK_W-1:0] == BANK);
      wire read = issue && (read_bank == BANK);
      wire [GFL_BANK_ADDR_W-1:0] slot = write1 ? wr_seq1[GFL_WIN_IDX_W-1:GFL_BANK_W] :
          (write0 ? wr_seq0[GFL_WIN_IDX_W-1:GFL_BANK_W] : read_slot[GFL_WIN_IDX_W-1:GFL_BANK_W]);

      assign write_busy[bank] = write0 || write1;

      gfl_ram_1rw #(
          .DEPTH (GFL_BANK_DEPTH),
          .WIDTH (GFL_FLIT_W),
          .ADDR_W(GFL_BANK_ADDR_W)
      ) u_ram (
          .clk  (clk),
          .en   (write0 || write1 || read),
          .we   (write0 || write1),
          .addr (slot),
          .wdata(write1 ? wr_flit1 : wr_flit0),
          .rdata(bank_rdata[bank*GFL_FLIT_W+:GFL_FLIT_W])
      );
    end
  endgenerate

  // READS IN FLIGHT
  reg read_valid_q;
  reg [GFL_SEQ_W-1:0] read_seq_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else if (lc_flush) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= issue;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      read_seq_q <= read_seq;
    end
  end

  wire [GFL_FLIT_W-1:0] land_flit = bank_flit(bank_rdata, read_seq_q[GFL_BANK_W-1:0]);

  // OUTPUT QUEUE
  // Every landed read is offered twice. Port 0 offers the head entry, and port
  // 1 offers it again, or the entry behind it once the head's first copy has
  // been taken alone.
  reg [OUT_DEPTH*GFL_FLIT_W-1:0] out_flit_q;
  reg [OUT_DEPTH*GFL_SEQ_W-1:0] out_seq_q;
  reg [OUT_PTR_W-1:0] out_head_q;
  reg [OUT_PTR_W-1:0] out_second_q;  // entry offered on port 1
  reg [OUT_PTR_W-1:0] out_tail_q;
  reg [OUT_PTR_W:0] out_full_q;  // entries holding data
  reg copy_q;  // first copy of the head taken
  reg [1:0] offer_q;

  wire pop0 = offer_q[0] && sp_rb_rp_ready[0];
  wire pop1 = pop0 && offer_q[1] && sp_rb_rp_ready[1];
  wire head_done = copy_q ? pop0 : pop1;
  wire copy_d = copy_q ^ (pop0 && !pop1);
  wire [OUT_PTR_W-1:0] out_head_d = head_done ? out_head_q + PTR_ONE : out_head_q;
  wire [OUT_PTR_W-1:0] out_second_d = copy_d ? out_head_d + PTR_ONE : out_head_d;
  wire [OUT_PTR_W:0] done_count = head_done ? OUT_ONE : OUT_NONE;
  wire [OUT_PTR_W:0] land_count = read_valid_q ? OUT_ONE : OUT_NONE;
  wire [OUT_PTR_W:0] issue_count = issue ? OUT_ONE : OUT_NONE;
  wire [OUT_PTR_W:0] out_full_d = out_full_q + land_count - done_count;
  wire offer_second = (out_full_d > OUT_ONE) || ((out_full_d == OUT_ONE) && !copy_d);

  genvar entry;
  generate
    for (entry = 0; entry < OUT_DEPTH; entry = entry + 1) begin : g_out
      localparam [OUT_PTR_W-1:0] INDEX = entry;

      always @(posedge clk) begin
        if (read_valid_q && (out_tail_q == INDEX)) begin
          out_flit_q[entry*GFL_FLIT_W+:GFL_FLIT_W] <= land_flit;
          out_seq_q[entry*GFL_SEQ_W+:GFL_SEQ_W]    <= read_seq_q;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_head_q   <= {OUT_PTR_W{1'b0}};
      out_second_q <= {OUT_PTR_W{1'b0}};
      out_tail_q   <= {OUT_PTR_W{1'b0}};
      out_full_q   <= OUT_NONE;
      out_count_q  <= OUT_NONE;
      copy_q       <= 1'b0;
      offer_q      <= 2'b00;
    end else if (lc_flush) begin
      out_head_q   <= {OUT_PTR_W{1'b0}};
      out_second_q <= {OUT_PTR_W{1'b0}};
      out_tail_q   <= {OUT_PTR_W{1'b0}};
      out_full_q   <= OUT_NONE;
      out_count_q  <= OUT_NONE;
      copy_q       <= 1'b0;
      offer_q      <= 2'b00;
    end else begin
      out_head_q   <= out_head_d;
      out_second_q <= out_second_d;
      out_tail_q   <= read_valid_q ? out_tail_q + PTR_ONE : out_tail_q;
      out_full_q   <= out_full_d;
      out_count_q  <= out_count_q + issue_count - done_count;
      copy_q       <= copy_d;
      offer_q      <= {offer_second, out_full_d != OUT_NONE};
    end
  end

  assign rb_rp_valid = offer_q;
  assign rb_rp_seq   = {out_seq(out_seq_q, out_second_q), out_seq(out_seq_q, out_head_q)};
  assign rb_rp_flit  = {out_flit(out_flit_q, out_second_q), out_flit(out_flit_q, out_head_q)};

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

  assign rb_ev_nak_drop = ev_nak_drop_q;
  assign rb_ev_ack_timeout = ev_ack_timeout_q;
  assign rb_ev_ack_err = ev_ack_err_q;

endmodule
