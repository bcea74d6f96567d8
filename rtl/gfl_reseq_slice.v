// Resequencer output data path for one slice of the payload bits
module gfl_reseq_slice #(
    parameter integer WIDTH = 480
) (
    clk,
    rd_bank_s1,
    buffer_head,
    buffer_count,
    from_read,
    push_count,
    load,
    bank_rdata,
    beat_data
);

  `include "gfl_defs.vh"

  localparam integer BUFFER_DEPTH = 4;
  localparam integer BUFFER_PTR_W = 2;
  localparam integer COUNT_W = 3;  // holds 0 to BUFFER_DEPTH
  localparam [GFL_BANK_W-1:0] BANK_ONE = 1;
  localparam [BUFFER_PTR_W-1:0] PTR_ONE = 1;
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam [COUNT_W-1:0] COUNT_TWO = 2;

  input wire clk;
  input wire [GFL_BANK_W-1:0] rd_bank_s1;  // bank of the first read landing
  input wire [BUFFER_PTR_W-1:0] buffer_head;
  input wire [COUNT_W-1:0] buffer_count;
  input wire [COUNT_W-1:0] from_read;  // beat flits taken straight from the reads
  input wire [COUNT_W-1:0] push_count;
  input wire load;
  input wire [GFL_BANKS*WIDTH-1:0] bank_rdata;
  output wire [GFL_SLOTS*WIDTH-1:0] beat_data;

  // READ STAGE
  wire [WIDTH-1:0] bank_flit[0:GFL_BANKS-1];

  genvar bank;
  generate
    for (bank = 0; bank < GFL_BANKS; bank = bank + 1) begin : g_bank
      assign bank_flit[bank] = bank_rdata[bank*WIDTH+:WIDTH];
    end
  endgenerate

  wire [GFL_BANK_W-1:0] rd_bank1_s1 = rd_bank_s1 + BANK_ONE;
  wire [WIDTH-1:0] rd_flit0_s1 = bank_flit[rd_bank_s1];
  wire [WIDTH-1:0] rd_flit1_s1 = bank_flit[rd_bank1_s1];

  // OUTPUT BUFFER
  reg [WIDTH-1:0] buffer_q[0:BUFFER_DEPTH-1];

  wire [BUFFER_PTR_W-1:0] head_next = buffer_head + PTR_ONE;
  wire [BUFFER_PTR_W-1:0] tail = buffer_head + buffer_count[BUFFER_PTR_W-1:0];
  wire [BUFFER_PTR_W-1:0] tail_next = tail + PTR_ONE;
  wire [WIDTH-1:0] push0 = (from_read == {COUNT_W{1'b0}}) ? rd_flit0_s1 : rd_flit1_s1;

  always @(posedge clk) begin
    if (push_count != {COUNT_W{1'b0}}) begin
      buffer_q[tail] <= push0;
    end
    if (push_count == COUNT_TWO) begin
      buffer_q[tail_next] <= rd_flit1_s1;
    end
  end

  // CLIENT BEAT
  reg [GFL_SLOTS*WIDTH-1:0] out_data_q;

  wire [WIDTH-1:0] slot0 = (buffer_count != {COUNT_W{1'b0}}) ? buffer_q[buffer_head] : rd_flit0_s1;
  wire [WIDTH-1:0] slot1 = (buffer_count >= COUNT_TWO) ? buffer_q[head_next] :
      ((buffer_count == COUNT_ONE) ? rd_flit0_s1 : rd_flit1_s1);

  always @(posedge clk) begin
    if (load) begin
      out_data_q <= {slot1, slot0};
    end
  end

  assign beat_data = out_data_q;

endmodule
