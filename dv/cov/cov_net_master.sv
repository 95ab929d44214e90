// ============================================================================
// cov_net_master.sv : ring master outcomes, resends and drops
// ============================================================================

module cov_net_master
  import sno_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_n_i,
    input logic                      req_valid_i,
    input sno_net_req_t              req_i,
    input logic                      req_ready_o,
    input logic                      rsp_valid_o,
    input sno_acc_rsp_t              rsp_o,
    input sno_flit_t                 ring_o,
    input sno_flit_t                 ring_i,
    input logic        [COUNT_W-1:0] retry_count_o,
    input logic        [COUNT_W-1:0] drop_count_o
);

  typedef enum logic [1:0] {
    HEAD_REQUEST,
    HEAD_RESPONSE,
    HEAD_UNKNOWN
  } head_e;

  logic               write_q;
  logic               sent_q;
  logic [COUNT_W-1:0] retry_start_q;
  logic [COUNT_W-1:0] drop_q;
  head_e              head_q;
  logic [COUNT_W-1:0] resends;
  logic               dropped;
  logic               node_down;

  // Access and ring history
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      write_q       <= 1'b0;
      sent_q        <= 1'b0;
      retry_start_q <= '0;
      drop_q        <= '0;
      head_q        <= HEAD_UNKNOWN;
    end else begin
      if (req_valid_i && req_ready_o) begin
        write_q       <= req_i.write;
        sent_q        <= 1'b0;
        retry_start_q <= retry_count_o;
      end else if (ring_o.valid && ring_o.sop) begin
        sent_q <= 1'b1;
      end

      drop_q <= drop_count_o;

      if (ring_i.valid && ring_i.sop) begin
        unique case (ring_i.data[15:13])
          PKT_READ, PKT_WRITE: head_q <= HEAD_REQUEST;
          PKT_RESP:            head_q <= HEAD_RESPONSE;
          default:             head_q <= HEAD_UNKNOWN;
        endcase
      end
    end
  end

  assign resends   = retry_count_o - retry_start_q;
  assign dropped   = drop_count_o != drop_q;
  assign node_down = rsp_o.status == ST_LINK && !sent_q;

  // Values are passed to sample(), because a covergroup that reads module
  // signals itself sees one instance only under Verilator
  covergroup cg_master_access with function sample (
      sno_status_e status, logic write, logic [COUNT_W-1:0] resend_count, logic refused
  );
    cp_status: coverpoint status {
      bins ok = {ST_OK};
      bins decode = {ST_DECODE};
      bins busy = {ST_BUSY};
      bins illegal = {ST_ILLEGAL};
      bins not_ready = {ST_NOT_READY};
      bins link = {ST_LINK};
    }
    cp_kind: coverpoint write {
      bins read = {1'b0};
      bins write = {1'b1};
    }
    cp_resends: coverpoint resend_count {
      bins none = {0};
      bins one = {1};
      bins two = {2};
      bins limit = {RING_RETRY_LIMIT};
    }
    cp_node_down: coverpoint refused {bins refused = {1'b1};}
    x_kind_resends: cross cp_kind, cp_resends;
  endgroup

  covergroup cg_master_drop with function sample (head_e head);
    cp_head: coverpoint head {
      bins returned_request = {HEAD_REQUEST};
      bins response = {HEAD_RESPONSE};
      bins unknown = {HEAD_UNKNOWN};
    }
  endgroup

  cg_master_access master_access = new();
  cg_master_drop   master_drop = new();

  always_ff @(posedge clk_i) begin
    if (rst_n_i && rsp_valid_o) master_access.sample(rsp_o.status, write_q, resends, node_down);
    if (rst_n_i && dropped) master_drop.sample(head_q);
  end

  // A covergroup whose sample() calls were optimized away is freed by Verilator,
  // which then writes its bins from freed memory. Reading the handles keeps them.
  final begin
    if (master_access == null || master_drop == null) $error("cov_net_master: covergroup lost");
  end

endmodule
