// Bank to power sequencer: idle status, way-pair drain, quiesce, steps and tag-row access.
interface bt_pwr_if #(
    parameter int SET_W = 10,
    parameter int TAG_W = 22
);
  import bt_pkg::*;


  // IDLE
  logic                                 bank_idle;  // nothing queued, in flight or in the MRAM queue
  logic                                 wake;  // bank clock must run this cycle

  // WAY PAIRS
  logic [     SRAM_PAIRS-1:0]           pair_off_req;  // out of allocation, swap and demotion
  logic [     SRAM_PAIRS-1:0]           pair_busy;  // a fill, migration or WriteBack names a way

  // QUIESCE
  logic                                 quiesce_req;  // take no core request, finish the rest
  logic                                 quiesced;  // nothing in flight, MRAM write queue empty
  logic                                 sf_empty;  // the snoop filter lists no line
  logic                                 restore_busy;  // hold bank_ready low until restore ends

  // STEPS
  // Set/way passes run by the sequencer, with the encoding of maint_op_e.
  logic                                 step_valid;
  logic                                 step_ready;
  maint_op_e                            step_op;
  logic [          SET_W-1:0]           step_set;
  logic [          WAY_W-1:0]           step_way;
  logic                                 steps_idle;  // no write-back caused by a step is outstanding

  // TAG ROWS
  // The MRAM ways of one set, way 4 in element 0.
  logic                                 tag_rd_valid;
  logic                                 tag_rd_ready;
  logic [          SET_W-1:0]           tag_rd_set;
  logic                                 tag_rsp_valid;
  logic [      MRAM_WAYS-1:0][TAG_W-1:0] tag_rsp_tag;
  logic [      MRAM_WAYS-1:0]           tag_rsp_line_valid;
  logic [      MRAM_WAYS-1:0]           tag_rsp_dirty;
  logic [      MRAM_WAYS-1:0]           tag_rsp_poison;
  logic [      MRAM_WAYS-1:0]           tag_rsp_retired;

  logic                                 tag_wr_valid;
  logic                                 tag_wr_ready;
  logic [          SET_W-1:0]           tag_wr_set;
  logic [      MRAM_WAYS-1:0][TAG_W-1:0] tag_wr_tag;
  logic [      MRAM_WAYS-1:0]           tag_wr_line_valid;
  logic [      MRAM_WAYS-1:0]           tag_wr_dirty;
  logic [      MRAM_WAYS-1:0]           tag_wr_poison;
  logic [      MRAM_WAYS-1:0]           tag_wr_retired;

  modport bank(
      output bank_idle,
      input wake,
      input pair_off_req,
      output pair_busy,
      input quiesce_req,
      output quiesced,
      output sf_empty,
      input restore_busy,
      input step_valid,
      output step_ready,
      input step_op,
      input step_set,
      input step_way,
      output steps_idle,
      input tag_rd_valid,
      output tag_rd_ready,
      input tag_rd_set,
      output tag_rsp_valid,
      output tag_rsp_tag,
      output tag_rsp_line_valid,
      output tag_rsp_dirty,
      output tag_rsp_poison,
      output tag_rsp_retired,
      input tag_wr_valid,
      output tag_wr_ready,
      input tag_wr_set,
      input tag_wr_tag,
      input tag_wr_line_valid,
      input tag_wr_dirty,
      input tag_wr_poison,
      input tag_wr_retired
  );

  modport pwr(
      input bank_idle,
      output wake,
      output pair_off_req,
      input pair_busy,
      output quiesce_req,
      input quiesced,
      input sf_empty,
      output restore_busy,
      output step_valid,
      input step_ready,
      output step_op,
      output step_set,
      output step_way,
      input steps_idle,
      output tag_rd_valid,
      input tag_rd_ready,
      output tag_rd_set,
      input tag_rsp_valid,
      input tag_rsp_tag,
      input tag_rsp_line_valid,
      input tag_rsp_dirty,
      input tag_rsp_poison,
      input tag_rsp_retired,
      output tag_wr_valid,
      input tag_wr_ready,
      output tag_wr_set,
      output tag_wr_tag,
      output tag_wr_line_valid,
      output tag_wr_dirty,
      output tag_wr_poison,
      output tag_wr_retired
  );

endinterface
