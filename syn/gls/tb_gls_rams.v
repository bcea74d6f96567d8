// Random check of the RAM wrappers against a reference array, run on both wrapper versions
`timescale 1ns / 10ps

module tb_gls_rams;

  localparam real HALF_PERIOD = 1.389;
  localparam integer OPERATIONS = 4000;
  localparam integer WIDE = 960;
  localparam integer NARROW = 160;

  reg clk;

  // ONE-PORT RAM (resequencer bank shape)
  reg single_en;
  reg single_we;
  reg [7:0] single_addr;
  reg [WIDE-1:0] single_wdata;
  wire [WIDE-1:0] single_rdata;
  reg [WIDE-1:0] single_model[0:255];
  reg [WIDE-1:0] single_expected;
  reg single_known;

  // TWO-PORT RAM (decoder buffer shape)
  reg dual_wen;
  reg [6:0] dual_waddr;
  reg [NARROW-1:0] dual_wdata;
  reg dual_ren;
  reg [6:0] dual_raddr;
  wire [NARROW-1:0] dual_rdata;
  reg [NARROW-1:0] dual_model[0:127];
  reg [NARROW-1:0] dual_expected;
  reg dual_known;

  gfl_ram_1rw #(
      .DEPTH (256),
      .WIDTH (WIDE),
      .ADDR_W(8)
  ) u_single (
      .clk  (clk),
      .en   (single_en),
      .we   (single_we),
      .addr (single_addr),
      .wdata(single_wdata),
      .rdata(single_rdata)
  );

  gfl_ram_1r1w #(
      .DEPTH (128),
      .WIDTH (NARROW),
      .ADDR_W(7)
  ) u_dual (
      .clk  (clk),
      .wen  (dual_wen),
      .waddr(dual_waddr),
      .wdata(dual_wdata),
      .ren  (dual_ren),
      .raddr(dual_raddr),
      .rdata(dual_rdata)
  );

  integer seed;
  integer operation;
  integer word;
  integer errors;
  reg [31:0] draw;

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  // Wide random words from 32-bit pieces
  task random_wide;
    output [WIDE-1:0] value;
    integer piece;
    begin
      for (piece = 0; piece < WIDE / 32; piece = piece + 1) begin
        value[piece*32+:32] = {$random(seed)};
      end
    end
  endtask

  task random_narrow;
    output [NARROW-1:0] value;
    integer piece;
    begin
      for (piece = 0; piece < NARROW / 32; piece = piece + 1) begin
        value[piece*32+:32] = {$random(seed)};
      end
    end
  endtask

  initial begin
    errors = 0;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    single_en = 1'b0;
    single_we = 1'b0;
    single_addr = 8'd0;
    single_wdata = {WIDE{1'b0}};
    dual_wen = 1'b0;
    dual_waddr = 7'd0;
    dual_wdata = {NARROW{1'b0}};
    dual_ren = 1'b0;
    dual_raddr = 7'd0;
    single_known = 1'b0;
    dual_known = 1'b0;

    // Fill both arrays so every later read is defined
    for (word = 0; word < 256; word = word + 1) begin
      @(posedge clk);
      #0.2;
      single_en   = 1'b1;
      single_we   = 1'b1;
      single_addr = word[7:0];
      random_wide(single_wdata);
      single_model[word] = single_wdata;
      dual_wen = word < 128;
      dual_waddr = word[6:0];
      random_narrow(dual_wdata);
      if (word < 128) begin
        dual_model[word] = dual_wdata;
      end
    end

    // Random traffic, each result checked just after the edge that reads it
    for (operation = 0; operation < OPERATIONS; operation = operation + 1) begin
      @(posedge clk);
      #0.2;
      if (single_known && single_rdata !== single_expected) begin
        $display("TEST FAILED: one-port read at %0d", operation);
        errors = errors + 1;
      end
      if (dual_known && dual_rdata !== dual_expected) begin
        $display("TEST FAILED: two-port read at %0d", operation);
        errors = errors + 1;
      end

      draw = {$random(seed)};
      single_en = draw[1:0] != 2'd0;
      single_we = draw[2];
      single_addr = draw[15:8];
      random_wide(single_wdata);
      if (single_en && !single_we) begin
        single_expected = single_model[single_addr];
        single_known = 1'b1;
      end
      if (single_en && single_we) begin
        single_model[single_addr] = single_wdata;
      end

      // A read of the word being written returns the old word
      draw = {$random(seed)};
      dual_wen = draw[0];
      dual_ren = draw[1];
      dual_waddr = draw[14:8];
      dual_raddr = (draw[4:2] == 3'd0) ? draw[14:8] : draw[22:16];
      random_narrow(dual_wdata);
      if (dual_ren) begin
        dual_expected = dual_model[dual_raddr];
        dual_known = 1'b1;
      end
      if (dual_wen) begin
        dual_model[dual_waddr] = dual_wdata;
      end
    end

    if (errors == 0) begin
      $display("TEST PASSED: RAM wrappers, %0d operations", OPERATIONS);
    end
    $finish;
  end

endmodule
