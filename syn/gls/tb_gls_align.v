// Gate-level reset check of gfl_align, run on the RTL and on the routed netlist
`timescale 1ns / 10ps

module tb_gls_align;

  `include "gfl_defs.vh"

  localparam integer RUN_CYCLES = 400;

  `include "syn/gls/gls_random_run.vh"

  // INPUTS
  reg cfg_lane_rst;
  reg [11:0] cfg_marker_ivl;
  reg [3:0] cfg_lock_good;
  reg [3:0] cfg_loss_bad;
  reg [7:0] cfg_loss_uncorr;
  reg [GFL_TIMER_W-1:0] cfg_nobeat_timeout;
  reg pma_rx_valid;
  reg [GFL_BEAT_W-1:0] pma_rx_data;
  reg dec_cw_done;
  reg dec_cw_uncorr;
  reg [GFL_LF_COUNT_W-1:0] dec_cw_count;

  // OUTPUTS
  wire al_valid;
  wire al_start;
  wire [GFL_BEAT_W-1:0] al_data;
  wire al_locked;
  wire al_ev_lock_loss;
  wire al_cw_stale;
  wire al_cw_kept;

  gfl_align u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_lane_rst      (cfg_lane_rst),
      .cfg_marker_ivl    (cfg_marker_ivl),
      .cfg_lock_good     (cfg_lock_good),
      .cfg_loss_bad      (cfg_loss_bad),
      .cfg_loss_uncorr   (cfg_loss_uncorr),
      .cfg_nobeat_timeout(cfg_nobeat_timeout),
      .pma_rx_valid      (pma_rx_valid),
      .pma_rx_data       (pma_rx_data),
      .dec_cw_done       (dec_cw_done),
      .dec_cw_uncorr     (dec_cw_uncorr),
      .dec_cw_count      (dec_cw_count),
      .al_valid          (al_valid),
      .al_start          (al_start),
      .al_data           (al_data),
      .al_locked         (al_locked),
      .al_ev_lock_loss   (al_ev_lock_loss),
      .al_cw_stale       (al_cw_stale),
      .al_cw_kept        (al_cw_kept)
  );

  // Control outputs only, because al_data is undefined while al_valid is low
  wire [5:0] control_all = {al_valid, al_start, al_locked, al_ev_lock_loss, al_cw_stale, al_cw_kept};

  task check_known;
    input [8*48-1:0] what;
    begin
      if (^control_all === 1'bx) begin
        $display("TEST FAILED: control output unknown %0s at cycle %0d (%b)", what, cycle,
                 control_all);
        errors = errors + 1;
      end
    end
  endtask

  // Random but known beats, with gaps and a lane reset now and then
  task drive_inputs;
    begin
      pma_rx_valid  = ({$random(seed)} % 8) != 0;
      pma_rx_data   = {$random(seed), $random(seed), $random(seed), $random(seed), $random(seed)};
      dec_cw_done   = ({$random(seed)} % 8) == 0;
      dec_cw_uncorr = $random(seed);
      dec_cw_count  = $random(seed);
      cfg_lane_rst  = ({$random(seed)} % 97) == 0;
    end
  endtask

  // STIMULUS
  // Inputs are always known, so every control output must be known from reset on
  initial begin
    start_bench;

    cfg_lane_rst = 1'b0;
    cfg_marker_ivl = 12'd16;
    cfg_lock_good = 4'd2;
    cfg_loss_bad = 4'd2;
    cfg_loss_uncorr = 8'd4;
    cfg_nobeat_timeout = 20'd64;
    pma_rx_valid = 1'b0;
    pma_rx_data = {GFL_BEAT_W{1'b0}};
    dec_cw_done = 1'b0;
    dec_cw_uncorr = 1'b0;
    dec_cw_count = {GFL_LF_COUNT_W{1'b0}};

    reset_unit;

    run_random;

    if (errors == 0) begin
      $display("TEST PASSED: gfl_align, %0d cycles", cycle);
    end
    $finish;
  end

endmodule
