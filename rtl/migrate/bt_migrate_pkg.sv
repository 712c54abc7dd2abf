// Steps, results and buffer phases of the migration engine.
package bt_migrate_pkg;

  localparam int RETRY_GAP = 8;  // cycles between a retried step and its next offer
  localparam int BACKOFF_LIMIT = 512;  // cycles a commit waits above the write-queue threshold
  localparam int GAP_W = $clog2(RETRY_GAP + 1);
  localparam int BACKOFF_W = $clog2(BACKOFF_LIMIT + 1);

  typedef enum logic [1:0] {
    STEP_READ    = 2'd0,  // swap: read both lines into the buffer
    STEP_SWAP    = 2'd1,  // swap commit
    STEP_DEMOTE  = 2'd2,  // demotion commit
    STEP_GIVE_UP = 2'd3   // demotion given up: write back or drop the line
  } step_e;

  typedef enum logic [1:0] {
    RESULT_DONE   = 2'd0,
    RESULT_RETRY  = 2'd1,
    RESULT_CANCEL = 2'd2
  } result_e;

  typedef enum logic [2:0] {
    PHASE_FREE         = 3'd0,
    PHASE_READ         = 3'd1,  // read step wanted
    PHASE_READ_SENT    = 3'd2,
    PHASE_DATA         = 3'd3,  // waiting for the MRAM line
    PHASE_COMMIT       = 3'd4,  // commit wanted, held above the threshold
    PHASE_COMMIT_SENT  = 3'd5,
    PHASE_GIVE_UP      = 3'd6,
    PHASE_GIVE_UP_SENT = 3'd7
  } phase_e;

  function automatic logic phase_sent(input phase_e phase);
    return phase == PHASE_READ_SENT || phase == PHASE_COMMIT_SENT || phase == PHASE_GIVE_UP_SENT;
  endfunction

endpackage
