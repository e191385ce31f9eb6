// Classes of the top-level bench of ddr_frame_addr_seq: pin types, reference
// model, coverage, scoreboard, stimulus and tests.
package dfs_tb_pkg;
  `include "dfs_tb_params.svh"
  `include "dfs_types.svh"
  `include "dfs_ref_model.svh"
  `include "dfs_coverage.svh"
  `include "dfs_scoreboard.svh"
  `include "dfs_stim.svh"
  `include "dfs_tests.svh"
endpackage
