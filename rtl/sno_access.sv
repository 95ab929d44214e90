// ============================================================================
// sno_access.sv : register access unit, TAP and APB to the hub
// ============================================================================

module sno_access #(
    parameter sno_pkg::sno_cfg_t CFG = sno_pkg::SNO_CFG_DEFAULT,
    parameter type apb_req_t = sno_pkg::sno_apb_req_t,
    parameter type apb_rsp_t = sno_pkg::sno_apb_rsp_t,
    parameter type acc_req_t = sno_pkg::sno_acc_req_t,
    parameter type acc_rsp_t = sno_pkg::sno_acc_rsp_t
) (
    input  logic                                        tck_i,
    input  logic                                        trst_n_i,
    input  logic                                        tms_i,
    input  logic                                        tdi_i,
    output logic                                        tdo_o,
    output logic                                        tdo_en_o,
    input  logic                                        clk_i,
    input  logic                                        rst_n_i,
    input  apb_req_t                                    apb_req_i,
    output apb_rsp_t                                    apb_rsp_o,
    output logic                                        core_req_valid_o,
    output acc_req_t                                    core_req_o,
    input  logic                                        core_req_ready_i,
    input  logic                                        core_rsp_valid_i,
    input  acc_rsp_t                                    core_rsp_i,
    output sno_pkg::sno_owner_e [sno_pkg::MAX_CTRL-1:0] owner_o,
    output logic                [sno_pkg::MAX_CTRL-1:0] lock_forced_o
);

  import sno_pkg::*;

  logic            tck_rst_n;
  logic            capture;
  logic            update;
  sno_access_in_t  update_word;
  sno_access_out_t capture_word;

  logic            hs_req;
  logic            hs_req_tag;
  acc_req_t        hs_req_word;
  logic            hs_ack;
  logic            hs_ack_tag;
  acc_rsp_t        hs_ack_rsp;

  logic            jtag_valid;
  acc_req_t        jtag_req;
  logic            jtag_ready;
  logic            jtag_rsp_valid;
  logic            apb_valid;
  acc_req_t        apb_req;
  logic            apb_ready;
  logic            apb_rsp_valid;
  acc_rsp_t        arb_rsp;

  // ==========================================================================
  // TCK domain
  // ==========================================================================

  sno_rst_sync u_tck_rst_sync (
      .clk_i  (tck_i),
      .rst_n_i(trst_n_i),
      .rst_n_o(tck_rst_n)
  );

  sno_tap #(
      .access_in_t (sno_access_in_t),
      .access_out_t(sno_access_out_t)
  ) u_tap (
      .tck_i           (tck_i),
      .trst_n_i        (trst_n_i),
      .tms_i           (tms_i),
      .tdi_i           (tdi_i),
      .tdo_o           (tdo_o),
      .tdo_en_o        (tdo_en_o),
      .access_capture_o(capture),
      .access_capture_i(capture_word),
      .access_update_o (update),
      .access_word_o   (update_word)
  );

  sno_access_cdc_tck #(
      .acc_req_t   (acc_req_t),
      .acc_rsp_t   (acc_rsp_t),
      .access_in_t (sno_access_in_t),
      .access_out_t(sno_access_out_t)
  ) u_cdc_tck (
      .tck_i         (tck_i),
      .rst_n_i       (tck_rst_n),
      .core_rst_n_i  (rst_n_i),
      .capture_i     (capture),
      .capture_word_o(capture_word),
      .update_i      (update),
      .update_word_i (update_word),
      .req_o         (hs_req),
      .req_tag_o     (hs_req_tag),
      .req_word_o    (hs_req_word),
      .ack_i         (hs_ack),
      .ack_tag_i     (hs_ack_tag),
      .ack_rsp_i     (hs_ack_rsp)
  );

  // ==========================================================================
  // Core domain
  // ==========================================================================

  sno_access_cdc_clk #(
      .acc_req_t(acc_req_t),
      .acc_rsp_t(acc_rsp_t)
  ) u_cdc_clk (
      .clk_i      (clk_i),
      .rst_n_i    (rst_n_i),
      .req_i      (hs_req),
      .req_tag_i  (hs_req_tag),
      .req_word_i (hs_req_word),
      .ack_o      (hs_ack),
      .ack_tag_o  (hs_ack_tag),
      .ack_rsp_o  (hs_ack_rsp),
      .valid_o    (jtag_valid),
      .req_o      (jtag_req),
      .ready_i    (jtag_ready),
      .rsp_valid_i(jtag_rsp_valid),
      .rsp_i      (arb_rsp)
  );

  sno_apb_slave #(
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t),
      .acc_req_t(acc_req_t),
      .acc_rsp_t(acc_rsp_t)
  ) u_apb_slave (
      .clk_i      (clk_i),
      .rst_n_i    (rst_n_i),
      .apb_req_i  (apb_req_i),
      .apb_rsp_o  (apb_rsp_o),
      .valid_o    (apb_valid),
      .req_o      (apb_req),
      .ready_i    (apb_ready),
      .rsp_valid_i(apb_rsp_valid),
      .rsp_i      (arb_rsp)
  );

  sno_access_arb #(
      .CFG      (CFG),
      .acc_req_t(acc_req_t),
      .acc_rsp_t(acc_rsp_t)
  ) u_arb (
      .clk_i           (clk_i),
      .rst_n_i         (rst_n_i),
      .jtag_valid_i    (jtag_valid),
      .jtag_req_i      (jtag_req),
      .jtag_ready_o    (jtag_ready),
      .jtag_rsp_valid_o(jtag_rsp_valid),
      .apb_valid_i     (apb_valid),
      .apb_req_i       (apb_req),
      .apb_ready_o     (apb_ready),
      .apb_rsp_valid_o (apb_rsp_valid),
      .rsp_o           (arb_rsp),
      .core_req_valid_o(core_req_valid_o),
      .core_req_o      (core_req_o),
      .core_req_ready_i(core_req_ready_i),
      .core_rsp_valid_i(core_rsp_valid_i),
      .core_rsp_i      (core_rsp_i),
      .owner_o         (owner_o),
      .lock_forced_o   (lock_forced_o)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  core_rsp_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) core_rsp_valid_i |-> !$isunknown(
      core_rsp_i
  ))
  else $error("core response unknown");

  core_req_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) core_req_valid_o |-> !$isunknown(
      core_req_o
  ))
  else $error("core request unknown");
`endif

endmodule
