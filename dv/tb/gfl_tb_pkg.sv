package gfl_tb_pkg;
  import gfl_ref_pkg::*;

  `include "gfl_regs.vh"

  `include "gfl_tb_util.svh"
  `include "gfl_tb_lane.svh"
  `include "gfl_tb_axis.svh"
  `include "gfl_tb_apb.svh"
  `include "gfl_tb_scoreboard.svh"
  `include "gfl_tb_model.svh"
  `include "gfl_tb_share.svh"
  `include "gfl_tb_cover.svh"
  `include "gfl_tb_env.svh"
  `include "gfl_tb_hooks.svh"
  `include "gfl_tb_tests.svh"
  `include "gfl_tb_tests_selective.svh"
  `include "gfl_tb_tests_cover.svh"
  `include "gfl_tb_tests_model2.svh"
  `include "gfl_tb_tests_review3.svh"
  `include "gfl_tb_tests_mutkill.svh"
  `include "gfl_tb_tests_mutkill2.svh"
  `include "gfl_tb_tests_range.svh"
endpackage
