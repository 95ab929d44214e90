// ============================================================================
// tb_collar_cam_macro.sv : behavioural binary CAM with one write port
// ============================================================================

module tb_collar_cam_macro #(
    parameter sno_pkg::sno_collar_cfg_t GEOM = sno_pkg::cam_entry(16, 8, 1, 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_n_i,
    input  sno_pkg::sno_cam_req_t req_i,
    output sno_pkg::sno_cam_rsp_t rsp_o
);

  import sno_pkg::*;

  localparam int unsigned LATENCY = int'(GEOM.latency);
  localparam int unsigned ENTRIES = int'(GEOM.depth);
  localparam int unsigned WIDTH = int'(GEOM.width);

  typedef tb_sno_ref_pkg::word_t word_t;

  word_t        words       [ENTRIES];
  bit           valid       [ENTRIES];
  sno_cam_rsp_t pipe        [LATENCY];
  bit           pipe_valid  [LATENCY];
  sno_cam_rsp_t noise_q;
  word_t        stored_mask;

  function automatic sno_cam_rsp_t noise();
    sno_cam_rsp_t value;
    for (int e = 0; e < int'(MAX_CAM_ENTRIES); e++) value.match[e] = 1'($urandom);
    value.addr  = CAM_ADDR_W'($urandom);
    value.hit   = 1'($urandom);
    value.multi = 1'($urandom);
    return value;
  endfunction

  // Match lines of the stored content, before this cycle's write
  function automatic sno_cam_rsp_t search(word_t key);
    sno_cam_rsp_t value;
    int           count;
    value = '0;
    count = 0;
    for (int e = int'(ENTRIES) - 1; e >= 0; e--) begin
      if (valid[e] && ((words[e] ^ key) & stored_mask) == '0) begin
        value.match[e] = 1'b1;
        value.addr     = CAM_ADDR_W'(e);
        count++;
      end
    end
    value.hit   = count != 0;
    value.multi = count > 1;
    return value;
  endfunction

  initial begin
    stored_mask = '0;
    for (int unsigned b = 0; b < WIDTH; b++) stored_mask[b] = 1'b1;
    // Power-up content is not defined, so entries start valid with random words.
    foreach (words[e]) begin
      words[e] = tb_sno_ref_pkg::word_t'({$urandom, $urandom, $urandom, $urandom, $urandom}) &
          stored_mask;
      valid[e] = 1'($urandom);
    end
    foreach (pipe[stage]) begin
      pipe[stage]       = '0;
      pipe_valid[stage] = 1'b0;
    end
    noise_q = noise();
  end

  // ==========================================================================
  // Port use
  // ==========================================================================

  always @(posedge clk_i) begin
    if (rst_n_i) begin
      if (req_i.we && 32'(req_i.entry) >= ENTRIES)
        $error("CAM macro: write to entry %0d of %0d", req_i.entry, ENTRIES);
      if (((req_i.word | req_i.key) & ~stored_mask) != '0)
        $error("CAM macro: word or key bits above the width");
    end
  end

  // ==========================================================================
  // Array and search pipeline
  // ==========================================================================

  always @(posedge clk_i) begin
    for (int stage = int'(LATENCY) - 1; stage > 0; stage--) begin
      pipe[stage]       <= pipe[stage-1];
      pipe_valid[stage] <= pipe_valid[stage-1];
    end
    pipe_valid[0] <= rst_n_i && req_i.se;
    pipe[0]       <= search(req_i.key);
    if (rst_n_i && req_i.we && 32'(req_i.entry) < ENTRIES) begin
      words[int'(req_i.entry)] <= req_i.word & stored_mask;
      valid[int'(req_i.entry)] <= req_i.valid;
    end
    noise_q <= noise();
  end

  // The search outputs are undefined outside their cycle, so noise is driven
  // there.
  assign rsp_o = pipe_valid[LATENCY-1] ? pipe[LATENCY-1] : noise_q;

endmodule
