// ============================================================================
// tb_client.sv : functional client of one collar
// ============================================================================

module tb_client
  import sno_pkg::*;
  import sno_tb_pkg::*;
#(
    parameter sno_cfg_t    CFG  = SNO_CFG_DEFAULT,
    parameter int unsigned GIDX = 0
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         repair_ready,
    input  logic         owned,
    output sno_fn_req_t  fn_req,
    input  sno_fn_rsp_t  fn_rsp,
    input  sno_mem_rsp_t mem_rsp,
    input  logic         quiesce_req,
    output logic         quiesce_ack
);

  localparam sno_collar_cfg_t COLLAR = CFG.collar[GIDX];
  localparam int unsigned LATENCY = int'(COLLAR.latency);
  localparam int unsigned WIDTH = int'(COLLAR.width);
  localparam int unsigned DEPTH = int'(COLLAR.depth);
  localparam int unsigned LOCAL = GIDX % int'(CFG.collars_per_ctrl);
  localparam int unsigned CTRL = GIDX / int'(CFG.collars_per_ctrl);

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
  bit          read_due_a [4];
  bit          read_due_b [4];
  word_t       mask;
  bit          direct_valid;
  sno_fn_req_t direct_req;

  initial begin
    fn_req      = '0;
    direct_valid = 1'b0;
    quiesce_ack = 1'b0;
    state       = RUNNING;
    counter     = 0;
    free_cycles = 0;
    mask        = '0;
    for (int b = 0; b < WIDTH; b++) mask[b] = 1'b1;
    foreach (read_due_a[i]) begin
      read_due_a[i] = 1'b0;
      read_due_b[i] = 1'b0;
    end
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
    port.addr  = ADDR_W'($urandom_range(DEPTH - 1));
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
      foreach (read_due_a[i]) begin
        read_due_a[i] <= 1'b0;
        read_due_b[i] <= 1'b0;
      end
    end else begin
      if (read_due_a[0] && ((fn_rsp.rdata_a ^ mem_rsp.rdata_a) & mask) != '0) begin
        tb_fail($sformatf("collar %0d.%0d: functional read data on a differs from the macro", CTRL, LOCAL));
      end
      if (read_due_b[0] && ((fn_rsp.rdata_b ^ mem_rsp.rdata_b) & mask) != '0) begin
        tb_fail($sformatf("collar %0d.%0d: functional read data on b differs from the macro", CTRL, LOCAL));
      end
      for (int i = 0; i < 3; i++) begin
        read_due_a[i] = read_due_a[i+1];
        read_due_b[i] = read_due_b[i+1];
      end
      read_due_a[3] = 1'b0;
      read_due_b[3] = 1'b0;

      // Grant rules
      if (fn_req.a.req && fn_rsp.gnt_a) begin
        client_grants[GIDX]++;
        if (!fn_req.a.we) read_due_a[LATENCY-1] = 1'b1;
      end
      if (fn_req.b.req && fn_rsp.gnt_b) begin
        client_grants[GIDX]++;
        if (!fn_req.b.we) read_due_b[LATENCY-1] = 1'b1;
      end
      if (owned && ((fn_req.a.req && fn_rsp.gnt_a) || (fn_req.b.req && fn_rsp.gnt_b))) begin
        tb_fail($sformatf("collar %0d.%0d: functional grant while owned by test", CTRL, LOCAL));
      end
      if (free_cycles > 2 && ((fn_req.a.req && !fn_rsp.gnt_a) || (fn_req.b.req && !fn_rsp.gnt_b))) begin
        tb_fail($sformatf("collar %0d.%0d: functional request refused while not owned", CTRL, LOCAL));
      end
      free_cycles <= (owned || quiesce_req || !repair_ready) ? 0 : free_cycles + 1;

      // Quiesce
      case (state)
        RUNNING: if (quiesce_req) begin
          state   <= DRAINING;
          counter <= LATENCY + 1;
        end
        DRAINING: begin
          if (counter > 0) counter <= counter - 1;
          else begin
            state   <= WAITING;
            counter <= client_ack_delay[GIDX];
          end
        end
        WAITING: begin
          if (!quiesce_req) state <= RUNNING;
          else if (client_never_ack[GIDX]) ;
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
          end else if (client_drop_ack[GIDX]) begin
            client_drop_ack[GIDX] = 1'b0;
            state       <= DROPPED;
            quiesce_ack <= 1'b0;
            counter     <= client_drop_back[GIDX];
          end
        end
        default: begin
          if (!quiesce_req) state <= RUNNING;
          else if (client_drop_back[GIDX] != 0) begin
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

  // One access on port a from a test, made whatever the repair and quiesce
  // state. Read data is taken LATENCY edges after the grant.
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
    repeat (LATENCY) @(posedge clk);
    rdata = fn_rsp.rdata_a & mask;
  endtask

  // Random traffic, only while running and not asked to quiesce
  always @(negedge clk) begin
    sno_fn_req_t next;
    next = '0;
    if (rst_n && repair_ready && state == RUNNING && !quiesce_req && client_traffic[GIDX] &&
        $urandom_range(1)) begin
      case (COLLAR.port_type)
        PORT_SP: next.a = random_port($urandom_range(1));
        PORT_2P: begin
          if ($urandom_range(1)) next.a = random_port(1'b0);
          if ($urandom_range(1)) next.b = random_port(1'b1);
        end
        default: begin
          next.a = random_port($urandom_range(1));
          if ($urandom_range(1)) begin
            next.b = random_port($urandom_range(1));
            if (next.b.addr == next.a.addr) next.b.addr = ADDR_W'((int'(next.a.addr) + 1) % DEPTH);
          end
        end
      endcase
    end
    if (direct_valid) next = direct_req;
    fn_req = next;
  end

endmodule
