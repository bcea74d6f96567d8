// Top-level tests of selective replay and live lane add and remove
class gfl_selective_tests extends gfl_top_tests;

  function new(gfl_tb_env env);
    super.new(env);
  endfunction

  virtual task automatic run_more(output bit found);
    found = 1'b1;
    case (env.test_name)
      default: found = 1'b0;
    endcase
  endtask

endclass
