// Tag, way-state, replacement and SRAM data arrays of one bank, with their SECDED.
module bt_bank_arrays
  import bt_pkg::*;
#(
    parameter  int SETS  = 1024,
    localparam int SET_W = $clog2(SETS),
    localparam int TAG_W = LINE_ADDR_W - 2 - SET_W
) (
    input logic clk,

    // initialization walk
    input logic             init_valid,
    input logic [SET_W-1:0] init_set,

    // P0 read
    input logic             read_valid,
    input logic [SET_W-1:0] read_set,

    // P2 view of the row for the way compare
    output logic       [NUM_WAYS-1:0][TAG_W-1:0] lookup_tag,
    output logic       [NUM_WAYS-1:0]            lookup_valid,
    output way_state_t [NUM_WAYS-1:0]            lookup_state,
    output logic       [NUM_WAYS-1:0][WAY_W-1:0] lookup_age,

    // P3 view of the row
    output logic       [NUM_WAYS-1:0][      TAG_W-1:0] tag,
    output logic       [NUM_WAYS-1:0][SIG_INDEX_W-1:0] sig,
    output logic       [NUM_WAYS-1:0]                  tag_corrected,
    output logic       [NUM_WAYS-1:0]                  tag_uncorrectable,
    output logic       [NUM_WAYS-1:0][           15:0] tag_syndrome,
    output way_state_t [NUM_WAYS-1:0]                  state,
    output logic                                       state_corrected,
    output logic                                       state_uncorrectable,
    output logic       [NUM_WAYS-1:0]                  state_way_single,
    output logic       [NUM_WAYS-1:0]                  state_way_double,
    output logic       [NUM_WAYS-1:0][           15:0] state_syndrome,
    output logic       [NUM_WAYS-1:0][      WAY_W-1:0] age,

    // P4 data access
    input logic              data_valid,
    input logic              data_write,
    input logic [       1:0] data_way,
    input logic [ SET_W-1:0] data_set,
    input logic [LINE_W-1:0] data_in,

    // P5 data out
    output logic [LINE_W-1:0] data_out,
    output logic              data_corrected,
    output logic              data_uncorrectable,
    output logic [      15:0] data_syndrome,  // first word with the reported kind of error

    // P4 writes
    input logic       [NUM_WAYS-1:0]                  tag_write,
    input logic       [   SET_W-1:0]                  write_set,
    input logic       [NUM_WAYS-1:0][      TAG_W-1:0] write_tag,
    input logic       [NUM_WAYS-1:0][SIG_INDEX_W-1:0] write_sig,
    input logic                                       state_write,
    input way_state_t [NUM_WAYS-1:0]                  write_state,
    input logic       [NUM_WAYS-1:0][      WAY_W-1:0] write_age
);

  localparam int TAG_ENTRY_W = TAG_W + SIG_INDEX_W;
  localparam int TAG_CHECK_W = secded_check_w(TAG_ENTRY_W);
  localparam int TAG_CODE_W = TAG_ENTRY_W + TAG_CHECK_W;
  localparam int STATE_W = $bits(way_state_t);
  localparam int STATE_CHECK_W = secded_check_w(STATE_W);
  localparam int STATE_CODE_W = STATE_W + STATE_CHECK_W;
  localparam int WORD_CHECK_W = secded_check_w(WORD_W);
  localparam int WORD_CODE_W = WORD_W + WORD_CHECK_W;
  localparam int DATA_ROW_W = WORDS_PER_LINE * WORD_CODE_W;
  localparam int AGE_ROW_W = NUM_WAYS * WAY_W;

  // DECODER SIDE OUTPUTS
  // Corrected check bits are not used, so they only feed the reduction below.
  logic [NUM_WAYS-1:0][TAG_CHECK_W-1:0] tag_check_unused;
  logic [NUM_WAYS-1:0][STATE_CHECK_W-1:0] state_check_unused;
  logic [WORDS_PER_LINE-1:0][WORD_CHECK_W-1:0] word_check_unused;
  `pragma diagnostic push
  `pragma diagnostic ignore="-Wunused-but-set-variable"
  logic unused;
  `pragma diagnostic pop

  assign unused = ^{tag_check_unused, state_check_unused, word_check_unused};

  // TAG ARRAY
  // One single-port RAM per way, so that a fill writes only its own way.
  logic [NUM_WAYS-1:0][TAG_CODE_W-1:0] tag_read;
  logic [NUM_WAYS-1:0][TAG_CODE_W-1:0] tag_stage;
  logic [NUM_WAYS-1:0][TAG_ENTRY_W-1:0] tag_fixed;
  logic [NUM_WAYS-1:0] tag_single;
  logic [NUM_WAYS-1:0] tag_double;
  logic [NUM_WAYS-1:0][TAG_CHECK_W-1:0] tag_syndrome_p2;

  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_tag
    logic [TAG_ENTRY_W-1:0] plain;
    logic [TAG_CHECK_W-1:0] check;
    logic write;

    assign plain = init_valid ? '0 : {write_tag[w], write_sig[w]};
    assign write = init_valid || tag_write[w];

    bt_ecc_secded_enc #(
        .DATA_W(TAG_ENTRY_W)
    ) u_encode (
        .data_i (plain),
        .check_o(check)
    );

    bt_ram_sp #(
        .DEPTH(SETS),
        .WIDTH(TAG_CODE_W)
    ) u_ram (
        .clk    (clk),
        .en_i   (write || read_valid),
        .we_i   (write),
        .addr_i (init_valid ? init_set : (tag_write[w] ? write_set : read_set)),
        .wdata_i({check, plain}),
        .rdata_o(tag_read[w])
    );

    bt_ecc_secded_dec #(
        .DATA_W(TAG_ENTRY_W)
    ) u_decode (
        .data_i    (tag_stage[w][TAG_ENTRY_W-1:0]),
        .check_i   (tag_stage[w][TAG_CODE_W-1:TAG_ENTRY_W]),
        .data_o    (tag_fixed[w]),
        .check_o   (tag_check_unused[w]),
        .single_o  (tag_single[w]),
        .double_o  (tag_double[w]),
        .syndrome_o(tag_syndrome_p2[w])
    );
  end

  // WAY STATE ARRAY
  logic [NUM_WAYS*STATE_CODE_W-1:0] state_read;
  logic [NUM_WAYS*STATE_CODE_W-1:0] state_row;
  logic [NUM_WAYS*STATE_CODE_W-1:0] state_stage;
  way_state_t [NUM_WAYS-1:0] state_fixed;
  logic [NUM_WAYS-1:0] state_single;
  logic [NUM_WAYS-1:0] state_double;
  logic [NUM_WAYS-1:0][STATE_CHECK_W-1:0] state_syndrome_p2;

  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_state
    way_state_t plain;
    logic [STATE_CHECK_W-1:0] check;

    assign plain = init_valid ? '0 : write_state[w];

    bt_ecc_secded_enc #(
        .DATA_W(STATE_W)
    ) u_encode (
        .data_i (plain),
        .check_o(check)
    );
    assign state_row[w*STATE_CODE_W+:STATE_CODE_W] = {check, plain};

    bt_ecc_secded_dec #(
        .DATA_W(STATE_W)
    ) u_decode (
        .data_i    (state_stage[w*STATE_CODE_W+:STATE_W]),
        .check_i   (state_stage[w*STATE_CODE_W+STATE_W+:STATE_CHECK_W]),
        .data_o    (state_fixed[w]),
        .check_o   (state_check_unused[w]),
        .single_o  (state_single[w]),
        .double_o  (state_double[w]),
        .syndrome_o(state_syndrome_p2[w])
    );
  end

  bt_bank_rows #(
      .ROWS (SETS),
      .WIDTH(NUM_WAYS * STATE_CODE_W)
  ) u_state (
      .clk        (clk),
      .read_valid (read_valid),
      .read_row   (read_set),
      .read_data  (state_read),
      .write_valid(init_valid || state_write),
      .write_row  (init_valid ? init_set : write_set),
      .write_data (state_row)
  );

  // REPLACEMENT ARRAY
  // Ages are a permutation within each region, so the walk writes 0..3 and 0..11.
  logic [AGE_ROW_W-1:0] age_read;
  logic [AGE_ROW_W-1:0] age_stage;
  logic [AGE_ROW_W-1:0] age_row;
  logic [AGE_ROW_W-1:0] age_p3;

  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (init_valid) begin
        age_row[w*WAY_W+:WAY_W] = (w < SRAM_WAYS) ? WAY_W'(w) : WAY_W'(w - SRAM_WAYS);
      end else begin
        age_row[w*WAY_W+:WAY_W] = write_age[w];
      end
    end
  end

  bt_bank_rows #(
      .ROWS (SETS),
      .WIDTH(AGE_ROW_W)
  ) u_age (
      .clk        (clk),
      .read_valid (read_valid),
      .read_row   (read_set),
      .read_data  (age_read),
      .write_valid(init_valid || state_write),
      .write_row  (init_valid ? init_set : write_set),
      .write_data (age_row)
  );

  // P1 CAPTURE, P2 DECODE, P3 VIEW
  always_ff @(posedge clk) begin
    tag_stage <= tag_read;
    state_stage <= state_read;
    age_stage <= age_read;
    age_p3 <= age_stage;
    tag_corrected <= tag_single;
    tag_uncorrectable <= tag_double;
    state_corrected <= |state_single;
    state_uncorrectable <= |state_double;
    state_way_single <= state_single;
    state_way_double <= state_double;
    for (int w = 0; w < NUM_WAYS; w++) begin
      {tag[w], sig[w]} <= tag_fixed[w];
      tag_syndrome[w] <= 16'(tag_syndrome_p2[w]);
      state_syndrome[w] <= 16'(state_syndrome_p2[w]);
      state[w] <= state_fixed[w];
      // An uncorrectable way state drops the way.
      if (state_double[w]) state[w] <= '0;
    end
  end

  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) age[w] = age_p3[w*WAY_W+:WAY_W];
  end

  // A way with an uncorrectable tag or way state never matches.
  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      lookup_tag[w] = tag_fixed[w][TAG_ENTRY_W-1-:TAG_W];
      lookup_valid[w] = state_fixed[w].state != MESI_I && !state_double[w] && !tag_double[w];
      lookup_state[w] = state_double[w] ? '0 : state_fixed[w];
      lookup_age[w] = age_stage[w*WAY_W+:WAY_W];
    end
  end

  // SRAM DATA ARRAYS
  logic [DATA_ROW_W-1:0] data_row;
  logic [SRAM_WAYS-1:0][DATA_ROW_W-1:0] data_read;
  logic [1:0] data_way_p5;
  logic [WORDS_PER_LINE-1:0] word_single;
  logic [WORDS_PER_LINE-1:0] word_double;
  logic [WORDS_PER_LINE-1:0][WORD_CHECK_W-1:0] word_syndrome;

  for (genvar i = 0; i < WORDS_PER_LINE; i++) begin : g_word
    logic [WORD_CHECK_W-1:0] check;
    logic [ WORD_CODE_W-1:0] word_read;

    bt_ecc_secded_enc #(
        .DATA_W(WORD_W)
    ) u_encode (
        .data_i (data_in[i*WORD_W+:WORD_W]),
        .check_o(check)
    );
    assign data_row[i*WORD_CODE_W+:WORD_CODE_W] = {check, data_in[i*WORD_W+:WORD_W]};
    assign word_read = data_read[data_way_p5][i*WORD_CODE_W+:WORD_CODE_W];

    bt_ecc_secded_dec #(
        .DATA_W(WORD_W)
    ) u_decode (
        .data_i    (word_read[WORD_W-1:0]),
        .check_i   (word_read[WORD_CODE_W-1:WORD_W]),
        .data_o    (data_out[i*WORD_W+:WORD_W]),
        .check_o   (word_check_unused[i]),
        .single_o  (word_single[i]),
        .double_o  (word_double[i]),
        .syndrome_o(word_syndrome[i])
    );
  end

  for (genvar w = 0; w < SRAM_WAYS; w++) begin : g_data
    bt_ram_sp #(
        .DEPTH(SETS),
        .WIDTH(DATA_ROW_W)
    ) u_ram (
        .clk    (clk),
        .en_i   (data_valid && data_way == 2'(w)),
        .we_i   (data_write),
        .addr_i (data_set),
        .wdata_i(data_row),
        .rdata_o(data_read[w])
    );
  end

  always_ff @(posedge clk) data_way_p5 <= data_way;

  assign data_corrected = |word_single;
  assign data_uncorrectable = |word_double;

  // An uncorrectable word makes the report uncorrectable, so its syndrome goes first.
  always_comb begin
    data_syndrome = '0;
    for (int i = WORDS_PER_LINE - 1; i >= 0; i--) begin
      if (word_single[i] && !data_uncorrectable) data_syndrome = 16'(word_syndrome[i]);
      if (word_double[i]) data_syndrome = 16'(word_syndrome[i]);
    end
  end

endmodule
