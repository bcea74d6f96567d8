// Simulation model of the ASAP7 fakeregfile_128x64 macro, one read and one write port
module fakeregfile_128x64 (
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in,
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 6:0] raddr_in,
    output reg  [63:0] rdata_out
);

  localparam integer WORDS = 128;

  reg [63:0] mem[0:WORDS-1];
  integer word;

  // The platform gives this macro no function, so we model a common register
  // file. A read of the word written at the same edge returns the old word,
  // which matches rtl/gfl_ram_1r1w.v. An unknown write enable or write address
  // spoils the whole array, and an unknown read control spoils the output.

  // WRITE PORT
  always @(posedge wclk) begin
    if (wen_in !== 1'b0) begin
      if (wen_in !== 1'b1 || ^waddr_in === 1'bx) begin
        for (word = 0; word < WORDS; word = word + 1) begin
          mem[word] <= {64{1'bx}};
        end
      end else begin
        mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
      end
    end
  end

  // READ PORT
  always @(posedge rclk) begin
    if (ren_in !== 1'b0) begin
      if (ren_in !== 1'b1 || ^raddr_in === 1'bx) begin
        rdata_out <= {64{1'bx}};
      end else begin
        rdata_out <= mem[raddr_in];
      end
    end
  end

endmodule
