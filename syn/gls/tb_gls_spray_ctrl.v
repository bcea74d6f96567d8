// Gate-level reset check of gfl_spray_ctrl, run on the RTL and on the routed netlist
`timescale 1ns / 10ps

module tb_gls_spray_ctrl;

  `include "gfl_defs.vh"

  localparam integer NUM_LANES = 8;
  localparam integer QUEUE_COUNT_W = 2;
  localparam integer RUN_CYCLES = 600;

  `include "syn/gls/gls_random_run.vh"
  `include "syn/gls/gls_signature.vh"

  // INPUTS
  reg lc_flush;
  reg lc_reinit_next;
  reg [GFL_EPOCH_W-1:0] lc_epoch;
  reg lc_init_send;
  reg lc_init_echo_valid;
  reg [GFL_EPOCH_W-1:0] lc_init_echo_epoch;
  reg lc_init_sender_up;
  reg lc_status_send;
  reg [GFL_STATUS_NUM_W-1:0] lc_status_num;
  reg [GFL_STATUS_MASK_W-1:0] ex_local_locked;
  reg [GFL_STATUS_MASK_W-1:0] ex_local_healthy;
  reg [GFL_STATUS_LASTS_W-1:0] ex_local_last;
  reg ex_nak_req_valid;
  reg [GFL_SEQ_W-1:0] ex_nak_req_base;
  reg [GFL_NAK_MAP_W-1:0] ex_nak_req_map;
  reg [NUM_LANES-1:0] lane_running;
  reg [NUM_LANES-1:0] lane_nak_ok;
  reg [NUM_LANES*QUEUE_COUNT_W-1:0] lane_count;
  reg [NUM_LANES-1:0] lane_tail_nak;
  reg [NUM_LANES-1:0] lane_tail_nak_next;
  reg [NUM_LANES-1:0] lane_tail_init;
  reg [NUM_LANES-1:0] lane_tail_init_next;
  reg [GFL_SEQ_W-1:0] lane_mark;

  // OUTPUTS
  wire sp_nak_req_ready;
  wire [NUM_LANES-1:0] write_nak;
  wire [NUM_LANES-1:0] write_init;
  wire [NUM_LANES-1:0] write_status;
  wire [NUM_LANES-1:0] ctrl_busy;
  wire [NUM_LANES-1:0] ctrl_busy_next;
  wire [GFL_FLIT_W-1:0] nak_flit;
  wire [GFL_FLIT_W-1:0] init_flit;
  wire [GFL_FLIT_W-1:0] status_flit;
  wire fill_init;
  wire [GFL_FLIT_W-1:0] fill_flit;
  wire sp_ev_nak_tx;

  // The netlist is synthesized at the default of eight lanes and has no parameter
  gfl_spray_ctrl u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .lc_flush           (lc_flush),
      .lc_reinit_next     (lc_reinit_next),
      .lc_epoch           (lc_epoch),
      .lc_init_send       (lc_init_send),
      .lc_init_echo_valid (lc_init_echo_valid),
      .lc_init_echo_epoch (lc_init_echo_epoch),
      .lc_init_sender_up  (lc_init_sender_up),
      .lc_status_send     (lc_status_send),
      .lc_status_num      (lc_status_num),
      .ex_local_locked    (ex_local_locked),
      .ex_local_healthy   (ex_local_healthy),
      .ex_local_last      (ex_local_last),
      .ex_nak_req_valid   (ex_nak_req_valid),
      .sp_nak_req_ready   (sp_nak_req_ready),
      .ex_nak_req_base    (ex_nak_req_base),
      .ex_nak_req_map     (ex_nak_req_map),
      .lane_running       (lane_running),
      .lane_nak_ok        (lane_nak_ok),
      .lane_count         (lane_count),
      .lane_tail_nak      (lane_tail_nak),
      .lane_tail_nak_next (lane_tail_nak_next),
      .lane_tail_init     (lane_tail_init),
      .lane_tail_init_next(lane_tail_init_next),
      .lane_mark          (lane_mark),
      .write_nak          (write_nak),
      .write_init         (write_init),
      .write_status       (write_status),
      .ctrl_busy          (ctrl_busy),
      .ctrl_busy_next     (ctrl_busy_next),
      .nak_flit           (nak_flit),
      .init_flit          (init_flit),
      .status_flit        (status_flit),
      .fill_init          (fill_init),
      .fill_flit          (fill_flit),
      .sp_ev_nak_tx       (sp_ev_nak_tx)
  );

  // The flit bodies are data, each checked only while its lanes are written
  // and fill_flit while fill_init is set. The NAK and INIT bodies hold
  // unreset fields until their first request.
  wire [1+5*NUM_LANES+2-1:0] control_all = {
    sp_nak_req_ready,
    write_nak,
    write_init,
    write_status,
    ctrl_busy,
    ctrl_busy_next,
    fill_init,
    sp_ev_nak_tx
  };
  wire [4*GFL_FLIT_W-1:0] flits_defined = {
    (|write_nak === 1'b1) ? nak_flit : {GFL_FLIT_W{1'b0}},
    (|write_init === 1'b1) ? init_flit : {GFL_FLIT_W{1'b0}},
    (|write_status === 1'b1) ? status_flit : {GFL_FLIT_W{1'b0}},
    (fill_init === 1'b1) ? fill_flit : {GFL_FLIT_W{1'b0}}
  };

  integer nak_writes;
  integer init_writes;
  integer status_writes;
  reg nak_taken;  // request accepted at the coming edge

  task check_known;
    input [8*48-1:0] what;
    begin
      if (^control_all === 1'bx) begin
        $display("TEST FAILED: output unknown %0s at cycle %0d (%b)", what, cycle, control_all);
        errors = errors + 1;
      end else if (^flits_defined === 1'bx) begin
        $display("TEST FAILED: flit unknown with its write or fill at cycle %0d", cycle);
        errors = errors + 1;
      end
      fold_signature(flits_defined);
      fold_signature({{(SIGNATURE_IN_W - 3 - 5 * NUM_LANES) {1'b0}}, control_all});
      nak_taken = ex_nak_req_valid && sp_nak_req_ready === 1'b1;
      nak_writes = nak_writes + ((|write_nak === 1'b1) ? 1 : 0);
      init_writes = init_writes + ((|write_init === 1'b1) ? 1 : 0);
      status_writes = status_writes + ((|write_status === 1'b1) ? 1 : 0);
    end
  endtask

  // Link control pulses INIT and STATUS now and then, lanes fill and drain at
  // random, and a NAK request is held until it is accepted
  integer lane;
  integer word;

  task drive_inputs;
    begin
      if (({$random(seed)} % 80) == 0) begin
        lane_running = $random(seed) | 8'h11;
      end
      lane_nak_ok = lane_running & (({$random(seed)} % 10) == 0 ? $random(seed) : 8'hff);
      for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin
        lane_count[lane*QUEUE_COUNT_W+:QUEUE_COUNT_W] = {$random(seed)} % 3;
      end
      lane_tail_nak = {$random(seed)} & {$random(seed)};
      lane_tail_nak_next = {$random(seed)} & {$random(seed)};
      lane_tail_init = {$random(seed)} & {$random(seed)};
      lane_tail_init_next = {$random(seed)} & {$random(seed)};
      lane_mark = $random(seed);

      lc_reinit_next = ({$random(seed)} % 120) == 0;
      lc_flush = lc_reinit_next || (lc_flush && ({$random(seed)} % 2) == 0);
      if (lc_flush) begin
        lc_epoch = lc_epoch + 1'b1;
      end
      lc_init_send = ({$random(seed)} % 12) == 0;
      lc_init_echo_valid = $random(seed);
      lc_init_echo_epoch = $random(seed);
      lc_init_sender_up = step > 200;
      lc_status_send = step > 200 && ({$random(seed)} % 10) == 0;
      lc_status_num = lc_status_num + lc_status_send;
      ex_local_locked = $random(seed);
      ex_local_healthy = $random(seed);
      for (lane = 0; lane < GFL_STATUS_MASK_W; lane = lane + 1) begin
        ex_local_last[lane*GFL_STATUS_LAST_W+:GFL_STATUS_LAST_W] = $random(seed);
      end

      if (nak_taken || !ex_nak_req_valid) begin
        ex_nak_req_valid = ({$random(seed)} % 5) == 0;
        ex_nak_req_base  = {$random(seed)} & 12'hfe0;
        for (word = 0; word < GFL_NAK_MAP_W / 32; word = word + 1) begin
          ex_nak_req_map[word*32+:32] = $random(seed);
        end
      end
    end
  endtask

  // STIMULUS
  initial begin
    start_bench;
    signature = 32'd0;
    nak_writes = 0;
    init_writes = 0;
    status_writes = 0;
    nak_taken = 1'b0;

    lc_flush = 1'b0;
    lc_reinit_next = 1'b0;
    lc_epoch = {GFL_EPOCH_W{1'b0}};
    lc_init_send = 1'b0;
    lc_init_echo_valid = 1'b0;
    lc_init_echo_epoch = {GFL_EPOCH_W{1'b0}};
    lc_init_sender_up = 1'b0;
    lc_status_send = 1'b0;
    lc_status_num = {GFL_STATUS_NUM_W{1'b0}};
    ex_local_locked = {GFL_STATUS_MASK_W{1'b0}};
    ex_local_healthy = {GFL_STATUS_MASK_W{1'b0}};
    ex_local_last = {GFL_STATUS_LASTS_W{1'b0}};
    ex_nak_req_valid = 1'b0;
    ex_nak_req_base = {GFL_SEQ_W{1'b0}};
    ex_nak_req_map = {GFL_NAK_MAP_W{1'b0}};
    lane_running = 8'hff;
    lane_nak_ok = {NUM_LANES{1'b0}};
    lane_count = {NUM_LANES * QUEUE_COUNT_W{1'b0}};
    lane_tail_nak = {NUM_LANES{1'b0}};
    lane_tail_nak_next = {NUM_LANES{1'b0}};
    lane_tail_init = {NUM_LANES{1'b0}};
    lane_tail_init_next = {NUM_LANES{1'b0}};
    lane_mark = GFL_SEQ_NONE;

    reset_unit;

    run_random;

    if (nak_writes == 0 || init_writes == 0 || status_writes == 0) begin
      $display("TEST FAILED: %0d NAK, %0d INIT and %0d STATUS write cycles", nak_writes,
               init_writes, status_writes);
      errors = errors + 1;
    end
    if (errors == 0) begin
      $display(
          "TEST PASSED: gfl_spray_ctrl, %0d cycles, %0d NAK, %0d INIT and %0d STATUS write cycles, signature %h",
          cycle, nak_writes, init_writes, status_writes, signature);
    end
    $finish;
  end

endmodule
