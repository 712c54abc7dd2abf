// REGION FLOWS
// Every core may allocate in exactly one way of one region, so each request flow of the
// specification fills, hits and misses in that region, and lines leave the L2 while a core
// still holds them. Grants are the ones the specification gives for each flow, and every data
// and atomic result is checked by the reference model as usual.
function automatic line_t region_line(input bit mram, input int index);
  /*verilator no_inline_task*/
  return make_line(1, mram ? 5 : 3, 64'h9_0000 + 64'(mram ? 256 : 0) + 64'(index));
endfunction

task automatic restrict_allocation(input bit mram);
  /*verilator no_inline_task*/
  for (int c = 0; c < NUM_CORES; c++) begin
    if (mram) set_way_mask(c, 4'b0000, 12'b0000_0000_0001);
    else set_way_mask(c, 4'b0001, 12'b0000_0000_0000);
  end
endtask

task automatic region_hits(input bit mram);
  /*verilator no_inline_task*/
  result_t r;
  line_t   a;
  string   region;
  region = mram ? "MRAM" : "SRAM";
  a = region_line(mram, 0);

  load(0, a, r);
  expect_result(r, RSP_DATA, GRANT_E, {region, " ReadShared miss"});
  load(1, a, r);
  expect_result(r, RSP_DATA, GRANT_S, {region, " ReadShared hit with an E holder"});
  store(1, a, r);
  expect_result(r, RSP_ACK, GRANT_E, {region, " CleanUnique hit"});
  load(2, a, r);
  expect_result(r, RSP_DATA, GRANT_S, {region, " ReadShared hit with an M holder"});
  clean(2, a, 0, r);
  expect_result(r, RSP_ACK, GRANT_I, {region, " CleanShared hit"});
  atomic(3, addr_of(a) + 8, AMO_ADD, 1'b1, 64'h11, 64'h0, r);
  expect_true(r.rsp_op == RSP_ATOMIC && !r.error, {region, " Atomic hit not answered"});
  store(3, a, r);
  expect_result(r, RSP_DATA, GRANT_E, {region, " ReadUnique hit"});
  evict(3, a, r);
  expect_result(r, RSP_ACK, GRANT_I, {region, " WriteBack hit"});
  load(0, a, r);
  expect_result(r, RSP_DATA, GRANT_E, {region, " ReadShared hit after the WriteBack"});
  evict(0, a, r);
  expect_result(r, RSP_ACK, GRANT_I, {region, " Evict hit"});
  load(1, a, r);
  clean(1, a, 1, r);
  expect_result(r, RSP_ACK, GRANT_I, {region, " CleanInvalid hit"});
  expect_state(1, a, MESI_I, {region, " CleanInvalid requester"});
endtask

// One usable way per set, so each new line of the set pushes the last one out of the L2.
task automatic region_misses(input bit mram);
  /*verilator no_inline_task*/
  result_t r, r0, r1;
  line_t b, c, d, e, x, y;
  string region;
  int seq0, seq1;
  region = mram ? "MRAM" : "SRAM";
  b = region_line(mram, 1);
  c = region_line(mram, 2);
  d = region_line(mram, 3);
  e = region_line(mram, 4);

  load(0, b, r);
  store(1, c, r);
  expect_result(r, RSP_DATA, GRANT_E, {region, " ReadUnique miss"});
  evict(0, b, r);
  expect_result(r, RSP_ACK, GRANT_I, {region, " Evict miss"});
  store(2, d, r);
  evict(1, c, r);
  expect_result(r, RSP_ACK, GRANT_I, {region, " WriteBack miss"});
  atomic(3, addr_of(e), AMO_SWAP, 1'b0, 64'h5a5a, 64'h0, r);
  expect_true(r.rsp_op == RSP_ATOMIC && !r.error, {region, " Atomic miss not answered"});
  clean(0, region_line(mram, 5), 0, r);
  expect_result(r, RSP_ACK, GRANT_I, {region, " CleanShared miss"});
  clean(0, region_line(mram, 6), 1, r);
  expect_result(r, RSP_ACK, GRANT_I, {region, " CleanInvalid miss"});

  // CleanUnique of a core whose copy was invalidated on the way, for a line the L2 dropped
  x = region_line(mram, 7);
  y = region_line(mram, 8);
  load(0, x, r);
  load(1, x, r);
  load(2, y, r);
  snoop_hold[0] = 1;
  seq1 = push_cmd(1, new_cmd(CMD_STORE, x));
  wait_snoop(0, x);
  seq0 = push_cmd(0, new_cmd(CMD_STORE, x));
  wait_request(0, REQ_CLEAN_UNIQUE);
  snoop_hold[0] = 0;
  wait_idle();
  r0 = results[0][seq0];
  r1 = results[1][seq1];
  expect_result(r1, RSP_ACK, GRANT_E, {region, " CleanUnique that won"});
  expect_result(r0, RSP_DATA, GRANT_E, {region, " CleanUnique miss after losing the copy"});
  expect_state(0, x, MESI_M, {region, " CleanUnique-with-data requester"});
endtask

// Every core loads the same new lines in the same cycle, so the later requests merge into the
// first one's MSHR and all four are granted S.
task automatic region_merges(input bit mram);
  /*verilator no_inline_task*/
  int seq[NUM_CORES];
  string region;
  region = mram ? "MRAM" : "SRAM";
  for (int i = 0; i < 4; i++) begin
    line_t m;
    m = region_line(mram, 16 + i);
    for (int c = 0; c < NUM_CORES; c++) seq[c] = push_cmd(c, new_cmd(CMD_LOAD, m));
    wait_idle();
    for (int c = 0; c < NUM_CORES; c++) begin
      expect_true(results[c][seq[c]].rsp_op == RSP_DATA && !results[c][seq[c]].error, $sformatf(
                  "%s merged ReadShared of core %0d not answered with data", region, c));
    end
  end
endtask

// Stride streams that the prefetcher follows. The lines two strides ahead of each stream are
// first read and dropped by another core, so the first prefetches find them in the L2.
task automatic region_prefetches(input bit mram);
  /*verilator no_inline_task*/
  load_stream_t streams[$];
  int demanded, expected_hits;
  bit error;
  result_t r;
  longint page;
  page = mram ? 64'h6_0100 : 64'h6_0200;
  prefetch_clear();
  for (int k = 1; k < 6; k++) begin
    load(1, line_t'(page * 64 + 4 + k), r);
    evict(1, line_t'(page * 64 + 4 + k), r);
  end
  add_stream(streams, 0, pc_for_stream(0, 0), page, 4, 1);
  add_stream(streams, 2, pc_for_stream(1, 2), page + 1, 40, -1);
  apb_write(CTRL_ADDR, 32'h2, error);
  tick(8);
  play_streams(streams, 10, demanded, expected_hits);
  wait_quiet();
  apb_write(CTRL_ADDR, 32'h0, error);
  tick(8);
  expect_true(expected_hits > 0, $sformatf(
              "%s streams: no demand load found its line prefetched", mram ? "MRAM" : "SRAM"));
endtask

task automatic test_cover_regions();
  /*verilator no_inline_task*/
  for (int region = 0; region < 2; region++) begin
    restrict_allocation(region == 1);
    region_hits(region == 1);
    region_misses(region == 1);
    region_merges(region == 1);
    region_prefetches(region == 1);
    wait_idle();
  end
  for (int c = 0; c < NUM_CORES; c++) set_way_mask(c, '1, '1);
  end_check();
endtask
