// Behavioral model of one MRAM macro, with busy, verify-fail and bit-flip injection.
module bt_mram_array
  import bt_pkg::*;
#(
    parameter int ROWS = 3072,
    parameter int READ_LATENCY = 13,
    parameter int READ_INTERVAL = 2,
    parameter int WRITE_CYCLES = 40
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic [             5:0] instance_id,  // index of the test controls
    input  logic                    cmd_valid_i,
    input  logic                    cmd_write_i,
    input  logic [$clog2(ROWS)-1:0] cmd_row_i,
    input  logic [  MRAM_ROW_W-1:0] cmd_data_i,
    input  logic [  MRAM_WEN_W-1:0] cmd_wen_i,
    output logic                    busy_o,
    output logic                    rd_valid_o,
    output logic [  MRAM_ROW_W-1:0] rd_data_o,
    output logic                    wr_done_o,
    output logic                    wr_fail_o
);

`ifndef SYNTHESIS
  import bt_mram_inject_pkg::*;
`endif

  localparam int ROW_INDEX_W = $clog2(ROWS);
  localparam int CHECK_WORD = WORDS_PER_LINE;
  localparam int GAP_W = $clog2(READ_INTERVAL + 1);
  localparam int COUNT_W = $clog2(WRITE_CYCLES + 1);

  // Contents are never reset, because the array is non-volatile.
  logic [  MRAM_ROW_W-1:0] memory          [        ROWS];

  logic                    accept;
  logic                    injected_busy_q;
  logic [       GAP_W-1:0] read_gap_q;
  logic [     COUNT_W-1:0] write_count_q;
  logic [ ROW_INDEX_W-1:0] write_row_q;
  logic [  MRAM_ROW_W-1:0] write_data_q;
  logic [  MRAM_WEN_W-1:0] write_wen_q;
  logic [READ_LATENCY-1:0] read_valid_q;
  logic [  MRAM_ROW_W-1:0] read_data_q     [READ_LATENCY];

  assign busy_o = !rst_n || injected_busy_q || read_gap_q != '0 || write_count_q != '0;
  assign accept = cmd_valid_i && !busy_o;
  assign rd_valid_o = read_valid_q[READ_LATENCY-1];
  assign rd_data_o = read_data_q[READ_LATENCY-1];

  // WRITE MERGE
  function automatic logic [MRAM_ROW_W-1:0] merge_row(input logic [MRAM_ROW_W-1:0] old_row,
                                                      input logic [MRAM_ROW_W-1:0] new_row,
                                                      input logic [MRAM_WEN_W-1:0] wen);
    logic [MRAM_ROW_W-1:0] row;
    row = old_row;
    for (int w = 0; w < WORDS_PER_LINE; w++) begin
      if (wen[w]) row[w*WORD_W+:WORD_W] = new_row[w*WORD_W+:WORD_W];
    end
    if (wen[CHECK_WORD]) row[LINE_W+:MRAM_CHECK_W] = new_row[LINE_W+:MRAM_CHECK_W];
    return row;
  endfunction

`ifndef SYNTHESIS
  // A failed or interrupted write leaves one flipped bit in every written data word and two
  // in the check bits, so the row never decodes back to the intended line.
  function automatic logic [MRAM_ROW_W-1:0] damage_row(input logic [MRAM_ROW_W-1:0] row,
                                                       input logic [MRAM_WEN_W-1:0] wen);
    logic [MRAM_ROW_W-1:0] damaged;
    logic [$clog2(MRAM_ROW_W)-1:0] position;
    int first;
    int second;
    damaged = row;
    for (int w = 0; w < WORDS_PER_LINE; w++) begin
      position = ($clog2(MRAM_ROW_W))'(unsigned'(w * WORD_W) + $urandom_range(63));
      if (wen[w]) damaged[position] = ~damaged[position];
    end
    first = int'($urandom_range(MRAM_CHECK_W - 1));
    second = (first + 1 + int'($urandom_range(MRAM_CHECK_W - 2))) % MRAM_CHECK_W;
    damaged[LINE_W+first] = ~damaged[LINE_W+first];
    damaged[LINE_W+second] = ~damaged[LINE_W+second];
    return damaged;
  endfunction
`endif

  // ARRAY AND TIMING
  // Test controls live in a package shared with the testbench and are updated in place,
  // so this block uses blocking assignments for them. Synthesis sees the plain array.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    logic fail;
    logic [MRAM_ROW_W-1:0] read_flip;
    fail = 1'b0;
    read_flip = '0;
`ifndef SYNTHESIS
    if (flip_row_request[instance_id]) begin
      memory[flip_row_index[instance_id]] =
          memory[flip_row_index[instance_id]] ^ flip_row_mask[instance_id];
      flip_row_request[instance_id] = 1'b0;
    end
    read_flip = flip_read_mask[instance_id];
`endif

    if (!rst_n) begin
`ifndef SYNTHESIS
      if (write_count_q != '0) begin
        memory[write_row_q] =
            damage_row(merge_row(memory[write_row_q], write_data_q, write_wen_q), write_wen_q);
      end
`endif
      injected_busy_q <= 1'b0;
      read_gap_q <= '0;
      write_count_q <= '0;
      read_valid_q <= '0;
      wr_done_o <= 1'b0;
      wr_fail_o <= 1'b0;
    end else begin
`ifndef SYNTHESIS
      injected_busy_q <= busy_cycles[instance_id] != 0;
      if (busy_cycles[instance_id] != 0) busy_cycles[instance_id]--;
`else
      injected_busy_q <= 1'b0;
`endif

      // read pipeline
      read_valid_q <= {read_valid_q[READ_LATENCY-2:0], accept && !cmd_write_i};
      for (int i = 1; i < READ_LATENCY; i++) read_data_q[i] <= read_data_q[i-1];
      if (accept && !cmd_write_i) begin
        read_data_q[0] <= memory[cmd_row_i] ^ read_flip;
`ifndef SYNTHESIS
        flip_read_mask[instance_id] = '0;
        reads_done[instance_id]++;
`endif
      end
      if (accept && !cmd_write_i && READ_INTERVAL > 1) begin
        read_gap_q <= GAP_W'(READ_INTERVAL - 1);
      end else if (read_gap_q != '0) begin
        read_gap_q <= read_gap_q - 1'b1;
      end

      // write and verify
      wr_done_o <= 1'b0;
      wr_fail_o <= 1'b0;
      if (accept && cmd_write_i) begin
        write_count_q <= COUNT_W'(WRITE_CYCLES);
        write_row_q   <= cmd_row_i;
        write_data_q  <= cmd_data_i;
        write_wen_q   <= cmd_wen_i;
      end else if (write_count_q == COUNT_W'(1)) begin
        memory[write_row_q] = merge_row(memory[write_row_q], write_data_q, write_wen_q);
`ifndef SYNTHESIS
        if (fail_writes[instance_id] != 0) begin
          fail = 1'b1;
          fail_writes[instance_id]--;
        end
        if (fail_row_enable[instance_id] && fail_row[instance_id] == 32'(write_row_q)) fail = 1'b1;
        if (fail) begin
          memory[write_row_q] = damage_row(memory[write_row_q], write_wen_q);
          write_fails[instance_id]++;
        end
        writes_done[instance_id]++;
        words_written[instance_id] += longint'($countones(write_wen_q[WORDS_PER_LINE-1:0]));
`endif
        write_count_q <= '0;
        wr_done_o <= 1'b1;
        wr_fail_o <= fail;
      end else if (write_count_q != '0) begin
        write_count_q <= write_count_q - 1'b1;
      end
    end
  end
  /* verilator lint_on BLKSEQ */

`ifndef SYNTHESIS
  // MODEL CHECKS
  initial begin
    if (READ_LATENCY < 2 || READ_INTERVAL < 1 || WRITE_CYCLES < 2) begin
      $fatal(1, "bt_mram_array: timing parameters out of range");
    end
  end

  always @(posedge clk) begin
    if (rst_n && accept && int'(cmd_row_i) >= ROWS) begin
      $fatal(1, "bt_mram_array %0d: row %0d out of range", instance_id, cmd_row_i);
    end
  end
`endif

endmodule
