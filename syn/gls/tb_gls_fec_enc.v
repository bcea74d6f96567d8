// Gate-level reset check of gfl_fec_enc, run on the RTL and on the routed netlist
`timescale 1ns / 10ps

module tb_gls_fec_enc;

  `include "gfl_defs.vh"

  localparam integer WARMUP_CYCLES = 64;  // the beat buffer is filled well before this
  localparam integer RUN_CYCLES = 600;

  `include "syn/gls/gls_random_run.vh"
  `include "syn/gls/gls_signature.vh"

  // INPUTS
  reg cfg_lane_rst;
  reg cfg_lane_tx_en;
  reg [11:0] cfg_marker_ivl;
  reg sp_slot_valid;
  reg [GFL_FLIT_W-1:0] sp_slot_flit;
  reg pma_tx_strobe;

  // OUTPUTS
  wire enc_slot_req;
  wire [GFL_BEAT_W-1:0] pma_tx_data;
  wire [GFL_LF_COUNT_W-1:0] enc_next_count;

  gfl_fec_enc u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_lane_rst  (cfg_lane_rst),
      .cfg_lane_tx_en(cfg_lane_tx_en),
      .cfg_marker_ivl(cfg_marker_ivl),
      .enc_slot_req  (enc_slot_req),
      .sp_slot_valid (sp_slot_valid),
      .sp_slot_flit  (sp_slot_flit),
      .pma_tx_strobe (pma_tx_strobe),
      .pma_tx_data   (pma_tx_data),
      .enc_next_count(enc_next_count)
  );

  integer word;
  integer req_count;

  // The beat is data, checked where the PMA takes it once the lane runs
  task check_known;
    input [8*48-1:0] what;
    begin
      if (enc_slot_req === 1'bx || enc_slot_req === 1'bz) begin
        $display("TEST FAILED: enc_slot_req unknown %0s at cycle %0d", what, cycle);
        errors = errors + 1;
      end
      if (^enc_next_count === 1'bx) begin
        $display("TEST FAILED: enc_next_count unknown %0s at cycle %0d", what, cycle);
        errors = errors + 1;
      end
      if (step >= WARMUP_CYCLES && pma_tx_strobe && (^pma_tx_data === 1'bx)) begin
        $display("TEST FAILED: pma_tx_data unknown at a strobe at cycle %0d", cycle);
        errors = errors + 1;
      end
      fold_signature({{(SIGNATURE_IN_W - 1 - GFL_LF_COUNT_W - GFL_BEAT_W) {1'b0}}, enc_slot_req,
                      enc_next_count, (step >= WARMUP_CYCLES && pma_tx_strobe) ? pma_tx_data :
                      {GFL_BEAT_W{1'b0}}});
      if (enc_slot_req === 1'b1) begin
        req_count = req_count + 1;
      end
    end
  endtask

  // Random flits in some slots, a strobe in most cycles, a lane reset now and then
  task drive_inputs;
    begin
      sp_slot_valid = $random(seed);
      for (word = 0; word < GFL_FLIT_W / 32; word = word + 1) begin
        sp_slot_flit[word*32+:32] = $random(seed);
      end
      pma_tx_strobe = ({$random(seed)} % 8) != 0;
      cfg_lane_rst = ({$random(seed)} % 97) == 0;
    end
  endtask

  // STIMULUS
  // Inputs are always known, so enc_slot_req and enc_next_count must be known from reset on
  initial begin
    start_bench;
    signature = 32'd0;
    req_count = 0;

    cfg_lane_rst = 1'b0;
    cfg_lane_tx_en = 1'b1;
    cfg_marker_ivl = 12'd4;
    sp_slot_valid = 1'b0;
    sp_slot_flit = {GFL_FLIT_W{1'b0}};
    pma_tx_strobe = 1'b0;

    reset_unit;

    run_random;

    if (req_count == 0) begin
      $display("TEST FAILED: no slot requested");
      errors = errors + 1;
    end
    if (errors == 0) begin
      $display("TEST PASSED: gfl_fec_enc, %0d cycles, %0d slot requests, signature %h", cycle,
               req_count, signature);
    end
    $finish;
  end

endmodule
