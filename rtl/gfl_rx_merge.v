// RX bank-aware merge of the lane queues into two flit ports
module gfl_rx_merge #(
    parameter integer NUM_LANES = 8
) (
    clk,
    rst_n,
    head_valid,
    head_flit,
    head_slot,
    pop,
    s1_valid,
    s1_flit,
    s1_lane
);

  `include "gfl_defs.vh"

  localparam integer NL = NUM_LANES;
  localparam integer SLOT_W = 3;
  localparam [GFL_FLITS_PER_CW-1:0] SLOT_ONE = 1;
  localparam [NUM_LANES-1:0] LANE_ONE = 1;

  input wire clk;
  input wire rst_n;
  input wire [NL-1:0] head_valid;
  input wire [NL*GFL_FLIT_W-1:0] head_flit;
  input wire [NL*SLOT_W-1:0] head_slot;
  output wire [NL-1:0] pop;
  output wire [1:0] s1_valid;
  output wire [2*GFL_FLIT_W-1:0] s1_flit;
  output wire [2*GFL_LANE_W-1:0] s1_lane;

  // HEAD FIELDS
  wire [NL-1:0] head_data;
  wire [NL-1:0] head_nak;
  wire [GFL_BANK_W-1:0] head_bank[0:NL-1];
  wire [NL-1:0] request[0:GFL_FLITS_PER_CW-1];  // by slot, then lane

  genvar head;
  genvar slot;
  generate
    for (head = 0; head < NL; head = head + 1) begin : g_head
      localparam integer BASE = head * GFL_FLIT_W;

      wire [GFL_HDR_TYPE_W-1:0] flit_type = head_flit[BASE+GFL_HDR_TYPE_LSB+:GFL_HDR_TYPE_W];

      assign head_data[head] = (flit_type == GFL_TYPE_DATA);
      assign head_nak[head]  = (flit_type == GFL_TYPE_NAK);
      assign head_bank[head] = head_flit[BASE+GFL_HDR_SEQ_LSB+:GFL_BANK_W];

      for (slot = 0; slot < GFL_FLITS_PER_CW; slot = slot + 1) begin : g_slot
        localparam [SLOT_W-1:0] SLOT = slot;

        assign request[slot][head] = head_valid[head] && (head_slot[head*SLOT_W+:SLOT_W] == SLOT);
      end
    end
  endgenerate

  // PAIRING
  // Two DATA flits must differ in bank, and NAK leaves at most one per cycle
  // because its output has a single port. Two INIT flits do pair and the
  // classifier keeps the first, since a side in INIT fills every empty slot
  // with INIT, more than one per cycle over eight lanes. The handshake loses
  // no more by the drop than by a lost codeword.
  reg [NL-1:0] pairs[0:NL-1];
  integer lane_a;
  integer lane_b;

  always @* begin
    for (lane_a = 0; lane_a < NL; lane_a = lane_a + 1) begin
      for (lane_b = 0; lane_b < NL; lane_b = lane_b + 1) begin
        pairs[lane_a][lane_b] = (lane_a != lane_b)
            && !(head_data[lane_a] && head_data[lane_b] && head_bank[lane_a] == head_bank[lane_b])
            && !(head_nak[lane_a] && head_nak[lane_b]);
      end
    end
  end

  // PICKS
  // Lowest slot first across lanes, then lowest lane. The second port is
  // worked out for every lane the first port could take, in parallel with
  // the first pick, and chosen by it.
  function automatic [NL-1:0] pick;
    input [GFL_FLITS_PER_CW*NL-1:0] slot_requests;
    reg [GFL_FLITS_PER_CW-1:0] slot_any;
    reg [GFL_FLITS_PER_CW-1:0] slot_first;
    reg [NL-1:0] lanes;
    integer index;
    begin
      for (index = 0; index < GFL_FLITS_PER_CW; index = index + 1) begin
        slot_any[index] = |slot_requests[index*NL+:NL];
      end
      slot_first = slot_any & (~slot_any + SLOT_ONE);
      pick = {NL{1'b0}};
      for (index = 0; index < GFL_FLITS_PER_CW; index = index + 1) begin
        lanes = slot_requests[index*NL+:NL];
        pick  = pick | ((lanes & (~lanes + LANE_ONE)) & {NL{slot_first[index]}});
      end
    end
  endfunction

  reg [GFL_FLITS_PER_CW*NL-1:0] request_all;
  reg [GFL_FLITS_PER_CW*NL-1:0] request_paired;
  reg [NL-1:0] pick_first;
  reg [NL-1:0] second_for[0:NL-1];
  reg [NL-1:0] pick_second;
  integer pick_lane;
  integer pick_slot;

  always @* begin
    for (pick_slot = 0; pick_slot < GFL_FLITS_PER_CW; pick_slot = pick_slot + 1) begin
      request_all[pick_slot*NL+:NL] = request[pick_slot];
    end
    pick_first  = pick(request_all);
    pick_second = {NL{1'b0}};
    for (pick_lane = 0; pick_lane < NL; pick_lane = pick_lane + 1) begin
      for (pick_slot = 0; pick_slot < GFL_FLITS_PER_CW; pick_slot = pick_slot + 1) begin
        request_paired[pick_slot*NL+:NL] = request[pick_slot] & pairs[pick_lane];
      end
      second_for[pick_lane] = pick(request_paired);
      pick_second = pick_second | (second_for[pick_lane] & {NL{pick_first[pick_lane]}});
    end
  end

  // SELECTED FLITS
  reg [GFL_FLIT_W-1:0] first_flit;
  reg [GFL_FLIT_W-1:0] second_flit;
  reg [GFL_LANE_W-1:0] first_lane;
  reg [GFL_LANE_W-1:0] second_lane;
  reg [GFL_FLIT_W-1:0] lane_flit;
  integer sel;

  always @* begin
    first_flit  = {GFL_FLIT_W{1'b0}};
    second_flit = {GFL_FLIT_W{1'b0}};
    first_lane  = {GFL_LANE_W{1'b0}};
    second_lane = {GFL_LANE_W{1'b0}};
    lane_flit   = {GFL_FLIT_W{1'b0}};
    for (sel = 0; sel < NL; sel = sel + 1) begin
      lane_flit   = head_flit[sel*GFL_FLIT_W+:GFL_FLIT_W];
      first_flit  = first_flit | (lane_flit & {GFL_FLIT_W{pick_first[sel]}});
      second_flit = second_flit | (lane_flit & {GFL_FLIT_W{pick_second[sel]}});
      first_lane  = first_lane | (sel[GFL_LANE_W-1:0] & {GFL_LANE_W{pick_first[sel]}});
      second_lane = second_lane | (sel[GFL_LANE_W-1:0] & {GFL_LANE_W{pick_second[sel]}});
    end
  end

  // STAGE 1
  reg [1:0] s1_valid_q;
  reg [2*GFL_FLIT_W-1:0] s1_flit_q;
  reg [2*GFL_LANE_W-1:0] s1_lane_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 2'b00;
    end else begin
      s1_valid_q <= {|pick_second, |pick_first};
    end
  end

  always @(posedge clk) begin
    s1_flit_q <= {second_flit, first_flit};
    s1_lane_q <= {second_lane, first_lane};
  end

  assign pop = pick_first | pick_second;
  assign s1_valid = s1_valid_q;
  assign s1_flit = s1_flit_q;
  assign s1_lane = s1_lane_q;

endmodule
