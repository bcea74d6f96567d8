// Gate-level reset check of gfl_reseq_bank, run on the RTL and on the routed netlist
`timescale 1ns / 10ps

module tb_gls_reseq_bank;

  `include "gfl_defs.vh"

  localparam integer PORTS = 2;
  localparam [GFL_BANK_W-1:0] BANK = 0;  // the netlist is built with BANK_ID 0
  localparam integer RUN_CYCLES = 600;

  `include "syn/gls/gls_random_run.vh"
  `include "syn/gls/gls_signature.vh"

  // INPUTS
  reg [PORTS-1:0] wr_valid;
  reg [PORTS-1:0] wr_take;
  reg [PORTS*GFL_WIN_IDX_W-1:0] wr_index;
  reg [PORTS*GFL_PAYLOAD_W-1:0] wr_payload;
  reg [PORTS-1:0] rd_take;
  reg [PORTS*GFL_WIN_IDX_W-1:0] rd_index;

  // OUTPUTS
  wire wr_busy;
  wire [GFL_PAYLOAD_W-1:0] rdata;

  gfl_reseq_bank u_dut (
      .clk       (clk),
      .wr_valid  (wr_valid),
      .wr_take   (wr_take),
      .wr_index  (wr_index),
      .wr_payload(wr_payload),
      .rd_take   (rd_take),
      .rd_index  (rd_index),
      .wr_busy   (wr_busy),
      .rdata     (rdata)
  );

  // REFERENCE ARRAY
  // rdata is RAM data (fakeram7_256x256 tiles in the netlist) and is undefined
  // until a written word is read, so it is checked against this array only
  // after such a read. wr_busy is the one control output.
  reg [GFL_PAYLOAD_W-1:0] reference[0:GFL_BANK_DEPTH-1];
  reg [GFL_BANK_DEPTH-1:0] written;
  reg rdata_defined;
  reg [GFL_PAYLOAD_W-1:0] rdata_expected;

  integer write_count;
  integer read_count;
  integer port;
  reg write_hit;
  reg read_hit;
  reg [GFL_BANK_ADDR_W-1:0] write_addr;
  reg [GFL_BANK_ADDR_W-1:0] read_addr;
  reg [GFL_PAYLOAD_W-1:0] write_data;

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
      fold_signature({wr_busy, rdata_defined ? rdata : {GFL_PAYLOAD_W{1'b0}}});

      // Port 1 takes the write and the read when both ports hit the bank
      write_hit = 1'b0;
      read_hit  = 1'b0;
      for (port = 0; port < PORTS; port = port + 1) begin
        if (wr_take[port] && wr_index[port*GFL_WIN_IDX_W+:GFL_BANK_W] == BANK) begin
          write_hit  = 1'b1;
          write_addr = wr_index[port*GFL_WIN_IDX_W+GFL_BANK_W+:GFL_BANK_ADDR_W];
          write_data = wr_payload[port*GFL_PAYLOAD_W+:GFL_PAYLOAD_W];
        end
        if (rd_take[port] && rd_index[port*GFL_WIN_IDX_W+:GFL_BANK_W] == BANK) begin
          read_hit  = 1'b1;
          read_addr = rd_index[port*GFL_WIN_IDX_W+GFL_BANK_W+:GFL_BANK_ADDR_W];
        end
      end

      // A write wins the single port and the output holds
      if (write_hit) begin
        reference[write_addr] = write_data;
        written[write_addr] = 1'b1;
        write_count = write_count + 1;
      end else if (read_hit) begin
        rdata_defined = written[read_addr];
        rdata_expected = reference[read_addr];
        read_count = read_count + (written[read_addr] ? 1 : 0);
      end
    end
  endtask

  // A small set of addresses is used, so that most reads find a written word
  task drive_inputs;
    begin
      for (port = 0; port < PORTS; port = port + 1) begin
        wr_index[port*GFL_WIN_IDX_W+:GFL_WIN_IDX_W]   = {$random(seed)} % 64;
        rd_index[port*GFL_WIN_IDX_W+:GFL_WIN_IDX_W]   = {$random(seed)} % 64;
        wr_payload[port*GFL_PAYLOAD_W+:GFL_PAYLOAD_W] = {30{$random(seed)}};
      end
      wr_valid[0] = ({$random(seed)} % 2) == 0;
      wr_valid[1] = wr_valid[0] && ({$random(seed)} % 2) == 0;
      wr_take = wr_valid & $random(seed);
      rd_take[0] = ({$random(seed)} % 2) == 0;
      rd_take[1] = rd_take[0] && ({$random(seed)} % 2) == 0;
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
    rdata_expected = {GFL_PAYLOAD_W{1'b0}};

    wr_valid = {PORTS{1'b0}};
    wr_take = {PORTS{1'b0}};
    wr_index = {PORTS * GFL_WIN_IDX_W{1'b0}};
    wr_payload = {PORTS * GFL_PAYLOAD_W{1'b0}};
    rd_take = {PORTS{1'b0}};
    rd_index = {PORTS * GFL_WIN_IDX_W{1'b0}};

    reset_unit;

    run_random;

    if (write_count == 0 || read_count == 0) begin
      $display("TEST FAILED: %0d writes, %0d reads of written words", write_count, read_count);
      errors = errors + 1;
    end
    if (errors == 0) begin
      $display("TEST PASSED: gfl_reseq_bank, %0d cycles, %0d writes, %0d reads, signature %h",
               cycle, write_count, read_count, signature);
    end
    $finish;
  end

endmodule
