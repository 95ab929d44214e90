// ============================================================================
// cov_cam.sv : CAM match-line runs, search fails, stops and aborts
// ============================================================================

// ============================================================================
// Sequencer: elements, patterns, latencies, holds and sweeps
// ============================================================================

module cov_cam_seq
  import sno_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_n_i,
    input logic                         collar_start_i,
    input logic                         transparent_i,
    input sno_port_type_e               port_type_i,
    input logic           [DEPTH_W-1:0] entries_i,
    input logic           [WIDTH_W-1:0] width_i,
    input logic           [  LAT_W-1:0] latency_i,
    input logic                         hold_i,
    input logic                         abort_i,
    input logic                         pair_na_o,
    input sno_seq_op_t                  op_o
);

  typedef enum logic [1:0] {
    SPOT_FIRST,
    SPOT_INNER,
    SPOT_LAST
  } spot_e;

  typedef enum logic {
    HOLD_IN_RUN,
    HOLD_IN_SWEEP
  } hold_e;

  // The invalidate sweep writes carry element number 6
  localparam logic [ELEM_W-1:0] SWEEP_ELEMENT = ELEM_W'(6);
  localparam logic [ELEM_W-1:0] M3 = ELEM_W'(2);

  logic                cam;
  logic                cam_op;
  logic                run_op;
  logic                sweep_op;
  logic                search;
  logic                in_run_q;
  logic                in_sweep_q;
  logic                hold_q;
  logic                start_q;
  logic [DEPTH_W-1:0] sweep_count_q;
  logic [DEPTH_W-1:0] sweep_next_q;
  logic                sweep_ordered_q;
  logic [DEPTH_W-1:0] last_entry;
  logic [WIDTH_W-1:0] last_bit;
  spot_e               entry_spot;
  spot_e               bit_spot;

  assign cam        = port_type_i == PORT_CAM;
  assign cam_op     = rst_n_i && op_o.valid && cam && !transparent_i;
  assign run_op     = cam_op && op_o.element != SWEEP_ELEMENT;
  assign sweep_op   = cam_op && op_o.element == SWEEP_ELEMENT;
  assign search     = run_op && !op_o.we;
  assign last_entry = entries_i - DEPTH_W'(1);
  assign last_bit   = width_i - WIDTH_W'(1);

  // Entry or key bit of a search
  always_comb begin
    if (op_o.addr == '0) entry_spot = SPOT_FIRST;
    else if (DEPTH_W'(op_o.addr) == last_entry) entry_spot = SPOT_LAST;
    else entry_spot = SPOT_INNER;
    if (op_o.addr == '0) bit_spot = SPOT_FIRST;
    else if (WIDTH_W'(op_o.addr) == last_bit) bit_spot = SPOT_LAST;
    else bit_spot = SPOT_INNER;
  end

  // Run and sweep windows
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      in_run_q        <= 1'b0;
      in_sweep_q      <= 1'b0;
      hold_q          <= 1'b0;
      start_q         <= 1'b0;
      sweep_count_q   <= '0;
      sweep_next_q    <= '0;
      sweep_ordered_q <= 1'b1;
    end else begin
      hold_q  <= hold_i;
      start_q <= collar_start_i;
      if (collar_start_i) begin
        in_run_q        <= 1'b0;
        in_sweep_q      <= 1'b0;
        sweep_count_q   <= '0;
        sweep_next_q    <= '0;
        sweep_ordered_q <= 1'b1;
      end else begin
        if (run_op) in_run_q <= !op_o.last;
        if (sweep_op) begin
          in_run_q        <= 1'b0;
          in_sweep_q      <= DEPTH_W'(op_o.addr) != last_entry;
          sweep_count_q   <= sweep_count_q + DEPTH_W'(1);
          sweep_next_q    <= DEPTH_W'(op_o.addr) + DEPTH_W'(1);
          sweep_ordered_q <= sweep_ordered_q && DEPTH_W'(op_o.addr) == sweep_next_q;
        end
      end
    end
  end

  // ==========================================================================
  // Covergroups
  // ==========================================================================

  // Element and background word as {element, run}. Runs 0 and 1 are the
  // alternating words, which stop after M3.
  covergroup cg_cam_element with function sample (logic [4:0] step);
    cp_element_word: coverpoint step {
      bins m1_alternating_01 = {5'd0};
      bins m1_alternating_10 = {5'd1};
      bins m1_zeros          = {5'd2};
      bins m1_ones           = {5'd3};
      bins m2_alternating_01 = {5'd4};
      bins m2_alternating_10 = {5'd5};
      bins m2_zeros          = {5'd6};
      bins m2_ones           = {5'd7};
      bins m3_alternating_01 = {5'd8};
      bins m3_alternating_10 = {5'd9};
      bins m3_zeros          = {5'd10};
      bins m3_ones           = {5'd11};
      bins m4_zeros          = {5'd14};
      bins m4_ones           = {5'd15};
      bins m5_zeros          = {5'd18};
      bins m5_ones           = {5'd19};
      bins m6_zeros          = {5'd22};
      bins m6_ones           = {5'd23};
    }
  endgroup

  // Searches of M2, M4, M5 and M6 at the first and last entry. LOW(-1) and
  // HIGH(n) go out as NONE at entry 0 and n-1.
  covergroup cg_cam_pattern with function sample (sno_cam_mode_e mode, spot_e spot);
    cp_mode: coverpoint mode {
      bins all = {CAM_ALL}; bins none = {CAM_NONE}; bins low = {CAM_LOW}; bins high = {CAM_HIGH};
    }
    cp_spot: coverpoint spot {bins first = {SPOT_FIRST}; bins last = {SPOT_LAST};}
    x_mode_spot: cross cp_mode, cp_spot;
  endgroup

  covergroup cg_cam_key_bit with function sample (spot_e spot);
    cp_key_bit: coverpoint spot {bins first = {SPOT_FIRST}; bins last = {SPOT_LAST};}
  endgroup

  covergroup cg_cam_latency with function sample (logic [LAT_W-1:0] latency);
    cp_latency: coverpoint latency {bins sl1 = {2'd1}; bins sl2 = {2'd2}; bins sl3 = {2'd3};}
  endgroup

  covergroup cg_cam_hold with function sample (hold_e where);
    cp_hold: coverpoint where {bins paused_in_run = {HOLD_IN_RUN}; bins held_in_sweep = {HOLD_IN_SWEEP};}
  endgroup

  // Counted at the last write of a sweep, which must have covered every
  // entry once and in order
  covergroup cg_cam_sweep with function sample (logic whole);
    cp_sweep: coverpoint whole {bins every_entry = {1'b1};}
  endgroup

  covergroup cg_cam_transparent with function sample (logic not_applicable);
    cp_pair_na: coverpoint not_applicable {bins pair_na = {1'b1};}
  endgroup

  cg_cam_element     cam_element = new();
  cg_cam_pattern     cam_pattern = new();
  cg_cam_key_bit     cam_key_bit = new();
  cg_cam_latency     cam_latency = new();
  cg_cam_hold        cam_hold = new();
  cg_cam_sweep       cam_sweep = new();
  cg_cam_transparent cam_transparent = new();

  // A run counts its latency at its first operation, and a hold once, on its
  // first cycle
  always_ff @(posedge clk_i) begin
    if (run_op) cam_element.sample({3'(op_o.element), 2'(op_o.pair)});
    if (search && op_o.element != M3 && entry_spot != SPOT_INNER) begin
      cam_pattern.sample(op_o.desc.cam_mode, entry_spot);
    end
    if (search && op_o.element == M3 && bit_spot != SPOT_INNER) cam_key_bit.sample(bit_spot);
    if (run_op && !in_run_q && op_o.element == '0 && op_o.pair == '0 && op_o.addr == '0) begin
      cam_latency.sample(latency_i);
    end
    if (rst_n_i && hold_i && !hold_q && !abort_i && in_run_q) cam_hold.sample(HOLD_IN_RUN);
    if (rst_n_i && hold_i && !hold_q && in_sweep_q) cam_hold.sample(HOLD_IN_SWEEP);
    if (sweep_op && DEPTH_W'(op_o.addr) == last_entry) begin
      cam_sweep.sample(sweep_ordered_q && DEPTH_W'(op_o.addr) == sweep_next_q &&
                       sweep_count_q == last_entry);
    end
    if (rst_n_i && start_q && cam && transparent_i) cam_transparent.sample(pair_na_o);
  end

  final begin
    if (cam_element == null || cam_pattern == null || cam_key_bit == null || cam_latency == null ||
        cam_hold == null || cam_sweep == null || cam_transparent == null) begin
      $error("cov_cam_seq: covergroup lost");
    end
  end

endmodule

// ============================================================================
// Comparator: fields of a failing search
// ============================================================================

module cov_cam_cmp
  import sno_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_n_i,
    input logic                        fail_valid_o,
    input sno_fail_rec_t               fail_rec_o,
    input logic          [DEPTH_W-1:0] entries_i
);

  typedef enum logic [1:0] {
    FIELD_MATCH_LINES,
    FIELD_ADDRESS,
    FIELD_MULTI_HIT,
    FIELD_MIXED
  } field_e;

  int unsigned entries;
  int unsigned address_end;
  field_e      field;

  assign entries     = int'(entries_i);
  assign address_end = entries + cam_addr_bits(entries);

  // Wrong bits by field of the response word. The hit bit alone, or bits in
  // more than one field, fall under mixed, which has no bin.
  always_comb begin
    if (int'(fail_rec_o.last_bit) < entries) field = FIELD_MATCH_LINES;
    else if (int'(fail_rec_o.first_bit) >= entries && int'(fail_rec_o.last_bit) < address_end) begin
      field = FIELD_ADDRESS;
    end else if (int'(fail_rec_o.first_bit) == address_end + 1) field = FIELD_MULTI_HIT;
    else field = FIELD_MIXED;
  end

  covergroup cg_cam_fail with function sample (field_e wrong);
    cp_field: coverpoint wrong {
      bins match_lines_only = {FIELD_MATCH_LINES};
      bins address_only = {FIELD_ADDRESS};
      bins multi_hit_only = {FIELD_MULTI_HIT};
    }
  endgroup

  cg_cam_fail cam_fail = new();

  always_ff @(posedge clk_i) begin
    if (rst_n_i && fail_valid_o && fail_rec_o.cam) cam_fail.sample(field);
  end

  final begin
    if (cam_fail == null) $error("cov_cam_cmp: covergroup lost");
  end

endmodule

// ============================================================================
// Run control: stops, resumes, aborts and results
// ============================================================================

module cov_cam_run
  import sno_pkg::*;
(
    input logic        clk_i,
    input logic        rst_n_i,
    input logic        cam_i,
    input logic        collar_start_o,
    input logic        stop_hit_i,
    input logic        resume_i,
    input logic        stopped_o,
    input logic        seq_abort_o,
    input logic        restore_i,
    input logic        result_we_o,
    input sno_result_t result_o
);

  logic stop_taken_q;
  logic aborted_q;
  logic swept_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      stop_taken_q <= 1'b0;
      aborted_q    <= 1'b0;
      swept_q      <= 1'b0;
    end else if (collar_start_o) begin
      stop_taken_q <= 1'b0;
      aborted_q    <= 1'b0;
      swept_q      <= 1'b0;
    end else begin
      if (cam_i && stop_hit_i) stop_taken_q <= 1'b1;
      if (resume_i && stopped_o) stop_taken_q <= 1'b0;
      if (cam_i && seq_abort_o) aborted_q <= 1'b1;
      if (aborted_q && restore_i) swept_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Covergroups
  // ==========================================================================

  covergroup cg_cam_diag with function sample (logic resumed);
    cp_diag: coverpoint resumed {bins stopped = {1'b0}; bins resumed = {1'b1};}
  endgroup

  // The RESULT carries the reason of the first abort taken. The scheduler
  // sends ABORT_COLLAR only for a quiesce timeout.
  covergroup cg_cam_abort with function sample (sno_err_e reason);
    cp_kind: coverpoint reason {
      bins abort = {ERR_ABORTED}; bins abort_collar = {ERR_QUIESCE_TIMEOUT}; bins watchdog = {ERR_WATCHDOG};
    }
  endgroup

  covergroup cg_cam_result with function sample (sno_verdict_e verdict);
    cp_verdict: coverpoint verdict {
      bins pass = {VERDICT_PASS}; bins fail = {VERDICT_FAIL}; bins aborted = {VERDICT_ABORTED};
    }
  endgroup

  cg_cam_diag   cam_diag = new();
  cg_cam_abort  cam_abort = new();
  cg_cam_result cam_result = new();

  // An abort counts at its RESULT, and only after the invalidate sweep ran
  always_ff @(posedge clk_i) begin
    if (rst_n_i && cam_i && stop_hit_i && !stop_taken_q) cam_diag.sample(1'b0);
    if (rst_n_i && cam_i && resume_i && stopped_o) cam_diag.sample(1'b1);
    if (rst_n_i && cam_i && result_we_o && !result_o.transparent) begin
      cam_result.sample(result_o.verdict);
      if (result_o.verdict == VERDICT_ABORTED && swept_q) cam_abort.sample(result_o.error);
    end
  end

  final begin
    if (cam_diag == null || cam_abort == null || cam_result == null) begin
      $error("cov_cam_run: covergroup lost");
    end
  end

endmodule
