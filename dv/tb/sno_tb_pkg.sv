// ============================================================================
// sno_tb_pkg.sv : testbench classes and shared testbench state
// ============================================================================

package sno_tb_pkg;
  import sno_pkg::*;
  import tb_cam_pkg::*;

  `include "tb_ports.svh"
  `include "tb_macro_model.svh"
  `include "tb_march_model.svh"
  `include "tb_reg_access.svh"
  `include "tb_scoreboard.svh"

  // ==========================================================================
  // Client controls, written by the tests
  // ==========================================================================

  bit          client_traffic   [MAX_COLLARS];
  int unsigned client_ack_delay [MAX_COLLARS];
  bit          client_never_ack [MAX_COLLARS];
  bit          client_drop_ack  [MAX_COLLARS];
  int unsigned client_drop_back [MAX_COLLARS];
  int unsigned client_grants    [MAX_COLLARS];
  int unsigned client_reads     [MAX_COLLARS];

  // CAM clients: requests made through quiesce and ownership, and the
  // searches checked against the client's own entries
  bit          client_cam_press    [MAX_COLLARS];
  int unsigned client_cam_writes   [MAX_COLLARS];
  int unsigned client_cam_searches [MAX_COLLARS];
  int unsigned client_cam_checked  [MAX_COLLARS];
  int unsigned client_cam_hits     [MAX_COLLARS];
  int unsigned client_cam_held     [MAX_COLLARS];
  int unsigned client_cam_refused  [MAX_COLLARS];
  int unsigned client_cam_errors   [MAX_COLLARS];

  // Read data outside the valid cycle, one word for each port
  word_t       junk_word;
  word_t       junk_word_b;
  bit          junk_enable = 1'b1;

endpackage
