// =============================================================================
// nyl_trk_est_pkg.sv
// Estimator widths and page sums
// =============================================================================

package nyl_trk_est_pkg;

  import nyl_trk_pkg::*;

  // ===========================================================================
  // Widths
  // ===========================================================================

  localparam int unsigned TrkLogW = 12;
  localparam int unsigned TrkXW = 13;
  localparam int unsigned TrkZIdxW = 8;
  localparam int unsigned TrkZW = 12;

  // One doubling in the logarithm's Q4.8 scale, so that a missing side is
  // significant only where the other population would have given twice the
  // minimum count
  localparam logic [TrkLogW-1:0] TrkSigMargin = 12'd256;
  localparam int unsigned TrkKW = 3;
  localparam int unsigned TrkLevelW = 3;
  localparam int unsigned TrkEstW = 12;

  // Page sums of one kind of side
  localparam int unsigned TrkSumTW = 11;
  localparam int unsigned TrkSumZW = 14;
  localparam int unsigned TrkSumQW = 17;
  localparam int unsigned TrkSumPW = 21;

  // Common-slope fit
  localparam int unsigned TrkSxxW = 21;
  localparam int unsigned TrkSxzW = 25;
  localparam int unsigned TrkNumW = 29;
  localparam int unsigned TrkDenW = 24;
  localparam int unsigned TrkTsumW = 15;
  localparam int unsigned TrkZsumW = 18;
  localparam int unsigned TrkDividendW = 46;
  localparam int unsigned TrkDivisorW = 34;
  localparam int unsigned TrkQuotW = 12;

  // Context-sigma product, taken from the fit's multiplier
  localparam int unsigned TrkSigmaProdW = TrkSigmaW + TrkXW + 1;

  typedef logic signed [TrkZW-1:0] nyl_trk_z_t;
  typedef logic signed [TrkEstW-1:0] nyl_trk_est_t;

  // Sums over the used sides of one kind
  typedef struct packed {
    logic [TrkKW-1:0]           k;
    logic signed [TrkSumTW-1:0] t;
    logic signed [TrkSumZW-1:0] z;
    logic [TrkSumQW-1:0]        q;
    logic signed [TrkSumPW-1:0] p;
  } nyl_trk_est_kind_t;

  // Sums of a page, with the sides nearest the crossing and the
  // significance of a one-sided page
  typedef struct packed {
    nyl_trk_est_kind_t side10;
    nyl_trk_est_kind_t side01;
    logic              sig10;
    logic              sig01;
    nyl_trk_dac_t      t_a;
    nyl_trk_z_t        z_a;
    nyl_trk_dac_t      t_b;
    nyl_trk_z_t        z_b;
  } nyl_trk_est_sums_t;

  // Product with a count of used sides, 0 to 7, as two adds
  localparam int unsigned TrkTimesKW = 36;

  function automatic logic signed [TrkTimesKW-1:0] nyl_trk_times_k(
      logic signed [TrkTimesKW-1:0] value, logic [TrkKW-1:0] k);
    logic signed [TrkTimesKW-1:0] sum;
    sum = k[0] ? value : '0;
    if (k[1]) sum = sum + (value <<< 1);
    if (k[2]) sum = sum + (value <<< 2);
    return sum;
  endfunction

endpackage
