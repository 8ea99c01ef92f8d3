// =============================================================================
// nyl_sched_tb_pkg.sv
// Codes, plans and reference models of the scheduler testbench
// =============================================================================

package nyl_sched_tb_pkg;

  import nyl_pkg::*;

  // ===========================================================================
  // Pipeline contract
  // ===========================================================================

  localparam int ReadToCheck = 5;
  localparam int PopToFlip = 2;
  localparam int TbLanes = 256;
  localparam int Never = -1_000_000;

  // ===========================================================================
  // Code tables
  // ===========================================================================

  class sched_code;

    string name;
    int    z;
    int    rows;
    int    cols;
    int    iteration_length;
    int    degree           [$];
    int    layer_first      [$];
    int    column           [$];
    int    shift            [$];

    function int edges();
      return column.size();
    endfunction

    function void index_layers();
      int first;
      layer_first.delete();
      first = 0;
      foreach (degree[layer]) begin
        layer_first.push_back(first);
        first += degree[layer];
      end
    endfunction

    // First entry in walk order whose column is outside the code, or -1
    function int first_bad_entry();
      foreach (column[entry]) if (column[entry] >= cols) return entry;
      return -1;
    endfunction

    // Rows that read one column more than once
    function int repeat_rows();
      int total;
      total = 0;
      foreach (degree[layer]) begin
        bit repeated;
        repeated = 1'b0;
        for (int a = 0; a < degree[layer]; a++)
        for (int b = a + 1; b < degree[layer]; b++)
        if (column[layer_first[layer]+a] == column[layer_first[layer]+b]) repeated = 1'b1;
        total += int'(repeated);
      end
      return total;
    endfunction

    // Reads the code design tool's text format
    function void load(string path);
      int    handle;
      string line;
      string word;
      int    value;
      int    shift_value;
      int    position;
      int    count;
      handle = $fopen(path, "r");
      if (handle == 0) $fatal(1, "cannot open code file %s", path);
      name = path;
      iteration_length = 0;
      degree.delete();
      column.delete();
      shift.delete();
      while ($fgets(
          line, handle
      ) != 0) begin
        if (line.len() == 0 || line.getc(0) == "#") continue;
        if ($sscanf(line, "%s", word) != 1) continue;
        if (word == "edge") count = $sscanf(line, "%s %d %d", word, value, shift_value);
        else count = $sscanf(line, "%s %d", word, value);
        if (count < 2) $fatal(1, "%s: cannot read line '%s'", path, line);
        if (word == "z") z = value;
        else if (word == "rows") rows = value;
        else if (word == "cols") cols = value;
        else if (word == "iteration_length") iteration_length = value;
        else if (word == "edge") begin
          column.push_back(value);
          shift.push_back(shift_value);
        end else if (word == "degrees") begin
          position = 8;
          while (position < line.len()) begin
            while (position < line.len() && line.getc(position) == " ") position++;
            if (position >= line.len() || line.getc(position) < "0" || line.getc(position) > "9")
              break;
            value = 0;
            while (position < line.len() && line.getc(
                position
            ) >= "0" && line.getc(
                position
            ) <= "9") begin
              value = value * 10 + int'(line.getc(position)) - int'("0");
              position++;
            end
            degree.push_back(value);
          end
        end
      end
      $fclose(handle);
      if (degree.size() != rows)
        $fatal(1, "%s: %0d degrees for %0d rows", path, degree.size(), rows);
      index_layers();
      if (layer_first[rows-1] + degree[rows-1] != column.size())
        $fatal(1, "%s: degrees do not add up to %0d edges", path, column.size());
    endfunction

    // Random table within the code limits. Repeats put a column more than once
    // in every row, and the row then often closes on a repeated column that
    // opens the next row. A bad column puts one column outside the code.
    function void randomize_table(string label, bit repeats, bit bad_column);
      int total;
      int pool  [$];
      name = label;
      z = TbLanes;
      rows = $urandom_range(MaxRows, MinRows);
      cols = $urandom_range(MaxCols, rows + 1);
      iteration_length = 0;
      degree.delete();
      column.delete();
      shift.delete();
      total = 0;
      for (int layer = 0; layer < rows; layer++) begin
        int room;
        int most;
        room = MaxEdges - total - (rows - layer - 1) * MinDeg;
        most = (room < MaxDeg) ? room : MaxDeg;
        if (most > cols) most = cols;
        degree.push_back(($urandom_range(3) == 0) ? most : $urandom_range(most, MinDeg));
        total += degree[layer];
        pool.delete();
        for (int c = 0; c < cols; c++) pool.push_back(c);
        pool.shuffle();
        // Often the row opens on the column that closed the previous row
        if (layer > 0 && $urandom_range(1)) begin
          foreach (pool[index])
          if (pool[index] == column[column.size()-1]) begin
            pool[index] = pool[0];
            pool[0] = column[column.size()-1];
          end
        end
        for (int j = 0; j < degree[layer]; j++) begin
          column.push_back(pool[j]);
          shift.push_back($urandom_range(z - 1));
        end
        if (repeats) begin
          int first;
          first = column.size() - degree[layer];
          column[column.size()-1] = column[column.size()-2];
          for (int count = $urandom_range(2); count > 0; count--) begin
            int later;
            later = $urandom_range(degree[layer] - 1, 1);
            column[first+later] = column[first+$urandom_range(later-1)];
          end
        end
      end
      if (bad_column) begin
        int entry;
        entry = $urandom_range(total - 1);
        if (cols < MaxCols && $urandom_range(1)) column[entry] = $urandom_range(MaxCols - 1, cols);
        else column[entry] = $urandom_range(255, MaxCols);
      end
      index_layers();
    endfunction

    function nyl_code_hdr_t header();
      nyl_code_hdr_t hdr;
      hdr = '0;
      hdr.valid = 1'b1;
      hdr.rows = RowW'(rows);
      hdr.cols = ColW'(cols);
      foreach (degree[layer]) hdr.degree[layer] = DegW'(degree[layer]);
      return hdr;
    endfunction

  endclass

  // ===========================================================================
  // Codeword plan
  // ===========================================================================

  // Check counts and flips of every layer visit, and the faults to inject
  class sched_plan;

    int       counts            [$];
    bit       flips             [$];
    // Copy A parity error on the n-th read of an entry
    int       ct_perr_entry;
    int       ct_perr_read;
    // Check node unit parity error on the bank read of an operation, or in
    // the cycle after a verdict
    int       cnu_perr_visit;
    int       cnu_perr_position;
    int       cnu_perr_verdict;
    nyl_mem_e cnu_perr_mem;
    // Abort raised when an operation issues or a verdict is seen
    int       abort_visit;
    int       abort_position;
    int       abort_verdict;

    function new();
      ct_perr_entry = -1;
      ct_perr_read = 0;
      cnu_perr_visit = -1;
      cnu_perr_position = 0;
      cnu_perr_verdict = -1;
      cnu_perr_mem = MemNone;
      abort_visit = -1;
      abort_position = 0;
      abort_verdict = -1;
    endfunction

    function int count(int visit);
      return (visit < counts.size()) ? counts[visit] : 1;
    endfunction

    function bit flip(int visit);
      return (visit < flips.size()) ? flips[visit] : 1'b1;
    endfunction

    function void add_dirty(int z);
      if ($urandom_range(3) == 0) begin
        counts.push_back(0);
        flips.push_back(1'b1);
      end else begin
        counts.push_back($urandom_range(z, 1));
        flips.push_back($urandom_range(1));
      end
    endfunction

    function void add_clean();
      counts.push_back(0);
      flips.push_back(1'b0);
    endfunction

    function void add_random(int z);
      if ($urandom_range(2) == 0) add_clean();
      else add_dirty(z);
    endfunction

  endclass

  // ===========================================================================
  // Termination model
  // ===========================================================================

  // Stop rules applied one layer visit at a time
  class sched_term_model;

    int rows;
    int limit;
    int window;
    int clean_run;
    int sum;
    int best;
    int stall_count;
    int iteration;
    int visits;

    function new(int rows_value, int limit_value, int window_value, int initial_unsat);
      rows = rows_value;
      limit = limit_value;
      window = window_value;
      best = initial_unsat;
      clean_run = 0;
      sum = 0;
      stall_count = 0;
      iteration = 1;
      visits = 0;
    endfunction

    function nyl_stop_e next(int count, bit flip, output int iterations, output int unsat);
      bit final_layer;
      final_layer = (visits % rows) == rows - 1;
      visits++;
      iterations = 0;
      unsat = 0;
      clean_run = (count == 0 && !flip) ? clean_run + 1 : 0;
      if (clean_run == rows) begin
        iterations = iteration;
        return StopConverged;
      end
      sum += count;
      if (!final_layer) return StopNone;
      iterations = iteration;
      unsat = sum;
      if (iteration == limit) return StopLimit;
      if (sum < best) begin
        best = sum;
        stall_count = 0;
      end else begin
        stall_count++;
      end
      if (window != 0 && stall_count == window) return StopStall;
      sum = 0;
      iteration++;
      return StopNone;
    endfunction

  endclass

  // ===========================================================================
  // Issue model
  // ===========================================================================

  // Issue cycle of every operation from the issue rules alone, relative to the
  // first read of the codeword
  class sched_issue_model;

    int issue      [$];
    int stall      [$];
    int visit      [$];
    int position   [$];
    bit void_op    [$];
    int visit_first[$];
    int pop_start  [$];
    int last_pop   [$];

    function int waiting(sched_code code, int visit_index, int cycle);
      int total;
      total = 0;
      for (int older = visit_index - 2; older < visit_index; older++) begin
        int degree;
        int left;
        if (older < 0) continue;
        degree = code.degree[older%code.rows];
        left   = last_pop[older] - cycle + 1;
        if (left < 0) left = 0;
        if (left > degree) left = degree;
        total += left;
      end
      return total;
    endfunction

    function void run(sched_code code, int visits, int perr_visit, int perr_position);
      int latest_visit[int];
      int latest_slot [int];
      int previous;
      int halted;
      issue.delete();
      stall.delete();
      visit.delete();
      position.delete();
      void_op.delete();
      visit_first.delete();
      pop_start.delete();
      last_pop.delete();
      previous = -1;
      halted   = 0;
      for (int v = 0; v < visits && !halted; v++) begin
        int layer;
        int degree;
        layer  = v % code.rows;
        degree = code.degree[layer];
        for (int p = 0; p < degree; p++) begin
          int entry;
          int col;
          bit is_void;
          int order_ready;
          int raw_ready;
          int cycle;
          int stalls;
          entry = code.layer_first[layer] + p;
          col = code.column[entry];
          is_void = (v == perr_visit) && (p >= perr_position);
          order_ready = (p == 0 && v >= 2) ? last_pop[v-2] + 1 : Never;
          raw_ready = Never;
          if (!is_void && latest_visit.exists(col) && latest_visit[col] != v)
            raw_ready = pop_start[latest_visit[col]] + latest_slot[col] + PopToCommit + 1;
          cycle = previous + 1;
          if (cycle < order_ready) cycle = order_ready;
          if (cycle < raw_ready) cycle = raw_ready;
          while (p + waiting(code, v, cycle) >= QFifoDepth) cycle++;
          stalls = 0;
          for (int c = previous + 1; c < cycle; c++) begin
            if (c < raw_ready && (p != 0 || c >= order_ready) && p + waiting(
                    code, v, c
                ) < QFifoDepth)
              stalls++;
          end
          issue.push_back(cycle);
          stall.push_back(stalls);
          visit.push_back(v);
          position.push_back(p);
          void_op.push_back(is_void);
          if (p == 0) visit_first.push_back(cycle);
          if (!is_void) begin
            latest_visit[col] = v;
            latest_slot[col]  = p;
          end
          previous = cycle;
        end
        pop_start.push_back(previous + LastReadToPop);
        if (v > 0 && pop_start[v] < last_pop[v-1] + 1) pop_start[v] = last_pop[v-1] + 1;
        last_pop.push_back(pop_start[v] + degree - 1);
        if (v == perr_visit) halted = 1;
      end
    endfunction

    function int iteration_length(sched_code code, int iteration);
      return visit_first[iteration*code.rows] - visit_first[(iteration-1)*code.rows];
    endfunction

  endclass

  // ===========================================================================
  // Shared with the check node model
  // ===========================================================================

  sched_plan active_plan;
  sched_code active_code;

  function automatic logic [TbLanes-1:0] check_bits(int count, int z);
    logic [TbLanes-1:0] bits;
    int lanes[$];
    bits = '0;
    for (int lane = 0; lane < z; lane++) lanes.push_back(lane);
    lanes.shuffle();
    for (int index = 0; index < count && index < z; index++) bits[lanes[index]] = 1'b1;
    return bits;
  endfunction

endpackage
