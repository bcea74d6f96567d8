// Gate-level reset check of gfl_rx_loss, run on the RTL and on the routed netlist
`timescale 1ns / 10ps

module tb_gls_rx_loss;

  `include "gfl_defs.vh"

  localparam integer NUM_LANES = 8;
  localparam integer PORTS = 2;
  localparam integer RUN_CYCLES = 600;
  localparam integer SPAN_LIMIT = 1000;  // numbers sent ahead of E

  `include "syn/gls/gls_random_run.vh"
  `include "syn/gls/gls_signature.vh"

  // INPUTS
  reg lc_flush;
  reg lc_link_up;
  reg [NUM_LANES-1:0] al_locked;
  reg [PORTS-1:0] mark_valid;
  reg [PORTS*GFL_LANE_W-1:0] mark_lane;
  reg [PORTS*GFL_SEQ_W-1:0] mark_value;
  reg [GFL_SEQ_W-1:0] rs_expected;
  reg [GFL_WINDOW_MAX-1:0] rs_entered;

  // OUTPUTS
  wire [GFL_WINDOW_MAX-1:0] lost;
  wire [GFL_WINDOW_MAX-1:0] passed;
  wire [GFL_LOST_INC_W-1:0] ex_ev_lost;

  // The netlist is synthesized at the default of eight lanes and has no parameter
  gfl_rx_loss u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .lc_flush   (lc_flush),
      .lc_link_up (lc_link_up),
      .al_locked  (al_locked),
      .mark_valid (mark_valid),
      .mark_lane  (mark_lane),
      .mark_value (mark_value),
      .rs_expected(rs_expected),
      .rs_entered (rs_entered),
      .lost       (lost),
      .passed     (passed),
      .ex_ev_lost (ex_ev_lost)
  );

  wire [2*GFL_WINDOW_MAX+GFL_LOST_INC_W-1:0] outputs_all = {lost, passed, ex_ev_lost};

  integer lost_total;

  task check_known;
    input [8*48-1:0] what;
    begin
      if (^outputs_all === 1'bx) begin
        $display("TEST FAILED: output unknown %0s at cycle %0d", what, cycle);
        errors = errors + 1;
      end
      fold_signature({{(SIGNATURE_IN_W - 2 * GFL_WINDOW_MAX - GFL_LOST_INC_W) {1'b0}}, outputs_all
                     });
      lost_total = lost_total + ex_ev_lost;
    end
  endtask

  // A sender runs ahead of E and about one number in eight goes missing. The
  // oldest missing number is entered again now and then, as a replay, and E
  // moves over entered numbers only. Lanes carry marks just behind the
  // newest number sent. A flush starts the numbers again from 0.
  reg [GFL_SEQ_W-1:0] sent_next;
  reg [GFL_SEQ_W-1:0] span;
  integer count;
  integer port;

  task drive_inputs;
    begin
      lc_flush   = ({$random(seed)} % 250) == 0 || (lc_flush && ({$random(seed)} % 2) == 0);
      lc_link_up = step > 30 && !lc_flush;
      if (lc_flush) begin
        rs_expected = {GFL_SEQ_W{1'b0}};
        sent_next   = {GFL_SEQ_W{1'b0}};
        rs_entered  = {GFL_WINDOW_MAX{1'b0}};
      end
      for (port = 0; port < NUM_LANES; port = port + 1) begin
        al_locked[port] = step > 10 && (({$random(seed)} % 100) != 0 || !al_locked[port]);
      end

      // E moves over entered numbers, up to two a cycle
      for (count = 0; count < 2; count = count + 1) begin
        if (rs_entered[rs_expected[GFL_WIN_IDX_W-1:0]] && rs_expected != sent_next && ({$random(
                seed
            )} % 4) != 0) begin
          rs_entered[rs_expected[GFL_WIN_IDX_W-1:0]] = 1'b0;
          rs_expected = rs_expected + 1'b1;
        end
      end
      if (!rs_entered[rs_expected[GFL_WIN_IDX_W-1:0]] && rs_expected != sent_next && ({$random(
              seed
          )} % 6) == 0) begin
        rs_entered[rs_expected[GFL_WIN_IDX_W-1:0]] = 1'b1;
      end

      // New numbers
      for (count = 0; count < 2; count = count + 1) begin
        span = sent_next - rs_expected;
        if (span < SPAN_LIMIT && ({$random(seed)} % 3) != 0) begin
          rs_entered[sent_next[GFL_WIN_IDX_W-1:0]] = ({$random(seed)} % 8) != 0;
          sent_next = sent_next + 1'b1;
        end
      end

      for (port = 0; port < PORTS; port = port + 1) begin
        mark_valid[port] = ({$random(seed)} % 2) == 0;
        mark_lane[port*GFL_LANE_W+:GFL_LANE_W] = $random(seed);
        mark_value[port*GFL_SEQ_W+:GFL_SEQ_W] = sent_next - 1'b1 - ({$random(seed)} % 4);
      end
    end
  endtask

  // STIMULUS
  initial begin
    start_bench;
    signature = 32'd0;
    lost_total = 0;
    sent_next = {GFL_SEQ_W{1'b0}};

    lc_flush = 1'b0;
    lc_link_up = 1'b0;
    al_locked = {NUM_LANES{1'b0}};
    mark_valid = {PORTS{1'b0}};
    mark_lane = {PORTS * GFL_LANE_W{1'b0}};
    mark_value = {PORTS * GFL_SEQ_W{1'b0}};
    rs_expected = {GFL_SEQ_W{1'b0}};
    rs_entered = {GFL_WINDOW_MAX{1'b0}};

    reset_unit;

    run_random;

    if (lost_total == 0) begin
      $display("TEST FAILED: no number found lost");
      errors = errors + 1;
    end
    if (errors == 0) begin
      $display(
          "TEST PASSED: gfl_rx_loss, %0d cycles, %0d numbers found lost, E at %0d, signature %h",
          cycle, lost_total, rs_expected, signature);
    end
    $finish;
  end

endmodule
