// Single-port RAM wrapper with a one-cycle read
module gfl_ram_1rw #(
    parameter integer DEPTH  = 256,
    parameter integer WIDTH  = 1024,
    parameter integer ADDR_W = 8
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output reg  [ WIDTH-1:0] rdata
);

  // BEHAVIOURAL ARRAY
  // Synthesis maps this wrapper to the platform's fakeram macros.
  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem[addr] <= wdata;
      end else begin
        rdata <= mem[addr];
      end
    end
  end

endmodule
