// ============================================================================
// sva_seq.sv : origin order and CAM-ML sequencer checks
// ============================================================================

module sno_sva_seq #(
    parameter type op_t = sno_pkg::sno_seq_op_t
) (
    input logic                           clk_i,
    input logic                           rst_n_i,
    input logic                           collar_start_i,
    input logic [     sno_pkg::LAT_W-1:0] collar_latency,
    input op_t                            op_o,
    input logic                           start_cam,
    input logic [sno_pkg::CAM_ADDR_W-1:0] cam_entries_m1,
    input logic                           transparent_i,
    input logic                           abort_i,
    input logic                           busy_o,
    input logic                           done_o,
    input logic                           pair_na_o,
    input logic                           restore_o
);

  import sno_pkg::*;

  localparam int unsigned SINCE_W = 3;

  // ==========================================================================
  // Observers
  // ==========================================================================

  logic               origin_read;
  logic               origin_write;
  logic [  LAT_W-1:0] latency_q;
  logic               origin_valid_q;
  logic [ ADDR_W-1:0] origin_addr_q;
  logic [SINCE_W-1:0] since_q;

  assign origin_read  = op_o.valid && !op_o.we && op_o.desc.origin;
  assign origin_write = op_o.valid && op_o.we && op_o.desc.origin;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      latency_q      <= '0;
      origin_valid_q <= 1'b0;
      origin_addr_q  <= '0;
      since_q        <= '1;
    end else if (collar_start_i) begin
      latency_q      <= collar_latency;
      origin_valid_q <= 1'b0;
      since_q        <= '1;
    end else if (origin_read) begin
      origin_valid_q <= 1'b1;
      origin_addr_q  <= op_o.addr;
      since_q        <= SINCE_W'(1);
    end else if (since_q != '1) begin
      since_q <= since_q + 1'b1;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  origin_write_spaced_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    origin_write |-> origin_valid_q && origin_addr_q == op_o.addr &&
                     since_q >= SINCE_W'(latency_q) + 1'b1);

  pair_never_origin_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) !op_o.pair_desc.origin);

  origin_write_reached_c :
  cover property (@(posedge clk_i) disable iff (!rst_n_i)
    origin_write && op_o.pass == PASS_TEST && since_q == SINCE_W'(latency_q) + 1'b1);

  sweep_write_reached_c :
  cover property (@(posedge clk_i) disable iff (!rst_n_i)
    origin_write && op_o.pass == PASS_RESTORE);

  // ==========================================================================
  // CAM-ML
  // ==========================================================================

  // The abort that opens the invalidate sweep is one that comes before the
  // last CAM-ML operation has left the sequencer.
  logic               cam_run_q;
  logic               cam_transp_q;
  logic               cam_last_q;
  logic               cam_aborted_q;
  logic [DEPTH_W-1:0] cam_entries_q;
  logic [DEPTH_W-1:0] cam_swept_q;
  logic               cam_abort_taken;

  assign cam_abort_taken = abort_i && cam_run_q && !cam_aborted_q && !cam_last_q &&
      !(op_o.valid && op_o.last) && (busy_o || done_o);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      cam_run_q     <= 1'b0;
      cam_transp_q  <= 1'b0;
      cam_last_q    <= 1'b0;
      cam_aborted_q <= 1'b0;
      cam_entries_q <= '0;
      cam_swept_q   <= '0;
    end else if (collar_start_i) begin
      cam_run_q     <= start_cam && !transparent_i;
      cam_transp_q  <= start_cam && transparent_i;
      cam_last_q    <= 1'b0;
      cam_aborted_q <= 1'b0;
      cam_entries_q <= DEPTH_W'(cam_entries_m1) + 1'b1;
      cam_swept_q   <= '0;
    end else begin
      if (op_o.valid && op_o.last) cam_last_q <= 1'b1;
      if (cam_abort_taken) cam_aborted_q <= 1'b1;
      if (cam_aborted_q && op_o.valid) cam_swept_q <= cam_swept_q + 1'b1;
    end
  end

  cam_transparent_quiet_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) cam_transp_q |-> !op_o.valid);

  cam_transparent_na_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) cam_transp_q && done_o |-> pair_na_o);

  cam_normal_applicable_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) cam_run_q |-> !pair_na_o);

  cam_sweep_in_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    cam_aborted_q && op_o.valid |-> op_o.we && !op_o.desc.cam_valid &&
                                     op_o.addr == ADDR_W'(cam_swept_q) &&
                                     cam_swept_q < cam_entries_q);

  cam_sweep_whole_before_done_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    cam_aborted_q && done_o |-> cam_swept_q == cam_entries_q);

  cam_sweep_flagged_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    cam_aborted_q && cam_swept_q < cam_entries_q |-> restore_o && busy_o && !done_o);

  cam_sweep_done_c :
  cover property (@(posedge clk_i) disable iff (!rst_n_i) cam_aborted_q && done_o);

endmodule

bind sno_seq sno_sva_seq #(
    .op_t(op_t)
) u_sva_seq (
    .clk_i         (clk_i),
    .rst_n_i       (rst_n_i),
    .collar_start_i(collar_start_i),
    .collar_latency(collar_latency),
    .op_o          (op_o),
    .start_cam     (start_cam),
    .cam_entries_m1(CAM_SIZE[collar_i].entries_m1),
    .transparent_i (transparent_i),
    .abort_i       (abort_i),
    .busy_o        (busy_o),
    .done_o        (done_o),
    .pair_na_o     (pair_na_o),
    .restore_o     (restore_o)
);
