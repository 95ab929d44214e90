// ============================================================================
// cov_net_node.sv : ring node requests, responses and faults seen
// ============================================================================

module cov_net_node
  import sno_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_n_i,
    input int unsigned               node_i,
    input sno_flit_t                 ring_i,
    input sno_flit_t                 ring_o,
    input logic        [COUNT_W-1:0] drop_count_o,
    input logic        [COUNT_W-1:0] stale_count_o,
    input logic        [COUNT_W-1:0] replay_count_o
);

  sno_pkt_hdr_t       head_in;
  sno_pkt_hdr_t       head_out;
  logic               request_here;
  logic               status_next_q;
  logic [COUNT_W-1:0] drop_q;
  logic [COUNT_W-1:0] stale_q;
  logic [COUNT_W-1:0] replay_q;
  logic [        1:0] fault;

  assign head_in  = sno_pkt_hdr_t'(ring_i.data);
  assign head_out = sno_pkt_hdr_t'(ring_o.data);
  assign request_here = ring_i.valid && ring_i.sop && head_in.node == CTRL_W'(node_i) &&
                        (head_in.ptype == PKT_READ || head_in.ptype == PKT_WRITE);

  // The status flit follows the node's own response header
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      status_next_q <= 1'b0;
      drop_q        <= '0;
      stale_q       <= '0;
      replay_q      <= '0;
    end else begin
      if (ring_o.valid && ring_o.sop) begin
        status_next_q <= head_out.ptype == PKT_RESP && head_out.node == CTRL_W'(node_i);
      end else if (ring_o.valid) begin
        status_next_q <= 1'b0;
      end
      drop_q   <= drop_count_o;
      stale_q  <= stale_count_o;
      replay_q <= replay_count_o;
    end
  end

  assign fault = {stale_count_o != stale_q, drop_count_o != drop_q};

  // Values are passed to sample(), because a covergroup that reads module
  // signals itself sees one instance only under Verilator
  covergroup cg_node_request with function sample (logic [2:0] ptype, logic resend);
    cp_type: coverpoint ptype {
      bins read = {PKT_READ};
      bins write = {PKT_WRITE};
    }
    cp_retry: coverpoint resend {
      bins first = {1'b0};
      bins resend = {1'b1};
    }
    x_type_retry: cross cp_type, cp_retry;
  endgroup

  covergroup cg_node_response with function sample (logic [3:0] status);
    cp_status: coverpoint status {
      bins ok = {ST_OK};
      bins decode = {ST_DECODE};
      bins busy = {ST_BUSY};
      bins illegal = {ST_ILLEGAL};
      bins not_ready = {ST_NOT_READY};
    }
  endgroup

  covergroup cg_node_fault with function sample (logic drop, logic stale, logic replay);
    cp_drop: coverpoint drop {bins dropped = {1'b1};}
    cp_stale: coverpoint stale {bins stale = {1'b1};}
    cp_replay: coverpoint replay {bins replayed = {1'b1};}
  endgroup

  cg_node_request  node_request = new();
  cg_node_response node_response = new();
  cg_node_fault    node_fault = new();

  always_ff @(posedge clk_i) begin
    if (rst_n_i && request_here) node_request.sample(head_in.ptype, head_in.reserved[HDR_RETRY_BIT]);
    if (rst_n_i && status_next_q && ring_o.valid) node_response.sample(ring_o.data[3:0]);
    if (rst_n_i && (|fault || replay_count_o != replay_q)) begin
      node_fault.sample(fault[0], fault[1], replay_count_o != replay_q);
    end
  end

  // A covergroup whose sample() calls were optimized away is freed by Verilator,
  // which then writes its bins from freed memory. Reading the handles keeps them.
  final begin
    if (node_request == null || node_response == null || node_fault == null) begin
      $error("cov_net_node: covergroup lost");
    end
  end

endmodule
