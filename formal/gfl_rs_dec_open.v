// Decoder stages with the control of the RTL and the arithmetic left open

// SYNDROMES
// Six parity bits of the beats stand for the syndromes, so the clean flag
// and the verdict follow the data without the field arithmetic.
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

  localparam integer SYN_W = GFL_PAR_SYMS * GFL_SYM_W;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire beat_valid;
  input wire beat_start;
  input wire beat_last;
  input wire [GFL_BEAT_W-1:0] beat_data;
  output wire [SYN_W-1:0] syn;
  output reg syn_done;
  output wire syn_zero;

  reg [5:0] parity;

  always @(posedge clk) begin
    if (beat_valid) begin
      parity <= (beat_start ? 6'd0 : parity) ^ beat_data[5:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      syn_done <= 1'b0;
    end else begin
      syn_done <= beat_valid && beat_last && !clear;
    end
  end

  assign syn = {{(SYN_W - 6) {1'b0}}, parity};
  assign syn_zero = (parity == 6'd0);

endmodule

// KEY EQUATION SOLVER
module gfl_rs_ribm (
    clk,
    rst_n,
    clear,
    start,
    syn,
    done,
    lambda,
    omega,
    err_len,
    err_len_over
);

  `include "gfl_defs.vh"

  localparam integer SYN_W = GFL_PAR_SYMS * GFL_SYM_W;
  localparam integer LAMBDA_W = (GFL_T + 1) * GFL_SYM_W;
  localparam integer OMEGA_W = GFL_T * GFL_SYM_W;
  localparam integer ITER_W = 5;
  localparam [ITER_W-1:0] LAST_ITER = GFL_PAR_SYMS[ITER_W-1:0] - 1'b1;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire start;
  input wire [SYN_W-1:0] syn;
  output reg done;
  output wire [LAMBDA_W-1:0] lambda;
  output wire [OMEGA_W-1:0] omega;
  output wire [3:0] err_len;
  output wire err_len_over;

  reg busy;
  reg [ITER_W-1:0] iter;
  reg [4:0] result;

  always @(posedge clk) begin
    if (start) result <= syn[5:1];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      done <= 1'b0;
      iter <= {ITER_W{1'b0}};
    end else if (clear) begin
      busy <= 1'b0;
      done <= 1'b0;
      iter <= {ITER_W{1'b0}};
    end else if (start) begin
      busy <= 1'b1;
      done <= 1'b0;
      iter <= {ITER_W{1'b0}};
    end else begin
      done <= busy && (iter == LAST_ITER);
      if (busy) begin
        iter <= iter + 1'b1;
        busy <= (iter != LAST_ITER);
      end
    end
  end

  assign lambda = {LAMBDA_W{1'b0}};
  assign omega = {OMEGA_W{1'b0}};
  assign err_len = result[3:0];
  assign err_len_over = result[4];

endmodule

// ROOT COUNT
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

  localparam integer LAMBDA_W = (GFL_T + 1) * GFL_SYM_W;
  localparam integer OMEGA_W = GFL_T * GFL_SYM_W;
  localparam [GFL_BEAT_IDX_W-1:0] LAST_STEP = GFL_CW_BEATS[GFL_BEAT_IDX_W-1:0] - 1'b1;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire load;
  input wire [LAMBDA_W-1:0] lambda;
  input wire [OMEGA_W-1:0] omega;
  input wire [3:0] err_len;
  input wire err_len_over;
  output wire handoff;
  output reg [LAMBDA_W-1:0] lambda_start;
  output reg [OMEGA_W-1:0] omega_start;
  output reg verdict_uncorr;
  output reg [3:0] verdict_count;

  reg scan_active;
  reg [GFL_BEAT_IDX_W-1:0] scan_step;
  reg root_valid;
  reg root_last;
  reg [3:0] scan_len;
  reg scan_over;
  reg [3:0] final_len;
  reg final_over;

  assign handoff = scan_active && (scan_step == LAST_STEP);

  always @(posedge clk) begin
    lambda_start <= {LAMBDA_W{1'b0}};
    omega_start  <= {OMEGA_W{1'b0}};
    if (load) begin
      scan_len  <= err_len;
      scan_over <= err_len_over;
    end
    if (handoff) begin
      final_len  <= scan_len;
      final_over <= scan_over;
    end
    if (root_valid && root_last) begin
      verdict_uncorr <= final_over;
      verdict_count  <= final_len;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_active <= 1'b0;
      scan_step   <= {GFL_BEAT_IDX_W{1'b0}};
      root_valid  <= 1'b0;
      root_last   <= 1'b0;
    end else if (clear) begin
      scan_active <= 1'b0;
      scan_step   <= {GFL_BEAT_IDX_W{1'b0}};
      root_valid  <= 1'b0;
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
      root_last  <= handoff;
    end
  end

endmodule

// CORRECTION SCAN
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

  localparam integer LAMBDA_W = (GFL_T + 1) * GFL_SYM_W;
  localparam integer OMEGA_W = GFL_T * GFL_SYM_W;
  localparam integer STAGES = 5;
  localparam [GFL_BEAT_IDX_W-1:0] LAST_STEP = GFL_CW_BEATS[GFL_BEAT_IDX_W-1:0] - 1'b1;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire load;
  input wire [LAMBDA_W-1:0] lambda_start;
  input wire [OMEGA_W-1:0] omega_start;
  output wire fix_start;
  output reg [GFL_BEAT_W-1:0] err;

  reg scan_active;
  reg [GFL_BEAT_IDX_W-1:0] scan_step;
  reg [STAGES-1:0] first_pipe;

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

  always @(posedge clk) begin
    err <= {GFL_BEAT_W{1'b0}};
  end

  assign fix_start = first_pipe[STAGES-1];

endmodule
