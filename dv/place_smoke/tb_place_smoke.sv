// Smoke test of bt_place against a behavioral model of the training rules.
module tb_place_smoke;
  import bt_pkg::*;
  import bt_tb_pkg::*;

  logic clk = 1'b0;
  logic rst_n;
  place_cfg_t cfg;
  logic [2:0][31:0] pred_data;

  always #5 clk = !clk;

  bt_tb_watchdog #(.MAX_CYCLES(400_000)) u_watchdog (.clk(clk));

  // DEVICE
  bt_place_if place_if[NUM_BANKS] ();

  bt_place u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .place_if (place_if),
      .cfg      (cfg),
      .pred_data(pred_data)
  );

  // BANK DRIVERS
  place_event_t queue[NUM_BANKS][$];
  logic [NUM_BANKS-1:0] valid;
  logic [NUM_BANKS-1:0] ready;
  place_event_t [NUM_BANKS-1:0] data;
  logic [NUM_BANKS-1:0] update_valid;
  logic [NUM_BANKS-1:0][SIG_INDEX_W-1:0] update_index;
  place_decision_t [NUM_BANKS-1:0] update_decision;
  int unsigned gap_percent;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    assign place_if[bank].event_valid = valid[bank];
    assign place_if[bank].event_data = data[bank];
    assign ready[bank] = place_if[bank].event_ready;
    assign update_valid[bank] = place_if[bank].update_valid;
    assign update_index[bank] = place_if[bank].update_index;
    assign update_decision[bank] = place_if[bank].update_decision;
  end

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (!rst_n) begin
        valid[bank] <= 1'b0;
      end else if (!valid[bank] || ready[bank]) begin
        if (valid[bank]) void'(queue[bank].pop_front());
        if (queue[bank].size() > 0 && ($urandom % 100) >= gap_percent) begin
          valid[bank] <= 1'b1;
          data[bank]  <= queue[bank][0];
        end else begin
          valid[bank] <= 1'b0;
        end
      end
    end
  end

  // MODEL
  typedef struct {
    int sram_weight;
    int mram_weight;
    int dead;
    int trained;
    int access_count;
    int write_count;
    longint sram_sum;
    longint mram_sum;
  } model_entry_t;

  model_entry_t model[PLACE_ENTRIES];
  bit touched[PLACE_ENTRIES];
  longint accepted;

  function automatic longint saturate(input longint value);
    return (value > 64'hFFFFF) ? 64'hFFFFF : value;
  endfunction

  function automatic int clamp(input int value);
    return (value > 255) ? 255 : value;
  endfunction

  function automatic void apply(input place_event_t event_data);
    int index;
    longint tag;
    longint sram;
    longint mram;
    longint memory;
    longint sram_add;
    longint mram_add;
    longint s;
    longint m;
    int window;
    bit holds;
    int increment;
    int a;
    int b;
    int top;
    index = int'(event_data.sig_index);
    touched[index] = 1'b1;
    if (event_data.eviction) begin
      if (event_data.reused)
        model[index].dead = (model[index].dead == 0) ? 0 : model[index].dead - 1;
      else model[index].dead = (model[index].dead == 3) ? 3 : model[index].dead + 1;
      return;
    end
    tag = event_data.is_write ? longint'(cfg.e_tag_wr) : longint'(cfg.e_tag_rd);
    sram = event_data.is_write ? longint'(cfg.e_sram_wr) : longint'(cfg.e_sram_rd);
    mram = event_data.is_write ? longint'(cfg.e_mram_wr) : longint'(cfg.e_mram_rd);
    memory = longint'(cfg.e_mem_rd);
    case (event_data.reuse)
      REUSE_SHORT: begin
        sram_add = sram;
        mram_add = mram;
      end
      REUSE_MEDIUM: begin
        sram_add = memory;
        mram_add = tag + mram;
      end
      default: begin
        sram_add = tag + longint'(cfg.e_sram_wr) + memory;
        mram_add = tag + longint'(cfg.e_mram_wr) + memory;
      end
    endcase
    model[index].access_count = (model[index].access_count + 1) % 256;
    model[index].write_count = (model[index].write_count + int'(event_data.is_write)) % 256;
    model[index].sram_sum = saturate(model[index].sram_sum + sram_add);
    model[index].mram_sum = saturate(model[index].mram_sum + mram_add);
    window = (cfg.window == 0) ? 1 : int'(cfg.window);
    if (model[index].access_count != window) return;
    s = model[index].sram_sum;
    m = model[index].mram_sum;
    if (model[index].write_count == 0) begin
      holds = s + (s >>> 5) + (s >>> 6) > m;
      increment = int'(cfg.inc_ro);
    end else if (model[index].write_count == model[index].access_count) begin
      holds = s - (s >>> 5) - (s >>> 6) > m;
      increment = int'(cfg.inc_wo);
    end else begin
      holds = s > m;
      increment = int'(cfg.inc_rw);
    end
    a = -model[index].sram_weight;
    b = -model[index].mram_weight;
    if (holds) b += increment;
    else a += increment;
    top = (a > b) ? a : b;
    model[index].sram_weight = clamp(top - a);
    model[index].mram_weight = clamp(top - b);
    model[index].access_count = 0;
    model[index].write_count = 0;
    model[index].sram_sum = 0;
    model[index].mram_sum = 0;
    model[index].trained = 1;
  endfunction

  function automatic place_decision_t model_decision(input int index);
    place_decision_t decision;
    decision.valid = model[index].trained != 0
        && model[index].sram_weight != model[index].mram_weight;
    decision.mram = model[index].mram_weight < model[index].sram_weight;
    decision.dead = model[index].dead == 3;
    return decision;
  endfunction

  // MONITORS
  place_decision_t copy[NUM_BANKS][PLACE_ENTRIES];
  int per_slice[NUM_CORES];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int core = 0; core < NUM_CORES; core++) per_slice[core] = 0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (valid[bank] && ready[bank]) begin
          apply(data[bank]);
          accepted++;
          per_slice[data[bank].sig_index[SIG_INDEX_W-1-:CORE_W]]++;
        end
      end
      for (int core = 0; core < NUM_CORES; core++) begin
        check(per_slice[core] <= 1, $sformatf(
              "slice %0d took %0d events in one cycle", core, per_slice[core]));
      end
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (update_valid[bank]) begin
          copy[bank][update_index[bank]] = update_decision[bank];
        end
      end
    end
  end

  // STIMULUS
  int unsigned seed;
  int hot[8];

  function automatic place_event_t random_event(input int focus);
    place_event_t event_data;
    int pick;
    pick = $urandom % 100;
    if (focus == 1 && pick < 70) event_data.sig_index = SIG_INDEX_W'(hot[$urandom%8]);
    else if (focus == 2) event_data.sig_index = SIG_INDEX_W'(hot[$urandom%2]);
    else event_data.sig_index = SIG_INDEX_W'($urandom);
    event_data.eviction = ($urandom % 100) < 25;
    event_data.is_write = 1'($urandom % 2);
    event_data.reuse = reuse_e'($urandom % 3);
    event_data.reused = 1'($urandom % 2);
    return event_data;
  endfunction

  task automatic drain();
    int quiet;
    quiet = 0;
    while (quiet < 40) begin
      @(posedge clk);
      quiet = (queue[0].size() + queue[1].size() + queue[2].size() + queue[3].size() == 0)
          ? quiet + 1 : 0;
    end
  endtask

  task automatic random_phase(input int events, input int focus);
    for (int count = 0; count < events; count++) begin
      queue[$urandom%NUM_BANKS].push_back(random_event(focus));
    end
    drain();
  endtask

  task automatic set_config(input int window, input bit heavy);
    cfg.window = 8'(window);
    cfg.inc_ro = 8'($urandom);
    cfg.inc_wo = 8'($urandom % 4);
    cfg.inc_rw = 8'($urandom % 32);
    cfg.e_sram_rd = heavy ? 16'hFFFF - 16'($urandom % 8) : 16'(100 + $urandom % 200);
    cfg.e_sram_wr = heavy ? 16'hFFFF : 16'(100 + $urandom % 200);
    cfg.e_mram_rd = heavy ? 16'hFFF0 : 16'(50 + $urandom % 100);
    cfg.e_mram_wr = heavy ? 16'hFFFF : 16'(400 + $urandom % 600);
    cfg.e_tag_rd = 16'($urandom % 20);
    cfg.e_tag_wr = 16'($urandom % 20);
    cfg.e_mem_rd = heavy ? 16'hFFFF : 16'(1500 + $urandom % 1000);
    cfg.e_mem_wr = 16'($urandom);
    repeat (4) @(posedge clk);
  endtask

  // Every touched entry is shown through PRED_DATA and compared field by field, and every
  // bank's decision copy is compared with the model.
  task automatic sweep();
    for (int index = 0; index < PLACE_ENTRIES; index++) begin
      logic [2:0][31:0] expected;
      if (!touched[index]) continue;
      cfg.debug_index = SIG_INDEX_W'(index);
      repeat (16) @(posedge clk);
      expected[0] = {
        5'b0,
        8'(model[index].access_count),
        1'(model[index].trained),
        2'(model[index].dead),
        8'(model[index].mram_weight),
        8'(model[index].sram_weight)
      };
      expected[1] = 32'(model[index].sram_sum);
      expected[2] = {4'b0, 8'(model[index].write_count), 20'(model[index].mram_sum)};
      for (int word = 0; word < 3; word++) begin
        check(pred_data[word] == expected[word], $sformatf(
              "entry %0d PRED_DATA%0d: expected %h, seen %h",
              index,
              word,
              expected[word],
              pred_data[word]
              ));
      end
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int index = 0; index < PLACE_ENTRIES; index++) begin
        check(copy[bank][index] == model_decision(index), $sformatf(
              "bank %0d decision of entry %0d: expected %b, seen %b",
              bank,
              index,
              model_decision(
                  index
              ),
              copy[bank][index]
              ));
      end
    end
  endtask

  // One entry fed from one bank must go at one event per cycle, and distinct entries of one
  // index parity at one event every two cycles.
  task automatic rate(input int stride, input int events, input int limit, input string name);
    int start;
    int cycles;
    for (int count = 0; count < events; count++) begin
      place_event_t event_data;
      event_data = random_event(0);
      event_data.sig_index = SIG_INDEX_W'((hot[0] & 32'h300) | ((count * stride) & 32'hFF));
      queue[0].push_back(event_data);
    end
    start  = int'(accepted);
    cycles = 0;
    while (int'(accepted) - start < events) begin
      @(posedge clk);
      cycles++;
    end
    $display("rate %s: %0d events in %0d cycles", name, events, cycles);
    check(cycles <= limit, $sformatf(
          "rate %s: %0d events took %0d cycles, limit %0d", name, events, cycles, limit));
    drain();
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int index = 0; index < 8; index++) hot[index] = int'($urandom % PLACE_ENTRIES);
    for (int index = 0; index < PLACE_ENTRIES; index++) begin
      model[index]   = '{default: 0};
      touched[index] = 1'b0;
      for (int bank = 0; bank < NUM_BANKS; bank++) copy[bank][index] = '0;
    end
    accepted = 0;
    gap_percent = 0;
    cfg = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    set_config(20, 1'b0);
    repeat (300) @(posedge clk);

    // every result the window can have
    set_config(3, 1'b0);
    random_phase(3000, 1);
    set_config(1, 1'b0);
    random_phase(2000, 2);
    set_config(0, 1'b0);
    gap_percent = 30;
    random_phase(2000, 0);
    set_config(20, 1'b1);
    gap_percent = 0;
    random_phase(4000, 1);
    set_config(2, 1'b0);
    random_phase(3000, 0);
    sweep();

    // throughput
    set_config(5, 1'b0);
    rate(0, 200, 215, "one entry");
    rate(2, 200, 415, "one parity");
    rate(1, 200, 215, "both parities");
    sweep();

    $display("accepted %0d events", accepted);
    report("tb_place_smoke");
    $finish;
  end

endmodule
