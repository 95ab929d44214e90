// ============================================================================
// tb_collar.sv : collar unit testbench over every port type
// ============================================================================

module tb_collar;

  import sno_pkg::*;
  import tb_sno_ref_pkg::*;

  localparam int unsigned WATCHDOG = 40000;

  // SP, 2P and DP collars of the default build at RL 1 to 3, widths up to
  // 144, mirrored and plain
  localparam int unsigned BENCHES = 10;
  localparam int unsigned GIDX_LIST[BENCHES] = '{2, 8, 19, 21, 0, 1, 7, 35, 9, 14};
  localparam int unsigned ALL = BENCHES + SWEEP_COLLARS;

  logic           clk;
  logic           rst_n;
  logic [ALL-1:0] done;
  int             errors[ALL];
  bit             patterns_done;
  int             pattern_errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #2 rst_n = 1'b1;
  end

  for (genvar bench = 0; bench < BENCHES; bench++) begin : g_bench
    tb_collar_bench #(
        .GIDX(GIDX_LIST[bench])
    ) u_bench (
        .clk     (clk),
        .rst_n   (rst_n),
        .done_o  (done[bench]),
        .errors_o(errors[bench])
    );
  end

  // Every port type at every read latency and sweep width
  for (genvar gidx = 0; gidx < SWEEP_COLLARS; gidx++) begin : g_sweep
    tb_collar_bench #(
        .CFG (SWEEP_CFG),
        .GIDX(gidx)
    ) u_bench (
        .clk     (clk),
        .rst_n   (rst_n),
        .done_o  (done[BENCHES+gidx]),
        .errors_o(errors[BENCHES+gidx])
    );
  end

  // ==========================================================================
  // Data patterns at every width
  // ==========================================================================

  sno_desc_t          bg_desc;
  logic [WIDTH_W-1:0] bg_width;
  logic               bg_mirror;
  word_t              bg_data;
  word_t              bg_expect;
  word_t              bg_mask;

  sno_bg u_bg (
      .desc_i  (bg_desc),
      .width_i (bg_width),
      .mirror_i(bg_mirror),
      .data_o  (bg_data),
      .expect_o(bg_expect),
      .mask_o  (bg_mask)
  );

  // Every background code and intra-word k, transparent and not, against the
  // reference words and sno_pkg::flip_mask
  initial begin
    pattern          reference;
    sno_collar_cfg_t geom;
    word_t           flip;
    int              checked;
    reference      = new();
    pattern_errors = 0;
    checked        = 0;
    patterns_done  = 1'b0;
    for (int unsigned width = 8; width <= MAX_WIDTH; width++) begin
      geom = collar_entry(PORT_SP, 64, width, 1, 4 << (width % 3), perm_identity(), 1'(width / 2),
                          1);
      for (int unsigned code = 0; code < 8; code++) begin
        for (int unsigned intra_k = 0; intra_k < 16; intra_k++) begin
          flip = flip_word(sno_bg_e'(code), intra_k, width);
          if ((code == BG_SOLID || code == BG_INTRA) &&
              flip !== flip_mask(sno_bg_e'(code), 4'(intra_k), WIDTH_W'(width))) begin
            pattern_errors++;
            $error("flip_mask of background %0d, k %0d, width %0d differs from F", code, intra_k,
                   width);
          end
          for (int transp = 0; transp < 2; transp++) begin
            reference.draw(geom);
            reference.bg_code = 3'(code);
            reference.intra_k = 4'(intra_k);
            reference.transp  = 1'(transp);
            reference.origin  = 1'($urandom);
            bg_desc           = reference.desc();
            bg_width          = WIDTH_W'(width);
            bg_mirror         = geom.mirror;
            #1;
            checked++;
            if (transp == 1 && (bg_data !== (reference.invert ? flip : '0) || bg_expect !== bg_data ||
                                bg_mask !== width_mask(width))) begin
              pattern_errors++;
              $error("transparent pattern %p at width %0d: data %h expect %h mask %h, F %h",
                     bg_desc, width, bg_data, bg_expect, bg_mask, flip);
            end
            if (transp == 0 && code <= BG_INTRA && intra_k <= INTRA_MAX &&
                (bg_data !== reference.word(geom) || bg_expect !== reference.expected(geom) ||
                 bg_mask !== reference.enables(geom))) begin
              pattern_errors++;
              $error("pattern %p at width %0d: data %h expect %h mask %h", bg_desc, width, bg_data,
                     bg_expect, bg_mask);
            end
          end
        end
      end
    end
    $display("tb_collar: %0d data patterns checked, %0d errors", checked, pattern_errors);
    patterns_done = 1'b1;
  end

  // The sweep build must hold each combination exactly once
  function automatic int sweep_gaps();
    int count[3][4][SWEEP_WIDTH_COUNT];
    int gaps;
    foreach (count[p, l, w]) count[p][l][w] = 0;
    for (int gidx = 0; gidx < int'(SWEEP_COLLARS); gidx++) begin
      for (int w = 0; w < int'(SWEEP_WIDTH_COUNT); w++) begin
        if (SWEEP_CFG.collar[gidx].width == WIDTH_W'(SWEEP_WIDTHS[w]))
          count[SWEEP_CFG.collar[gidx].port_type][SWEEP_CFG.collar[gidx].latency][w]++;
      end
    end
    gaps = 0;
    for (int p = 0; p < 3; p++) begin
      for (int l = 1; l <= int'(SWEEP_LATENCIES); l++) begin
        for (int w = 0; w < int'(SWEEP_WIDTH_COUNT); w++) begin
          if (count[p][l][w] != 1) begin
            $error("tb_collar: %0d sweep collars of type %0d, RL %0d, width %0d", count[p][l][w],
                   p, l, SWEEP_WIDTHS[w]);
            gaps++;
          end
        end
      end
    end
    return gaps;
  endfunction

  initial begin
    int total;
    int cycles;
    cycles = 0;
    while (done !== '1 || !patterns_done) begin
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG) $fatal(1, "tb_collar: watchdog after %0d cycles", cycles);
    end
    total = sweep_gaps() + pattern_errors;
    foreach (errors[bench]) total += errors[bench];
    if (total != 0) $fatal(1, "tb_collar: %0d errors", total);
    $display("PASS tb_collar: %0d collars of the default build and %0d sweep collars in %0d cycles",
             BENCHES, SWEEP_COLLARS, cycles);
    $finish;
  end

endmodule
