// Gate-level reset check of gfl_rx_health, run on the RTL and on the routed netlist
`timescale 1ns / 10ps

module tb_gls_rx_health;

  `include "gfl_defs.vh"

  localparam integer NUM_LANES = 8;
  localparam integer RUN_CYCLES = 600;

  `include "syn/gls/gls_random_run.vh"
  `include "syn/gls/gls_signature.vh"

  // INPUTS
  reg [NUM_LANES-1:0] cfg_lane_rst;
  reg [GFL_HEALTH_WINDOW_W-1:0] cfg_health_window;
  reg [GFL_HEALTH_UNCORR_W-1:0] cfg_health_uncorr;
  reg [GFL_HEALTH_CORR_W-1:0] cfg_health_corr;
  reg [GFL_HEALTH_CLEAN_W-1:0] cfg_health_clean;
  reg [NUM_LANES-1:0] al_locked;
  reg [NUM_LANES-1:0] al_ev_lock_loss;
  reg [NUM_LANES-1:0] al_cw_stale;
  reg [NUM_LANES-1:0] al_cw_kept;
  reg [NUM_LANES-1:0] dec_valid;
  reg [NUM_LANES-1:0] dec_last;
  reg [NUM_LANES-1:0] dec_uncorr;
  reg [NUM_LANES*GFL_CORR_COUNT_W-1:0] dec_corr_count;
  reg [NUM_LANES*GFL_LF_W-1:0] dec_lane_field;

  // OUTPUTS
  wire [NUM_LANES-1:0] ex_lane_healthy;
  wire [NUM_LANES*GFL_LANE_W-1:0] ex_lane_id;
  wire [GFL_STATUS_MASK_W-1:0] ex_local_locked;
  wire [GFL_STATUS_MASK_W-1:0] ex_local_healthy;
  wire [GFL_STATUS_LASTS_W-1:0] ex_local_last;

  // The netlist is synthesized at the default of eight lanes and has no parameter
  gfl_rx_health u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_lane_rst     (cfg_lane_rst),
      .cfg_health_window(cfg_health_window),
      .cfg_health_uncorr(cfg_health_uncorr),
      .cfg_health_corr  (cfg_health_corr),
      .cfg_health_clean (cfg_health_clean),
      .al_locked        (al_locked),
      .al_ev_lock_loss  (al_ev_lock_loss),
      .al_cw_stale      (al_cw_stale),
      .al_cw_kept       (al_cw_kept),
      .dec_valid        (dec_valid),
      .dec_last         (dec_last),
      .dec_uncorr       (dec_uncorr),
      .dec_corr_count   (dec_corr_count),
      .dec_lane_field   (dec_lane_field),
      .ex_lane_healthy  (ex_lane_healthy),
      .ex_lane_id       (ex_lane_id),
      .ex_local_locked  (ex_local_locked),
      .ex_local_healthy (ex_local_healthy),
      .ex_local_last    (ex_local_last)
  );

  wire [NUM_LANES*(1+GFL_LANE_W)+2*GFL_STATUS_MASK_W+GFL_STATUS_LASTS_W-1:0] outputs_all = {
    ex_lane_healthy, ex_lane_id, ex_local_locked, ex_local_healthy, ex_local_last
  };

  task check_known;
    input [8*48-1:0] what;
    begin
      if (^outputs_all === 1'bx) begin
        $display("TEST FAILED: output unknown %0s at cycle %0d (%b)", what, cycle, outputs_all);
        errors = errors + 1;
      end
      fold_signature(outputs_all);
    end
  endtask

  // Lanes lock after a while and lose lock now and then, short windows so
  // that verdicts come often
  integer lane;
  reg [NUM_LANES-1:0] locked_next;

  task drive_inputs;
    begin
      for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin
        locked_next[lane] = step > 20 && (({$random(seed)} % 64) != 0 || !al_locked[lane]);
      end
      al_ev_lock_loss = al_locked & ~locked_next;
      al_locked = locked_next;
      al_cw_stale = ({$random(seed)} % 8) == 0 ? $random(seed) : {NUM_LANES{1'b0}};
      al_cw_kept = locked_next & (({$random(seed)} % 4) == 0 ? $random(seed) : {NUM_LANES{1'b1}});
      cfg_lane_rst = ({$random(seed)} % 53) == 0 ? $random(seed) : {NUM_LANES{1'b0}};
      dec_valid = $random(seed);
      dec_last = $random(seed);
      dec_uncorr = ({$random(seed)} % 4) == 0 ? $random(seed) : {NUM_LANES{1'b0}};
      dec_corr_count = {$random(seed), $random(seed)};
      dec_lane_field = {$random(seed), $random(seed), $random(seed), $random(seed), $random(seed)};
    end
  endtask

  // STIMULUS
  initial begin
    start_bench;
    signature = 32'd0;

    cfg_lane_rst = {NUM_LANES{1'b0}};
    cfg_health_window = 4;
    cfg_health_uncorr = 1;
    cfg_health_corr = 40;
    cfg_health_clean = 2;
    al_locked = {NUM_LANES{1'b0}};
    al_ev_lock_loss = {NUM_LANES{1'b0}};
    al_cw_stale = {NUM_LANES{1'b0}};
    al_cw_kept = {NUM_LANES{1'b0}};
    dec_valid = {NUM_LANES{1'b0}};
    dec_last = {NUM_LANES{1'b0}};
    dec_uncorr = {NUM_LANES{1'b0}};
    dec_corr_count = {NUM_LANES * GFL_CORR_COUNT_W{1'b0}};
    dec_lane_field = {NUM_LANES * GFL_LF_W{1'b0}};

    reset_unit;

    run_random;

    if (errors == 0) begin
      $display("TEST PASSED: gfl_rx_health, %0d cycles, signature %h", cycle, signature);
    end
    $finish;
  end

endmodule
