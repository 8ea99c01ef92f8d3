// =============================================================================
// nyl_cnu_tb_pkg.sv
// Codes and sequential reference model for the check node testbench
// =============================================================================

package nyl_cnu_tb_pkg;

  // ===========================================================================
  // Fixed point
  // ===========================================================================

  localparam int PostLimit = 127;
  localparam int MagLimit = 31;
  localparam int Thresholds = 4;

  function automatic int saturate(int value);
    if (value > PostLimit) return PostLimit;
    if (value < -PostLimit) return -PostLimit;
    return value;
  endfunction

  function automatic bit sign_of(int value);
    return value < 0;
  endfunction

  function automatic int magnitude_of(int value);
    return (value < 0) ? -value : value;
  endfunction

  // ===========================================================================
  // Codes
  // ===========================================================================

  class cnu_code;

    string name;
    int    z;
    int    rows;
    int    cols;
    int    degree    [$];
    int    first_edge[$];
    int    column    [$];
    int    shift     [$];

    function new(string name, int z);
      this.name = name;
      this.z    = z;
    endfunction

    function int edges();
      return column.size();
    endfunction

    // Rows draw distinct columns. With a positive overlap, a row first reuses
    // that many columns of the row before it, so consecutive layers collide.
    static function cnu_code random(string name, int z, int rows, int cols, int min_degree,
                                    int max_degree, int overlap);
      cnu_code code;
      code      = new(name, z);
      code.rows = rows;
      code.cols = cols;
      for (int row = 0; row < rows; row++) begin
        int taken[int];
        int degree;
        int previous_first;
        degree = min_degree + int'($urandom_range(max_degree - min_degree));
        if (degree > cols) degree = cols;
        code.first_edge.push_back(code.column.size());
        code.degree.push_back(degree);
        previous_first = (row > 0) ? code.first_edge[row-1] : 0;
        for (int edge_index = 0; edge_index < degree; edge_index++) begin
          int column;
          if (row > 0 && edge_index < overlap && edge_index < code.degree[row-1]) begin
            column = code.column[previous_first+code.degree[row-1]-1-edge_index];
          end else begin
            do column = int'($urandom_range(cols - 1)); while (taken.exists(column));
          end
          taken[column] = 1;
          code.column.push_back(column);
          code.shift.push_back(int'($urandom_range(z - 1)));
        end
      end
      return code;
    endfunction

  endclass

  // ===========================================================================
  // Expected results
  // ===========================================================================

  // One write-pass slot: the posterior word in bank lane order, the sign mask
  // in check lane order, and the early-decision events of its lanes
  class cnu_write;
    int column;
    int post       [];
    bit frozen     [];
    bit mask       [];
    bit sign_mask  [];
    int freezes;
    int releases;
    int sign_skips;
  endclass

  class cnu_visit;
    int       layer;
    int       iteration;
    bit       check       [];
    bit       flip;
    cnu_write writes      [$ ];
    int       post_after  [];
    bit       frozen_after[];
  endclass

  // ===========================================================================
  // Sequential layered offset min-sum
  // ===========================================================================

  // Nylon-LDPC Decoding Algorithm, sections 4 and 6, one layer visit at a time.
  // A bit may also start frozen, which the bank allows, so releases come early.
  class cnu_model;

    cnu_code code;
    int      z;
    int      offset;
    bit      early;
    bit      ed_enable;
    int      threshold   [Thresholds];
    int      post        [        ];
    bit      frozen      [        ];
    bit      visited     [        ];
    int      record_min1 [         ]  [];
    int      record_min2 [         ]  [];
    int      record_index[         ]  [];
    bit      edge_sign   [         ]  [];
    bit      edge_applied[         ]  [];

    function new(cnu_code code, int offset, bit early, bit ed_enable, int threshold[Thresholds],
                 int initial_post[], bit initial_frozen[]);
      this.code      = code;
      this.z         = code.z;
      this.offset    = offset;
      this.early     = early;
      this.ed_enable = ed_enable;
      this.threshold = threshold;
      post           = initial_post;
      frozen         = new[code.cols * z];
      foreach (frozen[b]) frozen[b] = early && initial_frozen[b];
      visited      = new[code.rows];
      record_min1  = new[code.rows];
      record_min2  = new[code.rows];
      record_index = new[code.rows];
      foreach (record_min1[layer]) begin
        record_min1[layer]  = new[z];
        record_min2[layer]  = new[z];
        record_index[layer] = new[z];
      end
      edge_sign    = new[code.edges()];
      edge_applied = new[code.edges()];
      foreach (edge_sign[e]) begin
        edge_sign[e]    = new[z];
        edge_applied[e] = new[z];
      end
    endfunction

    function int bit_of(int edge_index, int lane);
      return code.column[edge_index] * z + ((lane + code.shift[edge_index]) % z);
    endfunction

    function int decode(int min1, int min2, int index, bit sign, int position);
      int chosen;
      int reduced;
      chosen  = (position == index) ? min2 : min1;
      reduced = (chosen > offset) ? chosen - offset : 0;
      return sign ? -reduced : reduced;
    endfunction

    function cnu_visit visit(int layer, int iteration);
      cnu_visit result;
      int       degree;
      int       first;
      int       limit;
      int       q         [] [];
      int       mag       [] [];
      bit       read_sign [] [];
      bit       was_frozen[] [];
      int       min1      [];
      int       min2      [];
      int       index     [];
      bit       parity    [];

      degree           = code.degree[layer];
      first            = code.first_edge[layer];
      result           = new;
      result.layer     = layer;
      result.iteration = iteration;
      result.check     = new[z];
      result.flip      = 1'b0;
      q                = new[degree];
      mag              = new[degree];
      read_sign        = new[degree];
      was_frozen       = new[degree];
      min1             = new[z];
      min2             = new[z];
      index            = new[z];
      parity           = new[z];
      limit            = threshold[((iteration<Thresholds)?iteration : Thresholds)-1];

      // Read pass
      for (int j = 0; j < degree; j++) begin
        q[j]          = new[z];
        mag[j]        = new[z];
        read_sign[j]  = new[z];
        was_frozen[j] = new[z];
        for (int lane = 0; lane < z; lane++) begin
          int b;
          int old;
          b = bit_of(first + j, lane);
          if (!visited[layer] || !edge_applied[first+j][lane]) begin
            old = 0;
          end else begin
            old = decode(
                record_min1[layer][lane],
                record_min2[layer][lane],
                record_index[layer][lane],
                edge_sign[first+j][lane],
                j
            );
          end
          was_frozen[j][lane] = frozen[b];
          q[j][lane] = frozen[b] ? post[b] : saturate(post[b] - old);
          mag[j][lane] = frozen[b] ? MagLimit :
              ((magnitude_of(q[j][lane]) > MagLimit) ? MagLimit : magnitude_of(q[j][lane]));
          read_sign[j][lane] = sign_of(post[b]);
        end
      end

      // Check record
      for (int lane = 0; lane < z; lane++) begin
        min1[lane] = MagLimit + 1;
        for (int j = 0; j < degree; j++) begin
          if (mag[j][lane] < min1[lane]) begin
            min1[lane]  = mag[j][lane];
            index[lane] = j;
          end
        end
        min2[lane] = MagLimit;
        for (int j = 0; j < degree; j++) begin
          if (j != index[lane] && mag[j][lane] < min2[lane]) min2[lane] = mag[j][lane];
        end
        parity[lane] = 1'b0;
        result.check[lane] = 1'b0;
        for (int j = 0; j < degree; j++) begin
          parity[lane] ^= sign_of(q[j][lane]);
          result.check[lane] ^= read_sign[j][lane];
        end
      end

      // Write pass
      for (int j = 0; j < degree; j++) begin
        cnu_write write;
        write           = new;
        write.column    = code.column[first+j];
        write.post      = new[z];
        write.frozen    = new[z];
        write.mask      = new[z];
        write.sign_mask = new[z];
        for (int lane = 0; lane < z; lane++) begin
          int b;
          int bank_lane;
          int message;
          b = bit_of(first + j, lane);
          bank_lane = (lane + code.shift[first+j]) % z;
          message =
              decode(min1[lane], min2[lane], index[lane], parity[lane] ^ sign_of(q[j][lane]), j);
          if (!was_frozen[j][lane]) begin
            int updated;
            updated                     = saturate(q[j][lane] + message);
            post[b]                     = updated;
            edge_sign[first+j][lane]    = sign_of(message);
            edge_applied[first+j][lane] = 1'b1;
            write.mask[bank_lane]       = 1'b1;
            write.sign_mask[lane]       = 1'b1;
            if (sign_of(updated) != read_sign[j][lane]) result.flip = 1'b1;
            if (early && ed_enable && !result.check[lane] && magnitude_of(updated) >= limit) begin
              frozen[b] = 1'b1;
              write.freezes++;
            end
          end else begin
            // Frozen: the sign lane is written only to clear a set applied bit,
            // or on the first visit of the layer
            write.sign_mask[lane] = !visited[layer] || edge_applied[first+j][lane];
            if (!write.sign_mask[lane]) write.sign_skips++;
            edge_applied[first+j][lane] = 1'b0;
            write.mask[bank_lane] = result.check[lane];
            if (result.check[lane]) begin
              frozen[b] = 1'b0;
              write.releases++;
            end
          end
          write.post[bank_lane]   = post[b];
          write.frozen[bank_lane] = frozen[b];
        end
        result.writes.push_back(write);
      end

      for (int lane = 0; lane < z; lane++) begin
        record_min1[layer][lane]  = min1[lane];
        record_min2[layer][lane]  = min2[lane];
        record_index[layer][lane] = index[lane];
      end
      visited[layer]      = 1'b1;
      result.post_after   = post;
      result.frozen_after = frozen;
      return result;
    endfunction

  endclass

endpackage
