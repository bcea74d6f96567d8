// APB ACTIONS ON COMPLETION
localparam integer GFL_APB_ACT_NONE = 0;
localparam integer GFL_APB_ACT_SOFT_RESET = 1;  // link soft reset level written
localparam integer GFL_APB_ACT_DATA_EN = 2;  // lanes enabled for new data changed

class gfl_apb_req;
  bit write;
  bit [11:0] addr;
  bit [31:0] wdata;
  bit [31:0] rdata;
  bit slverr;
  bit done;
  bit timeout;
  longint start_cycle;  // setup phase no earlier than this cycle
  longint setup_cycle;
  longint done_cycle;
  int action;
  int action_arg;
  bit at_release;  // setup phase in the first cycle after rst_n is released
  logic setup_irq;  // irq in the setup cycle, beside the value read
endclass

// APB master: requests run back to back in queue order, zero-wait when the
// slave allows.
class gfl_apb_master;
  string name;
  int id;
  virtual gfl_tb_port_if vif;
  gfl_tb_env env;
  gfl_apb_req queue[$];
  gfl_apb_req active;
  bit access_phase;
  int wait_cycles;
  int timeout_cycles;

  function new(string name, int id, virtual gfl_tb_port_if vif, gfl_tb_env env);
    this.name = name;
    this.id = id;
    this.vif = vif;
    this.env = env;
    timeout_cycles = 4000;
  endfunction

  function gfl_apb_req post(bit write, bit [11:0] addr, bit [31:0] wdata, longint start_cycle = 0,
                            int action = GFL_APB_ACT_NONE, int action_arg = 0);
    gfl_apb_req req = new();
    req.write = write;
    req.addr = addr;
    req.wdata = wdata;
    req.start_cycle = start_cycle;
    req.action = action;
    req.action_arg = action_arg;
    queue.push_back(req);
    return req;
  endfunction

  // rising edge
  function void sample(longint cycle);
    if (active == null) return;
    if (!access_phase) begin
      active.setup_irq = vif.irq;
      return;
    end
    if (vif.pready === 1'b1) begin
      active.rdata = vif.prdata;
      active.slverr = vif.pslverr;
      active.done = 1'b1;
      active.done_cycle = cycle;
      env.apb_done(id, active);
      active = null;
    end else if (++wait_cycles > timeout_cycles) begin
      active.timeout = 1'b1;
      active.done = 1'b1;
      active.done_cycle = cycle;
      env.error($sformatf("%s: no pready for %0d cycles at 0x%03h", name, timeout_cycles, active.addr));
      active = null;
    end
  endfunction

  // falling edge
  function void drive(longint cycle);
    if (active != null && !access_phase) begin
      access_phase = 1'b1;
      vif.penable = 1'b1;
      return;
    end
    if (active != null) return;
    access_phase = 1'b0;
    if (queue.size() > 0 && queue[0].start_cycle <= cycle + 1) begin
      active = queue.pop_front();
      active.setup_cycle = cycle + 1;
      wait_cycles = 0;
      vif.psel = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite = active.write;
      vif.paddr = active.addr;
      vif.pwdata = active.write ? active.wdata : 32'h0;
    end else begin
      vif.psel = 1'b0;
      vif.penable = 1'b0;
    end
  endfunction

  task wait_done(gfl_apb_req req);
    while (!req.done) @(posedge vif.clk);
  endtask

  task write(bit [11:0] addr, bit [31:0] wdata, int action = GFL_APB_ACT_NONE, int action_arg = 0);
    gfl_apb_req req = post(1'b1, addr, wdata, 0, action, action_arg);
    wait_done(req);
    if (req.slverr) env.error($sformatf("%s: pslverr on write to 0x%03h", name, addr));
  endtask

  task read(bit [11:0] addr, output bit [31:0] rdata);
    gfl_apb_req req = post(1'b0, addr, 32'h0);
    wait_done(req);
    if (req.slverr) env.error($sformatf("%s: pslverr on read of 0x%03h", name, addr));
    rdata = req.rdata;
  endtask

  task expect_value(bit [11:0] addr, bit [31:0] expected, bit [31:0] mask, string what);
    bit [31:0] value;
    read(addr, value);
    if ((value & mask) != (expected & mask)) begin
      env.error($sformatf("%s: %s at 0x%03h read 0x%08h, expected 0x%08h (mask 0x%08h)", name, what,
                          addr, value, expected, mask));
    end
  endtask
endclass
