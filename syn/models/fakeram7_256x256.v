// Simulation model of the ASAP7 fakeram7_256x256 macro, one port, no write mask
module fakeram7_256x256 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  7:0] addr_in,
    input  wire [255:0] wd_in,
    output reg  [255:0] rd_out
);

  localparam integer WORDS = 256;

  reg [255:0] mem[0:WORDS-1];
  integer word;

  // The platform gives this macro no function, so we model a common SRAM. The
  // output holds except after a read, which matches rtl/gfl_ram_1rw.v. An
  // unknown enable, write enable or address spoils the whole array.
  always @(posedge clk) begin
    if (ce_in !== 1'b0) begin
      if (ce_in !== 1'b1 || ^we_in === 1'bx || ^addr_in === 1'bx) begin
        for (word = 0; word < WORDS; word = word + 1) begin
          mem[word] <= {256{1'bx}};
        end
        rd_out <= {256{1'bx}};
      end else if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
