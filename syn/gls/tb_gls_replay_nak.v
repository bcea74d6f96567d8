// Gate-level reset check of gfl_replay_nak, run on the RTL and on the routed netlist
`timescale 1ns / 10ps

module tb_gls_replay_nak;

  `include "gfl_defs.vh"

  localparam integer RUN_CYCLES = 600;
  localparam integer SPAN_LIMIT = 900;  // numbers sent and not acknowledged

  `include "syn/gls/gls_random_run.vh"
  `include "syn/gls/gls_signature.vh"

  // INPUTS
  reg lc_flush;
  reg ex_nak_rx_valid;
  reg [GFL_SEQ_W-1:0] ex_nak_rx_base;
  reg [GFL_NAK_MAP_W-1:0] ex_nak_rx_map;
  reg [GFL_SEQ_W-1:0] rb_oldest;
  reg [GFL_SEQ_W-1:0] sp_next_seq;
  reg [GFL_WINDOW_MAX-1:0] rb_held;
  reg rb_cand_done;

  // OUTPUTS
  wire rb_cand_valid;
  wire [GFL_SEQ_W-1:0] rb_cand_seq;
  wire rb_nak_drop;

  gfl_replay_nak u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .lc_flush       (lc_flush),
      .ex_nak_rx_valid(ex_nak_rx_valid),
      .ex_nak_rx_base (ex_nak_rx_base),
      .ex_nak_rx_map  (ex_nak_rx_map),
      .rb_oldest      (rb_oldest),
      .sp_next_seq    (sp_next_seq),
      .rb_held        (rb_held),
      .rb_cand_done   (rb_cand_done),
      .rb_cand_valid  (rb_cand_valid),
      .rb_cand_seq    (rb_cand_seq),
      .rb_nak_drop    (rb_nak_drop)
  );

  integer candidates;
  integer drops;
  reg cand_seen;

  // rb_cand_seq is data, checked only with rb_cand_valid
  task check_known;
    input [8*48-1:0] what;
    begin
      if (^{rb_cand_valid, rb_nak_drop} === 1'bx) begin
        $display("TEST FAILED: output unknown %0s at cycle %0d (%b %b)", what, cycle,
                 rb_cand_valid, rb_nak_drop);
        errors = errors + 1;
      end else if (rb_cand_valid && (^rb_cand_seq === 1'bx)) begin
        $display("TEST FAILED: rb_cand_seq unknown with rb_cand_valid at cycle %0d", cycle);
        errors = errors + 1;
      end
      fold_signature({
                     {(SIGNATURE_IN_W - GFL_SEQ_W - 2) {1'b0}},
                     rb_cand_valid,
                     rb_nak_drop,
                     (rb_cand_valid === 1'b1) ? rb_cand_seq : {GFL_SEQ_W{1'b0}}
                     });
      cand_seen = rb_cand_valid === 1'b1;
      candidates = candidates + ((cand_seen && rb_cand_done) ? 1 : 0);
      drops = drops + (rb_nak_drop === 1'b1 ? 1 : 0);
    end
  endtask

  // O and G + 1 move forward with up to SPAN_LIMIT numbers between them.
  // NAKs report numbers around O in sparse maps, in bursts that fill the
  // record queue now and then. Holdoff bits are sparse and random.
  integer word;

  task drive_inputs;
    begin
      lc_flush = ({$random(seed)} % 250) == 0 || (lc_flush && ({$random(seed)} % 2) == 0);
      if (lc_flush) begin
        rb_oldest   = {GFL_SEQ_W{1'b0}};
        sp_next_seq = {GFL_SEQ_W{1'b0}};
      end
      if (sp_next_seq - rb_oldest < SPAN_LIMIT) begin
        sp_next_seq = sp_next_seq + ({$random(seed)} % 3);
      end
      if (sp_next_seq != rb_oldest && ({$random(seed)} % 3) == 0) begin
        rb_oldest = rb_oldest + 1'b1;
      end

      ex_nak_rx_valid = !lc_flush && ({$random(seed)} % ((step / 100) % 2 == 0 ? 12 : 3)) == 0;
      ex_nak_rx_base  = (rb_oldest - 12'd64 + (({$random(seed)} % 24) << 5)) & 12'hfe0;
      for (word = 0; word < GFL_NAK_MAP_W / 32; word = word + 1) begin
        ex_nak_rx_map[word*32+:32] = $random(seed) & $random(seed) & $random(seed);
      end

      for (word = 0; word < GFL_WINDOW_MAX / 32; word = word + 1) begin
        rb_held[word*32+:32] = $random(seed) & $random(seed) & $random(seed);
      end
      rb_cand_done = cand_seen && ({$random(seed)} % 3) != 0;
    end
  endtask

  // STIMULUS
  initial begin
    start_bench;
    signature = 32'd0;
    candidates = 0;
    drops = 0;
    cand_seen = 1'b0;

    lc_flush = 1'b0;
    ex_nak_rx_valid = 1'b0;
    ex_nak_rx_base = {GFL_SEQ_W{1'b0}};
    ex_nak_rx_map = {GFL_NAK_MAP_W{1'b0}};
    rb_oldest = {GFL_SEQ_W{1'b0}};
    sp_next_seq = {GFL_SEQ_W{1'b0}};
    rb_held = {GFL_WINDOW_MAX{1'b0}};
    rb_cand_done = 1'b0;

    reset_unit;

    run_random;

    if (candidates == 0 || drops == 0) begin
      $display("TEST FAILED: %0d candidates done, %0d NAKs dropped", candidates, drops);
      errors = errors + 1;
    end
    if (errors == 0) begin
      $display(
          "TEST PASSED: gfl_replay_nak, %0d cycles, %0d candidates, %0d NAKs dropped, signature %h",
          cycle, candidates, drops, signature);
    end
    $finish;
  end

endmodule
