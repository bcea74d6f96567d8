// Error locator root count and codeword verdict
module gfl_rs_roots (
    clk,
    rst_n,
    clear,
    load,
    lambda,
    omega,
    err_len,
    err_len_over,
    handoff,
    lambda_start,
    omega_start,
    verdict_uncorr,
    verdict_count
);

  `include "gfl_defs.vh"
  `include "gfl_gf_tables.vh"

  localparam integer LAMBDA_TERMS = GFL_T + 1;
  localparam integer LAMBDA_W = LAMBDA_TERMS * GFL_SYM_W;
  localparam integer OMEGA_W = GFL_T * GFL_SYM_W;
  localparam integer ROOT_SUM_W = 10;  // up to 544 roots
  localparam [GFL_BEAT_IDX_W-1:0] LAST_STEP = GFL_CW_BEATS[GFL_BEAT_IDX_W-1:0] - 1'b1;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire load;
  input wire [LAMBDA_W-1:0] lambda;
  input wire [OMEGA_W-1:0] omega;
  input wire [3:0] err_len;
  input wire err_len_over;
  output wire handoff;  // last scan cycle, the start values are valid
  output reg [LAMBDA_W-1:0] lambda_start;
  output reg [OMEGA_W-1:0] omega_start;
  output reg verdict_uncorr;
  output reg [3:0] verdict_count;

  reg scan_active;
  reg [GFL_BEAT_IDX_W-1:0] scan_step;
  reg [3:0] scan_len;
  reg scan_over;
  reg [3:0] final_len;
  reg final_over;
  reg root_valid;
  reg root_first;
  reg root_last;
  reg [GFL_BEAT_SYMS-1:0] root_flags;
  reg [ROOT_SUM_W-1:0] root_sum;

  wire [LAMBDA_W-1:0] lambda_load;
  wire [LAMBDA_W-1:0] lambda_back;
  wire [OMEGA_W-1:0] omega_load;
  wire [GFL_BEAT_SYMS-1:0] is_root;
  wire [4:0] beat_roots;
  wire [ROOT_SUM_W-1:0] root_total;

  genvar i;
  genvar m;
  genvar k;

  // LOAD AND BACKWARD STEP
  // The scan runs from beat 33 down to beat 0, so the registers end on the
  // beat 0 values that the correction scan starts from.
  generate
    for (i = 0; i < LAMBDA_TERMS; i = i + 1) begin : g_lambda
      wire [GFL_SYM_W-1:0] term = lambda[i*GFL_SYM_W+:GFL_SYM_W];
      wire [GFL_SYM_W-1:0] scan = lambda_start[i*GFL_SYM_W+:GFL_SYM_W];
      for (k = 0; k < GFL_SYM_W; k = k + 1) begin : g_bit
        localparam integer BIT = i * GFL_SYM_W + k;
        assign lambda_load[BIT] = ^(GFL_RS_LAMBDA_LOAD_MASK[BIT*GFL_SYM_W+:GFL_SYM_W] & term);
        assign lambda_back[BIT] = ^(GFL_RS_LAMBDA_BACK_MASK[BIT*GFL_SYM_W+:GFL_SYM_W] & scan);
      end
    end
    for (i = 0; i < GFL_T; i = i + 1) begin : g_omega
      wire [GFL_SYM_W-1:0] term = omega[i*GFL_SYM_W+:GFL_SYM_W];
      for (k = 0; k < GFL_SYM_W; k = k + 1) begin : g_bit
        localparam integer BIT = i * GFL_SYM_W + k;
        assign omega_load[BIT] = ^(GFL_RS_OMEGA_LOAD_MASK[BIT*GFL_SYM_W+:GFL_SYM_W] & term);
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (load) begin
      lambda_start <= lambda_load;
      omega_start  <= omega_load;
      scan_len     <= err_len;
      scan_over    <= err_len_over;
    end else begin
      lambda_start <= lambda_back;
    end
  end

  // LAMBDA AT 16 POSITIONS
  // A root is where the even and odd halves of Lambda are equal.
  generate
    for (m = 0; m < GFL_BEAT_SYMS; m = m + 1) begin : g_pos
      wire [GFL_SYM_W-1:0] even;
      wire [GFL_SYM_W-1:0] odd;
      for (k = 0; k < GFL_SYM_W; k = k + 1) begin : g_bit
        localparam integer ROW = (m * GFL_SYM_W + k) * LAMBDA_W;
        assign even[k] = ^(GFL_RS_LAMBDA_EVEN_MASK[ROW+:LAMBDA_W] & lambda_start);
        assign odd[k]  = ^(GFL_RS_LAMBDA_ODD_MASK[ROW+:LAMBDA_W] & lambda_start);
      end
      assign is_root[m] = (even == odd);
    end
  endgenerate

  // SCAN CONTROL
  assign handoff = scan_active && (scan_step == LAST_STEP);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_active <= 1'b0;
      scan_step   <= {GFL_BEAT_IDX_W{1'b0}};
      root_valid  <= 1'b0;
      root_first  <= 1'b0;
      root_last   <= 1'b0;
    end else if (clear) begin
      scan_active <= 1'b0;
      scan_step   <= {GFL_BEAT_IDX_W{1'b0}};
      root_valid  <= 1'b0;
      root_first  <= 1'b0;
      root_last   <= 1'b0;
    end else begin
      if (load) begin
        scan_active <= 1'b1;
        scan_step   <= {GFL_BEAT_IDX_W{1'b0}};
      end else if (scan_active) begin
        scan_active <= !handoff;
        scan_step   <= scan_step + 1'b1;
      end
      root_valid <= scan_active;
      root_first <= scan_active && (scan_step == 0);
      root_last  <= handoff;
    end
  end

  always @(posedge clk) begin
    root_flags <= is_root;
    if (handoff) begin
      final_len  <= scan_len;
      final_over <= scan_over;
    end
  end

  // ROOT COUNT AND VERDICT
  // Uncorrectable when L > t or the roots in the 544 positions are not L.
  function automatic [4:0] popcount;
    input [GFL_BEAT_SYMS-1:0] flags;
    integer n;
    begin
      popcount = 5'd0;
      for (n = 0; n < GFL_BEAT_SYMS; n = n + 1) begin
        popcount = popcount + {4'd0, flags[n]};
      end
    end
  endfunction

  assign beat_roots = popcount(root_flags);
  assign root_total = (root_first ? {ROOT_SUM_W{1'b0}} : root_sum)
      + {{(ROOT_SUM_W - 5) {1'b0}}, beat_roots};

  always @(posedge clk) begin
    if (root_valid) begin
      root_sum <= root_total;
    end
    if (root_valid && root_last) begin
      verdict_uncorr <= final_over || (root_total != {{(ROOT_SUM_W - 4) {1'b0}}, final_len});
      verdict_count  <= final_len;
    end
  end

endmodule
