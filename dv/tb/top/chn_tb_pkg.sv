package chn_tb_pkg;
  import chn_tb_defs_pkg::*;

  `include "chn_tb_items.svh"
  `include "chn_tb_ref_model.svh"
  `include "chn_tb_stream.svh"
  `include "chn_tb_cpu.svh"
  `include "chn_tb_scoreboard.svh"
  `include "chn_tb_stimulus.svh"
  `include "chn_tb_env.svh"
  `include "chn_tb_tests.svh"
  `include "chn_tb_tests_pcap.svh"

  // The netlist build leaves out the tests that reach into the RTL hierarchy.
`ifndef CHN_NETLIST
  `include "chn_tb_tests_update.svh"
  `include "chn_tb_tests_elephant.svh"
  `include "chn_tb_tests_exc.svh"
  `include "chn_tb_tests_regs.svh"
  `include "chn_tb_tests_toggle.svh"
  `include "chn_tb_tests_gaps.svh"
  `include "chn_tb_tests_meet.svh"
`endif

  // TEST CLASS OF THE TOP
`ifdef CHN_NETLIST
  typedef chn_tb_test chn_tb_top_test;
`else
  typedef chn_tb_meet_test chn_tb_top_test;
`endif

endpackage
