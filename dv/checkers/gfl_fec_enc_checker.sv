// Assertions for the lane framer and encoder
module gfl_fec_enc_checker (
    input logic clk,
    input logic rst_n,
    input logic running,
    input logic enc_slot_req,
    input logic arrival,
    input logic issue,
    input logic new_flit,
    input logic s1_valid,
    input logic pop,
    input logic [1:0] buf_count,
    input logic pma_tx_strobe,
    input logic [159:0] pma_tx_data,
    input logic at_lane_field,
    input logic [11:0] enc_next_count
);

  localparam int MIN_REQ_GAP = 6;

  // REQUEST SPACING
  // The count restarts while the lane is stopped, because the first request
  // of the new stream can follow the last one of the old stream by fewer
  // than MIN_REQ_GAP cycles. The stop clears the lane queue in between.
  int unsigned since_req;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_req <= MIN_REQ_GAP;
    end else if (!running) begin
      since_req <= MIN_REQ_GAP;
    end else if (enc_slot_req) begin
      since_req <= 1;
    end else if (since_req < MIN_REQ_GAP) begin
      since_req <= since_req + 1;
    end
  end

  a_req_gap :
  assert property (@(posedge clk) disable iff (!rst_n) enc_slot_req |-> since_req >= MIN_REQ_GAP);

  // CODEWORD COUNT
  // The count runs on across a stop and steps only with a lane field built
  a_count_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
      ##1 enc_next_count == $past(enc_next_count) + 12'($past(issue && at_lane_field)));

  a_count_held_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) !running |=> $stable(enc_next_count));

  a_req_running :
  assert property (@(posedge clk) disable iff (!rst_n) !running |=> !enc_slot_req);

  // FLIT BEFORE ITS FIRST BEAT
  logic flit_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flit_ready <= 1'b0;
    end else if (!running) begin
      flit_ready <= 1'b0;
    end else if (arrival) begin
      flit_ready <= 1'b1;
    end else if (issue && new_flit) begin
      flit_ready <= 1'b0;
    end
  end

  a_flit_ready :
  assert property (@(posedge clk) disable iff (!rst_n) issue && new_flit |-> flit_ready);

  a_flit_not_overwritten :
  assert property (@(posedge clk) disable iff (!rst_n) running && arrival |-> !flit_ready);

  // ONE BEAT PER STROBE
  logic streaming;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      streaming <= 1'b0;
    end else if (!running) begin
      streaming <= 1'b0;
    end else if (s1_valid) begin
      streaming <= 1'b1;
    end
  end

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      running && streaming && pma_tx_strobe |-> buf_count != 2'd0);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) s1_valid && !pop |-> buf_count < 2'd2);

  a_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !running |=> pma_tx_data == '0);

endmodule

bind gfl_fec_enc gfl_fec_enc_checker u_chk (.*);
