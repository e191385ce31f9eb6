// Classes of the top-level bench of ddr_cmd_monitor: reference model,
// checker environment, stimulus, coverage and tests.
package dcm_tb_pkg;
  `include "dcm_tb_params.svh"
  `include "dcm_ref_model.svh"
  `include "dcm_scoreboard.svh"
  `include "dcm_stim.svh"
  `include "dcm_coverage.svh"
  `include "dcm_tests.svh"
endpackage
