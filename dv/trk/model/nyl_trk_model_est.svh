// =============================================================================
// nyl_trk_model_est.svh
// Bit-exact page estimate and context update
// =============================================================================

// =============================================================================
// Tables
// =============================================================================

localparam int TrkLogSteps = 16;
localparam int TrkZSteps = 256;
localparam int TrkEstimateMax = 2047;
localparam int TrkEstimateMin = -2048;

// A missing side is significant when the other population would have given
// twice the minimum count, one in the logarithm's Q4.8 scale
localparam int SignificantMargin = 256;

// round(256 log2(1 + m/16))
function automatic int nyl_trk_log_entry(int m);
  return int'($floor(256.0 * $ln(1.0 + real'(m) / 16.0) / $ln(2.0) + 0.5));
endfunction

// round(256 Qinv(2^(-(2i + 1)/32)))
function automatic int nyl_trk_z_entry(int i);
  real p;
  p = 2.0 ** (-real'(2 * i + 1) / 32.0);
  return int'($floor(256.0 * nyl_trk_q_inverse(p) + 0.5));
endfunction

function automatic int nyl_trk_sat12(int value);
  if (value > TrkEstimateMax) return TrkEstimateMax;
  if (value < TrkEstimateMin) return TrkEstimateMin;
  return value;
endfunction

// =============================================================================
// Estimator
// =============================================================================

class nyl_trk_estimator;

  int log_table[TrkLogSteps];
  int z_table[TrkZSteps];

  // Working values of the last job
  bit              used10[TrkLevels];
  bit              used01[TrkLevels];
  int              z10[TrkLevels];
  int              z01[TrkLevels];
  bit              clean;
  bit              one_sided;
  bit              fitted;
  longint          fit_num;
  longint          fit_den;
  longint          fit_numerator;
  longint          fit_divisor;
  nyl_trk_offset_t estimate;
  nyl_trk_offset_t offset;

  function new();
    foreach (log_table[m]) log_table[m] = nyl_trk_log_entry(m);
    foreach (z_table[i]) z_table[i] = nyl_trk_z_entry(i);
  endfunction

  // Record, new context word and whether the word is written
  function void run(input nyl_trk_page_t page, input nyl_trk_ctx_rsp_t context_read,
                    output nyl_trk_cpl_t cpl, output nyl_trk_ctx_t word, output bit write);
    nyl_trk_ctx_t current;

    cpl = '0;
    cpl.tag = page.job.tag;
    cpl.ctx = page.job.ctx;
    current = context_read.word;
    word = current;
    write = 1'b0;
    clean = 1'b0;
    one_sided = 1'b0;
    fitted = 1'b0;
    estimate = '0;
    offset = current.offset;

    if (page.aborted) begin
      cpl.status = TrkAborted;
      return;
    end
    if (page.input_error) begin
      cpl.status = TrkInputError;
      return;
    end

    cpl.e10 = page.e10[TrkHardLevel];
    cpl.e01 = page.e01[TrkHardLevel];
    if (!context_read.valid) begin
      cpl.status = TrkNoContext;
      return;
    end
    if (context_read.perr) begin
      cpl.status = TrkParityError;
      return;
    end

    page_estimate(page, current);
    if (clean) begin
      cpl.status = TrkClean;
      cpl.offset = current.offset;
      return;
    end
    cpl.estimate = estimate;
    if (!page.job.update) begin
      cpl.status = TrkNoUpdate;
      cpl.offset = current.offset;
      return;
    end

    offset = next_offset(page.job.read_offset, current, estimate);
    cpl.status = one_sided ? TrkOneSided : TrkUpdated;
    cpl.offset = offset;
    word.offset = offset;
    if (current.pages != {TrkPagesW{1'b1}}) word.pages = current.pages + 1'b1;
    write = 1'b1;
  endfunction

  // ===========================================================================
  // Logarithm and z
  // ===========================================================================

  // Q4.8 base-2 logarithm of a count of at least 1
  function int log2_count(int unsigned count);
    int k;
    int m;
    if (count == 0 || count > 65535) $fatal(1, "nyl_trk_estimator: log of %0d", count);
    k = $clog2(count + 1) - 1;
    m = int'(((count << (15 - k)) >> 11) & 15);
    return 256 * k + log_table[m];
  endfunction

  // Q3.8 Qinv of errors over population
  function int z_value(int unsigned population, int unsigned count);
    int x;
    int i;
    x = log2_count(population) - log2_count(count);
    i = x >>> 4;
    if (i < 0) i = 0;
    if (i > TrkZSteps - 1) i = TrkZSteps - 1;
    return z_table[i];
  endfunction

  // ===========================================================================
  // Page estimate
  // ===========================================================================

  // Sets clean, one_sided, fitted and estimate
  function void page_estimate(nyl_trk_page_t page, nyl_trk_ctx_t current);
    int planes;
    int level_offset[TrkLevels];
    int k1;
    int k2;
    int low_level;
    int high_level;
    int lowest10;
    int highest01;
    bit significant;
    int sum;
    int n0;
    int n1;
    int e10[TrkLevels];
    int e01[TrkLevels];
    int min_err;

    planes = int'(page.job.planes);
    n0 = int'(page.n0);
    n1 = int'(page.n1);
    min_err = int'(page.job.min_err);
    k1 = 0;
    k2 = 0;
    low_level = -1;
    high_level = -1;
    lowest10 = -1;
    highest01 = -1;
    for (int level = 0; level < TrkLevels; level++) begin
      level_offset[level] = nyl_trk_level_offset(page.job, level);
      e10[level] = int'(page.e10[level]);
      e01[level] = int'(page.e01[level]);
      used10[level] = 1'b0;
      used01[level] = 1'b0;
      z10[level] = 0;
      z01[level] = 0;
      if (!nyl_trk_level_used(planes, level)) continue;
      if (low_level < 0) low_level = level;
      high_level = level;
      used10[level] = e10[level] >= min_err;
      used01[level] = e01[level] >= min_err;
      if (used10[level]) begin
        k1++;
        z10[level] = z_value(n0, e10[level]);
        if (lowest10 < 0) lowest10 = level;
      end
      if (used01[level]) begin
        k2++;
        z01[level] = z_value(n1, e01[level]);
        highest01 = level;
      end
    end

    clean = 1'b0;
    one_sided = 1'b0;
    fitted = 1'b0;
    estimate = '0;

    // Clean or one-sided
    if (k1 == 0 || k2 == 0) begin
      significant = 1'b0;
      for (int level = 0; level < TrkLevels; level++) begin
        if (used10[level] && n1 > 0) begin
          sum = log2_count(n1) + log2_count(e10[level]) - log2_count(n0);
          if (sum >= log2_count(min_err) + SignificantMargin) significant = 1'b1;
        end
        if (used01[level] && n0 > 0) begin
          sum = log2_count(n0) + log2_count(e01[level]) - log2_count(n1);
          if (sum >= log2_count(min_err) + SignificantMargin) significant = 1'b1;
        end
      end
      if (!significant) begin
        clean = 1'b1;
        return;
      end
      one_sided = 1'b1;
      if (k1 > 0)
        estimate = TrkOffsetW'(nyl_trk_sat12(16 * level_offset[low_level] -
                                             int'(current.max_step)));
      else
        estimate = TrkOffsetW'(nyl_trk_sat12(16 * level_offset[high_level] +
                                             int'(current.max_step)));
      return;
    end

    if (k1 >= 2 || k2 >= 2) begin
      if (fit(level_offset, k1, k2)) return;
    end
    context_sigma(level_offset[lowest10], level_offset[highest01], z10[lowest10],
                  z01[highest01], current.sigma);
  endfunction

  // Common-slope least squares crossing. Returns 0 when degenerate.
  function bit fit(int level_offset[TrkLevels], int k1, int k2);
    longint t1, t2, z1, z2, q1, q2, p1, p2;
    longint sxx1, sxx2, sxz1, sxz2;
    longint num, den, tsum, zsum;
    longint numerator, divisor, magnitude, quotient;

    t1 = 0; t2 = 0; z1 = 0; z2 = 0; q1 = 0; q2 = 0; p1 = 0; p2 = 0;
    for (int level = 0; level < TrkLevels; level++) begin
      if (used10[level]) begin
        t1 += longint'(level_offset[level]);
        z1 += longint'(z10[level]);
        q1 += longint'(level_offset[level] * level_offset[level]);
        p1 += longint'(level_offset[level] * z10[level]);
      end
      if (used01[level]) begin
        t2 += longint'(level_offset[level]);
        z2 += longint'(z01[level]);
        q2 += longint'(level_offset[level] * level_offset[level]);
        p2 += longint'(level_offset[level] * z01[level]);
      end
    end

    sxx1 = k1 * q1 - t1 * t1;
    sxx2 = k2 * q2 - t2 * t2;
    sxz1 = k1 * p1 - t1 * z1;
    sxz2 = k2 * p2 - t2 * z2;
    num = k1 * sxz2 - k2 * sxz1;
    den = k2 * sxx1 + k1 * sxx2;
    tsum = k2 * t1 + k1 * t2;
    zsum = k2 * z1 - k1 * z2;
    numerator = 8 * (tsum * num + zsum * den);
    divisor = k1 * k2 * num;
    fit_num = num;
    fit_den = den;
    fit_numerator = numerator;
    fit_divisor = divisor;
    if (num <= 0 || den == 0) return 1'b0;

    magnitude = (numerator < 0) ? -numerator : numerator;
    quotient = (2 * magnitude + divisor) / (2 * divisor);
    if (numerator >= 0) estimate = TrkOffsetW'((quotient > 2047) ? 2047 : quotient);
    else estimate = TrkOffsetW'(-((quotient > 2048) ? 2048 : quotient));
    fitted = 1'b1;
    return 1'b1;
  endfunction

  // Crossing of one side of each kind with the slope of the context sigma
  function void context_sigma(int t_a, int t_b, int z_a, int z_b, logic [TrkSigmaW-1:0] sigma);
    int dz;
    int product;
    dz = z_a - z_b;
    product = int'(sigma) * dz;
    estimate = TrkOffsetW'(nyl_trk_sat12(8 * (t_a + t_b) + ((product + 256) >>> 9)));
  endfunction

  // ===========================================================================
  // Context update
  // ===========================================================================

  function nyl_trk_offset_t next_offset(nyl_trk_dac_t read_offset, nyl_trk_ctx_t current,
                                        nyl_trk_offset_t page_level);
    int target;
    int difference;
    int step;
    int half;
    int gain;
    int limit;
    int updated;

    gain = int'(current.gain);
    half = (gain >= 1) ? (1 << (gain - 1)) : 0;
    limit = int'(current.max_step);
    target = 16 * int'(read_offset) + int'(page_level);
    difference = target - int'(current.offset);
    step = (difference + half) >>> gain;
    if (step > limit) step = limit;
    if (step < -limit) step = -limit;
    updated = int'(current.offset) + step;
    if (updated > 16 * int'(current.upper)) updated = 16 * int'(current.upper);
    if (updated < 16 * int'(current.lower)) updated = 16 * int'(current.lower);
    return TrkOffsetW'(updated);
  endfunction

endclass
