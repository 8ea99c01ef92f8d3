// =============================================================================
// nyl_trk_model_pkg.sv
// Tracking engine reference model and page model
// =============================================================================

package nyl_trk_model_pkg;

  import nyl_trk_pkg::*;

  // ===========================================================================
  // Types
  // ===========================================================================

  // One block column of decoded bits or of one sense plane
  typedef bit [TrkLanes-1:0] nyl_trk_beat_t;

  typedef enum int {
    TrkSubmitAccepted = 0,
    TrkSubmitFull     = 1,
    TrkSubmitTag      = 2,
    TrkSubmitRange    = 3
  } nyl_trk_submit_e;

  // How the offered job leaves the input
  typedef enum int {
    TrkFrameCounted     = 0,
    TrkFrameWrongLength = 1,
    TrkFrameAborted     = 2
  } nyl_trk_frame_e;

  `include "nyl_trk_model_page.svh"
  `include "nyl_trk_model_est.svh"
  `include "nyl_trk_model_engine.svh"

endpackage
