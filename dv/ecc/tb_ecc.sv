// Testbench of the SECDED and MRAM line BCH codecs.
module tb_ecc;
  import bt_pkg::*;

  localparam int TAG_W = 12;
  localparam int TAGS = 1 << TAG_W;
  localparam int PARITY_W = 20;  // BCH check bits below the overall parity bit
  localparam int CODE_W = LINE_W + PARITY_W;
  localparam int ROW_W = LINE_W + MRAM_CHECK_W;
  localparam int MAX_VECTORS = 2048;
  localparam int FAST_LATENCY = 1;
  localparam int SLOW_LATENCY = 4;
  localparam longint WATCHDOG_CYCLES = 1_500_000;
  localparam int SINGLE_WORDS = 4;  // golden words swept with every single error
  localparam int RANDOM_TRIPLES = 20_000;
  localparam int RANDOM_WORDS = 30_000;
  localparam int RESET_BURST = 400;
  localparam int SECDED_UNITS = 6;

  typedef logic [ROW_W-1:0] row_t;  // {parity, data, check} in code bit order
  typedef logic [$clog2(MAX_VECTORS)-1:0] vector_index_t;

  // CLOCK, RESET, WATCHDOG
  logic   clk;
  logic   rst_n;
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) begin
        $fatal(1, "watchdog: %0d cycles", cycle);
      end
    end
  end

  // SECDED UNITS
  logic                    secded_start;
  logic [SECDED_UNITS-1:0] secded_done;
  int                      secded_checks[SECDED_UNITS];

  tb_ecc_secded #(
      .DATA_W(11),
      .SEED  (11)
  ) u_secded_11 (
      .start (secded_start),
      .done  (secded_done[0]),
      .checks(secded_checks[0])
  );

  tb_ecc_secded #(
      .DATA_W(22),
      .SEED  (22)
  ) u_secded_22 (
      .start (secded_start),
      .done  (secded_done[1]),
      .checks(secded_checks[1])
  );

  tb_ecc_secded #(
      .DATA_W(26),
      .SEED  (26)
  ) u_secded_26 (
      .start (secded_start),
      .done  (secded_done[2]),
      .checks(secded_checks[2])
  );

  tb_ecc_secded #(
      .DATA_W(32),
      .SEED  (32)
  ) u_secded_32 (
      .start (secded_start),
      .done  (secded_done[3]),
      .checks(secded_checks[3])
  );

  tb_ecc_secded #(
      .DATA_W(39),
      .SEED  (39)
  ) u_secded_39 (
      .start (secded_start),
      .done  (secded_done[4]),
      .checks(secded_checks[4])
  );

  tb_ecc_secded #(
      .DATA_W(64),
      .SEED  (64)
  ) u_secded_64 (
      .start (secded_start),
      .done  (secded_done[5]),
      .checks(secded_checks[5])
  );

  // BCH CODECS
  logic [      LINE_W-1:0] enc_data;
  logic [MRAM_CHECK_W-1:0] enc_check;

  logic                    in_valid;
  logic                    in_ready;
  logic [       TAG_W-1:0] in_tag;
  logic [      LINE_W-1:0] in_data;
  logic [MRAM_CHECK_W-1:0] in_check;
  logic                    out_valid;
  logic [       TAG_W-1:0] out_tag;
  logic [      LINE_W-1:0] out_data;
  logic [             1:0] out_status;
  logic [             1:0] out_errors;

  bt_ecc_bch_enc u_bch_enc (
      .data_i (enc_data),
      .check_o(enc_check)
  );

  bt_ecc_bch_dec #(
      .TAG_W(TAG_W)
  ) u_bch_dec (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid_i  (in_valid),
      .in_ready_o  (in_ready),
      .in_tag_i    (in_tag),
      .in_data_i   (in_data),
      .in_check_i  (in_check),
      .out_valid_o (out_valid),
      .out_tag_o   (out_tag),
      .out_data_o  (out_data),
      .out_status_o(out_status),
      .out_errors_o(out_errors)
  );

  // VECTORS FROM GALOIS
  int                      vector_count;
  int                      vec_flips     [MAX_VECTORS];
  logic [      LINE_W-1:0] vec_rx_data   [MAX_VECTORS];
  logic [MRAM_CHECK_W-1:0] vec_rx_check  [MAX_VECTORS];
  logic [      LINE_W-1:0] vec_gold_data [MAX_VECTORS];
  logic [MRAM_CHECK_W-1:0] vec_gold_check[MAX_VECTORS];
  logic [      LINE_W-1:0] vec_exp_data  [MAX_VECTORS];
  logic [             1:0] vec_exp_status[MAX_VECTORS];
  logic [             1:0] vec_exp_errors[MAX_VECTORS];

  task automatic load_vectors();
    string path;
    int fd;
    int fields;
    logic [3:0] flips;
    logic [3:0] status;
    logic [3:0] errors;

    if (!$value$plusargs("vectors=%s", path)) begin
      path = "dv/tests/cases/bch/bch_vectors.hex";
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", path);
    end
    vector_count = 0;
    forever begin
      fields = $fscanf(
          fd,
          "%h %h %h %h %h %h %h %h\n",
          flips,
          vec_rx_data[vector_count],
          vec_rx_check[vector_count],
          vec_gold_data[vector_count],
          vec_gold_check[vector_count],
          vec_exp_data[vector_count],
          status,
          errors
      );
      if (fields <= 0) begin
        break;
      end
      if (fields != 8) begin
        $fatal(1, "%s: line %0d has %0d fields", path, vector_count + 1, fields);
      end
      if (flips > 4'(MAX_FLIPS) || status > 4'd2 || errors > 4'd2) begin
        $fatal(1, "%s: line %0d out of range", path, vector_count + 1);
      end
      vec_flips[vector_count] = int'(flips);
      vec_exp_status[vector_count] = status[1:0];
      vec_exp_errors[vector_count] = errors[1:0];
      vector_count++;
      if (vector_count == MAX_VECTORS) begin
        $fatal(1, "%s: more than %0d vectors", path, MAX_VECTORS);
      end
    end
    $fclose(fd);
    if (vector_count < 100) begin
      $fatal(1, "%s: only %0d vectors", path, vector_count);
    end
  endtask

  // ROW HELPERS
  function automatic row_t to_row(input logic [LINE_W-1:0] data,
                                  input logic [MRAM_CHECK_W-1:0] check);
    return {check[PARITY_W], data, check[PARITY_W-1:0]};
  endfunction

  // Each helper reads its own part of the row.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [LINE_W-1:0] row_data(input row_t row);
    return row[PARITY_W+:LINE_W];
  endfunction

  function automatic logic [MRAM_CHECK_W-1:0] row_check(input row_t row);
    return {row[CODE_W], row[PARITY_W-1:0]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // SCOREBOARD
  // The driver files the expected result under the tag before it raises valid; the
  // monitor marks the tag in flight when the word is accepted and retires it when its
  // one output appears.
  logic                sb_pending     [TAGS];
  logic   [LINE_W-1:0] sb_data        [TAGS];
  logic   [       1:0] sb_status      [TAGS];
  logic   [       1:0] sb_errors      [TAGS];
  int                  sb_latency     [TAGS];
  longint              sb_accept_cycle[TAGS];

  localparam int MAX_FLIPS = 5;

  logic   [TAG_W-1:0] next_tag;
  int                 accepted;
  int                 received;
  int                 in_flight;
  int                 stall_cycles;
  int                 dropped_by_reset;
  int                 by_status          [          4];
  int                 by_flips           [MAX_FLIPS+1];
  logic               after_reset;
  longint             release_cycle;
  longint             first_accept_cycle;

  initial
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        if (in_ready) begin
          $fatal(1, "in_ready_o high in reset");
        end
        for (int t = 0; t < TAGS; t++) begin
          sb_pending[t] = 1'b0;
        end
        dropped_by_reset += in_flight;
        in_flight = 0;
      end else begin
        if (out_valid) begin
          if (!sb_pending[out_tag]) begin
            $fatal(1, "output with tag %0d that is not in flight", out_tag);
          end
          if (out_data !== sb_data[out_tag] || out_status !== sb_status[out_tag] ||
            out_errors !== sb_errors[out_tag]) begin
            $fatal(1, "tag %0d: status %0d errors %0d, expected %0d %0d, data %s", out_tag,
                   out_status, out_errors, sb_status[out_tag], sb_errors[out_tag],
                   out_data === sb_data[out_tag] ? "matches" : "differs");
          end
          if (cycle - sb_accept_cycle[out_tag] != longint'(sb_latency[out_tag])) begin
            $fatal(1, "tag %0d: latency %0d, expected %0d", out_tag,
                   cycle - sb_accept_cycle[out_tag], sb_latency[out_tag]);
          end
          sb_pending[out_tag] = 1'b0;
          by_status[out_status]++;
          received++;
          in_flight--;
        end
        if (in_valid && in_ready) begin
          if (sb_pending[in_tag]) begin
            $fatal(1, "tag %0d sent while in flight", in_tag);
          end
          sb_pending[in_tag] = 1'b1;
          sb_accept_cycle[in_tag] = cycle;
          accepted++;
          in_flight++;
          if (after_reset) begin
            first_accept_cycle = cycle;
            after_reset = 1'b0;
          end
        end
        if (in_valid && !in_ready) begin
          stall_cycles++;
        end
      end
    end

  // DRIVER
  task automatic idle(input int cycles);
    repeat (cycles) begin
      @(posedge clk);
      #1;
    end
  endtask

  // Sends one word and returns once it has been accepted.
  task automatic send(input row_t row, input logic [LINE_W-1:0] expected_data,
                      input logic [1:0] status, input logic [1:0] errors, input int flips);
    logic ready_seen;
    sb_data[next_tag] = expected_data;
    sb_status[next_tag] = status;
    sb_errors[next_tag] = errors;
    sb_latency[next_tag] = flips == 0 ? FAST_LATENCY : SLOW_LATENCY;
    by_flips[flips]++;
    in_valid = 1'b1;
    in_tag   = next_tag;
    in_data  = row_data(row);
    in_check = row_check(row);
    do begin
      @(negedge clk);
      ready_seen = in_ready;
      @(posedge clk);
      #1;
    end while (!ready_seen);
    in_valid = 1'b0;
    next_tag++;
  endtask

  // Sends a golden word with bits flipped at the given code positions. The expected
  // result follows from the flip count alone: up to two are corrected, three detected.
  task automatic send_with_errors(input row_t golden, input int flips, input int positions[3]);
    row_t row;
    row = golden;
    for (int i = 0; i < flips; i++) begin
      row[positions[i]] = ~row[positions[i]];
    end
    if (flips <= 2) begin
      send(row, row_data(golden), flips == 0 ? ECC_CLEAN : ECC_CORRECTED, 2'(flips), flips);
    end else begin
      send(row, row_data(row), ECC_UNCORRECTABLE, 2'd0, flips);
    end
  endtask

  task automatic drain();
    int waited;
    waited = 0;
    while (in_flight != 0) begin
      idle(1);
      waited++;
      if (waited > 100) begin
        $fatal(1, "%0d words never came out", in_flight);
      end
    end
    idle(SLOW_LATENCY + 2);
  endtask

  function automatic void random_positions(input int flips, output int positions[3]);
    positions = '{0, 0, 0};
    for (int i = 0; i < flips; i++) begin
      logic fresh;
      do begin
        positions[i] = $urandom_range(ROW_W - 1);
        fresh = 1'b1;
        for (int j = 0; j < i; j++) begin
          if (positions[j] == positions[i]) begin
            fresh = 1'b0;
          end
        end
      end while (!fresh);
    end
  endfunction

  // A word mixing error counts: about 55% clean, 15% one, 15% two, 15% three.
  task automatic send_random_word();
    int positions[3];
    vector_index_t pick;
    int flips;
    int percent;
    percent = $urandom_range(99);
    flips   = percent < 55 ? 0 : percent < 70 ? 1 : percent < 85 ? 2 : 3;
    random_positions(flips, positions);
    pick = vector_index_t'($urandom_range(vector_count - 1));
    send_with_errors(to_row(vec_gold_data[pick], vec_gold_check[pick]), flips, positions);
  endtask

  // TEST SEQUENCE
  initial begin
    int secded_total;
    int encoder_checks;
    int sweep_words;
    int positions[3];
    row_t golden;
    int clean_index;
    vector_index_t pick;

    void'($urandom(7));
    rst_n = 1'b0;
    secded_start = 1'b0;
    enc_data = '0;
    in_valid = 1'b0;
    in_tag = '0;
    in_data = '0;
    in_check = '0;
    next_tag = '0;
    accepted = 0;
    received = 0;
    in_flight = 0;
    stall_cycles = 0;
    dropped_by_reset = 0;
    by_status = '{0, 0, 0, 0};
    by_flips = '{0, 0, 0, 0, 0, 0};
    after_reset = 1'b0;
    release_cycle = 0;
    first_accept_cycle = -1;
    load_vectors();
    idle(5);
    rst_n = 1'b1;

    // SECDED properties at every width
    secded_start = 1'b1;
    wait (&secded_done);
    secded_total = 0;
    for (int u = 0; u < SECDED_UNITS; u++) begin
      secded_total += secded_checks[u];
    end
    $display("secded: %0d decodes at widths 11 22 26 32 39 64", secded_total);

    // BCH encoder against galois
    encoder_checks = 0;
    for (int v = 0; v < vector_count; v++) begin
      enc_data = vec_gold_data[v];
      #1;
      if (enc_check !== vec_gold_check[v]) begin
        $fatal(1, "bch encoder: vector %0d check %h, expected %h", v, enc_check, vec_gold_check[v]);
      end
      if (bt_ref_bch_pkg::bch_check(vec_gold_data[v]) !== vec_gold_check[v]) begin
        $fatal(1, "reference bch_check: vector %0d check %h, expected %h", v,
               bt_ref_bch_pkg::bch_check(vec_gold_data[v]), vec_gold_check[v]);
      end
      encoder_checks++;
    end
    $display("bch encoder and reference bch_check: %0d vectors", encoder_checks);

    // every vector back to back, then one at a time
    idle(1);
    for (int v = 0; v < vector_count; v++) begin
      send(to_row(vec_rx_data[v], vec_rx_check[v]), vec_exp_data[v], vec_exp_status[v],
           vec_exp_errors[v], vec_flips[v]);
    end
    drain();
    for (int v = 0; v < vector_count; v++) begin
      send(to_row(vec_rx_data[v], vec_rx_check[v]), vec_exp_data[v], vec_exp_status[v],
           vec_exp_errors[v], vec_flips[v]);
      drain();
    end
    $display("bch decoder: %0d vectors twice, %0d outputs", vector_count, received);

    // every single error on a few golden words
    sweep_words = 0;
    for (int v = 0; v < vector_count && sweep_words < SINGLE_WORDS; v++) begin
      if (vec_flips[v] == 0) begin
        for (int p = 0; p < ROW_W; p++) begin
          send_with_errors(to_row(vec_gold_data[v], vec_gold_check[v]), 1, '{p, 0, 0});
        end
        sweep_words++;
      end
    end
    drain();

    // every double error on one random golden word
    clean_index = -1;
    for (int v = vector_count - 1; v >= 0 && clean_index < 0; v--) begin
      if (vec_flips[v] == 0) begin
        clean_index = v;
      end
    end
    golden = to_row(vec_gold_data[clean_index], vec_gold_check[clean_index]);
    for (int p = 0; p < ROW_W; p++) begin
      for (int q = p + 1; q < ROW_W; q++) begin
        send_with_errors(golden, 2, '{p, q, 0});
      end
    end
    drain();
    $display("bch decoder: every single error on %0d words, every double error on one word",
             sweep_words);

    // random triple errors
    for (int n = 0; n < RANDOM_TRIPLES; n++) begin
      random_positions(3, positions);
      pick = vector_index_t'($urandom_range(vector_count - 1));
      send_with_errors(to_row(vec_gold_data[pick], vec_gold_check[pick]), 3, positions);
    end
    drain();
    $display("bch decoder: %0d random triple errors", RANDOM_TRIPLES);

    // random traffic with random gaps
    for (int n = 0; n < RANDOM_WORDS; n++) begin
      send_random_word();
      if ($urandom_range(1) == 0) begin
        idle($urandom_range(3));
      end
    end
    drain();
    $display("bch decoder: %0d random words with gaps", RANDOM_WORDS);

    // reset in mid-traffic, with the next word waiting at the release
    fork
      begin
        // double errors keep every slow stage busy when the reset arrives
        for (int n = 0; n < RESET_BURST; n++) begin
          if (n < RESET_BURST / 2) begin
            random_positions(2, positions);
            pick = vector_index_t'($urandom_range(vector_count - 1));
            send_with_errors(to_row(vec_gold_data[pick], vec_gold_check[pick]), 2, positions);
          end else begin
            send_random_word();
          end
        end
      end
      begin
        idle(RESET_BURST / 2);
        rst_n = 1'b0;
        idle(3);
        rst_n = 1'b1;
        release_cycle = cycle;
        after_reset = 1'b1;
      end
    join
    drain();
    if (first_accept_cycle != release_cycle) begin
      $fatal(1, "first word after reset accepted in cycle %0d, reset released in %0d",
             first_accept_cycle, release_cycle);
    end
    if (dropped_by_reset == 0) begin
      $fatal(1, "reset hit no word in flight");
    end
    $display("bch decoder: reset with %0d words in flight, next word accepted at release",
             dropped_by_reset);

    // SUMMARY
    if (accepted != received + dropped_by_reset || in_flight != 0) begin
      $fatal(1, "accepted %0d, received %0d, dropped by reset %0d", accepted, received,
             dropped_by_reset);
    end
    $display("bch decoder: %0d accepted, %0d out (%0d clean, %0d corrected, %0d uncorrectable)",
             accepted, received, by_status[ECC_CLEAN], by_status[ECC_CORRECTED],
             by_status[ECC_UNCORRECTABLE]);
    $display("bch decoder: sent with 0/1/2/3/4/5 flips: %0d %0d %0d %0d %0d %0d, %0d stall cycles",
             by_flips[0], by_flips[1], by_flips[2], by_flips[3], by_flips[4], by_flips[5],
             stall_cycles);
    $display("cycles: %0d", cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
