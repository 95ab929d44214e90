// ============================================================================
// tb_macro.sv : macro model on one collar's macro port
// ============================================================================

module tb_macro
  import sno_pkg::*;
  import sno_tb_pkg::*;
  import tb_cam_pkg::*;
#(
    parameter sno_cfg_t CFG = SNO_CFG_DEFAULT
) (
    input  int unsigned gidx,
    input  logic        clk,
    input  logic        repair_ready,
    input  logic        owned,
    input  tb_mem_req_t req,
    output tb_mem_rsp_t rsp,
    input  tb_fn_req_t  fn_req,
    input  tb_fn_rsp_t  fn_rsp
);

  // The collar index is a port rather than a parameter, so that every
  // instance shares one model in the compiled testbench
  sno_collar_cfg_t collar;
  int unsigned     latency;
  int unsigned     ctrl;
  int unsigned     local_index;
  word_t           upper;

  assign collar      = CFG.collar[gidx];
  assign latency     = int'(collar.latency);
  assign ctrl        = gidx / int'(CFG.collars_per_ctrl);
  assign local_index = gidx % int'(CFG.collars_per_ctrl);
  assign upper       = {DATA_W{1'b1}} << collar.width;

  word_t    pipe_a  [4];
  word_t    pipe_b  [4];
  bit [3:0] valid_a;
  bit [3:0] valid_b;
  bit       owned_q;
  sno_red_t red_q;
  sno_red_t red_model;
  macro_model mem_q;

  sno_cam_rsp_t cam_pipe  [4];
  bit     [3:0] cam_valid;

  initial begin
    rsp     = '0;
    owned_q = 1'b0;
    red_q   = '0;
    valid_a = '0;
    valid_b = '0;
    mem_q   = null;
    cam_valid = '0;
  end

  function automatic string port_name(bit port_b);
    return $sformatf("collar %0d.%0d port %s", ctrl, local_index, port_b ? "b" : "a");
  endfunction

  // Functional request and macro port must agree where the grant is given
  function automatic void check_functional(bit port_b, sno_fn_port_t fn, sno_mem_port_t port);
    word_t mask;
    mask = ~upper;
    if (!port.en || port.we !== fn.we || port.addr !== fn.addr ||
        (fn.we && (((port.wdata ^ fn.wdata) & fn.bwe & mask) != '0 ||
                   ((port.bwe ^ fn.bwe) & mask) != '0))) begin
      tb_fail($sformatf("%s: granted functional request not passed to the macro", port_name(port_b)
              ));
    end
  endfunction

  // Every rule of check_ports needs an enable, a grant, a pin of port b, a
  // change of the redundancy pins or, on a ROM, a redundancy pin set. An
  // unknown pin runs the rules, as before the gate.
  function automatic bit port_active();
    return (req.a.en || req.b.en || fn_rsp.gnt_a || fn_rsp.gnt_b || req.b != '0 ||
            req.red != red_q || (collar.port_type == PORT_ROM && req.red != '0)) !== 1'b0;
  endfunction

  function automatic void check_ports(bit fn_a, bit fn_b);
    if (fn_a) check_functional(1'b0, fn_req.a, req.a);
    if (fn_b) check_functional(1'b1, fn_req.b, req.b);
    if ((fn_a || fn_b) && owned_q)
      tb_fail($sformatf("%s: functional grant while owned by test", port_name(fn_b)));
    if (req.a.en && !fn_a && !owned_q) begin
      tb_fail($sformatf("%s: operation without functional or test grant", port_name(1'b0)));
    end
    if (req.b.en && !fn_b && !owned_q) begin
      tb_fail($sformatf("%s: operation without functional or test grant", port_name(1'b1)));
    end
    if ((req.a.en && ((req.a.wdata | req.a.bwe) & upper) != '0) ||
        (req.b.en && ((req.b.wdata | req.b.bwe) & upper) != '0)) begin
      tb_fail($sformatf("collar %0d.%0d: nonzero data or enables above the width", ctrl, local_index));
    end
    if (collar.port_type == PORT_SP && req.b != '0) begin
      tb_fail($sformatf(
              "collar %0d.%0d: port b of a single-port macro not held at zero", ctrl, local_index));
    end
    if (collar.port_type == PORT_ROM && ((req.a.en && req.a.we) || req.b != '0 || req.red != '0)) begin
      tb_fail($sformatf("collar %0d.%0d: ROM macro written, or port b or redundancy pins not at zero",
                        ctrl, local_index));
    end
    if (collar.port_type == PORT_ROM && ((fn_req.a.req && fn_req.a.we && fn_rsp.gnt_a) ||
                                         fn_rsp.gnt_b)) begin
      tb_fail($sformatf("collar %0d.%0d: functional write or port b granted on a ROM", ctrl,
                        local_index));
    end
    if (collar.port_type == PORT_2P && ((req.a.en && req.a.we) || (req.b.en && !req.b.we))) begin
      tb_fail($sformatf("collar %0d.%0d: 2P port used against its direction", ctrl, local_index));
    end
    if (repair_ready && req.red != red_q && !owned_q && !owned) begin
      tb_fail($sformatf(
              "collar %0d.%0d: redundancy pins changed outside test ownership", ctrl, local_index));
    end
  endfunction

  // ==========================================================================
  // CAM kind
  // ==========================================================================

  // Granted functional writes and searches reach the macro unchanged
  function automatic void cam_check_functional(bit fn_write, bit fn_search);
    word_t mask;
    mask = ~upper;
    if (fn_write && (!req.cam.we || req.cam.entry !== fn_req.cam.entry || req.cam.valid !== fn_req.cam.valid ||
                     ((req.cam.word ^ fn_req.cam.word) & mask) != '0)) begin
      tb_fail($sformatf("collar %0d.%0d: granted functional CAM write not passed to the macro", ctrl,
                        local_index));
    end
    if (fn_search && (!req.cam.se || ((req.cam.key ^ fn_req.cam.key) & mask) != '0)) begin
      tb_fail($sformatf("collar %0d.%0d: granted functional CAM search not passed to the macro", ctrl,
                        local_index));
    end
    if (((req.cam.we && ((req.cam.word & upper) != '0 || int'(req.cam.entry) >= int'(collar.depth))) ||
         (req.cam.se && (req.cam.key & upper) != '0)) === 1'b1) begin
      tb_fail($sformatf("collar %0d.%0d: CAM entry %0d or data above the width %h %h", ctrl,
                        local_index, req.cam.entry, req.cam.word & upper, req.cam.key & upper));
    end
  endfunction

  // Search outputs leave the model SL edges after the search. Match lines
  // above the entries and every output outside the valid cycle are junk.
  task automatic cam_edge();
    bit           fn_write;
    bit           fn_search;
    sno_cam_rsp_t out;
    sno_cam_rsp_t junk;
    cam_model     core;

    fn_write  = fn_req.cam.we && fn_rsp.gnt_a;
    fn_search = fn_req.cam.se && fn_rsp.gnt_b;
    core      = (sb != null) ? sb.collars[gidx].cam_mem : null;
    if (tb_top.top.rst_n === 1'b1) begin
      if ((req.cam.we || req.cam.se || fn_rsp.gnt_a || fn_rsp.gnt_b) !== 1'b0) begin
        cam_check_functional(fn_write, fn_search);
      end
      if (sb != null && (req.cam.we || req.cam.se || sb.watching(gidx))) begin
        sb.cycle = tb_top.top.cycle;
        sb.observe(gidx, req, fn_write, fn_search);
      end
`ifndef SNO_TB_PORTS_ONLY
      if (sb != null && sb.collars[gidx].cam_due.size() != 0) begin
        sb.cycle = tb_top.top.cycle;
        sb.cam_check_bus(sb.collars[gidx], tb_top.dut.tbus_rsp[ctrl].rvalid,
                         tb_top.dut.tbus_rsp[ctrl].rdata);
      end
`endif
    end
    owned_q = owned;

    // A search sees every write of an earlier edge, none of its own
    if (cam_valid != '0) begin
      for (int i = 0; i < 3; i++) cam_pipe[i] = cam_pipe[i+1];
      cam_valid = cam_valid >> 1;
    end
    if (core != null && req.cam.se === 1'b1) begin
      cam_pipe[latency-1]  = core.search(req.cam.key & ~upper);
      cam_valid[latency-1] = 1'b1;
    end
    if (core != null && req.cam.we === 1'b1) core.write(int'(req.cam.entry), req.cam.word & ~upper, req.cam.valid);

    junk       = sno_cam_rsp_t'(junk_word[$bits(sno_cam_rsp_t)-1:0]);
    out        = cam_valid[0] ? cam_pipe[0] : junk;
    for (int e = int'(collar.depth); e < int'(MAX_CAM_ENTRIES); e++) out.match[e] = junk.match[e];
    if (!junk_enable) out = cam_valid[0] ? cam_pipe[0] : '0;
    rsp.cam <= out;
  endtask

  always @(posedge clk) begin
    bit         fn_a;
    bit         fn_b;
    word_t      data_a;
    word_t      data_b;
    macro_model mem;

    if (collar.port_type == PORT_CAM) cam_edge();
    else begin
      fn_a = fn_req.a.req && fn_rsp.gnt_a;
      fn_b = fn_req.b.req && fn_rsp.gnt_b;

      // Port checks, from the first edge after the core reset has been applied
      // A random start state holds until the first clock edge inside reset,
      // because an asynchronous reset that starts low gives no edge.
      if (tb_top.top.rst_n === 1'b1) begin
        if (port_active()) check_ports(fn_a, fn_b);

`ifdef SNO_TB_PORTS_ONLY
        // The test bus is out of sight, so the first test operation of a grant
        // stands for the repair write that precedes it
        if (sb != null && ((req.a.en && !fn_a) || (req.b.en && !fn_b)))
          tb_top_pkg::port_repair_write(gidx, req.red);
`endif

        if (sb != null && (req.a.en || req.b.en || sb.watching(gidx))) begin
          sb.cycle = tb_top.top.cycle;
          sb.observe(gidx, req, fn_a, fn_b);
        end

`ifndef SNO_TB_PORTS_ONLY
        // Repair register load from the test bus
        if (sb != null && tb_top.dut.tbus_req[ctrl].own && tb_top.dut.tbus_req[ctrl].repair_we &&
            int'(tb_top.dut.tbus_req[ctrl].collar) == local_index) begin
          sb.on_repair_write(gidx, tb_top.dut.tbus_req[ctrl].repair);
        end
`endif
      end
      red_q   = req.red;
      owned_q = owned;

      // Array. The model takes the pins whenever they or the model change, so
      // that a peek between edges sees them as before.
      mem = (sb != null) ? sb.collars[gidx].mem : null;
      if (mem != null && (mem != mem_q || req.red !== red_model)) begin
        mem.red   = req.red;
        red_model = req.red;
      end
      mem_q = mem;
      if ((valid_a | valid_b) != '0) begin
        for (int i = 0; i < 3; i++) begin
          pipe_a[i] = pipe_a[i+1];
          pipe_b[i] = pipe_b[i+1];
        end
        valid_a = valid_a >> 1;
        valid_b = valid_b >> 1;
      end
      if (mem != null && (req.a.en || req.b.en)) begin
        if (req.a.en && !req.a.we) begin
          pipe_a[latency-1]  = mem.read(int'(req.a.addr));
          valid_a[latency-1] = 1'b1;
        end
        if (req.b.en && !req.b.we) begin
          pipe_b[latency-1]  = mem.read(int'(req.b.addr), 1'b1);
          valid_b[latency-1] = 1'b1;
        end
        if (req.a.en && req.a.we) mem.write(int'(req.a.addr), req.a.wdata, req.a.bwe, 1'b0);
        if (req.b.en && req.b.we) mem.write(int'(req.b.addr), req.b.wdata, req.b.bwe, 1'b1);
      end

      // Bits above the width and data outside the valid cycle are junk
      data_a = valid_a[0] ? (pipe_a[0] | (junk_word & upper)) : junk_word;
      data_b = valid_b[0] ? (pipe_b[0] | (junk_word_b & upper)) : junk_word_b;
      if (!junk_enable) begin
        data_a = valid_a[0] ? pipe_a[0] : '0;
        data_b = valid_b[0] ? pipe_b[0] : '0;
      end
      rsp.rdata_a <= data_a;
      rsp.rdata_b <= data_b;
    end
  end

endmodule
