// Cover points of the interrupt and health tests, sampled from what the
// tests read over APB and see on the irq port
class gfl_tb_cover_irq;
  static gfl_tb_cover_irq shared;

  covergroup cg_irq_cause with function sample (int cause);
    irq_cause: coverpoint cause {
      bins link_up = {GFL_IRQ_LINK_UP};
      bins link_down = {GFL_IRQ_LINK_DOWN};
      bins lane = {GFL_IRQ_LANE};
      bins protocol = {GFL_IRQ_PROTOCOL};
      bins ack_timeout = {GFL_IRQ_ACK_TIMEOUT};
      bins nak_drop = {GFL_IRQ_NAK_DROP};
      bins crc_err = {GFL_IRQ_CRC_ERR};
      bins uncorr = {GFL_IRQ_UNCORR};
    }
  endgroup

  // bit of LANE_IRQ_STATUS
  covergroup cg_lane_irq with function sample (int position);
    lane_irq: coverpoint position {bins position[] = {[0 : 23]};}
  endgroup

  covergroup cg_health_change with function sample (int kind);
    health_change: coverpoint kind {
      bins fall_corrected = {0};
      bins fall_uncorr = {1};
      bins fall_lock_loss = {2};
      bins rise_clean = {3};
    }
  endgroup

  covergroup cg_irq_meet with function sample (int kind);
    irq_meet: coverpoint kind {
      bins irq_status = {0};
      bins lane_irq_status = {1};
    }
  endgroup

  covergroup cg_irq_masked with function sample (int kind);
    irq_masked: coverpoint kind {
      bins cause_disabled = {0};
      bins lane_bit_disabled = {1};
    }
  endgroup

  covergroup cg_reset_first_access with function sample (int kind);
    reset_first_access: coverpoint kind {
      bins rst_n = {0};
      bins link_soft_reset = {1};
      bins lane_soft_reset = {2};
    }
  endgroup

  function new();
    cg_irq_cause = new();
    cg_lane_irq = new();
    cg_health_change = new();
    cg_irq_meet = new();
    cg_irq_masked = new();
    cg_reset_first_access = new();
  endfunction

  static function gfl_tb_cover_irq get();
    if (shared == null) shared = new();
    return shared;
  endfunction

  static function void sample_status(bit [7:0] status, bit [23:0] lane_status);
    gfl_tb_cover_irq points = get();
    for (int c = 0; c < 8; c++) if (status[c]) points.cg_irq_cause.sample(c);
    for (int b = 0; b < 24; b++) if (lane_status[b]) points.cg_lane_irq.sample(b);
  endfunction
endclass
