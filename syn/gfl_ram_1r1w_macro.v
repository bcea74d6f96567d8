// Two-port RAM wrapper for synthesis, built from fakeregfile_128x64 tiles

// The module keeps the name of the behavioural wrapper it replaces
/* verilator lint_off DECLFILENAME */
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
    output wire [ WIDTH-1:0] rdata
);

  localparam integer TILE_W = 64;
  localparam integer TILE_DEPTH = 128;
  localparam integer TILES = (WIDTH + TILE_W - 1) / TILE_W;
  localparam integer PAD_W = TILES * TILE_W;

  genvar tile;
  generate
    if (DEPTH == TILE_DEPTH && ADDR_W == 7) begin : g_macro
      wire [PAD_W-1:0] wdata_pad;
      // Spare bits of the last tile are read but never used
      /* verilator lint_off UNUSEDSIGNAL */
      wire [PAD_W-1:0] rdata_pad;
      /* verilator lint_on UNUSEDSIGNAL */

      // Unused bits of the last tile are written as zero
      if (PAD_W > WIDTH) begin : g_pad
        assign wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, wdata};
      end else begin : g_full
        assign wdata_pad = wdata;
      end

      for (tile = 0; tile < TILES; tile = tile + 1) begin : g_tile
        fakeregfile_128x64 u_ram (
            .wclk     (clk),
            .wen_in   (wen),
            .waddr_in (waddr),
            .wdata_in (wdata_pad[tile*TILE_W+:TILE_W]),
            .wmask_in ({TILE_W{1'b1}}),
            .rclk     (clk),
            .ren_in   (ren),
            .raddr_in (raddr),
            .rdata_out(rdata_pad[tile*TILE_W+:TILE_W])
        );
      end

      assign rdata = rdata_pad[WIDTH-1:0];
    end else begin : g_flops
      // Shapes without a macro stay as an array, and the flow refuses any
      // array above its memory size limit.
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (wen) begin
          mem[waddr] <= wdata;
        end
        if (ren) begin
          rdata_q <= mem[raddr];
        end
      end

      assign rdata = rdata_q;
    end
  endgenerate

endmodule
/* verilator lint_on DECLFILENAME */
