// Double-error-correcting BCH decoder for MRAM lines.
module bt_ecc_bch_dec
  import bt_pkg::*;
  import bt_ecc_bch_tables_pkg::*;
#(
    parameter int TAG_W = 8,
    parameter int SYNDROME_W = 16
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    in_valid_i,
    output logic                    in_ready_o,
    input  logic [       TAG_W-1:0] in_tag_i,
    input  logic [      LINE_W-1:0] in_data_i,
    input  logic [MRAM_CHECK_W-1:0] in_check_i,
    output logic                    out_valid_o,
    output logic [       TAG_W-1:0] out_tag_o,
    output logic [      LINE_W-1:0] out_data_o,
    output logic [             1:0] out_status_o,
    output logic [             1:0] out_errors_o,
    output logic [  SYNDROME_W-1:0] out_syndrome_o  // {parity, S3[4:0], S1}, zero when clean
);

  typedef logic [GF_M-1:0] gf_t;  // field element or its logarithm

  localparam int S3_KEPT = SYNDROME_W - GF_M - 1;

  if (LINE_W != BCH_DATA_W || MRAM_CHECK_W != BCH_CHECK_W) begin : gen_width_check
    $error("bt_ecc_bch_dec: line widths differ from the BCH tables");
  end

  // Sum of two logarithms modulo 2^m - 1, kept in 0 to 2^m - 2. Both sums are formed
  // side by side, because a + b >= 2^m - 1 exactly when a + b + 1 carries out.
  function automatic gf_t log_add(input gf_t a, input gf_t b);
    gf_t           sum;
    logic [GF_M:0] sum_wrapped;
    sum = a + b;
    sum_wrapped = {1'b0, a} + {1'b0, b} + 1'b1;
    return sum_wrapped[GF_M] ? sum_wrapped[GF_M-1:0] : sum;
  endfunction

  // Tables are read one output bit at a time, so that synthesis builds each bit as
  // logic and never infers a ROM wider than the flow's memory limit.
  function automatic gf_t gf_log(input gf_t value);
    gf_t result;
    for (int b = 0; b < GF_M; b++) begin
      result[b] = GF_LOG[b][value];
    end
    return result;
  endfunction

  function automatic gf_t gf_log_cube(input gf_t value);
    gf_t result;
    for (int b = 0; b < GF_M; b++) begin
      result[b] = GF_LOG_CUBE[b][value];
    end
    return result;
  endfunction

  function automatic logic [QUAD_W-1:0] quad_roots(input gf_t ratio);
    logic [QUAD_W-1:0] result;
    for (int b = 0; b < QUAD_W; b++) begin
      result[b] = QUAD_ROOTS[b][ratio];
    end
    return result;
  endfunction

  // ACCEPT AND SYNDROMES
  logic                  accept;
  logic [BCH_CODE_W-1:0] code_word;
  gf_t                   syndrome1;
  gf_t                   syndrome3;
  logic                  parity_error;
  logic                  clean;
  logic                  locate_valid_q;

  // Hold the input while a corrected word is about to leave, because a clean word
  // accepted now would need the output register in the same cycle.
  assign in_ready_o = rst_n & ~locate_valid_q;
  assign accept = in_valid_i & in_ready_o;

  assign code_word = {in_data_i, in_check_i[BCH_PARITY_W-1:0]};

  always_comb begin
    for (int b = 0; b < GF_M; b++) begin
      syndrome1[b] = ^(code_word & SYNDROME1_MASK[b]);
      syndrome3[b] = ^(code_word & SYNDROME3_MASK[b]);
    end
  end

  assign parity_error = ^{in_data_i, in_check_i};
  assign clean = ~|{syndrome1, syndrome3, parity_error};

  // STAGE 1: SYNDROME REGISTERS
  logic              syn_valid_q;
  logic [ TAG_W-1:0] syn_tag_q;
  logic [LINE_W-1:0] syn_data_q;
  gf_t               syn_s1_q;
  gf_t               syn_s3_q;
  logic              syn_parity_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      syn_valid_q <= 1'b0;
    end else begin
      syn_valid_q <= accept & ~clean;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      syn_tag_q    <= in_tag_i;
      syn_data_q   <= in_data_i;
      syn_s1_q     <= syndrome1;
      syn_s3_q     <= syndrome3;
      syn_parity_q <= parity_error;
    end
  end

  // STAGE 2: LOGARITHMS
  logic                  log_valid_q;
  logic [     TAG_W-1:0] log_tag_q;
  logic [    LINE_W-1:0] log_data_q;
  gf_t                   log_s1_q;  // log S1
  gf_t                   log_ratio_q;  // log (S3 / S1^3)
  logic                  log_s1_zero_q;
  logic                  log_s3_zero_q;
  logic                  log_parity_q;
  logic [SYNDROME_W-1:0] log_syndrome_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      log_valid_q <= 1'b0;
    end else begin
      log_valid_q <= syn_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (syn_valid_q) begin
      log_tag_q      <= syn_tag_q;
      log_data_q     <= syn_data_q;
      log_s1_q       <= gf_log(syn_s1_q);
      log_ratio_q    <= log_add(gf_log(syn_s3_q), ~gf_log_cube(syn_s1_q));
      log_s1_zero_q  <= syn_s1_q == '0;
      log_s3_zero_q  <= syn_s3_q == '0;
      log_parity_q   <= syn_parity_q;
      // Only the low bits of S3 fit the report next to S1 and the parity.
      log_syndrome_q <= {syn_parity_q, syn_s3_q[S3_KEPT-1:0], syn_s1_q};
    end
  end

  // STAGE 3: ERROR LOCATIONS
  // Locators are X = S1 * y for the roots y of y^2 + y = S3 / S1^3 + 1. A ratio of one
  // is the single-error pattern, whose locator is S1 itself.
  logic [QUAD_W-1:0] roots;
  logic              single;
  logic              root_solvable;
  gf_t               root_log_a;
  gf_t               root_log_b;
  gf_t               position_a;
  gf_t               position_b;
  logic              flip_a;
  logic              flip_b;
  logic              uncorrectable;
  logic [       1:0] error_count;

  assign roots = log_s3_zero_q ? QUAD_ROOTS_ONE : quad_roots(log_ratio_q);
  assign single = ~log_s3_zero_q & (log_ratio_q == '0);
  assign root_solvable = roots[2*GF_M];
  assign root_log_a = single ? '0 : roots[GF_M-1:0];
  assign root_log_b = roots[2*GF_M-1:GF_M];

  assign position_a = log_add(log_s1_q, root_log_a);
  assign position_b = log_add(log_s1_q, root_log_b);

  // Two code-bit errors give even overall parity, so odd parity here means three.
  always_comb begin
    flip_a = 1'b0;
    flip_b = 1'b0;
    uncorrectable = 1'b0;
    error_count = 2'd0;
    if (log_s1_zero_q) begin
      uncorrectable = ~log_s3_zero_q;
      error_count   = {1'b0, log_parity_q};
    end else if (single) begin
      flip_a = 1'b1;
      error_count = log_parity_q ? 2'd1 : 2'd2;
    end else begin
      flip_a = 1'b1;
      flip_b = 1'b1;
      uncorrectable = log_parity_q | ~root_solvable;
      error_count = 2'd2;
    end

    // locators in the shortened-away part of the code
    if ((flip_a && position_a >= gf_t'(BCH_CODE_W)) ||
        (flip_b && position_b >= gf_t'(BCH_CODE_W))) begin
      uncorrectable = 1'b1;
    end
    if (uncorrectable) begin
      flip_a = 1'b0;
      flip_b = 1'b0;
      error_count = 2'd0;
    end
  end

  logic        [     TAG_W-1:0] locate_tag_q;
  logic        [    LINE_W-1:0] locate_data_q;
  gf_t                          locate_position_a_q;
  gf_t                          locate_position_b_q;
  logic                         locate_flip_a_q;
  logic                         locate_flip_b_q;
  ecc_status_e                  locate_status_q;
  logic        [           1:0] locate_errors_q;
  logic        [SYNDROME_W-1:0] locate_syndrome_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      locate_valid_q <= 1'b0;
    end else begin
      locate_valid_q <= log_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (log_valid_q) begin
      locate_tag_q        <= log_tag_q;
      locate_data_q       <= log_data_q;
      locate_position_a_q <= position_a;
      locate_position_b_q <= position_b;
      locate_flip_a_q     <= flip_a;
      locate_flip_b_q     <= flip_b;
      locate_errors_q     <= error_count;
      locate_syndrome_q   <= log_syndrome_q;
      if (uncorrectable) begin
        locate_status_q <= ECC_UNCORRECTABLE;
      end else if (error_count != 2'd0) begin
        locate_status_q <= ECC_CORRECTED;
      end else begin
        locate_status_q <= ECC_CLEAN;
      end
    end
  end

  // STAGE 4: CORRECTION AND OUTPUT
  logic [LINE_W-1:0] correct_mask;

  always_comb begin
    for (int i = 0; i < LINE_W; i++) begin
      correct_mask[i] = (locate_flip_a_q && locate_position_a_q == gf_t'(i + BCH_PARITY_W)) ||
                        (locate_flip_b_q && locate_position_b_q == gf_t'(i + BCH_PARITY_W));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_o <= 1'b0;
    end else begin
      out_valid_o <= locate_valid_q | (accept & clean);
    end
  end

  always_ff @(posedge clk) begin
    if (locate_valid_q) begin
      out_tag_o    <= locate_tag_q;
      out_data_o   <= locate_data_q ^ correct_mask;
      out_status_o <= locate_status_q;
      out_errors_o <= locate_errors_q;
      out_syndrome_o <= locate_syndrome_q;
    end else if (accept) begin
      out_tag_o    <= in_tag_i;
      out_data_o   <= in_data_i;
      out_status_o <= ECC_CLEAN;
      out_errors_o <= 2'd0;
      out_syndrome_o <= '0;
    end
  end

endmodule
