// ============================================================================
// tb_access_openocd.sv : TAP driven by OpenOCD over remote_bitbang
// ============================================================================

`timescale 1ns / 1ps

module tb_access_openocd;

  import sno_pkg::*;

  import "DPI-C" function int rbb_listen(input int port, input string port_file);
  import "DPI-C" function int rbb_accept();
  import "DPI-C" function int rbb_read();
  import "DPI-C" function void rbb_write(input int c);
  import "DPI-C" function void rbb_close();

  localparam real CLK_HALF = 1.5;
  localparam real TCK_HALF = 10.0;
  localparam int unsigned WATCHDOG_CYCLES = 20_000_000;
  localparam int unsigned CORE_DELAY = 17;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic tck = 1'b0;
  logic trst_n = 1'b1;
  logic tms = 1'b1;
  logic tdi = 1'b0;
  logic tdo;
  logic tdo_en;

  sno_apb_req_t apb_req = '0;
  sno_apb_rsp_t apb_rsp;
  logic core_req_valid;
  sno_acc_req_t core_req;
  logic core_req_ready = 1'b0;
  logic core_rsp_valid = 1'b0;
  sno_acc_rsp_t core_rsp = '0;
  sno_owner_e [MAX_CTRL-1:0] owner;
  logic [MAX_CTRL-1:0] lock_forced;

  sno_access #(
      .CFG(SNO_CFG_DEFAULT)
  ) dut (
      .tck_i           (tck),
      .trst_n_i        (trst_n),
      .tms_i           (tms),
      .tdi_i           (tdi),
      .tdo_o           (tdo),
      .tdo_en_o        (tdo_en),
      .clk_i           (clk),
      .rst_n_i         (rst_n),
      .apb_req_i       (apb_req),
      .apb_rsp_o       (apb_rsp),
      .core_req_valid_o(core_req_valid),
      .core_req_o      (core_req),
      .core_req_ready_i(core_req_ready),
      .core_rsp_valid_i(core_rsp_valid),
      .core_rsp_i      (core_rsp),
      .owner_o         (owner),
      .lock_forced_o   (lock_forced)
  );

  initial forever #(CLK_HALF) clk = !clk;

  int unsigned cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "FAIL watchdog: %0d cycles", cycle);
  end

  // ==========================================================================
  // Core responder with a small register file
  // ==========================================================================

  bit [31:0] registers[bit [15:0]];
  string executed[$];
  bit busy = 0;
  int unsigned countdown;
  sno_acc_req_t held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy = 0;
      core_req_ready <= 1'b0;
      core_rsp_valid <= 1'b0;
    end else begin
      core_rsp_valid <= 1'b0;
      core_req_ready <= !busy;
      if (busy) begin
        countdown--;
        if (countdown == 0) begin
          automatic sno_acc_rsp_t answer = '0;
          if (held.write) registers[held.addr] = held.wdata;
          else if (registers.exists(held.addr)) answer.rdata = registers[held.addr];
          executed.push_back($sformatf("%s %s %h %h", held.source.name(),
                                       held.write ? "write" : "read", held.addr,
                                       held.write ? held.wdata : answer.rdata));
          core_rsp_valid <= 1'b1;
          core_rsp       <= answer;
          busy = 0;
        end
      end else if (core_req_valid && core_req_ready) begin
        held = core_req;
        countdown = CORE_DELAY;
        busy = 1;
        core_req_ready <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // remote_bitbang loop
  // ==========================================================================

  // Every pin write takes half a TCK period, so the core clock runs on
  // while OpenOCD scans and polls.
  string port_file;
  string expected[$];
  int port;
  int command;
  bit quit = 0;
  int errors = 0;

  initial begin
    if (!$value$plusargs("rbb_port_file=%s", port_file)) port_file = "";
    if (!$value$plusargs("rbb_port=%d", port)) port = 0;
    #(1.0);
    rst_n  = 1'b0;
    trst_n = 1'b0;
    #(6.0);
    trst_n = 1'b1;
    repeat (4) @(posedge clk);
    #0.2;
    rst_n = 1'b1;

    port = rbb_listen(port, port_file);
    if (port < 0) $fatal(1, "FAIL cannot listen for remote_bitbang");
    $display("remote_bitbang listening on 127.0.0.1:%0d", port);
    if (rbb_accept() != 0) $fatal(1, "FAIL remote_bitbang accept");

    while (!quit) begin
      command = rbb_read();
      case (command)
        "0", "1", "2", "3", "4", "5", "6", "7": begin
          tck = command[2];
          tms = command[1];
          tdi = command[0];
          #(TCK_HALF);
        end
        "R": rbb_write(tdo ? "1" : "0");
        "r", "s", "t", "u": begin
          trst_n = !(((command - "r") & 2) != 0);
          #(TCK_HALF);
        end
        "B", "b": ;
        "Q", -1: quit = 1;
        default: begin
          $error("FAIL remote_bitbang command %0d", command);
          errors++;
        end
      endcase
    end
    rbb_close();

    // What OpenOCD asked the core to do, in order
    expected = '{"SRC_JTAG write 0100 deadbeef", "SRC_JTAG read 0100 deadbeef",
                 "SRC_JTAG write 2010 0000a5a5", "SRC_JTAG read 2010 0000a5a5"};
    if (executed.size() != expected.size()) begin
      $error("FAIL core executed %0d accesses, expected %0d", executed.size(), expected.size());
      errors++;
    end
    foreach (executed[i]) begin
      $display("executed %s", executed[i]);
      if (i < expected.size() && executed[i] != expected[i]) begin
        $error("FAIL access %0d: %s, expected %s", i, executed[i], expected[i]);
        errors++;
      end
    end
    if (errors == 0) $display("PASS tb_access_openocd");
    else $fatal(1, "FAIL tb_access_openocd: %0d errors", errors);
    $finish;
  end

endmodule
