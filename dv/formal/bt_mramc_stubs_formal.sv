// Stand-ins for the queue proof of bt_mramc: free read side, free check bits, plain line RAM.
module bt_mramc_read
  import bt_pkg::*;
#(
    parameter int TAG_W   = 6,
    parameter int ROW_W   = 12,
    parameter int SUB_W   = 2,
    parameter int SLOTS   = 16,
    parameter int SLOT_W  = 4,
    parameter int SPACE_W = 5
) (
    input logic clk,
    input logic rst_n,

    // accepted read
    input logic              rd_in_valid_i,
    input logic [ TAG_W-1:0] rd_in_tag_i,
    input logic [ SUB_W-1:0] rd_in_sub_i,
    input logic [ ROW_W-1:0] rd_in_row_i,
    input logic              rd_in_hit_i,    // row held in the write queue
    input logic [LINE_W-1:0] forward_line_i, // that entry, one cycle later

    // sub-arrays
    input  logic                  sub_busy_i         [MRAM_SUBARRAYS],
    input  logic                  sub_urgent_i       [MRAM_SUBARRAYS],
    output logic                  sub_read_issue_o   [MRAM_SUBARRAYS],
    output logic [     ROW_W-1:0] sub_read_row_o     [MRAM_SUBARRAYS],
    output logic [    SLOT_W-1:0] sub_read_slot_o    [MRAM_SUBARRAYS],
    output logic                  sub_reads_waiting_o[MRAM_SUBARRAYS],
    input  logic                  sub_return_valid_i [MRAM_SUBARRAYS],
    input  logic [    SLOT_W-1:0] sub_return_slot_i  [MRAM_SUBARRAYS],
    input  logic [MRAM_ROW_W-1:0] sub_return_data_i  [MRAM_SUBARRAYS],

    // response port
    output logic                     rsp_valid_o,
    output logic        [ TAG_W-1:0] rsp_tag_o,
    output logic        [LINE_W-1:0] rsp_data_o,
    output ecc_status_e              rsp_status_o,
    output logic        [      15:0] rsp_syndrome_o,
    output logic                     forward_o,

    // slot and decoder state for the bound checker and the events
    output logic              new_slot_found_o,
    output logic [SLOT_W-1:0] rsp_slot_o,
    output logic              slot_valid_o    [SLOTS],
    output logic              dec_in_valid_o,
    output logic              dec_in_ready_o,
    output logic [SLOT_W-1:0] dec_in_tag_o,
    output logic              dec_out_valid_o,
    output logic [       1:0] dec_out_status_o,
    output logic [       1:0] dec_out_errors_o
);

  // Left undriven on purpose: the proof script turns every output into a free input.

endmodule

module bt_ecc_bch_enc
  import bt_pkg::*;
(
    input  logic [      LINE_W-1:0] data_i,
    output logic [MRAM_CHECK_W-1:0] check_o
);

  // Left undriven on purpose: the proof compares data bits only.

endmodule

module bt_ram_1r1w #(
    parameter int DEPTH = 1024,
    parameter int WIDTH = 64
) (
    input  logic                     clk,
    input  logic                     rd_en_i,
    input  logic [$clog2(DEPTH)-1:0] rd_addr_i,
    output logic [        WIDTH-1:0] rd_data_o,
    input  logic                     wr_en_i,
    input  logic [$clog2(DEPTH)-1:0] wr_addr_i,
    input  logic [        WIDTH-1:0] wr_data_i
);

  logic [WIDTH-1:0] memory[DEPTH];
  logic [WIDTH-1:0] free_data;  // left undriven, so free

  // A read of the row being written returns free data, as the register files leave it undefined.
  always_ff @(posedge clk) begin
    if (wr_en_i) memory[wr_addr_i] <= wr_data_i;
    if (rd_en_i) rd_data_o <= wr_en_i && wr_addr_i == rd_addr_i ? free_data : memory[rd_addr_i];
  end

endmodule
