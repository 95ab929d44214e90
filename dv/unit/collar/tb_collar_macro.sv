// ============================================================================
// tb_collar_macro.sv : behavioural macro with two ports or a ROM
// ============================================================================

module tb_collar_macro #(
    parameter sno_pkg::sno_collar_cfg_t GEOM = sno_pkg::SNO_CFG_DEFAULT.collar[0]
) (
    input  logic                  clk_i,
    input  logic                  rst_n_i,
    input  sno_pkg::sno_mem_req_t req_i,
    output sno_pkg::sno_mem_rsp_t rsp_o
);

  import sno_pkg::*;

  localparam int unsigned LATENCY = int'(GEOM.latency);
  localparam int unsigned DEPTH = int'(GEOM.depth);
  localparam int unsigned WIDTH = int'(GEOM.width);
  localparam bit IS_ROM = GEOM.port_type == PORT_ROM;

  typedef tb_sno_ref_pkg::word_t word_t;

  word_t memory  [DEPTH];
  word_t pipe_a  [LATENCY];
  word_t pipe_b  [LATENCY];
  bit    valid_a [LATENCY];
  bit    valid_b [LATENCY];
  word_t noise_a;
  word_t noise_b;
  word_t stored_mask;

  function automatic word_t noise();
    word_t word;
    for (int unsigned chunk = 0; chunk < DATA_W; chunk += 32) word[chunk+:16] = 16'($urandom);
    for (int unsigned chunk = 16; chunk < DATA_W; chunk += 32) word[chunk+:16] = 16'($urandom);
    return word;
  endfunction

  initial begin
    stored_mask = '0;
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index++) stored_mask[bit_index] = 1'b1;
    foreach (memory[index]) memory[index] = '0;
    if (IS_ROM) load_image();
    foreach (valid_a[stage]) begin
      valid_a[stage] = 1'b0;
      valid_b[stage] = 1'b0;
      pipe_a[stage]  = '0;
      pipe_b[stage]  = '0;
    end
    noise_a = noise();
    noise_b = noise();
  end

  // A ROM holds the first DEPTH words of the image below its width
  function automatic void load_image();
    tb_sno_ref_pkg::rom_image_t image;
    int                         unknown;
    unknown = tb_sno_ref_pkg::load_rom_image(image);
    if (unknown != 0)
      $error("macro: %0d words of %s unknown", unknown, tb_sno_ref_pkg::ROM_IMAGE);
    foreach (memory[index]) memory[index] = image[index] & stored_mask;
  endfunction

  // ==========================================================================
  // Port use
  // ==========================================================================

  // Flops that start from random values are not cleared before the first
  // clock edge in reset, so the port is ignored while reset is low.
  always @(posedge clk_i) begin
    if (rst_n_i) check_use();
  end

  task automatic check_use();
    if (req_i.a.en && 32'(req_i.a.addr) >= DEPTH)
      $error("macro: port a address %0d out of range", req_i.a.addr);
    if (req_i.b.en && 32'(req_i.b.addr) >= DEPTH)
      $error("macro: port b address %0d out of range", req_i.b.addr);
    if (GEOM.port_type == PORT_SP && req_i.b != '0)
      $error("macro: single-port collar drives port b");
    if (GEOM.port_type == PORT_2P && req_i.a.en && req_i.a.we)
      $error("macro: write on the read port");
    if (GEOM.port_type == PORT_2P && req_i.b.en && !req_i.b.we)
      $error("macro: read on the write port");
    if (IS_ROM && (req_i.a.we || req_i.a.wdata != '0 || req_i.a.bwe != '0))
      $error("macro: ROM port a driven with a write, write data or bit-write enables");
    if (IS_ROM && (req_i.b != '0 || req_i.red != '0))
      $error("macro: ROM port b or redundancy pins driven");
    if (req_i.a.en && req_i.b.en && (req_i.a.we || req_i.b.we) && req_i.a.addr == req_i.b.addr)
      $error("macro: ports a and b meet on word %0d with a write", req_i.a.addr);
  endtask

  // ==========================================================================
  // Array: reads see the word before this cycle's writes
  // ==========================================================================

  // Every update is nonblocking, so the collar samples the read data of this
  // cycle whatever order the processes run in.

  always @(posedge clk_i) begin
    for (int stage = int'(LATENCY) - 1; stage > 0; stage--) begin
      pipe_a[stage]  <= pipe_a[stage-1];
      pipe_b[stage]  <= pipe_b[stage-1];
      valid_a[stage] <= valid_a[stage-1];
      valid_b[stage] <= valid_b[stage-1];
    end
    valid_a[0] <= req_i.a.en && !req_i.a.we && 32'(req_i.a.addr) < DEPTH;
    valid_b[0] <= req_i.b.en && !req_i.b.we && 32'(req_i.b.addr) < DEPTH;
    pipe_a[0]  <= (req_i.a.en && !req_i.a.we && 32'(req_i.a.addr) < DEPTH) ? memory[int'(req_i.a.addr)] : '0;
    pipe_b[0]  <= (req_i.b.en && !req_i.b.we && 32'(req_i.b.addr) < DEPTH) ? memory[int'(req_i.b.addr)] : '0;
    if (!IS_ROM && rst_n_i && req_i.a.en && req_i.a.we && 32'(req_i.a.addr) < DEPTH) begin
      memory[int'(req_i.a.addr)] <= (memory[int'(req_i.a.addr)] & ~(req_i.a.bwe & stored_mask)) |
          (req_i.a.wdata & req_i.a.bwe & stored_mask);
    end
    if (!IS_ROM && rst_n_i && req_i.b.en && req_i.b.we && 32'(req_i.b.addr) < DEPTH) begin
      memory[int'(req_i.b.addr)] <= (memory[int'(req_i.b.addr)] & ~(req_i.b.bwe & stored_mask)) |
          (req_i.b.wdata & req_i.b.bwe & stored_mask);
    end
    noise_a <= noise();
    noise_b <= noise();
  end

  // Read data is undefined outside its cycle, so noise is driven there.
  always_comb begin
    rsp_o.rdata_a = valid_a[LATENCY-1] ? pipe_a[LATENCY-1] : noise_a;
    rsp_o.rdata_b = valid_b[LATENCY-1] ? pipe_b[LATENCY-1] : noise_b;
  end

endmodule
