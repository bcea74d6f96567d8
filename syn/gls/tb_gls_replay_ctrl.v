// Gate-level reset check of gfl_replay_ctrl, run on the RTL and on the routed netlist
`timescale 1ns / 10ps

module tb_gls_replay_ctrl;

  `include "gfl_defs.vh"

  localparam integer PORTS = 2;
  localparam integer RUN_CYCLES = 600;
  localparam integer SPAN_LIMIT = 900;  // numbers sent and not acknowledged
  localparam [GFL_TIMER_W-1:0] HOLDOFF_PERIOD = 24;
  localparam [GFL_TIMER_W-1:0] ACK_TIMEOUT = 40;

  `include "syn/gls/gls_random_run.vh"
  `include "syn/gls/gls_signature.vh"

  // INPUTS
  reg lc_flush;
  reg [GFL_TIMER_W-1:0] cfg_holdoff_period;
  reg [GFL_TIMER_W-1:0] cfg_ack_timeout;
  reg [GFL_SEQ_W-1:0] sp_next_seq;
  reg [PORTS-1:0] ex_peer_ack_valid;
  reg [PORTS*GFL_SEQ_W-1:0] ex_peer_ack;
  reg [PORTS-1:0] ex_peer_ack_strict;
  reg cand_valid;
  reg [GFL_SEQ_W-1:0] cand_seq;
  reg nak_drop;
  reg [GFL_BANKS-1:0] write_busy;
  reg out_room;

  // OUTPUTS
  wire [GFL_SEQ_W-1:0] oldest;
  wire [GFL_WINDOW_MAX-1:0] held;
  wire cand_done;
  wire issue;
  wire [GFL_SEQ_W-1:0] read_seq;
  wire rb_ev_nak_drop;
  wire rb_ev_ack_timeout;
  wire rb_ev_ack_err;

  gfl_replay_ctrl u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .lc_flush          (lc_flush),
      .cfg_holdoff_period(cfg_holdoff_period),
      .cfg_ack_timeout   (cfg_ack_timeout),
      .sp_next_seq       (sp_next_seq),
      .ex_peer_ack_valid (ex_peer_ack_valid),
      .ex_peer_ack       (ex_peer_ack),
      .ex_peer_ack_strict(ex_peer_ack_strict),
      .cand_valid        (cand_valid),
      .cand_seq          (cand_seq),
      .nak_drop          (nak_drop),
      .write_busy        (write_busy),
      .out_room          (out_room),
      .oldest            (oldest),
      .held              (held),
      .cand_done         (cand_done),
      .issue             (issue),
      .read_seq          (read_seq),
      .rb_ev_nak_drop    (rb_ev_nak_drop),
      .rb_ev_ack_timeout (rb_ev_ack_timeout),
      .rb_ev_ack_err     (rb_ev_ack_err)
  );

  // Every output is control, the holdoff map included. read_seq is picked
  // from O and cand_seq, so it is known in every cycle and not only with
  // issue.
  wire [2*GFL_SEQ_W+GFL_WINDOW_MAX+5-1:0] control_all = {
    oldest, held, cand_done, issue, read_seq, rb_ev_nak_drop, rb_ev_ack_timeout, rb_ev_ack_err
  };

  integer issue_count;
  integer timeout_count;
  integer error_count;
  integer drop_count;
  reg done_seen;

  task check_known;
    input [8*48-1:0] what;
    begin
      if (^control_all === 1'bx) begin
        $display("TEST FAILED: output unknown %0s at cycle %0d", what, cycle);
        errors = errors + 1;
      end else begin
        issue_count = issue_count + issue;
        timeout_count = timeout_count + rb_ev_ack_timeout;
        error_count = error_count + rb_ev_ack_err;
        drop_count = drop_count + rb_ev_nak_drop;
      end
      fold_signature(control_all);
      done_seen = cand_done === 1'b1;
    end
  endtask

  // N moves ahead of O within the span limit and the peer acks numbers in
  // [O-1, N-1], with quiet stretches that let the ack timer run out and a few
  // acks past N-1. A candidate stays offered until cand_done, as the NAK
  // scan holds it, and mostly names a number in [O, N). After a flush N
  // starts again from 0.
  integer flush_left;
  integer quiet_left;
  integer port;
  reg [GFL_SEQ_W-1:0] span;
  reg [GFL_SEQ_W-1:0] number;

  task drive_inputs;
    begin
      lc_flush = flush_left != 0;
      if (flush_left != 0) begin
        flush_left = flush_left - 1;
      end else if (({$random(seed)} % 200) == 0) begin
        flush_left = 1;
        lc_flush   = 1'b1;
      end

      span = sp_next_seq - oldest;
      if (lc_flush) begin
        sp_next_seq = {GFL_SEQ_W{1'b0}};
      end else if (span < SPAN_LIMIT) begin
        sp_next_seq = sp_next_seq + {$random(seed)} % 3;
      end
      span = sp_next_seq - oldest;

      if (quiet_left != 0) begin
        quiet_left = quiet_left - 1;
      end else if (({$random(seed)} % 80) == 0) begin
        quiet_left = 50 + {$random(seed)} % 30;
      end
      ex_peer_ack_valid[0] = quiet_left == 0 && ({$random(seed)} % 4) == 0;
      ex_peer_ack_valid[1] = ex_peer_ack_valid[0] && ({$random(seed)} % 2) == 0;
      for (port = 0; port < PORTS; port = port + 1) begin
        if (({$random(seed)} % 12) == 0) begin
          number = sp_next_seq + {$random(seed)} % 64;
        end else begin
          number = oldest - 1 + {$random(seed)} % (span + 1);
        end
        ex_peer_ack[port*GFL_SEQ_W+:GFL_SEQ_W] = number;
      end
      ex_peer_ack_strict = $random(seed) | 2'b01;

      if (done_seen || !cand_valid) begin
        cand_valid = ({$random(seed)} % 3) == 0;
        if (({$random(seed)} % 20) == 0 || span == 0) begin
          cand_seq = $random(seed);
        end else begin
          cand_seq = oldest + {$random(seed)} % span;
        end
      end
      nak_drop   = ({$random(seed)} % 40) == 0;
      write_busy = {$random(seed)} & {$random(seed)};
      out_room   = ({$random(seed)} % 5) != 0;
    end
  endtask

  // STIMULUS
  initial begin
    start_bench;
    signature = 32'd0;
    issue_count = 0;
    timeout_count = 0;
    error_count = 0;
    drop_count = 0;
    done_seen = 1'b0;
    flush_left = 0;
    quiet_left = 0;

    lc_flush = 1'b0;
    cfg_holdoff_period = HOLDOFF_PERIOD;
    cfg_ack_timeout = ACK_TIMEOUT;
    sp_next_seq = {GFL_SEQ_W{1'b0}};
    ex_peer_ack_valid = {PORTS{1'b0}};
    ex_peer_ack = {PORTS * GFL_SEQ_W{1'b0}};
    ex_peer_ack_strict = {PORTS{1'b0}};
    cand_valid = 1'b0;
    cand_seq = {GFL_SEQ_W{1'b0}};
    nak_drop = 1'b0;
    write_busy = {GFL_BANKS{1'b0}};
    out_room = 1'b0;

    reset_unit;

    run_random;

    if (issue_count == 0 || timeout_count == 0 || error_count == 0) begin
      $display("TEST FAILED: %0d reads issued, %0d ack timeouts, %0d ack errors", issue_count,
               timeout_count, error_count);
      errors = errors + 1;
    end
    if (errors == 0) begin
      $display(
          "TEST PASSED: gfl_replay_ctrl, %0d cycles, %0d reads issued, %0d ack timeouts, %0d ack errors, %0d NAKs dropped, signature %h",
          cycle, issue_count, timeout_count, error_count, drop_count, signature);
    end
    $finish;
  end

endmodule
