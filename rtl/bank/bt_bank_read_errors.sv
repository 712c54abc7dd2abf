// Error reports of the P3 row read and of the SRAM line read, for the error log.
module bt_bank_read_errors
  import bt_pkg::*;
  import bt_bank_pkg::*;
#(
    parameter int SETS = 1024,
    localparam int SET_W = $clog2(SETS),
    localparam int TAG_W = LINE_ADDR_W - 2 - SET_W,
    localparam int SF_SET_W = SET_W - 2,
    localparam int SF_TAG_W = LINE_ADDR_W - 2 - SF_SET_W
) (
    input logic clk,
    input logic rst_n,
    input logic [BANK_W-1:0] bank_id,  // constant, tied off in bt_l2

    // P3 row read
    input logic                                 p3_valid,
    input logic [LINE_ADDR_W-1:0]               p3_line,
    input logic [   NUM_WAYS-1:0][   TAG_W-1:0] row_tag,
    input logic [   NUM_WAYS-1:0]               row_tag_corrected,
    input logic [   NUM_WAYS-1:0]               row_tag_uncorrectable,
    input logic [   NUM_WAYS-1:0][        15:0] row_tag_syndrome,
    input logic [   NUM_WAYS-1:0]               row_state_way_corrected,
    input logic [   NUM_WAYS-1:0]               row_state_way_uncorrectable,
    input logic [   NUM_WAYS-1:0][        15:0] row_state_syndrome,
    input logic [    SF_WAYS-1:0][SF_TAG_W-1:0] sf_tag,
    input logic [    SF_WAYS-1:0]               sf_entry_corrected,
    input logic [    SF_WAYS-1:0]               sf_entry_uncorrectable,
    input logic [    SF_WAYS-1:0][        15:0] sf_entry_syndrome,

    // SRAM line read in P4 and checked in P5
    input logic        sram_valid,
    input logic        sram_write,
    input logic [ 1:0] sram_way,
    input logic        sram_corrected,
    input logic        sram_uncorrectable,
    input logic [15:0] sram_syndrome,

    // P5 pass and its decision
    // Records arrive whole, and only the line and source fields are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input pass_t        p5_pass,
    input evict_alloc_t p5_evict_alloc,
    input mshr_cmd_t    p5_mshr_cmd,
    input migrate_req_t p5_migrate_req,
    /* verilator lint_on UNUSEDSIGNAL */

    // reports
    output err_report_t row_error,
    output err_report_t sram_error,
    output logic        sram_demand
);

  // Set helpers take the whole line address and keep only the index bits.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SF_SET_W-1:0] sf_set_of(input logic [LINE_ADDR_W-1:0] line);
    return line[2+:SF_SET_W];
  endfunction

  function automatic logic [SET_W-1:0] set_of(input logic [LINE_ADDR_W-1:0] line);
    return line[2+:SET_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ERRORS FOR THE LOG
  // The row report is built in P3 and registered. It names the first way or filter entry with
  // an error and its syndrome, and a corrected tag or filter entry also names its line.
  // Uncorrectable tag, way-state and filter entries are fatal.
  err_report_t p3_row_error;
  logic p5_sram_read;
  logic [1:0] p5_sram_way;

  always_comb begin
    p3_row_error = '0;
    p3_row_error.line = line_of({TAG_W'(0), set_of(p3_line)}, bank_id);
    if (row_tag_uncorrectable != '0 || row_state_way_uncorrectable != '0) begin
      p3_row_error.valid = 1'b1;
      p3_row_error.kind  = ERR_FATAL;
      p3_row_error.store = ERR_STORE_TAG;
      if (row_tag_uncorrectable != '0) begin
        for (int w = NUM_WAYS - 1; w >= 0; w--) begin
          if (row_tag_uncorrectable[w]) begin
            p3_row_error.way = WAY_W'(w);
            p3_row_error.syndrome = row_tag_syndrome[w];
          end
        end
      end else begin
        for (int w = NUM_WAYS - 1; w >= 0; w--) begin
          if (row_state_way_uncorrectable[w]) begin
            p3_row_error.way = WAY_W'(w);
            p3_row_error.syndrome = row_state_syndrome[w];
          end
        end
      end
    end else if (sf_entry_uncorrectable != '0) begin
      p3_row_error.valid = 1'b1;
      p3_row_error.kind  = ERR_FATAL;
      p3_row_error.store = ERR_STORE_SNOOP;
      for (int w = SF_WAYS - 1; w >= 0; w--) begin
        if (sf_entry_uncorrectable[w]) begin
          p3_row_error.way = WAY_W'(w);
          p3_row_error.syndrome = sf_entry_syndrome[w];
        end
      end
    end else if (row_tag_corrected != '0) begin
      p3_row_error.valid = 1'b1;
      p3_row_error.kind  = ERR_CORRECTED;
      p3_row_error.store = ERR_STORE_TAG;
      for (int w = NUM_WAYS - 1; w >= 0; w--) begin
        if (row_tag_corrected[w]) begin
          p3_row_error.way = WAY_W'(w);
          p3_row_error.line = line_of({row_tag[w], set_of(p3_line)}, bank_id);
          p3_row_error.syndrome = row_tag_syndrome[w];
        end
      end
    end else if (row_state_way_corrected != '0) begin
      p3_row_error.valid = 1'b1;
      p3_row_error.kind  = ERR_CORRECTED;
      p3_row_error.store = ERR_STORE_TAG;
      for (int w = NUM_WAYS - 1; w >= 0; w--) begin
        if (row_state_way_corrected[w]) begin
          p3_row_error.way = WAY_W'(w);
          p3_row_error.syndrome = row_state_syndrome[w];
        end
      end
    end else if (sf_entry_corrected != '0) begin
      p3_row_error.valid = 1'b1;
      p3_row_error.kind  = ERR_CORRECTED;
      p3_row_error.store = ERR_STORE_SNOOP;
      for (int w = SF_WAYS - 1; w >= 0; w--) begin
        if (sf_entry_corrected[w]) begin
          p3_row_error.way = WAY_W'(w);
          p3_row_error.line = line_of({sf_tag[w], sf_set_of(p3_line)}, bank_id);
          p3_row_error.syndrome = sf_entry_syndrome[w];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_error <= '0;
      p5_sram_read <= 1'b0;
    end else begin
      row_error <= p3_valid ? p3_row_error : '0;
      p5_sram_read <= sram_valid && !sram_write;
    end
  end

  always_ff @(posedge clk) p5_sram_way <= sram_way;

  always_comb begin
    // The SRAM line read in P4 belongs to the pass, its victim or write-back, or a scrub.
    sram_error = '0;
    sram_error.valid = p5_sram_read && (sram_corrected || sram_uncorrectable);
    sram_error.kind = sram_uncorrectable ? ERR_UNCORRECTABLE : ERR_CORRECTED;
    sram_error.store = ERR_STORE_SRAM_DATA;
    sram_error.way = WAY_W'(p5_sram_way);
    sram_error.line = p5_pass.line;
    sram_error.syndrome = sram_syndrome;
    if (p5_evict_alloc.valid && p5_evict_alloc.source == DATA_SRAM) begin
      sram_error.line = p5_evict_alloc.line;
    end else if (p5_mshr_cmd.cmd == MSHR_CMD_ALLOC && p5_mshr_cmd.load_sram) begin
      sram_error.line = p5_mshr_cmd.entry.line;
    end else if (p5_migrate_req.valid && p5_migrate_req.demote) begin
      sram_error.line = p5_migrate_req.cold_line;
    end else if (p5_pass.source == SOURCE_MIGRATE && p5_pass.migrate.cold_valid) begin
      sram_error.line = p5_pass.migrate.cold_line;
    end
    sram_demand = p5_pass.source != SOURCE_SCRUB;
  end

endmodule
