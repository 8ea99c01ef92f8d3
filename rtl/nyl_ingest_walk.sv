// =============================================================================
// nyl_ingest_walk.sv
// Initial syndrome walk over code table copy B
// =============================================================================

module nyl_ingest_walk
  import nyl_pkg::*;
#(
    parameter int unsigned Lanes = 256
) (
    input  logic                        clk,
    input  logic                        rst_n,
    // job
    input  logic                        ingest_walk_start,
    input  logic                        ingest_walk_hold,
    input  logic           [ CodeW-1:0] ingest_walk_code,
    input  logic           [  ColW-1:0] ingest_walk_last_column,
    input  nyl_code_hdr_t               ingest_walk_code_hdr,
    output logic                        walk_ingest_done,
    output logic                        walk_ingest_perr,
    output nyl_mem_e                    walk_ingest_perr_mem,
    output logic                        walk_ingest_clean,
    output logic           [UnsatW-1:0] walk_ingest_unsat,
    // code table copy B
    output logic                        ingest_ct_rd_en,
    output nyl_ct_addr_t                ingest_ct_rd_addr,
    input  nyl_ct_entry_t               ct_ingest_rd_data,
    input  logic                        ct_ingest_rd_perr,
    // owned bank
    output logic                        ingest_banks_rd_en,
    output logic           [  ColW-1:0] ingest_banks_rd_addr,
    input  nyl_post_lane_t [ Lanes-1:0] banks_ingest_rd_data,
    input  logic                        banks_ingest_rd_perr
);

  localparam int unsigned CountW = $clog2(Lanes + 1);
  localparam int unsigned PendingW = 2;

  // ===========================================================================
  // Entry issue
  // ===========================================================================

  logic                 running_q;
  logic                 issue_q;
  logic     [EdgeW-1:0] entry_q;
  logic     [ RowW-1:0] layer_q;
  logic     [ DegW-1:0] position_q;
  logic                 error_q;
  nyl_mem_e             error_mem_q;

  logic     [ DegW-1:0] degree;
  logic     [ RowW-1:0] last_layer;
  logic                 first_s0;
  logic                 last_s0;
  logic                 final_s0;
  logic                 error_detect;
  nyl_mem_e             error_mem_detect;

  always_comb begin
    degree = '0;
    for (int row = 0; row < MaxRows; row++) begin
      degree |= ingest_walk_code_hdr.degree[row] & {DegW{layer_q == RowW'(row)}};
    end
  end

  assign last_layer = ingest_walk_code_hdr.rows - RowW'(1);
  assign first_s0 = position_q == '0;
  assign last_s0 = (position_q + DegW'(1)) == degree;

  // Stop at the table end as well, so a header that was never validated cannot hang the walk
  assign final_s0 = (last_s0 && layer_q == last_layer) || entry_q == EdgeW'(MaxEdges - 1);

  // A hold stops the front stages up to the bank read
  logic advance;

  assign advance = !ingest_walk_hold;
  assign ingest_ct_rd_en = issue_q && advance;
  assign ingest_ct_rd_addr.code = ingest_walk_code;
  assign ingest_ct_rd_addr.entry = entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q    <= 1'b0;
      entry_q    <= '0;
      layer_q    <= '0;
      position_q <= '0;
    end else if (ingest_walk_start) begin
      issue_q    <= 1'b1;
      entry_q    <= '0;
      layer_q    <= '0;
      position_q <= '0;
    end else if (error_detect || error_q) begin
      issue_q <= 1'b0;
    end else if (issue_q && advance) begin
      issue_q    <= !final_s0;
      entry_q    <= entry_q + EdgeW'(1);
      layer_q    <= last_s0 ? layer_q + RowW'(1) : layer_q;
      position_q <= last_s0 ? '0 : position_q + DegW'(1);
    end
  end

  // ===========================================================================
  // Table read return
  // ===========================================================================

  logic valid_s1;
  logic first_s1;
  logic last_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      first_s1 <= 1'b0;
      last_s1  <= 1'b0;
    end else if (advance) begin
      valid_s1 <= issue_q;
      if (issue_q) begin
        first_s1 <= first_s0;
        last_s1  <= last_s0;
      end
    end
  end

  // The macro's read data is valid only in the cycle after the read, so it is
  // captured then and taken from the capture when a hold delays the next stage.
  logic          read_issued_q;
  logic          table_perr_q;
  nyl_ct_entry_t table_data_q;
  logic          table_perr_s1;
  nyl_ct_entry_t table_data_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_issued_q <= 1'b0;
    end else begin
      read_issued_q <= ingest_ct_rd_en;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_perr_q <= 1'b0;
      table_data_q <= '0;
    end else if (read_issued_q) begin
      table_perr_q <= ct_ingest_rd_perr;
      table_data_q <= ct_ingest_rd_data;
    end
  end

  assign table_perr_s1 = read_issued_q ? ct_ingest_rd_perr : table_perr_q;
  assign table_data_s1 = read_issued_q ? ct_ingest_rd_data : table_data_q;

  logic              valid_s2;
  logic              first_s2;
  logic              last_s2;
  logic              table_perr_s2;
  logic [  ColW-1:0] column_s2;
  logic [ShiftW-1:0] shift_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2      <= 1'b0;
      first_s2      <= 1'b0;
      last_s2       <= 1'b0;
      table_perr_s2 <= 1'b0;
      column_s2     <= '0;
      shift_s2      <= '0;
    end else if (advance) begin
      valid_s2 <= valid_s1;
      if (valid_s1) begin
        first_s2      <= first_s1;
        last_s2       <= last_s1;
        table_perr_s2 <= table_perr_s1;
        column_s2     <= table_data_s1.column;
        shift_s2      <= table_data_s1.shift;
      end
    end
  end

  // ===========================================================================
  // Bank read
  // ===========================================================================

  // An entry whose column is past the code or whose shift is not below Z
  // fails the job as a copy B error, and its column is not read, because the
  // word belongs to no column of this codeword or lies outside the bank
  logic read_s2;
  logic pass_s2;
  logic range_bad_s2;

  assign range_bad_s2 = (column_s2 > ingest_walk_last_column) ||
      ((ShiftW + 1)'(shift_s2) >= (ShiftW + 1)'(Lanes));
  assign pass_s2 = valid_s2 && advance;
  assign read_s2 = pass_s2 && !table_perr_s2 && !range_bad_s2 && !error_q;
  assign ingest_banks_rd_en = read_s2;
  assign ingest_banks_rd_addr = column_s2;

  logic              valid_s3;
  logic              read_s3;
  logic              first_s3;
  logic              last_s3;
  logic [ShiftW-1:0] shift_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
      read_s3  <= 1'b0;
      first_s3 <= 1'b0;
      last_s3  <= 1'b0;
      shift_s3 <= '0;
    end else begin
      valid_s3 <= pass_s2;
      read_s3  <= read_s2;
      if (pass_s2) begin
        first_s3 <= first_s2;
        last_s3  <= last_s2;
        shift_s3 <= shift_s2;
      end
    end
  end

  // ===========================================================================
  // Parity errors
  // ===========================================================================

  // The bank error belongs to an older entry than a table error seen in the same cycle
  assign error_detect     = (read_s3 && banks_ingest_rd_perr) ||
      (valid_s2 && (table_perr_s2 || range_bad_s2));
  assign error_mem_detect = (read_s3 && banks_ingest_rd_perr) ? MemPosterior : MemCodeB;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q     <= 1'b0;
      error_mem_q <= MemNone;
    end else if (ingest_walk_start) begin
      error_q     <= 1'b0;
      error_mem_q <= MemNone;
    end else if (error_detect && !error_q) begin
      error_q     <= 1'b1;
      error_mem_q <= error_mem_detect;
    end
  end

  // ===========================================================================
  // Sign capture
  // ===========================================================================

  logic [ Lanes-1:0] sign_s3;
  logic [ Lanes-1:0] sign_s4;
  logic              valid_s4;
  logic              first_s4;
  logic              last_s4;
  logic [ShiftW-1:0] shift_s4;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      sign_s3[lane] = read_s3 && banks_ingest_rd_data[lane].post[PostW-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
      first_s4 <= 1'b0;
      last_s4  <= 1'b0;
      shift_s4 <= '0;
    end else begin
      valid_s4 <= valid_s3;
      if (valid_s3) begin
        first_s4 <= first_s3;
        last_s4  <= last_s3;
        shift_s4 <= shift_s3;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      sign_s4 <= sign_s3;
    end
  end

  // ===========================================================================
  // Forward shift
  // ===========================================================================

  logic             valid_s5;
  logic             first_s5;
  logic             last_s5;
  logic             valid_s6;
  logic             first_s6;
  logic             last_s6;
  logic             shift_advance;
  logic [Lanes-1:0] shifted_s6;

  assign shift_advance = valid_s4 || valid_s5;

  nyl_shift #(
      .Lanes  (Lanes),
      .Width  (1),
      .Inverse(1'b0)
  ) u_shift (
      .clk     (clk),
      .rst_n   (rst_n),
      .advance (shift_advance),
      .shift_s0(shift_s4),
      .data_s0 (sign_s4),
      .data_s2 (shifted_s6)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5 <= 1'b0;
      first_s5 <= 1'b0;
      last_s5  <= 1'b0;
      valid_s6 <= 1'b0;
      first_s6 <= 1'b0;
      last_s6  <= 1'b0;
    end else begin
      valid_s5 <= valid_s4;
      valid_s6 <= valid_s5;
      if (valid_s4) begin
        first_s5 <= first_s4;
        last_s5  <= last_s4;
      end
      if (valid_s5) begin
        first_s6 <= first_s5;
        last_s6  <= last_s5;
      end
    end
  end

  // ===========================================================================
  // Layer accumulation
  // ===========================================================================

  logic [Lanes-1:0] syndrome_s7;
  logic             layer_end_s7;

  always_ff @(posedge clk) begin
    if (valid_s6) begin
      syndrome_s7 <= first_s6 ? shifted_s6 : syndrome_s7 ^ shifted_s6;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      layer_end_s7 <= 1'b0;
    end else begin
      layer_end_s7 <= valid_s6 && last_s6;
    end
  end

  // ===========================================================================
  // Counts
  // ===========================================================================

  logic                count_valid_s10;
  logic [  CountW-1:0] count_s10;
  logic [PendingW-1:0] pending_q;
  logic                unsat_any_q;
  logic [  UnsatW-1:0] unsat_q;

  nyl_popcount #(
      .Width (Lanes),
      .CountW(CountW)
  ) u_popcount (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (layer_end_s7),
      .in_bits  (syndrome_s7),
      .out_valid(count_valid_s10),
      .out_count(count_s10)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else if (layer_end_s7 != count_valid_s10) begin
      pending_q <= layer_end_s7 ? pending_q + PendingW'(1) : pending_q - PendingW'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unsat_any_q <= 1'b0;
    end else if (ingest_walk_start) begin
      unsat_any_q <= 1'b0;
    end else if (layer_end_s7) begin
      unsat_any_q <= unsat_any_q || (|syndrome_s7);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unsat_q <= '0;
    end else if (ingest_walk_start) begin
      unsat_q <= '0;
    end else if (count_valid_s10) begin
      unsat_q <= unsat_q + UnsatW'(count_s10);
    end
  end

  // ===========================================================================
  // Completion
  // ===========================================================================

  logic pipe_busy;

  assign pipe_busy = issue_q || valid_s1 || valid_s2 || valid_s3 || valid_s4 || valid_s5
                  || valid_s6 || layer_end_s7 || pending_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else if (ingest_walk_start) begin
      running_q <= 1'b1;
    end else if (walk_ingest_done) begin
      running_q <= 1'b0;
    end
  end

  assign walk_ingest_done     = running_q && !pipe_busy;
  assign walk_ingest_perr     = error_q;
  assign walk_ingest_perr_mem = error_mem_q;
  assign walk_ingest_clean    = !unsat_any_q;
  assign walk_ingest_unsat    = unsat_q;

  // Only the sign bit of each lane is used
  logic unused_rd_data;
  assign unused_rd_data = ^banks_ingest_rd_data;

  logic unused_code_hdr;
  assign unused_code_hdr = ingest_walk_code_hdr.valid ^ (^ingest_walk_code_hdr.cols);

endmodule
