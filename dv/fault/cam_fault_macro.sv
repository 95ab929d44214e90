// ============================================================================
// cam_fault_macro.sv : CAM macro model on one collar
// ============================================================================

module cam_fault_macro
  import sno_pkg::*;
  import tb_cam_pkg::*;
  import cam_fault_pkg::*;
#(
    parameter sno_cfg_t    CFG  = SNO_CFG_CAM,
    parameter int unsigned GIDX = 0
) (
    input  logic        clk,
    input  logic        rst_n,
    input  tb_mem_req_t req,
    output tb_mem_rsp_t rsp
);

  localparam bit IS_CAM = CFG.collar[GIDX].port_type == PORT_CAM;
  localparam int unsigned LATENCY = int'(CFG.collar[GIDX].latency);

  sno_cam_rsp_t pipe  [4];
  bit           valid [4];
  longint       cycle;

  initial begin
    rsp   = '0;
    cycle = 0;
    foreach (valid[i]) valid[i] = 1'b0;
  end

  // Search outputs SL cycles after the search
  always @(posedge clk) begin
    cycle++;
    for (int i = 0; i < 3; i++) begin
      pipe[i]  = pipe[i+1];
      valid[i] = valid[i+1];
    end
    valid[3] = 1'b0;
    if (IS_CAM && rst_n === 1'b1 && ports[GIDX] != null &&
        (req.cam.se === 1'b1 || req.cam.we === 1'b1)) begin
      pipe[LATENCY-1]  = ports[GIDX].operate(req.cam, cycle);
      valid[LATENCY-1] = req.cam.se === 1'b1;
    end
    rsp.cam <= valid[0] ? pipe[0] : '0;
  end

  // Pin rules of the two kinds, each reported once
  bit [1:0] reported = '0;

  function automatic void pin_rule(int unsigned rule, bit broken, string text);
    if (!broken || reported[rule]) return;
    reported[rule] = 1'b1;
    tb_fail($sformatf("collar %0d %s", GIDX, text));
  endfunction

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      pin_rule(0, IS_CAM && $isunknown({req.cam.se, req.cam.we}),
               "drives unknown CAM write or search enables");
      pin_rule(1, !IS_CAM && (req.a.en === 1'b1 || req.b.en === 1'b1),
               "is in no session but sees an operation");
    end
  end

endmodule
