// Write selects that the ingress gives every new-flit buffer slice
module gfl_spray_newbuf_checker (
    input logic clk,
    input logic rst_n,
    input logic [7:0] buf_write0_sel,
    input logic [7:0] buf_write1_sel
);

  a_newbuf_write0_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(buf_write0_sel))
  else $error("new-flit buffer write 0 selects entries %b", buf_write0_sel);

  a_newbuf_write1_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(buf_write1_sel))
  else $error("new-flit buffer write 1 selects entries %b", buf_write1_sel);

  // Write 1 never lands without write 0, and never on the same entry
  a_newbuf_write_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      buf_write1_sel != '0 |-> buf_write0_sel != '0 && (buf_write0_sel & buf_write1_sel) == '0)
  else $error("new-flit buffer writes select %b and %b", buf_write0_sel, buf_write1_sel);

endmodule

bind gfl_spray_intake gfl_spray_newbuf_checker u_newbuf_chk (.*);
