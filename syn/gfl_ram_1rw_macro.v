// Single-port RAM wrapper for synthesis, built from fakeram7_256x256 tiles

// The module keeps the name of the behavioural wrapper it replaces
/* verilator lint_off DECLFILENAME */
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
    output wire [ WIDTH-1:0] rdata
);

  localparam integer TILE_W = 256;
  localparam integer TILE_DEPTH = 256;
  localparam integer TILES = (WIDTH + TILE_W - 1) / TILE_W;
  localparam integer PAD_W = TILES * TILE_W;

  genvar tile;
  generate
    if (DEPTH == TILE_DEPTH && ADDR_W == 8) begin : g_macro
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
        fakeram7_256x256 u_ram (
            .clk    (clk),
            .ce_in  (en),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata_pad[tile*TILE_W+:TILE_W]),
            .rd_out (rdata_pad[tile*TILE_W+:TILE_W])
        );
      end

      assign rdata = rdata_pad[WIDTH-1:0];
    end else begin : g_flops
      // Shapes without a macro stay as an array, and the flow refuses any
      // array above its memory size limit.
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem[addr] <= wdata;
          end else begin
            rdata_q <= mem[addr];
          end
        end
      end

      assign rdata = rdata_q;
    end
  endgenerate

endmodule
/* verilator lint_on DECLFILENAME */
