// ============================================================================
// sno_cmp.sv : read comparator and fail capture
// ============================================================================

module sno_cmp #(
    parameter sno_pkg::sno_cfg_t CFG        = sno_pkg::SNO_CFG_DEFAULT,
    parameter int unsigned       IDX        = 0,
    parameter type               seq_op_t   = sno_pkg::sno_seq_op_t,
    parameter type               tbus_rsp_t = sno_pkg::sno_tbus_rsp_t,
    parameter type               fail_rec_t = sno_pkg::sno_fail_rec_t
) (
    input  logic                                       clk_i,
    input  logic                                       rst_n_i,
    input  logic                                       clear_i,
    input  logic                                       collar_start_i,
    input  logic             [  sno_pkg::COLLAR_W-1:0] collar_i,
    // Only the read fields of an operation and its response are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  seq_op_t                                    issue_i,
    input  tbus_rsp_t                                  tbus_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                       issue_check_i,
    input  logic                                       issue_first_i,
    input  logic                                       issue_last_i,
    input  logic                                       pop_i,
    output logic                                       pop_valid_o,
    output fail_rec_t                                  pop_rec_o,
    output logic                                       pop_hit_o,
    output logic             [                    5:0] fifo_count_o,
    output logic             [   sno_pkg::COUNT_W-1:0] fail_count_o,
    output logic             [   sno_pkg::COUNT_W-1:0] overflow_count_o,
    output logic             [   sno_pkg::COUNT_W-1:0] pop_count_o,
    output logic                                       fail_valid_o,
    output fail_rec_t                                  fail_rec_o,
    output logic             [    sno_pkg::DATA_W-1:0] fail_syndrome_o,
    output logic                                       busy_o,
    output logic                                       fail_seen_o,
    output logic                                       sig_valid_o,
    output logic             [  sno_pkg::COLLAR_W-1:0] sig_collar_o,
    output logic             [    sno_pkg::PAIR_W-1:0] sig_pair_o,
    output sno_pkg::sno_bg_e                           sig_bg_o,
    output logic             [sno_pkg::MISR_MAX_W-1:0] sig_pred_o,
    output logic             [sno_pkg::MISR_MAX_W-1:0] sig_seen_o,
    input  logic             [sno_pkg::MISR_MAX_W-1:0] sig_expect_i,
    output logic                                       sig_hold_o,
    output logic                                       last_valid_o,
    output logic                                       last_mismatch_o,
    output logic             [  sno_pkg::COLLAR_W-1:0] last_collar_o,
    output logic             [    sno_pkg::PAIR_W-1:0] last_pair_o,
    output logic             [sno_pkg::MISR_MAX_W-1:0] last_sig_o
);

  import sno_pkg::*;

  // ==========================================================================
  // Collar geometry
  // ==========================================================================

  localparam int unsigned COLLARS = int'(CFG.collars_per_ctrl);
  localparam int unsigned MAX_LATENCY = (1 << LAT_W) - 1;
  localparam int unsigned GROUP_W = 16;
  localparam int unsigned GROUPS = DATA_W / GROUP_W;
  localparam int unsigned GROUP_IDX_W = $clog2(GROUP_W);
  localparam int unsigned GROUP_COUNT_W = GROUP_IDX_W + 1;

  typedef logic [MAX_COLLARS_PER_CTRL-1:0][LAT_W-1:0] latency_table_t;
  typedef logic [MAX_COLLARS_PER_CTRL-1:0][WIDTH_W-1:0] width_table_t;
  typedef logic [MAX_COLLARS_PER_CTRL-1:0][DATA_W-1:0] mask_table_t;

  function automatic sno_collar_cfg_t geometry(int unsigned index);
    return CFG.collar[IDX*COLLARS+index];
  endfunction

  // Local indices outside the build read as RL 1 and width 0.
  function automatic latency_table_t latency_table();
    latency_table_t table_value;
    for (int unsigned index = 0; index < MAX_COLLARS_PER_CTRL; index++) begin
      table_value[index] = (index < COLLARS) ? geometry(index).latency : LAT_W'(1);
    end
    return table_value;
  endfunction

  function automatic width_table_t width_table();
    width_table_t table_value;
    for (int unsigned index = 0; index < MAX_COLLARS_PER_CTRL; index++) begin
      table_value[index] = (index < COLLARS) ? geometry(index).width : '0;
    end
    return table_value;
  endfunction

  function automatic logic [MAX_COLLARS_PER_CTRL-1:0] mirror_table();
    logic [MAX_COLLARS_PER_CTRL-1:0] table_value;
    for (int unsigned index = 0; index < MAX_COLLARS_PER_CTRL; index++) begin
      table_value[index] = (index < COLLARS) ? geometry(index).mirror : 1'b0;
    end
    return table_value;
  endfunction

  function automatic mask_table_t mask_table();
    mask_table_t table_value;
    for (int unsigned index = 0; index < MAX_COLLARS_PER_CTRL; index++) begin
      for (int unsigned bit_index = 0; bit_index < DATA_W; bit_index++) begin
        table_value[index][bit_index] = (index < COLLARS) &&
            (bit_index < cmp_width(geometry(index)));
      end
    end
    return table_value;
  endfunction

  typedef logic [MAX_COLLARS_PER_CTRL-1:0][MISR_MAX_W-1:0] signature_table_t;

  function automatic logic [MAX_COLLARS_PER_CTRL-1:0] kind_table(logic [MAX_COLLARS-1:0] kind);
    logic [MAX_COLLARS_PER_CTRL-1:0] table_value;
    for (int unsigned index = 0; index < MAX_COLLARS_PER_CTRL; index++) begin
      table_value[index] = (index < COLLARS) && kind[IDX*COLLARS+index];
    end
    return table_value;
  endfunction

  function automatic signature_table_t signature_table();
    signature_table_t table_value;
    for (int unsigned index = 0; index < MAX_COLLARS_PER_CTRL; index++) begin
      table_value[index] = (index < COLLARS) ? geometry(index).rom_signature : '0;
    end
    return table_value;
  endfunction

  localparam latency_table_t LATENCY_TABLE = latency_table();
  localparam width_table_t WIDTH_TABLE = width_table();
  localparam logic [MAX_COLLARS_PER_CTRL-1:0] MIRROR_TABLE = mirror_table();
  localparam mask_table_t MASK_TABLE = mask_table();
  localparam logic [MAX_COLLARS_PER_CTRL-1:0] ROM_TABLE = kind_table(rom_collars(CFG));
  localparam logic [MAX_COLLARS_PER_CTRL-1:0] CAM_TABLE = kind_table(cam_collars(CFG));
  localparam signature_table_t SIGNATURE_TABLE = signature_table();

  // The collar is held for its whole test, so its geometry is registered.
  logic [  LAT_W-1:0] latency_q;
  logic [WIDTH_W-1:0] width_q;
  logic               mirror_q;
  logic [ DATA_W-1:0] mask_q;
  logic               rom_q;
  logic               cam_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      latency_q <= LAT_W'(1);
      width_q   <= '0;
      mirror_q  <= 1'b0;
      mask_q    <= '0;
      rom_q     <= 1'b0;
      cam_q     <= 1'b0;
    end else begin
      latency_q <= LATENCY_TABLE[collar_i];
      width_q   <= WIDTH_TABLE[collar_i];
      mirror_q  <= MIRROR_TABLE[collar_i];
      mask_q    <= MASK_TABLE[collar_i];
      rom_q     <= ROM_TABLE[collar_i];
      cam_q     <= CAM_TABLE[collar_i];
    end
  end

  // ==========================================================================
  // CAM response layout
  // ==========================================================================

  // Match lines sit below bit n, the encoded entry starts at bit n and hit
  // sits at bit n + A, with multi-hit above it. The two positions are kept
  // one-hot, so placing the fields needs no shifter.
  localparam bit HAS_CAM = CAM_TABLE != '0;

  typedef logic [MAX_COLLARS_PER_CTRL-1:0][DEPTH_W-1:0] entries_table_t;
  typedef logic [MAX_COLLARS_PER_CTRL-1:0][MAX_CAM_ENTRIES-1:0] lines_table_t;

  function automatic entries_table_t entries_table();
    entries_table_t table_value;
    for (int unsigned index = 0; index < MAX_COLLARS_PER_CTRL; index++) begin
      table_value[index] = CAM_TABLE[index] ? geometry(index).depth : '0;
    end
    return table_value;
  endfunction

  function automatic lines_table_t lines_table();
    lines_table_t table_value;
    for (int unsigned index = 0; index < MAX_COLLARS_PER_CTRL; index++) begin
      for (int unsigned line = 0; line < MAX_CAM_ENTRIES; line++) begin
        table_value[index][line] = CAM_TABLE[index] && line < int'(geometry(index).depth);
      end
    end
    return table_value;
  endfunction

  function automatic mask_table_t position_table(bit hit_field);
    mask_table_t table_value;
    int unsigned position;
    table_value = '0;
    for (int unsigned index = 0; index < MAX_COLLARS_PER_CTRL; index++) begin
      if (CAM_TABLE[index]) begin
        position = int'(geometry(index).depth);
        if (hit_field) position += cam_addr_bits(int'(geometry(index).depth));
        table_value[index][position] = 1'b1;
      end
    end
    return table_value;
  endfunction

  localparam entries_table_t ENTRIES_TABLE = entries_table();
  localparam lines_table_t LINES_TABLE = lines_table();
  localparam mask_table_t LOWEST_AT_TABLE = position_table(1'b0);
  localparam mask_table_t HIT_AT_TABLE = position_table(1'b1);

  // ==========================================================================
  // Expected-data delay line
  // ==========================================================================

  typedef struct packed {
    logic                cam;
    logic [ROW_W-1:0]    row;
    logic [COL_W-1:0]    col;
    logic [COLLAR_W-1:0] collar;
    logic [ELEM_W-1:0]   element;
    logic [OPIDX_W-1:0]  op;
    logic [PAIR_W-1:0]   pair;
    sno_bg_e             bg;
    logic                port;
  } rec_info_t;

  typedef struct packed {
    logic      valid;
    logic      check;
    logic      first;
    logic      last;
    sno_pass_e pass;
    logic      pass_first;
    logic      pass_last;
    logic      signature;
    sno_desc_t desc;
    rec_info_t info;
  } read_info_t;

  // Entry k holds the read issued k + 1 cycles ago. A read issued in S2 is
  // compared in S5+RL, so the tap is entry RL + 2.
  localparam int unsigned LINE_LEN = MAX_LATENCY + 3;

  read_info_t                issue_info;
  read_info_t [LINE_LEN-1:0] line_q;
  read_info_t                tap;
  logic       [LINE_LEN-1:0] line_live;

  logic                      issue_cam;

  // A CAM search is recorded at its index (entry or key bit), column 0
  assign issue_cam = CAM_TABLE[collar_i];

  always_comb begin
    issue_info              = '0;
    issue_info.valid        = issue_i.valid && !issue_i.we;
    issue_info.check        = issue_check_i;
    issue_info.first        = issue_first_i;
    issue_info.last         = issue_last_i;
    issue_info.pass         = issue_i.pass;
    issue_info.pass_first   = issue_i.pass_first;
    issue_info.pass_last    = issue_i.pass_last;
    issue_info.signature    = issue_i.signature;
    issue_info.desc         = issue_i.desc;
    issue_info.info.cam     = issue_cam;
    issue_info.info.row     = issue_cam ? ROW_W'(issue_i.addr) : issue_i.row;
    issue_info.info.col     = issue_cam ? '0 : issue_i.col;
    issue_info.info.collar  = collar_i;
    issue_info.info.element = issue_i.element;
    issue_info.info.op      = issue_i.op;
    issue_info.info.pair    = issue_i.pair;
    issue_info.info.bg      = issue_i.bg;
    issue_info.info.port    = issue_i.main_b;
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      line_q <= '0;
    end else begin
      line_q <= {line_q[LINE_LEN-2:0], issue_info};
    end
  end

  // Only the pattern and index of the entry ahead of the tap are used
  /* verilator lint_off UNUSEDSIGNAL */
  read_info_t next_tap;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    tap       = line_q[LINE_LEN-1];
    next_tap  = line_q[LINE_LEN-2];
    line_live = '1;
    for (int unsigned latency = 1; latency <= MAX_LATENCY; latency++) begin
      if (latency_q == LAT_W'(latency)) begin
        tap       = line_q[latency+2];
        next_tap  = line_q[latency+1];
        line_live = LINE_LEN'((1 << (latency + 3)) - 1);
      end
    end
  end

  // ==========================================================================
  // CAM expected word (S5+SL)
  // ==========================================================================

  // The pattern decode is taken from the entry one ahead of the tap and
  // registered, so the 128-line decode does not share a cycle with the
  // compare. The word lands beside its response in the return register.
  logic [DATA_W-1:0] cam_expected_q;

  if (HAS_CAM) begin : g_cam
    logic          [        DEPTH_W-1:0] entries_q;
    logic          [MAX_CAM_ENTRIES-1:0] lines_mask_q;
    logic          [         DATA_W-1:0] lowest_at_q;
    logic          [         DATA_W-1:0] hit_at_q;
    logic          [          ROW_W-1:0] index;
    sno_cam_mode_e                       mode;
    logic          [MAX_CAM_ENTRIES-1:0] lines;
    logic          [     CAM_ADDR_W-1:0] lowest;
    logic                                in_range;
    logic                                hit;
    logic                                multi;
    logic          [         DATA_W-1:0] word;

    always_ff @(posedge clk_i or negedge rst_n_i) begin
      if (!rst_n_i) begin
        entries_q    <= '0;
        lines_mask_q <= '0;
        lowest_at_q  <= '0;
        hit_at_q     <= '0;
      end else begin
        entries_q    <= ENTRIES_TABLE[collar_i];
        lines_mask_q <= LINES_TABLE[collar_i];
        lowest_at_q  <= LOWEST_AT_TABLE[collar_i];
        hit_at_q     <= HIT_AT_TABLE[collar_i];
      end
    end

    assign index    = next_tap.info.row;
    assign mode     = next_tap.desc.cam_mode;
    assign in_range = DEPTH_W'(index) < entries_q;

    // Pattern and its summary
    always_comb begin
      for (int unsigned line = 0; line < MAX_CAM_ENTRIES; line++) begin
        unique case (mode)
          CAM_ALL:  lines[line] = lines_mask_q[line];
          CAM_LOW:  lines[line] = lines_mask_q[line] && ROW_W'(line) <= index;
          CAM_HIGH: lines[line] = lines_mask_q[line] && ROW_W'(line) >= index;
          default:  lines[line] = 1'b0;
        endcase
      end
    end

    assign lowest = (mode == CAM_HIGH && in_range) ? CAM_ADDR_W'(index) : '0;
    assign hit = mode == CAM_ALL || mode == CAM_LOW || (mode == CAM_HIGH && in_range);
    assign multi = mode == CAM_ALL || (mode == CAM_LOW && index != '0) ||
        (mode == CAM_HIGH && DEPTH_W'(index) + DEPTH_W'(1) < entries_q);

    // Field placement
    always_comb begin
      word = DATA_W'(lines);
      for (int unsigned field_bit = 0; field_bit < CAM_ADDR_W; field_bit++) begin
        if (lowest[field_bit]) word |= lowest_at_q << field_bit;
      end
      if (hit) word |= hit_at_q;
      if (multi) word |= hit_at_q << 1;
    end

    always_ff @(posedge clk_i or negedge rst_n_i) begin
      if (!rst_n_i) begin
        cam_expected_q <= '0;
      end else begin
        cam_expected_q <= word;
      end
    end

`ifndef SYNTHESIS
    cam_expected_as_package :
    assert property (@(posedge clk_i) disable iff (!rst_n_i)
      cam_q && tap.valid |-> cam_expected_q == cam_expect(
        tap.desc.cam_mode, ADDR_W'(tap.info.row), entries_q
    ));
`endif
  end else begin : g_no_cam
    assign cam_expected_q = '0;
  end

  // ==========================================================================
  // Return register (S5+RL)
  // ==========================================================================

  logic              rsp_valid_q;
  logic [DATA_W-1:0] rsp_data_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      rsp_valid_q <= 1'b0;
      rsp_data_q  <= '0;
    end else begin
      rsp_valid_q <= tbus_rsp_i.rvalid;
      rsp_data_q  <= tbus_rsp_i.rdata;
    end
  end

  // ==========================================================================
  // Syndrome (S6+RL)
  // ==========================================================================

  logic      [DATA_W-1:0] expected;
  logic      [DATA_W-1:0] bg_expected;
  logic      [DATA_W-1:0] unused_write_data;
  logic      [DATA_W-1:0] unused_write_mask;
  logic      [DATA_W-1:0] compare_mask;
  logic      [DATA_W-1:0] difference;
  logic      [DATA_W-1:0] syndrome;
  logic                   syn_valid_q;
  logic                   syn_emit_q;
  logic      [DATA_W-1:0] syn_q;
  logic      [DATA_W-1:0] syn_all_q;
  rec_info_t              syn_info_q;

  sno_bg u_bg (
      .desc_i  (tap.desc),
      .width_i (width_q),
      .mirror_i(mirror_q),
      .data_o  (unused_write_data),
      .expect_o(bg_expected),
      .mask_o  (unused_write_mask)
  );

  // The reads of a repeat group arrive on consecutive cycles, so syn_q and
  // syn_all_q gather the OR and the AND of their syndromes in place. Only the
  // last read of a group goes on to make a record.
  assign expected     = cam_q ? cam_expected_q : bg_expected;
  assign compare_mask = tap.check ? mask_q : '0;
  assign difference   = rsp_data_q ^ expected;
  assign syndrome     = difference & compare_mask;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      syn_valid_q <= 1'b0;
      syn_emit_q  <= 1'b0;
      syn_q       <= '0;
      syn_all_q   <= '0;
      syn_info_q  <= '0;
    end else begin
      syn_valid_q <= tap.valid;
      syn_emit_q  <= tap.valid && tap.last && tap.check;
      syn_q       <= tap.valid ? (syndrome | (tap.first ? '0 : syn_q)) : '0;
      syn_all_q   <= tap.valid ? (syndrome & (tap.first ? '1 : syn_all_q)) : '0;
      syn_info_q  <= tap.info;
    end
  end

  // ==========================================================================
  // Signature (S6+RL)
  // ==========================================================================

  localparam int unsigned MISR_W = misr_width(CFG);

  logic [MISR_W-1:0] expected_sig;
  logic              sig_compare;
  logic              sig_mismatch;
  logic              sig_pass_end;
  logic              unused_expect_high;

  // A ROM collar is compared with its constant and any other collar with its
  // SIG_EXPECT entry, which holds for the whole session. SIG_EXPECT bits at
  // and above M are always zero.
  assign unused_expect_high = ^sig_expect_i;
  assign expected_sig = rom_q ? MISR_W'(SIGNATURE_TABLE[collar_i]) : MISR_W'(sig_expect_i);

  sno_cmp_sig #(
      .MISR_W(MISR_W)
  ) u_sig (
      .clk_i          (clk_i),
      .rst_n_i        (rst_n_i),
      .clear_i        (clear_i),
      .read_i         (tap.valid),
      .pass_i         (tap.pass),
      .signature_i    (tap.signature),
      .pass_first_i   (tap.pass_first),
      .pass_last_i    (tap.pass_last),
      .word_i         (MISR_W'(difference & mask_q)),
      .expected_i     (expected_sig),
      .collar_i       (syn_info_q.collar),
      .pair_i         (syn_info_q.pair),
      .bg_i           (syn_info_q.bg),
      .compare_o      (sig_compare),
      .mismatch_o     (sig_mismatch),
      .pass_end_o     (sig_pass_end),
      .sig_valid_o    (sig_valid_o),
      .sig_collar_o   (sig_collar_o),
      .sig_pair_o     (sig_pair_o),
      .sig_bg_o       (sig_bg_o),
      .sig_pred_o     (sig_pred_o),
      .sig_seen_o     (sig_seen_o),
      .last_valid_o   (last_valid_o),
      .last_mismatch_o(last_mismatch_o),
      .last_collar_o  (last_collar_o),
      .last_pair_o    (last_pair_o),
      .last_sig_o     (last_sig_o)
  );

  // ==========================================================================
  // Group partials (S7+RL)
  // ==========================================================================

  logic [GROUPS-1:0]                    group_any;
  logic [GROUPS-1:0][  GROUP_IDX_W-1:0] group_first;
  logic [GROUPS-1:0][  GROUP_IDX_W-1:0] group_last;
  logic [GROUPS-1:0][GROUP_COUNT_W-1:0] group_count;

  always_comb begin
    group_any   = '0;
    group_first = '0;
    group_last  = '0;
    group_count = '0;
    for (int unsigned group = 0; group < GROUPS; group++) begin
      for (int unsigned bit_index = 0; bit_index < GROUP_W; bit_index++) begin
        if (syn_q[group*GROUP_W+bit_index]) begin
          group_count[group] = group_count[group] + GROUP_COUNT_W'(1);
          group_last[group]  = GROUP_IDX_W'(bit_index);
        end
      end
      for (int bit_index = GROUP_W - 1; bit_index >= 0; bit_index--) begin
        if (syn_q[group*GROUP_W+bit_index]) begin
          group_first[group] = GROUP_IDX_W'(bit_index);
        end
      end
      group_any[group] = |syn_q[group*GROUP_W+:GROUP_W];
    end
  end

  logic                                      part_read_q;
  logic                                      part_valid_q;
  logic                                      part_sig_fail_q;
  logic                                      part_sig_pass_q;
  logic                                      part_mixed_q;
  logic      [GROUPS-1:0]                    part_any_q;
  logic      [GROUPS-1:0][  GROUP_IDX_W-1:0] part_first_q;
  logic      [GROUPS-1:0][  GROUP_IDX_W-1:0] part_last_q;
  logic      [GROUPS-1:0][GROUP_COUNT_W-1:0] part_count_q;
  logic      [DATA_W-1:0]                    part_syn_q;
  rec_info_t                                 part_info_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      part_read_q     <= 1'b0;
      part_valid_q    <= 1'b0;
      part_sig_fail_q <= 1'b0;
      part_sig_pass_q <= 1'b0;
      part_mixed_q    <= 1'b0;
      part_any_q      <= '0;
      part_first_q    <= '0;
      part_last_q     <= '0;
      part_count_q    <= '0;
      part_syn_q      <= '0;
      part_info_q     <= '0;
    end else begin
      part_read_q     <= syn_valid_q;
      part_valid_q    <= syn_emit_q;
      part_sig_fail_q <= sig_mismatch;
      part_sig_pass_q <= sig_pass_end;
      part_mixed_q    <= syn_q != syn_all_q;
      part_any_q      <= group_any;
      part_first_q    <= group_first;
      part_last_q     <= group_last;
      part_count_q    <= group_count;
      part_syn_q      <= syn_q;
      part_info_q     <= syn_info_q;
    end
  end

  // ==========================================================================
  // Fail record
  // ==========================================================================

  logic [BIT_W-1:0] first_bit;
  logic [BIT_W-1:0] last_bit;
  logic [BIT_W-1:0] bit_count;
  logic             read_fail;
  logic             fail;

  always_comb begin
    first_bit = '0;
    last_bit  = '0;
    bit_count = '0;
    for (int group = GROUPS - 1; group >= 0; group--) begin
      if (part_any_q[group]) begin
        first_bit = BIT_W'(group * GROUP_W) + BIT_W'(part_first_q[group]);
      end
    end
    for (int unsigned group = 0; group < GROUPS; group++) begin
      if (part_any_q[group]) begin
        last_bit = BIT_W'(group * GROUP_W) + BIT_W'(part_last_q[group]);
      end
      bit_count = bit_count + BIT_W'(part_count_q[group]);
    end
  end

  // A signature fail takes the record stage of the last read of its pass,
  // whose own check is off, so it never meets a read fail.
  assign read_fail = part_valid_q && (part_any_q != '0);
  assign fail      = read_fail || part_sig_fail_q;

  always_comb begin
    fail_rec_o = '0;
    if (part_sig_fail_q) begin
      fail_rec_o.signature = 1'b1;
      fail_rec_o.collar    = part_info_q.collar;
      fail_rec_o.pair      = part_info_q.pair;
      fail_rec_o.bg        = part_sig_pass_q ? BG_SOLID : part_info_q.bg;
      fail_rec_o.port      = part_info_q.port;
    end else begin
      fail_rec_o.cam          = part_info_q.cam;
      fail_rec_o.row          = part_info_q.row;
      fail_rec_o.col          = part_info_q.col;
      fail_rec_o.first_bit    = first_bit;
      fail_rec_o.last_bit     = last_bit;
      fail_rec_o.bit_count    = bit_count;
      fail_rec_o.collar       = part_info_q.collar;
      fail_rec_o.element      = part_info_q.element;
      fail_rec_o.op           = part_info_q.op;
      fail_rec_o.pair         = part_info_q.pair;
      fail_rec_o.bg           = part_info_q.bg;
      fail_rec_o.port         = part_info_q.port;
      fail_rec_o.intermittent = part_mixed_q;
    end
  end

  assign fail_valid_o    = fail;
  assign fail_syndrome_o = part_syn_q;

  // ==========================================================================
  // FIFO and counters
  // ==========================================================================

  sno_cmp_fifo #(
      .rec_t(fail_rec_t),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk_i           (clk_i),
      .rst_n_i         (rst_n_i),
      .clear_i         (clear_i),
      .push_i          (fail),
      .push_rec_i      (fail_rec_o),
      .pop_i           (pop_i),
      .pop_valid_o     (pop_valid_o),
      .pop_rec_o       (pop_rec_o),
      .pop_hit_o       (pop_hit_o),
      .fifo_count_o    (fifo_count_o),
      .fail_count_o    (fail_count_o),
      .overflow_count_o(overflow_count_o),
      .pop_count_o     (pop_count_o)
  );

  // ==========================================================================
  // Status
  // ==========================================================================

  logic fail_seen_q;

  // A fail meeting a collar start belongs to the collar before.
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      fail_seen_q <= 1'b0;
    end else if (collar_start_i) begin
      fail_seen_q <= 1'b0;
    end else if (fail) begin
      fail_seen_q <= 1'b1;
    end
  end

  logic [LINE_LEN-1:0] line_valid;

  always_comb begin
    for (int unsigned entry = 0; entry < LINE_LEN; entry++) begin
      line_valid[entry] = line_q[entry].valid;
    end
  end

  assign fail_seen_o = fail_seen_q;
  assign busy_o      = issue_info.valid || ((line_valid & line_live) != '0) || syn_valid_q ||
      part_read_q;

  // The expected signature must hold from the issue of the last read of a
  // signature pass until its compare.
  logic [LINE_LEN-1:0] line_sig_end;

  always_comb begin
    for (int unsigned entry = 0; entry < LINE_LEN; entry++) begin
      line_sig_end[entry] = line_q[entry].valid && line_q[entry].signature &&
                            line_q[entry].pass_last;
    end
  end

  assign sig_hold_o = (issue_info.valid && issue_info.signature && issue_info.pass_last) ||
                      ((line_sig_end & line_live) != '0) || sig_pass_end;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (IDX < int'(CFG.num_ctrl))
    else $fatal(1, "sno_cmp: IDX %0d outside the build", IDX);
    assert (GROUPS * GROUP_W == DATA_W)
    else $fatal(1, "sno_cmp: DATA_W %0d is not a multiple of %0d", DATA_W, GROUP_W);
  end

  read_data_on_time :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) rsp_valid_q == tap.valid);

  collar_in_build :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    issue_info.valid |-> 32'(collar_i) < COLLARS);

  group_reads_adjacent :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    tap.valid && !tap.last |=> tap.valid && !tap.first);

  fail_bits_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    read_fail |-> first_bit <= last_bit && bit_count != '0 &&
                  bit_count <= BIT_W'(last_bit - first_bit) + BIT_W'(1));

  transparent_reads_unchecked :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    tap.valid && tap.pass != PASS_NORMAL |-> !tap.check);

  cam_searches_alone :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    tap.valid && cam_q |-> tap.first && tap.last && !tap.signature && tap.pass == PASS_NORMAL);

  signature_reads_unchecked :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    tap.valid && tap.signature |-> !tap.check && tap.pass == PASS_NORMAL);

  signature_record_compared :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) fail && fail_rec_o.signature |-> $past(
      sig_compare
  ));

  signature_fail_alone :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) !(read_fail && part_sig_fail_q));

  // A record belongs to the read issued RL + 5 cycles before it. A signature
  // read records only the compare of its pass, at the last read.
  logic issue_pass_end;

  assign issue_pass_end = issue_info.valid && issue_info.pass_last &&
      (issue_info.signature || issue_info.pass == PASS_TEST);

  for (genvar latency = 1; latency <= MAX_LATENCY; latency++) begin : g_record_stage
    record_at_read_stage :
    assert property (@(posedge clk_i) disable iff (!rst_n_i)
      latency_q == LAT_W'(latency) && fail |-> $past(
        issue_info.valid, latency + 5
    ));

    compare_record_at_pass_end :
    assert property (@(posedge clk_i) disable iff (!rst_n_i)
      latency_q == LAT_W'(latency) && fail && fail_rec_o.signature |-> $past(
        issue_pass_end, latency + 5
    ));

    signature_read_records_once :
    assert property (@(posedge clk_i) disable iff (!rst_n_i)
      latency_q == LAT_W'(latency) && fail && $past(
        issue_info.valid && issue_info.signature, latency + 5
    ) |-> fail_rec_o.signature && $past(
        issue_pass_end, latency + 5
    ));
  end

  // A controller without CAM collars carries none of this, so its simulation
  // does not pay for a CAM decode every cycle.
  if (HAS_CAM) begin : g_cam_check
    // A checked CAM search records exactly when its response differs from the
    // good CAM's word over the response width, and nothing else of a CAM
    // records. The searches are followed here apart from the record path.
    localparam int unsigned SEARCH_LEN = MAX_LATENCY + 5;

    typedef struct packed {
      logic                checked;
      sno_cam_mode_e       mode;
      logic [ADDR_W-1:0]   index;
      logic [COLLAR_W-1:0] collar;
    } search_t;

    search_t [SEARCH_LEN-1:0] search_line_q;
    logic    [    DATA_W-1:0] rsp_line_q    [3];
    search_t                  search_issued;
    search_t                  search_due;
    logic    [    DATA_W-1:0] search_width;
    logic                     search_wrong;

    always_comb begin
      search_issued.checked = issue_info.valid && issue_info.check;
      search_issued.mode    = issue_i.desc.cam_mode;
      search_issued.index   = issue_i.addr;
      search_issued.collar  = collar_i;
    end

    always_ff @(posedge clk_i or negedge rst_n_i) begin
      if (!rst_n_i) begin
        search_line_q <= '0;
        rsp_line_q    <= '{default: '0};
      end else begin
        search_line_q <= {search_line_q[SEARCH_LEN-2:0], search_issued};
        rsp_line_q <= '{tbus_rsp_i.rdata, rsp_line_q[0], rsp_line_q[1]};
      end
    end

    assign search_due = search_line_q[int'(latency_q)+4];
    assign search_width = DATA_W'(((DATA_W + 1)'(1) << cam_rsp_width(
        int'(ENTRIES_TABLE[collar_i])
    )) - (DATA_W + 1)'(1));
    assign search_wrong = search_due.checked && ((rsp_line_q[2] ^ cam_expect(
        search_due.mode, search_due.index, ENTRIES_TABLE[collar_i]
    )) & search_width) != '0;

    cam_search_records_once :
    assert property (@(posedge clk_i) disable iff (!rst_n_i)
      cam_q && search_due.collar == collar_i |-> fail == search_wrong);

    cam_search_record_fields :
    assert property (@(posedge clk_i) disable iff (!rst_n_i)
      cam_q && fail |-> fail_rec_o.cam && !fail_rec_o.signature && fail_rec_o.col == '0 &&
                        fail_rec_o.row == ROW_W'(search_due.index));
  end

`endif

endmodule
