// =============================================================================
// nyl_trk_model_page.svh
// Random source, drifting page model and frame counts
// =============================================================================

// =============================================================================
// Random source
// =============================================================================

// A seeded generator keeps a page's noise apart from other $urandom users. With
// no seed it draws from the global $urandom stream.
class nyl_trk_random;

  local bit [63:0] state;
  local bit        seeded;
  local bit        spare_valid;
  local real       spare;

  function new(int unsigned seed = 0, bit use_seed = 1'b1);
    state = {32'h9E37_79B9, seed};
    seeded = use_seed;
    spare_valid = 1'b0;
  endfunction

  // splitmix64
  function int unsigned next();
    bit [63:0] mixed;
    if (!seeded) return $urandom();
    state += 64'h9E37_79B9_7F4A_7C15;
    mixed = state;
    mixed = (mixed ^ (mixed >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    mixed = (mixed ^ (mixed >> 27)) * 64'h94D0_49BB_1331_11EB;
    mixed = mixed ^ (mixed >> 31);
    return mixed[63:32];
  endfunction

  // Uniform on (0, 1)
  function real uniform();
    return (real'(next()) + 0.5) / 4294967296.0;
  endfunction

  // Box-Muller, both values of a pair used
  function real gaussian();
    real radius;
    real angle;
    if (spare_valid) begin
      spare_valid = 1'b0;
      return spare;
    end
    radius = $sqrt(-2.0 * $ln(uniform()));
    angle = 2.0 * 3.14159265358979323846 * uniform();
    spare = radius * $sin(angle);
    spare_valid = 1'b1;
    return radius * $cos(angle);
  endfunction

endclass

// =============================================================================
// Gaussian tail
// =============================================================================

// erfc with fractional error below 1.2e-7
function automatic real nyl_trk_erfc(real x);
  real t;
  real magnitude;
  real value;
  magnitude = (x < 0.0) ? -x : x;
  t = 1.0 / (1.0 + 0.5 * magnitude);
  value = t * $exp(-magnitude * magnitude - 1.26551223 + t * (1.00002368 + t * (0.37409196 +
      t * (0.09678418 + t * (-0.18628806 + t * (0.27886807 + t * (-1.13520398 +
      t * (1.48851587 + t * (-0.82215223 + t * 0.17087277)))))))));
  return (x >= 0.0) ? value : 2.0 - value;
endfunction

// P(X > x) for X ~ N(0, 1)
function automatic real nyl_trk_q(real x);
  return 0.5 * nyl_trk_erfc(x / 1.41421356237309504880);
endfunction

// x with Q(x) = p, by bisection, for p in (0, 1)
function automatic real nyl_trk_q_inverse(real p);
  real low;
  real high;
  real middle;
  if (p <= 0.0 || p >= 1.0) $fatal(1, "nyl_trk_q_inverse: probability %g out of range", p);
  low = -40.0;
  high = 40.0;
  for (int step = 0; step < 100; step++) begin
    middle = 0.5 * (low + high);
    if (nyl_trk_q(middle) > p) low = middle;
    else high = middle;
  end
  return 0.5 * (low + high);
endfunction

// =============================================================================
// Read levels
// =============================================================================

function automatic bit nyl_trk_level_used(int planes, int level);
  case (planes)
    1: return level == TrkHardLevel;
    2: return level inside {1, TrkHardLevel, 5};
    3: return level >= 0 && level < TrkLevels;
    default: return 1'b0;
  endcase
endfunction

// Offset of a level from the hard level, DAC steps
function automatic int nyl_trk_level_offset(nyl_trk_job_t job, int level);
  if (level == TrkHardLevel) return 0;
  return int'(job.soft_offset[(level < TrkHardLevel) ? level : level - 1]);
endfunction

// Cells of a column that read below a level, from their planes
function automatic nyl_trk_beat_t nyl_trk_below(int level, nyl_trk_beat_t plane0,
                                                nyl_trk_beat_t plane1, nyl_trk_beat_t plane2);
  case (level)
    0: return plane0 & ~plane1 & ~plane2;
    1: return plane0 & ~plane1;
    2: return plane0 & ~(plane1 & ~plane2);
    3: return plane0;
    4: return plane0 | (plane1 & ~plane2);
    5: return plane0 | plane1;
    6: return plane0 | plane1 | plane2;
    default: $fatal(1, "nyl_trk_below: level %0d", level);
  endcase
  return '0;
endfunction

// =============================================================================
// Frame counts
// =============================================================================

// Counts of a frame in stream order. A frame of the wrong length gives
// input_error with zero counts.
function automatic nyl_trk_page_t nyl_trk_count(nyl_trk_job_t job, const ref nyl_trk_beat_t beats[$]);
  nyl_trk_page_t page;
  nyl_trk_beat_t decoded;
  nyl_trk_beat_t plane[TrkMaxPlanes];
  nyl_trk_beat_t below;
  int unsigned n0;
  int unsigned n1;
  int unsigned e10[TrkLevels];
  int unsigned e01[TrkLevels];
  int planes;
  int cols;
  int beat;

  page = '0;
  page.job = job;
  planes = int'(job.planes);
  cols = int'(job.cols);
  if (beats.size() != cols * (1 + planes)) begin
    page.input_error = 1'b1;
    return page;
  end

  n0 = 0;
  n1 = 0;
  foreach (e10[level]) begin
    e10[level] = 0;
    e01[level] = 0;
  end
  beat = 0;
  for (int col = 0; col < cols; col++) begin
    decoded = beats[beat];
    beat++;
    foreach (plane[index]) begin
      plane[index] = '0;
      if (index < planes) begin
        plane[index] = beats[beat];
        beat++;
      end
    end
    n1 += $countones(decoded);
    n0 += TrkLanes - $countones(decoded);
    for (int level = 0; level < TrkLevels; level++) begin
      if (!nyl_trk_level_used(planes, level)) continue;
      below = nyl_trk_below(level, plane[0], plane[1], plane[2]);
      e10[level] += $countones(~decoded & below);
      e01[level] += $countones(decoded & ~below);
    end
  end

  page.n0 = nyl_trk_count_t'(n0);
  page.n1 = nyl_trk_count_t'(n1);
  for (int level = 0; level < TrkLevels; level++) begin
    page.e10[level] = nyl_trk_count_t'(e10[level]);
    page.e01[level] = nyl_trk_count_t'(e01[level]);
  end
  return page;
endfunction

// =============================================================================
// Page model
// =============================================================================

// Voltages in DAC steps. Bit 0 is N(mu0, sigma^2) and bit 1, the lower level,
// N(mu1, sigma^2). A cell reads below a level when its voltage is below it.
class nyl_trk_page_model;

  real mu0;
  real mu1;
  real sigma;
  real ones_fraction;
  nyl_trk_random random;

  // Last page drawn
  bit  stored[];
  real voltage[];

  function new(nyl_trk_random source = null);
    if (source == null) random = new(0, 1'b0);
    else random = source;
    mu0 = 0.0;
    mu1 = 0.0;
    sigma = 1.0;
    ones_fraction = 0.5;
  endfunction

  function void set(real zero_mean, real one_mean, real spread);
    if (!(zero_mean > one_mean) || !(spread > 0.0))
      $fatal(1, "nyl_trk_page_model: means %g and %g, sigma %g", zero_mean, one_mean, spread);
    mu0 = zero_mean;
    mu1 = one_mean;
    sigma = spread;
  endfunction

  // Means with the optimum at drift and the given raw error rate there
  static function void place(real spread, real drift, real error_rate, output real zero_mean,
                             output real one_mean);
    real half;
    half = spread * nyl_trk_q_inverse(error_rate);
    zero_mean = drift + half;
    one_mean = drift - half;
  endfunction

  // Level of least raw error rate with equal numbers of zeros and ones
  function real optimum();
    return 0.5 * (mu0 + mu1);
  endfunction

  // Expected raw error rate of a read at a level, equal numbers of zeros and ones
  function real error_rate(real level);
    return 0.5 * (nyl_trk_q((mu0 - level) / sigma) + nyl_trk_q((level - mu1) / sigma));
  endfunction

  // Levels of a job in DAC steps
  function void levels(nyl_trk_job_t job, output real level[TrkLevels]);
    for (int index = 0; index < TrkLevels; index++)
      level[index] = real'(int'(job.read_offset) + nyl_trk_level_offset(job, index));
  endfunction

  // Draw a page and read it with the job's levels, beats in stream order
  function void read(nyl_trk_job_t job, output nyl_trk_beat_t beats[$]);
    real level[TrkLevels];
    nyl_trk_beat_t decoded;
    nyl_trk_beat_t plane[TrkMaxPlanes];
    int planes;
    int cols;
    int position;
    real value;

    planes = int'(job.planes);
    cols = int'(job.cols);
    if (planes < 1 || planes > TrkMaxPlanes)
      $fatal(1, "nyl_trk_page_model: %0d planes", planes);
    levels(job, level);
    stored = new[cols * TrkLanes];
    voltage = new[cols * TrkLanes];
    beats.delete();

    for (int col = 0; col < cols; col++) begin
      decoded = '0;
      foreach (plane[index]) plane[index] = '0;
      for (int lane = 0; lane < TrkLanes; lane++) begin
        position = col * TrkLanes + lane;
        stored[position] = draw_bit();
        value = (stored[position] ? mu1 : mu0) + sigma * random.gaussian();
        voltage[position] = value;
        decoded[lane] = stored[position];
        plane[0][lane] = value < level[3];
        plane[1][lane] = value >= level[1] && value < level[5];
        plane[2][lane] = (value >= level[0] && value < level[2]) ||
                         (value >= level[4] && value < level[6]);
      end
      beats.push_back(decoded);
      for (int index = 0; index < planes; index++) beats.push_back(plane[index]);
    end
  endfunction

  local function bit draw_bit();
    if (ones_fraction >= 1.0) return 1'b1;
    if (ones_fraction <= 0.0) return 1'b0;
    return random.uniform() < ones_fraction;
  endfunction

endclass
