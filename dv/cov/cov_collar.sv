// ============================================================================
// cov_collar.sv : test bus operations per port type and ownership
// ============================================================================

module cov_collar
  import sno_pkg::*;
(
    input logic                clk_i,
    input logic                rst_n_i,
    input sno_port_type_e      port_type_i,
    input int unsigned         local_i,
    input sno_fn_req_t         fn_req_i,
    input sno_tbus_req_t       tbus_req_i,
    input sno_tbus_rsp_t       tbus_rsp_o,
    input logic                chain_shift_i,
    input logic                chain_update_i
);

  typedef enum logic [1:0] {
    OP_READ,
    OP_WRITE,
    OP_PAIRED_READ
  } op_kind_e;

  logic     own_here;
  logic     issue;
  logic     own_gnt_q;
  op_kind_e op_kind;

  assign own_here  = tbus_req_i.own && tbus_req_i.collar == COLLAR_W'(local_i);
  assign issue     = own_here && tbus_rsp_o.own_gnt && tbus_req_i.op.en;

  always_comb begin
    if (tbus_req_i.op.we) op_kind = OP_WRITE;
    else if (tbus_req_i.pair.en) op_kind = OP_PAIRED_READ;
    else op_kind = OP_READ;
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) own_gnt_q <= 1'b0;
    else own_gnt_q <= tbus_rsp_o.own_gnt;
  end

  // Values are passed to sample(), because a covergroup that reads module
  // signals itself sees one instance only under Verilator
  covergroup cg_collar_op with function sample (sno_port_type_e port, op_kind_e kind);
    cp_port_type: coverpoint port {
      bins single_port = {PORT_SP};
      bins two_port = {PORT_2P};
      bins dual_port = {PORT_DP};
    }
    cp_op: coverpoint kind {
      bins read = {OP_READ};
      bins write = {OP_WRITE};
      bins paired_read = {OP_PAIRED_READ};
    }
    x_port_type_op: cross cp_port_type, cp_op;
  endgroup

  covergroup cg_collar_dual_port with function sample (logic main_b);
    cp_main_port: coverpoint main_b {
      bins port_a = {1'b0};
      bins port_b = {1'b1};
    }
  endgroup

  covergroup cg_collar_owner with function sample (
      logic blocked, logic [1:0] grant, logic repair_load, logic chain_shift, logic chain_update
  );
    cp_functional_blocked: coverpoint blocked {bins blocked = {1'b1};}
    cp_grant: coverpoint grant {
      bins granted = {2'b01};
      bins released = {2'b10};
    }
    cp_repair_load: coverpoint repair_load {bins loaded = {1'b1};}
    cp_chain_shift: coverpoint chain_shift {bins shifted = {1'b1};}
    cp_chain_update: coverpoint chain_update {bins updated = {1'b1};}
  endgroup

  cg_collar_op        collar_op = new();
  cg_collar_dual_port collar_dual_port = new();
  cg_collar_owner     collar_owner = new();

  always_ff @(posedge clk_i) begin
    if (rst_n_i && issue) collar_op.sample(port_type_i, op_kind);
    if (rst_n_i && issue && port_type_i == PORT_DP) collar_dual_port.sample(tbus_req_i.main_b);
    if (rst_n_i) begin
      collar_owner.sample(own_here && (fn_req_i.a.req || fn_req_i.b.req), {own_gnt_q, tbus_rsp_o.own_gnt},
                          own_here && tbus_req_i.repair_we, chain_shift_i, chain_update_i);
    end
  end

  // A covergroup whose sample() calls were optimized away is freed by Verilator,
  // which then writes its bins from freed memory. Reading the handles keeps them.
  final begin
    if (collar_op == null || collar_dual_port == null || collar_owner == null) begin
      $error("cov_collar: covergroup lost");
    end
  end

endmodule
