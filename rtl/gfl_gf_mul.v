// General GF(2^10) multiplier
module gfl_gf_mul (
    a,
    b,
    product
);

  `include "gfl_defs.vh"
  `include "gfl_gf_tables.vh"

  localparam integer OUTER_W = GFL_SYM_W * GFL_SYM_W;

  input wire [GFL_SYM_W-1:0] a;
  input wire [GFL_SYM_W-1:0] b;
  output wire [GFL_SYM_W-1:0] product;

  wire [OUTER_W-1:0] outer;

  genvar j;
  genvar k;

  // PARTIAL PRODUCTS
  generate
    for (j = 0; j < GFL_SYM_W; j = j + 1) begin : g_outer
      assign outer[j*GFL_SYM_W+:GFL_SYM_W] = a & {GFL_SYM_W{b[j]}};
    end
  endgenerate

  // REDUCTION MOD P(X)
  generate
    for (k = 0; k < GFL_SYM_W; k = k + 1) begin : g_reduce
      assign product[k] = ^(GFL_GF_MUL_MASK[k*OUTER_W+:OUTER_W] & outer);
    end
  endgenerate

endmodule
