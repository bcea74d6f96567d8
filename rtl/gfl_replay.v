// Replay buffer: flit store, ack retirement and go-back replay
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

  // Two offers, two reads in flight and two reads issued in the same cycle,
  // which lets replays stream at two per cycle without looking at ready.
  localparam integer OUT_DEPTH = 6;
  localparam integer OUT_PTR_W = 3;
  localparam [OUT_PTR_W:0] OUT_WRAP = 4'd6;
  localparam [OUT_PTR_W-1:0] OUT_LAST = 3'd5;
  localparam integer NAK_GROUP_LSB = 5;  // base[9:5] picks a group of 32 numbers
  localparam integer NAK_GROUP_W = GFL_WIN_IDX_W - NAK_GROUP_LSB;
  localparam [GFL_SEQ_W-1:0] SEQ_ZERO = {GFL_SEQ_W{1'b0}};
  localparam [GFL_SEQ_W-1:0] SEQ_ONE = {{(GFL_SEQ_W - 1) {1'b0}}, 1'b1};
  localparam [GFL_SEQ_W-1:0] SEQ_TWO = {{(GFL_SEQ_W - 2) {1'b0}}, 2'd2};
  localparam [GFL_SEQ_W-1:0] SEQ_HALF = 12'd2048;
  localparam [GFL_SEQ_W-1:0] MAP_SPAN = 12'd512;  // numbers in one NAK map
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

  function automatic [GFL_NAK_MAP_W-1:0] map_below;
    input [GFL_SEQ_W-1:0] limit;
    integer i;
    begin
      for (i = 0; i < GFL_NAK_MAP_W; i = i + 1) begin
        map_below[i] = (i[GFL_SEQ_W-1:0] < limit);
      end
    end
  endfunction

  // Holdoff bits in NAK map order, bit i for index base + i
  function automatic [GFL_NAK_MAP_W-1:0] held_in_map;
    input [GFL_WINDOW_MAX-1:0] held;
    input [NAK_GROUP_W-1:0] group;
    reg [NAK_GROUP_W-1:0] source;
    reg [GFL_WIN_IDX_W-1:0] first;
    integer g;
    begin
      for (g = 0; g < GFL_NAK_MAP_W / GFL_NAK_ALIGN; g = g + 1) begin
        source = group + g[NAK_GROUP_W-1:0];
        first = {source, {NAK_GROUP_LSB{1'b0}}};
        held_in_map[g*GFL_NAK_ALIGN+:GFL_NAK_ALIGN] = held[first+:GFL_NAK_ALIGN];
      end
    end
  endfunction

  function automatic [OUT_PTR_W-1:0] out_step;
    input [OUT_PTR_W-1:0] pointer;
    input [1:0] count;
    reg [OUT_PTR_W:0] sum;
    begin
      sum = {1'b0, pointer} + {2'b00, count};
      if (sum >= OUT_WRAP) begin
        sum = sum - OUT_WRAP;
      end
      out_step = sum[OUT_PTR_W-1:0];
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
  reg goback_q;
  reg [GFL_SEQ_W-1:0] replay_q;  // next number to read
  reg [GFL_WINDOW_MAX-1:0] hold_now_q;  // replayed this holdoff period
  reg [GFL_WINDOW_MAX-1:0] hold_last_q;  // replayed last holdoff period
  reg [GFL_TIMER_W-1:0] hold_timer_q;
  reg [GFL_TIMER_W-1:0] ack_timer_q;
  reg clear_valid_q;
  reg [GFL_WIN_IDX_W-1:0] clear_from_q;
  reg clear_full_q;
  reg nak_valid_q;
  reg [GFL_SEQ_W-1:0] nak_base_q;
  reg [GFL_NAK_MAP_W-1:0] nak_map_q;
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

  // NAK RECORDS
  // The map is judged a cycle after it arrives, against an O that includes
  // the acks of its own cycle, so the ack is applied first.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nak_valid_q <= 1'b0;
    end else begin
      nak_valid_q <= ex_nak_rx_valid && !lc_flush;
    end
  end

  // Bases are multiples of 32 by the NAK format, so base[4:0] is not looked at
  /* verilator lint_off UNUSEDSIGNAL */
  wire [GFL_SEQ_W-1:0] nak_base_in = ex_nak_rx_base;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (ex_nak_rx_valid) begin
      nak_base_q <= {nak_base_in[GFL_SEQ_W-1:NAK_GROUP_LSB], {NAK_GROUP_LSB{1'b0}}};
      nak_map_q  <= ex_nak_rx_map;
    end
  end

  // Map bit i reports number base + i. Either O lies inside the map, behind
  // bits past base, or the map starts ahead of O inside the window.
  wire [GFL_SEQ_W-1:0] nak_behind = oldest_q - nak_base_q;
  wire [GFL_SEQ_W-1:0] nak_ahead = nak_base_q - oldest_q;
  wire nak_covers_oldest = nak_behind < MAP_SPAN;
  wire nak_inside = nak_ahead < span;
  wire [GFL_SEQ_W-1:0] nak_live_from = nak_covers_oldest ? nak_behind : SEQ_ZERO;
  wire [GFL_SEQ_W-1:0] nak_live_to = nak_covers_oldest ? nak_behind + span :
      (nak_inside ? span - nak_ahead : SEQ_ZERO);
  wire [GFL_NAK_MAP_W-1:0] nak_live = map_below(nak_live_to) & ~map_below(nak_live_from);

  wire [GFL_NAK_MAP_W-1:0] nak_held = held_in_map(
      hold_now_q | hold_last_q, nak_base_q[GFL_WIN_IDX_W-1:NAK_GROUP_LSB]
  );
  wire [GFL_NAK_MAP_W-1:0] nak_wanted = nak_map_q & nak_live;
  wire nak_start = nak_valid_q && !lc_flush && |(nak_wanted & ~nak_held);

  // ACK TIMEOUT
  // The timer is held while a go-back runs, so the go-back is never restarted
  // by a timeout that its own replays have not had time to answer.
  wire idle = (span == SEQ_ZERO);
  wire [GFL_TIMER_W:0] ack_timer_next = {1'b0, ack_timer_q} + TIMER_STEP;
  wire ack_timer_hold = lc_flush || ack_taken || idle || goback_q;
  wire timeout = !ack_timer_hold && (ack_timer_next >= {1'b0, cfg_ack_timeout});
  wire start = nak_start || timeout;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_timer_q <= {GFL_TIMER_W{1'b0}};
    end else if (ack_timer_hold || start) begin
      ack_timer_q <= {GFL_TIMER_W{1'b0}};
    end else begin
      ack_timer_q <= ack_timer_next[GFL_TIMER_W-1:0];
    end
  end

  // REPLAY READS
  // The read pointer is taken as O whenever an ack has passed it, so no
  // number below O is read. A bank written this cycle is not read.
  wire [GFL_BANKS-1:0] write_busy;

  wire [GFL_SEQ_W-1:0] replay_off = replay_q - oldest_q;
  wire replay_live = replay_off < span;
  wire [GFL_SEQ_W-1:0] first_seq = replay_live ? replay_q : oldest_q;
  wire [GFL_WIN_IDX_W-1:0] second_slot = first_seq[GFL_WIN_IDX_W-1:0] + 1'b1;
  wire [GFL_BANK_W-1:0] first_bank = first_seq[GFL_BANK_W-1:0];
  wire [GFL_BANK_W-1:0] second_bank = second_slot[GFL_BANK_W-1:0];
  wire has_first = replay_live || !idle;
  wire has_second = replay_live ? (replay_off + SEQ_ONE != span) : (span > SEQ_ONE);
  wire last_second = replay_live ? (replay_off + SEQ_TWO == span) : (span == SEQ_TWO);

  reg [OUT_PTR_W-1:0] out_count_q;  // entries holding data or awaiting a read
  wire room_one = out_count_q != OUT_LAST + 1'b1;
  wire room_two = out_count_q < OUT_LAST;

  wire issue0 = goback_q && !lc_flush && has_first && room_one && !write_busy[first_bank];
  wire issue1 = issue0 && has_second && room_two && !write_busy[second_bank];
  wire [1:0] issue_count = {1'b0, issue0} + {1'b0, issue1};
  wire goback_done = !has_first || (issue0 && (!has_second || (issue1 && last_second)));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      goback_q <= 1'b0;
      replay_q <= SEQ_ZERO;
    end else if (lc_flush) begin
      goback_q <= 1'b0;
      replay_q <= SEQ_ZERO;
    end else if (start) begin
      goback_q <= 1'b1;
      replay_q <= oldest_q;
    end else if (goback_q) begin
      goback_q <= !goback_done;
      replay_q <= first_seq + {{(GFL_SEQ_W - 2) {1'b0}}, issue_count};
    end
  end

  // HOLDOFF
  // An ack clears the numbers it retires a cycle later, from the old O up to
  // the new one, before any of them can come back as S+1024.
  wire [GFL_WIN_IDX_W-1:0] first_slot = first_seq[GFL_WIN_IDX_W-1:0];
  wire [GFL_WINDOW_MAX-1:0] hold_set0 = issue0 ? INDEX_ONE << first_slot : INDEX_NONE;
  wire [GFL_WINDOW_MAX-1:0] hold_set1 = issue1 ? INDEX_ONE << second_slot : INDEX_NONE;
  wire [GFL_WINDOW_MAX-1:0] hold_set = hold_set0 | hold_set1;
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
      hold_now_q   <= hold_set;
      hold_last_q  <= hold_now_q & ~hold_clear;
      hold_timer_q <= {GFL_TIMER_W{1'b0}};
    end else begin
      hold_now_q   <= (hold_now_q & ~hold_clear) | hold_set;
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
      wire read0 = issue0 && (first_bank == BANK);
      wire read1 = issue1 && (second_bank == BANK);
      wire [GFL_BANK_ADDR_W-1:0] read_slot = read0 ? first_seq[GFL_WIN_IDX_W-1:GFL_BANK_W] :
          second_slot[GFL_WIN_IDX_W-1:GFL_BANK_W];
      wire [GFL_BANK_ADDR_W-1:0] slot = write1 ? wr_seq1[GFL_WIN_IDX_W-1:GFL_BANK_W] :
          (write0 ? wr_seq0[GFL_WIN_IDX_W-1:GFL_BANK_W] : read_slot);

      assign write_busy[bank] = write0 || write1;

      gfl_ram_1rw #(
          .DEPTH (GFL_BANK_DEPTH),
          .WIDTH (GFL_FLIT_W),
          .ADDR_W(GFL_BANK_ADDR_W)
      ) u_ram (
          .clk  (clk),
          .en   (write0 || write1 || read0 || read1),
          .we   (write0 || write1),
          .addr (slot),
          .wdata(write1 ? wr_flit1 : wr_flit0),
          .rdata(bank_rdata[bank*GFL_FLIT_W+:GFL_FLIT_W])
      );
    end
  endgenerate

  // READS IN FLIGHT
  reg [1:0] read_valid_q;
  reg [GFL_BANK_W-1:0] read_bank_q;
  reg [GFL_SEQ_W-1:0] read_seq_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 2'b00;
    end else if (lc_flush) begin
      read_valid_q <= 2'b00;
    end else begin
      read_valid_q <= {issue1, issue0};
    end
  end

  always @(posedge clk) begin
    if (issue0) begin
      read_bank_q <= first_bank;
      read_seq_q  <= first_seq;
    end
  end

  wire [GFL_BANK_W-1:0] land_bank1 = read_bank_q + 1'b1;
  wire [GFL_FLIT_W-1:0] land_flit0 = bank_flit(bank_rdata, read_bank_q);
  wire [GFL_FLIT_W-1:0] land_flit1 = bank_flit(bank_rdata, land_bank1);
  wire [GFL_SEQ_W-1:0] land_seq1 = read_seq_q + SEQ_ONE;
  wire [1:0] land_count = {1'b0, read_valid_q[0]} + {1'b0, read_valid_q[1]};

  // OUTPUT QUEUE
  reg [OUT_DEPTH*GFL_FLIT_W-1:0] out_flit_q;
  reg [OUT_DEPTH*GFL_SEQ_W-1:0] out_seq_q;
  reg [OUT_PTR_W-1:0] out_head_q;
  reg [OUT_PTR_W-1:0] out_tail_q;
  reg [OUT_PTR_W-1:0] out_full_q;  // entries holding data
  reg [1:0] offer_q;

  wire [OUT_PTR_W-1:0] out_head1 = out_step(out_head_q, 2'd1);
  wire [OUT_PTR_W-1:0] out_tail1 = out_step(out_tail_q, 2'd1);
  wire pop0 = offer_q[0] && sp_rb_rp_ready[0];
  wire pop1 = pop0 && offer_q[1] && sp_rb_rp_ready[1];
  wire [1:0] take_count = {1'b0, pop0} + {1'b0, pop1};
  wire [OUT_PTR_W-1:0] out_full_d = out_full_q + {1'b0, land_count} - {1'b0, take_count};

  genvar entry;
  generate
    for (entry = 0; entry < OUT_DEPTH; entry = entry + 1) begin : g_out
      localparam [OUT_PTR_W-1:0] INDEX = entry;
      wire load0 = read_valid_q[0] && (out_tail_q == INDEX);
      wire load1 = read_valid_q[1] && (out_tail1 == INDEX);

      always @(posedge clk) begin
        if (load0) begin
          out_flit_q[entry*GFL_FLIT_W+:GFL_FLIT_W] <= land_flit0;
          out_seq_q[entry*GFL_SEQ_W+:GFL_SEQ_W]    <= read_seq_q;
        end else if (load1) begin
          out_flit_q[entry*GFL_FLIT_W+:GFL_FLIT_W] <= land_flit1;
          out_seq_q[entry*GFL_SEQ_W+:GFL_SEQ_W]    <= land_seq1;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_head_q  <= {OUT_PTR_W{1'b0}};
      out_tail_q  <= {OUT_PTR_W{1'b0}};
      out_full_q  <= {OUT_PTR_W{1'b0}};
      out_count_q <= {OUT_PTR_W{1'b0}};
      offer_q     <= 2'b00;
    end else if (lc_flush) begin
      out_head_q  <= {OUT_PTR_W{1'b0}};
      out_tail_q  <= {OUT_PTR_W{1'b0}};
      out_full_q  <= {OUT_PTR_W{1'b0}};
      out_count_q <= {OUT_PTR_W{1'b0}};
      offer_q     <= 2'b00;
    end else begin
      out_head_q  <= out_step(out_head_q, take_count);
      out_tail_q  <= out_step(out_tail_q, land_count);
      out_full_q  <= out_full_d;
      out_count_q <= out_count_q + {1'b0, issue_count} - {1'b0, take_count};
      offer_q     <= {out_full_d > 3'd1, out_full_d != 3'd0};
    end
  end

  assign rb_rp_valid = offer_q;
  assign rb_rp_seq   = {out_seq(out_seq_q, out_head1), out_seq(out_seq_q, out_head_q)};
  assign rb_rp_flit  = {out_flit(out_flit_q, out_head1), out_flit(out_flit_q, out_head_q)};

  // EVENTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_nak_drop_q    <= 1'b0;
      ev_ack_timeout_q <= 1'b0;
      ev_ack_err_q     <= 1'b0;
    end else begin
      ev_nak_drop_q    <= 1'b0;
      ev_ack_timeout_q <= timeout;
      ev_ack_err_q     <= ack_err0 || ack_err1;
    end
  end

  assign rb_ev_nak_drop = ev_nak_drop_q;
  assign rb_ev_ack_timeout = ev_ack_timeout_q;
  assign rb_ev_ack_err = ev_ack_err_q;

endmodule
