// Flat-ported view of bt_migrate for unit lint and elaboration.
module bt_migrate_flat
  import bt_pkg::*;
#(
    parameter int SETS = 1024,
    localparam int SET_W = $clog2(SETS),
    localparam int TAG_W = LINE_ADDR_W - 2 - SET_W,
    localparam int BUFFER_W = $clog2(MIGRATE_BUFFERS),
    localparam int FREE_W = $clog2(MIGRATE_BUFFERS + 1),
    localparam int KEY_W = TAG_W + SET_W
) (
    input logic clk,
    input logic rst_n,
    input logic req_valid,
    output logic req_ready,
    input logic req_demote,
    input logic [SET_W-1:0] req_set,
    input logic [CORE_W-1:0] req_core,
    input logic [WAY_W-1:0] req_mram_way,
    input logic [WAY_W-1:0] req_sram_way,
    input logic [TAG_W-1:0] req_hot_tag,
    input logic req_cold_valid,
    input logic [TAG_W-1:0] req_cold_tag,
    input logic [SIG_INDEX_W-1:0] req_cold_sig,
    input way_state_t req_cold_state,
    input logic [LINE_W-1:0] req_cold_data,
    output logic [FREE_W-1:0] free_count,
    output logic step_valid,
    input logic step_ready,
    output logic [1:0] step_kind,
    output logic [BUFFER_W-1:0] step_buffer,
    output logic [SET_W-1:0] step_set,
    output logic [CORE_W-1:0] step_core,
    output logic [WAY_W-1:0] step_mram_way,
    output logic [WAY_W-1:0] step_sram_way,
    output logic [TAG_W-1:0] step_hot_tag,
    output logic step_cold_valid,
    output logic [TAG_W-1:0] step_cold_tag,
    output logic [SIG_INDEX_W-1:0] step_cold_sig,
    output way_state_t step_cold_state,
    output logic [LINE_W-1:0] step_data,
    input logic done_valid,
    input logic [BUFFER_W-1:0] done_buffer,
    input logic [1:0] done_result,
    input logic [LINE_W-1:0] done_data,
    input logic done_error,
    input logic rsp_valid,
    input logic [BUFFER_W-1:0] rsp_buffer,
    input logic [LINE_W-1:0] rsp_data,
    input logic rsp_error,
    input logic [KEY_W-1:0] lookup_key,
    output logic [MIGRATE_BUFFERS-1:0] lookup_line,
    output logic [MIGRATE_BUFFERS-1:0] lookup_set,
    output logic lookup_data_valid,
    output logic [LINE_W-1:0] lookup_data,
    input logic [SET_W-1:0] busy_set,
    output logic [NUM_WAYS-1:0] busy_ways,
    output logic [MIGRATE_BUFFERS-1:0] buffer_valid,
    output logic [MIGRATE_BUFFERS-1:0] hot_valid,
    output logic [MIGRATE_BUFFERS-1:0][KEY_W-1:0] hot_key,
    output logic [MIGRATE_BUFFERS-1:0] cold_valid,
    output logic [MIGRATE_BUFFERS-1:0][KEY_W-1:0] cold_key,
    output logic [MIGRATE_BUFFERS-1:0][LINE_W-1:0] cold_data,
    output logic [SRAM_WAYS-1:0] sram_named,
    output logic [MIGRATE_BUFFERS-1:0] released,
    output logic idle,
    output logic migration,
    input logic over_threshold
);

  bt_migrate_if #(
      .SET_W(SET_W),
      .TAG_W(TAG_W)
  ) mig_if ();

  assign mig_if.req_valid = req_valid;
  assign req_ready = mig_if.req_ready;
  assign mig_if.req_demote = req_demote;
  assign mig_if.req_set = req_set;
  assign mig_if.req_core = req_core;
  assign mig_if.req_mram_way = req_mram_way;
  assign mig_if.req_sram_way = req_sram_way;
  assign mig_if.req_hot_tag = req_hot_tag;
  assign mig_if.req_cold_valid = req_cold_valid;
  assign mig_if.req_cold_tag = req_cold_tag;
  assign mig_if.req_cold_sig = req_cold_sig;
  assign mig_if.req_cold_state = req_cold_state;
  assign mig_if.req_cold_data = req_cold_data;
  assign free_count = mig_if.free_count;
  assign step_valid = mig_if.step_valid;
  assign mig_if.step_ready = step_ready;
  assign step_kind = mig_if.step_kind;
  assign step_buffer = mig_if.step_buffer;
  assign step_set = mig_if.step_set;
  assign step_core = mig_if.step_core;
  assign step_mram_way = mig_if.step_mram_way;
  assign step_sram_way = mig_if.step_sram_way;
  assign step_hot_tag = mig_if.step_hot_tag;
  assign step_cold_valid = mig_if.step_cold_valid;
  assign step_cold_tag = mig_if.step_cold_tag;
  assign step_cold_sig = mig_if.step_cold_sig;
  assign step_cold_state = mig_if.step_cold_state;
  assign step_data = mig_if.step_data;
  assign mig_if.done_valid = done_valid;
  assign mig_if.done_buffer = done_buffer;
  assign mig_if.done_result = done_result;
  assign mig_if.done_data = done_data;
  assign mig_if.done_error = done_error;
  assign mig_if.rsp_valid = rsp_valid;
  assign mig_if.rsp_buffer = rsp_buffer;
  assign mig_if.rsp_data = rsp_data;
  assign mig_if.rsp_error = rsp_error;
  assign mig_if.lookup_key = lookup_key;
  assign lookup_line = mig_if.lookup_line;
  assign lookup_set = mig_if.lookup_set;
  assign lookup_data_valid = mig_if.lookup_data_valid;
  assign lookup_data = mig_if.lookup_data;
  assign mig_if.busy_set = busy_set;
  assign busy_ways = mig_if.busy_ways;
  assign buffer_valid = mig_if.buffer_valid;
  assign hot_valid = mig_if.hot_valid;
  assign hot_key = mig_if.hot_key;
  assign cold_valid = mig_if.cold_valid;
  assign cold_key = mig_if.cold_key;
  assign cold_data = mig_if.cold_data;
  assign sram_named = mig_if.sram_named;
  assign released = mig_if.released;
  assign idle = mig_if.idle;
  assign migration = mig_if.migration;
  assign mig_if.over_threshold = over_threshold;

  bt_migrate #(
      .SETS(SETS)
  ) u_migrate (
      .clk   (clk),
      .rst_n (rst_n),
      .mig_if(mig_if.engine)
  );

endmodule
