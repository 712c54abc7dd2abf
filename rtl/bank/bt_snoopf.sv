// Snoop-filter slice of one bank: filter rows, lookup, victim choice and back-invalidation entries.
module bt_snoopf
  import bt_pkg::*;
  import bt_bank_pkg::*;
#(
    parameter int SETS = 1024,
    localparam int SET_W = $clog2(SETS),
    localparam int SF_SET_W = SET_W - 2,
    localparam int SF_TAG_W = LINE_ADDR_W - 2 - SF_SET_W
) (
    input logic clk,
    input logic rst_n,

    // initialization walk
    input logic                init_valid,
    input logic [SF_SET_W-1:0] init_set,

    // P0 read
    input logic                read_valid,
    input logic [SF_SET_W-1:0] read_set,

    // P2 compare, free entry and victim for the pass in P2, registered for P3
    // Only the tag bits of the line are compared, the set is the one read in P0.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [LINE_ADDR_W-1:0]                lookup_line,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [    SF_WAYS-1:0]                held,  // entries held by MSHRs, P2
    input  logic [2*MIGRATE_BUFFERS-1:0]                  migrate_valid,  // lines in migration
    input  logic [2*MIGRATE_BUFFERS-1:0][LINE_ADDR_W-3:0] migrate_key,
    output logic [    SF_WAYS-1:0]                entry_valid,
    output logic [    SF_WAYS-1:0]                entry_exclusive,
    output logic [    SF_WAYS-1:0][NUM_CORES-1:0] entry_presence,
    output logic [    SF_WAYS-1:0][ SF_TAG_W-1:0] entry_tag,
    output logic                                  hit,
    output logic [   SF_WAY_W-1:0]                hit_way,
    output logic                                  free_found,
    output logic [   SF_WAY_W-1:0]                free_way,
    output logic                                  victim_found,
    output logic [   SF_WAY_W-1:0]                victim_way,
    output logic                                  corrected,
    output logic                                  uncorrectable,
    output logic [    SF_WAYS-1:0]                entry_corrected,
    output logic [    SF_WAYS-1:0]                entry_uncorrectable,
    output logic [    SF_WAYS-1:0][         15:0] entry_syndrome,

    // P4 row write
    input logic                               write_valid,
    input logic [SF_SET_W-1:0]                write_set,
    input logic [ SF_WAYS-1:0]                write_entry_valid,
    input logic [ SF_WAYS-1:0]                write_exclusive,
    input logic [ SF_WAYS-1:0][NUM_CORES-1:0] write_presence,
    input logic [ SF_WAYS-1:0][ SF_TAG_W-1:0] write_tag,

    // back-invalidation entries
    input  logic                           backinv_alloc,
    input  logic     [      BACKINV_W-1:0] backinv_alloc_index,
    input  logic     [    LINE_ADDR_W-1:0] backinv_alloc_line,
    input  logic     [      NUM_CORES-1:0] backinv_alloc_pending,
    input  logic                           backinv_alloc_clean,
    input  logic                           backinv_done,
    input  logic     [      BACKINV_W-1:0] backinv_done_index,
    input  logic     [         CORE_W-1:0] backinv_done_core,
    output backinv_t [BACKINV_ENTRIES-1:0] backinv,
    output logic     [BACKINV_ENTRIES-1:0] backinv_freed
);

  localparam int ENTRY_W = 2 + NUM_CORES + SF_TAG_W;
  localparam int CHECK_W = secded_check_w(ENTRY_W);
  localparam int CODE_W = ENTRY_W + CHECK_W;
  localparam int ROW_W = SF_WAYS * CODE_W;
  localparam int SF_SETS = SETS / SF_SETS_DIVISOR;

  // FILTER ROWS
  logic [ROW_W-1:0] read_row;
  logic [ROW_W-1:0] write_row;
  logic [ROW_W-1:0] stage_row;
  logic ram_write;
  logic [SF_SET_W-1:0] ram_write_set;
  logic [SF_WAYS-1:0][ENTRY_W-1:0] write_plain;

  always_comb begin
    for (int w = 0; w < SF_WAYS; w++) begin
      write_plain[w] = init_valid ? '0
          : {write_entry_valid[w], write_exclusive[w], write_presence[w], write_tag[w]};
    end
  end

  for (genvar w = 0; w < SF_WAYS; w++) begin : g_encode
    logic [CHECK_W-1:0] check;
    bt_ecc_secded_enc #(
        .DATA_W(ENTRY_W)
    ) u_encode (
        .data_i (write_plain[w]),
        .check_o(check)
    );
    assign write_row[w*CODE_W+:CODE_W] = {check, write_plain[w]};
  end

  assign ram_write = init_valid || write_valid;
  assign ram_write_set = init_valid ? init_set : write_set;

  bt_bank_rows #(
      .ROWS (SF_SETS),
      .WIDTH(ROW_W)
  ) u_rows (
      .clk        (clk),
      .read_valid (read_valid),
      .read_row   (read_set),
      .read_data  (read_row),
      .write_valid(ram_write),
      .write_row  (ram_write_set),
      .write_data (write_row)
  );

  // P1 CAPTURE
  always_ff @(posedge clk) stage_row <= read_row;

  // P2 CHECK AND CORRECT
  logic [SF_WAYS-1:0][ENTRY_W-1:0] fixed;
  logic [SF_WAYS-1:0] single;
  logic [SF_WAYS-1:0] double;
  logic [SF_WAYS-1:0][ENTRY_W-1:0] p3_fixed;
  logic [SF_WAYS-1:0] p3_single;
  logic [SF_WAYS-1:0] p3_double;

  // Corrected check bits are not used, so they only feed this reduction.
  logic [SF_WAYS-1:0][CHECK_W-1:0] check_unused;
  logic [SF_WAYS-1:0][CHECK_W-1:0] syndrome;
  `pragma diagnostic push
  `pragma diagnostic ignore="-Wunused-but-set-variable"
  logic unused;
  `pragma diagnostic pop

  assign unused = ^check_unused;

  for (genvar w = 0; w < SF_WAYS; w++) begin : g_decode
    bt_ecc_secded_dec #(
        .DATA_W(ENTRY_W)
    ) u_decode (
        .data_i    (stage_row[w*CODE_W+:ENTRY_W]),
        .check_i   (stage_row[w*CODE_W+ENTRY_W+:CHECK_W]),
        .data_o    (fixed[w]),
        .check_o   (check_unused[w]),
        .single_o  (single[w]),
        .double_o  (double[w]),
        .syndrome_o(syndrome[w])
    );
  end

  // P2 COMPARE
  // An uncorrectable entry is dropped: its holders are no longer tracked, which is logged.
  logic [SF_TAG_W-1:0] lookup_tag;
  logic [ SF_WAYS-1:0] p2_match;

  assign lookup_tag = lookup_line[LINE_ADDR_W-1-:SF_TAG_W];

  always_comb begin
    for (int w = 0; w < SF_WAYS; w++) begin
      p2_match[w] = fixed[w][ENTRY_W-1] && !double[w] && fixed[w][SF_TAG_W-1:0] == lookup_tag;
    end
  end

  // An entry whose line is in a migration buffer is never a victim, so no back-invalidation
  // starts for it.
  logic [SF_WAYS-1:0] p2_migrating;

  always_comb begin
    for (int w = 0; w < SF_WAYS; w++) begin
      p2_migrating[w] = 1'b0;
      for (int k = 0; k < 2 * MIGRATE_BUFFERS; k++) begin
        if (migrate_valid[k] && fixed[w][ENTRY_W-1] && !double[w]
            && migrate_key[k] == {fixed[w][SF_TAG_W-1:0], lookup_line[2+:SF_SET_W]}) begin
          p2_migrating[w] = 1'b1;
        end
      end
    end
  end

  // P2 HIT, FREE ENTRY AND VICTIM
  // The victim pointer moves with every P4 write, so P2 starts from the value it will have
  // when the pass is in P3.
  logic [ SF_WAY_W-1:0] victim_start;
  logic [ SF_WAY_W-1:0] next_start;
  logic [ SF_WAYS-1:0]  victim_held;
  logic [2*SF_WAYS-1:0] victim_doubled;
  logic                 p2_hit;
  logic [ SF_WAY_W-1:0] p2_hit_way;
  logic                 p2_free_found;
  logic [ SF_WAY_W-1:0] p2_free_way;
  logic                 p2_victim_found;
  logic [ SF_WAY_W-1:0] p2_victim_way;

  assign next_start = victim_start + SF_WAY_W'(write_valid);

  always_comb begin
    victim_held = held | p2_migrating;
    p2_hit = |p2_match;
    p2_hit_way = '0;
    p2_free_found = 1'b0;
    p2_free_way = '0;
    for (int w = SF_WAYS - 1; w >= 0; w--) begin
      if (p2_match[w]) p2_hit_way = SF_WAY_W'(w);
      if ((!fixed[w][ENTRY_W-1] || double[w]) && !held[w]) begin
        p2_free_found = 1'b1;
        p2_free_way   = SF_WAY_W'(w);
      end
    end
    victim_doubled = {~victim_held, ~victim_held};
    p2_victim_found = |(~victim_held);
    p2_victim_way = '0;
    for (int i = 2 * SF_WAYS - 1; i >= 0; i--) begin
      if (i >= int'(next_start) && victim_doubled[i]) p2_victim_way = SF_WAY_W'(i);
    end
  end

  always_ff @(posedge clk) begin
    p3_fixed     <= fixed;
    p3_single    <= single;
    p3_double    <= double;
    hit          <= p2_hit;
    hit_way      <= p2_hit_way;
    free_found   <= p2_free_found;
    free_way     <= p2_free_way;
    victim_found <= p2_victim_found;
    victim_way   <= p2_victim_way;
    for (int w = 0; w < SF_WAYS; w++) entry_syndrome[w] <= 16'(syndrome[w]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) victim_start <= '0;
    else if (write_valid) victim_start <= victim_start + SF_WAY_W'(1);
  end

  // P3 VIEW
  assign corrected = |p3_single;
  assign uncorrectable = |p3_double;
  assign entry_corrected = p3_single;
  assign entry_uncorrectable = p3_double;

  always_comb begin
    for (int w = 0; w < SF_WAYS; w++) begin
      {entry_valid[w], entry_exclusive[w], entry_presence[w], entry_tag[w]} = p3_fixed[w];
      if (p3_double[w]) entry_valid[w] = 1'b0;
    end
  end

  // BACK-INVALIDATION ENTRIES
  always_comb begin
    backinv_freed = '0;
    if (backinv_done && backinv[backinv_done_index].pending == (NUM_CORES'(1) << backinv_done_core)) begin
      backinv_freed[backinv_done_index] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      backinv <= '0;
    end else begin
      if (backinv_done) begin
        backinv[backinv_done_index].pending[backinv_done_core] <= 1'b0;
        if (backinv_freed[backinv_done_index]) backinv[backinv_done_index].valid <= 1'b0;
      end
      if (backinv_alloc) begin
        backinv[backinv_alloc_index].valid <= 1'b1;
        backinv[backinv_alloc_index].line <= backinv_alloc_line;
        backinv[backinv_alloc_index].pending <= backinv_alloc_pending;
        backinv[backinv_alloc_index].clean <= backinv_alloc_clean;
      end
    end
  end

endmodule
