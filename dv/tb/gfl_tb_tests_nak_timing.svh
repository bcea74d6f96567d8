class gfl_nak_timing_tests extends gfl_reset_tests;

  localparam longint NAK_PERIOD_LONG = 1048575;  // no period ends on its own within the test

  function new(gfl_tb_env env);
    super.new(env);
  endfunction

  virtual task automatic run_more(output bit found);
    super.run_more(found);
    if (found) return;
    found = 1'b1;
    case (env.test_name)
      "top_nak_period_start": test_nak_period_start();
      default: found = 1'b0;
    endcase
  endtask

  // HELPERS
  // NAK_PERIOD of B is set to length for the two cycles from start + 2, then
  // back to NAK_PERIOD_LONG. Returns the setup cycle of the first write.
  task automatic nak_period_pulse(longint start, longint length, string what, output longint setup);
    gfl_apb_req set_req;
    gfl_apb_req back_req;
    set_req = env.apb[1].post(1'b1, GFL_REG_NAK_PERIOD, 32'(length), start);
    back_req = env.apb[1].post(1'b1, GFL_REG_NAK_PERIOD, 32'(NAK_PERIOD_LONG));
    env.apb[1].wait_done(back_req);
    setup = set_req.setup_cycle;
    if (set_req.setup_cycle != start || back_req.setup_cycle != start + 2 || back_req.done_cycle != start + 3) begin
      env.error($sformatf("%s: NAK_PERIOD writes set up at %0d and %0d, planned %0d and %0d", what,
                          set_req.setup_cycle, back_req.setup_cycle, start, start + 2));
    end
  endtask

  // NAK flits of B naming a number, logged in (from, to]
  function int naks_naming(gfl_hook_select hook, longint index, longint from, longint to);
    int count = 0;
    foreach (hook.naks[i]) begin
      int offset = int'((12'(index) - hook.naks[i].base) & 12'hfff);
      if (hook.naks[i].cycle > from && hook.naks[i].cycle <= to && offset < 512 && hook.naks[i].map[offset]) count++;
    end
    return count;
  endfunction

  // One number of A's traffic is lost with all its replays while B's first
  // NAK period runs. Three NAK_PERIOD pulses follow, timed from the period's
  // start: one that ends short of the period's length, one that ends the
  // period exactly, and one that ends the second period exactly. The number
  // is NAKed again only after the third.
  task automatic check_period_start(gfl_hook_select hook, longint period_start, string what);
    longint number;
    longint deadline;
    longint first_seen;
    longint quiet_from;
    longint setup;
    longint second_start;
    longint last_end;
    int again;

    env.clocks(600);
    number = env.model[0].highest_accepted + 40;
    hook.targets.push_back(number);
    hook.replay_quota[number] = 1000;
    deadline = env.cycle + 4000;
    while (hook.nak_naming(number) < 0 && env.cycle < deadline) env.clocks(10);
    if (hook.nak_naming(number) < 0) begin
      env.error($sformatf("%s: flit %0d was not NAKed", what, number));
      return;
    end
    first_seen = hook.naks[hook.nak_naming(number)].cycle;
    env.clocks(300);
    quiet_from = first_seen + 200;

    // PULSES
    nak_period_pulse(env.cycle + 20, env.cycle + 20 + 5 - period_start, {what, ", short pulse"}, setup);
    env.clocks(400);
    nak_period_pulse(env.cycle + 20, env.cycle + 20 + 4 - period_start, {what, ", first period end"}, setup);
    second_start = setup + 4;
    env.clocks(400);
    nak_period_pulse(env.cycle + 20, env.cycle + 20 + 4 - second_start, {what, ", second period end"},
                     setup);
    last_end = setup + 3;
    hook.replay_quota[number] = 0;

    // NAKED AGAIN AFTER THE SECOND END ONLY
    env.clocks(800);
    again = naks_naming(hook, number, quiet_from, last_end);
    if (again != 0) begin
      env.error($sformatf("%s: flit %0d NAKed again %0d times before the second period ended at %0d",
                          what, number, again, last_end));
    end
    again = naks_naming(hook, number, last_end, env.cycle);
    if (again == 0) begin
      env.error($sformatf("%s: flit %0d not NAKed again after the second period ended at %0d (first NAK at %0d)",
                          what, number, last_end, first_seen));
    end
    $display("INFO %s: period from %0d, flit %0d NAKed at %0d and %0d times after %0d", what, period_start,
             number, first_seen, again, last_end);
  endtask

  // TESTS
  // The first NAK period after rst_n starts in the first cycle out of reset,
  // and after a link soft reset in the third cycle after the access cycle of
  // the write that clears LINK_CTRL bit 0.
  task test_nak_period_start();
    gfl_hook_select hook = new(0);
    gfl_apb_req release_req;
    gfl_apb_req first_req;
    bit [31:0] reinit_before;
    bit [31:0] reinit_after;
    longint period_start;

    env.watchdog_limit = 300000;
    env.nak_period = NAK_PERIOD_LONG;
    env.hook = hook;
    env.bring_up();
    env.read(1, GFL_REG_CNT_REINIT, reinit_before);
    if (reinit_before != 0) env.error($sformatf("B re-initialized %0d times during bring-up", reinit_before));
    env.clear_counters();
    start_traffic(4000, 200);
    check_period_start(hook, env.reset_release[1] + 2, "after rst_n");
    finish_traffic(1'b1, 100000);

    // LINK SOFT RESET OF B
    reset_event();
    env.write(1, GFL_REG_LINK_CTRL, 1, GFL_APB_ACT_SOFT_RESET, 1);
    env.clocks(100);
    release_req = env.apb[1].post(1'b1, GFL_REG_LINK_CTRL, 0, 0, GFL_APB_ACT_SOFT_RESET, 0);
    first_req = env.apb[1].post(1'b0, GFL_REG_ID, 0);
    env.apb[1].wait_done(first_req);
    check_first_access(release_req, first_req, "link soft reset");
    period_start = release_req.done_cycle + 3;
    wait_back_up();
    env.clocks(1000);
    env.read(1, GFL_REG_CNT_REINIT, reinit_after);
    if (reinit_after != 1) begin
      env.error($sformatf("B re-initialized %0d times across its link soft reset, expected once", reinit_after));
    end
    fresh_session();
    hook = new(0);
    env.hook = hook;
    env.clear_counters();
    start_traffic(4000, 200);
    check_period_start(hook, period_start, "after a link soft reset");
    finish_traffic(1'b1, 100000);
  endtask

endclass
