// Behavioral models, checkers and tests of the home node's top-level testbench
package hn_tb_pkg;
  import pvh_pkg::*;

  `include "hn_model_dpi.svh"
  `include "hn_tb_util.svh"
  `include "hn_checker.svh"
  `include "hn_agent.svh"
  `include "hn_axi_mem.svh"
  `include "hn_io_master.svh"
  `include "hn_env.svh"
  `include "hn_sram_inject.svh"
  `include "hn_test_lib.svh"
  `include "test_basic.svh"
  `include "test_table.svh"
  `include "test_races.svh"
  `include "test_random.svh"
  `include "test_perf.svh"
  `include "test_io.svh"
  `include "test_errors.svh"
  `include "test_directed.svh"
  `include "test_checks.svh"
  `include "test_phase.svh"
  `include "test_cover.svh"
  `include "test_bad_addr.svh"
  `include "test_replies.svh"
  `include "test_stash.svh"
  `include "hn_tests.svh"
endpackage
