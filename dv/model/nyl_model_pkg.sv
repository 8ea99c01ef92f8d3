// =============================================================================
// nyl_model_pkg.sv
// Bit-exact reference model and channel models
// =============================================================================

package nyl_model_pkg;

  timeunit 1ns; timeprecision 1ps;

  // ===========================================================================
  // Code limits
  // ===========================================================================

  localparam int MaxLanes = 256;
  localparam int MaxRows = 20;
  localparam int MaxCols = 152;
  localparam int MaxDegree = 40;
  localparam int MaxEdges = 800;
  localparam int MaxBits = MaxCols * MaxLanes;

  // ===========================================================================
  // Fixed point
  // ===========================================================================

  localparam int PosteriorMax = 127;
  localparam int MagnitudeMax = 31;
  localparam int NumLlr = 8;
  localparam int NumThresholds = 4;
  localparam int CrcBytes = 4;

  // ===========================================================================
  // Types
  // ===========================================================================

  // One block column of one sense plane or of hard decisions, low Z bits used
  typedef bit [MaxLanes-1:0] nyl_beat_t;

  typedef enum bit [2:0] {
    DecSuccess     = 3'd0,
    DecCrcFail     = 3'd1,
    DecLimit       = 3'd2,
    DecStall       = 3'd3,
    DecAborted     = 3'd4,
    DecParityError = 3'd5,
    DecInputError  = 3'd6
  } nyl_decode_status_e;

  `include "nyl_model_code.svh"
  `include "nyl_model_channel.svh"
  `include "nyl_model_decoder.svh"

endpackage
