// Gate-level reset check of gfl_reseq_window, run on the RTL and on the routed netlist
`timescale 1ns / 10ps

module tb_gls_reseq_window;

  `include "gfl_defs.vh"

  localparam integer PORTS = 2;
  localparam integer RUN_CYCLES = 600;

  `include "syn/gls/gls_random_run.vh"
  `include "syn/gls/gls_signature.vh"

  // INPUTS
  reg lc_flush;
  reg lc_link_up;
  reg [PORTS-1:0] ex_rs_wr_valid;
  reg [PORTS*GFL_SEQ_W-1:0] ex_rs_wr_seq;
  reg [GFL_BANKS-1:0] bank_wr_busy;
  reg [PORTS-1:0] rd_room;

  // OUTPUTS
  wire [GFL_SEQ_W-1:0] expected;
  wire [GFL_WINDOW_MAX-1:0] entered;
  wire [PORTS-1:0] wr_take;
  wire [PORTS-1:0] rd_take;
  wire [PORTS*GFL_WIN_IDX_W-1:0] rd_index;
  wire [GFL_EVENT_COUNT_W-1:0] ev_dup;
  wire [GFL_EVENT_COUNT_W-1:0] ev_seq_err;

  gfl_reseq_window u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .lc_flush      (lc_flush),
      .lc_link_up    (lc_link_up),
      .ex_rs_wr_valid(ex_rs_wr_valid),
      .ex_rs_wr_seq  (ex_rs_wr_seq),
      .bank_wr_busy  (bank_wr_busy),
      .rd_room       (rd_room),
      .expected      (expected),
      .entered       (entered),
      .wr_take       (wr_take),
      .rd_take       (rd_take),
      .rd_index      (rd_index),
      .ev_dup        (ev_dup),
      .ev_seq_err    (ev_seq_err)
  );

  // Every output is control, the bitmap included, and comes from reset flops
  // or the inputs
  wire [GFL_SEQ_W+GFL_WINDOW_MAX+2*PORTS+PORTS*GFL_WIN_IDX_W+2*GFL_EVENT_COUNT_W-1:0]
      control_all = {
    expected, entered, wr_take, rd_take, rd_index, ev_dup, ev_seq_err
  };

  integer take_count;
  integer read_count;
  integer dup_count;
  integer error_count;

  task check_known;
    input [8*48-1:0] what;
    begin
      if (^control_all === 1'bx) begin
        $display("TEST FAILED: output unknown %0s at cycle %0d", what, cycle);
        errors = errors + 1;
      end else begin
        take_count  = take_count + wr_take[0] + wr_take[1];
        read_count  = read_count + rd_take[0] + rd_take[1];
        dup_count   = dup_count + ev_dup;
        error_count = error_count + ev_seq_err;
      end
      fold_signature(control_all);
    end
  endtask

  // Most numbers fall a little ahead of E, so flits are entered and released
  // and some arrive twice. A few fall behind E (duplicates) or a window or
  // more ahead (sequence errors). The bank busy flags follow the offered
  // writes as the bank blocks raise them.
  integer flush_left;
  integer down_left;
  integer port;
  integer pick;
  reg [GFL_SEQ_W-1:0] number;

  task drive_inputs;
    begin
      lc_flush = flush_left != 0;
      if (flush_left != 0) begin
        flush_left = flush_left - 1;
      end else if (({$random(seed)} % 150) == 0) begin
        flush_left = 1;
        lc_flush   = 1'b1;
        down_left  = 6 + {$random(seed)} % 8;
      end
      if (down_left != 0) begin
        down_left = down_left - 1;
      end
      lc_link_up = down_left == 0;

      ex_rs_wr_valid[0] = ({$random(seed)} % 3) != 0;
      ex_rs_wr_valid[1] = ex_rs_wr_valid[0] && ({$random(seed)} % 2) == 0;
      bank_wr_busy = {GFL_BANKS{1'b0}};
      for (port = 0; port < PORTS; port = port + 1) begin
        pick = {$random(seed)} % 40;
        if (pick == 0) begin
          number = expected + 12'd1024 + {$random(seed)} % 1024;
        end else if (pick < 4) begin
          number = expected - 12'd1 - {$random(seed)} % 16;
        end else begin
          number = expected + {$random(seed)} % 12;
        end
        ex_rs_wr_seq[port*GFL_SEQ_W+:GFL_SEQ_W] = number;
        if (ex_rs_wr_valid[port]) begin
          bank_wr_busy[number[GFL_BANK_W-1:0]] = 1'b1;
        end
      end

      rd_room[0] = ({$random(seed)} % 4) != 0;
      rd_room[1] = rd_room[0] && ({$random(seed)} % 3) != 0;
    end
  endtask

  // STIMULUS
  initial begin
    start_bench;
    signature = 32'd0;
    take_count = 0;
    read_count = 0;
    dup_count = 0;
    error_count = 0;
    flush_left = 0;
    down_left = 0;

    lc_flush = 1'b0;
    lc_link_up = 1'b0;
    ex_rs_wr_valid = {PORTS{1'b0}};
    ex_rs_wr_seq = {PORTS * GFL_SEQ_W{1'b0}};
    bank_wr_busy = {GFL_BANKS{1'b0}};
    rd_room = {PORTS{1'b0}};

    reset_unit;

    run_random;

    if (take_count == 0 || read_count == 0 || dup_count == 0 || error_count == 0) begin
      $display("TEST FAILED: %0d writes taken, %0d reads, %0d duplicates, %0d sequence errors",
               take_count, read_count, dup_count, error_count);
      errors = errors + 1;
    end
    if (errors == 0) begin
      $display(
          "TEST PASSED: gfl_reseq_window, %0d cycles, %0d writes, %0d reads, %0d duplicates, %0d sequence errors, signature %h",
          cycle, take_count, read_count, dup_count, error_count, signature);
    end
    $finish;
  end

endmodule
