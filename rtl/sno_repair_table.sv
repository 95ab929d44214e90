// ============================================================================
// sno_repair_table.sv : repair table of every collar
// ============================================================================

module sno_repair_table #(
    parameter sno_pkg::sno_cfg_t CFG = sno_pkg::SNO_CFG_DEFAULT,
    localparam int unsigned NUM_COLLARS = int'(CFG.num_ctrl) * int'(CFG.collars_per_ctrl),
    localparam int unsigned TABLE_AW = (NUM_COLLARS > 1) ? sno_pkg::clog2(NUM_COLLARS) : 1
) (
    input logic clk_i,
    input logic rst_n_i,

    // Scheduler read, always served, data the next cycle
    input  logic                                sched_re_i,
    input  logic                 [TABLE_AW-1:0] sched_raddr_i,
    output sno_pkg::sno_repair_t                sched_rdata_o,

    // Register read, served when the scheduler does not read
    input  logic                                regs_req_i,
    input  logic                 [TABLE_AW-1:0] regs_raddr_i,
    output logic                                regs_gnt_o,
    output logic                                regs_rvalid_o,
    output sno_pkg::sno_repair_t                regs_rdata_o,

    // Fuse unit read, served last. The defaults leave it idle in a build
    // without a fuse unit.
    input  logic                                fuse_req_i = 1'b0,
    input  logic                 [TABLE_AW-1:0] fuse_raddr_i = '0,
    output logic                                fuse_gnt_o,
    output logic                                fuse_rvalid_o,
    output sno_pkg::sno_repair_t                fuse_rdata_o,

    // Scheduler write
    input logic                                we_i,
    input logic                 [TABLE_AW-1:0] waddr_i,
    input sno_pkg::sno_repair_t                wdata_i,

    // Fuse unit write, only before the repair is ready
    input logic                                fuse_we_i = 1'b0,
    input logic                 [TABLE_AW-1:0] fuse_waddr_i = '0,
    input sno_pkg::sno_repair_t                fuse_wdata_i = '0,

    // Applied flags to set, one per collar
    input logic [NUM_COLLARS-1:0] applied_set_i
);

  import sno_pkg::*;

  // ==========================================================================
  // Storage
  // ==========================================================================

  // A ROM or CAM collar has no spares, so its entry keeps every spare FREE
  // and status NONE. A result write to it is dropped here, and only the applied
  // flag can change.
  localparam logic [(1 << TABLE_AW)-1:0] NO_REPAIR_MASK = (1 << TABLE_AW)'(norepair_collars(CFG));

  // The RAM holds no reset, so an entry reads as all spares FREE until its
  // first write after reset. The applied flags live in flops beside it, so
  // that a result can set one without a read-modify-write of the RAM.
  logic        [(1 << TABLE_AW)-1:0] written_q;
  logic        [(1 << TABLE_AW)-1:0] applied_q;
  logic        [(1 << TABLE_AW)-1:0] applied_next;
  logic        [(1 << TABLE_AW)-1:0] applied_set;
  logic                              read_applied_q;
  logic                              re;
  logic        [       TABLE_AW-1:0] raddr;
  logic        [       REPAIR_W-1:0] ram_rdata;
  logic                              read_written_q;
  logic                              bypass_q;
  sno_repair_t                       bypass_data_q;
  logic                              regs_rvalid_q;
  logic                              fuse_rvalid_q;
  sno_repair_t                       rdata;
  logic        [       TABLE_AW-1:0] read_index;
  logic                              write_request;
  logic                              we;
  logic        [       TABLE_AW-1:0] waddr;
  sno_repair_t                       wdata;

  always_comb begin
    re    = sched_re_i || regs_req_i || fuse_req_i;
    raddr = fuse_raddr_i;
    if (sched_re_i) raddr = sched_raddr_i;
    else if (regs_req_i) raddr = regs_raddr_i;
  end

  // Indexes past the last collar write nothing and read entry 0, which the
  // written flag then hides, so the RAM is never addressed past its depth.
  // The index registers can hold any value up to the first clock edge of
  // reset.
  assign read_index    = (32'(raddr) < NUM_COLLARS) ? raddr : '0;

  assign waddr         = fuse_we_i ? fuse_waddr_i : waddr_i;
  assign wdata         = fuse_we_i ? fuse_wdata_i : wdata_i;
  assign write_request = (we_i && !NO_REPAIR_MASK[waddr_i]) || fuse_we_i;
  assign we            = write_request && (32'(waddr) < NUM_COLLARS);

  sno_ram_1r1w #(
      .DEPTH(NUM_COLLARS),
      .WIDTH(REPAIR_W)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (re),
      .raddr_i(read_index),
      .rdata_o(ram_rdata)
  );

  // ==========================================================================
  // Applied flags
  // ==========================================================================

  always_comb begin
    applied_set  = (1 << TABLE_AW)'(applied_set_i);
    applied_next = applied_q | applied_set;
    if (we) applied_next[waddr] = wdata.applied || applied_set[waddr];
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      applied_q <= '0;
    end else begin
      applied_q <= applied_next;
    end
  end

  // ==========================================================================
  // Read control
  // ==========================================================================

  // The RAM returns the old word for a read of the word written in the same
  // cycle, so that case takes the write data instead.
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      written_q      <= '0;
      read_applied_q <= 1'b0;
      read_written_q <= 1'b0;
      bypass_q       <= 1'b0;
      bypass_data_q  <= '0;
      regs_rvalid_q  <= 1'b0;
      fuse_rvalid_q  <= 1'b0;
    end else begin
      if (we) written_q[waddr] <= 1'b1;
      if (re) begin
        read_applied_q <= applied_next[raddr];
        read_written_q <= written_q[raddr];
        bypass_q       <= we && (waddr == raddr);
        bypass_data_q  <= wdata;
      end
      regs_rvalid_q <= regs_gnt_o;
      fuse_rvalid_q <= fuse_gnt_o;
    end
  end

  always_comb begin
    if (bypass_q) rdata = bypass_data_q;
    else if (read_written_q) rdata = sno_repair_t'(ram_rdata);
    else rdata = '0;
    rdata.applied = read_applied_q;
  end

  assign sched_rdata_o = rdata;
  assign regs_rdata_o  = rdata;
  assign regs_gnt_o    = regs_req_i && !sched_re_i;
  assign regs_rvalid_o = regs_rvalid_q;
  assign fuse_rdata_o  = rdata;
  assign fuse_gnt_o    = fuse_req_i && !sched_re_i && !regs_req_i;
  assign fuse_rvalid_o = fuse_rvalid_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_raddr_range :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) re |-> (int'(raddr) < NUM_COLLARS))
  else $error("repair table read of entry %0d", raddr);

  a_waddr_range :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      write_request |-> (int'(waddr) < NUM_COLLARS))
  else $error("repair table write of entry %0d", waddr);

  a_applied_falls_by_write :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      !we |-> ((applied_q & ~applied_next) == '0))
  else $error("repair table applied flag cleared without a write");

  a_norepair_entry_kept :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) we |-> !NO_REPAIR_MASK[waddr])
  else $error("repair table entry of collar %0d written, which has no repair", $sampled(waddr));

  // Every read of a ROM or CAM entry shows spares FREE and status NONE
  logic read_norepair_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) read_norepair_q <= 1'b0;
    else read_norepair_q <= re && NO_REPAIR_MASK[raddr];
  end

  a_norepair_entry_empty :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      read_norepair_q |-> (rdata.rows == '0) && (rdata.cols == '0) && (rdata.status == BIRA_NONE))
  else $error("repair table entry of a collar without repair reads %h", rdata);

  a_one_writer :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) !(we_i && fuse_we_i))
  else $error("scheduler and fuse unit write the repair table in one cycle");
`endif

endmodule
