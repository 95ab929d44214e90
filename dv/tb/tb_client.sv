// ============================================================================
// tb_client.sv : functional client of one collar
// ============================================================================

module tb_client
  import sno_pkg::*;
  import sno_tb_pkg::*;
#(
    parameter sno_cfg_t CFG = SNO_CFG_DEFAULT
) (
    input  int unsigned gidx,
    input  logic        clk,
    input  logic        rst_n,
    input  logic        repair_ready,
    input  logic        owned,
    output tb_fn_req_t  fn_req,
    input  tb_fn_rsp_t  fn_rsp,
    input  tb_mem_rsp_t mem_rsp,
    input  logic        quiesce_req,
    output logic        quiesce_ack
);

  // The collar index is a port rather than a parameter, so that every
  // instance shares one model in the compiled testbench
  sno_collar_cfg_t collar;
  int unsigned     latency;
  int unsigned     depth;
  int unsigned     ctrl;
  int unsigned     local_index;
  word_t           mask;

  assign collar      = CFG.collar[gidx];
  assign latency     = int'(collar.latency);
  assign depth       = int'(collar.depth);
  assign ctrl        = gidx / int'(CFG.collars_per_ctrl);
  assign local_index = gidx % int'(CFG.collars_per_ctrl);
  assign mask        = ~({DATA_W{1'b1}} << collar.width);

  typedef enum {
    RUNNING,
    DRAINING,
    WAITING,
    QUIESCED,
    DROPPED
  } state_e;

  state_e      state;
  int unsigned counter;
  int unsigned free_cycles;
  bit    [3:0] read_due_a;
  bit    [3:0] read_due_b;
  bit    [3:0] rom_due;
  int unsigned rom_addr   [4];
  bit          direct_valid;
  tb_fn_req_t  direct_req;

  // CAM client: the entries it wrote since the last test run, and its
  // searches in flight with the outputs those entries give
  word_t        cam_words     [];
  bit           cam_valid     [];
  bit           cam_known;
  int unsigned  cam_runs_seen;
  bit     [3:0] cam_due;
  sno_cam_rsp_t cam_expect_q  [4];
  word_t        cam_key_q     [4];
  word_t        cam_probes    [$];

  // Own-data mode
  typedef enum int {
    OWN_OFF   = 0,
    OWN_FILL  = 1,
    OWN_RUN   = 2,
    OWN_CHECK = 3
  } own_mode_e;

  own_mode_e   own_mode;
  word_t       own_data     [];
  int unsigned own_cursor;
  bit          own_done;
  int unsigned own_errors;
  int unsigned own_reads;
  int unsigned own_writes;
  int unsigned own_refused;
  bit    [3:0] own_due_a;
  bit    [3:0] own_due_b;
  word_t       own_expect_a [4];
  word_t       own_expect_b [4];
  int unsigned own_addr_a   [4];
  int unsigned own_addr_b   [4];

  initial begin
    fn_req      = '0;
    direct_valid = 1'b0;
    quiesce_ack = 1'b0;
    state       = RUNNING;
    counter     = 0;
    free_cycles = 0;
    read_due_a  = '0;
    read_due_b  = '0;
    own_due_a   = '0;
    own_due_b   = '0;
    rom_due     = '0;
    own_mode    = OWN_OFF;
    own_cursor  = 0;
    own_done    = 1'b0;
    own_errors  = 0;
    own_reads   = 0;
    own_writes  = 0;
    own_refused = 0;
    cam_known   = 1'b0;
    cam_runs_seen = 0;
    cam_due     = '0;
  end

  function automatic word_t random_word();
    word_t word;
    for (int i = 0; i < DATA_W; i += 32) word = {word, $urandom()};
    return word & mask;
  endfunction

  function automatic sno_fn_port_t random_port(bit write);
    sno_fn_port_t port;
    port.req   = 1'b1;
    port.we    = write;
    port.addr  = ADDR_W'($urandom_range(depth - 1));
    port.wdata = write ? random_word() : '0;
    port.bwe   = write ? random_word() : '0;
    return port;
  endfunction

  // Grants, read data and the quiesce handshake
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state       <= RUNNING;
      quiesce_ack <= 1'b0;
      free_cycles <= 0;
      read_due_a  <= '0;
      read_due_b  <= '0;
      own_due_a   = '0;
      own_due_b   = '0;
      cam_due     = '0;
      cam_known   = 1'b0;
    end else begin
      if (own_mode != OWN_OFF || (own_due_a | own_due_b) != '0) own_track();
      if (read_due_a[0] && ((fn_rsp.rdata_a ^ mem_rsp.rdata_a) & mask) != '0) begin
        tb_fail($sformatf("collar %0d.%0d: functional read data on a differs from the macro", ctrl, local_index));
      end
      if (read_due_b[0] && ((fn_rsp.rdata_b ^ mem_rsp.rdata_b) & mask) != '0) begin
        tb_fail($sformatf("collar %0d.%0d: functional read data on b differs from the macro", ctrl, local_index));
      end
      read_due_a = read_due_a >> 1;
      read_due_b = read_due_b >> 1;

      if (collar.port_type == PORT_ROM) rom_track();
      if (collar.port_type == PORT_CAM) cam_track();

      // Grant rules, each of which needs a request
      if (fn_req.a.req || fn_req.b.req || fn_req.cam.we || fn_req.cam.se) grant_rules();

      // Only free_cycles > 2 is read, so the count stops at 3 and stays
      // still through long idle stretches. An unknown condition clears it,
      // as the conditional operator did.
      if ((owned || quiesce_req || !repair_ready) !== 1'b0) begin
        if (free_cycles != 0) free_cycles <= 0;
      end else if (free_cycles < 3) begin
        free_cycles <= free_cycles + 1;
      end

      // Quiesce
      case (state)
        RUNNING: if (quiesce_req) begin
          state   <= DRAINING;
          counter <= latency + 1;
        end
        DRAINING: begin
          if (counter > 0) counter <= counter - 1;
          else begin
            state   <= WAITING;
            counter <= client_ack_delay[gidx];
          end
        end
        WAITING: begin
          if (!quiesce_req) state <= RUNNING;
          else if (client_never_ack[gidx]) ;
          else if (counter > 0) counter <= counter - 1;
          else begin
            state       <= QUIESCED;
            quiesce_ack <= 1'b1;
          end
        end
        QUIESCED: begin
          if (!quiesce_req) begin
            state       <= RUNNING;
            quiesce_ack <= 1'b0;
          end else if (client_drop_ack[gidx]) begin
            client_drop_ack[gidx] = 1'b0;
            state       <= DROPPED;
            quiesce_ack <= 1'b0;
            counter     <= client_drop_back[gidx];
          end
        end
        default: begin
          if (!quiesce_req) state <= RUNNING;
          else if (client_drop_back[gidx] != 0) begin
            if (counter > 1) counter <= counter - 1;
            else begin
              state       <= QUIESCED;
              quiesce_ack <= 1'b1;
            end
          end
        end
      endcase
    end
  end

  function automatic void grant_rules();
    if (fn_req.a.req && fn_rsp.gnt_a) begin
      client_grants[gidx]++;
      if (!fn_req.a.we) read_due_a[latency-1] = 1'b1;
    end
    if (fn_req.b.req && fn_rsp.gnt_b) begin
      client_grants[gidx]++;
      if (!fn_req.b.we) read_due_b[latency-1] = 1'b1;
    end
    if (owned && ((fn_req.a.req && fn_rsp.gnt_a) || (fn_req.b.req && fn_rsp.gnt_b))) begin
      tb_fail($sformatf("collar %0d.%0d: functional grant while owned by test", ctrl, local_index));
    end
    if (collar.port_type == PORT_CAM) begin
      cam_grant_rules();
      return;
    end
    if (free_cycles > 2 && ((fn_req.a.req && !fn_rsp.gnt_a && !rom_refusal(fn_req.a, 1'b0)) ||
                            (fn_req.b.req && !fn_rsp.gnt_b && !rom_refusal(fn_req.b, 1'b1)))) begin
      tb_fail($sformatf("collar %0d.%0d: functional request refused while not owned", ctrl, local_index));
    end
  endfunction

  // ==========================================================================
  // CAM collars
  // ==========================================================================

  // gnt_a takes a write and gnt_b a search. A RAM request on a or b has no
  // pin on a CAM collar, and neither grant may come with it unless the write
  // or search of its port was requested.
  function automatic void cam_grant_rules();
    bit cam_write;
    bit cam_search;
    cam_write  = fn_req.cam.we && fn_rsp.gnt_a;
    cam_search = fn_req.cam.se && fn_rsp.gnt_b;
    if ((fn_req.a.req && !fn_req.cam.we && fn_rsp.gnt_a) || (fn_req.b.req && !fn_req.cam.se && fn_rsp.gnt_b)) begin
      tb_fail($sformatf("collar %0d.%0d: RAM request granted on a CAM collar", ctrl, local_index));
    end
    if ((fn_req.a.req && !fn_req.cam.we && !fn_rsp.gnt_a) || (fn_req.b.req && !fn_req.cam.se && !fn_rsp.gnt_b)) begin
      client_cam_refused[gidx]++;
    end
    if (owned && (cam_write || cam_search)) begin
      tb_fail($sformatf("collar %0d.%0d: functional CAM %s granted while owned by test", ctrl,
                        local_index, cam_write ? "write" : "search"));
    end
    if ((fn_req.cam.we && !cam_write) || (fn_req.cam.se && !cam_search)) begin
      if (owned || quiesce_req) client_cam_held[gidx]++;
      else if (free_cycles > 2) begin
        tb_fail($sformatf("collar %0d.%0d: functional CAM request refused while not owned", ctrl,
                          local_index));
      end
    end
  endfunction

  // Outputs the client's own entries give for a key
  function automatic sno_cam_rsp_t cam_predict(word_t key);
    sno_cam_rsp_t rsp;
    int unsigned  count;
    rsp   = '0;
    count = 0;
    for (int e = depth - 1; e >= 0; e--) begin
      if (cam_valid[e] && cam_words[e] == (key & mask)) begin
        rsp.match[e] = 1'b1;
        rsp.addr     = CAM_ADDR_W'(e);
        count++;
      end
    end
    rsp.hit   = count != 0;
    rsp.multi = count > 1;
    return rsp;
  endfunction

  function automatic bit cam_same(sno_cam_rsp_t seen, sno_cam_rsp_t expected);
    for (int e = 0; e < depth; e++) if (seen.match[e] !== expected.match[e]) return 1'b0;
    for (int b = 0; b < int'(cam_addr_bits(depth)); b++) if (seen.addr[b] !== expected.addr[b]) return 1'b0;
    return seen.hit === expected.hit && seen.multi === expected.multi;
  endfunction

  // A test run that issued any operation leaves every entry invalid, so the
  // client starts again from an empty CAM and first searches for the words
  // CAM-ML stores. Outputs are checked SL edges after the grant of the search.
  function automatic void cam_track();
    bit cam_write;
    bit cam_search;
    if (cam_words.size() != depth) begin
      cam_words = new[depth];
      cam_valid = new[depth];
    end
    if (sb != null && sb.collars[gidx].cam_runs_ended != cam_runs_seen) begin
      cam_runs_seen = sb.collars[gidx].cam_runs_ended;
      foreach (cam_valid[e]) cam_valid[e] = 1'b0;
      cam_known = 1'b1;
      cam_probes.delete();
      for (int run = 0; run < 4; run++) begin
        cam_probes.push_back(cam_ml_word(run, collar.width, 1'b0));
        cam_probes.push_back(cam_ml_word(run, collar.width, 1'b1));
      end
    end

    if (cam_due[0]) begin
      client_cam_checked[gidx]++;
      if (cam_expect_q[0].hit) client_cam_hits[gidx]++;
      if (!cam_same(fn_rsp.cam, cam_expect_q[0])) begin
        client_cam_errors[gidx]++;
        if (client_cam_errors[gidx] <= 4) begin
          tb_fail($sformatf("collar %0d.%0d: functional search for %h gave hit %b multi %b entry %0d lines %h, the client's entries give hit %b multi %b entry %0d lines %h",
                            ctrl, local_index, cam_key_q[0], fn_rsp.cam.hit, fn_rsp.cam.multi,
                            fn_rsp.cam.addr, fn_rsp.cam.match, cam_expect_q[0].hit,
                            cam_expect_q[0].multi, cam_expect_q[0].addr, cam_expect_q[0].match));
        end
      end
    end
    if (cam_due != '0) begin
      for (int i = 0; i < 3; i++) begin
        cam_expect_q[i] = cam_expect_q[i+1];
        cam_key_q[i]    = cam_key_q[i+1];
      end
      cam_due = cam_due >> 1;
    end

    // A search sees the writes of earlier edges only
    cam_write  = fn_req.cam.we && fn_rsp.gnt_a;
    cam_search = fn_req.cam.se && fn_rsp.gnt_b;
    if (cam_search) begin
      client_cam_searches[gidx]++;
      if (cam_known) begin
        cam_due[latency-1]      = 1'b1;
        cam_expect_q[latency-1] = cam_predict(fn_req.cam.key);
        cam_key_q[latency-1]    = fn_req.cam.key & mask;
      end
      if (cam_probes.size() != 0 && cam_probes[0] == (fn_req.cam.key & mask)) void'(cam_probes.pop_front());
    end
    if (cam_write) begin
      client_cam_writes[gidx]++;
      cam_words[fn_req.cam.entry] = fn_req.cam.word & mask;
      cam_valid[fn_req.cam.entry] = fn_req.cam.valid;
    end
  endfunction

  // Writes to random entries, searches for a probe, a written word or a
  // random key, and now and then a RAM request, which reaches no pin
  function automatic tb_fn_req_t cam_request();
    tb_fn_req_t next;
    int unsigned entry;
    next = '0;
    if ($urandom_range(2) == 0) begin
      next.cam.we    = 1'b1;
      next.cam.entry = CAM_ADDR_W'($urandom_range(depth - 1));
      next.cam.word  = $urandom_range(1) ? random_word() : cam_ml_word($urandom_range(3), collar.width, 1'b0);
      next.cam.valid = $urandom_range(7) != 0;
    end
    if ($urandom_range(1)) begin
      next.cam.se = 1'b1;
      entry       = $urandom_range(depth - 1);
      if (cam_probes.size() != 0) next.cam.key = cam_probes[0];
      else if (cam_words.size() == depth && $urandom_range(1)) next.cam.key = cam_words[entry];
      else next.cam.key = random_word();
    end
    if (!next.cam.we && $urandom_range(7) == 0) next.a = random_port($urandom_range(1));
    if (!next.cam.se && $urandom_range(7) == 0) next.b = random_port($urandom_range(1));
    return next;
  endfunction

  // ==========================================================================
  // ROM collars
  // ==========================================================================

  // A ROM refuses every write and every port b request
  function automatic bit rom_refusal(sno_fn_port_t port, bit port_b);
    return collar.port_type == PORT_ROM && (port_b || port.we);
  endfunction

  // Granted reads return the image word latency edges later. A granted
  // write is reported by the macro model.
  function automatic void rom_track();
    word_t expected;
    if (rom_due[0] && sb != null && sb.collars[gidx].rom_image.size() == depth) begin
      expected = sb.collars[gidx].rom_image[rom_addr[0]];
      client_rom_reads[gidx]++;
      if ((fn_rsp.rdata_a & mask) != expected) begin
        tb_fail($sformatf("collar %0d.%0d: functional ROM read of word %0d gave %h, the image holds %h",
                          ctrl, local_index, rom_addr[0], fn_rsp.rdata_a & mask, expected));
      end
    end
    if (rom_due != '0) begin
      for (int i = 0; i < 3; i++) rom_addr[i] = rom_addr[i+1];
      rom_due = rom_due >> 1;
    end
    if (fn_req.a.req && fn_rsp.gnt_a && !fn_req.a.we) begin
      rom_due[latency-1]  = 1'b1;
      rom_addr[latency-1] = int'(fn_req.a.addr);
    end
    if ((fn_req.a.req && fn_req.a.we && !fn_rsp.gnt_a) || (fn_req.b.req && !fn_rsp.gnt_b)) begin
      client_rom_refused[gidx]++;
    end
  endfunction

  // ==========================================================================
  // Own-data mode
  // ==========================================================================

  // FILL writes every word once with all enables. RUN requests on every port
  // in every cycle, reads and writes to distinct addresses, whatever the
  // quiesce and repair state. CHECK reads every word back on port a. Granted
  // writes update own_data, and every granted read must return it.
  task automatic own_data_mode(int mode);
    own_mode   = own_mode_e'(mode);
    if (own_data.size() != depth) own_data = new[depth];
    own_cursor = 0;
    own_done   = 1'b0;
    if (own_mode == OWN_FILL) begin
      own_errors  = 0;
      own_reads   = 0;
      own_writes  = 0;
      own_refused = 0;
    end
  endtask

  function automatic int unsigned other_addr(int unsigned addr);
    int unsigned other;
    other = $urandom_range(depth - 1);
    if (other == addr) other = (addr + 1) % depth;
    return other;
  endfunction

  function automatic sno_fn_port_t own_port(bit write, int unsigned addr, bit all_bits);
    sno_fn_port_t port;
    port.req   = 1'b1;
    port.we    = write;
    port.addr  = ADDR_W'(addr);
    port.wdata = write ? random_word() : '0;
    port.bwe   = write ? (all_bits ? mask : random_word()) : '0;
    return port;
  endfunction

  function automatic tb_fn_req_t own_request();
    tb_fn_req_t next;
    int unsigned addr;
    next = '0;
    case (own_mode)
      OWN_FILL: begin
        if (own_cursor < depth) begin
          if (collar.port_type == PORT_2P) next.b = own_port(1'b1, own_cursor, 1'b1);
          else next.a = own_port(1'b1, own_cursor, 1'b1);
        end
      end
      OWN_RUN: begin
        addr = $urandom_range(depth - 1);
        case (collar.port_type)
          PORT_SP: next.a = own_port(1'($urandom_range(1)), addr, 1'b0);
          PORT_2P: begin
            next.a = own_port(1'b0, addr, 1'b0);
            next.b = own_port(1'b1, other_addr(addr), 1'b0);
          end
          default: begin
            next.a = own_port(1'($urandom_range(1)), addr, 1'b0);
            next.b = own_port(1'($urandom_range(1)), other_addr(addr), 1'b0);
          end
        endcase
      end
      OWN_CHECK: if (own_cursor < depth) next.a = own_port(1'b0, own_cursor, 1'b0);
      default: ;
    endcase
    return next;
  endfunction

  // The first few mismatches of a collar are reported, the test checks the count
  function automatic void own_compare(bit port_b, int unsigned addr, word_t seen, word_t expected);
    own_errors++;
    if (own_errors <= 4) begin
      tb_fail($sformatf("collar %0d.%0d: functional read on %s of word %0d gave %h, the client wrote %h",
                        ctrl, local_index, port_b ? "b" : "a", addr, seen & mask, expected));
    end
  endfunction

  // Called at each clk edge out of reset, before the grant rules. Read data
  // is compared latency edges after its grant, as for direct_access.
  function automatic void own_track();
    if (own_due_a[0] && (fn_rsp.rdata_a & mask) != own_expect_a[0])
      own_compare(1'b0, own_addr_a[0], fn_rsp.rdata_a, own_expect_a[0]);
    if (own_due_b[0] && (fn_rsp.rdata_b & mask) != own_expect_b[0])
      own_compare(1'b1, own_addr_b[0], fn_rsp.rdata_b, own_expect_b[0]);
    if ((own_due_a | own_due_b) != '0) begin
      for (int i = 0; i < 3; i++) begin
        own_expect_a[i] = own_expect_a[i+1];
        own_expect_b[i] = own_expect_b[i+1];
        own_addr_a[i]   = own_addr_a[i+1];
        own_addr_b[i]   = own_addr_b[i+1];
      end
      own_due_a = own_due_a >> 1;
      own_due_b = own_due_b >> 1;
    end
    if (own_mode == OWN_OFF) return;

    // Reads take the word before the writes of the same edge, which never
    // share its address
    if (fn_req.a.req && fn_rsp.gnt_a && !fn_req.a.we) begin
      own_due_a[latency-1]    = 1'b1;
      own_expect_a[latency-1] = own_data[fn_req.a.addr];
      own_addr_a[latency-1]   = int'(fn_req.a.addr);
      own_reads++;
    end
    if (fn_req.b.req && fn_rsp.gnt_b && !fn_req.b.we) begin
      own_due_b[latency-1]    = 1'b1;
      own_expect_b[latency-1] = own_data[fn_req.b.addr];
      own_addr_b[latency-1]   = int'(fn_req.b.addr);
      own_reads++;
    end
    if (fn_req.a.req && fn_rsp.gnt_a && fn_req.a.we) begin
      own_data[fn_req.a.addr] = ((own_data[fn_req.a.addr] & ~fn_req.a.bwe) |
                                 (fn_req.a.wdata & fn_req.a.bwe)) & mask;
      own_writes++;
    end
    if (fn_req.b.req && fn_rsp.gnt_b && fn_req.b.we) begin
      own_data[fn_req.b.addr] = ((own_data[fn_req.b.addr] & ~fn_req.b.bwe) |
                                 (fn_req.b.wdata & fn_req.b.bwe)) & mask;
      own_writes++;
    end
    if ((fn_req.a.req && !fn_rsp.gnt_a) || (fn_req.b.req && !fn_rsp.gnt_b)) own_refused++;

    // Cursor of the fill and the read-back
    if (own_mode == OWN_FILL || own_mode == OWN_CHECK) begin
      if ((fn_req.a.req && fn_rsp.gnt_a) || (fn_req.b.req && fn_rsp.gnt_b)) own_cursor++;
      own_done = own_cursor >= depth;
      if ((own_due_a | own_due_b) != '0) own_done = 1'b0;
    end
  endfunction

  // One access on port a from a test, made whatever the repair and quiesce
  // state. Read data is taken latency edges after the grant.
  task automatic direct_access(bit write, int unsigned addr, word_t wdata, output word_t rdata);
    direct_req         = '0;
    direct_req.a.req   = 1'b1;
    direct_req.a.we    = write;
    direct_req.a.addr  = ADDR_W'(addr);
    direct_req.a.wdata = write ? (wdata & mask) : '0;
    direct_req.a.bwe   = write ? mask : '0;
    direct_valid       = 1'b1;
    do @(posedge clk); while (!(fn_req.a.req && fn_rsp.gnt_a));
    direct_valid = 1'b0;
    repeat (latency) @(posedge clk);
    rdata = fn_rsp.rdata_a & mask;
  endtask

  // Random traffic, only while running and not asked to quiesce
  always @(negedge clk) begin
    tb_fn_req_t next;
    next = '0;
    if (rst_n && repair_ready && state == RUNNING && !quiesce_req && client_traffic[gidx] &&
        $urandom_range(1)) begin
      case (collar.port_type)
        PORT_CAM: next = cam_request();
        PORT_SP: next.a = random_port($urandom_range(1));
        PORT_ROM: begin
          next.a = random_port($urandom_range(3) == 0);
          if ($urandom_range(3) == 0) next.b = random_port($urandom_range(1));
        end
        PORT_2P: begin
          if ($urandom_range(1)) next.a = random_port(1'b0);
          if ($urandom_range(1)) next.b = random_port(1'b1);
        end
        default: begin
          next.a = random_port($urandom_range(1));
          if ($urandom_range(1)) begin
            next.b = random_port($urandom_range(1));
            if (next.b.addr == next.a.addr) next.b.addr = ADDR_W'((int'(next.a.addr) + 1) % depth);
          end
        end
      endcase
    end
    if (rst_n && repair_ready && collar.port_type == PORT_CAM && client_cam_press[gidx]) next = cam_request();
    if (rst_n && own_mode != OWN_OFF) next = own_request();
    if (direct_valid) next = direct_req;
    fn_req = next;
  end

endmodule
