(* blackbox *)
module gfl_eqy_reset (
    input wire rst_n
);
endmodule
