// =============================================================================
// nyl_model_channel.svh
// Random source, encoder and NAND page model
// =============================================================================

// =============================================================================
// Random source
// =============================================================================

// A private generator keeps a seed's noise independent of other $urandom users
class nyl_random;

  local bit [63:0] state;

  function new(int unsigned seed);
    state = {32'h9E37_79B9, seed};
  endfunction

  // splitmix64
  function int unsigned next();
    bit [63:0] mixed;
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

  // Box-Muller
  function real gaussian();
    real radius;
    radius = $sqrt(-2.0 * $ln(uniform()));
    return radius * $cos(2.0 * 3.14159265358979323846 * uniform());
  endfunction

  function void fill_bytes(int count, output byte unsigned bytes[$]);
    bytes.delete();
    for (int index = 0; index < count; index++) bytes.push_back(byte'(next()));
  endfunction

endclass

// =============================================================================
// Gaussian tail
// =============================================================================

// erfc with fractional error below 1.2e-7
function automatic real nyl_erfc(real x);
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

// P(X < x) for X ~ N(mean, sigma)
function automatic real nyl_normal_cdf(real x, real mean, real sigma);
  return 0.5 * nyl_erfc((mean - x) / (sigma * 1.41421356237309504880));
endfunction

// =============================================================================
// Encoder
// =============================================================================

class nyl_encoder;

  // Payload, CRC and parity to a codeword
  function void encode(nyl_code code, byte unsigned payload[$], bit corrupt_crc,
                       output bit codeword[]);
    bit info[];
    info_bits(code, payload, corrupt_crc, info);
    encode_info(code, info, codeword);
  endfunction

  // Payload and CRC to information bits, CRC bit 0 flipped on request
  function void info_bits(nyl_code code, byte unsigned payload[$], bit corrupt_crc,
                          output bit info[]);
    bit [31:0] crc;
    byte unsigned bytes[$];
    if (code.k_bits() % 8 != 0 || payload.size() != code.payload_bytes() || payload.size() < 1)
      $fatal(
          1, "nyl_encoder: %0d payload bytes, code takes %0d", payload.size(), code.payload_bytes()
      );
    bytes = payload;
    crc   = nyl_crc32(bytes);
    if (corrupt_crc) crc[0] = !crc[0];
    for (int index = 0; index < CrcBytes; index++) bytes.push_back(crc[index*8+:8]);
    info = new[code.k_bits()];
    foreach (info[position]) info[position] = bytes[position/8][position%8];
  endfunction

  // s = B m, p = A^-1 s
  function void encode_info(nyl_code code, const ref bit info[], output bit codeword[]);
    nyl_beat_t message[$];
    nyl_beat_t syndrome[];
    nyl_beat_t parity;
    nyl_beat_t block;
    int edge_index;
    if (code.ainv.size() != code.rows * code.rows) $fatal(1, "nyl_encoder: code has no A^-1");
    nyl_bits_to_beats(code, info, 0, code.info_cols(), message);

    // Syndrome of the information part
    syndrome   = new[code.rows];
    edge_index = 0;
    for (int layer = 0; layer < code.rows; layer++) begin
      syndrome[layer] = '0;
      for (int count = 0; count < code.degrees[layer]; count++) begin
        if (code.edge_column[edge_index] < code.info_cols())
          syndrome[layer] ^= nyl_rotate(
              message[code.edge_column[edge_index]], code.edge_shift[edge_index], code.z
          );
        edge_index++;
      end
    end

    // Parity columns
    codeword = new[code.n_bits()];
    foreach (info[position]) codeword[position] = info[position];
    for (int row = 0; row < code.rows; row++) begin
      parity = '0;
      for (int layer = 0; layer < code.rows; layer++) begin
        block = code.ainv[row*code.rows+layer];
        for (int k = 0; k < code.z; k++) begin
          if (block[k]) parity ^= nyl_rotate(syndrome[layer], k, code.z);
        end
      end
      for (int lane = 0; lane < code.z; lane++) begin
        codeword[(code.info_cols()+row)*code.z+lane] = parity[lane];
      end
    end
  endfunction

  // Information columns of a codeword as output beats
  function void info_beats(nyl_code code, const ref bit codeword[], output nyl_beat_t beats[$]);
    nyl_bits_to_beats(code, codeword, 0, code.info_cols(), beats);
  endfunction

endclass

// =============================================================================
// NAND page
// =============================================================================

localparam int NumLevels = 7;
localparam int NumBins = 8;
localparam int HardLevel = 3;

// Bit 1 is the lower (erased) level, so a cell below a read level reads as a 1.
// Seven read levels, ascending, cut the voltage axis into eight bins. Plane 0
// reads at the middle level. Plane 1 reads 1 between levels 1 and 5. Plane 2
// reads 1 between levels 0 and 2 or between levels 4 and 6, so the three
// planes give a Gray-coded bin and two planes give four bins.
class nyl_nand;

  real mean_zero;
  real mean_one;
  real sigma_zero;
  real sigma_one;
  real levels[NumLevels];
  nyl_random random;
  // Cell voltages of the last page written
  real voltage[];

  function new(int unsigned seed);
    random = new(seed);
    mean_zero = 1.0;
    mean_one = -1.0;
    sigma_zero = 0.5;
    sigma_one = 0.5;
    levels = '{-0.375, -0.25, -0.125, 0.0, 0.125, 0.25, 0.375};
  endfunction

  // ===========================================================================
  // Distributions and levels
  // ===========================================================================

  function void set_distributions(real mean_zero_value, real sigma_zero_value, real mean_one_value,
                                  real sigma_one_value);
    mean_zero  = mean_zero_value;
    sigma_zero = sigma_zero_value;
    mean_one   = mean_one_value;
    sigma_one  = sigma_one_value;
  endfunction

  function real hard_level();
    return levels[HardLevel];
  endfunction

  // Levels at hard + k * spacing / 2 for k = -3 to 3, so plane 1 reads at hard +- spacing
  function void set_soft_spacing(real spacing);
    real hard;
    hard = levels[HardLevel];
    for (int level = 0; level < NumLevels; level++)
      levels[level] = hard + 0.5 * spacing * real'(level - HardLevel);
  endfunction

  function void set_levels(real values[NumLevels]);
    for (int level = 1; level < NumLevels; level++)
      if (values[level] <= values[level-1]) $fatal(1, "nyl_nand: read levels not ascending");
    levels = values;
  endfunction

  // Levels at +1 and -1 with equal sigma, given as cell-voltage SNR
  // 10 log10(1 / sigma^2), hard level at 0 and soft steps in units of sigma
  function void set_snr(real snr_db, real step_sigmas);
    real sigma;
    sigma = $pow(10.0, -snr_db / 20.0);
    set_distributions(1.0, sigma, -1.0, sigma);
    levels[HardLevel] = 0.0;
    set_soft_spacing(2.0 * step_sigmas * sigma);
  endfunction

  // Levels at +1 and -1, hard level at 0, sigma solved for the error rate, soft spacing kept
  function void set_raw_ber(real ber);
    real low;
    real high;
    real middle;
    real spacing;
    if (ber <= 0.0 || ber >= 0.5) $fatal(1, "nyl_nand: raw bit error rate %g out of range", ber);
    low  = 0.0;
    high = 40.0;
    repeat (200) begin
      middle = 0.5 * (low + high);
      if (0.5 * nyl_erfc(middle / 1.41421356237309504880) > ber) low = middle;
      else high = middle;
    end
    spacing = levels[HardLevel+2] - levels[HardLevel];
    set_distributions(1.0, 1.0 / middle, -1.0, 1.0 / middle);
    levels[HardLevel] = 0.0;
    set_soft_spacing(spacing);
  endfunction

  // Hard-read error rate of the current setting
  function real raw_ber();
    return 0.5 * ((1.0 - nyl_normal_cdf(hard_level(), mean_one, sigma_one)) +
                  nyl_normal_cdf(hard_level(), mean_zero, sigma_zero));
  endfunction

  // ===========================================================================
  // Bins
  // ===========================================================================

  // Planes read in a bin, plane 0 in bit 0
  static function bit [2:0] bin_index(int bin);
    bit [2:0] index;
    index[0] = bin < HardLevel + 1;
    index[1] = bin >= 2 && bin < 6;
    index[2] = bin == 1 || bin == 2 || bin == 5 || bin == 6;
    return index;
  endfunction

  function int bin_of(real value);
    int bin;
    bin = 0;
    for (int level = 0; level < NumLevels; level++) bin += int'(value >= levels[level]);
    return bin;
  endfunction

  // P(bin | bit) from the two distributions
  function real bin_probability(int bin, bit value);
    real lower;
    real upper;
    real mean;
    real sigma;
    mean  = value ? mean_one : mean_zero;
    sigma = value ? sigma_one : sigma_zero;
    lower = (bin == 0) ? -1.0e9 : levels[bin-1];
    upper = (bin == NumBins - 1) ? 1.0e9 : levels[bin];
    return nyl_normal_cdf(upper, mean, sigma) - nyl_normal_cdf(lower, mean, sigma);
  endfunction

  // ===========================================================================
  // Program and sense
  // ===========================================================================

  // Cell voltages of a page, kept until the next program
  function void write_page(const ref bit codeword[]);
    voltage = new[codeword.size()];
    foreach (codeword[position]) begin
      voltage[position] = codeword[position] ? mean_one + sigma_one * random.gaussian() :
          mean_zero + sigma_zero * random.gaussian();
    end
  endfunction

  // Sense planes in stream order, planes of a column consecutive, plane 0 first
  function void sense(nyl_code code, int planes, output nyl_beat_t beats[$]);
    nyl_beat_t beat[3];
    bit [2:0] index;
    if (planes < 1 || planes > 3) $fatal(1, "nyl_nand: %0d planes", planes);
    if (voltage.size() != code.n_bits()) $fatal(1, "nyl_nand: page size");
    beats.delete();
    for (int col = 0; col < code.cols; col++) begin
      beat = '{default: '0};
      for (int lane = 0; lane < code.z; lane++) begin
        index = bin_index(bin_of(voltage[col*code.z+lane]));
        for (int plane = 0; plane < 3; plane++) beat[plane][lane] = index[plane];
      end
      for (int plane = 0; plane < planes; plane++) beats.push_back(beat[plane]);
    end
  endfunction

  function void read(nyl_code code, const ref bit codeword[], input int planes,
                     output nyl_beat_t beats[$]);
    if (codeword.size() != code.n_bits()) $fatal(1, "nyl_nand: codeword size");
    write_page(codeword);
    sense(code, planes, beats);
  endfunction

  // ===========================================================================
  // LLR table
  // ===========================================================================

  // Exact channel LLR of every table index, the bins that read alike pooled
  function void bin_llrs(int planes, output real llr[NumLlr], output bit reachable[NumLlr]);
    real probability_zero[NumLlr];
    real probability_one[NumLlr];
    bit [2:0] mask;
    bit [2:0] index;
    mask = 3'((1 << planes) - 1);
    foreach (llr[entry]) begin
      probability_zero[entry] = 0.0;
      probability_one[entry] = 0.0;
      reachable[entry] = 1'b0;
    end
    for (int bin = 0; bin < NumBins; bin++) begin
      index = bin_index(bin) & mask;
      reachable[index] = 1'b1;
      probability_zero[index] += bin_probability(bin, 1'b0);
      probability_one[index] += bin_probability(bin, 1'b1);
    end
    foreach (llr[entry]) begin
      if (probability_zero[entry] < 1.0e-300) probability_zero[entry] = 1.0e-300;
      if (probability_one[entry] < 1.0e-300) probability_one[entry] = 1.0e-300;
      llr[entry] = $ln(probability_zero[entry] / probability_one[entry]);
    end
  endfunction

  // Table entry round(scale * LLR), half away from zero, clipped to +-127. An
  // unreachable index takes +1 or -1 by its plane 0.
  function void llr_table(int planes, real scale, output byte llr[NumLlr]);
    real exact[NumLlr];
    bit reachable[NumLlr];
    real value;
    bin_llrs(planes, exact, reachable);
    for (int index = 0; index < NumLlr; index++) begin
      if (!reachable[index]) begin
        llr[index] = index[0] ? -8'sd1 : 8'sd1;
        continue;
      end
      value = scale * exact[index];
      value = value < 0.0 ? value - 0.5 : value + 0.5;
      if (value > 127.0) value = 127.0;
      if (value < -127.0) value = -127.0;
      llr[index] = byte'(int'($rtoi(value)));
    end
  endfunction

endclass
