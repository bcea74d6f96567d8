// Gate-level reset check of gfl_reseq_slice, run on the RTL and on the routed netlist
`timescale 1ns / 10ps

module tb_gls_reseq_slice;

  `include "gfl_defs.vh"

  localparam integer WIDTH = 480;  // the netlist is built at the default slice width
  localparam integer BUFFER_DEPTH = 4;
  localparam integer BUFFER_PTR_W = 2;
  localparam integer COUNT_W = 3;
  localparam integer QUEUE_DEPTH = BUFFER_DEPTH + 2;
  localparam integer RUN_CYCLES = 600;

  `include "syn/gls/gls_random_run.vh"
  `include "syn/gls/gls_signature.vh"

  // INPUTS
  reg [GFL_BANK_W-1:0] rd_bank_s1;
  reg [BUFFER_PTR_W-1:0] buffer_head;
  reg [COUNT_W-1:0] buffer_count;
  reg [COUNT_W-1:0] from_read;
  reg [COUNT_W-1:0] push_count;
  reg load;
  reg [GFL_BANKS*WIDTH-1:0] bank_rdata;

  // OUTPUTS
  wire [GFL_SLOTS*WIDTH-1:0] beat_data;

  gfl_reseq_slice u_dut (
      .clk         (clk),
      .rd_bank_s1  (rd_bank_s1),
      .buffer_head (buffer_head),
      .buffer_count(buffer_count),
      .from_read   (from_read),
      .push_count  (push_count),
      .load        (load),
      .bank_rdata  (bank_rdata),
      .beat_data   (beat_data)
  );

  // REFERENCE QUEUE
  // The slice has no reset and no control output. beat_data is data and is
  // checked slot by slot only after a load that filled the slot, against a
  // queue in number order of the buffered flits and the reads landing.
  reg [WIDTH-1:0] queue[0:QUEUE_DEPTH-1];
  integer queued;  // flits in the buffer
  integer landing;  // reads landing in the current cycle
  integer load_count;
  reg [GFL_SLOTS-1:0] slot_defined;
  reg [GFL_SLOTS*WIDTH-1:0] beat_expected;
  reg [GFL_SLOTS*WIDTH-1:0] beat_defined;

  integer beat_count;
  integer pair_count;
  integer index;
  integer pop_count;

  task check_known;
    input [8*48-1:0] what;
    begin
      for (index = 0; index < GFL_SLOTS; index = index + 1) begin
        if (slot_defined[index] &&
            beat_data[index*WIDTH+:WIDTH] !== beat_expected[index*WIDTH+:WIDTH]) begin
          $display("TEST FAILED: beat_data slot %0d differs %0s at cycle %0d", index, what, cycle);
          errors = errors + 1;
        end
      end
      beat_defined = {
        slot_defined[1] ? beat_data[WIDTH+:WIDTH] : {WIDTH{1'b0}},
        slot_defined[0] ? beat_data[0+:WIDTH] : {WIDTH{1'b0}}
      };
      fold_signature(beat_defined);

      // Landing reads join the queue behind the buffer and the beat takes the head
      for (index = 0; index < landing; index = index + 1) begin
        queue[queued+index] = bank_rdata[((rd_bank_s1+index)%GFL_BANKS)*WIDTH+:WIDTH];
      end
      if (load) begin
        slot_defined = load_count == 2 ? 2'b11 : 2'b01;
        beat_expected[0+:WIDTH] = queue[0];
        beat_expected[WIDTH+:WIDTH] = queue[1];
        beat_count = beat_count + 1;
        pair_count = pair_count + (load_count == 2 ? 1 : 0);
      end
      for (index = 0; index + load_count < queued + landing; index = index + 1) begin
        queue[index] = queue[index+load_count];
      end
      queued  = queued + landing - load_count;

      // New reads are issued with room as gfl_reseq_release grants it
      landing = 0;
      if (queued + landing < BUFFER_DEPTH && ({$random(seed)} % 3) != 0) begin
        landing = (queued < BUFFER_DEPTH - 1 && ({$random(seed)} % 2) == 0) ? 2 : 1;
      end
    end
  endtask

  // The controls follow gfl_reseq_release: a beat of up to two flits from the
  // head of the queue, buffer flits first, and the landing reads not taken
  // pushed behind them.
  task drive_inputs;
    begin
      buffer_head = buffer_head + pop_count[BUFFER_PTR_W-1:0];
      load_count  = 0;
      if (({$random(seed)} % 4) != 0) begin
        load_count = queued + landing >= 2 ? 2 : queued + landing;
      end
      load = load_count != 0;
      from_read = load_count > queued ? load_count - queued : 0;
      pop_count = load_count - from_read;
      push_count = landing - from_read;
      buffer_count = queued;
      rd_bank_s1 = $random(seed);
      for (index = 0; index < GFL_BANKS; index = index + 1) begin
        bank_rdata[index*WIDTH+:WIDTH] = {15{$random(seed)}};
      end
    end
  endtask

  // STIMULUS
  initial begin
    start_bench;
    signature = 32'd0;
    beat_count = 0;
    pair_count = 0;
    queued = 0;
    landing = 0;
    load_count = 0;
    pop_count = 0;
    slot_defined = 2'b00;
    beat_expected = {GFL_SLOTS * WIDTH{1'b0}};

    rd_bank_s1 = {GFL_BANK_W{1'b0}};
    buffer_head = {BUFFER_PTR_W{1'b0}};
    buffer_count = {COUNT_W{1'b0}};
    from_read = {COUNT_W{1'b0}};
    push_count = {COUNT_W{1'b0}};
    load = 1'b0;
    bank_rdata = {GFL_BANKS * WIDTH{1'b0}};

    reset_unit;

    run_random;

    if (pair_count == 0 || beat_count == pair_count) begin
      $display("TEST FAILED: %0d beats, %0d with two flits", beat_count, pair_count);
      errors = errors + 1;
    end
    if (errors == 0) begin
      $display(
          "TEST PASSED: gfl_reseq_slice, %0d cycles, %0d beats, %0d with two flits, signature %h",
          cycle, beat_count, pair_count, signature);
    end
    $finish;
  end

endmodule
