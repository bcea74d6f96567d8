// NAK record queue and scan proof harness at a reduced map and sequence space
module gfl_replay_nak_formal (
    clk,
    rst_n,
    lc_flush,
    ex_nak_rx_valid,
    ex_nak_rx_base,
    ex_nak_rx_map,
    rb_oldest,
    sp_next_seq,
    rb_held,
    rb_cand_done
);

  `include "gfl_defs.vh"

  localparam integer SEQ_W = GFL_SEQ_W;
  localparam integer MAP_W = GFL_NAK_MAP_W;
  localparam integer SLOTS = GFL_WINDOW_MAX;
  localparam integer DEPTH = 4;
  localparam integer ALIGN_W = 5;
  localparam [SEQ_W:0] WINDOW = GFL_WINDOW_MAX;

  input wire clk;
  input wire rst_n;
  input wire lc_flush;
  input wire ex_nak_rx_valid;
  input wire [SEQ_W-1:0] ex_nak_rx_base;
  input wire [MAP_W-1:0] ex_nak_rx_map;
  input wire [SEQ_W-1:0] rb_oldest;
  input wire [SEQ_W-1:0] sp_next_seq;
  input wire [SLOTS-1:0] rb_held;
  input wire rb_cand_done;

  wire rb_cand_valid;
  wire [SEQ_W-1:0] rb_cand_seq;
  wire rb_nak_drop;

  gfl_replay_nak u_nak (
      .clk            (clk),
      .rst_n          (rst_n),
      .lc_flush       (lc_flush),
      .ex_nak_rx_valid(ex_nak_rx_valid),
      .ex_nak_rx_base (ex_nak_rx_base),
      .ex_nak_rx_map  (ex_nak_rx_map),
      .rb_oldest      (rb_oldest),
      .sp_next_seq    (sp_next_seq),
      .rb_held        (rb_held),
      .rb_cand_done   (rb_cand_done),
      .rb_cand_valid  (rb_cand_valid),
      .rb_cand_seq    (rb_cand_seq),
      .rb_nak_drop    (rb_nak_drop)
  );

`ifdef FORMAL

  reg started_q;
  initial started_q = 1'b0;
  always @(posedge clk) started_q <= 1'b1;

  // INPUTS
  // rst_n is applied once at the start. Bases are multiples of 32 and N - O
  // stays within the window. O, N, the holdoff bits and the candidate
  // acceptance are otherwise free in every cycle.
  always @* begin
    if (!started_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
    assume (ex_nak_rx_base[ALIGN_W-1:0] == {ALIGN_W{1'b0}});
    assume ({1'b0, sp_next_seq - rb_oldest} <= WINDOW);
  end

  // REFERENCE QUEUE
  // Records in arrival order. A NAK is taken while fewer than four are held
  // and dropped otherwise, and each load takes the oldest.
  reg [SEQ_W-1:0] ref_base_q[0:DEPTH-1];
  reg [MAP_W-1:0] ref_map_q[0:DEPTH-1];
  reg [1:0] ref_head_q;
  reg [2:0] ref_count_q;

  wire load = u_nak.queue_pop && !lc_flush;
  wire take = ex_nak_rx_valid && !lc_flush && ref_count_q != 3'd4;
  wire [1:0] ref_tail = ref_head_q + ref_count_q[1:0];
  wire [SEQ_W-1:0] front_base = ref_base_q[ref_head_q];
  wire [MAP_W-1:0] front_map = ref_map_q[ref_head_q];

  always @(posedge clk) begin
    if (!rst_n || lc_flush) begin
      ref_head_q  <= 2'd0;
      ref_count_q <= 3'd0;
    end else begin
      if (take) begin
        ref_base_q[ref_tail] <= ex_nak_rx_base;
        ref_map_q[ref_tail]  <= ex_nak_rx_map;
      end
      ref_head_q  <= ref_head_q + {1'b0, load};
      ref_count_q <= ref_count_q + {2'b00, take} - {2'b00, load};
    end
  end

  // Map bits of the front record that are in [O, N) and not held off now
  reg [MAP_W-1:0] front_wanted;
  reg [SEQ_W-1:0] number;
  integer bit_index;

  always @* begin
    for (bit_index = 0; bit_index < MAP_W; bit_index = bit_index + 1) begin
      number = front_base + bit_index[SEQ_W-1:0];
      front_wanted[bit_index] = front_map[bit_index] &&
          ({1'b0, number - rb_oldest} < {1'b0, sp_next_seq - rb_oldest}) &&
          !rb_held[number[GFL_WIN_IDX_W-1:0]];
    end
  end

  // REFERENCE SCAN
  // A number taken by the scan in one cycle is offered from the next, so the
  // reference steps one cycle behind. pend_q holds the numbers of the loaded
  // record not yet offered, as map positions from pend_base_q. An offer is a
  // candidate that was not already offered in the last cycle and left waiting.
  reg flush_q;
  reg load_q;
  reg [MAP_W-1:0] wanted_q;
  reg [SEQ_W-1:0] wanted_base_q;
  reg [2:0] count_q;
  reg waiting_q;
  reg [SEQ_W-1:0] waiting_seq_q;
  reg [MAP_W-1:0] pend_q;
  reg [SEQ_W-1:0] pend_base_q;
  reg advance_q;  // candidate register free to take a number

  wire offer = rb_cand_valid && !waiting_q;
  wire [SEQ_W-1:0] offer_position = rb_cand_seq - pend_base_q;
  wire [MAP_W-1:0] map_one = {{(MAP_W - 1) {1'b0}}, 1'b1};
  wire [MAP_W-1:0] offer_bit = offer ? map_one << offer_position : {MAP_W{1'b0}};
  wire [MAP_W-1:0] pend_after = pend_q & ~offer_bit;
  wire [MAP_W-1:0] pend_lowest = pend_q & (~pend_q + map_one);
  wire pend_none = pend_q == {MAP_W{1'b0}};
  wire pend_single = !pend_none && pend_lowest == pend_q;

  always @(posedge clk) begin
    flush_q       <= !rst_n || lc_flush;
    load_q        <= load;
    wanted_q      <= front_wanted;
    wanted_base_q <= front_base;
    count_q       <= ref_count_q;
    waiting_q     <= rst_n && !lc_flush && rb_cand_valid && !rb_cand_done;
    waiting_seq_q <= rb_cand_seq;
    advance_q     <= !rb_cand_valid || rb_cand_done;
    if (!rst_n || flush_q) begin
      pend_q      <= {MAP_W{1'b0}};
      pend_base_q <= {SEQ_W{1'b0}};
    end else if (load_q) begin
      pend_q      <= wanted_q;
      pend_base_q <= wanted_base_q;
    end else begin
      pend_q <= pend_after;
    end
  end

  // PROPERTIES
  always @(posedge clk) begin
    if (started_q && rst_n) begin
      // a NAK is dropped exactly when four records are held, and no load
      // finds the queue empty
      assert (rb_nak_drop == (ex_nak_rx_valid && !lc_flush && ref_count_q == 3'd4));
      if (load) assert (ref_count_q != 3'd0);

      // nothing is offered in the cycle after a flush
      if (flush_q) assert (!rb_cand_valid);

      // an offer stays unchanged until it is accepted
      if (waiting_q && !flush_q) begin
        assert (rb_cand_valid);
        assert (rb_cand_seq == waiting_seq_q);
      end

      // every offer is the lowest map position of the record not yet offered
      if (offer && !flush_q) begin
        assert (pend_q != {MAP_W{1'b0}});
        assert (offer_position < MAP_W);
        assert (offer_bit == pend_lowest);
      end

      // a record loads only once every number of the last one has been taken
      if (load_q && !flush_q) assert (pend_after == {MAP_W{1'b0}});

      // one number is taken in every cycle the candidate register is free
      if (!flush_q && advance_q && pend_q != {MAP_W{1'b0}}) assert (offer);

      // the next record loads no later than the cycle the last number leaves
      if (!flush_q && count_q != 3'd0 && (pend_none || (pend_single && advance_q))) begin
        assert (load_q);
      end
    end
  end

  // HELPER INVARIANTS
  // These tie the reference to the unit's own registers so that induction
  // closes. They are not part of the checked behaviour.
  reg [MAP_W-1:0] scan_last_q;
  reg [SEQ_W-ALIGN_W-1:0] group_last_q;
  always @(posedge clk) begin
    scan_last_q  <= u_nak.scan_q;
    group_last_q <= u_nak.scan_group_q;
  end

  integer entry;
  reg [1:0] slot;
  always @(posedge clk) begin
    if (started_q && rst_n) begin
      assert (u_nak.queue_count_q == ref_count_q);
      assert (u_nak.queue_head_q == ref_head_q);
      assert (u_nak.queue_tail_q == ref_tail);
      for (entry = 0; entry < DEPTH; entry = entry + 1) begin
        slot = ref_head_q + entry[1:0];
        if (entry < ref_count_q) begin
          assert (u_nak.queue_base_q[slot*(SEQ_W-ALIGN_W)+:(SEQ_W-ALIGN_W)] ==
              ref_base_q[slot][SEQ_W-1:ALIGN_W]);
          assert (u_nak.queue_map_q[slot*MAP_W+:MAP_W] == ref_map_q[slot]);
          assert (ref_base_q[slot][ALIGN_W-1:0] == {ALIGN_W{1'b0}});
        end
      end
      assert (pend_q == scan_last_q);
      assert (pend_base_q[ALIGN_W-1:0] == {ALIGN_W{1'b0}});
      if (pend_q != {MAP_W{1'b0}}) assert (pend_base_q == {group_last_q, {ALIGN_W{1'b0}}});
      if (!load_q && !flush_q && pend_q != {MAP_W{1'b0}}) begin
        assert (pend_base_q == {u_nak.scan_group_q, {ALIGN_W{1'b0}}});
      end
      if (flush_q) assert (u_nak.scan_q == {MAP_W{1'b0}} && !u_nak.cand_valid_q);
    end
  end

`endif

endmodule
