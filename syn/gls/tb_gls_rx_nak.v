// Gate-level reset check of gfl_rx_nak, run on the RTL and on the routed netlist
`timescale 1ns / 10ps

module tb_gls_rx_nak;

  `include "gfl_defs.vh"

  localparam integer RUN_CYCLES = 600;
  localparam integer SPAN_LIMIT = 1000;  // numbers sent ahead of E

  `include "syn/gls/gls_random_run.vh"
  `include "syn/gls/gls_signature.vh"

  // INPUTS
  reg lc_flush;
  reg [GFL_TIMER_W-1:0] cfg_nak_period;
  reg [GFL_SEQ_W-1:0] rs_expected;
  reg [GFL_WINDOW_MAX-1:0] rs_entered;
  reg [GFL_WINDOW_MAX-1:0] lost;
  reg [GFL_WINDOW_MAX-1:0] passed;
  reg sp_nak_req_ready;

  // OUTPUTS
  wire ex_nak_req_valid;
  wire [GFL_SEQ_W-1:0] ex_nak_req_base;
  wire [GFL_NAK_MAP_W-1:0] ex_nak_req_map;

  gfl_rx_nak u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .lc_flush        (lc_flush),
      .cfg_nak_period  (cfg_nak_period),
      .rs_expected     (rs_expected),
      .rs_entered      (rs_entered),
      .lost            (lost),
      .passed          (passed),
      .ex_nak_req_valid(ex_nak_req_valid),
      .sp_nak_req_ready(sp_nak_req_ready),
      .ex_nak_req_base (ex_nak_req_base),
      .ex_nak_req_map  (ex_nak_req_map)
  );

  integer requests;
  reg accepted;  // request taken at the coming edge

  // ex_nak_req_base and ex_nak_req_map are data, checked only with ex_nak_req_valid
  task check_known;
    input [8*48-1:0] what;
    begin
      if (ex_nak_req_valid !== 1'b0 && ex_nak_req_valid !== 1'b1) begin
        $display("TEST FAILED: ex_nak_req_valid unknown %0s at cycle %0d", what, cycle);
        errors = errors + 1;
      end else if (ex_nak_req_valid && (^{ex_nak_req_base, ex_nak_req_map} === 1'bx)) begin
        $display("TEST FAILED: request unknown with ex_nak_req_valid at cycle %0d", cycle);
        errors = errors + 1;
      end
      fold_signature({
                     {(SIGNATURE_IN_W - GFL_SEQ_W - GFL_NAK_MAP_W - 1) {1'b0}},
                     ex_nak_req_valid,
                     (ex_nak_req_valid === 1'b1) ? {ex_nak_req_base, ex_nak_req_map} :
            {(GFL_SEQ_W + GFL_NAK_MAP_W) {1'b0}}
                     });
      accepted = ex_nak_req_valid === 1'b1 && sp_nak_req_ready;
      requests = requests + (accepted ? 1 : 0);
    end
  endtask

  // The same sender as for the loss unit: numbers go missing, the oldest
  // comes back now and then, and E moves over entered numbers. A missing
  // number is in the lost set until it is entered or passed. A flush starts
  // the numbers again from 0.
  reg [GFL_SEQ_W-1:0] sent_next;
  reg [GFL_SEQ_W-1:0] span;
  reg [GFL_WIN_IDX_W-1:0] index;
  integer count;

  task drive_inputs;
    begin
      lc_flush = ({$random(seed)} % 250) == 0 || (lc_flush && ({$random(seed)} % 2) == 0);
      sp_nak_req_ready = ({$random(seed)} % 3) != 0;
      passed = {GFL_WINDOW_MAX{1'b0}};
      if (lc_flush) begin
        rs_expected = {GFL_SEQ_W{1'b0}};
        sent_next = {GFL_SEQ_W{1'b0}};
        rs_entered = {GFL_WINDOW_MAX{1'b0}};
        lost = {GFL_WINDOW_MAX{1'b0}};
      end

      for (count = 0; count < 2; count = count + 1) begin
        index = rs_expected[GFL_WIN_IDX_W-1:0];
        if (rs_entered[index] && rs_expected != sent_next && ({$random(seed)} % 4) != 0) begin
          rs_entered[index] = 1'b0;
          lost[index] = 1'b0;
          passed[index] = 1'b1;
          rs_expected = rs_expected + 1'b1;
        end
      end
      index = rs_expected[GFL_WIN_IDX_W-1:0];
      if (!rs_entered[index] && rs_expected != sent_next && ({$random(seed)} % 8) == 0) begin
        rs_entered[index] = 1'b1;
        lost[index] = 1'b0;
      end

      for (count = 0; count < 2; count = count + 1) begin
        span = sent_next - rs_expected;
        if (span < SPAN_LIMIT && ({$random(seed)} % 3) != 0) begin
          index = sent_next[GFL_WIN_IDX_W-1:0];
          rs_entered[index] = ({$random(seed)} % 8) != 0;
          lost[index] = !rs_entered[index];
          sent_next = sent_next + 1'b1;
        end
      end
    end
  endtask

  // STIMULUS
  initial begin
    start_bench;
    signature = 32'd0;
    requests = 0;
    accepted = 1'b0;
    sent_next = {GFL_SEQ_W{1'b0}};

    lc_flush = 1'b0;
    cfg_nak_period = 20'd24;
    rs_expected = {GFL_SEQ_W{1'b0}};
    rs_entered = {GFL_WINDOW_MAX{1'b0}};
    lost = {GFL_WINDOW_MAX{1'b0}};
    passed = {GFL_WINDOW_MAX{1'b0}};
    sp_nak_req_ready = 1'b0;

    reset_unit;

    run_random;

    if (requests == 0) begin
      $display("TEST FAILED: no NAK request was accepted");
      errors = errors + 1;
    end
    if (errors == 0) begin
      $display("TEST PASSED: gfl_rx_nak, %0d cycles, %0d requests, signature %h", cycle, requests,
               signature);
    end
    $finish;
  end

endmodule
