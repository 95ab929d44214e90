// ============================================================================
// tb_bira_pkg.sv : fail maps, exhaustive allocator and result check
// ============================================================================

package tb_bira_pkg;

  import sno_pkg::*;

  typedef struct {
    int row;
    int io;
  } cell_t;

  typedef struct {
    int row;
    int first;
    int last;
    int count;
  } record_t;

  typedef enum int {
    MAP_SPARSE   = 0,
    MAP_ROWS     = 1,
    MAP_COLUMNS  = 2,
    MAP_CLUSTER  = 3,
    MAP_BOUNDARY = 4,
    MAP_APPLIED  = 5,
    MAP_KINDS    = 6
  } map_kind_e;

  localparam int ROW_SPAN = 48;

  function automatic sno_cfg_t bira_cfg(int unsigned rows, int unsigned cols, int unsigned list);
    sno_cfg_t cfg;
    cfg            = SNO_CFG_DEFAULT;
    cfg.spare_rows = 3'(rows);
    cfg.spare_cols = 2'(cols);
    cfg.fail_list  = 5'(list);
    return cfg;
  endfunction

  function automatic bit holds(const ref int values[$], input int value);
    foreach (values[i]) if (values[i] == value) return 1'b1;
    return 1'b0;
  endfunction

  // ==========================================================================
  // Random source
  // ==========================================================================

  // A private xorshift keeps the maps the same in every simulator.
  class bira_random;
    int unsigned state;

    function new(int unsigned seed);
      state = (seed == 0) ? 32'h1234_5678 : seed;
      repeat (4) void'(next());
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    function int range(int low, int high);
      if (high <= low) return low;
      return low + int'(next() % 32'(high - low + 1));
    endfunction

    function bit chance(int percent);
      return range(0, 99) < percent;
    endfunction
  endclass

  // ==========================================================================
  // Fail map
  // ==========================================================================

  class bira_map;
    string       name;
    int          spare_rows;
    int          spare_cols;
    int          width;
    sno_repair_t entry;
    cell_t       cells      [$];
    record_t     records    [$];
    bit          seen[int];

    function new(string name, int spare_rows, int spare_cols, int width);
      this.name       = name;
      this.spare_rows = spare_rows;
      this.spare_cols = spare_cols;
      this.width      = width;
      this.entry      = '0;
    endfunction

    function void add(int row, int io);
      int key;
      key = row * 256 + io;
      if (seen.exists(key)) return;
      seen[key] = 1'b1;
      cells.push_back('{row: row, io: io});
    endfunction

    function void add_record(int row, int first, int last, int count);
      records.push_back('{row: row, first: first, last: last, count: count});
    endfunction

    // A row's failing IOs are split into reads of one or more bits, some read
    // more than once, as repeated March reads do.
    function void make_records(bira_random random, int order);
      int      rows[$];
      record_t pool[$];
      foreach (cells[i]) if (!holds(rows, cells[i].row)) rows.push_back(cells[i].row);
      foreach (rows[r]) begin
        int ios  [$];
        int chunk[$];
        foreach (cells[i]) if (cells[i].row == rows[r]) ios.push_back(cells[i].io);
        ios.sort();
        for (int i = ios.size() - 1; i > 0; i--) begin
          int j;
          int swap;
          j = random.range(0, i);
          if (random.chance(70)) continue;
          swap   = ios[i];
          ios[i] = ios[j];
          ios[j] = swap;
        end
        while (ios.size() > 0) begin
          int take;
          int low;
          int high;
          take = random.chance(50) ? ios.size() : random.range(1, ios.size());
          chunk.delete();
          repeat (take) chunk.push_back(ios.pop_front());
          chunk.sort();
          low  = chunk[0];
          high = chunk[chunk.size()-1];
          repeat (random.chance(
              30
          ) ? random.range(
              2, 3
          ) : 1) begin
            pool.push_back('{row: rows[r], first: low, last: high, count: chunk.size()});
          end
        end
      end
      for (int i = pool.size() - 1; i > 0; i--) begin
        int      j;
        record_t swap;
        j       = random.range(0, i);
        swap    = pool[i];
        pool[i] = pool[j];
        pool[j] = swap;
      end
      // Grouped orders put fails of one row or one IO back to back.
      if (order == 1) pool.sort(x) with (x.row);
      if (order == 2) pool.sort(x) with (x.first);
      records = pool;
    endfunction

    // Fails the analysis must cover: USED spares not yet applied hide theirs.
    function void open_cells(ref cell_t open[$]);
      open.delete();
      foreach (cells[i]) begin
        bit hidden;
        hidden = 1'b0;
        if (!entry.applied) begin
          for (int k = 0; k < spare_rows; k++) begin
            if (entry.rows[k].state == SPARE_USED && int'(entry.rows[k].row) == cells[i].row)
              hidden = 1'b1;
          end
          for (int k = 0; k < spare_cols; k++) begin
            if (entry.cols[k].state == SPARE_USED && int'(entry.cols[k].io) == cells[i].io)
              hidden = 1'b1;
          end
        end
        if (!hidden) open.push_back(cells[i]);
      end
    endfunction

    function int free_rows();
      int count;
      count = 0;
      for (int k = 0; k < spare_rows; k++) count += int'(entry.rows[k].state == SPARE_FREE);
      return count;
    endfunction

    function int free_cols();
      int count;
      count = 0;
      for (int k = 0; k < spare_cols; k++) count += int'(entry.cols[k].state == SPARE_FREE);
      return count;
    endfunction
  endclass

  // ==========================================================================
  // Exhaustive allocator
  // ==========================================================================

  // Every fail is covered by its row or its IO, so branching on both for the
  // first open fail visits every assignment that can matter.
  class bira_allocator;
    int pick_rows[$];
    int pick_cols[$];

    function bit branch(const ref cell_t cells[$], input int rows_left, input int cols_left);
      int open;
      open = -1;
      foreach (cells[i]) begin
        if (!holds(pick_rows, cells[i].row) && !holds(pick_cols, cells[i].io)) begin
          open = i;
          break;
        end
      end
      if (open < 0) return 1'b1;
      if (rows_left > 0) begin
        pick_rows.push_back(cells[open].row);
        if (branch(cells, rows_left - 1, cols_left)) return 1'b1;
        void'(pick_rows.pop_back());
      end
      if (cols_left > 0) begin
        pick_cols.push_back(cells[open].io);
        if (branch(cells, rows_left, cols_left - 1)) return 1'b1;
        void'(pick_cols.pop_back());
      end
      return 1'b0;
    endfunction

    function bit fits(const ref cell_t cells[$], input int rows_left, input int cols_left);
      pick_rows.delete();
      pick_cols.delete();
      return branch(cells, rows_left, cols_left);
    endfunction

    // Second opinion: every set of at most cols_left failing IOs, with the
    // rows left open then forced.
    function bit by_columns(const ref cell_t cells[$], input int rows_left, input int cols_left);
      int ios[$];
      foreach (cells[i]) if (!holds(ios, cells[i].io)) ios.push_back(cells[i].io);
      for (int a = -1; a < ios.size(); a++) begin
        for (int b = a; b < ios.size(); b++) begin
          int chosen[$];
          int rows  [$];
          if (a >= 0 && cols_left < 1) continue;
          if (b > a && cols_left < ((a >= 0) ? 2 : 1)) continue;
          if (a >= 0) chosen.push_back(ios[a]);
          if (b > a) chosen.push_back(ios[b]);
          foreach (cells[i]) begin
            if (!holds(chosen, cells[i].io) && !holds(rows, cells[i].row))
              rows.push_back(cells[i].row);
          end
          if (rows.size() <= rows_left) return 1'b1;
        end
      end
      return 1'b0;
    endfunction
  endclass

  // ==========================================================================
  // Map generator
  // ==========================================================================

  class bira_generator;
    bira_random random;
    int         spare_rows;
    int         spare_cols;

    function new(int unsigned seed, int spare_rows, int spare_cols);
      random          = new(seed);
      this.spare_rows = spare_rows;
      this.spare_cols = spare_cols;
    endfunction

    function void random_entry(bira_map map, int base, bit force_used);
      map.entry.applied = random.chance(50);
      for (int k = 0; k < spare_rows; k++) begin
        int pick;
        pick = random.range(0, 99);
        if (force_used ? pick < 60 : pick < 15) begin
          map.entry.rows[k].state = SPARE_USED;
          map.entry.rows[k].row   = ROW_W'(base + random.range(0, ROW_SPAN - 1));
        end else if (pick >= 88) begin
          map.entry.rows[k].state = SPARE_BAD;
          map.entry.rows[k].row   = ROW_W'(base + random.range(0, ROW_SPAN - 1));
        end
      end
      for (int k = 0; k < spare_cols; k++) begin
        int pick;
        pick = random.range(0, 99);
        if (force_used ? pick < 60 : pick < 15) begin
          map.entry.cols[k].state = SPARE_USED;
          map.entry.cols[k].io    = BIT_W'(random.range(0, map.width - 1));
        end else if (pick >= 88) begin
          map.entry.cols[k].state = SPARE_BAD;
          map.entry.cols[k].io    = BIT_W'(random.range(0, map.width - 1));
        end
      end
    endfunction

    function bira_map make(int index);
      bira_map   map;
      map_kind_e kind;
      int        base;
      int        width;
      int        rows_free;
      int        cols_free;
      width = random.chance(50) ? random.range(8, 24) : random.range(25, int'(MAX_WIDTH));
      base  = random.range(0, (1 << ROW_W) - ROW_SPAN - 1);
      kind  = map_kind_e'(index % int'(MAP_KINDS));
      map   = new($sformatf("map %0d (%s)", index, kind.name()), spare_rows, spare_cols, width);
      if (kind == MAP_APPLIED) random_entry(map, base, 1'b1);
      else if (random.chance(25)) random_entry(map, base, 1'b0);
      rows_free = map.free_rows();
      cols_free = map.free_cols();

      unique case (kind)
        MAP_SPARSE: begin
          repeat (random.range(0, 2 * spare_rows * spare_cols + 3)) begin
              map.add(base + random.range(0, ROW_SPAN - 1), random.range(0, width - 1));
              end
        end
        MAP_ROWS: begin
          repeat (random.range(
              1, spare_rows + 1
          )) begin
            int row;
            row = base + random.range(0, ROW_SPAN - 1);
            repeat (random.range(2, width)) map.add(row, random.range(0, width - 1));
          end
          repeat (random.range(
              0, 2
          ))
          map.add(base + random.range(0, ROW_SPAN - 1), random.range(0, width - 1));
        end
        MAP_COLUMNS: begin
          repeat (random.range(
              1, spare_cols + 1
          )) begin
            int io;
            io = random.range(0, width - 1);
            repeat (random.range(
                2, spare_rows + 8
            ))
            map.add(base + random.range(0, ROW_SPAN - 1), io);
          end
          repeat (random.range(
              0, 2
          ))
          map.add(base + random.range(0, ROW_SPAN - 1), random.range(0, width - 1));
        end
        MAP_CLUSTER: begin
          int row0;
          int io0;
          row0 = base + random.range(0, ROW_SPAN - 4);
          io0  = random.range(0, width - 4);
          repeat (random.range(1, 10)) map.add(row0 + random.range(0, 3), io0 + random.range(0, 3));
        end
        MAP_BOUNDARY: begin
          // Fill lines up to the spares left, then maybe one fail more.
          repeat (random.range(
              0, rows_free
          )) begin
            int row;
            row = base + random.range(0, ROW_SPAN - 1);
            repeat (random.range(1, cols_free + 2)) map.add(row, random.range(0, width - 1));
          end
          repeat (random.range(
              0, cols_free
          )) begin
            int io;
            io = random.range(0, width - 1);
            repeat (random.range(
                1, rows_free + 2
            ))
            map.add(base + random.range(0, ROW_SPAN - 1), io);
          end
          if (random.chance(50))
            map.add(base + random.range(0, ROW_SPAN - 1), random.range(0, width - 1));
        end
        default: begin
          // Fails inside USED spares, read through them when applied
          for (int k = 0; k < spare_rows; k++) begin
            if (map.entry.rows[k].state == SPARE_USED && random.chance(70)) begin
              repeat (random.range(1, 3))
                  map.add(int'(map.entry.rows[k].row), random.range(0, width - 1));
            end
          end
          for (int k = 0; k < spare_cols; k++) begin
            if (map.entry.cols[k].state == SPARE_USED && random.chance(70)) begin
              repeat (random.range(1, spare_rows + 2))
                  map.add(base + random.range(0, ROW_SPAN - 1), int'(map.entry.cols[k].io));
            end
          end
          repeat (random.range(
              0, 3
          ))
          map.add(base + random.range(0, ROW_SPAN - 1), random.range(0, width - 1));
        end
      endcase
      map.make_records(random, random.range(0, 2));
      return map;
    endfunction
  endclass

  // ==========================================================================
  // Result check
  // ==========================================================================

  // Returns the number of errors found in a result, independent of the model.
  function automatic int check_result(bira_map map, sno_bira_e status, sno_repair_t repair,
                                      bit new_alloc, bit repairable, int list_size);
    int    errors;
    int    used_new;
    cell_t open[$];
    errors = 0;
    if (repair.status != status) begin
      $error("%s: table status %s differs from status %s", map.name, repair.status.name(),
             status.name());
      errors++;
    end
    if (status == BIRA_REPAIRABLE && !repairable) begin
      $error("%s: REPAIRABLE, but no assignment of the spares covers the map", map.name);
      errors++;
    end
    // A list as long as the bound never overflows.
    if (status == BIRA_OVERFLOWED && list_size >= 2 * map.free_rows() * map.free_cols()) begin
      $error("%s: OVERFLOWED with a list of %0d and spares %0d/%0d left", map.name, list_size,
             map.free_rows(), map.free_cols());
      errors++;
    end
    if (status != BIRA_REPAIRABLE) begin
      if (repair.rows != map.entry.rows || repair.cols != map.entry.cols ||
          repair.applied != map.entry.applied || new_alloc) begin
        $error("%s: %s result changed the spares", map.name, status.name());
        errors++;
      end
      return errors;
    end

    // Spare states
    used_new = 0;
    for (int k = 0; k < int'(MAX_SPARE_ROWS); k++) begin
      sno_spare_row_t was;
      sno_spare_row_t now;
      bit             replaced;
      was = map.entry.rows[k];
      now = repair.rows[k];
      replaced = 1'b0;
      for (int m = 0; m < map.spare_rows; m++) begin
        if (map.entry.rows[m].state == SPARE_FREE && repair.rows[m].state == SPARE_USED &&
            repair.rows[m].row == was.row)
          replaced = 1'b1;
      end
      if (k >= map.spare_rows || was.state == SPARE_BAD) begin
        if (now != was) begin
          $error("%s: spare row %0d changed but is absent or BAD", map.name, k);
          errors++;
        end
      end else if (was.state == SPARE_FREE) begin
        if (now.state == SPARE_USED) used_new++;
        else if (now.state != SPARE_FREE) begin
          $error("%s: FREE spare row %0d became %s", map.name, k, now.state.name());
          errors++;
        end
      end else if (now.row != was.row ||
                   now.state != ((map.entry.applied && replaced) ? SPARE_BAD : SPARE_USED)) begin
        $error("%s: USED spare row %0d at %0d became %s at %0d (applied %0b, replaced %0b)",
               map.name, k, was.row, now.state.name(), now.row, map.entry.applied, replaced);
        errors++;
      end
    end
    for (int k = 0; k < int'(MAX_SPARE_COLS); k++) begin
      sno_spare_col_t was;
      sno_spare_col_t now;
      bit             replaced;
      was = map.entry.cols[k];
      now = repair.cols[k];
      replaced = 1'b0;
      for (int m = 0; m < map.spare_cols; m++) begin
        if (map.entry.cols[m].state == SPARE_FREE && repair.cols[m].state == SPARE_USED &&
            repair.cols[m].io == was.io)
          replaced = 1'b1;
      end
      if (k >= map.spare_cols || was.state == SPARE_BAD) begin
        if (now != was) begin
          $error("%s: spare column %0d changed but is absent or BAD", map.name, k);
          errors++;
        end
      end else if (was.state == SPARE_FREE) begin
        if (now.state == SPARE_USED) used_new++;
        else if (now.state != SPARE_FREE) begin
          $error("%s: FREE spare column %0d became %s", map.name, k, now.state.name());
          errors++;
        end
      end else if (now.io != was.io ||
                   now.state != ((map.entry.applied && replaced) ? SPARE_BAD : SPARE_USED)) begin
        $error("%s: USED spare column %0d at IO %0d became %s at IO %0d", map.name, k, was.io,
               now.state.name(), now.io);
        errors++;
      end
    end
    if (new_alloc != (used_new > 0) || repair.applied != (map.entry.applied && used_new == 0)) begin
      $error("%s: new_alloc %0b and applied %0b do not match %0d new spares", map.name, new_alloc,
             repair.applied, used_new);
      errors++;
    end

    // Coverage by new spares and by USED spares that are not applied
    map.open_cells(open);
    foreach (open[i]) begin
      bit covered;
      covered = 1'b0;
      for (int k = 0; k < map.spare_rows; k++) begin
        if (repair.rows[k].state == SPARE_USED && int'(repair.rows[k].row) == open[i].row &&
            (map.entry.rows[k].state == SPARE_FREE || !map.entry.applied))
          covered = 1'b1;
      end
      for (int k = 0; k < map.spare_cols; k++) begin
        if (repair.cols[k].state == SPARE_USED && int'(repair.cols[k].io) == open[i].io &&
            (map.entry.cols[k].state == SPARE_FREE || !map.entry.applied))
          covered = 1'b1;
      end
      if (!covered) begin
        $error("%s: REPAIRABLE, but fail (%0d, IO %0d) is not covered", map.name, open[i].row,
               open[i].io);
        errors++;
      end
    end
    return errors;
  endfunction

endpackage
