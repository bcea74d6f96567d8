// Resequencer RAM bank for the numbers whose low bits equal BANK_ID
module gfl_reseq_bank #(
    parameter integer BANK_ID = 0
) (
    clk,
    wr_valid,
    wr_take,
    wr_index,
    wr_payload,
    rd_take,
    rd_index,
    wr_busy,
    rdata
);

  `include "gfl_defs.vh"

  localparam integer PORTS = 2;
  localparam [GFL_BANK_W-1:0] BANK = BANK_ID[GFL_BANK_W-1:0];

  input wire clk;
  input wire [PORTS-1:0] wr_valid;  // offered, taken or not
  input wire [PORTS-1:0] wr_take;
  input wire [PORTS*GFL_WIN_IDX_W-1:0] wr_index;
  input wire [PORTS*GFL_PAYLOAD_W-1:0] wr_payload;
  input wire [PORTS-1:0] rd_take;
  input wire [PORTS*GFL_WIN_IDX_W-1:0] rd_index;
  output wire wr_busy;
  output wire [GFL_PAYLOAD_W-1:0] rdata;

  // PORT FIELDS
  wire [GFL_WIN_IDX_W-1:0] wr_index0 = wr_index[0+:GFL_WIN_IDX_W];
  wire [GFL_WIN_IDX_W-1:0] wr_index1 = wr_index[GFL_WIN_IDX_W+:GFL_WIN_IDX_W];
  wire [GFL_WIN_IDX_W-1:0] rd_index0 = rd_index[0+:GFL_WIN_IDX_W];
  wire [GFL_WIN_IDX_W-1:0] rd_index1 = rd_index[GFL_WIN_IDX_W+:GFL_WIN_IDX_W];
  wire [GFL_PAYLOAD_W-1:0] wr_payload0 = wr_payload[0+:GFL_PAYLOAD_W];
  wire [GFL_PAYLOAD_W-1:0] wr_payload1 = wr_payload[GFL_PAYLOAD_W+:GFL_PAYLOAD_W];

  // BANK SELECT
  wire hit0 = wr_take[0] && (wr_index0[GFL_BANK_W-1:0] == BANK);
  wire hit1 = wr_take[1] && (wr_index1[GFL_BANK_W-1:0] == BANK);
  wire write = hit0 || hit1;
  wire read0 = rd_take[0] && (rd_index0[GFL_BANK_W-1:0] == BANK);
  wire read1 = rd_take[1] && (rd_index1[GFL_BANK_W-1:0] == BANK);

  // The busy flag looks at offered writes, so the release read does not wait
  // for the window check of the same cycle.
  assign wr_busy = (wr_valid[0] && (wr_index0[GFL_BANK_W-1:0] == BANK)) ||
      (wr_valid[1] && (wr_index1[GFL_BANK_W-1:0] == BANK));

  // ADDRESS AND DATA
  wire [GFL_BANK_ADDR_W-1:0] wr_addr = hit1 ? wr_index1[GFL_WIN_IDX_W-1:GFL_BANK_W] :
      wr_index0[GFL_WIN_IDX_W-1:GFL_BANK_W];
  wire [GFL_BANK_ADDR_W-1:0] rd_addr = read1 ? rd_index1[GFL_WIN_IDX_W-1:GFL_BANK_W] :
      rd_index0[GFL_WIN_IDX_W-1:GFL_BANK_W];

  gfl_ram_1rw #(
      .DEPTH (GFL_BANK_DEPTH),
      .WIDTH (GFL_PAYLOAD_W),
      .ADDR_W(GFL_BANK_ADDR_W)
  ) u_ram (
      .clk  (clk),
      .en   (write || read0 || read1),
      .we   (write),
      .addr (write ? wr_addr : rd_addr),
      .wdata(hit1 ? wr_payload1 : wr_payload0),
      .rdata(rdata)
  );

endmodule
