// Lane codeword syndromes, 16 symbols per beat
module gfl_rs_syndrome (
    clk,
    rst_n,
    clear,
    beat_valid,
    beat_start,
    beat_last,
    beat_data,
    syn,
    syn_done,
    syn_zero
);

  `include "gfl_defs.vh"
  `include "gfl_gf_tables.vh"

  localparam integer SYN_W = GFL_PAR_SYMS * GFL_SYM_W;
  localparam integer TERM_W = GFL_BEAT_W + GFL_SYM_W;  // beat and old syndrome

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire beat_valid;
  input wire beat_start;
  input wire beat_last;
  input wire [GFL_BEAT_W-1:0] beat_data;
  output reg [SYN_W-1:0] syn;
  output reg syn_done;  // syn holds the syndromes of a whole codeword
  output wire syn_zero;

  wire [SYN_W-1:0] syn_next;

  genvar j;
  genvar k;

  // HORNER STEP
  // S_j becomes S_j * alpha^(16j) plus the beat evaluated at alpha^j. The old
  // syndrome is masked on beat 0.
  generate
    for (j = 0; j < GFL_PAR_SYMS; j = j + 1) begin : g_syn
      wire [TERM_W-1:0] terms;
      assign terms = {syn[j*GFL_SYM_W+:GFL_SYM_W] & {GFL_SYM_W{~beat_start}}, beat_data};
      for (k = 0; k < GFL_SYM_W; k = k + 1) begin : g_bit
        localparam integer BIT = j * GFL_SYM_W + k;
        assign syn_next[BIT] = ^(GFL_RS_SYNDROME_MASK[BIT*TERM_W+:TERM_W] & terms);
      end
    end
  endgenerate

  // The syndromes are reset although beat 0 masks them. Synthesis folds the
  // mask and the beat_valid hold into shared gates, and the cell models then
  // leave a bit of the first codeword unknown in gate-level simulation.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      syn <= {SYN_W{1'b0}};
    end else if (beat_valid) begin
      syn <= syn_next;
    end
  end

  // CODEWORD DONE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      syn_done <= 1'b0;
    end else begin
      syn_done <= beat_valid && beat_last && !clear;
    end
  end

  assign syn_zero = ~|syn;

endmodule
