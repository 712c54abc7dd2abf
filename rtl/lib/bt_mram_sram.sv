// SRAM stand-in for one MRAM macro under synthesis, with the macro's port timing.
module bt_mram_sram
  import bt_pkg::*;
#(
    parameter int ROWS = 3072,
    parameter int READ_LATENCY = 13,
    parameter int READ_INTERVAL = 2,
    parameter int WRITE_CYCLES = 40
) (
    input  logic                    clk,
    input  logic                    rst_n,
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

  localparam int ROW_INDEX_W = $clog2(ROWS);
  localparam int GAP_W = $clog2(READ_INTERVAL + 1);
  localparam int COUNT_W = $clog2(WRITE_CYCLES + 1);
  localparam int ISSUE_STAGE = READ_LATENCY - 2;

  if (READ_LATENCY < 3 || WRITE_CYCLES < 2) begin : g_timing_error
    $error("bt_mram_sram: READ_LATENCY must be at least 3 and WRITE_CYCLES at least 2");
  end

  logic                    accept;
  logic [       GAP_W-1:0] read_gap_q;
  logic [     COUNT_W-1:0] write_count_q;
  logic [ ROW_INDEX_W-1:0] write_row_q;
  logic [  MRAM_ROW_W-1:0] write_data_q;
  logic [  MRAM_WEN_W-1:0] write_wen_q;
  logic [READ_LATENCY-1:0] read_valid_q;
  logic [ ROW_INDEX_W-1:0] read_row_q        [ISSUE_STAGE];
  logic                    read_issue_next;
  logic                    write_commit_next;

  assign busy_o = !rst_n || read_gap_q != '0 || write_count_q != '0;
  assign accept = cmd_valid_i && !busy_o;
  assign rd_valid_o = read_valid_q[READ_LATENCY-1];
  assign wr_fail_o = 1'b0;

  // READ DELAY
  // The row travels down the latency and reads the RAM one cycle before the data is due.
  // Reads are at least READ_INTERVAL apart and a write commits only after WRITE_CYCLES, so the
  // late read never meets a commit and still returns the row as it was at accept.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_q <= '0;
    end else begin
      read_valid_q <= {read_valid_q[READ_LATENCY-2:0], accept && !cmd_write_i};
    end
  end

  always_ff @(posedge clk) begin
    read_row_q[0] <= cmd_row_i;
    for (int i = 1; i < ISSUE_STAGE; i++) read_row_q[i] <= read_row_q[i-1];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_gap_q <= '0;
    end else if (accept && !cmd_write_i && READ_INTERVAL > 1) begin
      read_gap_q <= GAP_W'(READ_INTERVAL - 1);
    end else if (read_gap_q != '0) begin
      read_gap_q <= read_gap_q - 1'b1;
    end
  end

  assign read_issue_next = read_valid_q[ISSUE_STAGE-1];

  // WRITE
  // The row is written in the last cycle of the write, as the array does.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_count_q <= '0;
      wr_done_o <= 1'b0;
    end else begin
      wr_done_o <= write_count_q == COUNT_W'(1);
      if (accept && cmd_write_i) begin
        write_count_q <= COUNT_W'(WRITE_CYCLES);
      end else if (write_count_q != '0) begin
        write_count_q <= write_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept && cmd_write_i) begin
      write_row_q  <= cmd_row_i;
      write_data_q <= cmd_data_i;
      write_wen_q  <= cmd_wen_i;
    end
  end

  assign write_commit_next = write_count_q == COUNT_W'(2);

  // RAMS
  // One RAM per write-enable group, the eight data words and the check bits, because the
  // macros have no write mask.
  for (genvar g = 0; g < MRAM_WEN_W; g++) begin : g_group
    localparam int Lsb = g * WORD_W;
    localparam int Width = g < WORDS_PER_LINE ? WORD_W : MRAM_CHECK_W;

    logic                   ram_en_next;
    logic                   ram_en_q;
    logic                   ram_we_q;
    logic [ROW_INDEX_W-1:0] ram_row_q;

    // Every group registers its own enable, write and row a cycle ahead, because one shared
    // net to the macros of all groups is too slow. The group's write enable in the load
    // condition keeps synthesis from merging the copies, except where every group is written
    // alike (the tag-shadow slots), which leaves one copy with ample slack.
    assign ram_en_next = read_issue_next || (write_commit_next && write_wen_q[g]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ram_en_q <= 1'b0;
      end else begin
        ram_en_q <= ram_en_next;
      end
    end

    always_ff @(posedge clk) begin
      if (ram_en_next) begin
        ram_we_q  <= write_commit_next;
        ram_row_q <= write_commit_next ? write_row_q : read_row_q[ISSUE_STAGE-1];
      end
    end

    bt_ram_sp #(
        .DEPTH(ROWS),
        .WIDTH(Width)
    ) u_ram (
        .clk    (clk),
        .en_i   (ram_en_q),
        .we_i   (ram_we_q),
        .addr_i (ram_row_q),
        .wdata_i(write_data_q[Lsb+:Width]),
        .rdata_o(rd_data_o[Lsb+:Width])
    );
  end

endmodule
