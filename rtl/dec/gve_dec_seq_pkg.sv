// Decision sequencer states

package gve_dec_seq_pkg;

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_START,
    ST_RESET,
    ST_SNAP_CTU,
    ST_MARK_CTU,
    ST_QUAD_START,
    ST_SNAP_QUAD,
    ST_MARK_QUAD,
    ST_CU_START,
    ST_CU_ISSUE,
    ST_CU_WAIT,
    ST_QUAD_WAIT,
    ST_QUAD_DRAIN,
    ST_QUAD_REGEN,
    ST_QUAD_REGEN_WAIT,
    ST_QUAD_NEXT,
    ST_CTU_WAIT,
    ST_CTU_DRAIN,
    ST_CTU_REGEN,
    ST_CTU_REGEN_WAIT,
    ST_DRAIN,
    ST_COMMIT_REGION,
    ST_COMMIT_CTU
  } dec_state_e;

endpackage
