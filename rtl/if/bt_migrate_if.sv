// Bank pipeline to migration engine: requests from P4, steps into P0, results, lookups.
interface bt_migrate_if #(
    parameter int SET_W = 10,
    parameter int TAG_W = 22
);
  import bt_pkg::*;

  localparam int BUFFER_W = $clog2(MIGRATE_BUFFERS);
  localparam int FREE_W = $clog2(MIGRATE_BUFFERS + 1);
  localparam int KEY_W = TAG_W + SET_W;  // line address above the bank bits

  // REQUESTS FROM P4
  // The cold line goes to MRAM and the hot line to SRAM.
  logic req_valid;
  logic req_ready;
  logic req_demote;
  logic [SET_W-1:0] req_set;
  logic [CORE_W-1:0] req_core;
  logic [WAY_W-1:0] req_mram_way;  // swap: way of the hot line
  logic [WAY_W-1:0] req_sram_way;  // swap: partner way
  logic [TAG_W-1:0] req_hot_tag;
  logic req_cold_valid;  // swap: the partner way holds a line
  logic [TAG_W-1:0] req_cold_tag;
  logic [SIG_INDEX_W-1:0] req_cold_sig;  // demotion only
  way_state_t req_cold_state;  // demotion only
  logic [LINE_W-1:0] req_cold_data;  // demotion only
  logic [FREE_W-1:0] free_count;

  // STEPS INTO P0
  logic step_valid;
  logic step_ready;
  logic [1:0] step_kind;  // bt_migrate_pkg::step_e
  logic [BUFFER_W-1:0] step_buffer;
  logic [SET_W-1:0] step_set;
  logic [CORE_W-1:0] step_core;
  logic [WAY_W-1:0] step_mram_way;
  logic [WAY_W-1:0] step_sram_way;
  logic [TAG_W-1:0] step_hot_tag;
  logic step_cold_valid;
  logic [TAG_W-1:0] step_cold_tag;
  logic [SIG_INDEX_W-1:0] step_cold_sig;
  way_state_t step_cold_state;
  logic [LINE_W-1:0] step_data;  // swap commit: hot line, else cold line

  // RESULTS FROM P4
  logic done_valid;
  logic [BUFFER_W-1:0] done_buffer;
  logic [1:0] done_result;  // bt_migrate_pkg::result_e
  logic [LINE_W-1:0] done_data;  // read step: the partner line
  logic done_error;  // read step: partner uncorrectable

  // MRAM READ OF THE HOT LINE
  logic rsp_valid;
  logic [BUFFER_W-1:0] rsp_buffer;
  logic [LINE_W-1:0] rsp_data;
  logic rsp_error;  // uncorrectable

  // P1 LOOKUP
  logic [KEY_W-1:0] lookup_key;
  logic [MIGRATE_BUFFERS-1:0] lookup_line;  // the line is in the buffer
  logic [MIGRATE_BUFFERS-1:0] lookup_set;  // the buffer holds the line's set
  logic lookup_data_valid;
  logic [LINE_W-1:0] lookup_data;
  logic [SIG_INDEX_W-1:0] lookup_sig;  // signature of a demoted line

  // P3 BUSY WAYS
  logic [SET_W-1:0] busy_set;
  logic [NUM_WAYS-1:0] busy_ways;

  // BUFFER STATE
  logic [MIGRATE_BUFFERS-1:0] buffer_valid;
  logic [MIGRATE_BUFFERS-1:0] hot_valid;
  logic [MIGRATE_BUFFERS-1:0][KEY_W-1:0] hot_key;
  logic [MIGRATE_BUFFERS-1:0] cold_valid;
  logic [MIGRATE_BUFFERS-1:0][KEY_W-1:0] cold_key;
  logic [MIGRATE_BUFFERS-1:0][LINE_W-1:0] cold_data;  // read by a swap commit in P4
  logic [SRAM_WAYS-1:0] sram_named;  // named by a swap, for pair_busy
  logic [MIGRATE_BUFFERS-1:0] released;  // buffer freed this cycle
  logic idle;
  logic migration;  // a migration committed

  // CONTROL
  logic over_threshold;  // from the MRAM controller

  modport bank(
      output req_valid,
      input req_ready,
      output req_demote,
      output req_set,
      output req_core,
      output req_mram_way,
      output req_sram_way,
      output req_hot_tag,
      output req_cold_valid,
      output req_cold_tag,
      output req_cold_sig,
      output req_cold_state,
      output req_cold_data,
      input free_count,
      input step_valid,
      output step_ready,
      input step_kind,
      input step_buffer,
      input step_set,
      input step_core,
      input step_mram_way,
      input step_sram_way,
      input step_hot_tag,
      input step_cold_valid,
      input step_cold_tag,
      input step_cold_sig,
      input step_cold_state,
      input step_data,
      output done_valid,
      output done_buffer,
      output done_result,
      output done_data,
      output done_error,
      output rsp_valid,
      output rsp_buffer,
      output rsp_data,
      output rsp_error,
      output lookup_key,
      input lookup_line,
      input lookup_set,
      input lookup_data_valid,
      input lookup_data,
      input lookup_sig,
      output busy_set,
      input busy_ways,
      input buffer_valid,
      input hot_valid,
      input hot_key,
      input cold_valid,
      input cold_key,
      input cold_data,
      input sram_named,
      input released,
      input idle,
      input migration,
      output over_threshold
  );

  modport engine(
      input req_valid,
      output req_ready,
      input req_demote,
      input req_set,
      input req_core,
      input req_mram_way,
      input req_sram_way,
      input req_hot_tag,
      input req_cold_valid,
      input req_cold_tag,
      input req_cold_sig,
      input req_cold_state,
      input req_cold_data,
      output free_count,
      output step_valid,
      input step_ready,
      output step_kind,
      output step_buffer,
      output step_set,
      output step_core,
      output step_mram_way,
      output step_sram_way,
      output step_hot_tag,
      output step_cold_valid,
      output step_cold_tag,
      output step_cold_sig,
      output step_cold_state,
      output step_data,
      input done_valid,
      input done_buffer,
      input done_result,
      input done_data,
      input done_error,
      input rsp_valid,
      input rsp_buffer,
      input rsp_data,
      input rsp_error,
      input lookup_key,
      output lookup_line,
      output lookup_set,
      output lookup_data_valid,
      output lookup_data,
      output lookup_sig,
      input busy_set,
      output busy_ways,
      output buffer_valid,
      output hot_valid,
      output hot_key,
      output cold_valid,
      output cold_key,
      output cold_data,
      output sram_named,
      output released,
      output idle,
      output migration,
      input over_threshold
  );

endinterface
