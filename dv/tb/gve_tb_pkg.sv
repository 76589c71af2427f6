// Top-level testbench classes

package gve_tb_pkg;
  import gve_job_pkg::*;

  // The classes mix register fields, enums and int arithmetic on purpose, so
  // width extension warnings are waived inside the package only.
  /* verilator lint_off WIDTHEXPAND */

  `include "gve_tb_util.svh"
  `include "gve_tb_model.svh"
  `include "gve_tb_apb_driver.svh"
  `include "gve_tb_axi_mem.svh"
  `include "gve_tb_cand_source.svh"
  `include "gve_tb_watchdog.svh"
  `include "gve_tb_cover_slice.svh"
  `include "gve_tb_scoreboard.svh"
  `include "gve_tb_env.svh"

  // Summarize the cycles per CTU of every instance on one line
  function automatic void gve_tb_update_cycles(gve_tb_env envs[$]);
    int unsigned worst = 0;
    string details = "";
    foreach (envs[i]) begin
      int unsigned value = envs[i].cycles_per_ctu();
      if (value == 0) continue;
      if (value > worst) worst = value;
      details = {
        details,
        $sformatf(" %s %0d over %0d CTUs", envs[i].name, value, envs[i].scoreboard.ctus_done)
      };
    end
    if (worst > 0) gve_tb_log::cycles_line = $sformatf("cycles/CTU: %0d (%s )", worst, details);
  endfunction
  /* verilator lint_on WIDTHEXPAND */

endpackage
