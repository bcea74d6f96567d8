// Gate-level reset check of gfl_rx_merge, run on the RTL and on the routed netlist
`timescale 1ns / 10ps

module tb_gls_rx_merge;

  `include "gfl_defs.vh"

  localparam integer NUM_LANES = 8;
  localparam integer SLOT_W = 3;
  localparam integer RUN_CYCLES = 600;

  `include "syn/gls/gls_random_run.vh"
  `include "syn/gls/gls_signature.vh"

  // INPUTS
  reg [NUM_LANES-1:0] head_valid;
  reg [NUM_LANES*GFL_FLIT_W-1:0] head_flit;
  reg [NUM_LANES*SLOT_W-1:0] head_slot;

  // OUTPUTS
  wire [NUM_LANES-1:0] pop;
  wire [1:0] s1_valid;
  wire [2*GFL_FLIT_W-1:0] s1_flit;
  wire [2*GFL_LANE_W-1:0] s1_lane;

  // The netlist is synthesized at the default of eight lanes and has no parameter
  gfl_rx_merge u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .head_valid(head_valid),
      .head_flit (head_flit),
      .head_slot (head_slot),
      .pop       (pop),
      .s1_valid  (s1_valid),
      .s1_flit   (s1_flit),
      .s1_lane   (s1_lane)
  );

  // s1_flit and s1_lane are data, each port checked only with its s1_valid bit
  reg [2*(GFL_FLIT_W+GFL_LANE_W)-1:0] ports_defined;
  reg [NUM_LANES-1:0] popped;
  integer port;
  integer pairs;
  integer flits;

  task check_known;
    input [8*48-1:0] what;
    begin
      ports_defined = {2 * (GFL_FLIT_W + GFL_LANE_W) {1'b0}};
      for (port = 0; port < 2; port = port + 1) begin
        if (s1_valid[port] === 1'b1) begin
          ports_defined[port*(GFL_FLIT_W+GFL_LANE_W)+:GFL_FLIT_W+GFL_LANE_W] = {
            s1_lane[port*GFL_LANE_W+:GFL_LANE_W], s1_flit[port*GFL_FLIT_W+:GFL_FLIT_W]
          };
        end
      end
      if (^{pop, s1_valid} === 1'bx) begin
        $display("TEST FAILED: output unknown %0s at cycle %0d (%b %b)", what, cycle, pop,
                 s1_valid);
        errors = errors + 1;
      end else if (^ports_defined === 1'bx) begin
        $display("TEST FAILED: port unknown with s1_valid at cycle %0d", cycle);
        errors = errors + 1;
      end
      fold_signature({
                     {(SIGNATURE_IN_W - 2 * (GFL_FLIT_W + GFL_LANE_W) - NUM_LANES - 2) {1'b0}},
                     pop,
                     s1_valid,
                     ports_defined
                     });
      popped = pop;
      flits  = flits + (s1_valid[0] === 1'b1 ? 1 : 0) + (s1_valid[1] === 1'b1 ? 1 : 0);
      pairs  = pairs + (s1_valid[1] === 1'b1 ? 1 : 0);
    end
  endtask

  // Each lane queue shows a head until it is popped, then maybe the next one.
  // Heads are DATA, NAK, INIT, STATUS or NULL in any slot of the codeword.
  integer lane;
  integer word;
  reg [GFL_FLIT_W-1:0] flit;
  reg [2:0] kind;

  task drive_inputs;
    begin
      for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin
        if (popped[lane] === 1'b1 || !head_valid[lane]) begin
          head_valid[lane] = ({$random(seed)} % 4) == 0;
          for (word = 0; word < GFL_FLIT_W / 32; word = word + 1) begin
            flit[word*32+:32] = $random(seed);
          end
          kind = {$random(seed)} % 6;
          flit[GFL_HDR_TYPE_LSB+:GFL_HDR_TYPE_W] = kind > 4 ? GFL_TYPE_DATA : kind;
          head_flit[lane*GFL_FLIT_W+:GFL_FLIT_W] = flit;
          head_slot[lane*SLOT_W+:SLOT_W] = {$random(seed)} % GFL_FLITS_PER_CW;
        end
      end
    end
  endtask

  // STIMULUS
  initial begin
    start_bench;
    signature = 32'd0;
    popped = {NUM_LANES{1'b0}};
    flits = 0;
    pairs = 0;

    head_valid = {NUM_LANES{1'b0}};
    head_flit = {NUM_LANES * GFL_FLIT_W{1'b0}};
    head_slot = {NUM_LANES * SLOT_W{1'b0}};

    reset_unit;

    run_random;

    if (pairs == 0) begin
      $display("TEST FAILED: %0d flits and no pair left the merge", flits);
      errors = errors + 1;
    end
    if (errors == 0) begin
      $display("TEST PASSED: gfl_rx_merge, %0d cycles, %0d flits, %0d pairs, signature %h", cycle,
               flits, pairs, signature);
    end
    $finish;
  end

endmodule
