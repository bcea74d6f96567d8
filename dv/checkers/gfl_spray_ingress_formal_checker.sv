// New-flit buffer numbering, room and order, as proven on the formal harness
module gfl_spray_ingress_formal_checker (
    input logic clk,
    input logic rst_n,
    input logic lc_flush,
    input logic lc_link_up,
    input logic s_axis_tvalid,
    input logic s_axis_tready,
    input logic [1919:0] s_axis_tdata,
    input logic [1:0] s_axis_tuser,
    input logic [10:0] cfg_window,
    input logic [11:0] rb_oldest,
    input logic [1:0] sp_rb_wr_valid,
    input logic [23:0] sp_rb_wr_seq,
    input logic [2047:0] sp_rb_wr_flit,
    input logic [3:0] new_count,
    input logic [2047:0] new_flit,
    input logic [1:0] new_pop
);

  localparam int PAYLOAD_W = 960;
  localparam int PAYLOAD_LSB = 32;

  // REFERENCE COUNTS AND PAYLOADS
  logic [11:0] taken_q;
  logic [11:0] dispatched_q;
  logic [11:0] stored_q;
  logic [PAYLOAD_W-1:0] payload_q[4096];

  wire accept = s_axis_tvalid && s_axis_tready;
  wire [1:0] accept_count = accept ? 2'(s_axis_tuser[0]) + 2'(s_axis_tuser[1]) : 2'd0;
  wire [1:0] stored_count = 2'(sp_rb_wr_valid[0]) + 2'(sp_rb_wr_valid[1]);
  wire [10:0] window_eff = (cfg_window < 11'd2) ? 11'd2 : cfg_window;
  wire [PAYLOAD_W-1:0] slot0 = s_axis_tdata[0+:PAYLOAD_W];
  wire [PAYLOAD_W-1:0] slot1 = s_axis_tdata[PAYLOAD_W+:PAYLOAD_W];

  always_ff @(posedge clk) begin
    if (accept && !lc_flush && s_axis_tuser != 2'b00) begin
      payload_q[taken_q] <= s_axis_tuser[0] ? slot0 : slot1;
      if (s_axis_tuser == 2'b11) payload_q[taken_q+12'd1] <= slot1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q      <= '0;
      dispatched_q <= '0;
      stored_q     <= '0;
    end else if (lc_flush) begin
      taken_q      <= '0;
      dispatched_q <= '0;
      stored_q     <= '0;
    end else begin
      taken_q      <= taken_q + 12'(accept_count);
      dispatched_q <= dispatched_q + 12'(new_pop);
      stored_q     <= stored_q + 12'(stored_count);
    end
  end

  // NEW-FLIT BUFFER
  // The properties read the reference payloads through these wires, so a
  // simulator samples four words per cycle instead of the whole array.
  wire [PAYLOAD_W-1:0] dispatched_payload[2];
  wire [PAYLOAD_W-1:0] stored_payload[2];
  assign dispatched_payload[0] = payload_q[dispatched_q];
  assign dispatched_payload[1] = payload_q[dispatched_q+12'd1];
  assign stored_payload[0] = payload_q[stored_q];
  assign stored_payload[1] = payload_q[stored_q+12'd1];

  a_formal_room :
  assert property (@(posedge clk) disable iff (!rst_n) new_count <= 4'd8);

  a_formal_pop :
  assert property (@(posedge clk) disable iff (!rst_n) 4'(new_pop) <= new_count);

  a_formal_order0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      new_count != 4'd0 |-> new_flit[11:0] == dispatched_q &&
      new_flit[PAYLOAD_LSB+:PAYLOAD_W] == dispatched_payload[0]);

  a_formal_order1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      new_count >= 4'd2 |-> new_flit[1024+:12] == dispatched_q + 12'd1 &&
      new_flit[1024+PAYLOAD_LSB+:PAYLOAD_W] == dispatched_payload[1]);

  // REPLAY BUFFER WRITES
  a_formal_store_pair :
  assert property (@(posedge clk) disable iff (!rst_n) sp_rb_wr_valid[1] |-> sp_rb_wr_valid[0]);

  a_formal_store0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      sp_rb_wr_valid[0] |-> sp_rb_wr_seq[11:0] == stored_q &&
      sp_rb_wr_flit[PAYLOAD_LSB+:PAYLOAD_W] == stored_payload[0]);

  a_formal_store1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      sp_rb_wr_valid[1] |-> sp_rb_wr_seq[23:12] == stored_q + 12'd1 &&
      sp_rb_wr_flit[1024+PAYLOAD_LSB+:PAYLOAD_W] == stored_payload[1]);

  a_formal_flush_store :
  assert property (@(posedge clk) disable iff (!rst_n) lc_flush |-> sp_rb_wr_valid == 2'b00);

  // CLIENT GATE
  // Taken at acceptance, because the window register can be rewritten at run time
  a_formal_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept |-> {1'b0, taken_q - rb_oldest} + 13'd2 <= {2'b00, $past(window_eff)});

  a_formal_ready :
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_tready |-> lc_link_up && !lc_flush);

endmodule

bind gfl_spray_ingress gfl_spray_ingress_formal_checker u_formal_chk (.*);
