// =============================================================================
// nyl_model_code.svh
// Code tables, CRC-32 and syndrome
// =============================================================================

// =============================================================================
// Circulant helpers
// =============================================================================

// Low z bits set
function automatic nyl_beat_t nyl_lane_mask(int z);
  nyl_beat_t mask;
  mask = '0;
  for (int lane = 0; lane < z; lane++) mask[lane] = 1'b1;
  return mask;
endfunction

// (P_k v)[t] = v[(t + k) mod z]
function automatic nyl_beat_t nyl_rotate(nyl_beat_t value, int k, int z);
  nyl_beat_t mask;
  mask = nyl_lane_mask(z);
  value &= mask;
  if (k == 0) return value;
  return ((value >> k) | (value << (z - k))) & mask;
endfunction

function automatic int nyl_popcount(nyl_beat_t value);
  int count;
  count = 0;
  for (int lane = 0; lane < MaxLanes; lane++) count += int'(value[lane]);
  return count;
endfunction

// =============================================================================
// CRC-32
// =============================================================================

// IEEE 802.3, reflected, init and final XOR 0xFFFFFFFF
function automatic bit [31:0] nyl_crc32(byte unsigned data[$]);
  bit [31:0] crc;
  crc = 32'hFFFF_FFFF;
  foreach (data[index]) begin
    crc ^= {24'h0, data[index]};
    for (int step = 0; step < 8; step++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
  end
  return ~crc;
endfunction

// =============================================================================
// String helpers
// =============================================================================

function automatic void nyl_split_words(string line, output string words[$]);
  string word;
  byte   character;
  words.delete();
  word = "";
  for (int index = 0; index < line.len(); index++) begin
    character = line.getc(index);
    if (character == " " || character == "\t" || character == "\n" || character == 8'd13) begin
      if (word.len() != 0) words.push_back(word);
      word = "";
    end else begin
      word = {word, string'(character)};
    end
  end
  if (word.len() != 0) words.push_back(word);
endfunction

function automatic int nyl_hex_digit(byte character);
  if (character >= "0" && character <= "9") return int'(character) - int'("0");
  if (character >= "a" && character <= "f") return int'(character) - int'("a") + 10;
  if (character >= "A" && character <= "F") return int'(character) - int'("A") + 10;
  return -1;
endfunction

function automatic bit nyl_is_number(string word);
  if (word.len() == 0) return 1'b0;
  for (int index = 0; index < word.len(); index++) begin
    if (word.getc(index) < "0" || word.getc(index) > "9") return 1'b0;
  end
  return 1'b1;
endfunction

// =============================================================================
// Code
// =============================================================================

class nyl_code;

  string name;
  int z;
  int rows;
  int cols;
  int iteration_length;
  int degrees[];
  int edge_column[];
  int edge_shift[];
  // First edge_index of each layer
  int layer_first[];
  // Block (i, j) of A^-1 at index i * rows + j, bit k the coefficient of P_k
  nyl_beat_t ainv[];
  string error;

  // Circulant indexing
  function int info_cols();
    return cols - rows;
  endfunction

  function int k_bits();
    return info_cols() * z;
  endfunction

  function int n_bits();
    return cols * z;
  endfunction

  function int num_edges();
    return edge_column.size();
  endfunction

  function int payload_bytes();
    return k_bits() / 8 - CrcBytes;
  endfunction

  // Codeword bit b(l, j, i) of global edge_index index edge
  function int bit_of(int edge_index, int lane);
    return edge_column[edge_index] * z + (lane + edge_shift[edge_index]) % z;
  endfunction

  // Table from literals
  function bit set_table(int z_value, int rows_value, int cols_value, int degree_list[],
                         int column_list[], int shift_list[]);
    z = z_value;
    rows = rows_value;
    cols = cols_value;
    degrees = degree_list;
    edge_column = column_list;
    edge_shift = shift_list;
    iteration_length = column_list.size();
    return finish();
  endfunction

  // Same table and A^-1 under another name
  function nyl_code copy(string copy_name);
    nyl_code twin;
    twin = new();
    twin.name = copy_name;
    twin.z = z;
    twin.rows = rows;
    twin.cols = cols;
    twin.iteration_length = iteration_length;
    twin.degrees = degrees;
    twin.edge_column = edge_column;
    twin.edge_shift = edge_shift;
    twin.layer_first = layer_first;
    twin.ainv = ainv;
    return twin;
  endfunction

  // Entry placed at a position of a layer, a position of the degree appends it.
  // A^-1 is kept, so the caller keeps the sum of the parity circulants of each
  // row, and the iteration length becomes unknown (0).
  function bit insert_entry(int layer, int position, int column, int shift);
    int columns[$];
    int shifts[$];
    int index;
    if (layer < 0 || layer >= rows || position < 0 || position > degrees[layer])
      return fail($sformatf("no position %0d in layer %0d", position, layer));
    foreach (edge_column[edge_index]) begin
      columns.push_back(edge_column[edge_index]);
      shifts.push_back(edge_shift[edge_index]);
    end
    index = layer_first[layer] + position;
    columns.insert(index, column);
    shifts.insert(index, shift);
    edge_column = new[columns.size()];
    edge_shift  = new[shifts.size()];
    foreach (columns[edge_index]) begin
      edge_column[edge_index] = columns[edge_index];
      edge_shift[edge_index]  = shifts[edge_index];
    end
    degrees[layer]++;
    iteration_length = 0;
    return finish();
  endfunction

  // Consistency checks and derived fields
  function bit finish();
    int total;
    if (z < 1 || z > MaxLanes) return fail($sformatf("z %0d out of range", z));
    if (rows < 1 || rows > MaxRows) return fail($sformatf("rows %0d out of range", rows));
    if (cols <= rows || cols > MaxCols) return fail($sformatf("cols %0d out of range", cols));
    if (degrees.size() != rows)
      return fail($sformatf("%0d degrees for %0d rows", degrees.size(), rows));
    if (edge_column.size() != edge_shift.size() || edge_column.size() > MaxEdges)
      return fail("edge_index table size");
    layer_first = new[rows];
    total = 0;
    for (int layer = 0; layer < rows; layer++) begin
      if (degrees[layer] < 2 || degrees[layer] > MaxDegree)
        return fail($sformatf("degree %0d of layer %0d", degrees[layer], layer));
      layer_first[layer] = total;
      for (
          int edge_index = total;
          edge_index < total + degrees[layer] && edge_index < num_edges();
          edge_index++
      ) begin
        if (edge_column[edge_index] < 0 || edge_column[edge_index] >= cols)
          return fail($sformatf("edge_index %0d column %0d", edge_index, edge_column[edge_index]));
        if (edge_shift[edge_index] < 0 || edge_shift[edge_index] >= z)
          return fail($sformatf("edge_index %0d shift %0d", edge_index, edge_shift[edge_index]));
      end
      total += degrees[layer];
    end
    if (total != num_edges())
      return fail($sformatf("degrees sum to %0d, table has %0d edges", total, num_edges()));
    return 1'b1;
  endfunction

  // Load <name>.code and <name>.ainv
  function bit load(string code_path, string ainv_path);
    if (!load_code(code_path)) return 1'b0;
    return load_ainv(ainv_path);
  endfunction

  function bit load_code(string path);
    int file;
    string line;
    string words[$];
    int columns[$];
    int shifts[$];
    file = $fopen(path, "r");
    if (file == 0) return fail($sformatf("cannot open %s", path));
    name = path;
    z = 0;
    rows = 0;
    cols = 0;
    iteration_length = 0;
    degrees.delete();
    while ($fgets(
        line, file
    ) > 0) begin
      nyl_split_words(line, words);
      if (words.size() == 0 || words[0].getc(0) == "#") continue;
      for (int index = 1; index < words.size(); index++) begin
        if (!nyl_is_number(words[index])) begin
          $fclose(file);
          return fail($sformatf("%s: bad line '%s'", path, line));
        end
      end
      case (words[0])
        "z": z = words[1].atoi();
        "rows": rows = words[1].atoi();
        "cols": cols = words[1].atoi();
        "iteration_length": iteration_length = words[1].atoi();
        "degrees": begin
          degrees = new[words.size() - 1];
          foreach (degrees[index]) degrees[index] = words[index+1].atoi();
        end
        "edge": begin
          columns.push_back(words[1].atoi());
          shifts.push_back(words[2].atoi());
        end
        default: begin
          $fclose(file);
          return fail($sformatf("%s: unknown key '%s'", path, words[0]));
        end
      endcase
    end
    $fclose(file);
    edge_column = new[columns.size()];
    edge_shift  = new[shifts.size()];
    foreach (columns[index]) begin
      edge_column[index] = columns[index];
      edge_shift[index]  = shifts[index];
    end
    return finish();
  endfunction

  function bit load_ainv(string path);
    int file;
    int block;
    int digit;
    string line;
    string words[$];
    file = $fopen(path, "r");
    if (file == 0) return fail($sformatf("cannot open %s", path));
    ainv  = new[rows * rows];
    block = 0;
    while ($fgets(
        line, file
    ) > 0) begin
      nyl_split_words(line, words);
      if (words.size() == 0 || words[0].getc(0) == "#") continue;
      if (words.size() != 1 || words[0].len() != (z + 3) / 4 || block >= rows * rows) begin
        $fclose(file);
        return fail($sformatf("%s: bad block line %0d", path, block));
      end
      ainv[block] = '0;
      for (int position = 0; position < words[0].len(); position++) begin
        digit = nyl_hex_digit(words[0].getc(position));
        if (digit < 0) begin
          $fclose(file);
          return fail($sformatf("%s: bad hex digit in block %0d", path, block));
        end
        for (int bit_index = 0; bit_index < 4; bit_index++) begin
          ainv[block][(words[0].len()-1-position)*4+bit_index] = digit[bit_index];
        end
      end
      if ((ainv[block] & ~nyl_lane_mask(z)) != '0) begin
        $fclose(file);
        return fail($sformatf("%s: block %0d exceeds z bits", path, block));
      end
      block++;
    end
    $fclose(file);
    if (block != rows * rows)
      return fail($sformatf("%s: %0d blocks, expected %0d", path, block, rows * rows));
    return 1'b1;
  endfunction

  local function bit fail(string message);
    error = message;
    $display("nyl_code: %s", message);
    return 1'b0;
  endfunction

endclass

// =============================================================================
// Repeated columns
// =============================================================================

// First shift from start on that no entry of the layer gives the column
function automatic int nyl_free_shift(nyl_code code, int layer, int column, int start);
  int shift;
  bit used;
  for (int step = 0; step < code.z; step++) begin
    shift = (start + step) % code.z;
    used  = 1'b0;
    for (int position = 0; position < code.degrees[layer]; position++) begin
      if (code.edge_column[code.layer_first[layer]+position] == column &&
          code.edge_shift[code.layer_first[layer]+position] == shift)
        used = 1'b1;
    end
    if (!used) return shift;
  end
  return -1;
endfunction

// Entries of a layer on a column
function automatic int nyl_column_entries(nyl_code code, int layer, int column);
  int count;
  count = 0;
  for (int position = 0; position < code.degrees[layer]; position++)
    count += int'(code.edge_column[code.layer_first[layer]+position] == column);
  return count;
endfunction

// Position of the first or last entry of a layer in a column range, -1 if none
function automatic int nyl_find_entry(nyl_code code, int layer, int low, int high, bit last);
  int found;
  int column;
  found = -1;
  for (int position = 0; position < code.degrees[layer]; position++) begin
    column = code.edge_column[code.layer_first[layer]+position];
    if (column >= low && column < high) begin
      found = position;
      if (!last) break;
    end
  end
  return found;
endfunction

// Copy of a code of at least three layers whose rows repeat columns. Layer 0
// closes on a second entry of its first information column, and layer 1 opens
// and closes on that column. Layer 1 holds its last parity entry three times,
// which leaves the parity part and A^-1 unchanged. Layer 2 holds a cancelling
// pair of an information column it lacks, and the last layer repeats its last
// information column in the next position. Null when an edit is impossible.
function automatic nyl_code nyl_repeat_columns(nyl_code base);
  nyl_code code;
  int last_layer;
  int position;
  int column;
  int shift;
  bit ok;
  last_layer = base.rows - 1;
  if (base.rows < 3 || nyl_find_entry(base, 0, 0, base.info_cols(), 1'b0) < 0 ||
      nyl_find_entry(base, 1, base.info_cols(), base.cols, 1'b1) < 0 ||
      nyl_find_entry(base, last_layer, 0, base.info_cols(), 1'b1) < 0)
    return null;
  code = base.copy({base.name, " with repeated columns"});
  ok = 1'b1;

  // Layer 0 closes on a repeated column that layer 1 opens and closes on
  position = nyl_find_entry(code, 0, 0, code.info_cols(), 1'b0);
  column = code.edge_column[code.layer_first[0]+position];
  shift = code.edge_shift[code.layer_first[0]+position];
  ok &= code.insert_entry(0, code.degrees[0], column, nyl_free_shift(code, 0, column, shift + 5));
  ok &= code.insert_entry(1, 0, column, nyl_free_shift(code, 1, column, shift + 11));
  ok &= code.insert_entry(1, code.degrees[1], column, nyl_free_shift(code, 1, column, shift + 17));

  // Last parity entry of layer 1 three times, the third just before the closing entry
  position = nyl_find_entry(code, 1, code.info_cols(), code.cols, 1'b1);
  column = code.edge_column[code.layer_first[1]+position];
  shift = code.edge_shift[code.layer_first[1]+position];
  ok &= code.insert_entry(1, 1, column, shift);
  ok &= code.insert_entry(1, code.degrees[1] - 1, column, shift);

  // Cancelling pair in layer 2
  for (column = 0; column < code.info_cols(); column++)
    if (nyl_column_entries(code, 2, column) == 0) break;
  if (column == code.info_cols()) return null;
  ok &= code.insert_entry(2, 1, column, 3 % code.z);
  ok &= code.insert_entry(2, code.degrees[2], column, 3 % code.z);

  // Adjacent repeat in the last layer
  position = nyl_find_entry(code, last_layer, 0, code.info_cols(), 1'b1);
  column = code.edge_column[code.layer_first[last_layer]+position];
  shift = code.edge_shift[code.layer_first[last_layer]+position];
  ok &= code.insert_entry(last_layer, position + 1, column,
                          nyl_free_shift(code, last_layer, column, shift + 3));
  return ok ? code : null;
endfunction

// =============================================================================
// Syndrome
// =============================================================================

// Column vectors of a bit vector
function automatic void nyl_bits_to_beats(nyl_code code, bit bits[], int first_col, int num_cols,
                                          output nyl_beat_t beats[$]);
  nyl_beat_t beat;
  beats.delete();
  for (int col = first_col; col < first_col + num_cols; col++) begin
    beat = '0;
    for (int lane = 0; lane < code.z; lane++) beat[lane] = bits[col*code.z+lane];
    beats.push_back(beat);
  end
endfunction

// Unsatisfied checks of a hard-decision vector, computed block-wise
function automatic int nyl_syndrome_weight(nyl_code code, bit hard[]);
  nyl_beat_t columns[$];
  nyl_beat_t syndrome;
  int edge_index;
  int weight;
  if (hard.size() != code.n_bits()) return -1;
  nyl_bits_to_beats(code, hard, 0, code.cols, columns);
  weight = 0;
  edge_index = 0;
  for (int layer = 0; layer < code.rows; layer++) begin
    syndrome = '0;
    for (int count = 0; count < code.degrees[layer]; count++) begin
      syndrome ^= nyl_rotate(
          columns[code.edge_column[edge_index]], code.edge_shift[edge_index], code.z
      );
      edge_index++;
    end
    weight += nyl_popcount(syndrome);
  end
  return weight;
endfunction

// =============================================================================
// Payload bytes
// =============================================================================

// Information beats to bytes, bit 8k of the information bits the LSB of byte k
function automatic void nyl_beats_to_bytes(nyl_code code, nyl_beat_t beats[$],
                                           output byte unsigned bytes[$]);
  int position;
  byte unsigned value;
  bytes.delete();
  value = 0;
  for (int col = 0; col < beats.size(); col++) begin
    for (int lane = 0; lane < code.z; lane++) begin
      position = col * code.z + lane;
      value[position%8] = beats[col][lane];
      if (position % 8 == 7) begin
        bytes.push_back(value);
        value = 0;
      end
    end
  end
endfunction

// CRC field of the information beats against the bytes before it
function automatic bit nyl_crc_matches(nyl_code code, nyl_beat_t beats[$]);
  byte unsigned bytes[$];
  bit [31:0] received;
  bit [31:0] computed;
  nyl_beats_to_bytes(code, beats, bytes);
  if (bytes.size() <= CrcBytes) return 1'b0;
  for (int index = 0; index < CrcBytes; index++) begin
    received[index*8+:8] = bytes[bytes.size()-CrcBytes+index];
  end
  bytes = bytes[0:bytes.size()-CrcBytes-1];
  computed = nyl_crc32(bytes);
  return computed == received;
endfunction
