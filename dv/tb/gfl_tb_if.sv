interface gfl_tb_port_if (
    input logic clk
);
  localparam integer LANES = 8;
  localparam integer BEAT_W = 160;
  localparam integer CLIENT_W = 1920;

  logic rst_n;

  // TX CLIENT
  logic s_axis_tvalid;
  logic s_axis_tready;
  logic [CLIENT_W-1:0] s_axis_tdata;
  logic [1:0] s_axis_tuser;

  // RX CLIENT
  logic m_axis_tvalid;
  logic m_axis_tready;
  logic [CLIENT_W-1:0] m_axis_tdata;
  logic [1:0] m_axis_tuser;

  // PMA LANES
  logic [LANES*BEAT_W-1:0] pma_tx_data;
  logic [LANES-1:0] pma_tx_strobe;
  logic [LANES*BEAT_W-1:0] pma_rx_data;
  logic [LANES-1:0] pma_rx_valid;

  // APB
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  logic irq;
endinterface
