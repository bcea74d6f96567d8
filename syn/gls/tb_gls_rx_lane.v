// Gate-level reset check of gfl_rx_lane, run on the RTL and on the routed netlist
`timescale 1ns / 10ps

module tb_gls_rx_lane;

  `include "gfl_defs.vh"

  localparam integer SLOT_W = 3;
  localparam integer RUN_CYCLES = 600;

  `include "syn/gls/gls_random_run.vh"
  `include "syn/gls/gls_signature.vh"

  // INPUTS
  reg cfg_lane_rst;
  reg dec_valid;
  reg [GFL_BEAT_W-1:0] dec_data;
  reg dec_first;
  reg dec_last;
  reg dec_uncorr;
  reg pop;

  // OUTPUTS
  wire head_valid;
  wire [GFL_FLIT_W-1:0] head_flit;
  wire [SLOT_W-1:0] head_slot;

  gfl_rx_lane u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_lane_rst(cfg_lane_rst),
      .dec_valid   (dec_valid),
      .dec_data    (dec_data),
      .dec_first   (dec_first),
      .dec_last    (dec_last),
      .dec_uncorr  (dec_uncorr),
      .pop         (pop),
      .head_valid  (head_valid),
      .head_flit   (head_flit),
      .head_slot   (head_slot)
  );

  integer pops;

  // head_flit and head_slot are data, checked only with head_valid
  task check_known;
    input [8*48-1:0] what;
    begin
      if (head_valid !== 1'b0 && head_valid !== 1'b1) begin
        $display("TEST FAILED: head_valid unknown %0s at cycle %0d", what, cycle);
        errors = errors + 1;
      end else if (head_valid && (^{head_flit, head_slot} === 1'bx)) begin
        $display("TEST FAILED: head unknown with head_valid at cycle %0d", cycle);
        errors = errors + 1;
      end
      fold_signature({
                     {(SIGNATURE_IN_W - GFL_FLIT_W - SLOT_W - 1) {1'b0}},
                     head_valid,
                     (head_valid === 1'b1) ? {head_flit, head_slot} : {(GFL_FLIT_W + SLOT_W) {1'b0}}
                     });
      pops = pops + ((head_valid === 1'b1 && pop) ? 1 : 0);
    end
  endtask

  // Codewords of 34 consecutive beats with gaps between them. Some are
  // uncorrectable, some all zero as from a cut TX lane, and a lane soft
  // reset now and then cuts one short.
  integer beat;
  integer gap;
  integer word;
  reg uncorr_word;
  reg zero_word;

  task drive_inputs;
    begin
      cfg_lane_rst = ({$random(seed)} % 250) == 0;
      pop = ({$random(seed)} % 3) != 0;

      dec_valid = 1'b0;
      dec_first = 1'b0;
      dec_last = 1'b0;
      if (beat < GFL_CW_BEATS) begin
        dec_valid = 1'b1;
        dec_first = beat == 0;
        dec_last = beat == GFL_CW_BEATS - 1;
        beat = beat + 1;
      end else if (gap > 0) begin
        gap = gap - 1;
      end else begin
        beat = 0;
        gap = {$random(seed)} % 12;
        uncorr_word = ({$random(seed)} % 5) == 0;
        zero_word = ({$random(seed)} % 6) == 0;
      end
      dec_uncorr = uncorr_word;
      for (word = 0; word < GFL_BEAT_W / 32; word = word + 1) begin
        dec_data[word*32+:32] = zero_word ? 32'd0 : $random(seed);
      end
    end
  endtask

  // STIMULUS
  initial begin
    start_bench;
    signature = 32'd0;
    pops = 0;
    beat = GFL_CW_BEATS;
    gap = 20;
    uncorr_word = 1'b0;
    zero_word = 1'b0;

    cfg_lane_rst = 1'b0;
    dec_valid = 1'b0;
    dec_data = {GFL_BEAT_W{1'b0}};
    dec_first = 1'b0;
    dec_last = 1'b0;
    dec_uncorr = 1'b0;
    pop = 1'b0;

    reset_unit;

    run_random;

    if (pops == 0) begin
      $display("TEST FAILED: no flit left the queue");
      errors = errors + 1;
    end
    if (errors == 0) begin
      $display("TEST PASSED: gfl_rx_lane, %0d cycles, %0d flits, signature %h", cycle, pops,
               signature);
    end
    $finish;
  end

endmodule
