// Reference of MRAM row contents that checks every response and retirement of the controller.
// The monitor updates its tables in place, in the order the controller must see them.
/* verilator lint_off BLKSEQ */
module tb_mramc_ref
  import bt_pkg::*;
#(
    parameter int SET_W = 10,
    parameter int TAG_W = 6
) (
    input logic      clk,
    input logic      rst_n,
          bt_mram_if mon
);

  localparam int TAGS = 1 << TAG_W;

  typedef logic [LINE_W-1:0] line_t;

  // CONTENTS, keyed by {set, way}
  line_t       line           [int];
  ecc_status_e status_override[int];  // expected status of array reads while a flip is stored
  bit          skip_data      [int];  // uncorrectable rows: data is not compared

  // READS IN FLIGHT
  bit          tag_busy       [TAGS];  // set by the driver at push, cleared at the response
  bit          expect_valid   [TAGS];
  line_t       expect_data    [TAGS];
  ecc_status_e expect_status  [TAGS];
  bit          expect_skip    [TAGS];
  int          expect_key     [TAGS];
  longint      accept_cycle   [TAGS];
  int          last_latency   [TAGS];

  longint      cycle;
  longint      responses;
  longint      retirements;
  longint      status_counts  [   4];

  function automatic int key_of(input logic [SET_W-1:0] set, input logic [MRAM_WAY_W-1:0] way);
    return (int'(set) << MRAM_WAY_W) | int'(way);
  endfunction

  function automatic bit known(input int key);
    return line.exists(key);
  endfunction

  function automatic int outstanding();
    int count;
    count = 0;
    for (int t = 0; t < TAGS; t++) count += int'(tag_busy[t]);
    return count;
  endfunction

  function automatic void forget(input int key);
    line.delete(key);
    status_override.delete(key);
    skip_data.delete(key);
  endfunction

  initial begin
    cycle = 0;
    responses = 0;
    retirements = 0;
    for (int s = 0; s < 4; s++) status_counts[s] = 0;
    for (int t = 0; t < TAGS; t++) begin
      tag_busy[t] = 1'b0;
      expect_valid[t] = 1'b0;
    end
  end

  always @(posedge clk) begin
    int key;
    cycle++;
    if (!rst_n) begin
      for (int t = 0; t < TAGS; t++) begin
        expect_valid[t] = 1'b0;
        tag_busy[t] = 1'b0;
      end
    end else begin
      // responses
      if (mon.rsp_valid) begin
        int t;
        t = int'(mon.rsp_tag);
        if (!expect_valid[t]) $fatal(1, "ref: response for tag %0d with no read outstanding", t);
        if (mon.rsp_status != expect_status[t]) begin
          $fatal(1, "ref: tag %0d key 0x%0h status %0d, expected %0d", t, expect_key[t],
                 mon.rsp_status, expect_status[t]);
        end
        if (!expect_skip[t] && mon.rsp_status != ECC_UNCORRECTABLE &&
            mon.rsp_data != expect_data[t]) begin
          $fatal(1, "ref: tag %0d key 0x%0h data mismatch\n got %h\n exp %h", t, expect_key[t],
                 mon.rsp_data, expect_data[t]);
        end
        status_counts[mon.rsp_status]++;
        last_latency[t] = int'(cycle - accept_cycle[t]);
        expect_valid[t] = 1'b0;
        tag_busy[t] = 1'b0;
        responses++;
      end

      // reads see the contents before a write accepted in the same cycle
      if (mon.rd_valid) begin
        int t;
        t   = int'(mon.rd_tag);
        key = key_of(mon.rd_set, mon.rd_way);
        if (expect_valid[t]) $fatal(1, "ref: tag %0d reused while outstanding", t);
        if (!line.exists(key)) $fatal(1, "ref: test reads unknown key 0x%0h", key);
        expect_valid[t] = 1'b1;
        expect_data[t] = line[key];
        expect_key[t] = key;
        expect_status[t] = status_override.exists(key) ? status_override[key] : ECC_CLEAN;
        expect_skip[t] = skip_data.exists(key);
        accept_cycle[t] = cycle;
      end

      // retirement hands over every write accepted before the handshake
      if (mon.retire_valid && mon.retire_ready) begin
        key = key_of(mon.retire_set, mon.retire_way);
        if (!line.exists(key)) $fatal(1, "ref: retirement of unknown key 0x%0h", key);
        if (mon.retire_data != line[key]) begin
          $fatal(1, "ref: retirement of key 0x%0h data mismatch\n got %h\n exp %h", key,
                 mon.retire_data, line[key]);
        end
        forget(key);
        retirements++;
      end

      if (mon.wr_valid) begin
        key = key_of(mon.wr_set, mon.wr_way);
        line[key] = mon.wr_data;
        status_override.delete(key);
        skip_data.delete(key);
      end
    end
  end

endmodule
/* verilator lint_on BLKSEQ */
