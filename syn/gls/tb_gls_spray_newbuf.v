// Gate-level reset check of gfl_spray_newbuf, run on the RTL and on the routed netlist
`timescale 1ns / 10ps

module tb_gls_spray_newbuf;

  `include "gfl_defs.vh"

  localparam integer DEPTH = GFL_NEWBUF_DEPTH;
  localparam integer PTR_W = GFL_NEWBUF_PTR_W;
  localparam integer SLICE_W = GFL_NEWBUF_SLICE_W;
  localparam integer READ_PORTS = 4;
  localparam integer RUN_CYCLES = 600;

  `include "syn/gls/gls_random_run.vh"
  `include "syn/gls/gls_signature.vh"

  // INPUTS
  reg  [  DEPTH-1:0] write0_sel;
  reg  [  DEPTH-1:0] write1_sel;
  reg  [SLICE_W-1:0] write0_data;
  reg  [SLICE_W-1:0] write1_data;
  reg  [  PTR_W-1:0] read_ptr0;
  reg  [  PTR_W-1:0] read_ptr1;
  reg  [  PTR_W-1:0] store_ptr0;
  reg  [  PTR_W-1:0] store_ptr1;

  // OUTPUTS
  wire [SLICE_W-1:0] read_data0;
  wire [SLICE_W-1:0] read_data1;
  wire [SLICE_W-1:0] store_data0;
  wire [SLICE_W-1:0] store_data1;

  gfl_spray_newbuf u_dut (
      .clk        (clk),
      .write0_sel (write0_sel),
      .write1_sel (write1_sel),
      .write0_data(write0_data),
      .write1_data(write1_data),
      .read_ptr0  (read_ptr0),
      .read_ptr1  (read_ptr1),
      .store_ptr0 (store_ptr0),
      .store_ptr1 (store_ptr1),
      .read_data0 (read_data0),
      .read_data1 (read_data1),
      .store_data0(store_data0),
      .store_data1(store_data1)
  );

  // REFERENCE ENTRIES
  // The buffer has no reset and no control output. Each read port is data
  // and is checked against these entries only when it points at an entry
  // written since power-up.
  reg [SLICE_W-1:0] reference[0:DEPTH-1];
  reg [DEPTH-1:0] written;

  wire [READ_PORTS*PTR_W-1:0] pointers = {store_ptr1, store_ptr0, read_ptr1, read_ptr0};
  wire [READ_PORTS*SLICE_W-1:0] read_all = {store_data1, store_data0, read_data1, read_data0};

  integer write_count;
  integer read_count;
  integer port;
  integer entry;
  reg [READ_PORTS*SLICE_W-1:0] defined_all;

  task check_known;
    input [8*48-1:0] what;
    begin
      defined_all = {READ_PORTS * SLICE_W{1'b0}};
      for (port = 0; port < READ_PORTS; port = port + 1) begin
        entry = pointers[port*PTR_W+:PTR_W];
        if (written[entry]) begin
          defined_all[port*SLICE_W+:SLICE_W] = read_all[port*SLICE_W+:SLICE_W];
          read_count = read_count + 1;
          if (read_all[port*SLICE_W+:SLICE_W] !== reference[entry]) begin
            $display("TEST FAILED: read port %0d differs from entry %0d %0s at cycle %0d", port,
                     entry, what, cycle);
            errors = errors + 1;
          end
        end
      end
      fold_signature(defined_all);

      // Write port 0 wins an entry that both ports select
      for (entry = 0; entry < DEPTH; entry = entry + 1) begin
        if (write0_sel[entry]) begin
          reference[entry] = write0_data;
          written[entry] = 1'b1;
          write_count = write_count + 1;
        end else if (write1_sel[entry]) begin
          reference[entry] = write1_data;
          written[entry] = 1'b1;
          write_count = write_count + 1;
        end
      end
    end
  endtask

  // Each write port selects one entry or none
  task drive_inputs;
    begin
      write0_sel  = ({$random(seed)} % 3) == 0 ? 1 << ({$random(seed)} % DEPTH) : {DEPTH{1'b0}};
      write1_sel  = ({$random(seed)} % 3) == 0 ? 1 << ({$random(seed)} % DEPTH) : {DEPTH{1'b0}};
      write0_data = {8{$random(seed)}};
      write1_data = {8{$random(seed)}};
      read_ptr0   = $random(seed);
      read_ptr1   = read_ptr0 + 1;
      store_ptr0  = $random(seed);
      store_ptr1  = $random(seed);
    end
  endtask

  // STIMULUS
  initial begin
    start_bench;
    signature = 32'd0;
    write_count = 0;
    read_count = 0;
    written = {DEPTH{1'b0}};

    write0_sel = {DEPTH{1'b0}};
    write1_sel = {DEPTH{1'b0}};
    write0_data = {SLICE_W{1'b0}};
    write1_data = {SLICE_W{1'b0}};
    read_ptr0 = {PTR_W{1'b0}};
    read_ptr1 = {PTR_W{1'b0}};
    store_ptr0 = {PTR_W{1'b0}};
    store_ptr1 = {PTR_W{1'b0}};

    reset_unit;

    run_random;

    if (write_count == 0 || read_count == 0) begin
      $display("TEST FAILED: %0d writes, %0d reads of written entries", write_count, read_count);
      errors = errors + 1;
    end
    if (errors == 0) begin
      $display("TEST PASSED: gfl_spray_newbuf, %0d cycles, %0d writes, %0d reads, signature %h",
               cycle, write_count, read_count, signature);
    end
    $finish;
  end

endmodule
