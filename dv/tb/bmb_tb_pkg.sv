// Top-level testbench classes
package bmb_tb_pkg;
  import bmb_pkg::*;

  // Rising edges since time 0, kept by the testbench top
  longint unsigned tb_cycle;
  // Set once the first rising edge with rst_ni low has passed
  bit tb_checks_on;

  `include "bmb_tb_stim.svh"
  `include "bmb_tb_bus.svh"
  `include "bmb_tb_sb.svh"
  `include "bmb_tb_regmap.svh"
  `include "bmb_tb_table.svh"
  `include "bmb_tb_age_check.svh"

  // Cover counts gathered by the channel monitor
  class bmb_tb_cover;
    longint scan_words;
    longint scan_stalls;
    longint res_stalls;
    longint ctx_entries;
    longint clip_reports;
    longint reset_in_phase[4];
    longint boundary_events[4];
    longint lane_merge_cycles;
  endclass

  // Handles the bound monitor reports into
  bmb_tb_sb    env_sb;
  bmb_tb_cover env_cover;
  bmb_tb_table env_table;
  bmb_tb_age_check env_age;
endpackage
