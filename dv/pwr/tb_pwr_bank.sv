// Bank-side model of bt_pwr_if: tag rows, steps with write-backs, quiesce and idle.
module tb_pwr_bank
  import bt_pkg::*;
#(
    parameter int BANK  = 0,
    parameter int SETS  = 1024,
    parameter int SET_W = 10,
    parameter int TAG_W = 22
) (
    input logic          clk,          // gated bank clock
    input logic          rst_n,
    input longint        now,
    input logic          event_pulse,  // an input the bank must see, sent with a wake
          bt_pwr_if.bank pwr_if
);

  localparam int WalkCycles = SETS > 1024 ? SETS : 1024;
  localparam int ReadLatency = 4;

  // ROWS
  logic [TAG_W-1:0] tag[SETS][MRAM_WAYS];
  bit line_valid[SETS][MRAM_WAYS];
  bit dirty[SETS][MRAM_WAYS];
  bit poison[SETS][MRAM_WAYS];
  bit retired[SETS][MRAM_WAYS];
  bit sram_valid[SETS][SRAM_WAYS];
  bit sram_dirty[SETS][SRAM_WAYS];

  // Loop bounds are variables, so that the simulator keeps the loops of the helpers below
  // instead of unrolling them at every call.
  int unsigned set_count = SETS;
  int unsigned way_count = MRAM_WAYS;
  int unsigned sram_count = SRAM_WAYS;

  // TEST CONTROLS
  bit sf_empty_ctl = 1'b1;
  bit [SRAM_PAIRS-1:0] pair_busy_ctl = '0;
  int unsigned busy_ctl = 0;  // cycles the bank stays busy
  int unsigned ready_percent = 70;
  int unsigned quiesce_delay = 20;

  // OBSERVATIONS
  int unsigned edges = 0;  // gated clock edges seen
  int unsigned write_backs = 0;
  int unsigned sram_write_backs = 0;
  longint last_sram_write_back = 0;  // cycle of the last SRAM write-back response
  int unsigned steps_seen[8];
  int unsigned tag_writes = 0;
  int unsigned mram_cleaned[SETS];  // clean steps on MRAM ways of the set
  int unsigned wake_seen = 0;  // edges with pwr_if.wake high
  int unsigned events_seen = 0;

  // EXPECTED ROWS
  logic [TAG_W-1:0] saved_tag[SETS][MRAM_WAYS];
  bit saved_valid[SETS][MRAM_WAYS];
  bit saved_dirty[SETS][MRAM_WAYS];
  bit saved_poison[SETS][MRAM_WAYS];
  bit saved_retired[SETS][MRAM_WAYS];

  // READ PIPELINE
  int unsigned read_set_q[$];
  int unsigned read_due_q[$];
  int unsigned write_back_due[$];
  bit write_back_sram[$];
  int unsigned walk_left;
  int unsigned recent_step;  // pass latency of the last accepted step
  int unsigned quiesce_count;
  bit rd_ready_q;
  bit wr_ready_q;
  bit step_ready_q;
  bit steps_idle_q;
  bit quiesced_q;
  bit bank_idle_q;

  task automatic clear_rows();
    for (int s = 0; s < set_count; s++) begin
      for (int w = 0; w < way_count; w++) begin
        line_valid[s][w] = 1'b0;
        dirty[s][w] = 1'b0;
        poison[s][w] = 1'b0;
        retired[s][w] = 1'b0;
      end
      for (int w = 0; w < sram_count; w++) begin
        sram_valid[s][w] = 1'b0;
        sram_dirty[s][w] = 1'b0;
      end
    end
  endtask

  // TEST HELPERS
  task automatic fill_random();
    for (int s = 0; s < set_count; s++) begin
      for (int w = 0; w < way_count; w++) begin
        tag[s][w] = TAG_W'({$urandom, $urandom});
        line_valid[s][w] = $urandom_range(99) < 70;
        dirty[s][w] = line_valid[s][w] && $urandom_range(99) < 40;
        poison[s][w] = line_valid[s][w] && $urandom_range(99) < 3;
        retired[s][w] = !line_valid[s][w] && $urandom_range(99) < 5;
      end
      for (int w = 0; w < sram_count; w++) begin
        sram_valid[s][w] = $urandom_range(99) < 60;
        sram_dirty[s][w] = sram_valid[s][w] && $urandom_range(99) < 50;
      end
    end
  endtask

  task automatic save_rows();
    for (int s = 0; s < set_count; s++) begin
      for (int w = 0; w < way_count; w++) begin
        saved_tag[s][w] = tag[s][w];
        saved_valid[s][w] = line_valid[s][w];
        saved_dirty[s][w] = dirty[s][w];
        saved_poison[s][w] = poison[s][w];
        saved_retired[s][w] = retired[s][w];
      end
    end
  endtask

  // Sets in lost_sets must be all invalid, every other set must equal the saved rows.
  function automatic int unsigned compare_rows(input bit lost_sets[SETS], input bit none_saved);
    int unsigned errors;
    errors = 0;
    for (int s = 0; s < set_count; s++) begin
      for (int w = 0; w < way_count; w++) begin
        if (lost_sets[s] || none_saved) begin
          if (line_valid[s][w] || dirty[s][w] || poison[s][w] || retired[s][w]) errors++;
        end else if (line_valid[s][w] != saved_valid[s][w] || dirty[s][w] != saved_dirty[s][w] ||
                     poison[s][w] != saved_poison[s][w] || retired[s][w] != saved_retired[s][w] ||
                     (saved_valid[s][w] && tag[s][w] != saved_tag[s][w])) begin
          if (errors < 4) begin
            $display(
                "bank %0d set %0d way %0d: restored %0d/%0d/%0d/%0d %h, saved %0d/%0d/%0d/%0d %h",
                BANK, s, w + SRAM_WAYS, line_valid[s][w], dirty[s][w], poison[s][w], retired[s][w],
                tag[s][w], saved_valid[s][w], saved_dirty[s][w], saved_poison[s][w],
                saved_retired[s][w], saved_tag[s][w]);
          end
          errors++;
        end
      end
    end
    return errors;
  endfunction

  function automatic int unsigned sram_left();
    int unsigned count;
    count = 0;
    for (int s = 0; s < set_count; s++) begin
      for (int w = 0; w < sram_count; w++) count += sram_valid[s][w];
    end
    return count;
  endfunction

  function automatic int unsigned pair_left(input int pair, input bit dirty_only);
    int unsigned count;
    count = 0;
    for (int s = 0; s < set_count; s++) begin
      for (int w = 2 * pair; w < 2 * pair + 2; w++) begin
        count += sram_valid[s][w] && (!dirty_only || sram_dirty[s][w]);
      end
    end
    return count;
  endfunction

  function automatic int unsigned dirty_mram(input int unsigned set);
    int unsigned count;
    count = 0;
    for (int w = 0; w < way_count; w++) count += line_valid[set][w] && dirty[set][w];
    return count;
  endfunction

  function automatic bit pending();
    return write_back_due.size() != 0;
  endfunction

  function automatic bit busy();
    return read_set_q.size() != 0 || write_back_due.size() != 0 || recent_step != 0 ||
        busy_ctl != 0 || walk_left != 0 || pwr_if.tag_rsp_valid;
  endfunction

  always @(posedge clk) begin
    edges <= edges + 1;
    if (pwr_if.wake) wake_seen <= wake_seen + 1;
    if (event_pulse) events_seen <= events_seen + 1;
    if (!rst_n) begin
      clear_rows();
      read_set_q.delete();
      read_due_q.delete();
      write_back_due.delete();
      write_back_sram.delete();
      walk_left = WalkCycles;
      recent_step = 0;
      quiesce_count = 0;
      pwr_if.tag_rsp_valid <= 1'b0;
      rd_ready_q <= 1'b0;
      wr_ready_q <= 1'b0;
      step_ready_q <= 1'b0;
    end else begin
      if (walk_left != 0) walk_left--;
      if (busy_ctl != 0) busy_ctl--;
      if (recent_step != 0) recent_step--;
      quiesce_count = pwr_if.quiesce_req ? quiesce_count + 1 : 0;

      // tag-row reads answer in order
      pwr_if.tag_rsp_valid <= 1'b0;
      if (read_set_q.size() != 0 && read_due_q[0] == 0) begin
        int unsigned s;
        s = read_set_q.pop_front();
        void'(read_due_q.pop_front());
        pwr_if.tag_rsp_valid <= 1'b1;
        for (int w = 0; w < way_count; w++) begin
          pwr_if.tag_rsp_tag[w]        <= tag[s][w];
          pwr_if.tag_rsp_line_valid[w] <= line_valid[s][w];
          pwr_if.tag_rsp_dirty[w]      <= dirty[s][w];
          pwr_if.tag_rsp_poison[w]     <= poison[s][w];
          pwr_if.tag_rsp_retired[w]    <= retired[s][w];
        end
      end
      foreach (read_due_q[i]) if (read_due_q[i] != 0) read_due_q[i]--;
      if (pwr_if.tag_rd_valid && rd_ready_q) begin
        read_set_q.push_back(int'(pwr_if.tag_rd_set));
        read_due_q.push_back(ReadLatency);
      end

      // tag-row writes
      if (pwr_if.tag_wr_valid && wr_ready_q) begin
        int unsigned s;
        s = int'(pwr_if.tag_wr_set);
        tag_writes++;
        for (int w = 0; w < way_count; w++) begin
          tag[s][w] = pwr_if.tag_wr_tag[w];
          line_valid[s][w] = pwr_if.tag_wr_line_valid[w];
          dirty[s][w] = pwr_if.tag_wr_dirty[w];
          poison[s][w] = pwr_if.tag_wr_poison[w];
          retired[s][w] = pwr_if.tag_wr_retired[w];
        end
      end

      // steps
      if (pwr_if.step_valid && step_ready_q) begin
        int unsigned s;
        int unsigned w;
        bit write_back;
        s = int'(pwr_if.step_set);
        w = int'(pwr_if.step_way);
        write_back = 1'b0;
        steps_seen[int'(pwr_if.step_op)]++;
        recent_step = 4;
        if (w < SRAM_WAYS) begin
          if (pwr_if.step_op != MAINT_INVALIDATE_SET_WAY && sram_valid[s][w] && sram_dirty[s][w]) begin
            write_back = 1'b1;
            sram_dirty[s][w] = 1'b0;
          end
          if (pwr_if.step_op != MAINT_CLEAN_SET_WAY) sram_valid[s][w] = 1'b0;
        end else begin
          if (pwr_if.step_op == MAINT_CLEAN_SET_WAY) mram_cleaned[s]++;
          if (pwr_if.step_op != MAINT_INVALIDATE_SET_WAY && line_valid[s][w-SRAM_WAYS] &&
              dirty[s][w-SRAM_WAYS]) begin
            write_back = 1'b1;
            dirty[s][w-SRAM_WAYS] = 1'b0;
          end
          if (pwr_if.step_op != MAINT_CLEAN_SET_WAY) line_valid[s][w-SRAM_WAYS] = 1'b0;
        end
        if (write_back) begin
          write_back_due.push_back(5 + $urandom_range(30));
          write_back_sram.push_back(w < SRAM_WAYS);
        end
      end
      foreach (write_back_due[i]) if (write_back_due[i] != 0) write_back_due[i]--;
      while (write_back_due.size() != 0 && write_back_due[0] == 0) begin
        void'(write_back_due.pop_front());
        write_backs++;
        if (write_back_sram.pop_front()) begin
          sram_write_backs++;
          last_sram_write_back = now;
        end
      end

      rd_ready_q   <= $urandom_range(99) < ready_percent;
      wr_ready_q   <= walk_left == 0 && $urandom_range(99) < ready_percent;
      step_ready_q <= $urandom_range(99) < ready_percent;
    end
    steps_idle_q <= write_back_due.size() == 0 && recent_step == 0;
    quiesced_q <= rst_n && pwr_if.quiesce_req && quiesce_count >= quiesce_delay &&
        write_back_due.size() == 0 && recent_step == 0;
    bank_idle_q <= rst_n && !busy() && !pwr_if.quiesce_req;
  end

  assign pwr_if.tag_rd_ready = rd_ready_q;
  assign pwr_if.tag_wr_ready = wr_ready_q;
  assign pwr_if.step_ready = step_ready_q;
  assign pwr_if.steps_idle = steps_idle_q;
  assign pwr_if.quiesced = quiesced_q;
  assign pwr_if.sf_empty = sf_empty_ctl;
  assign pwr_if.pair_busy = pair_busy_ctl;
  assign pwr_if.bank_idle = bank_idle_q;

endmodule
