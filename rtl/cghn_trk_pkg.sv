// ============================================================================
// cghn_trk_pkg.sv : tracker entry phases and admission modes
// ============================================================================

package cghn_trk_pkg;

  import cghn_pkg::*;

  // ==========================================================================
  // Entry phase
  // ==========================================================================

  typedef enum logic [2:0] {
    PH_FREE   = 3'd0,
    PH_CHAIN  = 3'd1,
    PH_PARK   = 3'd2,
    PH_WAKE   = 3'd3,
    PH_QUEUED = 3'd4,
    PH_LOOKUP = 3'd5,
    PH_RETRY  = 3'd6,
    PH_RUN    = 3'd7
  } trk_phase_e;

  typedef enum logic [1:0] {
    KIND_REQ     = 2'd0,
    KIND_BACKINV = 2'd1,
    KIND_SCRUB   = 2'd2
  } trk_kind_e;

  // Where an admitted or retried entry goes next
  typedef enum logic [1:0] {
    MODE_LOOKUP = 2'd0,
    MODE_CHAIN  = 2'd1,
    MODE_PARK   = 2'd2,
    MODE_WAKE   = 2'd3
  } trk_mode_e;

  // ==========================================================================
  // Channel payloads
  // ==========================================================================

  typedef struct packed {
    trk_t       trk_idx;
    line_t      line;
    way_t       way;
    sf_update_t update;
  } trk_update_t;

  // Request read back from the replay queue
  typedef struct packed {
    trk_t    trk_idx;
    cl_t     cluster;
    req_op_e op;
    line_t   line;
  } trk_replay_t;

  localparam int SYND_CL_W = 4;
  localparam int SYND_IDENT_W = 12;

  typedef logic [SYND_IDENT_W-1:0] synd_ident_t;

endpackage
