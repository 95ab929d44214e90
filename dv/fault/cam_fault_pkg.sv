// ============================================================================
// cam_fault_pkg.sv : CAM macros, issue checks and register access
// ============================================================================

package cam_fault_pkg;
  import sno_pkg::*;
  import tb_cam_pkg::*;

  `include "tb_ports.svh"
  `include "tb_reg_access.svh"

  // One CAM core and its expected CAM-ML per collar. The macro checks every
  // write and search against the list and keeps the records that the
  // controller owes for the searches it has seen.
  class cam_port;
    cam_model    model;
    cam_op_t     expected [$];
    int unsigned next;
    bit          watch;
    cam_record_t records  [$];
    int unsigned errors;
    string       first_error;
    longint      first_cycle;
    longint      last_cycle;

    function new(cam_model model);
      this.model = model;
      watch      = 1'b0;
      start(1'b0);
    endfunction

    // Arms the check for one session, with or without CAM-ML expected
    function void start(bit runs);
      expected.delete();
      if (runs) cam_ml_ops(model.entries, model.width, expected);
      next        = 0;
      watch       = 1'b1;
      errors      = 0;
      first_error = "";
      first_cycle = -1;
      last_cycle  = -1;
      records.delete();
    endfunction

    function void error(string text);
      errors++;
      if (first_error == "") first_error = text;
    endfunction

    // Searches see the content before the write of the same cycle
    function sno_cam_rsp_t operate(sno_cam_req_t req, longint cycle);
      sno_cam_rsp_t rsp;
      cam_op_t      op;
      cam_word_t    diff;
      cam_record_t  record;
      rsp = '0;
      if (req.se && req.we) error($sformatf("write and search in cycle %0d", cycle));
      if (!watch) error($sformatf("operation outside a session in cycle %0d", cycle));
      if (req.se || req.we) begin
        if (first_cycle < 0) first_cycle = cycle;
        else if (cycle != last_cycle + 1)
          error($sformatf("idle cycles before operation %0d (cycle %0d)", next, cycle));
        last_cycle = cycle;
      end
      if (req.se) begin
        rsp = model.search(cam_word_t'(req.key));
        if (next < expected.size()) begin
          op = expected[next];
          if (!op.search || cam_word_t'(req.key) != op.word)
            error($sformatf("operation %0d: search of %h, expected %s", next, req.key,
                            op_text(op)));
          diff = cam_rsp_word(rsp, model.entries) ^ cam_expect_word(op, model.entries);
          if (diff != '0) begin
            record.op   = op;
            record.diff = cam_diff(diff);
            records.push_back(record);
          end
        end else error($sformatf("search of %h after the last operation", req.key));
        next++;
      end
      if (req.we) begin
        if (next < expected.size()) begin
          op = expected[next];
          if (op.search || int'(req.entry) != int'(op.addr) || cam_word_t'(req.word) != op.word ||
              req.valid != op.valid)
            error($sformatf("operation %0d: write of %h valid %b to entry %0d, expected %s", next,
                            req.word, req.valid, req.entry, op_text(op)));
        end else error($sformatf("write of entry %0d after the last operation", req.entry));
        model.write(int'(req.entry), cam_word_t'(req.word), req.valid);
        next++;
      end
      return rsp;
    endfunction

    function string op_text(cam_op_t op);
      if (op.search) return $sformatf("search of %h (M%0d)", op.word, op.element + 1);
      return $sformatf("write of %h valid %b to entry %0d (M%0d)", op.word, op.valid, op.addr,
                       op.element + 1);
    endfunction
  endclass

  cam_port ports[MAX_COLLARS];

endpackage
