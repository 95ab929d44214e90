// ============================================================================
// tb_cam_model_check.sv : self-check of the CAM core model
// ============================================================================

module tb_cam_model_check;
  import sno_pkg::*;
  import tb_cam_pkg::*;

  int unsigned errors;

  function automatic void check(bit condition, string message);
    if (condition) return;
    errors++;
    if (errors <= 40) $display("FAIL: %s", message);
  endfunction

  function automatic string padded(string text, int unsigned width);
    while (text.len() < int'(width)) text = {text, " "};
    return text;
  endfunction

  // ==========================================================================
  // Fault-free model
  // ==========================================================================

  // Writes and searches by hand, before CAM-ML is trusted
  task automatic port_check();
    cam_model     cam;
    sno_cam_rsp_t rsp;
    cam_word_t    word;
    bit           valid;
    cam = new(16, 8);
    for (int e = 0; e < 16; e++) cam.write(e, cam_word_t'(e), 1'b1);
    cam.write(9, cam_word_t'(3), 1'b1);
    cam.write(5, cam_word_t'(5), 1'b0);
    cam.write(16, '1, 1'b1);

    rsp = cam.search(cam_word_t'(3));
    check(rsp.match == 128'h208 && rsp.addr == 3 && rsp.hit && rsp.multi,
          $sformatf("two-entry search: match %h addr %0d hit %b multi %b", rsp.match, rsp.addr,
                    rsp.hit, rsp.multi));
    rsp = cam.search(cam_word_t'(14));
    check(rsp.match == 128'h4000 && rsp.addr == 14 && rsp.hit && !rsp.multi,
          $sformatf("one-entry search: match %h addr %0d", rsp.match, rsp.addr));
    rsp = cam.search(cam_word_t'(5));
    check(rsp == '0, $sformatf("search of an invalid entry's word: %p", rsp));
    rsp = cam.search(cam_word_t'(14) | cam_word_t'(1) << 8);
    check(rsp.match == 128'h4000, "key bits above the width must not take part");
    cam.peek(5, word, valid);
    check(word == 5 && !valid, $sformatf("peek of entry 5: %h valid %b", word, valid));
    cam.peek(15, word, valid);
    check(word == 15 && valid, $sformatf("peek of entry 15: %h valid %b", word, valid));
  endtask

  // CAM-ML on a good CAM: the cost of the algorithm, no failing search, and
  // every entry invalid at the end
  task automatic clean_check(int unsigned entries, int unsigned width);
    cam_model    cam;
    cam_op_t     ops     [$];
    cam_record_t records [$];
    cam_word_t   word;
    bit          valid;
    int unsigned searches;
    int unsigned left_valid;
    cam = new(entries, width);
    cam.randomize_contents();
    cam_ml_ops(entries, width, ops);
    searches = 0;
    foreach (ops[i]) searches += ops[i].search;
    check(ops.size() == cam_ml_cost(entries, width),
          $sformatf("%0dx%0d: CAM-ML has %0d operations, expected %0d", entries, width, ops.size(),
                    cam_ml_cost(entries, width)));
    check(searches == 10 * entries + 4 * width + 4,
          $sformatf("%0dx%0d: %0d searches", entries, width, searches));
    cam_ml_run(cam, records);
    check(records.size() == 0,
          $sformatf("%0dx%0d: good CAM fails %0d searches, first element %0d index %0d", entries,
                    width, records.size(), records.size() ? records[0].op.element : 0,
                    records.size() ? records[0].op.addr : 0));
    left_valid = 0;
    for (int e = 0; e < int'(entries); e++) begin
      cam.peek(e, word, valid);
      left_valid += valid;
    end
    check(left_valid == 0, $sformatf("%0dx%0d: %0d entries valid after CAM-ML", entries, width,
                                     left_valid));
    $display("INFO: %0dx%0d: %0d operations, %0d searches, no failing search, all entries invalid",
             entries, width, ops.size(), searches);
  endtask

  // ==========================================================================
  // Fault classes
  // ==========================================================================

  // Each class on one geometry: every fault must fail a search, and an
  // entry fault must be named by a record
  task automatic class_check(int unsigned entries, int unsigned width, int unsigned per_class);
    cam_model    cam;
    cam_fault    fault;
    cam_record_t records [$];
    int unsigned failed  [CAM_KINDS];
    int unsigned named   [CAM_KINDS];
    int unsigned count;
    bit          credited;

    $display("INFO: %0dx%0d, %0d faults of each class", entries, width, per_class);
    $display("INFO:   class              failed  credited");
    for (int kind = 0; kind < int'(CAM_KINDS); kind++) begin
      failed[kind] = 0;
      named[kind]  = 0;
      for (int i = 0; i < int'(per_class); i++) begin
        cam   = new(entries, width);
        fault = cam_fault::draw(entries, width, cam_fault_kind_e'(kind));
        cam.randomize_contents();
        cam.add_fault(fault);
        cam_ml_run(cam, records);
        credited = fault.shared() && records.size() != 0;
        foreach (records[r]) credited |= cam_names(fault, records[r], entries);
        failed[kind] += records.size() != 0;
        named[kind]  += credited;
        check(credited, $sformatf("%0dx%0d: %s not credited, %0d failing searches", entries, width,
                                  fault.describe(), records.size()));
      end
      $display("INFO:   %s %6d %9d", padded(cam_kind_name(cam_fault_kind_e'(kind)), 17),
               failed[kind], named[kind]);
    end
  endtask

  // The alternating words catch the AND bridges of a complement line and the
  // next true line, which the solid words cannot sensitize. In the split
  // layout at an odd width, W holds the same value in its first and last
  // bits, so the AND bridge of true w-1 and complement 0 escapes. That order
  // is not the macro's, and the escape is expected.
  task automatic bridge_check(int unsigned entries, int unsigned width);
    cam_model    cam;
    cam_fault    fault;
    cam_record_t records [$];
    int unsigned solid_missed;
    int unsigned solid_other;
    int unsigned full_missed;
    int unsigned split_missed;
    int unsigned split_expected;

    solid_missed = 0;
    solid_other  = 0;
    full_missed  = 0;
    split_missed = 0;
    split_expected = 0;
    for (int kind = CAM_SL_AND; kind <= CAM_SL_OR; kind++) begin
      for (int line = 0; line < 2 * int'(width) - 1; line++) begin
        fault = new(cam_fault_kind_e'(kind), 0, line, line + 1, width, CAM_INTERLEAVED);
        cam   = new(entries, width);
        cam.add_fault(fault);
        cam_ml_run(cam, records, 1'b1);
        if (records.size() == 0) begin
          if (kind == CAM_SL_AND && line % 2 == 1) solid_missed++;
          else solid_other++;
        end
        cam = new(entries, width);
        cam.add_fault(fault);
        cam_ml_run(cam, records);
        full_missed += records.size() == 0;

        fault = new(cam_fault_kind_e'(kind), 0, line, line + 1, width, CAM_SPLIT);
        cam   = new(entries, width);
        cam.add_fault(fault);
        cam_ml_run(cam, records);
        if (records.size() == 0) begin
          if (kind == CAM_SL_AND && line == int'(width) - 1 && width % 2 == 1) split_expected++;
          else split_missed++;
        end
      end
    end
    $display("INFO: %0dx%0d solid words only: %0d of %0d complement-to-true AND bridges escape, %0d other bridges escape",
             entries, width, solid_missed, width - 1, solid_other);
    $display("INFO: %0dx%0d full CAM-ML: %0d interleaved and %0d split-layout bridges escape",
             entries, width, full_missed, split_missed + split_expected);
    check(solid_missed == width - 1 && solid_other == 0,
          $sformatf("%0dx%0d: solid words alone miss %0d of %0d complement-to-true AND bridges and %0d others",
                    entries, width, solid_missed, width - 1, solid_other));
    check(full_missed == 0 && split_missed == 0 && split_expected == width % 2,
          $sformatf("%0dx%0d: CAM-ML misses %0d interleaved and %0d split bridges, %0d of them at the layout's ends",
                    entries, width, full_missed, split_missed + split_expected, split_expected));
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    errors = 0;
    port_check();
    clean_check(16, 8);
    clean_check(17, 8);
    clean_check(48, 9);
    clean_check(128, 144);
    bridge_check(16, 8);
    bridge_check(17, 8);
    bridge_check(48, 9);
    class_check(16, 8, 40);
    class_check(17, 8, 20);
    class_check(48, 9, 20);
    class_check(128, 144, 3);
    if (errors == 0) $display("PASS: CAM core model and CAM-ML fault classes");
    else begin
      $display("FAIL: CAM core model check with %0d errors", errors);
      $error("CAM core model check failed");
    end
    $finish;
  end

endmodule
