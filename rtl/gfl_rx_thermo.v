// Thermometer decode of a window index over the 1024 index positions
module gfl_rx_thermo (
    value,
    at_or_above
);

  `include "gfl_defs.vh"

  localparam integer PART_W = GFL_WIN_IDX_W / 2;
  localparam integer PART_SIZE = 1 << PART_W;

  input wire [GFL_WIN_IDX_W-1:0] value;
  output wire [GFL_WINDOW_MAX-1:0] at_or_above;  // bit i set when i >= value

  // Index i splits into a row (high half) and a column (low half), so the
  // 1024 comparisons share two 32-way decodes.
  wire [PART_W-1:0] value_row = value[GFL_WIN_IDX_W-1:PART_W];
  wire [PART_W-1:0] value_col = value[PART_W-1:0];
  wire [PART_SIZE-1:0] row_equal;
  wire [PART_SIZE-1:0] col_equal;
  wire [PART_SIZE-1:0] row_above;
  wire [PART_SIZE-1:0] col_at_or_above;

  genvar part;
  genvar row;
  genvar col;
  generate
    for (part = 0; part < PART_SIZE; part = part + 1) begin : g_decode
      localparam [PART_W-1:0] PART = part;
      localparam [PART_SIZE-1:0] BELOW = (1 << part) - 1;
      localparam [PART_SIZE-1:0] UP_TO = (2 << part) - 1;

      assign row_equal[part] = (value_row == PART);
      assign col_equal[part] = (value_col == PART);
      assign row_above[part] = |(row_equal & BELOW);
      assign col_at_or_above[part] = |(col_equal & UP_TO);
    end

    for (row = 0; row < PART_SIZE; row = row + 1) begin : g_row
      for (col = 0; col < PART_SIZE; col = col + 1) begin : g_col
        assign at_or_above[row*PART_SIZE+col] = row_above[row] ||
            (row_equal[row] && col_at_or_above[col]);
      end
    end
  endgenerate

endmodule
