// ============================================================================
// tb_gate.sv : reduced build from X, reset and register access
// ============================================================================

`timescale 1ns / 1ps

module tb_gate;
  import sno_pkg::*;
  import sno_tb_pkg::*;

  localparam int unsigned NUM_COLLARS = 2;
  localparam int unsigned RESET_CYCLES = 20;
  localparam int unsigned SETTLE_CYCLES = 8;
  localparam int unsigned READY_CYCLES = 200000;

  // ==========================================================================
  // Clocks and pins
  // ==========================================================================

  logic                           clk;
  logic                           tck;
  logic                           rst_n;
  logic                           por_run;
  sno_otp_req_t                   otp_req;
  sno_otp_rsp_t                   otp_rsp;
  logic                           irq;
  logic                           busy;
  logic                           error;
  logic                           repair_ready;
  sno_fn_req_t  [NUM_COLLARS-1:0] fn_req;
  sno_fn_rsp_t  [NUM_COLLARS-1:0] fn_rsp;
  logic         [NUM_COLLARS-1:0] quiesce_req;
  logic         [NUM_COLLARS-1:0] quiesce_ack;
  sno_mem_req_t [NUM_COLLARS-1:0] mem_req;
  sno_mem_rsp_t [NUM_COLLARS-1:0] mem_rsp;

  initial begin
    clk = 1'b0;
    forever #1.5 clk = ~clk;
  end

  initial begin
    tck = 1'b0;
    forever #10 tck = ~tck;
  end

  tb_apb_if apb (.clk(clk));
  tb_jtag_if jtag (.tck(tck));

  // Idle memories and functional clients that acknowledge every quiesce
  assign fn_req      = '0;
  assign mem_rsp     = '0;
  assign quiesce_ack = quiesce_req;

  // ==========================================================================
  // Design
  // ==========================================================================

  sno_top_small dut (
      .clk_i         (clk),
      .rst_n_i       (rst_n),
      .tck_i         (tck),
      .trst_n_i      (jtag.trst_n),
      .tms_i         (jtag.tms),
      .tdi_i         (jtag.tdi),
      .tdo_o         (jtag.tdo),
      .tdo_en_o      (jtag.tdo_en),
      .apb_req_i     (apb.req),
      .apb_rsp_o     (apb.rsp),
      .otp_req_o     (otp_req),
      .otp_rsp_i     (otp_rsp),
      .por_run_i     (por_run),
      .irq_o         (irq),
      .busy_o        (busy),
      .error_o       (error),
      .repair_ready_o(repair_ready),
      .fn_req_i      (fn_req),
      .fn_rsp_o      (fn_rsp),
      .quiesce_req_o (quiesce_req),
      .quiesce_ack_i (quiesce_ack),
      .mem_req_o     (mem_req),
      .mem_rsp_i     (mem_rsp)
  );

  tb_otp u_otp (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (otp_req),
      .rsp  (otp_rsp)
  );

  // ==========================================================================
  // Output check
  // ==========================================================================

  task automatic check_outputs(string when);
    tb_check(!$isunknown(jtag.tdo), {"tdo_o unknown ", when});
    tb_check(!$isunknown(jtag.tdo_en), {"tdo_en_o unknown ", when});
    tb_check(!$isunknown(apb.rsp), {"apb_rsp_o unknown ", when});
    tb_check(!$isunknown(otp_req), {"otp_req_o unknown ", when});
    tb_check(!$isunknown(irq), {"irq_o unknown ", when});
    tb_check(!$isunknown(busy), {"busy_o unknown ", when});
    tb_check(!$isunknown(error), {"error_o unknown ", when});
    tb_check(!$isunknown(repair_ready), {"repair_ready_o unknown ", when});
    for (int collar = 0; collar < int'(NUM_COLLARS); collar++) begin
      tb_check(!$isunknown(fn_rsp[collar]), $sformatf("fn_rsp_o[%0d] unknown %s", collar, when));
      tb_check(!$isunknown(quiesce_req[collar]), $sformatf(
               "quiesce_req_o[%0d] unknown %s", collar, when));
      tb_check(!$isunknown(mem_req[collar]), $sformatf("mem_req_o[%0d] unknown %s", collar, when));
    end
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin
    jtag_driver  jtag_port;
    apb_driver   apb_port;
    reg_layer    jtag_regs;
    reg_layer    apb_regs;
    logic [31:0] idcode;
    logic [31:0] data;
    int unsigned waited;

    jtag_port   = new(jtag);
    apb_port    = new(apb);
    jtag_regs   = new(jtag_port);
    apb_regs    = new(apb_port);

    // Inputs are driven from time zero, and the design starts from X
    rst_n       = 1'b0;
    por_run     = 1'b0;
    jtag.trst_n = 1'b0;
    jtag.tms    = 1'b1;
    jtag.tdi    = 1'b0;
    apb.req     = '0;
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    jtag_port.reset();
    repeat (SETTLE_CYCLES) @(posedge clk);
    check_outputs("after reset");
    if (tb_errors == 0) $display("gate: every output known %0d cycles after reset", SETTLE_CYCLES);

    waited = 0;
    while (repair_ready !== 1'b1 && waited < READY_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    tb_check(repair_ready === 1'b1, "repair_ready_o not raised after reset");

    jtag_port.read_idcode(idcode);
    tb_check(idcode === IDCODE_VALUE, $sformatf("IDCODE %h", idcode));
    jtag_regs.read({4'h0, HUB_ID}, data);
    tb_check(data === HUB_ID_VALUE, $sformatf("HUB_ID by JTAG %h", data));
    apb_regs.read({4'h0, HUB_ID}, data);
    tb_check(data === HUB_ID_VALUE, $sformatf("HUB_ID by APB %h", data));
    check_outputs("after the register reads");

    if (tb_errors == 0) $display("PASS tb_gate: repair ready after %0d cycles", waited);
    else $display("FAIL tb_gate: %0d errors", tb_errors);
    $finish;
  end

endmodule
