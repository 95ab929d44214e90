// ============================================================================
// sno_top_small.sv : one controller of four collars for layout
// ============================================================================

// The full build is past the cell count that the layout flow takes in one
// piece, so layout and gate-level simulation run on SNO_CFG_SMALL. It keeps
// every unit of the default build. Its CAM collar needs SNO_CAM_PORTS, which
// syn/sno_top_small.f defines ahead of the RTL.
module sno_top_small
  import sno_pkg::*;
#(
    localparam int unsigned NUM_COLLARS = int'(SNO_CFG_SMALL.num_ctrl) *
                                          int'(SNO_CFG_SMALL.collars_per_ctrl),
    localparam int unsigned NUM_MEM = mem_count(SNO_CFG_SMALL),
    localparam int unsigned NUM_CAM = cam_count(SNO_CFG_SMALL)
) (
    input  logic                              clk_i,
    input  logic                              rst_n_i,
    input  logic                              tck_i,
    input  logic                              trst_n_i,
    input  logic                              tms_i,
    input  logic                              tdi_i,
    output logic                              tdo_o,
    output logic                              tdo_en_o,
    input  sno_apb_req_t                      apb_req_i,
    output sno_apb_rsp_t                      apb_rsp_o,
    output sno_otp_req_t                      otp_req_o,
    input  sno_otp_rsp_t                      otp_rsp_i,
    input  logic                              por_run_i,
    output logic                              irq_o,
    output logic                              busy_o,
    output logic                              error_o,
    output logic                              repair_ready_o,
    output logic            [NUM_COLLARS-1:0] quiesce_req_o,
    input  logic            [NUM_COLLARS-1:0] quiesce_ack_i,
    input  sno_cam_req_t    [    NUM_CAM-1:0] cam_fn_req_i,
    output sno_cam_fn_rsp_t [    NUM_CAM-1:0] cam_fn_rsp_o,
    output sno_cam_req_t    [    NUM_CAM-1:0] cam_req_o,
    input  sno_cam_rsp_t    [    NUM_CAM-1:0] cam_rsp_i,
    input  sno_fn_req_t     [    NUM_MEM-1:0] fn_req_i,
    output sno_fn_rsp_t     [    NUM_MEM-1:0] fn_rsp_o,
    output sno_mem_req_t    [    NUM_MEM-1:0] mem_req_o,
    input  sno_mem_rsp_t    [    NUM_MEM-1:0] mem_rsp_i
);

  // ==========================================================================
  // Top
  // ==========================================================================

  sno_top #(
      .CFG(SNO_CFG_SMALL)
  ) u_top (
      .clk_i         (clk_i),
      .rst_n_i       (rst_n_i),
      .tck_i         (tck_i),
      .trst_n_i      (trst_n_i),
      .tms_i         (tms_i),
      .tdi_i         (tdi_i),
      .tdo_o         (tdo_o),
      .tdo_en_o      (tdo_en_o),
      .apb_req_i     (apb_req_i),
      .apb_rsp_o     (apb_rsp_o),
      .otp_req_o     (otp_req_o),
      .otp_rsp_i     (otp_rsp_i),
      .por_run_i     (por_run_i),
      .irq_o         (irq_o),
      .busy_o        (busy_o),
      .error_o       (error_o),
      .repair_ready_o(repair_ready_o),
      .quiesce_req_o (quiesce_req_o),
      .quiesce_ack_i (quiesce_ack_i),
      .cam_fn_req_i  (cam_fn_req_i),
      .cam_fn_rsp_o  (cam_fn_rsp_o),
      .cam_req_o     (cam_req_o),
      .cam_rsp_i     (cam_rsp_i),
      .fn_req_i      (fn_req_i),
      .fn_rsp_o      (fn_rsp_o),
      .mem_req_o     (mem_req_o),
      .mem_rsp_i     (mem_rsp_i)
  );

endmodule
