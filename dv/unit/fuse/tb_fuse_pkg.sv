// ============================================================================
// tb_fuse_pkg.sv : fuse record reference model
// ============================================================================

package tb_fuse_pkg;

  import sno_pkg::*;

`ifdef TB_FUSE_CFG
  localparam sno_cfg_t TB_CFG = `TB_FUSE_CFG;
`else
  localparam sno_cfg_t TB_CFG = SNO_CFG_DEFAULT;
`endif
  localparam int unsigned TB_COLLARS = int'(TB_CFG.num_ctrl) * int'(TB_CFG.collars_per_ctrl);
  localparam int unsigned OTP_WORDS = 1 << OTP_ADDR_W;
  localparam int unsigned COPY_B = OTP_WORDS / 2;
  localparam int unsigned SLOTS = COPY_B / 4;
  localparam logic [7:0] MARK = 8'h5A;

  typedef logic [OTP_DATA_W-1:0] word_t;
  typedef word_t record_t[4];

  // ==========================================================================
  // Collars without a repair register and chain stages
  // ==========================================================================

  // Worked out from the port types here rather than taken from the package
  // mask, so that a wrong mask in the package fails the bench.
  function automatic bit is_rom(int collar);
    return TB_CFG.collar[collar].port_type == PORT_ROM;
  endfunction

  function automatic bit is_cam(int collar);
    return TB_CFG.collar[collar].port_type == PORT_CAM;
  endfunction

  function automatic bit no_repair(int collar);
    return is_rom(collar) || is_cam(collar);
  endfunction

  function automatic int unsigned type_count(bit cam);
    int unsigned count;
    count = 0;
    for (int i = 0; i < int'(TB_COLLARS); i++) count += cam ? is_cam(i) : is_rom(i);
    return count;
  endfunction

  localparam int unsigned TB_ROMS = type_count(1'b0);
  localparam int unsigned TB_CAMS = type_count(1'b1);
  localparam int unsigned TB_STAGES = TB_COLLARS - TB_ROMS - TB_CAMS;
  localparam int unsigned TB_CHAIN_LEN = TB_STAGES * CHAIN_W;

  typedef int stage_list_t[TB_STAGES];

  // Collar of each chain stage, from the one next to chain_o
  function automatic stage_list_t stage_collars();
    stage_list_t list;
    int          position;
    position = 0;
    for (int i = 0; i < int'(TB_COLLARS); i++) begin
      if (!no_repair(i)) begin
        list[position] = i;
        position++;
      end
    end
    return list;
  endfunction

  localparam stage_list_t TB_STAGE_COLLAR = stage_collars();

  // ==========================================================================
  // Record encoding
  // ==========================================================================

  // Bit-serial CRC-16, MSB first, written apart from the RTL's word step
  function automatic logic [15:0] crc_bits(logic [15:0] crc, logic [31:0] data, int bits);
    for (int i = bits - 1; i >= 0; i--) begin
      logic feedback;
      feedback = crc[15] ^ data[i];
      crc = {crc[14:0], 1'b0};
      if (feedback) crc = crc ^ 16'h1021;
    end
    return crc;
  endfunction

  function automatic record_t encode(int collar, sno_repair_t entry);
    record_t words;
    logic [15:0] crc;
    words[0] = {2'b0, entry.rows[1], 2'b0, entry.rows[0]};
    words[1] = {2'b0, entry.rows[3], 2'b0, entry.rows[2]};
    words[2] = {6'b0, entry.cols[1], 6'b0, entry.cols[0]};
    words[3] = {MARK, 1'b0, 7'(collar), 16'h0};
    crc = 16'hFFFF;
    for (int i = 0; i < 3; i++) crc = crc_bits(crc, words[i], 32);
    crc = crc_bits(crc, {16'h0, words[3][31:16]}, 16);
    words[3][15:0] = crc;
    return words;
  endfunction

  function automatic bit decode(record_t words, output int collar, output sno_repair_t entry);
    logic [15:0] crc;
    logic [1:0] state;
    crc = 16'hFFFF;
    for (int i = 0; i < 3; i++) crc = crc_bits(crc, words[i], 32);
    crc = crc_bits(crc, {16'h0, words[3][31:16]}, 16);
    entry         = '0;
    entry.status  = BIRA_REPAIRABLE;
    entry.applied = 1'b1;
    entry.rows[0] = words[0][13:0];
    entry.rows[1] = words[0][29:16];
    entry.rows[2] = words[1][13:0];
    entry.rows[3] = words[1][29:16];
    entry.cols[0] = words[2][9:0];
    entry.cols[1] = words[2][25:16];
    collar        = int'(words[3][22:16]);
    if (crc != words[3][15:0] || words[3][31:24] != MARK || collar >= int'(TB_COLLARS)) return 0;
    if (no_repair(collar)) return 0;
    for (int s = 0; s < int'(MAX_SPARE_ROWS); s++) begin
      state = entry.rows[s].state;
      if (state == 2'd3 || (s >= int'(TB_CFG.spare_rows) && state != 2'd0)) return 0;
    end
    for (int s = 0; s < int'(MAX_SPARE_COLS); s++) begin
      state = entry.cols[s].state;
      if (state == 2'd3 || (s >= int'(TB_CFG.spare_cols) && state != 2'd0)) return 0;
    end
    return 1;
  endfunction

  // A legal allocation with at least one spare in use
  function automatic sno_repair_t random_entry();
    sno_repair_t entry;
    bit any;
    do begin
      entry = '0;
      any   = 0;
      for (int s = 0; s < int'(TB_CFG.spare_rows); s++) begin
        entry.rows[s].state = sno_spare_e'($urandom % 3);
        entry.rows[s].row   = ROW_W'($urandom);
        if (entry.rows[s].state != SPARE_FREE) any = 1;
      end
      for (int s = 0; s < int'(TB_CFG.spare_cols); s++) begin
        entry.cols[s].state = sno_spare_e'($urandom % 3);
        entry.cols[s].io    = BIT_W'($urandom);
        if (entry.cols[s].state != SPARE_FREE) any = 1;
      end
    end while (!any);
    entry.status  = BIRA_REPAIRABLE;
    entry.applied = 1'b1;
    return entry;
  endfunction

  // ==========================================================================
  // OTP image and expected load
  // ==========================================================================

  class fuse_image;
    word_t words[OTP_WORDS];

    function new();
      clear();
    endfunction

    function void clear();
      foreach (words[i]) words[i] = '0;
    endfunction

    function void put_copy(int slot, bit copy_b, record_t record);
      for (int i = 0; i < 4; i++) words[(copy_b ? COPY_B : 0)+4*slot+i] = record[i];
    endfunction

    function void put(int slot, int collar, sno_repair_t entry);
      put_copy(slot, 0, encode(collar, entry));
      put_copy(slot, 1, encode(collar, entry));
    endfunction

    function record_t get_copy(int slot, bit copy_b);
      record_t record;
      for (int i = 0; i < 4; i++) record[i] = words[(copy_b ? COPY_B : 0)+4*slot+i];
      return record;
    endfunction

    function bit copy_blank(int slot, bit copy_b);
      record_t record;
      record = get_copy(slot, copy_b);
      return record[0] == 0 && record[1] == 0 && record[2] == 0 && record[3] == 0;
    endfunction
  endclass

  // Result of a power-up load as the datasheet defines it
  class fuse_expect;
    sno_repair_t table_entry[TB_COLLARS];
    bit          fused      [TB_COLLARS];
    int unsigned warnings;
    int unsigned errors;
    int unsigned next_slot;
    int unsigned records;

    function void load(fuse_image image);
      foreach (table_entry[i]) begin
        table_entry[i] = '0;
        fused[i]       = 0;
      end
      warnings  = 0;
      errors    = 0;
      records   = 0;
      next_slot = SLOTS;
      for (int slot = 0; slot < int'(SLOTS); slot++) begin
        record_t a, b;
        int collar_a, collar_b;
        sno_repair_t entry_a, entry_b;
        bit good_a, good_b;
        if (image.copy_blank(slot, 0) && image.copy_blank(slot, 1)) begin
          next_slot = slot;
          break;
        end
        a      = image.get_copy(slot, 0);
        b      = image.get_copy(slot, 1);
        good_a = decode(a, collar_a, entry_a);
        good_b = decode(b, collar_b, entry_b);
        if (good_a && good_b && a != b) begin
          errors++;
        end else if (good_a || good_b) begin
          if (!(good_a && good_b)) warnings++;
          if (good_a) begin
            table_entry[collar_a] = entry_a;
            fused[collar_a]       = 1;
          end else begin
            table_entry[collar_b] = entry_b;
            fused[collar_b]       = 1;
          end
          records++;
        end else begin
          errors++;
          warnings += 2;
        end
      end
    endfunction

    function void chain_failed();
      foreach (table_entry[i]) table_entry[i].applied = 1'b0;
    endfunction
  endclass

endpackage
