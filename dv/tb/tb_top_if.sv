// ============================================================================
// tb_top_if.sv : pins and probes of the top-level testbench
// ============================================================================

interface tb_top_if (
    input logic clk,
    input logic tck
);
  import sno_pkg::*;
  import sno_tb_pkg::*;
  import tb_cfg_pkg::*;

  // ==========================================================================
  // Pins
  // ==========================================================================

  logic                 rst_n;
  logic                 por_run;
  sno_otp_req_t         otp_req;
  sno_otp_rsp_t         otp_rsp;
  logic                 irq;
  logic                 busy;
  logic                 error;
  logic                 repair_ready;
  tb_fn_req_t   [N-1:0] fn_req;
  tb_fn_rsp_t   [N-1:0] fn_rsp;
  logic         [N-1:0] quiesce_req;
  logic         [N-1:0] quiesce_ack;
  tb_mem_req_t  [N-1:0] mem_req;
  tb_mem_rsp_t  [N-1:0] mem_rsp;
  logic         [N-1:0] owned;
  longint               cycle;

  initial cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Nets inside the design
  // ==========================================================================

  // Left undriven in ports-only builds
  sno_flit_t     [NUM_CTRL:0] ring_hop;
  sno_sb_down_t  [NUM_CTRL-1:0] sb_down;
  logic          [NUM_CTRL-1:0] sb_down_ready;
  sno_sb_up_t    [NUM_CTRL-1:0] sb_up;
  logic          [NUM_CTRL-1:0] sb_up_ready;
  sno_tbus_req_t [NUM_CTRL-1:0] tbus_req;
  sno_tbus_rsp_t [NUM_CTRL-1:0] tbus_rsp;

  // Valid bits alone, for monitors that sleep while the ring or the sideband
  // is idle. An event on a whole bus wakes at every change of its data and
  // costs more than a wake at every edge.
  logic          [NUM_CTRL:0]   ring_valid;
  logic          [NUM_CTRL-1:0] sb_down_valid;

  for (genvar i = 0; i <= NUM_CTRL; i++) begin : g_ring_valid
    assign ring_valid[i] = ring_hop[i].valid;
  end

  for (genvar c = 0; c < NUM_CTRL; c++) begin : g_down_valid
    assign sb_down_valid[c] = sb_down[c].valid;
  end

  // ==========================================================================
  // Requests to the testbench module
  // ==========================================================================

  // Each request is taken when its count changes. Forces live in the module,
  // because a class cannot force a net.

  // Ring hop vector held for one clk edge
  sno_flit_t [NUM_CTRL:0] ring_force_value;
  int unsigned            ring_force_count;

  // Update stage of a collar held at a value, or released
  bit                     update_flip       [N];
  logic [CHAIN_W-1:0]     update_flip_value [N];
  int unsigned            update_flip_count;

  // Repair chain: 0 intact, 1 output low, 2 output high, 3 one link broken
  int unsigned            chain_fault_kind;
  int unsigned            chain_fault_count;

  // Quiesce acknowledge of a client held at a value, or released
  bit                     ack_force         [N];
  logic                   ack_force_value   [N];
  int unsigned            ack_force_count;

  // Functional access by the client of one collar
  int unsigned            direct_gidx;
  bit                     direct_write;
  int unsigned            direct_addr;
  word_t                  direct_wdata;
  word_t                  direct_rdata;
  bit                     direct_go;
  bit                     direct_done;

  // Own-data mode of the client of one collar, and its counts
  int unsigned            keep_gidx;
  int                     keep_mode;
  bit                     keep_go;
  bit                     keep_ack;
  bit                     keep_done;
  int unsigned            keep_errors;
  int unsigned            keep_reads;
  int unsigned            keep_writes;

  initial begin
    ring_force_count  = 0;
    update_flip_count = 0;
    chain_fault_kind  = 0;
    chain_fault_count = 0;
    ack_force_count   = 0;
    direct_go         = 1'b0;
    direct_done       = 1'b0;
    keep_go           = 1'b0;
    keep_ack          = 1'b0;
    foreach (update_flip[g]) begin
      update_flip[g] = 1'b0;
      ack_force[g]   = 1'b0;
    end
  end

endinterface
