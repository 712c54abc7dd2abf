// Results of the P3 flows of a pass, which the outcome picks from.
interface bt_bank_flow_if #(
    parameter int SETS = 1024
);
  import bt_pkg::*;
  import bt_bank_pkg::*;
  import bt_migrate_pkg::*;

  localparam int SET_W = $clog2(SETS);
  localparam int TAG_W = LINE_ADDR_W - 2 - SET_W;
  localparam int SF_SET_W = SET_W - 2;
  localparam int SF_TAG_W = LINE_ADDR_W - 2 - SF_SET_W;

  // COMPLETIONS
  logic c_ok;
  way_state_t [NUM_WAYS-1:0] c_state;
  logic [NUM_WAYS-1:0][WAY_W-1:0] c_age;
  logic c_fill;
  logic [SF_WAYS-1:0] c_sf_valid;
  logic [SF_WAYS-1:0] c_sf_exclusive;
  logic [SF_WAYS-1:0][NUM_CORES-1:0] c_sf_presence;
  mshr_cmd_t c_mshr_cmd;
  logic c_evict_valid;
  data_source_e c_evict_source;
  logic c_backinv_done;
  egress_alloc_t [NUM_CORES-1:0] c_reply;
  logic c_sram_valid;
  logic c_sram_write;
  logic [1:0] c_sram_way;
  logic c_mram_read;
  logic c_mram_write;
  logic c_mram_full;
  logic [MRAM_WAY_W-1:0] c_mram_way;
  logic [MRAM_TAG_W-1:0] c_mram_tag;
  logic c_write_hit;
  logic c_event_push;
  place_event_t c_event_data;

  // REQUESTS
  logic r_ok;
  blocker_t r_blocker;
  way_state_t [NUM_WAYS-1:0] r_state;
  logic [NUM_WAYS-1:0][WAY_W-1:0] r_age;
  logic [SF_WAYS-1:0] r_sf_valid;
  logic [SF_WAYS-1:0] r_sf_exclusive;
  logic [SF_WAYS-1:0][NUM_CORES-1:0] r_sf_presence;
  logic [SF_WAYS-1:0][SF_TAG_W-1:0] r_sf_tag;
  mshr_cmd_t r_mshr_cmd;
  evict_alloc_t r_evict_alloc;
  logic r_backinv_alloc;
  logic [LINE_ADDR_W-1:0] r_backinv_line;
  logic [NUM_CORES-1:0] r_backinv_pending;
  egress_alloc_t [NUM_CORES-1:0] r_reply;
  logic [NUM_CORES-1:0] r_snoop_mask;
  snp_op_e r_snoop_op;
  logic [NUM_CORES-1:0] r_bi_mask;
  logic r_sram_valid;
  logic r_sram_write;
  logic [1:0] r_sram_way;
  logic r_mram_read;
  logic r_mram_write;
  logic [MRAM_WAY_W-1:0] r_mram_way;
  logic [MRAM_TAG_W-1:0] r_mram_tag;
  logic [1:0] r_event_push;
  place_event_t [1:0] r_event_data;
  logic r_bypass_tick;
  bank_events_t r_events;
  logic r_drop;
  logic r_demote;

  // POWER AND MAINTENANCE PASSES
  logic s_ok;
  way_state_t [NUM_WAYS-1:0] s_state;
  logic [NUM_WAYS-1:0] s_tag_write;
  logic [NUM_WAYS-1:0][TAG_W-1:0] s_tag;
  logic [NUM_WAYS-1:0][SIG_INDEX_W-1:0] s_sig;
  evict_alloc_t s_evict_alloc;
  logic s_sram_valid;
  logic [1:0] s_sram_way;
  logic s_mram_read;
  logic [MRAM_WAY_W-1:0] s_mram_way;
  logic [MRAM_TAG_W-1:0] s_mram_tag;
  logic s_event_push;
  place_event_t s_event_data;
  logic s_backinv_alloc;
  logic s_backinv_clean;
  logic [NUM_CORES-1:0] s_bi_mask;
  logic s_sf_drop;

  // MIGRATION STEPS
  logic m_ok;
  result_e m_result;
  way_state_t [NUM_WAYS-1:0] m_state;
  logic [NUM_WAYS-1:0][WAY_W-1:0] m_age;
  logic [NUM_WAYS-1:0] m_tag_write;
  logic [NUM_WAYS-1:0][TAG_W-1:0] m_tag;
  logic [NUM_WAYS-1:0][SIG_INDEX_W-1:0] m_sig;
  evict_alloc_t m_evict_alloc;
  logic m_sram_valid;
  logic m_sram_write;
  logic [1:0] m_sram_way;
  logic m_mram_read;
  logic m_mram_write;
  logic [MRAM_WAY_W-1:0] m_mram_way;
  logic [MRAM_TAG_W-1:0] m_mram_tag;
  logic m_event_push;
  place_event_t m_event_data;
  logic m_cold_write;

  modport outcome(
      input c_ok,
      input c_state,
      input c_age,
      input c_fill,
      input c_sf_valid,
      input c_sf_exclusive,
      input c_sf_presence,
      input c_mshr_cmd,
      input c_evict_valid,
      input c_evict_source,
      input c_backinv_done,
      input c_reply,
      input c_sram_valid,
      input c_sram_write,
      input c_sram_way,
      input c_mram_read,
      input c_mram_write,
      input c_mram_full,
      input c_mram_way,
      input c_mram_tag,
      input c_write_hit,
      input c_event_push,
      input c_event_data,
      input r_ok,
      input r_blocker,
      input r_state,
      input r_age,
      input r_sf_valid,
      input r_sf_exclusive,
      input r_sf_presence,
      input r_sf_tag,
      input r_mshr_cmd,
      input r_evict_alloc,
      input r_backinv_alloc,
      input r_backinv_line,
      input r_backinv_pending,
      input r_reply,
      input r_snoop_mask,
      input r_snoop_op,
      input r_bi_mask,
      input r_sram_valid,
      input r_sram_write,
      input r_sram_way,
      input r_mram_read,
      input r_mram_write,
      input r_mram_way,
      input r_mram_tag,
      input r_event_push,
      input r_event_data,
      input r_bypass_tick,
      input r_events,
      input r_drop,
      input r_demote,
      input s_ok,
      input s_state,
      input s_tag_write,
      input s_tag,
      input s_sig,
      input s_evict_alloc,
      input s_sram_valid,
      input s_sram_way,
      input s_mram_read,
      input s_mram_way,
      input s_mram_tag,
      input s_event_push,
      input s_event_data,
      input s_backinv_alloc,
      input s_backinv_clean,
      input s_bi_mask,
      input s_sf_drop,
      input m_ok,
      input m_result,
      input m_state,
      input m_age,
      input m_tag_write,
      input m_tag,
      input m_sig,
      input m_evict_alloc,
      input m_sram_valid,
      input m_sram_write,
      input m_sram_way,
      input m_mram_read,
      input m_mram_write,
      input m_mram_way,
      input m_mram_tag,
      input m_event_push,
      input m_event_data,
      input m_cold_write
  );

endinterface
