module tb_top;
  import gfl_tb_pkg::*;

  localparam integer NUM_LANES = 8;

  logic clk = 1'b0;
  always #1 clk = !clk;

  gfl_tb_port_if port_a (.clk(clk));
  gfl_tb_port_if port_b (.clk(clk));

  // INSTANCES
  gfl_top #(
      .NUM_LANES(NUM_LANES)
  ) u_a (
      .clk(clk),
      .rst_n(port_a.rst_n),
      .s_axis_tvalid(port_a.s_axis_tvalid),
      .s_axis_tready(port_a.s_axis_tready),
      .s_axis_tdata(port_a.s_axis_tdata),
      .s_axis_tuser(port_a.s_axis_tuser),
      .m_axis_tvalid(port_a.m_axis_tvalid),
      .m_axis_tready(port_a.m_axis_tready),
      .m_axis_tdata(port_a.m_axis_tdata),
      .m_axis_tuser(port_a.m_axis_tuser),
      .pma_tx_data(port_a.pma_tx_data),
      .pma_tx_strobe(port_a.pma_tx_strobe),
      .pma_rx_data(port_a.pma_rx_data),
      .pma_rx_valid(port_a.pma_rx_valid),
      .psel(port_a.psel),
      .penable(port_a.penable),
      .pwrite(port_a.pwrite),
      .paddr(port_a.paddr),
      .pwdata(port_a.pwdata),
      .prdata(port_a.prdata),
      .pready(port_a.pready),
      .pslverr(port_a.pslverr),
      .irq(port_a.irq)
  );

  gfl_top #(
      .NUM_LANES(NUM_LANES)
  ) u_b (
      .clk(clk),
      .rst_n(port_b.rst_n),
      .s_axis_tvalid(port_b.s_axis_tvalid),
      .s_axis_tready(port_b.s_axis_tready),
      .s_axis_tdata(port_b.s_axis_tdata),
      .s_axis_tuser(port_b.s_axis_tuser),
      .m_axis_tvalid(port_b.m_axis_tvalid),
      .m_axis_tready(port_b.m_axis_tready),
      .m_axis_tdata(port_b.m_axis_tdata),
      .m_axis_tuser(port_b.m_axis_tuser),
      .pma_tx_data(port_b.pma_tx_data),
      .pma_tx_strobe(port_b.pma_tx_strobe),
      .pma_rx_data(port_b.pma_rx_data),
      .pma_rx_valid(port_b.pma_rx_valid),
      .psel(port_b.psel),
      .penable(port_b.penable),
      .pwrite(port_b.pwrite),
      .paddr(port_b.paddr),
      .pwdata(port_b.pwdata),
      .prdata(port_b.prdata),
      .pready(port_b.pready),
      .pslverr(port_b.pslverr),
      .irq(port_b.irq)
  );

  // ENVIRONMENT
  // Inputs are driven on the falling edge and outputs sampled on the rising
  // edge, so no process races the DUT flops.
  gfl_tb_env env;
  gfl_restart_lock_tests tests;

  always @(posedge clk) begin
    if (env != null) env.sample();
  end

  always @(negedge clk) begin
    if (env != null) env.drive();
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (env != null && env.cycle > env.watchdog_limit) begin
      $display("TEST FAILED: watchdog at cycle %0d (%s)", env.cycle, env.phase);
      env.report_state();
      $finish;
    end
  end

  gfl_range_tests range_tests;

  initial begin
    env = new(port_a, port_b);
    if (gfl_range_tests::owns(env.test_name)) begin
      range_tests = new(env);
      range_tests.run();
    end else begin
      tests = new(env);
      tests.run();
    end
    $finish;
  end
endmodule
