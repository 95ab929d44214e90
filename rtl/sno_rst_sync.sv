// ============================================================================
// sno_rst_sync.sv : reset synchronizer, asynchronous assert
// ============================================================================

module sno_rst_sync (
    input  logic clk_i,
    input  logic rst_n_i,
    output logic rst_n_o
);

  logic meta_q;
  logic sync_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      meta_q <= 1'b0;
      sync_q <= 1'b0;
    end else begin
      meta_q <= 1'b1;
      sync_q <= meta_q;
    end
  end

  assign rst_n_o = sync_q;

endmodule
