// Gate-level reset check of gfl_replay_bank, run on the RTL and on the routed netlist
`timescale 1ns / 10ps

module tb_gls_replay_bank;

  `include "gfl_defs.vh"

  localparam integer PORTS = 2;
  localparam [GFL_BANK_W-1:0] BANK = 0;  // the netlist is built with BANK_ID 0
  localparam integer RUN_CYCLES = 600;

  `include "syn/gls/gls_random_run.vh"
  `include "syn/gls/gls_signature.vh"

  // INPUTS
  reg [PORTS-1:0] wr_valid;
  reg [PORTS*GFL_WIN_IDX_W-1:0] wr_slot;
  reg [PORTS*GFL_FLIT_W-1:0] wr_flit;
  reg read;
  reg [GFL_WIN_IDX_W-1:0] read_slot;

  // OUTPUTS
  wire wr_busy;
  wire [GFL_FLIT_W-1:0] rdata;

  gfl_replay_bank u_dut (
      .clk      (clk),
      .wr_valid (wr_valid),
      .wr_slot  (wr_slot),
      .wr_flit  (wr_flit),
      .read     (read),
      .read_slot(read_slot),
      .wr_busy  (wr_busy),
      .rdata    (rdata)
  );

  // REFERENCE ARRAY
  // rdata is RAM data (fakeram7_256x256 tiles in the netlist) and is undefined
  // until a written word is read, so it is checked against this array only
  // after such a read. wr_busy is the one control output.
  reg [GFL_FLIT_W-1:0] reference[0:GFL_BANK_DEPTH-1];
  reg [GFL_BANK_DEPTH-1:0] written;
  reg rdata_defined;
  reg [GFL_FLIT_W-1:0] rdata_expected;

  integer write_count;
  integer read_count;
  integer port;
  reg write_hit;
  reg [GFL_BANK_ADDR_W-1:0] write_addr;
  reg [GFL_BANK_ADDR_W-1:0] read_addr;
  reg [GFL_FLIT_W-1:0] write_data;

  task check_known;
    input [8*48-1:0] what;
    begin
      if (wr_busy === 1'bx || wr_busy === 1'bz) begin
        $display("TEST FAILED: wr_busy unknown %0s at cycle %0d", what, cycle);
        errors = errors + 1;
      end else if (rdata_defined && (rdata !== rdata_expected)) begin
        $display("TEST FAILED: rdata differs from the written word at cycle %0d", cycle);
        errors = errors + 1;
      end
      fold_signature({wr_busy, rdata_defined ? rdata : {GFL_FLIT_W{1'b0}}});

      // Port 1 takes the single RAM port when both ports write the bank
      write_hit = 1'b0;
      for (port = 0; port < PORTS; port = port + 1) begin
        if (wr_valid[port] && wr_slot[port*GFL_WIN_IDX_W+:GFL_BANK_W] == BANK) begin
          write_hit  = 1'b1;
          write_addr = wr_slot[port*GFL_WIN_IDX_W+GFL_BANK_W+:GFL_BANK_ADDR_W];
          write_data = wr_flit[port*GFL_FLIT_W+:GFL_FLIT_W];
        end
      end
      read_addr = read_slot[GFL_WIN_IDX_W-1:GFL_BANK_W];

      // A write wins and the output holds
      if (write_hit) begin
        reference[write_addr] = write_data;
        written[write_addr] = 1'b1;
        write_count = write_count + 1;
      end else if (read && read_slot[GFL_BANK_W-1:0] == BANK) begin
        rdata_defined = written[read_addr];
        rdata_expected = reference[read_addr];
        read_count = read_count + (written[read_addr] ? 1 : 0);
      end
    end
  endtask

  // A small set of slots is used, so that most reads find a written word
  task drive_inputs;
    begin
      for (port = 0; port < PORTS; port = port + 1) begin
        wr_slot[port*GFL_WIN_IDX_W+:GFL_WIN_IDX_W] = {$random(seed)} % 64;
        wr_flit[port*GFL_FLIT_W+:GFL_FLIT_W] = {32{$random(seed)}};
      end
      wr_valid[0] = ({$random(seed)} % 3) == 0;
      wr_valid[1] = wr_valid[0] && ({$random(seed)} % 2) == 0;
      read = ({$random(seed)} % 2) == 0;
      read_slot = {$random(seed)} % 64;
    end
  endtask

  // STIMULUS
  initial begin
    start_bench;
    signature = 32'd0;
    write_count = 0;
    read_count = 0;
    written = {GFL_BANK_DEPTH{1'b0}};
    rdata_defined = 1'b0;
    rdata_expected = {GFL_FLIT_W{1'b0}};

    wr_valid = {PORTS{1'b0}};
    wr_slot = {PORTS * GFL_WIN_IDX_W{1'b0}};
    wr_flit = {PORTS * GFL_FLIT_W{1'b0}};
    read = 1'b0;
    read_slot = {GFL_WIN_IDX_W{1'b0}};

    reset_unit;

    run_random;

    if (write_count == 0 || read_count == 0) begin
      $display("TEST FAILED: %0d writes, %0d reads of written words", write_count, read_count);
      errors = errors + 1;
    end
    if (errors == 0) begin
      $display("TEST PASSED: gfl_replay_bank, %0d cycles, %0d writes, %0d reads, signature %h",
               cycle, write_count, read_count, signature);
    end
    $finish;
  end

endmodule
