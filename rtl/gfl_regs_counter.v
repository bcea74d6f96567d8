// Event counter at one register address, cleared by a write of any value
module gfl_regs_counter #(
    parameter integer COUNT_W = 32,
    parameter integer INC_W = 1,
    parameter integer ADDR_W = 10,
    parameter [ADDR_W-1:0] ADDR = {ADDR_W{1'b0}}
) (
    clk,
    rst_n,
    apb_write,
    addr_word,
    increment,
    hit,
    read_data
);

  input wire clk;
  input wire rst_n;
  input wire apb_write;  // access cycle of a completing write
  input wire [ADDR_W-1:0] addr_word;
  input wire [INC_W-1:0] increment;
  output wire hit;
  output wire [COUNT_W-1:0] read_data;  // zero unless hit

  reg  [COUNT_W-1:0] count_q;

  wire               clear = apb_write && hit;

  assign hit = (addr_word == ADDR);

  // COUNT
  // The clear applies before the same cycle's increment, so the increment is
  // kept.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= {COUNT_W{1'b0}};
    end else if (clear || (increment != {INC_W{1'b0}})) begin
      count_q <= (clear ? {COUNT_W{1'b0}} : count_q) + {{(COUNT_W - INC_W) {1'b0}}, increment};
    end
  end

  assign read_data = hit ? count_q : {COUNT_W{1'b0}};

endmodule
