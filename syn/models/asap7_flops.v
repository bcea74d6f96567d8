// Flop cells of the ASAP7 RVT library for the mixed Verilator testbench

// The platform models build the flop from a UDP whose output changes in the
// active region, so an RTL flop that samples it on the same edge sees the new
// value one cycle early. These models update with nonblocking assignments, as
// the flow's own stand-in for DFFHQNx1 does.
module DFFHQx4_ASAP7_75t_R (
    Q,
    D,
    CLK
);
  output reg Q;
  input D;
  input CLK;

  always @(posedge CLK) Q <= D;
endmodule

// Both pins low leaves QN low, as the altos_dff_sr_0 table of the platform
// model does. Synthesis ties one of the two pins high.
module DFFASRHQNx1_ASAP7_75t_R (
    QN,
    D,
    RESETN,
    SETN,
    CLK
);
  output reg QN;
  input D;
  input RESETN;
  input SETN;
  input CLK;

  always @(posedge CLK or negedge RESETN or negedge SETN)
    if (!SETN) QN <= 1'b0;
    else if (!RESETN) QN <= 1'b1;
    else QN <= ~D;
endmodule
