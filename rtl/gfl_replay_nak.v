// Replay NAK record queue, load mask and find-first scan
module gfl_replay_nak (
    clk,
    rst_n,
    lc_flush,
    ex_nak_rx_valid,
    ex_nak_rx_base,
    ex_nak_rx_map,
    rb_oldest,
    sp_next_seq,
    rb_held,
    rb_cand_done,
    rb_cand_valid,
    rb_cand_seq,
    rb_nak_drop
);

  `include "gfl_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire lc_flush;
  input wire ex_nak_rx_valid;
  input wire [GFL_SEQ_W-1:0] ex_nak_rx_base;
  input wire [GFL_NAK_MAP_W-1:0] ex_nak_rx_map;
  input wire [GFL_SEQ_W-1:0] rb_oldest;
  input wire [GFL_SEQ_W-1:0] sp_next_seq;
  input wire [GFL_WINDOW_MAX-1:0] rb_held;
  input wire rb_cand_done;
  output wire rb_cand_valid;
  output wire [GFL_SEQ_W-1:0] rb_cand_seq;
  output wire rb_nak_drop;

  localparam integer QUEUE_DEPTH = 4;
  localparam integer QUEUE_PTR_W = 2;
  localparam [QUEUE_PTR_W:0] QUEUE_FULL = 3'd4;
  localparam [QUEUE_PTR_W:0] QUEUE_ONE = 3'd1;
  localparam [QUEUE_PTR_W:0] QUEUE_NONE = 3'd0;
  localparam [QUEUE_PTR_W-1:0] PTR_ONE = 2'd1;
  localparam integer GROUP_LSB = 5;  // base[4:0] is zero, base[11:5] is stored
  localparam integer BASE_W = GFL_SEQ_W - GROUP_LSB;
  localparam integer BIT_W = GROUP_LSB;
  localparam integer GROUPS = GFL_NAK_MAP_W / GFL_NAK_ALIGN;
  localparam integer GROUP_W = 4;
  localparam integer WIN_GROUP_W = GFL_WIN_IDX_W - GROUP_LSB;
  localparam [GFL_SEQ_W-1:0] SEQ_ZERO = {GFL_SEQ_W{1'b0}};
  localparam [GFL_SEQ_W-1:0] MAP_SPAN = 12'd512;
  localparam [GFL_NAK_MAP_W-1:0] MAP_NONE = {GFL_NAK_MAP_W{1'b0}};

  // MASK HELPERS
  function automatic [GFL_NAK_MAP_W-1:0] map_below;
    input [GFL_SEQ_W-1:0] limit;
    integer i;
    begin
      for (i = 0; i < GFL_NAK_MAP_W; i = i + 1) begin
        map_below[i] = (i[GFL_SEQ_W-1:0] < limit);
      end
    end
  endfunction

  // Holdoff bits in map order, bit i for slot base + i
  function automatic [GFL_NAK_MAP_W-1:0] held_in_map;
    input [GFL_WINDOW_MAX-1:0] held;
    input [WIN_GROUP_W-1:0] base_group;
    reg [WIN_GROUP_W-1:0] source;
    reg [GFL_WIN_IDX_W-1:0] first;
    integer g;
    begin
      for (g = 0; g < GROUPS; g = g + 1) begin
        source = base_group + g[WIN_GROUP_W-1:0];
        first = {source, {GROUP_LSB{1'b0}}};
        held_in_map[g*GFL_NAK_ALIGN+:GFL_NAK_ALIGN] = held[first+:GFL_NAK_ALIGN];
      end
    end
  endfunction

  // FIND-FIRST HELPERS
  function automatic [GFL_NAK_ALIGN-1:0] bits_below;
    input [GFL_NAK_ALIGN-1:0] bits;
    integer i;
    begin
      bits_below[0] = 1'b0;
      for (i = 1; i < GFL_NAK_ALIGN; i = i + 1) begin
        bits_below[i] = bits_below[i-1] | bits[i-1];
      end
    end
  endfunction

  function automatic [GROUPS-1:0] groups_below;
    input [GROUPS-1:0] bits;
    integer i;
    begin
      groups_below[0] = 1'b0;
      for (i = 1; i < GROUPS; i = i + 1) begin
        groups_below[i] = groups_below[i-1] | bits[i-1];
      end
    end
  endfunction

  function automatic [BIT_W-1:0] bit_index;
    input [GFL_NAK_ALIGN-1:0] one_hot;
    integer i;
    begin
      bit_index = {BIT_W{1'b0}};
      for (i = 0; i < GFL_NAK_ALIGN; i = i + 1) begin
        bit_index = bit_index | (one_hot[i] ? i[BIT_W-1:0] : {BIT_W{1'b0}});
      end
    end
  endfunction

  function automatic [GROUP_W-1:0] group_index;
    input [GROUPS-1:0] one_hot;
    integer i;
    begin
      group_index = {GROUP_W{1'b0}};
      for (i = 0; i < GROUPS; i = i + 1) begin
        group_index = group_index | (one_hot[i] ? i[GROUP_W-1:0] : {GROUP_W{1'b0}});
      end
    end
  endfunction

  // RECORD QUEUE
  reg [QUEUE_DEPTH*BASE_W-1:0] queue_base_q;
  reg [QUEUE_DEPTH*GFL_NAK_MAP_W-1:0] queue_map_q;
  reg [QUEUE_PTR_W-1:0] queue_head_q;
  reg [QUEUE_PTR_W-1:0] queue_tail_q;
  reg [QUEUE_PTR_W:0] queue_count_q;

  wire queue_full = queue_count_q == QUEUE_FULL;
  wire queue_valid = queue_count_q != QUEUE_NONE;
  wire nak_in = ex_nak_rx_valid && !lc_flush;
  wire queue_push = nak_in && !queue_full;
  wire queue_pop;

  // Bases are multiples of 32 by the NAK format
  /* verilator lint_off UNUSEDSIGNAL */
  wire [GFL_SEQ_W-1:0] nak_base_in = ex_nak_rx_base;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar record;
  generate
    for (record = 0; record < QUEUE_DEPTH; record = record + 1) begin : g_record
      localparam [QUEUE_PTR_W-1:0] INDEX = record;

      always @(posedge clk) begin
        if (queue_push && (queue_tail_q == INDEX)) begin
          queue_base_q[record*BASE_W+:BASE_W] <= nak_base_in[GFL_SEQ_W-1:GROUP_LSB];
          queue_map_q[record*GFL_NAK_MAP_W+:GFL_NAK_MAP_W] <= ex_nak_rx_map;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_head_q  <= {QUEUE_PTR_W{1'b0}};
      queue_tail_q  <= {QUEUE_PTR_W{1'b0}};
      queue_count_q <= QUEUE_NONE;
    end else if (lc_flush) begin
      queue_head_q  <= {QUEUE_PTR_W{1'b0}};
      queue_tail_q  <= {QUEUE_PTR_W{1'b0}};
      queue_count_q <= QUEUE_NONE;
    end else begin
      queue_head_q  <= queue_pop ? queue_head_q + PTR_ONE : queue_head_q;
      queue_tail_q  <= queue_push ? queue_tail_q + PTR_ONE : queue_tail_q;
      queue_count_q <= queue_count_q + (queue_push ? QUEUE_ONE : QUEUE_NONE) -
          (queue_pop ? QUEUE_ONE : QUEUE_NONE);
    end
  end

  assign rb_nak_drop = nak_in && queue_full;

  // LOAD MASK
  // Map bit i reports number base + i. Either O lies inside the map, behind
  // bits past base, or the map starts ahead of O inside the window.
  reg [BASE_W-1:0] head_group;
  reg [GFL_NAK_MAP_W-1:0] head_map;
  integer select;

  always @(*) begin
    head_group = queue_base_q[0+:BASE_W];
    head_map   = queue_map_q[0+:GFL_NAK_MAP_W];
    for (select = 1; select < QUEUE_DEPTH; select = select + 1) begin
      if (queue_head_q == select[QUEUE_PTR_W-1:0]) begin
        head_group = queue_base_q[select*BASE_W+:BASE_W];
        head_map   = queue_map_q[select*GFL_NAK_MAP_W+:GFL_NAK_MAP_W];
      end
    end
  end

  wire [GFL_SEQ_W-1:0] head_base = {head_group, {GROUP_LSB{1'b0}}};
  wire [GFL_SEQ_W-1:0] span = sp_next_seq - rb_oldest;
  wire [GFL_SEQ_W-1:0] head_behind = rb_oldest - head_base;
  wire [GFL_SEQ_W-1:0] head_ahead = head_base - rb_oldest;
  wire head_covers_oldest = head_behind < MAP_SPAN;
  wire head_inside = head_ahead < span;
  wire [GFL_SEQ_W-1:0] live_from = head_covers_oldest ? head_behind : SEQ_ZERO;
  wire [GFL_SEQ_W-1:0] live_to = head_covers_oldest ? head_behind + span :
      (head_inside ? span - head_ahead : SEQ_ZERO);
  wire [GFL_NAK_MAP_W-1:0] head_live = map_below(live_to) & ~map_below(live_from);
  wire [GFL_NAK_MAP_W-1:0] head_held = held_in_map(rb_held, head_group[WIN_GROUP_W-1:0]);
  wire [GFL_NAK_MAP_W-1:0] head_wanted = head_map & head_live & ~head_held;

  // SCAN
  // Every group finds its own first bit, so the pick clears without waiting
  // for the group mux. More than one bit left is known from the same prefix
  // terms, which lets the next record load in the cycle the last bit leaves.
  reg [GFL_NAK_MAP_W-1:0] scan_q;
  reg [BASE_W-1:0] scan_group_q;
  reg cand_valid_q;
  reg [GFL_SEQ_W-1:0] cand_seq_q;

  wire [GROUPS-1:0] group_any;
  wire [GROUPS-1:0] group_multi;
  wire [GFL_NAK_MAP_W-1:0] group_first;
  wire [GROUPS*BIT_W-1:0] group_bit;

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      wire [GFL_NAK_ALIGN-1:0] bits = scan_q[group*GFL_NAK_ALIGN+:GFL_NAK_ALIGN];
      wire [GFL_NAK_ALIGN-1:0] below = bits_below(bits);
      wire [GFL_NAK_ALIGN-1:0] first = bits & ~below;

      assign group_any[group] = |bits;
      assign group_multi[group] = |(bits & below);
      assign group_first[group*GFL_NAK_ALIGN+:GFL_NAK_ALIGN] = first;
      assign group_bit[group*BIT_W+:BIT_W] = bit_index(first);
    end
  endgenerate

  wire [GROUPS-1:0] any_below = groups_below(group_any);
  wire [GROUPS-1:0] group_pick = group_any & ~any_below;
  wire scan_any = |group_any;
  wire scan_more = |(group_any & any_below) || |(group_pick & group_multi);

  reg [GFL_NAK_MAP_W-1:0] pick_clear;
  reg [BIT_W-1:0] pick_bit;
  integer index;

  always @(*) begin
    pick_clear = MAP_NONE;
    pick_bit   = {BIT_W{1'b0}};
    for (index = 0; index < GROUPS; index = index + 1) begin
      if (group_pick[index]) begin
        pick_clear[index*GFL_NAK_ALIGN+:GFL_NAK_ALIGN] =
            group_first[index*GFL_NAK_ALIGN+:GFL_NAK_ALIGN];
        pick_bit = group_bit[index*BIT_W+:BIT_W];
      end
    end
  end

  wire [GROUP_W-1:0] pick_group = group_index(group_pick);
  wire [BASE_W-1:0] pick_high = scan_group_q + {{(BASE_W - GROUP_W) {1'b0}}, pick_group};
  wire [GFL_SEQ_W-1:0] pick_seq = {pick_high, pick_bit};

  wire advance = !cand_valid_q || rb_cand_done;
  assign queue_pop = queue_valid && (!scan_any || (advance && !scan_more));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_q <= MAP_NONE;
    end else if (lc_flush) begin
      scan_q <= MAP_NONE;
    end else if (queue_pop) begin
      scan_q <= head_wanted;
    end else if (advance) begin
      scan_q <= scan_q & ~pick_clear;
    end
  end

  always @(posedge clk) begin
    if (queue_pop) begin
      scan_group_q <= head_group;
    end
  end

  // CANDIDATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid_q <= 1'b0;
    end else if (lc_flush) begin
      cand_valid_q <= 1'b0;
    end else if (advance) begin
      cand_valid_q <= scan_any;
    end
  end

  always @(posedge clk) begin
    if (advance && scan_any) begin
      cand_seq_q <= pick_seq;
    end
  end

  assign rb_cand_valid = cand_valid_q;
  assign rb_cand_seq   = cand_seq_q;

endmodule
