  // The testbench folds its defined outputs into this in every checked cycle
  // and prints it on the PASS line, so the RTL and netlist logs of one seed
  // must show the same value.
  localparam integer SIGNATURE_IN_W = 4096;
  localparam [31:0] SIGNATURE_POLY = 32'h04c11db7;

  reg [31:0] signature;
  integer signature_word;

  task fold_signature;
    input [SIGNATURE_IN_W-1:0] value;
    begin
      for (signature_word = 0; signature_word < SIGNATURE_IN_W / 32;
           signature_word = signature_word + 1) begin
        signature = {signature[30:0], 1'b0} ^ (signature[31] ? SIGNATURE_POLY : 32'd0) ^
            value[signature_word*32+:32];
      end
    end
  endtask
