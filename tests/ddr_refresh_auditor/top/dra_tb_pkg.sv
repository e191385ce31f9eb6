// Classes of the top-level bench of ddr_refresh_auditor: reference model,
// scoreboard, controller stimulus, coverage and tests.
package dra_tb_pkg;
  `include "dra_tb_params.svh"
  `include "dra_ref_model.svh"
  `include "dra_scoreboard.svh"
  `include "dra_stim.svh"
  `include "dra_coverage.svh"
  `include "dra_tests.svh"
endpackage
