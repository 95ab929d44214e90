// ============================================================================
// tb_access_model.svh : reference of the access rules and core registers
// ============================================================================

class access_model;

  int unsigned num_ctrl;
  sno_pkg::sno_owner_e owner[sno_pkg::MAX_CTRL];
  bit [7:0] lock_event;
  bit [7:0] last_forced;
  bit [31:0] mem[bit [15:0]];
  sno_pkg::sno_status_e ring_fault[bit [15:0]];

  function new(int unsigned num_ctrl);
    this.num_ctrl = num_ctrl;
    reset_core();
  endfunction

  // ==========================================================================
  // Core reset
  // ==========================================================================

  function void reset_core();
    foreach (owner[n]) owner[n] = sno_pkg::OWNER_FREE;
    lock_event  = '0;
    last_forced = '0;
  endfunction

  // ==========================================================================
  // Core register file behind the hub
  // ==========================================================================

  static function bit [31:0] initial_word(bit [15:0] addr);
    return {addr ^ 16'hA5C3, ~addr};
  endfunction

  function bit [31:0] read_word(bit [15:0] addr);
    bit [15:0] word_addr;
    word_addr = {addr[15:2], 2'b00};
    if (mem.exists(word_addr)) return mem[word_addr];
    return initial_word(word_addr);
  endfunction

  function void write_word(bit [15:0] addr, bit [31:0] data);
    mem[{addr[15:2], 2'b00}] = data;
  endfunction

  // The core answers BUSY at this offset of every page, so error status
  // from the core can be traced to the port.
  static function bit core_busy(bit [15:0] addr);
    return addr[11:2] == 10'h3FF;
  endfunction

  // Ring failures set by a test per controller word. LINK stands for a
  // request lost on every send and NOT_READY for a resend that met an
  // invalid node cache, so neither executes and both return zero data.
  function sno_pkg::sno_status_e core_status(bit [15:0] addr);
    bit [15:0] word_addr;
    word_addr = {addr[15:2], 2'b00};
    if (core_busy(addr)) return sno_pkg::ST_BUSY;
    if (addr[15:12] != 0 && ring_fault.exists(word_addr)) return ring_fault[word_addr];
    return sno_pkg::ST_OK;
  endfunction

  // ==========================================================================
  // Expected outcome of one access
  // ==========================================================================

  function sno_pkg::sno_owner_e owner_of(sno_pkg::sno_src_e source);
    return (source == sno_pkg::SRC_APB) ? sno_pkg::OWNER_APB : sno_pkg::OWNER_JTAG;
  endfunction

  // Returns 1 when the access is forwarded to the core. Otherwise status and
  // rdata hold the local answer, and the lock state has been updated.
  function bit predict(sno_pkg::sno_src_e source, bit write, bit [15:0] addr, bit [31:0] wdata,
                       output sno_pkg::sno_status_e status, output bit [31:0] rdata);
    int unsigned page;
    bit [11:0] offset;
    sno_pkg::sno_owner_e me;
    bit [7:0] acquire;
    bit [7:0] release_bits;
    bit [7:0] forced;
    bit conflict;

    page        = addr[15:12];
    offset      = {addr[11:2], 2'b00};
    me          = owner_of(source);
    status      = sno_pkg::ST_OK;
    rdata       = '0;
    last_forced = '0;

    if (page > num_ctrl) begin
      status = sno_pkg::ST_DECODE;
      return 0;
    end

    if (page != 0) begin
      if ((write || offset == sno_pkg::CTRL_FIFO_POP) && owner[page-1] != me) begin
        status = sno_pkg::ST_LOCK;
        return 0;
      end
      return 1;
    end

    case (offset)
      sno_pkg::HUB_LOCK_STATUS: begin
        if (write) status = sno_pkg::ST_ILLEGAL;
        else foreach (owner[n]) rdata[2*n+:2] = owner[n];
        return 0;
      end
      sno_pkg::HUB_LOCK_EVENT: begin
        if (write) lock_event &= ~wdata[7:0];
        else rdata = {24'b0, lock_event};
        return 0;
      end
      sno_pkg::HUB_LOCK_CTRL: begin
        if (!write) return 0;
        if (wdata[31] && source == sno_pkg::SRC_APB) begin
          status = sno_pkg::ST_ILLEGAL;
          return 0;
        end
        acquire      = wdata[7:0];
        release_bits = wdata[15:8];
        forced       = '0;
        conflict     = 0;
        for (int n = 0; n < 8; n++) begin
          if (n >= int'(num_ctrl)) begin
            acquire[n]      = 0;
            release_bits[n] = 0;
          end
          if (acquire[n] && wdata[31] && owner[n] == sno_pkg::OWNER_APB) forced[n] = 1;
          if (acquire[n] && !forced[n] && owner[n] != sno_pkg::OWNER_FREE && owner[n] != me)
            conflict = 1;
          if (release_bits[n] && owner[n] != me) conflict = 1;
        end
        if (conflict) begin
          status = sno_pkg::ST_LOCK;
          return 0;
        end
        for (int n = 0; n < 8; n++) begin
          if (release_bits[n]) owner[n] = sno_pkg::OWNER_FREE;
          if (acquire[n]) owner[n] = me;
        end
        lock_event |= forced;
        last_forced = forced;
        return 0;
      end
      sno_pkg::HUB_RUN_START, sno_pkg::HUB_RUN_ABORT: begin
        if (write) begin
          for (int n = 0; n < 8; n++) begin
            if (wdata[n] && (n >= int'(num_ctrl) || owner[n] != me)) begin
              status = sno_pkg::ST_LOCK;
              return 0;
            end
          end
        end
        return 1;
      end
      default: return 1;
    endcase
  endfunction

endclass
