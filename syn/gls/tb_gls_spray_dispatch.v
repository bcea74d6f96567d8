// Gate-level reset check of gfl_spray_dispatch, run on the RTL and on the routed netlist
`timescale 1ns / 10ps

module tb_gls_spray_dispatch;

  `include "gfl_defs.vh"

  localparam integer NUM_LANES = 8;
  localparam integer QUEUE_COUNT_W = 2;
  localparam integer BUF_COUNT_W = 4;
  localparam integer RUN_CYCLES = 600;

  `include "syn/gls/gls_random_run.vh"
  `include "syn/gls/gls_signature.vh"

  // INPUTS
  reg lc_flush;
  reg lc_reinit_next;
  reg [NUM_LANES-1:0] cfg_lane_tx_en;
  reg [NUM_LANES-1:0] cfg_lane_data_en;
  reg [NUM_LANES-1:0] cfg_lane_rate;
  reg [NUM_LANES-1:0] cfg_lane_rst;
  reg [GFL_STATUS_MASK_W-1:0] ex_far_locked;
  reg [GFL_STATUS_MASK_W-1:0] ex_far_healthy;
  reg [GFL_STATUS_LASTS_W-1:0] ex_far_last;
  reg [NUM_LANES-1:0] enc_slot_req;
  reg [NUM_LANES*GFL_LF_COUNT_W-1:0] enc_next_count;
  reg [NUM_LANES*QUEUE_COUNT_W-1:0] lane_count;
  reg [NUM_LANES*QUEUE_COUNT_W-1:0] lane_count_next;
  reg [NUM_LANES-1:0] ctrl_busy;
  reg [NUM_LANES-1:0] ctrl_busy_next;
  reg [NUM_LANES*GFL_BANKS-1:0] lane_tail_banks;
  reg [NUM_LANES*GFL_BANKS-1:0] lane_tail_banks_next;
  reg [BUF_COUNT_W-1:0] new_count;
  reg [2*GFL_FLIT_W-1:0] new_flit;
  reg [1:0] rb_rp_valid;
  reg [2*GFL_FLIT_W-1:0] rb_rp_flit;

  // OUTPUTS
  wire [1:0] new_pop;
  wire [1:0] sp_rb_rp_ready;
  wire [NUM_LANES-1:0] lane_running;
  wire [NUM_LANES-1:0] lane_nak_ok;
  wire [NUM_LANES-1:0] data_write;
  wire [NUM_LANES-1:0] data_select;
  wire [GFL_FLIT_W-1:0] first_flit;
  wire first_replay;
  wire [GFL_FLIT_W-1:0] second_flit;
  wire second_replay;
  wire [GFL_SEQ_W-1:0] lane_mark;
  wire [GFL_SEQ_W-1:0] sp_next_seq;
  wire [1:0] sp_ev_replay_flits;
  wire [NUM_LANES-1:0] sp_ev_lane_data;

  // The netlist is synthesized at the default of eight lanes and has no parameter
  gfl_spray_dispatch u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .lc_flush            (lc_flush),
      .lc_reinit_next      (lc_reinit_next),
      .cfg_lane_tx_en      (cfg_lane_tx_en),
      .cfg_lane_data_en    (cfg_lane_data_en),
      .cfg_lane_rate       (cfg_lane_rate),
      .cfg_lane_rst        (cfg_lane_rst),
      .ex_far_locked       (ex_far_locked),
      .ex_far_healthy      (ex_far_healthy),
      .ex_far_last         (ex_far_last),
      .enc_slot_req        (enc_slot_req),
      .enc_next_count      (enc_next_count),
      .lane_count          (lane_count),
      .lane_count_next     (lane_count_next),
      .ctrl_busy           (ctrl_busy),
      .ctrl_busy_next      (ctrl_busy_next),
      .lane_tail_banks     (lane_tail_banks),
      .lane_tail_banks_next(lane_tail_banks_next),
      .new_count           (new_count),
      .new_flit            (new_flit),
      .new_pop             (new_pop),
      .rb_rp_valid         (rb_rp_valid),
      .sp_rb_rp_ready      (sp_rb_rp_ready),
      .rb_rp_flit          (rb_rp_flit),
      .lane_running        (lane_running),
      .lane_nak_ok         (lane_nak_ok),
      .data_write          (data_write),
      .data_select         (data_select),
      .first_flit          (first_flit),
      .first_replay        (first_replay),
      .second_flit         (second_flit),
      .second_replay       (second_replay),
      .lane_mark           (lane_mark),
      .sp_next_seq         (sp_next_seq),
      .sp_ev_replay_flits  (sp_ev_replay_flits),
      .sp_ev_lane_data     (sp_ev_lane_data)
  );

  // first_flit and second_flit are data, checked only while data_write is set
  wire [2+2+4*NUM_LANES+2+2*GFL_SEQ_W+2+NUM_LANES-1:0] control_all = {
    new_pop,
    sp_rb_rp_ready,
    lane_running,
    lane_nak_ok,
    data_write,
    data_select,
    first_replay,
    second_replay,
    lane_mark,
    sp_next_seq,
    sp_ev_replay_flits,
    sp_ev_lane_data
  };
  wire [2*GFL_FLIT_W-1:0] flits_all = {second_flit, first_flit};

  integer write_count;
  integer replay_count;
  reg [1:0] taken;  // replay offers taken at the coming edge
  reg [1:0] popped;
  reg [NUM_LANES-1:0] running_seen;

  task check_known;
    input [8*48-1:0] what;
    begin
      if (^control_all === 1'bx) begin
        $display("TEST FAILED: output unknown %0s at cycle %0d (%b)", what, cycle, control_all);
        errors = errors + 1;
      end else if (|data_write && (^flits_all === 1'bx)) begin
        $display("TEST FAILED: flits unknown with data_write at cycle %0d", cycle);
        errors = errors + 1;
      end
      fold_signature({control_all, (|data_write === 1'b1) ? flits_all : {2 * GFL_FLIT_W{1'b0}}});
      taken = rb_rp_valid & sp_rb_rp_ready;
      popped = new_pop;
      running_seen = lane_running;
      write_count = write_count + ((|data_write === 1'b1) ? 1 : 0);
      replay_count = replay_count + (taken[0] === 1'b1 ? 1 : 0) + (taken[1] === 1'b1 ? 1 : 0);
    end
  endtask

  // Lanes come and go and the far RX reports them locked after a while. A
  // replay offer stays until it is taken, as gfl_replay holds it.
  integer lane;
  integer port;
  reg [GFL_SEQ_W-1:0] next_seq;
  reg [GFL_SEQ_W-1:0] replay_seq;
  reg last_update;
  reg [GFL_LF_COUNT_W-1:0] far_count;

  task drive_inputs;
    begin
      if (({$random(seed)} % 60) == 0) begin
        cfg_lane_tx_en = $random(seed) | 8'h0f;
        cfg_lane_data_en = $random(seed) | 8'h03;
        cfg_lane_rate = $random(seed);
      end
      cfg_lane_rst = ({$random(seed)} % 50) == 0 ? $random(seed) : {NUM_LANES{1'b0}};
      ex_far_locked = step > 10 && ({$random(seed)} % 40) != 0 ? running_seen : $random(seed);
      ex_far_healthy = ex_far_locked & (({$random(seed)} % 8) == 0 ? $random(seed) : 8'hff);
      last_update = ({$random(seed)} % 30) == 0;
      lc_reinit_next = ({$random(seed)} % 150) == 0;
      lc_flush = lc_reinit_next || (lc_flush && ({$random(seed)} % 2) == 0);

      // Framer counts step now and then. A STATUS reports counts up to 11
      // codewords behind them, which releases some held lanes and not others.
      for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin
        enc_next_count[lane*GFL_LF_COUNT_W+:GFL_LF_COUNT_W] =
            enc_next_count[lane*GFL_LF_COUNT_W+:GFL_LF_COUNT_W] + (({$random(seed)} % 4) == 0);
        if (last_update) begin
          far_count = enc_next_count[lane*GFL_LF_COUNT_W+:GFL_LF_COUNT_W] - {$random(seed)} % 12;
          ex_far_last[lane*GFL_STATUS_LAST_W+:GFL_STATUS_LAST_W] = {
            ({$random(seed)} % 8) != 0, far_count
          };
        end
        enc_slot_req[lane] = ({$random(seed)} % 6) == 0;
        lane_count[lane*QUEUE_COUNT_W+:QUEUE_COUNT_W] = {$random(seed)} % 3;
        lane_count_next[lane*QUEUE_COUNT_W+:QUEUE_COUNT_W] = {$random(seed)} % 3;
      end
      ctrl_busy = ({$random(seed)} % 4) == 0 ? $random(seed) : {NUM_LANES{1'b0}};
      ctrl_busy_next = ({$random(seed)} % 4) == 0 ? $random(seed) : {NUM_LANES{1'b0}};
      lane_tail_banks = {$random(seed)} & {$random(seed)};
      lane_tail_banks_next = {$random(seed)} & {$random(seed)};

      new_count = {$random(seed)} % 9;
      next_seq = next_seq + popped;
      new_flit = {2 * GFL_FLIT_W{1'b0}};
      for (port = 0; port < 2; port = port + 1) begin
        new_flit[port*GFL_FLIT_W+:GFL_FLIT_W] = {32{$random(seed)}};
        new_flit[port*GFL_FLIT_W+GFL_HDR_SEQ_LSB+:GFL_SEQ_W] = next_seq + port;
      end

      // Port 1 is offered only with port 0, and an offer not taken stays
      if (taken[0] || !rb_rp_valid[0]) begin
        if (taken[1]) begin
          replay_seq = replay_seq + 2;
        end else if (taken[0]) begin
          replay_seq = replay_seq + 1;
        end
        rb_rp_valid[0] = !lc_flush && ({$random(seed)} % 3) == 0;
        rb_rp_valid[1] = rb_rp_valid[0] && $random(seed);
        for (port = 0; port < 2; port = port + 1) begin
          rb_rp_flit[port*GFL_FLIT_W+:GFL_FLIT_W] = {32{$random(seed)}};
          rb_rp_flit[port*GFL_FLIT_W+GFL_HDR_SEQ_LSB+:GFL_SEQ_W] = replay_seq + port;
        end
      end else if (lc_flush) begin
        rb_rp_valid = 2'b00;
      end
    end
  endtask

  // STIMULUS
  initial begin
    start_bench;
    signature = 32'd0;
    write_count = 0;
    replay_count = 0;
    taken = 2'b00;
    popped = 2'b00;
    running_seen = {NUM_LANES{1'b0}};
    next_seq = {GFL_SEQ_W{1'b0}};
    replay_seq = 12'd100;

    lc_flush = 1'b0;
    lc_reinit_next = 1'b0;
    cfg_lane_tx_en = 8'hff;
    cfg_lane_data_en = 8'hff;
    cfg_lane_rate = 8'h24;
    cfg_lane_rst = {NUM_LANES{1'b0}};
    ex_far_locked = {GFL_STATUS_MASK_W{1'b0}};
    ex_far_healthy = {GFL_STATUS_MASK_W{1'b0}};
    ex_far_last = {GFL_STATUS_LASTS_W{1'b0}};
    enc_slot_req = {NUM_LANES{1'b0}};
    enc_next_count = {NUM_LANES * GFL_LF_COUNT_W{1'b0}};
    lane_count = {NUM_LANES * QUEUE_COUNT_W{1'b0}};
    lane_count_next = {NUM_LANES * QUEUE_COUNT_W{1'b0}};
    ctrl_busy = {NUM_LANES{1'b0}};
    ctrl_busy_next = {NUM_LANES{1'b0}};
    lane_tail_banks = {NUM_LANES * GFL_BANKS{1'b0}};
    lane_tail_banks_next = {NUM_LANES * GFL_BANKS{1'b0}};
    new_count = {BUF_COUNT_W{1'b0}};
    new_flit = {2 * GFL_FLIT_W{1'b0}};
    rb_rp_valid = 2'b00;
    rb_rp_flit = {2 * GFL_FLIT_W{1'b0}};

    reset_unit;

    run_random;

    if (write_count == 0 || replay_count == 0) begin
      $display("TEST FAILED: %0d lane writes, %0d replays taken", write_count, replay_count);
      errors = errors + 1;
    end
    if (errors == 0) begin
      $display(
          "TEST PASSED: gfl_spray_dispatch, %0d cycles, %0d write cycles, %0d replays, signature %h",
          cycle, write_count, replay_count, signature);
    end
    $finish;
  end

endmodule
