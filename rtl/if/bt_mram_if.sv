// Bank to MRAM controller: tagged line reads, queued line writes and retirement requests.
interface bt_mram_if #(
    parameter int SET_W = 10,
    parameter int TAG_W = 6
);
  import bt_pkg::*;

  localparam int SPACE_W = $clog2(MRAM_WQ_ENTRIES + 1);

  // READS
  logic                  rd_valid;
  logic [     SET_W-1:0] rd_set;
  logic [MRAM_WAY_W-1:0] rd_way;
  logic [     TAG_W-1:0] rd_tag;
  logic [   SPACE_W-1:0] rd_space;  // free read-queue slots, registered

  logic                  rsp_valid;
  logic [     TAG_W-1:0] rsp_tag;
  logic [    LINE_W-1:0] rsp_data;
  ecc_status_e           rsp_status;
  logic [          15:0] rsp_syndrome;  // BCH syndrome bits of an error response

  // WRITES
  logic                  wr_valid;
  logic [     SET_W-1:0] wr_set;
  logic [MRAM_WAY_W-1:0] wr_way;
  logic [    LINE_W-1:0] wr_data;
  logic                  wr_full;  // fill: write every word, no compare
  logic [   SPACE_W-1:0] wr_space;  // free write-queue entries, registered

  logic [   SPACE_W-1:0] occupancy;
  logic                  over_threshold;

  // RETIREMENT
  logic                  retire_valid;
  logic                  retire_ready;
  logic [     SET_W-1:0] retire_set;
  logic [MRAM_WAY_W-1:0] retire_way;
  logic [    LINE_W-1:0] retire_data;

  // CONFIGURATION
  logic [           4:0] threshold;
  logic [           2:0] retry_limit;

  modport bank(
      output rd_valid,
      output rd_set,
      output rd_way,
      output rd_tag,
      input rd_space,
      input rsp_valid,
      input rsp_tag,
      input rsp_data,
      input rsp_status,
      input rsp_syndrome,
      output wr_valid,
      output wr_set,
      output wr_way,
      output wr_data,
      output wr_full,
      input wr_space,
      input occupancy,
      input over_threshold,
      input retire_valid,
      output retire_ready,
      input retire_set,
      input retire_way,
      input retire_data,
      output threshold,
      output retry_limit
  );

  modport ctrl(
      input rd_valid,
      input rd_set,
      input rd_way,
      input rd_tag,
      output rd_space,
      output rsp_valid,
      output rsp_tag,
      output rsp_data,
      output rsp_status,
      output rsp_syndrome,
      input wr_valid,
      input wr_set,
      input wr_way,
      input wr_data,
      input wr_full,
      output wr_space,
      output occupancy,
      output over_threshold,
      output retire_valid,
      input retire_ready,
      output retire_set,
      output retire_way,
      output retire_data,
      input threshold,
      input retry_limit
  );

endinterface
