// SECDED property checks at one data width.
module tb_ecc_secded #(
    parameter int DATA_W = 64,
    parameter int TRIALS = 40,
    parameter int EXHAUSTIVE_TRIALS = 4,  // words with every double error tried
    parameter int RANDOM_DOUBLES = 64,  // per word after those
    parameter int SEED = 1
) (
    input  logic start,
    output logic done,
    output int   checks
);
  localparam int CHECK_W = bt_pkg::secded_check_w(DATA_W);
  localparam int ROW_W = DATA_W + CHECK_W;

  logic [ DATA_W-1:0] enc_data;
  logic [CHECK_W-1:0] enc_check;
  logic [ DATA_W-1:0] dec_data;
  logic [CHECK_W-1:0] dec_check;
  logic [ DATA_W-1:0] fixed_data;
  logic [CHECK_W-1:0] fixed_check;
  logic               single;
  logic               double;
  logic [CHECK_W-1:0] syndrome;

  bt_ecc_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data_i (enc_data),
      .check_o(enc_check)
  );

  bt_ecc_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .data_i    (dec_data),
      .check_i   (dec_check),
      .data_o    (fixed_data),
      .check_o   (fixed_check),
      .single_o  (single),
      .double_o  (double),
      .syndrome_o(syndrome)
  );

  // STIMULUS HELPERS
  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W-1:0] value;
    value = '0;
    for (int i = 0; i < DATA_W; i += 32) begin
      value = (value << 32) | DATA_W'($urandom());
    end
    return value;
  endfunction

  function automatic logic [ROW_W-1:0] flip(input logic [ROW_W-1:0] row,
                                            input int unsigned position);
    return row ^ (ROW_W'(1) << position);
  endfunction

  task automatic apply(input logic [ROW_W-1:0] row);
    {dec_check, dec_data} = row;
    #1;
    checks++;
  endtask

  // One decode with a known number of flipped bits.
  task automatic expect_decode(input logic [ROW_W-1:0] golden, input logic [ROW_W-1:0] row,
                               input int flipped, input string what);
    apply(row);
    case (flipped)
      0: begin
        if (syndrome != '0 || single || double || {fixed_check, fixed_data} != golden) begin
          $fatal(1, "secded %0d: clean word flagged (%s) syndrome %h", DATA_W, what, syndrome);
        end
      end
      1: begin
        if (!single || double || {fixed_check, fixed_data} != golden) begin
          $fatal(1, "secded %0d: single error not corrected (%s) syndrome %h", DATA_W, what,
                 syndrome);
        end
        if ($countones(syndrome) % 2 != 1) begin
          $fatal(1, "secded %0d: even-weight column (%s)", DATA_W, what);
        end
      end
      default: begin
        if (single || !double) begin
          $fatal(1, "secded %0d: double error not detected (%s) syndrome %h", DATA_W, what,
                 syndrome);
        end
      end
    endcase
  endtask

  // PROPERTY RUN
  initial begin
    logic [DATA_W-1:0] data;
    logic [ROW_W-1:0] golden;
    int first;
    int second;

    done = 1'b0;
    checks = 0;
    enc_data = '0;
    dec_data = '0;
    dec_check = '0;
    wait (start);
    void'($urandom(SEED));

    for (int trial = 0; trial < TRIALS; trial++) begin
      case (trial)
        0: data = '0;
        1: data = '1;
        default: data = random_data();
      endcase
      enc_data = data;
      #1;
      golden = {enc_check, data};

      expect_decode(golden, golden, 0, "no error");

      for (int p = 0; p < ROW_W; p++) begin
        expect_decode(golden, flip(golden, p), 1, $sformatf("bit %0d", p));
      end

      if (trial < EXHAUSTIVE_TRIALS) begin
        for (int p = 0; p < ROW_W; p++) begin
          for (int q = p + 1; q < ROW_W; q++) begin
            expect_decode(golden, flip(flip(golden, p), q), 2, $sformatf("bits %0d %0d", p, q));
          end
        end
      end else begin
        for (int n = 0; n < RANDOM_DOUBLES; n++) begin
          first  = $urandom_range(ROW_W - 1);
          second = (first + 1 + $urandom_range(ROW_W - 2)) % ROW_W;
          expect_decode(golden, flip(flip(golden, first), second), 2, $sformatf(
                        "bits %0d %0d", first, second));
        end
      end
    end
    done = 1'b1;
  end

endmodule
