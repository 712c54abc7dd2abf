// Types shared by the MRAM controller and its sub-array engines.
package bt_mramc_pkg;

  // Cycles a sub-array engine waits behind reads before its next command takes the macro.
  localparam int WRITE_WAIT_LIMIT = 16;

  // WRITE-QUEUE ENTRY
  typedef enum logic [1:0] {
    ENTRY_QUEUED = 2'd0,  // merges allowed
    ENTRY_ACTIVE = 2'd1,  // owned by its sub-array engine
    ENTRY_RETIRE = 2'd2   // waiting for the retirement handshake
  } entry_state_e;

  // END OF AN ATTEMPT
  typedef enum logic [1:0] {
    FINISH_FREE    = 2'd0,  // verified, or dropped with no changed word
    FINISH_REQUEUE = 2'd1,  // newer data arrived, start again
    FINISH_RETIRE  = 2'd2   // retry limit reached
  } finish_e;

endpackage
