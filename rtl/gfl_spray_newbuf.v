// One bit slice of the sprayer's eight-flit new-flit buffer, held in flops
module gfl_spray_newbuf (
    clk,
    write0_sel,
    write1_sel,
    write0_data,
    write1_data,
    read_ptr0,
    read_ptr1,
    store_ptr0,
    store_ptr1,
    read_data0,
    read_data1,
    store_data0,
    store_data1
);

  `include "gfl_defs.vh"

  localparam integer DEPTH = GFL_NEWBUF_DEPTH;
  localparam integer PTR_W = GFL_NEWBUF_PTR_W;
  localparam integer SLICE_W = GFL_NEWBUF_SLICE_W;

  input wire clk;
  input wire [DEPTH-1:0] write0_sel;  // one entry or none
  input wire [DEPTH-1:0] write1_sel;
  input wire [SLICE_W-1:0] write0_data;
  input wire [SLICE_W-1:0] write1_data;
  input wire [PTR_W-1:0] read_ptr0;  // dispatch, oldest flit
  input wire [PTR_W-1:0] read_ptr1;
  input wire [PTR_W-1:0] store_ptr0;  // replay buffer write
  input wire [PTR_W-1:0] store_ptr1;
  output wire [SLICE_W-1:0] read_data0;
  output wire [SLICE_W-1:0] read_data1;
  output wire [SLICE_W-1:0] store_data0;
  output wire [SLICE_W-1:0] store_data1;

  // ENTRIES
  // Held as one flat register rather than an array, so synthesis keeps it in
  // flops instead of asking for a memory macro.
  reg [DEPTH*SLICE_W-1:0] entries_q;

  genvar entry;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_entry
      always @(posedge clk) begin
        if (write0_sel[entry]) begin
          entries_q[entry*SLICE_W+:SLICE_W] <= write0_data;
        end else if (write1_sel[entry]) begin
          entries_q[entry*SLICE_W+:SLICE_W] <= write1_data;
        end
      end
    end
  endgenerate

  // READ PORTS
  function automatic [SLICE_W-1:0] entry_read;
    input [DEPTH*SLICE_W-1:0] entries;
    input [PTR_W-1:0] index;
    integer slot;
    begin
      entry_read = entries[0+:SLICE_W];
      for (slot = 1; slot < DEPTH; slot = slot + 1) begin
        if (index == slot[PTR_W-1:0]) begin
          entry_read = entries[slot*SLICE_W+:SLICE_W];
        end
      end
    end
  endfunction

  assign read_data0  = entry_read(entries_q, read_ptr0);
  assign read_data1  = entry_read(entries_q, read_ptr1);
  assign store_data0 = entry_read(entries_q, store_ptr0);
  assign store_data1 = entry_read(entries_q, store_ptr1);

endmodule
