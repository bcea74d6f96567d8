// Assertions for the lane aligner
module gfl_align_checker (
    input logic clk,
    input logic rst_n,
    input logic [7:0] offset,
    input logic al_valid,
    input logic al_start,
    input logic al_locked,
    input logic al_ev_lock_loss,
    input logic dec_cw_done,
    input logic al_cw_stale,
    input logic [2:0] inflight,
    input logic [2:0] stale_cnt,
    input logic cfg_lane_rst,
    input logic dec_cw_uncorr,
    input logic [11:0] dec_cw_count,
    input logic al_cw_kept
);

  localparam int CW_BEATS = 34;
  localparam logic [7:0] OFFSETS = 8'd160;

  a_valid_locked :
  assert property (@(posedge clk) disable iff (!rst_n) al_valid |-> al_locked);

  a_start_valid :
  assert property (@(posedge clk) disable iff (!rst_n) al_start |-> al_valid);

  a_loss_from_lock :
  assert property (@(posedge clk) disable iff (!rst_n) al_ev_lock_loss |-> !al_locked);

  a_loss_once :
  assert property (@(posedge clk) disable iff (!rst_n) al_ev_lock_loss |=> !al_ev_lock_loss);

  a_offset_range :
  assert property (@(posedge clk) disable iff (!rst_n) offset < OFFSETS);

  // CODEWORD FRAMING
  // Between two starts of one lock there are exactly 34 valid beats.
  logic seen_start;
  int unsigned beats;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_start <= 1'b0;
      beats <= 0;
    end else if (!al_locked) begin
      seen_start <= 1'b0;
      beats <= 0;
    end else if (al_valid) begin
      seen_start <= 1'b1;
      beats <= al_start ? 1 : beats + 1;
    end
  end

  a_start_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      al_valid && al_start && seen_start |-> beats == CW_BEATS);

  a_beat_in_codeword :
  assert property (@(posedge clk) disable iff (!rst_n)
      al_valid && !al_start |-> seen_start && beats < CW_BEATS);

  // CODEWORDS IN THE DECODER
  // The decoder queues four whole codewords, with one more leaving and one
  // in its syndrome stage, and returns a verdict only for a codeword it was
  // given in full.
  a_inflight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) inflight <= 3'd6);

  a_verdict_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) dec_cw_done |-> inflight != 3'd0);

  a_stale_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) stale_cnt <= inflight);

  a_stale_flag :
  assert property (@(posedge clk) disable iff (!rst_n) al_cw_stale == (stale_cnt != 3'd0));

  a_stale_after_loss :
  assert property (@(posedge clk) disable iff (!rst_n) al_cw_stale |-> !al_locked || $past(
      al_cw_stale
  ));

  // COUNT RULE
  // A correctable verdict of the current lock keeps the rule when it is the
  // first after lock or carries the expected count. Any verdict moves the
  // expected count on.
  logic have_count;
  logic [11:0] expected_count;
  wire verdict = dec_cw_done && !al_cw_stale;
  wire correctable = verdict && !dec_cw_uncorr;
  wire keeps = al_locked && correctable && (!have_count || dec_cw_count == expected_count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have_count <= 1'b0;
      expected_count <= '0;
    end else if (cfg_lane_rst || !al_locked) begin
      have_count <= 1'b0;
    end else if (keeps) begin
      have_count <= 1'b1;
      expected_count <= dec_cw_count + 1'b1;
    end else if (correctable) begin
      have_count <= 1'b0;
    end else if (verdict) begin
      expected_count <= expected_count + 1'b1;
    end
  end

  a_kept :
  assert property (@(posedge clk) disable iff (!rst_n || cfg_lane_rst)
      ##1 !$past(cfg_lane_rst) |-> al_cw_kept == $past(keeps))
  else $error("kept flag %b, count rule gives %b", al_cw_kept, $past(keeps));

  a_count_break_unlocks :
  assert property (@(posedge clk) disable iff (!rst_n)
      al_locked && correctable && have_count && dec_cw_count != expected_count |=> !al_locked)
  else $error("codeword count %0d where %0d was expected, lane still locked", $past(dec_cw_count),
               $past(expected_count));

endmodule

bind gfl_align gfl_align_checker u_chk (.*);
