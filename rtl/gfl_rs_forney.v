// Chien search and Forney error values in output order
module gfl_rs_forney (
    clk,
    rst_n,
    clear,
    load,
    lambda_start,
    omega_start,
    fix_start,
    err
);

  `include "gfl_defs.vh"
  `include "gfl_gf_tables.vh"

  localparam integer LAMBDA_TERMS = GFL_T + 1;
  localparam integer LAMBDA_W = LAMBDA_TERMS * GFL_SYM_W;
  localparam integer OMEGA_W = GFL_T * GFL_SYM_W;
  localparam integer STAGES = 5;  // Lambda values to the error value
  localparam [GFL_BEAT_IDX_W-1:0] LAST_STEP = GFL_CW_BEATS[GFL_BEAT_IDX_W-1:0] - 1'b1;
  localparam integer OMEGA_LEAD = STAGES - 2;
  localparam [GFL_BEAT_IDX_W-1:0] OMEGA_LOAD_STEP = OMEGA_LEAD[GFL_BEAT_IDX_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire load;
  input wire [LAMBDA_W-1:0] lambda_start;
  input wire [OMEGA_W-1:0] omega_start;
  output wire fix_start;  // issue the buffer read of beat 0 in this cycle
  output reg [GFL_BEAT_W-1:0] err;  // error values of one beat

  reg scan_active;
  reg [GFL_BEAT_IDX_W-1:0] scan_step;
  reg [STAGES-1:0] first_pipe;
  reg [LAMBDA_W-1:0] lambda_scan;
  reg [OMEGA_W-1:0] omega_wait;
  reg [OMEGA_W-1:0] omega_scan;

  wire [LAMBDA_W-1:0] lambda_step;
  wire [OMEGA_W-1:0] omega_step;
  wire [GFL_BEAT_W-1:0] err_next;

  genvar i;
  genvar m;
  genvar k;

  // SCAN CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_active <= 1'b0;
      scan_step   <= {GFL_BEAT_IDX_W{1'b0}};
      first_pipe  <= {STAGES{1'b0}};
    end else if (clear) begin
      scan_active <= 1'b0;
      scan_step   <= {GFL_BEAT_IDX_W{1'b0}};
      first_pipe  <= {STAGES{1'b0}};
    end else begin
      if (load) begin
        scan_active <= 1'b1;
        scan_step   <= {GFL_BEAT_IDX_W{1'b0}};
      end else if (scan_active) begin
        scan_active <= (scan_step != LAST_STEP);
        scan_step   <= scan_step + 1'b1;
      end
      first_pipe <= {first_pipe[STAGES-2:0], scan_active && (scan_step == 0)};
    end
  end

  assign fix_start = first_pipe[STAGES-1];

  // FORWARD STEP
  generate
    for (i = 0; i < LAMBDA_TERMS; i = i + 1) begin : g_lambda
      wire [GFL_SYM_W-1:0] term = lambda_scan[i*GFL_SYM_W+:GFL_SYM_W];
      for (k = 0; k < GFL_SYM_W; k = k + 1) begin : g_bit
        localparam integer BIT = i * GFL_SYM_W + k;
        assign lambda_step[BIT] = ^(GFL_RS_LAMBDA_STEP_MASK[BIT*GFL_SYM_W+:GFL_SYM_W] & term);
      end
    end
    for (i = 0; i < GFL_T; i = i + 1) begin : g_omega
      wire [GFL_SYM_W-1:0] term = omega_scan[i*GFL_SYM_W+:GFL_SYM_W];
      for (k = 0; k < GFL_SYM_W; k = k + 1) begin : g_bit
        localparam integer BIT = i * GFL_SYM_W + k;
        assign omega_step[BIT] = ^(GFL_RS_OMEGA_STEP_MASK[BIT*GFL_SYM_W+:GFL_SYM_W] & term);
      end
    end
  endgenerate

  // Omega waits four cycles in omega_wait and starts when the inverse of the
  // beat 0 Lambda values is one stage from done. A new codeword can load in
  // the meantime, so omega_start can't be held instead.
  always @(posedge clk) begin
    lambda_scan <= load ? lambda_start : lambda_step;
    if (load) begin
      omega_wait <= omega_start;
    end
    omega_scan <= (scan_active && scan_step == OMEGA_LOAD_STEP) ? omega_wait : omega_step;
  end

  // ERROR VALUE PER POSITION
  // e = Omega(X^-1) / Lambda_odd(X^-1), with the inverse as x^1022 over four
  // multiply stages.
  generate
    for (m = 0; m < GFL_BEAT_SYMS; m = m + 1) begin : g_pos
      wire [GFL_SYM_W-1:0] even;
      wire [GFL_SYM_W-1:0] odd;
      wire [GFL_SYM_W-1:0] omega_value;
      wire [GFL_SYM_W-1:0] x_square;
      wire [GFL_SYM_W-1:0] pow3_fourth;
      wire [GFL_SYM_W-1:0] pow15_sixteenth;
      wire [GFL_SYM_W-1:0] pow255_square;
      wire [GFL_SYM_W-1:0] pow511_square;
      wire [GFL_SYM_W-1:0] pow3;
      wire [GFL_SYM_W-1:0] pow15;
      wire [GFL_SYM_W-1:0] pow255;
      wire [GFL_SYM_W-1:0] pow511;
      wire [GFL_SYM_W-1:0] value;
      reg root_s1;
      reg root_s2;
      reg root_s3;
      reg root_s4;
      reg root_s5;
      reg [GFL_SYM_W-1:0] x_s1;
      reg [GFL_SYM_W-1:0] x_s2;
      reg [GFL_SYM_W-1:0] x_s3;
      reg [GFL_SYM_W-1:0] x_s4;
      reg [GFL_SYM_W-1:0] pow3_s2;
      reg [GFL_SYM_W-1:0] pow15_s3;
      reg [GFL_SYM_W-1:0] pow255_s4;
      reg [GFL_SYM_W-1:0] pow511_s5;
      reg [GFL_SYM_W-1:0] omega_s5;

      // Locator and evaluator values
      for (k = 0; k < GFL_SYM_W; k = k + 1) begin : g_value
        localparam integer ROW = m * GFL_SYM_W + k;
        assign even[k] = ^(GFL_RS_LAMBDA_EVEN_MASK[ROW*LAMBDA_W+:LAMBDA_W] & lambda_scan);
        assign odd[k] = ^(GFL_RS_LAMBDA_ODD_MASK[ROW*LAMBDA_W+:LAMBDA_W] & lambda_scan);
        assign omega_value[k] = ^(GFL_RS_OMEGA_EVAL_MASK[ROW*OMEGA_W+:OMEGA_W] & omega_scan);
      end

      // Powers by linear maps
      for (k = 0; k < GFL_SYM_W; k = k + 1) begin : g_power
        localparam integer ROW = k * GFL_SYM_W;
        assign x_square[k] = ^(GFL_GF_SQUARE_MASK[ROW+:GFL_SYM_W] & x_s1);
        assign pow3_fourth[k] = ^(GFL_GF_POW4_MASK[ROW+:GFL_SYM_W] & pow3_s2);
        assign pow15_sixteenth[k] = ^(GFL_GF_POW16_MASK[ROW+:GFL_SYM_W] & pow15_s3);
        assign pow255_square[k] = ^(GFL_GF_SQUARE_MASK[ROW+:GFL_SYM_W] & pow255_s4);
        assign pow511_square[k] = ^(GFL_GF_SQUARE_MASK[ROW+:GFL_SYM_W] & pow511_s5);
      end

      // Inverse chain
      gfl_gf_mul u_pow3 (
          .a      (x_square),
          .b      (x_s1),
          .product(pow3)
      );

      gfl_gf_mul u_pow15 (
          .a      (pow3_fourth),
          .b      (pow3_s2),
          .product(pow15)
      );

      gfl_gf_mul u_pow255 (
          .a      (pow15_sixteenth),
          .b      (pow15_s3),
          .product(pow255)
      );

      gfl_gf_mul u_pow511 (
          .a      (pow255_square),
          .b      (x_s4),
          .product(pow511)
      );

      gfl_gf_mul u_value (
          .a      (omega_s5),
          .b      (pow511_square),
          .product(value)
      );

      always @(posedge clk) begin
        root_s1   <= (even == odd);
        x_s1      <= odd;
        root_s2   <= root_s1;
        x_s2      <= x_s1;
        pow3_s2   <= pow3;
        root_s3   <= root_s2;
        x_s3      <= x_s2;
        pow15_s3  <= pow15;
        root_s4   <= root_s3;
        x_s4      <= x_s3;
        pow255_s4 <= pow255;
        root_s5   <= root_s4;
        pow511_s5 <= pow511;
        omega_s5  <= omega_value;
      end

      assign err_next[m*GFL_SYM_W+:GFL_SYM_W] = value & {GFL_SYM_W{root_s5}};
    end
  endgenerate

  always @(posedge clk) begin
    err <= err_next;
  end

endmodule
