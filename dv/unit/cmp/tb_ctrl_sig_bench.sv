// ============================================================================
// tb_ctrl_sig_bench.sv : SIG_EXPECT and SIG_LAST registers of one window
// ============================================================================

module tb_ctrl_sig_bench #(
    parameter sno_pkg::sno_cfg_t CFG = sno_pkg::SNO_CFG_ROM
) (
    input  logic clk,
    input  logic rst_n,
    output logic done_o,
    output int   errors_o
);

  import sno_pkg::*;

  localparam int unsigned COLLARS = int'(CFG.collars_per_ctrl);

  // Widest collar of the build rounded up to a multiple of 16, at least 32
  function automatic int unsigned build_misr_width();
    int unsigned widest;
    widest = 32;
    for (int unsigned index = 0; index < CFG.num_ctrl * CFG.collars_per_ctrl; index++) begin
      if (int'(CFG.collar[index].width) > widest) widest = int'(CFG.collar[index].width);
    end
    return (widest + 15) / 16 * 16;
  endfunction

  localparam int unsigned M = build_misr_width();
  localparam int unsigned TIMEOUT = 32;

  // ==========================================================================
  // Register block and table
  // ==========================================================================

  logic                                    req_valid;
  sno_reg_req_t                            req;
  logic                                    rsp_valid;
  sno_acc_rsp_t                            rsp;
  logic                                    running;
  logic                                    stopped;
  logic                                    hold;
  logic         [            COLLAR_W-1:0] collar;
  logic                                    last_valid;
  logic                                    last_mismatch;
  logic         [            COLLAR_W-1:0] last_collar;
  logic         [              PAIR_W-1:0] last_pair;
  logic         [          MISR_MAX_W-1:0] last_sig;
  logic                                    expect_we;
  logic                                    expect_re;
  logic         [            COLLAR_W-1:0] expect_entry;
  logic         [                     2:0] expect_word;
  logic         [          REG_DATA_W-1:0] expect_wdata;
  logic         [          MISR_MAX_W-1:0] expect_value;
  logic         [MAX_COLLARS_PER_CTRL-1:0] expect_valid;

  // Only the signature and session fields matter here, so the program and
  // fail inputs are tied off.
  sno_ctrl_regs #(
      .CFG(CFG)
  ) u_regs (
      .clk_i            (clk),
      .rst_n_i          (rst_n),
      .reg_req_valid_i  (req_valid),
      .reg_req_i        (req),
      .reg_rsp_valid_o  (rsp_valid),
      .reg_rsp_o        (rsp),
      .mask_o           (),
      .scramble_en_o    (),
      .transparent_o    (),
      .pair_count_o     (),
      .prog_len_o       (),
      .prog_we_o        (),
      .prog_index_o     (),
      .prog_wdata_o     (),
      .prog_word_ok_i   (1'b1),
      .prog_rdata_i     ('0),
      .pair_we_o        (),
      .pair_index_o     (),
      .pair_wdata_o     (),
      .pair_word_ok_i   (1'b1),
      .pair_rdata_i     ('0),
      .prog_len_we_o    (),
      .commit_o         (),
      .commit_busy_i    (1'b0),
      .prog_state_i     (PROG_EMPTY),
      .reject_i         (REJECT_NONE),
      .transp_ok_i      (1'b0),
      .transp_rule_i    (TRULE_NONE),
      .refusal_i        (REFUSE_NONE),
      .running_i        (running),
      .stopped_i        (stopped),
      .finished_i       (1'b0),
      .session_error_i  (ERR_NONE),
      .collar_i         (collar),
      .results_clear_i  (1'b0),
      .result_we_i      (1'b0),
      .result_index_i   ('0),
      .result_i         ('0),
      .resume_point_i   ('0),
      .resume_addr_i    ('0),
      .diag_stop_o      (),
      .read_copies_m1_o (),
      .restart_en_o     (),
      .restart_element_o(),
      .restart_sweep_o  (),
      .resume_o         (),
      .pop_o            (),
      .pop_valid_i      (1'b0),
      .pop_rec_i        ('0),
      .pop_hit_i        (1'b0),
      .fifo_count_i     ('0),
      .fail_count_i     ('0),
      .overflow_count_i ('0),
      .pop_count_i      ('0),
      .sig_valid_i      (1'b0),
      .sig_collar_i     ('0),
      .sig_pair_i       ('0),
      .sig_bg_i         (BG_SOLID),
      .sig_pred_i       ('0),
      .sig_seen_i       ('0),
      .last_valid_i     (last_valid),
      .last_mismatch_i  (last_mismatch),
      .last_collar_i    (last_collar),
      .last_pair_i      (last_pair),
      .last_sig_i       (last_sig),
      .expect_we_o      (expect_we),
      .expect_re_o      (expect_re),
      .expect_entry_o   (expect_entry),
      .expect_word_o    (expect_word),
      .expect_wdata_o   (expect_wdata),
      .expect_entry_i   (expect_value),
      .expect_valid_i   (expect_valid),
      .expect_hold_i    (hold),
      .node_drop_i      ('0),
      .node_stale_i     ('0),
      .node_replay_i    ('0)
  );

  sno_ctrl_sig #(
      .CFG(CFG)
  ) u_sig (
      .clk_i    (clk),
      .rst_n_i  (rst_n),
      .we_i     (expect_we),
      .re_i     (expect_re),
      .entry_i  (expect_entry),
      .word_i   (expect_word),
      .wdata_i  (expect_wdata),
      .entry_o  (expect_value),
      .valid_o  (expect_valid),
      .running_i(running),
      .collar_i (collar)
  );

  // ==========================================================================
  // Reference
  // ==========================================================================

  typedef logic [SIG_WORDS-1:0][REG_DATA_W-1:0] entry_t;

  entry_t                            model_entry    [MAX_COLLARS_PER_CTRL];
  logic   [MAX_COLLARS_PER_CTRL-1:0] model_valid;
  bit     [           SIG_WORDS-1:0] written        [MAX_COLLARS_PER_CTRL];
  int                                errors;
  int                                cycle;
  int                                lent;
  int                                held_reads;

  // Counts of each outcome seen
  int                                writes_ok;
  int                                writes_busy;
  int                                writes_illegal;
  int                                decodes;
  int                                reads_ok;

  function automatic void fail(string message);
    errors++;
    $error("ctrl_sig M %0d cycle %0d: %s", M, cycle, message);
    if ($test$plusargs("stop_on_fail")) $fatal(1, "stopped at the first failure");
  endfunction

  // Bits of word w below M
  function automatic logic [REG_DATA_W-1:0] below_m(int unsigned word);
    logic [REG_DATA_W-1:0] mask;
    for (int unsigned bit_index = 0; bit_index < REG_DATA_W; bit_index++) begin
      mask[bit_index] = word * REG_DATA_W + bit_index < M;
    end
    return mask;
  endfunction

  function automatic logic [11:0] expect_offset(int unsigned entry, int unsigned word);
    return 12'(32'h400 + 32 * entry + 4 * word);
  endfunction

  // ==========================================================================
  // Register access
  // ==========================================================================

  // One request; the response must come within the node's bound. With
  // start_at set, running rises that many cycles after the request is
  // handed over (1 is the START taken in the same cycle).
  task automatic access (input bit write, input logic [11:0] offset, input logic [31:0] wdata,
                         output sno_status_e status, output logic [31:0] rdata,
                         input int start_at = 0);
    int waited;
    in_access = 1'b1;
    @(negedge clk);
    req_valid  = 1'b1;
    req.offset = offset;
    req.write  = write;
    req.wdata  = wdata;
    waited     = 0;
    @(negedge clk);
    req_valid = 1'b0;
    if (start_at == 1) running = 1'b1;
    while (!rsp_valid) begin
      @(negedge clk);
      waited++;
      if (start_at > 1 && waited == start_at - 1) running = 1'b1;
      if (waited > TIMEOUT) begin
        fail($sformatf("no response to offset %h", offset));
        break;
      end
    end
    status    = rsp.status;
    rdata     = rsp.rdata;
    in_access = 1'b0;
  endtask

  task automatic expect_access(input bit write, input logic [11:0] offset, input logic [31:0] wdata,
                               input sno_status_e want_status, input logic [31:0] want_rdata = '0,
                               input int start_at = 0);
    sno_status_e status;
    logic [31:0] rdata;
    access (write, offset, wdata, status, rdata, start_at);
    if (status !== want_status || rdata !== want_rdata)
      fail($sformatf(
           "%s %h data %h: status %s rdata %h, expected %s %h",
           write ? "write" : "read",
           offset,
           wdata,
           status.name(),
           rdata,
           want_status.name(),
           want_rdata
           ));
    if (write && status == ST_OK) writes_ok++;
    if (status == ST_BUSY) writes_busy++;
    if (write && status == ST_ILLEGAL) writes_illegal++;
    if (status == ST_DECODE) decodes++;
    if (!write && status == ST_OK) reads_ok++;
  endtask

  function automatic logic [31:0] model_read(int unsigned entry, int unsigned word);
    if (word == SIG_EXPECT_VALID_WORD) return 32'(model_valid[entry]);
    return model_entry[entry][word];
  endfunction

  // A written word reads its value, a valid word its bit
  task automatic read_entry(int unsigned entry);
    for (int unsigned word = 0; word <= SIG_EXPECT_VALID_WORD; word++) begin
      if (word == SIG_EXPECT_VALID_WORD || written[entry][word])
        expect_access(1'b0, expect_offset(entry, word), '0, ST_OK, model_read(entry, word));
    end
  endtask

  task automatic write_word(int unsigned entry, int unsigned word, logic [31:0] value);
    expect_access(1'b1, expect_offset(entry, word), value, ST_OK);
    if (word == SIG_EXPECT_VALID_WORD) model_valid[entry] = value[0];
    else begin
      model_entry[entry][word] = value;
      written[entry][word]     = 1'b1;
    end
  endtask

  // ==========================================================================
  // Table checks every cycle
  // ==========================================================================

  // The table follows the collar unless the port was lent or the collar
  // changed in the cycle before, and is never lent while a compare is
  // pending. A write shows two cycles after its pulse.
  entry_t                table_words;
  logic                  lent_q;
  logic                  we_q;
  logic   [COLLAR_W-1:0] collar_q;
  bit                    in_access;

  assign table_words = entry_t'(expect_value);

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (expect_re) lent++;
      if (expect_re && hold) fail("table port lent while a compare is pending");
      if (!expect_we && !we_q && expect_valid !== model_valid)
        fail($sformatf("valid bits %h, expected %h", expect_valid, model_valid));
      if (!lent_q && !expect_we && !we_q && collar == collar_q) begin
        for (int unsigned word = 0; word < SIG_WORDS; word++) begin
          if (written[collar][word] && table_words[word] !== model_entry[collar][word])
            fail($sformatf(
                 "entry %0d word %0d on the table output %h, expected %h",
                 collar,
                 word,
                 table_words[word],
                 model_entry[collar][word]
                 ));
        end
      end
      lent_q   <= expect_re;
      we_q     <= expect_we;
      collar_q <= collar;
    end
  end

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin
    logic   [31:0] value;
    entry_t        last_words;
    errors         = 0;
    cycle          = 0;
    lent           = 0;
    held_reads     = 0;
    writes_ok      = 0;
    writes_busy    = 0;
    writes_illegal = 0;
    decodes        = 0;
    reads_ok       = 0;
    lent_q         = 1'b0;
    we_q           = 1'b0;
    collar_q       = '0;
    in_access      = 1'b0;
    done_o         = 1'b0;
    errors_o       = 0;
    req_valid      = 1'b0;
    req            = '0;
    running        = 1'b0;
    stopped        = 1'b0;
    hold           = 1'b0;
    collar         = '0;
    last_valid     = 1'b0;
    last_mismatch  = 1'b0;
    last_collar    = '0;
    last_pair      = '0;
    last_sig       = '0;
    model_valid    = '0;
    foreach (model_entry[entry]) begin
      model_entry[entry] = '0;
      written[entry]     = '0;
    end
    @(posedge rst_n);

    // Valid bits reset to 0
    for (int unsigned entry = 0; entry < COLLARS; entry++) read_entry(entry);

    // Every word of every entry, with values below M
    for (int unsigned entry = 0; entry < COLLARS; entry++) begin
      for (int unsigned word = 0; word < SIG_EXPECT_VALID_WORD; word++) begin
        write_word(entry, word, $urandom() & below_m(word));
      end
      write_word(entry, SIG_EXPECT_VALID_WORD, 32'(entry % 2));
    end
    for (int unsigned entry = 0; entry < COLLARS; entry++) read_entry(entry);

    // A signature write keeps valid, a valid write keeps the signature
    for (int unsigned entry = 0; entry < COLLARS; entry++) begin
      int unsigned word;
      word = $urandom_range(0, SIG_EXPECT_VALID_WORD - 1);
      write_word(entry, SIG_EXPECT_VALID_WORD, 32'(entry % 2 == 0));
      write_word(entry, word, $urandom() & below_m(word));
      read_entry(entry);
    end

    // Bits at and above M, and bits of word 5 other than valid, are ILLEGAL
    for (int unsigned entry = 0; entry < COLLARS; entry++) begin
      for (int unsigned word = 0; word < SIG_EXPECT_VALID_WORD; word++) begin
        if (below_m(word) != '1) begin
          do value = $urandom(); while ((value & ~below_m(word)) == '0);
          expect_access(1'b1, expect_offset(entry, word), value, ST_ILLEGAL);
        end
      end
      expect_access(1'b1, expect_offset(entry, SIG_EXPECT_VALID_WORD), 32'(1 << $urandom_range(1, 31
                    )) | 32'($urandom_range(0, 1)), ST_ILLEGAL);
      read_entry(entry);
    end

    // Entries past the collars and words 6 and 7 are DECODE
    for (int unsigned entry = 0; entry < MAX_COLLARS_PER_CTRL; entry++) begin
      for (int unsigned word = 0; word < 8; word++) begin
        if (entry >= COLLARS || word > SIG_EXPECT_VALID_WORD) begin
          expect_access(1'b0, expect_offset(entry, word), '0, ST_DECODE);
          expect_access(1'b1, expect_offset(entry, word), '0, ST_DECODE);
        end
      end
    end

    // While running, and while stopped, writes are BUSY and reads go on
    running = 1'b1;
    for (int unsigned entry = 0; entry < COLLARS; entry++) begin
      collar = COLLAR_W'(entry);
      expect_access(1'b1, expect_offset(entry, 0), $urandom() & below_m(0), ST_BUSY);
      expect_access(1'b1, expect_offset(entry, SIG_EXPECT_VALID_WORD), 32'(!model_valid[entry]),
                    ST_BUSY);
      stopped = 1'b1;
      expect_access(1'b1, expect_offset(entry, 1), $urandom() & below_m(1), ST_BUSY);
      stopped = 1'b0;
      read_entry(entry);
    end
    running = 1'b0;

    // START taken in the cycle the write is handed over makes it BUSY, START
    // taken a cycle later lets it through
    expect_access(1'b1, expect_offset(0, 0), $urandom() & below_m(0), ST_BUSY, '0, 1);
    running = 1'b0;
    value   = $urandom() & below_m(0);
    expect_access(1'b1, expect_offset(0, 0), value, ST_OK, '0, 2);
    model_entry[0][0] = value;
    written[0][0]     = 1'b1;
    running           = 1'b0;
    read_entry(0);

    // A pending compare holds a read back, and the port then serves it
    running = 1'b1;
    fork
      begin
        for (int unsigned round = 0; round < 40; round++) begin
          collar = COLLAR_W'($urandom_range(0, COLLARS - 1));
          read_entry($urandom_range(0, COLLARS - 1));
        end
      end
      begin
        repeat (400) begin
          @(negedge clk);
          hold = $urandom_range(0, 3) == 0 ? !hold : hold;
          if (hold && in_access) held_reads++;
        end
        hold = 1'b0;
      end
    join
    hold    = 1'b0;
    running = 1'b0;

    // SIG_LAST and SIG_LAST_INFO show their inputs and are read-only
    repeat (4) begin
      last_valid    = 1'($urandom);
      last_mismatch = 1'($urandom);
      last_collar   = COLLAR_W'($urandom);
      last_pair     = PAIR_W'($urandom);
      for (int unsigned chunk = 0; chunk < MISR_MAX_W; chunk += 16) begin
        last_sig[chunk+:16] = 16'($urandom);
      end
      last_sig &= MISR_MAX_W'((MISR_MAX_W + 1)'(1) << M) - MISR_MAX_W'(1);
      last_words = entry_t'(last_sig);
      expect_access(1'b0, CTRL_SIG_LAST_INFO, '0, ST_OK, {
                    20'b0, last_pair, last_collar, 2'b0, last_mismatch, last_valid});
      for (int unsigned word = 0; word < SIG_WORDS; word++) begin
        expect_access(1'b0, 12'(CTRL_SIG_LAST_BASE + 4 * word), '0, ST_OK, last_words[word]);
        expect_access(1'b1, 12'(CTRL_SIG_LAST_BASE + 4 * word), $urandom(), ST_ILLEGAL);
      end
      expect_access(1'b1, CTRL_SIG_LAST_INFO, $urandom(), ST_ILLEGAL);
    end

    if (writes_ok < 8 || writes_busy < 4 || writes_illegal < 10 || decodes < 20 ||
        reads_ok < 100 || lent < 100 || held_reads < 20)
      fail($sformatf(
           "too little checked: %0d writes, %0d busy, %0d illegal, %0d decode, %0d reads, %0d loans, %0d held cycles",
           writes_ok,
           writes_busy,
           writes_illegal,
           decodes,
           reads_ok,
           lent,
           held_reads
           ));
    $display(
        "build of %0d collars, M %0d: %0d writes, %0d busy, %0d illegal, %0d decode, %0d reads, %0d loans, %0d held cycles, %0d errors",
        COLLARS, M, writes_ok, writes_busy, writes_illegal, decodes, reads_ok, lent, held_reads,
        errors);
    errors_o = errors;
    done_o   = 1'b1;
  end

endmodule
