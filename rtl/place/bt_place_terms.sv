// Per-reuse energy terms and the window end, registered from the predictor configuration.
module bt_place_terms
  import bt_pkg::*;
  import bt_place_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    // E_MEM_WR and the debug index are not used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  place_cfg_t                  cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output energy_table_t               energy_table,
    output logic          [COUNT_W-1:0] window_last,   // access count before the last access
    output logic          [        7:0] inc_ro,
    output logic          [        7:0] inc_wo,
    output logic          [        7:0] inc_rw,
    output logic                        settling       // terms do not yet follow cfg
);

  localparam int PairW = ENERGY_WEIGHT_W + 1;

  // FIRST STAGE
  // The three-weight terms take two adds, so the pair sums are registered first.
  logic [1:0][PairW-1:0] tag_mram_q;
  logic [1:0][PairW-1:0] fill_sram_q;
  logic [1:0][PairW-1:0] fill_mram_q;
  logic [1:0][ENERGY_WEIGHT_W-1:0] sram_q;
  logic [1:0][ENERGY_WEIGHT_W-1:0] mram_q;
  logic [ENERGY_WEIGHT_W-1:0] memory_q;

  always_ff @(posedge clk) begin
    tag_mram_q[0]  <= PairW'(cfg.e_tag_rd) + PairW'(cfg.e_mram_rd);
    tag_mram_q[1]  <= PairW'(cfg.e_tag_wr) + PairW'(cfg.e_mram_wr);
    fill_sram_q[0] <= PairW'(cfg.e_tag_rd) + PairW'(cfg.e_sram_wr);
    fill_sram_q[1] <= PairW'(cfg.e_tag_wr) + PairW'(cfg.e_sram_wr);
    fill_mram_q[0] <= PairW'(cfg.e_tag_rd) + PairW'(cfg.e_mram_wr);
    fill_mram_q[1] <= PairW'(cfg.e_tag_wr) + PairW'(cfg.e_mram_wr);
    sram_q[0]      <= cfg.e_sram_rd;
    sram_q[1]      <= cfg.e_sram_wr;
    mram_q[0]      <= cfg.e_mram_rd;
    mram_q[1]      <= cfg.e_mram_wr;
    memory_q       <= cfg.e_mem_rd;
  end

  // TABLE
  // A miss reads the line from memory and writes it into the region, whatever the access type,
  // so the long terms take E_MEM_RD and the region's write energy.
  always_ff @(posedge clk) begin
    for (int write = 0; write < 2; write++) begin
      energy_table[write][REUSE_SHORT].sram <= ENERGY_TERM_W'(sram_q[write]);
      energy_table[write][REUSE_SHORT].mram <= ENERGY_TERM_W'(mram_q[write]);
      energy_table[write][REUSE_MEDIUM].sram <= ENERGY_TERM_W'(memory_q);
      energy_table[write][REUSE_MEDIUM].mram <= ENERGY_TERM_W'(tag_mram_q[write]);
      energy_table[write][REUSE_LONG].sram <= ENERGY_TERM_W'(fill_sram_q[write])
          + ENERGY_TERM_W'(memory_q);
      energy_table[write][REUSE_LONG].mram <= ENERGY_TERM_W'(fill_mram_q[write])
          + ENERGY_TERM_W'(memory_q);
    end
  end

  // SETTLING
  // Events are held from the cycle a training register changes until the table follows it, so
  // that every event trains with the values in force when it is taken.
  localparam int TrainingW = 4 * 8 + 7 * ENERGY_WEIGHT_W;

  logic [TrainingW-1:0] training;
  logic [TrainingW-1:0] training_q;
  logic [1:0] settle_q;
  logic changed;

  assign training = {
    cfg.window,
    cfg.inc_ro,
    cfg.inc_wo,
    cfg.inc_rw,
    cfg.e_sram_rd,
    cfg.e_sram_wr,
    cfg.e_mram_rd,
    cfg.e_mram_wr,
    cfg.e_tag_rd,
    cfg.e_tag_wr,
    cfg.e_mem_rd
  };
  assign changed = training != training_q;

  always_ff @(posedge clk) begin
    training_q <= training;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settle_q <= 2'd2;
    end else if (changed) begin
      settle_q <= 2'd2;
    end else if (settle_q != '0) begin
      settle_q <= settle_q - 1'b1;
    end
  end

  assign settling = changed || settle_q != '0;

  // WINDOW AND INCREMENTS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_last <= '0;
      inc_ro <= '0;
      inc_wo <= '0;
      inc_rw <= '0;
    end else begin
      window_last <= (cfg.window == '0) ? '0 : cfg.window - 1'b1;
      inc_ro <= cfg.inc_ro;
      inc_wo <= cfg.inc_wo;
      inc_rw <= cfg.inc_rw;
    end
  end

endmodule
