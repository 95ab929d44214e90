// ============================================================================
// sno_top.sv : hub, ring of controllers and collars
// ============================================================================

// Named sweep builds choose their configuration with this macro
`ifndef SNO_TOP_CFG
`define SNO_TOP_CFG SNO_CFG_DEFAULT
`endif

module sno_top
  import sno_pkg::*;
#(
    parameter sno_cfg_t CFG = `SNO_TOP_CFG,
    parameter type apb_req_t = sno_apb_req_t,
    parameter type apb_rsp_t = sno_apb_rsp_t,
    parameter type fn_req_t = sno_fn_req_t,
    parameter type fn_rsp_t = sno_fn_rsp_t,
    parameter type mem_req_t = sno_mem_req_t,
    parameter type mem_rsp_t = sno_mem_rsp_t,
    parameter type cam_fn_req_t = sno_cam_req_t,
    parameter type cam_fn_rsp_t = sno_cam_fn_rsp_t,
    parameter type cam_req_t = sno_cam_req_t,
    parameter type cam_rsp_t = sno_cam_rsp_t,
    parameter type otp_req_t = sno_otp_req_t,
    parameter type otp_rsp_t = sno_otp_rsp_t,
    localparam int unsigned NUM_CTRL = int'(CFG.num_ctrl),
    localparam int unsigned COLLARS_PER_CTRL = int'(CFG.collars_per_ctrl),
    localparam int unsigned NUM_COLLARS = NUM_CTRL * COLLARS_PER_CTRL,
    localparam int unsigned NUM_MEM = mem_count(CFG),
    localparam int unsigned NUM_CAM = cam_count(CFG)
) (
    input  logic                          clk_i,
    input  logic                          rst_n_i,
    input  logic                          tck_i,
    input  logic                          trst_n_i,
    input  logic                          tms_i,
    input  logic                          tdi_i,
    output logic                          tdo_o,
    output logic                          tdo_en_o,
    input  apb_req_t                      apb_req_i,
    output apb_rsp_t                      apb_rsp_o,
    output otp_req_t                      otp_req_o,
    input  otp_rsp_t                      otp_rsp_i,
    input  logic                          por_run_i,
    output logic                          irq_o,
    output logic                          busy_o,
    output logic                          error_o,
    output logic                          repair_ready_o,
    output logic        [NUM_COLLARS-1:0] quiesce_req_o,
    input  logic        [NUM_COLLARS-1:0] quiesce_ack_i,
`ifdef SNO_CAM_PORTS
    input  cam_fn_req_t [    NUM_CAM-1:0] cam_fn_req_i,
    output cam_fn_rsp_t [    NUM_CAM-1:0] cam_fn_rsp_o,
    output cam_req_t    [    NUM_CAM-1:0] cam_req_o,
    input  cam_rsp_t    [    NUM_CAM-1:0] cam_rsp_i,
`endif
    input  fn_req_t     [    NUM_MEM-1:0] fn_req_i,
    output fn_rsp_t     [    NUM_MEM-1:0] fn_rsp_o,
    output mem_req_t    [    NUM_MEM-1:0] mem_req_o,
    input  mem_rsp_t    [    NUM_MEM-1:0] mem_rsp_i
);

  // ==========================================================================
  // Elaboration checks
  // ==========================================================================

  if (cfg_check(CFG) != CFG_OK) begin : g_bad_cfg
    $error("sno_top: configuration rejected, rule %0d", cfg_check(CFG));
  end

  // The CAM port group is declared by a macro, because a port array cannot
  // have zero elements.
`ifdef SNO_CAM_PORTS
  if (NUM_CAM == 0) begin : g_bad_cam_ports
    $error("sno_top: SNO_CAM_PORTS is defined, but the configuration has no CAM collar");
  end
`else
  if (NUM_CAM != 0) begin : g_bad_cam_ports
    $error("sno_top: %0d CAM collars in the configuration need SNO_CAM_PORTS", NUM_CAM);
  end
`endif

  // ==========================================================================
  // Core reset
  // ==========================================================================

  logic rst_n;

  sno_rst_sync u_rst_sync (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .rst_n_o(rst_n)
  );

  // ==========================================================================
  // Nets between blocks
  // ==========================================================================

  sno_flit_t     [     NUM_CTRL:0] ring_out;
  sno_flit_t     [     NUM_CTRL:0] ring_hop;
  sno_sb_down_t  [   NUM_CTRL-1:0] sb_down;
  logic          [   NUM_CTRL-1:0] sb_down_ready;
  sno_sb_up_t    [   NUM_CTRL-1:0] sb_up;
  logic          [   NUM_CTRL-1:0] sb_up_ready;
  sno_tbus_req_t [   NUM_CTRL-1:0] tbus_req;
  sno_tbus_rsp_t [   NUM_CTRL-1:0] tbus_rsp;
  sno_tbus_rsp_t [NUM_COLLARS-1:0] collar_rsp;
  logic          [  NUM_COLLARS:0] chain;
  logic                            chain_shift;
  logic                            chain_update;
  logic                            chain_capture;

  // ==========================================================================
  // Hub
  // ==========================================================================

  sno_hub #(
      .CFG      (CFG),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t),
      .otp_req_t(otp_req_t),
      .otp_rsp_t(otp_rsp_t)
  ) u_hub (
      .clk_i          (clk_i),
      .rst_n_i        (rst_n),
      .tck_i          (tck_i),
      .trst_n_i       (trst_n_i),
      .tms_i          (tms_i),
      .tdi_i          (tdi_i),
      .tdo_o          (tdo_o),
      .tdo_en_o       (tdo_en_o),
      .apb_req_i      (apb_req_i),
      .apb_rsp_o      (apb_rsp_o),
      .otp_req_o      (otp_req_o),
      .otp_rsp_i      (otp_rsp_i),
      .por_run_i      (por_run_i),
      .irq_o          (irq_o),
      .busy_o         (busy_o),
      .error_o        (error_o),
      .repair_ready_o (repair_ready_o),
      .ring_o         (ring_out[0]),
      .ring_i         (ring_hop[NUM_CTRL]),
      .sb_down_o      (sb_down),
      .sb_down_ready_i(sb_down_ready),
      .sb_up_i        (sb_up),
      .sb_up_ready_o  (sb_up_ready),
      .quiesce_req_o  (quiesce_req_o),
      .quiesce_ack_i  (quiesce_ack_i),
      .chain_o        (chain[0]),
      .chain_i        (chain[NUM_COLLARS]),
      .chain_shift_o  (chain_shift),
      .chain_update_o (chain_update),
      .chain_capture_o(chain_capture)
  );

  // ==========================================================================
  // Ring links
  // ==========================================================================

  for (genvar hop = 0; hop <= NUM_CTRL; hop++) begin : g_link
    sno_net_link #(
        .STAGES(int'(CFG.ring_stages))
    ) u_link (
        .clk_i  (clk_i),
        .rst_n_i(rst_n),
        .in_i   (ring_out[hop]),
        .out_o  (ring_hop[hop])
    );
  end

  // ==========================================================================
  // Controllers
  // ==========================================================================

  for (genvar ctrl = 0; ctrl < NUM_CTRL; ctrl++) begin : g_ctrl
    sno_ctrl #(
        .CFG(CFG),
        .IDX(ctrl)
    ) u_ctrl (
        .clk_i          (clk_i),
        .rst_n_i        (rst_n),
        .ring_i         (ring_hop[ctrl]),
        .ring_o         (ring_out[ctrl+1]),
        .sb_down_i      (sb_down[ctrl]),
        .sb_down_ready_o(sb_down_ready[ctrl]),
        .sb_up_o        (sb_up[ctrl]),
        .sb_up_ready_i  (sb_up_ready[ctrl]),
        .tbus_req_o     (tbus_req[ctrl]),
        .tbus_rsp_i     (tbus_rsp[ctrl])
    );

    // Read data return, OR of the collars
    always_comb begin
      tbus_rsp[ctrl] = '0;
      for (int index = 0; index < int'(COLLARS_PER_CTRL); index++) begin
        tbus_rsp[ctrl] = sno_tbus_rsp_t'(tbus_rsp[ctrl] | collar_rsp[ctrl*COLLARS_PER_CTRL+index]);
      end
    end
  end

  // ==========================================================================
  // Collars
  // ==========================================================================

  localparam logic [MAX_COLLARS-1:0] CAM_MASK = cam_collars(CFG);

  // Collar at a port slot of one kind, the inverse of port_slot
  function automatic int unsigned slot_collar(logic cam, int unsigned slot);
    int unsigned seen;
    int unsigned found;
    seen  = 0;
    found = 0;
    for (int index = 0; index < int'(NUM_COLLARS); index++) begin
      if (CAM_MASK[index] == cam) begin
        if (seen == slot) found = index;
        seen++;
      end
    end
    return found;
  endfunction

  for (genvar slot = 0; slot < NUM_MEM; slot++) begin : g_collar
    localparam int unsigned GIDX = slot_collar(1'b0, slot);

    sno_collar #(
        .CFG      (CFG),
        .GIDX     (GIDX),
        .fn_req_t (fn_req_t),
        .fn_rsp_t (fn_rsp_t),
        .mem_req_t(mem_req_t),
        .mem_rsp_t(mem_rsp_t)
    ) u_collar (
        .clk_i          (clk_i),
        .rst_n_i        (rst_n),
        .fn_req_i       (fn_req_i[slot]),
        .fn_rsp_o       (fn_rsp_o[slot]),
        .mem_req_o      (mem_req_o[slot]),
        .mem_rsp_i      (mem_rsp_i[slot]),
        .tbus_req_i     (tbus_req[GIDX/COLLARS_PER_CTRL]),
        .tbus_rsp_o     (collar_rsp[GIDX]),
        .chain_i        (chain[GIDX]),
        .chain_o        (chain[GIDX+1]),
        .chain_shift_i  (chain_shift),
        .chain_update_i (chain_update),
        .chain_capture_i(chain_capture)
    );
  end

`ifdef SNO_CAM_PORTS
  for (genvar slot = 0; slot < NUM_CAM; slot++) begin : g_cam_collar
    localparam int unsigned GIDX = slot_collar(1'b1, slot);

    sno_collar_cam #(
        .CFG      (CFG),
        .GIDX     (GIDX),
        .fn_req_t (cam_fn_req_t),
        .fn_rsp_t (cam_fn_rsp_t),
        .mem_req_t(cam_req_t),
        .mem_rsp_t(cam_rsp_t)
    ) u_collar (
        .clk_i     (clk_i),
        .rst_n_i   (rst_n),
        .fn_req_i  (cam_fn_req_i[slot]),
        .fn_rsp_o  (cam_fn_rsp_o[slot]),
        .mem_req_o (cam_req_o[slot]),
        .mem_rsp_i (cam_rsp_i[slot]),
        .tbus_req_i(tbus_req[GIDX/COLLARS_PER_CTRL]),
        .tbus_rsp_o(collar_rsp[GIDX])
    );
  end
`endif

  // A CAM collar has no repair register, so the chain passes it by.
  for (genvar collar = 0; collar < NUM_COLLARS; collar++) begin : g_chain
    if (CAM_MASK[collar]) begin : g_pass
      assign chain[collar+1] = chain[collar];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  for (genvar ctrl = 0; ctrl < NUM_CTRL; ctrl++) begin : g_assert_ctrl
    logic [COLLARS_PER_CTRL-1:0] granted;

    always_comb begin
      for (int index = 0; index < int'(COLLARS_PER_CTRL); index++) begin
        granted[index] = collar_rsp[ctrl*COLLARS_PER_CTRL+index].own_gnt;
      end
    end

    // One owned collar per controller
    assert property (@(posedge clk_i) disable iff (!rst_n) $onehot0(granted))
    else $error("sno_top: controller %0d owns more than one collar", ctrl);

    // Read data only from the owned collar
    assert property (@(posedge clk_i) disable iff (!rst_n)
                     tbus_rsp[ctrl].rvalid |-> tbus_rsp[ctrl].own_gnt)
    else $error("sno_top: read data without ownership on controller %0d", ctrl);
  end
`endif

endmodule
