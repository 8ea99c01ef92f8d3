// =============================================================================
// nyl_model_decoder.svh
// Job fields, results and the reference decoder
// =============================================================================

// =============================================================================
// Job fields
// =============================================================================

class nyl_job_cfg;

  int code_slot;
  int tag;
  int planes;
  byte llr[NumLlr];
  int offset;
  int limit;
  int stall_window;
  bit ed_enable;
  int threshold[NumThresholds];

  function new();
    code_slot = 0;
    tag = 0;
    planes = 1;
    set_hard_llr(16);
    offset = 1;
    limit = 20;
    stall_window = 0;
    ed_enable = 1'b0;
    foreach (threshold[index]) threshold[index] = 127;
  endfunction

  // Hard read table, index 0 reads as bit 0
  function void set_hard_llr(int magnitude);
    foreach (llr[index]) llr[index] = 0;
    llr[0] = byte'(magnitude);
    llr[1] = byte'(-magnitude);
  endfunction

  function string describe();
    return $sformatf(
        "slot %0d tag %0d planes %0d llr %p offset %0d limit %0d stall %0d ed %0d thr %p",
        code_slot,
        tag,
        planes,
        llr,
        offset,
        limit,
        stall_window,
        ed_enable,
        threshold
    );
  endfunction

endclass

// =============================================================================
// Result
// =============================================================================

class nyl_result;

  nyl_decode_status_e status;
  int iterations;
  int unsat;
  bit pass;
  bit converged;
  int initial_unsat;
  // Information columns, then every codeword bit
  nyl_beat_t payload[$];
  bit hard[];
  // Lane writes as the core counts them
  int unsigned posterior_writes;
  int unsigned sign_writes;
  int unsigned magnitude_writes;
  int unsigned layer_visits;
  // U(t) of every completed iteration
  int iteration_unsat[$];

  function string describe();
    return $sformatf(
        "%s iterations %0d unsat %0d pass %0d initial %0d writes post %0d sign %0d mag %0d",
        status.name(),
        iterations,
        unsat,
        pass,
        initial_unsat,
        posterior_writes,
        sign_writes,
        magnitude_writes
    );
  endfunction

endclass

// =============================================================================
// Reference decoder
// =============================================================================

class nyl_ref_decoder;

  // Power-of-two storage, so simulators can drop index range checks
  localparam int BitSlots = 1 << 16;
  localparam int RowSlots = 1 << 5;
  localparam int EdgeSlots = 1 << 10;
  localparam int DegreeSlots = 1 << 6;

  // Codeword state
  byte posterior[BitSlots];
  bit frozen[BitSlots];
  bit visited[MaxRows];
  int record_min1[RowSlots*MaxLanes];
  int record_min2[RowSlots*MaxLanes];
  int record_index[RowSlots*MaxLanes];
  // Message sign and applied bit at lane * EdgeSlots + edge
  bit edge_sign[MaxLanes*EdgeSlots];
  bit edge_applied[MaxLanes*EdgeSlots];

  // Read pass of the current layer at lane * DegreeSlots + edge
  int read_position[MaxLanes*DegreeSlots];
  int read_q[MaxLanes*DegreeSlots];
  bit read_sign[MaxLanes*DegreeSlots];
  bit read_frozen[MaxLanes*DegreeSlots];
  bit lane_parity[MaxLanes];
  bit lane_check[MaxLanes];

  // Counters since start
  int unsigned posterior_writes;
  int unsigned sign_writes;
  int unsigned magnitude_writes;
  int unsigned layer_visits;

  // Outcome of the last layer visit
  int visit_unsat;
  bit visit_clean;

  local nyl_code job_code;
  local nyl_job_cfg job_cfg;

  // ===========================================================================
  // Job
  // ===========================================================================

  function nyl_result decode(nyl_code code, nyl_job_cfg cfg, const ref nyl_beat_t beats[$]);
    nyl_result result;
    int clean_run;
    int best;
    int stall_count;
    int iteration_count;
    bit done;

    result = new();
    if (!start(code, cfg, beats)) begin
      result.status = DecInputError;
      return result;
    end
    result.initial_unsat = initial_syndrome();

    done = 1'b0;
    if (result.initial_unsat == 0) begin
      result.converged = 1'b1;
      result.iterations = 0;
      result.unsat = 0;
      done = 1'b1;
    end else if (cfg.limit == 0) begin
      result.status = DecLimit;
      result.iterations = 0;
      result.unsat = result.initial_unsat;
      done = 1'b1;
    end

    // Iterations
    clean_run = 0;
    best = result.initial_unsat;
    stall_count = 0;
    for (int iteration = 1; !done; iteration++) begin
      iteration_count = 0;
      for (int layer = 0; layer < code.rows; layer++) begin
        visit(layer, iteration);
        iteration_count += visit_unsat;
        clean_run = visit_clean ? clean_run + 1 : 0;
        if (clean_run == code.rows) begin
          result.converged = 1'b1;
          result.iterations = iteration;
          result.unsat = 0;
          done = 1'b1;
          break;
        end
      end
      if (done) break;
      result.iteration_unsat.push_back(iteration_count);

      // End of iteration
      if (iteration == cfg.limit) begin
        result.status = DecLimit;
        result.iterations = iteration;
        result.unsat = iteration_count;
        break;
      end
      if (iteration_count < best) begin
        best = iteration_count;
        stall_count = 0;
      end else begin
        stall_count++;
      end
      if (cfg.stall_window != 0 && stall_count == cfg.stall_window) begin
        result.status = DecStall;
        result.iterations = iteration;
        result.unsat = iteration_count;
        break;
      end
    end

    // Output
    hard_decisions(result.hard);
    nyl_bits_to_beats(code, result.hard, 0, code.info_cols(), result.payload);
    if (result.converged) begin
      result.pass   = nyl_crc_matches(code, result.payload);
      result.status = result.pass ? DecSuccess : DecCrcFail;
    end
    result.posterior_writes = posterior_writes;
    result.sign_writes = sign_writes;
    result.magnitude_writes = magnitude_writes;
    result.layer_visits = layer_visits;
    return result;
  endfunction

  // ===========================================================================
  // Initialization
  // ===========================================================================

  // Load the frame, 0 when its length does not fit the code
  function bit start(nyl_code code, nyl_job_cfg cfg, const ref nyl_beat_t beats[$]);
    int index;
    int value;
    if (cfg.planes < 1 || cfg.planes > 3) $fatal(1, "nyl_ref_decoder: %0d planes", cfg.planes);
    job_code = code;
    job_cfg = cfg;
    posterior_writes = 0;
    sign_writes = 0;
    magnitude_writes = 0;
    layer_visits = 0;
    visit_unsat = 0;
    visit_clean = 1'b0;
    if (beats.size() != code.cols * cfg.planes) return 1'b0;

    for (int col = 0; col < code.cols; col++) begin
      for (int lane = 0; lane < code.z; lane++) begin
        index = 0;
        for (int plane = 0; plane < cfg.planes; plane++) begin
          index[plane] = beats[col*cfg.planes+plane][lane];
        end
        value = int'(cfg.llr[index]);
        if (value < -PosteriorMax) value = -PosteriorMax;
        posterior[col*code.z+lane] = byte'(value);
        frozen[col*code.z+lane] = 1'b0;
      end
    end
    for (int layer = 0; layer < code.rows; layer++) visited[layer] = 1'b0;
    return 1'b1;
  endfunction

  // Unsatisfied checks of the current hard decisions
  function int initial_syndrome();
    int z;
    int count;
    int first;
    int degree;
    int base[DegreeSlots];
    int shift[DegreeSlots];
    bit check;
    z = job_code.z;
    count = 0;
    for (int layer = 0; layer < job_code.rows; layer++) begin
      first  = job_code.layer_first[layer];
      degree = job_code.degrees[layer];
      for (int j = 0; j < degree; j++) begin
        base[j]  = job_code.edge_column[first+j] * z;
        shift[j] = job_code.edge_shift[first+j];
      end
      for (int lane = 0; lane < z; lane++) begin
        check = 1'b0;
        for (int j = 0; j < degree; j++) begin
          check ^= posterior[base[j]+((lane+shift[j]<z)?lane+shift[j] : lane+shift[j]-z)] < 0;
        end
        count += int'(check);
      end
    end
    return count;
  endfunction

  function void hard_decisions(output bit hard[]);
    hard = new[job_code.n_bits()];
    foreach (hard[position]) hard[position] = posterior[position] < 0;
  endfunction

  // ===========================================================================
  // Layer visit
  // ===========================================================================

  // Every edge of a layer reads before any edge writes, and the writes follow
  // table order. A row that repeats a column maps several lanes of the layer to
  // one bit, so each of its bits keeps the write of the last of those edges, and
  // every write pass decision uses the frozen bit as the edge read it.
  function void visit(int layer, int iteration);
    int unsigned first;
    int unsigned degree;
    int unsigned z;
    int unsigned offset;
    int unsigned threshold;
    int base[DegreeSlots];
    int shift[DegreeSlots];
    int unsigned record;
    int unsigned state;
    int unsigned slot;
    int value;
    int unsigned magnitude;
    int unsigned message;
    int updated;
    int unsigned min1;
    int unsigned min2;
    int unsigned min_index;
    bit parity;
    bit check;
    bit message_sign;
    bit first_visit;
    bit ed_enable;
    bit flipped;
    int unsigned unsat;
    int unsigned posterior_count;
    int unsigned sign_count;

    first = job_code.layer_first[layer];
    degree = job_code.degrees[layer];
    z = job_code.z;
    offset = job_cfg.offset;
    ed_enable = job_cfg.ed_enable;
    threshold = job_cfg.threshold[((iteration<NumThresholds)?iteration : NumThresholds)-1];
    first_visit = !visited[layer];
    for (int unsigned j = 0; j < degree; j++) begin
      base[j]  = job_code.edge_column[first+j] * z;
      shift[j] = job_code.edge_shift[first+j];
    end
    flipped = 1'b0;
    unsat = 0;
    posterior_count = 0;
    sign_count = 0;

    // Read pass and check record
    for (int unsigned lane = 0; lane < z; lane++) begin
      record = layer * MaxLanes + lane;
      state = lane * EdgeSlots + first;
      min1 = MagnitudeMax + 1;
      min2 = MagnitudeMax + 1;
      min_index = 0;
      parity = 1'b0;
      check = 1'b0;
      for (int unsigned j = 0; j < degree; j++) begin
        slot = lane * DegreeSlots + j;
        read_position[slot] = base[j] + ((lane + shift[j] < z) ? lane + shift[j] : lane + shift[j] - z);
        value = int'(posterior[read_position[slot]]);
        read_sign[slot] = value[31];
        read_frozen[slot] = frozen[read_position[slot]];
        if (read_frozen[slot]) begin
          magnitude = MagnitudeMax;
        end else begin
          if (!first_visit && edge_applied[state+j]) begin
            message = (j == record_index[record]) ? record_min2[record] : record_min1[record];
            message = (message > offset) ? message - offset : 0;
            value   = edge_sign[state+j] ? value + message : value - message;
            if (value > PosteriorMax) value = PosteriorMax;
            if (value < -PosteriorMax) value = -PosteriorMax;
          end
          magnitude = value[31] ? -value : value;
          if (magnitude > MagnitudeMax) magnitude = MagnitudeMax;
        end
        read_q[slot] = value;
        if (magnitude < min1) begin
          min2 = min1;
          min1 = magnitude;
          min_index = j;
        end else if (magnitude < min2) begin
          min2 = magnitude;
        end
        parity ^= value[31];
        check ^= read_sign[slot];
      end
      record_min1[record]  = min1;
      record_min2[record]  = min2;
      record_index[record] = min_index;
      lane_parity[lane] = parity;
      lane_check[lane] = check;
      unsat += int'(check);
    end

    // Write pass, edges in table order
    for (int unsigned j = 0; j < degree; j++) begin
      for (int unsigned lane = 0; lane < z; lane++) begin
        record = layer * MaxLanes + lane;
        state = lane * EdgeSlots + first;
        slot = lane * DegreeSlots + j;
        value = read_q[slot];
        check = lane_check[lane];
        if (!read_frozen[slot]) begin
          message = (j == record_index[record]) ? record_min2[record] : record_min1[record];
          message = (message > offset) ? message - offset : 0;
          message_sign = lane_parity[lane] ^ value[31];
          updated = message_sign ? value - message : value + message;
          if (updated > PosteriorMax) updated = PosteriorMax;
          if (updated < -PosteriorMax) updated = -PosteriorMax;
          magnitude = updated[31] ? -updated : updated;
          posterior[read_position[slot]] = byte'(updated);
          frozen[read_position[slot]] = ed_enable && !check && magnitude >= threshold;
          edge_sign[state+j] = message_sign && message != 0;
          edge_applied[state+j] = 1'b1;
          posterior_count++;
          sign_count++;
          if (updated[31] != read_sign[slot]) flipped = 1'b1;
        end else begin
          // Frozen lane, released when its check fails. Its sign entry is written only to
          // clear a set applied bit or on the first visit of the layer.
          if (check) begin
            frozen[read_position[slot]] = 1'b0;
            posterior_count++;
          end
          if (first_visit || edge_applied[state+j]) sign_count++;
          edge_applied[state+j] = 1'b0;
        end
      end
    end

    // Counts
    visited[layer] = 1'b1;
    posterior_writes += posterior_count;
    sign_writes += sign_count;
    magnitude_writes += z;
    layer_visits++;
    visit_unsat = int'(unsat);
    visit_clean = (unsat == 0) && !flipped;
  endfunction

endclass
