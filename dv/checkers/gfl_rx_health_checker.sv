// Assertions for the RX lane health bits
module gfl_rx_health_checker #(
    parameter int NUM_LANES = 8
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [  NUM_LANES-1:0] cfg_lane_rst,
    input logic [           11:0] cfg_health_window,
    input logic [            7:0] cfg_health_uncorr,
    input logic [           15:0] cfg_health_corr,
    input logic [            3:0] cfg_health_clean,
    input logic [  NUM_LANES-1:0] al_locked,
    input logic [  NUM_LANES-1:0] al_ev_lock_loss,
    input logic [  NUM_LANES-1:0] dec_valid,
    input logic [  NUM_LANES-1:0] dec_last,
    input logic [  NUM_LANES-1:0] dec_uncorr,
    input logic [NUM_LANES*5-1:0] dec_corr_count,
    input logic [  NUM_LANES-1:0] health_q,
    input logic [  NUM_LANES-1:0] ex_lane_healthy
);

  // WINDOW MODEL
  // Codewords that leave the decoder while the lane is unlocked count in no
  // window, as in the unit.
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
    window_length = (cfg_health_window == 12'd0) ? 1 : int'(cfg_health_window);
    clean_needed  = (cfg_health_clean == 4'd0) ? 1 : int'(cfg_health_clean);
    for (int l = 0; l < NUM_LANES; l++) begin
      done[l] = dec_valid[l] && dec_last[l] && al_locked[l] && !cfg_lane_rst[l];
      turns_bad[l] = done[l] && (corrected[l] + int'(dec_corr_count[l*5+:5]) > int'(cfg_health_corr) ||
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
          corrected[l] <= corrected[l] + int'(dec_corr_count[l*5+:5]);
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
  end

endmodule

bind gfl_rx_health gfl_rx_health_checker #(.NUM_LANES(NUM_LANES)) u_chk (.*);
