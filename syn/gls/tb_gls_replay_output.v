// Gate-level reset check of gfl_replay_output, run on the RTL and on the routed netlist
`timescale 1ns / 10ps

module tb_gls_replay_output;

  `include "gfl_defs.vh"

  localparam integer PORTS = 2;
  localparam integer ISSUE_DEPTH = 1024;
  localparam integer RUN_CYCLES = 600;

  `include "syn/gls/gls_random_run.vh"
  `include "syn/gls/gls_signature.vh"

  // INPUTS
  reg lc_flush;
  reg issue;
  reg [GFL_SEQ_W-1:0] read_seq;
  reg [GFL_BANKS*GFL_FLIT_W-1:0] bank_rdata;
  reg [PORTS-1:0] sp_rb_rp_ready;

  // OUTPUTS
  wire out_room;
  wire [PORTS-1:0] rb_rp_valid;
  wire [PORTS*GFL_SEQ_W-1:0] rb_rp_seq;
  wire [PORTS*GFL_FLIT_W-1:0] rb_rp_flit;

  gfl_replay_output u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .lc_flush      (lc_flush),
      .issue         (issue),
      .read_seq      (read_seq),
      .bank_rdata    (bank_rdata),
      .out_room      (out_room),
      .rb_rp_valid   (rb_rp_valid),
      .sp_rb_rp_ready(sp_rb_rp_ready),
      .rb_rp_seq     (rb_rp_seq),
      .rb_rp_flit    (rb_rp_flit)
  );

  // The bank output of a read carries a flit made from its number
  function [GFL_FLIT_W-1:0] flit_of;
    input [GFL_SEQ_W-1:0] number;
    begin
      flit_of = {64{~number, 4'h5}};
    end
  endfunction

  // EXPECTED ORDER
  // out_room and rb_rp_valid are control. rb_rp_seq and rb_rp_flit of a port
  // are data, checked only with its rb_rp_valid bit. Every issued read must
  // be taken twice, in issue order, and a flush drops what is left.
  reg [GFL_SEQ_W-1:0] issued[0:ISSUE_DEPTH-1];
  integer issue_count;
  integer copy_count;  // copies taken since the last flush
  integer replay_count;
  integer pair_count;
  integer port;
  reg [PORTS-1:0] taken;
  reg [GFL_SEQ_W-1:0] number;
  reg [PORTS*(GFL_SEQ_W+GFL_FLIT_W)-1:0] offers;

  task check_known;
    input [8*48-1:0] what;
    begin
      offers = {PORTS * (GFL_SEQ_W + GFL_FLIT_W) {1'b0}};
      if (^{out_room, rb_rp_valid} === 1'bx) begin
        $display("TEST FAILED: output unknown %0s at cycle %0d (%b %b)", what, cycle, out_room,
                 rb_rp_valid);
        errors = errors + 1;
      end else begin
        for (port = 0; port < PORTS; port = port + 1) begin
          if (rb_rp_valid[port]) begin
            offers[port*(GFL_SEQ_W+GFL_FLIT_W)+:GFL_SEQ_W+GFL_FLIT_W] = {
              rb_rp_seq[port*GFL_SEQ_W+:GFL_SEQ_W], rb_rp_flit[port*GFL_FLIT_W+:GFL_FLIT_W]
            };
          end
        end
        if (^offers === 1'bx) begin
          $display("TEST FAILED: offer unknown with rb_rp_valid at cycle %0d", cycle);
          errors = errors + 1;
        end
      end
      fold_signature({out_room, rb_rp_valid, offers});

      // Port 1 is taken only with port 0
      taken[0] = rb_rp_valid[0] === 1'b1 && sp_rb_rp_ready[0];
      taken[1] = taken[0] && rb_rp_valid[1] === 1'b1 && sp_rb_rp_ready[1];
      for (port = 0; port < PORTS; port = port + 1) begin
        if (taken[port]) begin
          number = issued[(copy_count/2)%ISSUE_DEPTH];
          if (copy_count / 2 >= issue_count ||
              rb_rp_seq[port*GFL_SEQ_W+:GFL_SEQ_W] !== number ||
              rb_rp_flit[port*GFL_FLIT_W+:GFL_FLIT_W] !== flit_of(
                  number
              )) begin
            $display("TEST FAILED: port %0d offers %h, copy %0d of %h expected at cycle %0d", port,
                     rb_rp_seq[port*GFL_SEQ_W+:GFL_SEQ_W], copy_count % 2 + 1, number, cycle);
            errors = errors + 1;
          end
          copy_count   = copy_count + 1;
          replay_count = replay_count + 1;
        end
      end
      pair_count = pair_count + (taken[1] ? 1 : 0);
      if (issue) begin
        issued[issue_count%ISSUE_DEPTH] = read_seq;
        issue_count = issue_count + 1;
      end
      if (lc_flush) begin
        issue_count = 0;
        copy_count  = 0;
      end
    end
  endtask

  // Reads are issued only with room and never in a flush, as gfl_replay_ctrl
  // does, and land a cycle later on the bank of their number. The other
  // banks show unrelated flits.
  integer flush_left;
  integer bank;
  reg landing;
  reg [GFL_SEQ_W-1:0] landing_seq;

  task drive_inputs;
    begin
      landing = issue;
      landing_seq = read_seq;

      lc_flush = flush_left != 0;
      if (flush_left != 0) begin
        flush_left = flush_left - 1;
      end else if (({$random(seed)} % 150) == 0) begin
        flush_left = 1;
        lc_flush   = 1'b1;
      end

      issue = !lc_flush && out_room && ({$random(seed)} % 2) == 0;
      read_seq = $random(seed);
      for (bank = 0; bank < GFL_BANKS; bank = bank + 1) begin
        bank_rdata[bank*GFL_FLIT_W+:GFL_FLIT_W] = {32{$random(seed)}};
      end
      if (landing) begin
        bank_rdata[landing_seq[GFL_BANK_W-1:0]*GFL_FLIT_W+:GFL_FLIT_W] = flit_of(landing_seq);
      end

      sp_rb_rp_ready[0] = !lc_flush && ({$random(seed)} % 3) != 0;
      sp_rb_rp_ready[1] = sp_rb_rp_ready[0] && ({$random(seed)} % 2) == 0;
    end
  endtask

  // STIMULUS
  initial begin
    start_bench;
    signature = 32'd0;
    issue_count = 0;
    copy_count = 0;
    replay_count = 0;
    pair_count = 0;
    flush_left = 0;
    taken = 2'b00;

    lc_flush = 1'b0;
    issue = 1'b0;
    read_seq = {GFL_SEQ_W{1'b0}};
    bank_rdata = {GFL_BANKS * GFL_FLIT_W{1'b0}};
    sp_rb_rp_ready = {PORTS{1'b0}};

    reset_unit;

    run_random;

    if (replay_count == 0 || pair_count == 0) begin
      $display("TEST FAILED: %0d copies taken, %0d in pairs", replay_count, pair_count);
      errors = errors + 1;
    end
    if (errors == 0) begin
      $display(
          "TEST PASSED: gfl_replay_output, %0d cycles, %0d copies taken, %0d pairs, signature %h",
          cycle, replay_count, pair_count, signature);
    end
    $finish;
  end

endmodule
