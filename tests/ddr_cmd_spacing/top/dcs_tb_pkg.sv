// Classes of the top-level bench of ddr_cmd_spacing: reference model, checker
// environment, controller stimulus and driver, coverage and tests.
package dcs_tb_pkg;
  `include "dcs_tb_params.svh"
  `include "dcs_types.svh"
  `include "dcs_ref_model.svh"
  `include "dcs_coverage.svh"
  `include "dcs_scoreboard.svh"
  `include "dcs_stim.svh"
  `include "dcs_tests.svh"
endpackage
