// ============================================================================
// tb_env.svh : environment and base class of the top-level tests
// ============================================================================

// Every test extends this class and overrides body(). Helpers, monitors and
// their state are members, so a test calls them by name.
class tb_env;

  `include "tb_env_types.svh"

  // ==========================================================================
  // Handles
  // ==========================================================================

  virtual tb_top_if  vif;
  virtual tb_jtag_if jtag;
  virtual tb_apb_if  apb;
  jtag_driver        jtag_port;
  apb_driver         apb_port;
  reg_layer          jtag_regs;
  reg_layer          apb_regs;
  string             test_name;
  bit                expect_bira;
  longint            watchdog_cycles;

  // ==========================================================================
  // Sideband monitor state
  // ==========================================================================

  // Each ADMIT closes with one GRANT or DENY, each GRANT with one RESULT,
  // and the weight of the granted collars stays within the budget
  longint      grant_cycle  [N];
  longint      result_cycle [N];
  bit          admit_open   [NUM_CTRL];
  bit          grant_open   [NUM_CTRL];
  int unsigned open_collar  [NUM_CTRL];
  int unsigned weight_sum;
  int unsigned budget_model;
  int unsigned admits;
  int unsigned grants;
  int unsigned denials;
  int unsigned results;
  int unsigned dones        [NUM_CTRL];
  int unsigned starts       [NUM_CTRL];
  int unsigned aborts       [NUM_CTRL];
  bit          abort_open   [NUM_CTRL];
  longint      abort_cycle  [NUM_CTRL];
  longint      start_cycle  [NUM_CTRL];
  longint      done_cycle   [NUM_CTRL];
  sno_err_e    last_deny    [N];

  // ==========================================================================
  // Ring corruption state
  // ==========================================================================

  bit          ring_corrupt_enable;
  int unsigned ring_corrupt_rate;
  int unsigned ring_burst     [NUM_CTRL+1];
  bit          corrupt_packet [NUM_CTRL+1];
  int unsigned corrupt_flit   [NUM_CTRL+1];
  int unsigned flit_index     [NUM_CTRL+1];
  int unsigned ring_corrupted;
  longint      last_corrupt_cycle;
  longint      hop0_corrupt_cycle;
  longint      corrupt_log    [$];

  // ==========================================================================
  // Link 0 request monitor state
  // ==========================================================================

  bit          request_open;
  longint      request_cycle;
  bit          request_seen  [NUM_CTRL];
  logic [15:0] request_flits [$];
  logic [15:0] last_request  [NUM_CTRL][$];
  int unsigned resends_seen;

  `include "tb_env_monitors.svh"
  `include "tb_env_core.svh"
  `include "tb_env_session.svh"
  `include "tb_env_repair.svh"
  `include "tb_env_sideband.svh"
  `include "tb_env_transparent.svh"
  `include "tb_env_infield.svh"

  function new();
    weight_sum          = 0;
    budget_model        = int'(BUDGET_RESET);
    admits              = 0;
    grants              = 0;
    denials             = 0;
    results             = 0;
    ring_corrupt_enable = 1'b0;
    ring_corrupt_rate   = 500;
    ring_corrupted      = 0;
    last_corrupt_cycle  = -1;
    hop0_corrupt_cycle  = -1;
    request_open        = 1'b0;
    resends_seen        = 0;
    foreach (admit_open[c]) begin
      admit_open[c]   = 1'b0;
      grant_open[c]   = 1'b0;
      abort_open[c]   = 1'b0;
      dones[c]        = 0;
      starts[c]       = 0;
      aborts[c]       = 0;
      request_seen[c] = 1'b0;
    end
    foreach (ring_burst[i]) begin
      ring_burst[i]     = 0;
      corrupt_packet[i] = 1'b0;
      flit_index[i]     = 0;
    end
    init_sideband();
    init_transparent();
    init_infield();
  endfunction

  // ==========================================================================
  // Test
  // ==========================================================================

  virtual task body();
  endtask

  // A test of the models alone leaves the design in reset
  virtual function bit uses_design();
    return 1'b1;
  endfunction

  // Starts the monitors at time zero, resets the design, runs the test and
  // ends the simulation
  task run(string name, virtual tb_top_if top_vif, virtual tb_jtag_if jtag_vif,
           virtual tb_apb_if apb_vif);
    test_name = name;
    vif       = top_vif;
    jtag      = jtag_vif;
    apb       = apb_vif;

    // Reset falls after time zero, so that a random start state sees an edge
    vif.rst_n   = 1'b1;
    vif.por_run = 1'b0;
    jtag.trst_n = 1'b0;
    jtag.tms    = 1'b1;
    jtag.tdi    = 1'b0;
    apb.req     = '0;
    foreach (client_ack_delay[i]) begin
      client_ack_delay[i] = 4;
      client_traffic[i]   = 1'b0;
    end
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 4000000;
    if ($test$plusargs("no_junk")) junk_enable = 1'b0;

    sb = new(CFG);
    foreach (sb.collars[i]) begin
      sb.collars[i].mem = new(sb.collars[i].geo);
      if (sb.collars[i].mem.read_only()) begin
        string error;
        if (!sb.collars[i].mem.load_image(error) || !sb.collars[i].load_rom_image(error)) begin
          tb_fail($sformatf("collar %0d ROM image: %s", i, error));
        end
      end else begin
        sb.collars[i].mem.randomize_contents();
      end
      if (sb.collars[i].cam) sb.collars[i].cam_mem.randomize_contents();
    end
    jtag_port = new(jtag);
    apb_port  = new(apb);
    jtag_regs = new(jtag_port);
    apb_regs  = new(apb_port);

    start_monitors();
    fork
      watchdog();
    join_none

    #0.5;
    if (uses_design()) reset_all();
    else vif.rst_n = 1'b0;
    $display("INFO: test %s starts at cycle %0d", test_name, vif.cycle);
`ifdef SNO_TB_PORTS_ONLY
    // Every other test reads or forces nets inside the design, or relies on
    // the sideband counts
    if (!(test_name inside {"jtag_mats", "apb_mats", "gate_session"})) begin
      tb_fail($sformatf("test %s is refused in ports-only mode, which has no view inside the design",
                        test_name));
      finish_test();
    end
`endif
    // The test runs in a process of its own, so that its wait fork and
    // disable fork reach only the processes it started itself
    fork
      body();
    join
    finish_test();
  endtask

  task finish_test();
    wait_cycles(10);
    if (tb_errors == 0) $display("PASS: %s", test_name);
    else begin
      $display("FAIL: %s with %0d errors", test_name, tb_errors);
      $error("test %s failed", test_name);
    end
    $finish;
  endtask

  // Cycle watchdog
  task watchdog();
    wait (watchdog_cycles != 0);
    wait (vif.cycle >= watchdog_cycles);
    tb_fail($sformatf("watchdog: test %s still running after %0d cycles", test_name,
                      watchdog_cycles));
    $display("FAIL: %s", test_name);
    $error("watchdog");
    $finish;
  endtask

  task start_monitors();
`ifdef SNO_TB_PORTS_ONLY
    fork
      watch_ports();
      watch_outputs();
    join_none
`else
    fork
      watch_sideband();
      watch_ring();
      watch_link0();
    join_none
    start_sideband();
    start_transparent();
    start_infield();
`endif
  endtask

endclass
