// Gate-level reset check of gfl_spray_lane, run on the RTL and on the routed netlist
`timescale 1ns / 10ps

module tb_gls_spray_lane;

  `include "gfl_defs.vh"

  localparam integer QUEUE_COUNT_W = 2;
  localparam [QUEUE_COUNT_W-1:0] QUEUE_DEPTH = 2;
  localparam integer SLOT_LAG = 2;  // cycles from enc_slot_req to sp_slot_flit
  localparam integer SLOT_GAP = 6;  // fewest cycles between slot requests
  localparam integer RUN_CYCLES = 600;

  `include "syn/gls/gls_random_run.vh"
  `include "syn/gls/gls_signature.vh"

  // INPUTS
  reg lc_flush;
  reg [GFL_EPOCH_W-1:0] lc_epoch;
  reg [GFL_SEQ_W-1:0] rs_delivered_ack;
  reg lane_running;
  reg [GFL_SEQ_W-1:0] lane_mark;
  reg write_nak;
  reg write_init;
  reg write_status;
  reg [GFL_FLIT_W-1:0] nak_flit;
  reg [GFL_FLIT_W-1:0] init_flit;
  reg [GFL_FLIT_W-1:0] status_flit;
  reg fill_init;
  reg [GFL_FLIT_W-1:0] fill_flit;
  reg data_write;
  reg data_select;
  reg [GFL_FLIT_W-1:0] first_flit;
  reg first_replay;
  reg [GFL_FLIT_W-1:0] second_flit;
  reg second_replay;
  reg enc_slot_req;

  // OUTPUTS
  wire [QUEUE_COUNT_W-1:0] queue_count;
  wire [QUEUE_COUNT_W-1:0] queue_count_next;
  wire [GFL_BANKS-1:0] tail_banks;
  wire [GFL_BANKS-1:0] tail_banks_next;
  wire tail_nak;
  wire tail_nak_next;
  wire tail_init;
  wire tail_init_next;
  wire sp_slot_valid;
  wire [GFL_FLIT_W-1:0] sp_slot_flit;

  gfl_spray_lane u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .lc_flush        (lc_flush),
      .lc_epoch        (lc_epoch),
      .rs_delivered_ack(rs_delivered_ack),
      .lane_running    (lane_running),
      .lane_mark       (lane_mark),
      .write_nak       (write_nak),
      .write_init      (write_init),
      .write_status    (write_status),
      .nak_flit        (nak_flit),
      .init_flit       (init_flit),
      .status_flit     (status_flit),
      .fill_init       (fill_init),
      .fill_flit       (fill_flit),
      .data_write      (data_write),
      .data_select     (data_select),
      .first_flit      (first_flit),
      .first_replay    (first_replay),
      .second_flit     (second_flit),
      .second_replay   (second_replay),
      .queue_count     (queue_count),
      .queue_count_next(queue_count_next),
      .tail_banks      (tail_banks),
      .tail_banks_next (tail_banks_next),
      .tail_nak        (tail_nak),
      .tail_nak_next   (tail_nak_next),
      .tail_init       (tail_init),
      .tail_init_next  (tail_init_next),
      .enc_slot_req    (enc_slot_req),
      .sp_slot_valid   (sp_slot_valid),
      .sp_slot_flit    (sp_slot_flit)
  );

  // sp_slot_flit is data, checked SLOT_LAG cycles after each slot request,
  // where the framer takes it whether the slot is valid or a NULL
  wire [2*QUEUE_COUNT_W+2*GFL_BANKS+5-1:0] control_all = {
    queue_count,
    queue_count_next,
    tail_banks,
    tail_banks_next,
    tail_nak,
    tail_nak_next,
    tail_init,
    tail_init_next,
    sp_slot_valid
  };

  reg [SLOT_LAG-1:0] slot_due;
  reg [QUEUE_COUNT_W-1:0] count_seen;  // queue_count after the coming edge
  integer slots;
  integer valid_slots;

  task check_known;
    input [8*48-1:0] what;
    begin
      if (^control_all === 1'bx) begin
        $display("TEST FAILED: output unknown %0s at cycle %0d (%b)", what, cycle, control_all);
        errors = errors + 1;
      end else if (slot_due[SLOT_LAG-1] && (^sp_slot_flit === 1'bx)) begin
        $display("TEST FAILED: slot flit unknown at cycle %0d", cycle);
        errors = errors + 1;
      end
      if (slot_due[SLOT_LAG-1]) begin
        slots = slots + 1;
        valid_slots = valid_slots + (sp_slot_valid === 1'b1 ? 1 : 0);
      end
      fold_signature({
                     {(SIGNATURE_IN_W - GFL_FLIT_W - 2 * QUEUE_COUNT_W - 2 * GFL_BANKS - 5) {1'b0}},
                     control_all,
                     slot_due[SLOT_LAG-1] ? sp_slot_flit : {GFL_FLIT_W{1'b0}}
                     });
      slot_due   = {slot_due[SLOT_LAG-2:0], enc_slot_req};
      count_seen = queue_count_next;
    end
  endtask

  // Writes come only with room, at most one a cycle and about as often as
  // slots, and slot requests at least SLOT_GAP cycles apart, as the dispatch
  // and the framer make them
  integer gap;
  integer word;
  reg [4:0] pick;

  task random_flit;
    output [GFL_FLIT_W-1:0] flit;
    begin
      for (word = 0; word < GFL_FLIT_W / 32; word = word + 1) begin
        flit[word*32+:32] = $random(seed);
      end
    end
  endtask

  task drive_inputs;
    begin
      lc_flush = ({$random(seed)} % 150) == 0 || (lc_flush && ({$random(seed)} % 2) == 0);
      if (lc_flush) begin
        lc_epoch = lc_epoch + 1'b1;
      end
      lane_running = ({$random(seed)} % 200) != 0;
      rs_delivered_ack = $random(seed);
      lane_mark = $random(seed);
      fill_init = step < 100 || ({$random(seed)} % 8) == 0;
      random_flit(fill_flit);

      write_nak = 1'b0;
      write_init = 1'b0;
      write_status = 1'b0;
      data_write = 1'b0;
      pick = {$random(seed)} % 24;
      if (count_seen != QUEUE_DEPTH) begin
        write_nak = pick == 0;
        write_init = pick == 1;
        write_status = pick == 2;
        data_write = pick == 3 || pick == 4;
      end
      random_flit(nak_flit);
      random_flit(init_flit);
      random_flit(status_flit);
      random_flit(first_flit);
      random_flit(second_flit);
      data_select = $random(seed);
      first_replay = $random(seed);
      second_replay = $random(seed);

      gap = gap + 1;
      enc_slot_req = lane_running && gap >= SLOT_GAP && ({$random(seed)} % 3) == 0;
      if (enc_slot_req) begin
        gap = 0;
      end
    end
  endtask

  // STIMULUS
  initial begin
    start_bench;
    signature = 32'd0;
    slot_due = {SLOT_LAG{1'b0}};
    count_seen = {QUEUE_COUNT_W{1'b0}};
    slots = 0;
    valid_slots = 0;
    gap = 0;

    lc_flush = 1'b0;
    lc_epoch = {GFL_EPOCH_W{1'b0}};
    rs_delivered_ack = GFL_SEQ_NONE;
    lane_running = 1'b1;
    lane_mark = GFL_SEQ_NONE;
    write_nak = 1'b0;
    write_init = 1'b0;
    write_status = 1'b0;
    nak_flit = {GFL_FLIT_W{1'b0}};
    init_flit = {GFL_FLIT_W{1'b0}};
    status_flit = {GFL_FLIT_W{1'b0}};
    fill_init = 1'b1;
    fill_flit = {GFL_FLIT_W{1'b0}};
    data_write = 1'b0;
    data_select = 1'b0;
    first_flit = {GFL_FLIT_W{1'b0}};
    first_replay = 1'b0;
    second_flit = {GFL_FLIT_W{1'b0}};
    second_replay = 1'b0;
    enc_slot_req = 1'b0;

    reset_unit;

    run_random;

    if (valid_slots == 0 || valid_slots == slots) begin
      $display("TEST FAILED: %0d slots, %0d of them valid", slots, valid_slots);
      errors = errors + 1;
    end
    if (errors == 0) begin
      $display("TEST PASSED: gfl_spray_lane, %0d cycles, %0d slots, %0d valid, signature %h",
               cycle, slots, valid_slots, signature);
    end
    $finish;
  end

endmodule
