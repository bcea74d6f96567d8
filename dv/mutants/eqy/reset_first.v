// Proof start in reset, read with read_verilog -formal over the bound stub
module gfl_eqy_reset (
    input wire rst_n
);
  always @* if ($initstate) assume (!rst_n);
endmodule
