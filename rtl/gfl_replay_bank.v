// Replay buffer RAM bank for the numbers whose low bits equal BANK_ID
module gfl_replay_bank #(
    parameter integer BANK_ID = 0
) (
    clk,
    wr_valid,
    wr_slot,
    wr_flit,
    read,
    read_slot,
    wr_busy,
    rdata
);

  `include "gfl_defs.vh"

  localparam integer PORTS = 2;
  localparam [GFL_BANK_W-1:0] BANK = BANK_ID[GFL_BANK_W-1:0];

  input wire clk;
  input wire [PORTS-1:0] wr_valid;
  input wire [PORTS*GFL_WIN_IDX_W-1:0] wr_slot;
  input wire [PORTS*GFL_FLIT_W-1:0] wr_flit;
  input wire read;
  input wire [GFL_WIN_IDX_W-1:0] read_slot;
  output wire wr_busy;
  output wire [GFL_FLIT_W-1:0] rdata;

  // PORT FIELDS
  wire [GFL_WIN_IDX_W-1:0] wr_slot0 = wr_slot[0+:GFL_WIN_IDX_W];
  wire [GFL_WIN_IDX_W-1:0] wr_slot1 = wr_slot[GFL_WIN_IDX_W+:GFL_WIN_IDX_W];
  wire [GFL_FLIT_W-1:0] wr_flit0 = wr_flit[0+:GFL_FLIT_W];
  wire [GFL_FLIT_W-1:0] wr_flit1 = wr_flit[GFL_FLIT_W+:GFL_FLIT_W];

  // BANK SELECT
  wire write0 = wr_valid[0] && (wr_slot0[GFL_BANK_W-1:0] == BANK);
  wire write1 = wr_valid[1] && (wr_slot1[GFL_BANK_W-1:0] == BANK);
  wire read_here = read && (read_slot[GFL_BANK_W-1:0] == BANK);
  wire [GFL_BANK_ADDR_W-1:0] addr = write1 ? wr_slot1[GFL_WIN_IDX_W-1:GFL_BANK_W] :
      (write0 ? wr_slot0[GFL_WIN_IDX_W-1:GFL_BANK_W] : read_slot[GFL_WIN_IDX_W-1:GFL_BANK_W]);

  assign wr_busy = write0 || write1;

  gfl_ram_1rw #(
      .DEPTH (GFL_BANK_DEPTH),
      .WIDTH (GFL_FLIT_W),
      .ADDR_W(GFL_BANK_ADDR_W)
  ) u_ram (
      .clk  (clk),
      .en   (write0 || write1 || read_here),
      .we   (write0 || write1),
      .addr (addr),
      .wdata(write1 ? wr_flit1 : wr_flit0),
      .rdata(rdata)
  );

endmodule
