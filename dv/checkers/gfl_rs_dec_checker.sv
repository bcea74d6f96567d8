// Assertions for the lane RS decoder
module gfl_rs_dec_checker (
    input logic clk,
    input logic rst_n,
    input logic cfg_lane_rst,
    input logic al_start,
    input logic beat_take,
    input logic beat_last,
    input logic [5:0] in_count,
    input logic [6:0] wr_commit,
    input logic syn_done,
    input logic syn_zero,
    input logic ribm_start,
    input logic ribm_busy,
    input logic ribm_done,
    input logic roots_load,
    input logic roots_active,
    input logic roots_handoff,
    input logic forney_load,
    input logic forney_active,
    input logic [5:0] forney_step,
    input logic fix_start,
    input logic rd_start,
    input logic rd_issue,
    input logic rd_active,
    input logic [6:0] rd_ptr,
    input logic start_clean,
    input logic queue_push,
    input logic queue_pop,
    input logic queue_empty,
    input logic [2:0] queue_count,
    input logic head_clean,
    input logic dec_valid,
    input logic dec_first,
    input logic dec_last
);

  localparam int BUF_DEPTH = 128;
  localparam int CW_BEATS = 34;
  localparam int QUEUE_DEPTH = 4;
  localparam int SOLVER_CYCLES = 31;  // solver start to results
  localparam int FIX_LATENCY = 71;  // syndromes final to the first read of a correcting codeword

  // BUFFER OCCUPANCY
  // Beats written and not yet read, counted without wrapping. The beats of a
  // codeword cut short are written over, so only in_count of them count.
  longint committed;
  longint reads;
  int occupancy;
  int occupancy_max;
  int held_before_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      committed <= 0;
      reads <= 0;
      occupancy_max <= 0;
    end else if (cfg_lane_rst) begin
      committed <= 0;
      reads <= 0;
    end else begin
      if (beat_take && beat_last) committed <= committed + longint'(CW_BEATS);
      if (rd_issue) reads <= reads + 1;
      if (occupancy > occupancy_max) occupancy_max <= occupancy;
    end
  end

  assign occupancy = int'(committed - reads) + int'(in_count);
  assign held_before_write = int'(committed - reads) + (al_start ? 0 : int'(in_count));

  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n || cfg_lane_rst)
      beat_take |-> held_before_write < BUF_DEPTH);

  a_read_written :
  assert property (@(posedge clk) disable iff (!rst_n || cfg_lane_rst)
      rd_issue |-> committed > reads);

  // SOLVER AND SCAN BUDGET
  a_solver_free :
  assert property (@(posedge clk) disable iff (!rst_n || cfg_lane_rst) ribm_start |-> !ribm_busy);

  a_solver_cycles :
  assert property (@(posedge clk) disable iff (!rst_n || cfg_lane_rst)
      ribm_start |-> ##SOLVER_CYCLES ribm_done);

  a_roots_free :
  assert property (@(posedge clk) disable iff (!rst_n || cfg_lane_rst)
      roots_load |-> !roots_active || roots_handoff);

  a_forney_free :
  assert property (@(posedge clk) disable iff (!rst_n || cfg_lane_rst)
      forney_load |-> !forney_active || forney_step == 6'(CW_BEATS - 1));

  a_fix_latency :
  assert property (@(posedge clk) disable iff (!rst_n || cfg_lane_rst)
      syn_done && !syn_zero |-> ##FIX_LATENCY fix_start);

  // A correcting codeword reaches the head of the queue with the read idle
  a_fix_slot :
  assert property (@(posedge clk) disable iff (!rst_n || cfg_lane_rst)
      fix_start |-> !rd_active && !queue_empty && !head_clean);

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n || cfg_lane_rst)
      queue_push && !queue_pop |-> queue_count < 3'(QUEUE_DEPTH));

  // ARRIVAL ORDER
  // Each whole codeword is read from its own base, oldest first.
  int base_queue[$];
  bit clean_queue[$];
  int expect_base;
  bit expect_clean;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_queue.delete();
      clean_queue.delete();
    end else if (cfg_lane_rst) begin
      base_queue.delete();
      clean_queue.delete();
    end else begin
      if (beat_take && beat_last) base_queue.push_back(int'(wr_commit));
      if (syn_done) clean_queue.push_back(syn_zero);
      if (rd_start && base_queue.size() > 0) base_queue.pop_front();
      if (rd_start && clean_queue.size() > 0) clean_queue.pop_front();
    end
  end

  assign expect_base  = (base_queue.size() > 0) ? base_queue[0] : -1;
  assign expect_clean = (clean_queue.size() > 0) ? clean_queue[0] : syn_zero;

  a_order_base :
  assert property (@(posedge clk) disable iff (!rst_n || cfg_lane_rst)
      rd_start |-> int'(rd_ptr) == expect_base);

  a_order_clean :
  assert property (@(posedge clk) disable iff (!rst_n || cfg_lane_rst)
      rd_start |-> start_clean == expect_clean);

  // OUTPUT FRAMING
  a_beats_together :
  assert property (@(posedge clk) disable iff (!rst_n || cfg_lane_rst)
      dec_valid && !dec_last |=> dec_valid && !dec_first || cfg_lane_rst);

  a_first_after_last :
  assert property (@(posedge clk) disable iff (!rst_n || cfg_lane_rst)
      dec_valid && dec_last |=> !dec_valid || dec_first);

  a_quiet_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_lane_rst |=> !dec_valid);

endmodule

bind gfl_rs_dec gfl_rs_dec_checker u_chk (
    .roots_active (u_roots.scan_active),
    .ribm_busy    (u_ribm.busy),
    .forney_active(u_forney.scan_active),
    .forney_step  (u_forney.scan_step),
    .*
);
