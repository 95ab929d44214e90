// ============================================================================
// sno_net_link.sv : ring link with repeater stages
// ============================================================================

module sno_net_link #(
    parameter int unsigned STAGES = 1,
    parameter type         flit_t = sno_pkg::sno_flit_t
) (
    input  logic  clk_i,
    input  logic  rst_n_i,
    input  flit_t in_i,
    output flit_t out_o
);

  if (STAGES == 0) begin : g_wire

    assign out_o = in_i;

    // Reset is unused on a plain wire
    logic unused_reset;
    assign unused_reset = rst_n_i ^ clk_i;

  end else begin : g_stages

    flit_t stage_q[STAGES];

    always_ff @(posedge clk_i or negedge rst_n_i) begin
      if (!rst_n_i) begin
        for (int i = 0; i < int'(STAGES); i++) stage_q[i] <= '0;
      end else begin
        stage_q[0] <= in_i;
        for (int i = 1; i < int'(STAGES); i++) stage_q[i] <= stage_q[i-1];
      end
    end

    assign out_o = stage_q[STAGES-1];

  end

endmodule
