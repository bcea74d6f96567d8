// Lane queue order and room, as proven on the formal harness
module gfl_spray_lane_formal_checker (
    input logic clk,
    input logic rst_n,
    input logic lc_flush,
    input logic lane_running,
    input logic write_nak,
    input logic write_init,
    input logic write_status,
    input logic data_write,
    input logic data_select,
    input logic [1023:0] nak_flit,
    input logic [1023:0] init_flit,
    input logic [1023:0] status_flit,
    input logic fill_init,
    input logic [1023:0] fill_flit,
    input logic [1023:0] first_flit,
    input logic [1023:0] second_flit,
    input logic [1:0] queue_count,
    input logic enc_slot_req,
    input logic sp_slot_valid,
    input logic [1023:0] sp_slot_flit
);

  localparam int PAYLOAD_LSB = 32;
  localparam int PAYLOAD_W = 960;

  wire ctrl_write = write_nak || write_init || write_status;
  wire write = ctrl_write || data_write;
  wire clear = lc_flush || !lane_running;
  wire [1023:0] offered = write_nak ? nak_flit : write_init ? init_flit :
      write_status ? status_flit : data_select ? second_flit : first_flit;

  // REFERENCE QUEUE
  logic [PAYLOAD_W-1:0] entry_q[2];
  logic head_q;
  logic [1:0] count_q;
  logic stage1_valid_q;
  logic [PAYLOAD_W-1:0] stage1_payload_q;
  logic stage2_valid_q;
  logic [PAYLOAD_W-1:0] stage2_payload_q;
  logic stage1_req_q;
  logic stage2_fill_q;  // an INIT in place of a NULL
  logic [PAYLOAD_W-1:0] fill_payload_q;

  wire pop = enc_slot_req && (count_q != 2'd0 || write);
  wire [PAYLOAD_W-1:0] head_payload = (count_q != 2'd0) ? entry_q[head_q] :
      offered[PAYLOAD_LSB+:PAYLOAD_W];

  always_ff @(posedge clk) begin
    if (write && !clear) entry_q[head_q^count_q[0]] <= offered[PAYLOAD_LSB+:PAYLOAD_W];
    stage1_payload_q <= head_payload;
    stage2_payload_q <= stage1_payload_q;
    fill_payload_q   <= fill_flit[PAYLOAD_LSB+:PAYLOAD_W];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q         <= 1'b0;
      count_q        <= 2'd0;
      stage1_valid_q <= 1'b0;
      stage2_valid_q <= 1'b0;
      stage1_req_q   <= 1'b0;
      stage2_fill_q  <= 1'b0;
    end else begin
      if (clear) begin
        head_q  <= 1'b0;
        count_q <= 2'd0;
      end else begin
        if (pop) head_q <= !head_q;
        count_q <= count_q + 2'(write) - 2'(pop);
      end
      stage1_valid_q <= pop && !clear;
      stage2_valid_q <= stage1_valid_q && !lc_flush;
      stage1_req_q   <= enc_slot_req;
      stage2_fill_q  <= stage1_req_q && !(stage1_valid_q && !lc_flush) && fill_init;
    end
  end

  // WRITE CONTRACT OF THE SPRAYER
  a_formal_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0({write_nak, write_init, write_status, data_write}));

  a_formal_room :
  assert property (@(posedge clk) disable iff (!rst_n) !(write && queue_count == 2'd2));

  // QUEUE
  a_formal_count :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count == count_q && count_q <= 2'd2);

  a_formal_slot_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      sp_slot_valid == (stage2_valid_q || stage2_fill_q));

  a_formal_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage2_valid_q |-> sp_slot_flit[PAYLOAD_LSB+:PAYLOAD_W] == stage2_payload_q);

  // An empty slot in INIT carries the fill flit of its forming cycle
  a_fill_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage2_fill_q |-> sp_slot_flit[PAYLOAD_LSB+:PAYLOAD_W] == fill_payload_q);

endmodule

bind gfl_spray_lane gfl_spray_lane_formal_checker u_formal_chk (.*);
