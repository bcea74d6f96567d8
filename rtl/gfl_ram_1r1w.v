// Two-port RAM wrapper, one read and one write port, one-cycle read
module gfl_ram_1r1w #(
    parameter integer DEPTH  = 128,
    parameter integer WIDTH  = 160,
    parameter integer ADDR_W = 7
) (
    input  wire              clk,
    input  wire              wen,
    input  wire [ADDR_W-1:0] waddr,
    input  wire [ WIDTH-1:0] wdata,
    input  wire              ren,
    input  wire [ADDR_W-1:0] raddr,
    output reg  [ WIDTH-1:0] rdata
);

  // BEHAVIOURAL ARRAY
  // A read of the address written in the same cycle returns the old word.
  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (wen) begin
      mem[waddr] <= wdata;
    end
    if (ren) begin
      rdata <= mem[raddr];
    end
  end

endmodule
