// Assertions for the RX lane health bits
module gfl_rx_health_checker #(
    parameter int NUM_LANES = 8,
    parameter int WINDOW_W = 12,
    parameter int UNCORR_W = 8,
    parameter int CORR_W = 16,
    parameter int CLEAN_W = 4,
    parameter int CORR_COUNT_W = 4,
    parameter int LANE_W = 3,
    parameter int FIELD_W = 20,
    parameter int MASK_W = 8,
    parameter int LAST_W = 13
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_LANES-1:0] cfg_lane_rst,
    input logic [WINDOW_W-1:0] cfg_health_window,
    input logic [UNCORR_W-1:0] cfg_health_uncorr,
    input logic [CORR_W-1:0] cfg_health_corr,
    input logic [CLEAN_W-1:0] cfg_health_clean,
    input logic [NUM_LANES-1:0] al_locked,
    input logic [NUM_LANES-1:0] al_ev_lock_loss,
    input logic [NUM_LANES-1:0] al_cw_stale,
    input logic [NUM_LANES-1:0] al_cw_kept,
    input logic [NUM_LANES-1:0] dec_valid,
    input logic [NUM_LANES-1:0] dec_last,
    input logic [NUM_LANES-1:0] dec_uncorr,
    input logic [NUM_LANES*CORR_COUNT_W-1:0] dec_corr_count,
    input logic [NUM_LANES*FIELD_W-1:0] dec_lane_field,
    input logic [NUM_LANES-1:0] health_q,
    input logic [NUM_LANES-1:0] ex_lane_healthy,
    input logic [NUM_LANES-1:0] id_valid_q,
    input logic [NUM_LANES*LANE_W-1:0] ex_lane_id,
    input logic [MASK_W-1:0] ex_local_locked,
    input logic [MASK_W-1:0] ex_local_healthy,
    input logic [MASK_W*LAST_W-1:0] ex_local_last
);

  // WINDOW MODEL
  // Codewords that leave the decoder while the lane is unlocked, or that the
  // aligner flags as passed before the last loss of lock, count in no window.
  int codewords[NUM_LANES];
  int corrected[NUM_LANES];
  int uncorrectable[NUM_LANES];
  int run[NUM_LANES];
  logic [NUM_LANES-1:0] bad;
  logic [NUM_LANES-1:0] expected;

  logic [NUM_LANES-1:0] done;
  logic [NUM_LANES-1:0] turns_bad;
  logic [NUM_LANES-1:0] window_end;
  logic [NUM_LANES-1:0] run_complete;

  int window_length;
  int clean_needed;

  always_comb begin
    window_length = (cfg_health_window == '0) ? 1 : int'(cfg_health_window);
    clean_needed  = (cfg_health_clean == '0) ? 1 : int'(cfg_health_clean);
    for (int l = 0; l < NUM_LANES; l++) begin
      done[l] = dec_valid[l] && dec_last[l] && !al_cw_stale[l] && al_locked[l] && !cfg_lane_rst[l];
      turns_bad[l] = done[l] && (corrected[l] + int'(dec_corr_count[l*CORR_COUNT_W+:CORR_COUNT_W]) > int'(cfg_health_corr) ||
                                 uncorrectable[l] + int'(dec_uncorr[l]) > int'(cfg_health_uncorr));
      window_end[l] = done[l] && codewords[l] + 1 >= window_length;
      run_complete[l] = window_end[l] && !bad[l] && !turns_bad[l] && run[l] + 1 >= clean_needed;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    for (int l = 0; l < NUM_LANES; l++) begin
      if (!rst_n || cfg_lane_rst[l] || !al_locked[l]) begin
        codewords[l] <= 0;
        corrected[l] <= 0;
        uncorrectable[l] <= 0;
        bad[l] <= 1'b0;
        if (!rst_n) begin
          run[l] <= 0;
          expected[l] <= 1'b1;
        end else if (cfg_lane_rst[l] || al_ev_lock_loss[l]) begin
          run[l] <= 0;
          expected[l] <= 1'b0;
        end
      end else if (done[l]) begin
        if (window_end[l]) begin
          codewords[l] <= 0;
          corrected[l] <= 0;
          uncorrectable[l] <= 0;
          bad[l] <= 1'b0;
        end else begin
          codewords[l] <= codewords[l] + 1;
          corrected[l] <= corrected[l] + int'(dec_corr_count[l*CORR_COUNT_W+:CORR_COUNT_W]);
          uncorrectable[l] <= uncorrectable[l] + int'(dec_uncorr[l]);
          bad[l] <= bad[l] || turns_bad[l];
        end
        if (bad[l] || turns_bad[l]) begin
          run[l] <= 0;
          expected[l] <= 1'b0;
        end else if (window_end[l]) begin
          run[l] <= run[l] + 1;
          if (run_complete[l]) expected[l] <= 1'b1;
        end
      end
    end
  end

  logic [NUM_LANES-1:0] id_load;
  logic [NUM_LANES-1:0][LANE_W-1:0] lane_id;
  logic [NUM_LANES-1:0][LANE_W-1:0] field_id;

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      lane_id[l]  = ex_lane_id[l*LANE_W+:LANE_W];
      field_id[l] = dec_lane_field[l*FIELD_W+:LANE_W];
      id_load[l]  = dec_valid[l] && dec_last[l] && !al_cw_stale[l] && !dec_uncorr[l] && al_locked[l] &&
                    !id_valid_q[l];
    end
  end

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    a_health_model :
    assert property (@(posedge clk) disable iff (!rst_n) health_q[l] == expected[l])
    else
      $error(
          "lane %0d health bit %0d where the window rules give %0d", l, health_q[l], expected[l]
      );

    // HEALTH BIT EDGES
    a_fall_bad_codeword :
    assert property (@(posedge clk) disable iff (!rst_n) turns_bad[l] |=> !health_q[l])
    else $error("lane %0d health bit still set after the codeword that made its window bad", l);

    a_fall_lock_loss :
    assert property (@(posedge clk) disable iff (!rst_n) al_ev_lock_loss[l] && !cfg_lane_rst[l] |=> !health_q[l])
    else $error("lane %0d health bit still set after a loss of lock", l);

    a_rise_run_end :
    assert property (@(posedge clk) disable iff (!rst_n) !health_q[l] ##1 health_q[l] |-> $past(
        run_complete[l]
    ))
    else $error("lane %0d health bit set away from the end of its clean run", l);

    a_lane_reset_clears :
    assert property (@(posedge clk) disable iff (!rst_n) cfg_lane_rst[l] |=> !health_q[l])
    else $error("lane %0d health bit set after a lane soft reset", l);

    // HEALTHY LANE
    a_healthy_locked :
    assert property (@(posedge clk) disable iff (!rst_n) ##1 ex_lane_healthy[l] == $past(
        al_locked[l] && health_q[l]
    ))
    else $error("lane %0d healthy output differs from lock and health bit", l);

    // LANE ID
    // The ID is taken from the first correctable codeword after lock and held
    // while the lane stays locked, whatever later lane fields carry.
    a_id_load :
    assert property (@(posedge clk) disable iff (!rst_n)
        id_load[l] |=> id_valid_q[l] && lane_id[l] == $past(
        field_id[l]
    ))
    else $error("lane %0d ID not taken from its first correctable codeword after lock", l);

    a_id_valid_rise :
    assert property (@(posedge clk) disable iff (!rst_n) !id_valid_q[l] ##1 id_valid_q[l] |-> $past(
        id_load[l]
    ))
    else $error("lane %0d ID valid without a correctable codeword while locked", l);

    a_id_held :
    assert property (@(posedge clk) disable iff (!rst_n) id_valid_q[l] && !id_load[l] |=> $stable(
        lane_id[l]
    ))
    else $error("lane %0d ID changed while valid", l);

    a_id_unlocked :
    assert property (@(posedge clk) disable iff (!rst_n) !al_locked[l] |=> !id_valid_q[l])
    else $error("lane %0d ID still valid after a loss of lock", l);
  end

  // MASKS BY FAR LANE ID
  a_healthy_mask_locked :
  assert property (@(posedge clk) disable iff (!rst_n) (ex_local_healthy & ~ex_local_locked) == '0)
  else
    $error(
        "far lane ID healthy and not locked, masks %02h %02h", ex_local_healthy, ex_local_locked
    );

  // LAST COUNTS
  // A correctable verdict with a lane field other than zero gives its count
  // when the aligner finds it kept the count rule a cycle later. The count
  // of a far lane ID is that of the first lane in order that learnt the ID.
  localparam int COUNT_W = LAST_W - 1;

  logic [NUM_LANES-1:0] candidate;
  logic [COUNT_W-1:0] candidate_count[NUM_LANES];
  logic [NUM_LANES-1:0] last_valid;
  logic [COUNT_W-1:0] last_count[NUM_LANES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      candidate <= '0;
      last_valid <= '0;
      for (int l = 0; l < NUM_LANES; l++) begin
        candidate_count[l] <= '0;
        last_count[l] <= '0;
      end
    end else begin
      for (int l = 0; l < NUM_LANES; l++) begin
        candidate[l] <= dec_valid[l] && dec_last[l] && !al_cw_stale[l] && !dec_uncorr[l] &&
            dec_lane_field[l*FIELD_W+:FIELD_W] != '0;
        candidate_count[l] <= dec_lane_field[l*FIELD_W+8+:COUNT_W];
        if (cfg_lane_rst[l] || !al_locked[l]) begin
          last_valid[l] <= 1'b0;
        end else if (candidate[l] && al_cw_kept[l]) begin
          last_valid[l] <= 1'b1;
          last_count[l] <= candidate_count[l];
        end
      end
    end
  end

  logic [MASK_W*LAST_W-1:0] expected_last;

  always_comb begin
    expected_last = '0;
    for (int id = MASK_W - 1; id >= 0; id--) begin
      for (int l = NUM_LANES - 1; l >= 0; l--) begin
        if (id_valid_q[l] && lane_id[l] == LANE_W'(id)) begin
          expected_last[id*LAST_W+:LAST_W] = {last_valid[l], last_count[l]};
        end
      end
    end
  end

  a_last_counts :
  assert property (@(posedge clk) disable iff (!rst_n) ex_local_last == expected_last)
  else $error("last counts %026h where %026h", ex_local_last, expected_last);

  genvar id;
  generate
    for (id = 0; id < MASK_W; id++) begin : g_last
      a_last_valid_locked :
      assert property (@(posedge clk) disable iff (!rst_n)
          ex_local_last[id*LAST_W+LAST_W-1] |-> ex_local_locked[id])
      else $error("far lane ID %0d last count valid while not in the locked mask", id);
    end
  endgenerate

endmodule

bind gfl_rx_health gfl_rx_health_checker #(
    .NUM_LANES(NUM_LANES),
    .WINDOW_W(GFL_HEALTH_WINDOW_W),
    .UNCORR_W(GFL_HEALTH_UNCORR_W),
    .CORR_W(GFL_HEALTH_CORR_W),
    .CLEAN_W(GFL_HEALTH_CLEAN_W),
    .CORR_COUNT_W(GFL_CORR_COUNT_W),
    .LANE_W(GFL_LANE_W),
    .FIELD_W(GFL_LF_W),
    .MASK_W(GFL_STATUS_MASK_W),
    .LAST_W(GFL_STATUS_LAST_W)
) u_chk (.*);
