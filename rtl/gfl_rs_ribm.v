// Reformulated inversionless Berlekamp-Massey key equation solver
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
  localparam integer TERMS = 3 * GFL_T + 1;  // delta_0 to delta_3t
  localparam integer TERMS_W = TERMS * GFL_SYM_W;
  localparam integer LAMBDA_W = (GFL_T + 1) * GFL_SYM_W;
  localparam integer OMEGA_W = GFL_T * GFL_SYM_W;
  localparam integer K_W = 6;  // k stays within -31 to 30
  localparam integer ITER_W = 5;
  localparam [ITER_W-1:0] LAST_ITER = GFL_PAR_SYMS[ITER_W-1:0] - 1'b1;
  localparam [GFL_SYM_W-1:0] ONE = 1;
  localparam signed [K_W-1:0] K_ONE = 1;
  localparam [3:0] MAX_LEN = GFL_T[3:0];

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire start;
  input wire [SYN_W-1:0] syn;
  output reg done;  // results are valid in this cycle
  output wire [LAMBDA_W-1:0] lambda;
  output wire [OMEGA_W-1:0] omega;
  output wire [3:0] err_len;
  output wire err_len_over;

  reg [TERMS_W-1:0] delta;
  reg [TERMS_W-1:0] theta;
  reg [GFL_SYM_W-1:0] gamma;
  reg signed [K_W-1:0] k;
  reg busy;
  reg [ITER_W-1:0] iter;

  wire [TERMS_W-1:0] delta_init;
  wire [TERMS_W-1:0] delta_next;
  wire [GFL_SYM_W-1:0] delta0 = delta[GFL_SYM_W-1:0];
  wire swap = (delta0 != 0) && !k[K_W-1];

  genvar i;

  // INITIAL STATE
  // delta and theta start as S(x) + x^3t.
  assign delta_init = {ONE, {(TERMS_W - SYN_W - GFL_SYM_W) {1'b0}}, syn};

  // PROCESSING ELEMENTS
  generate
    for (i = 0; i < TERMS; i = i + 1) begin : g_pe
      wire [GFL_SYM_W-1:0] scaled;
      wire [GFL_SYM_W-1:0] update;

      if (i < TERMS - 1) begin : g_upper
        gfl_gf_mul u_scale (
            .a      (gamma),
            .b      (delta[(i+1)*GFL_SYM_W+:GFL_SYM_W]),
            .product(scaled)
        );
      end else begin : g_top
        assign scaled = {GFL_SYM_W{1'b0}};
      end

      gfl_gf_mul u_update (
          .a      (delta0),
          .b      (theta[i*GFL_SYM_W+:GFL_SYM_W]),
          .product(update)
      );

      assign delta_next[i*GFL_SYM_W+:GFL_SYM_W] = scaled ^ update;
    end
  endgenerate

  // ITERATIONS
  always @(posedge clk) begin
    if (start) begin
      delta <= delta_init;
      theta <= delta_init;
      gamma <= ONE;
    end else if (busy) begin
      delta <= delta_next;
      if (swap) begin
        theta <= {{GFL_SYM_W{1'b0}}, delta[TERMS_W-1:GFL_SYM_W]};
        gamma <= delta0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      done <= 1'b0;
      iter <= {ITER_W{1'b0}};
      k    <= {K_W{1'b0}};
    end else if (clear) begin
      busy <= 1'b0;
      done <= 1'b0;
      iter <= {ITER_W{1'b0}};
      k    <= {K_W{1'b0}};
    end else if (start) begin
      busy <= 1'b1;
      done <= 1'b0;
      iter <= {ITER_W{1'b0}};
      k    <= {K_W{1'b0}};
    end else begin
      done <= busy && (iter == LAST_ITER);
      if (busy) begin
        iter <= iter + 1'b1;
        busy <= (iter != LAST_ITER);
        k    <= swap ? -k - K_ONE : k + K_ONE;
      end
    end
  end

  // RESULTS
  // Lambda is delta_t to delta_2t and Omega is delta_0 to delta_t-1. The
  // Berlekamp-Massey length is L = (2t - k) / 2, and k < 0 means L > t.
  assign lambda = delta[GFL_T*GFL_SYM_W+:LAMBDA_W];
  assign omega = delta[OMEGA_W-1:0];
  assign err_len_over = k[K_W-1];
  assign err_len = MAX_LEN - k[4:1];

endmodule
