// Top-level testbench classes

package bbp_tb_pkg;
  timeunit 1ps; timeprecision 1fs;
  import bbp_pkg::*;

  // Waive lint in the class files
  // Members set by other classes look undriven or unused to lint, and run-time delays are never
  // zero.
  /* verilator lint_off DECLFILENAME */
  /* verilator lint_off UNDRIVEN */
  /* verilator lint_off ZERODLY */
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */
  /* verilator lint_off UNUSEDSIGNAL */
  `include "bbp_model_dpi.svh"
  `include "bbp_tb_regs.svh"
  `include "bbp_tb_log.svh"
  `include "bbp_tb_axil_master.svh"
  `include "bbp_tb_axi_mem.svh"
  `include "bbp_tb_rf_driver.svh"
  `include "bbp_tb_pin_monitor.svh"
  `include "bbp_tb_coverage.svh"
  `include "bbp_tb_record_board.svh"
  `include "bbp_tb_env.svh"
  `include "bbp_tb_firmware.svh"
  `include "bbp_tb_invariants.svh"
  `include "bbp_tb_cases.svh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on WIDTHTRUNC */
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on ZERODLY */
  /* verilator lint_on UNDRIVEN */
  /* verilator lint_on DECLFILENAME */
endpackage
