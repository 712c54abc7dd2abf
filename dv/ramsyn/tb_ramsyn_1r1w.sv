// One two-port RAM wrapper in its synthesis view beside the two-port model, on random traffic.
module tb_ramsyn_1r1w #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 8
) (
    input  logic   clk,
    output longint compared,
    output longint collisions  // same-row reads skipped in a macro view
);

  localparam int AddrW = $clog2(DEPTH);
  localparam int HotAddresses = 4;
  localparam bit InMacros = DEPTH * WIDTH > bt_macro_pkg::FLOP_MAX_BITS;

  logic             rd_en;
  logic [AddrW-1:0] rd_addr;
  logic             wr_en;
  logic [AddrW-1:0] wr_addr;
  logic [WIDTH-1:0] wr_data;
  logic [WIDTH-1:0] view_rdata;
  logic [WIDTH-1:0] model_rdata;

  bt_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_view (
      .clk      (clk),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(view_rdata),
      .wr_en_i  (wr_en),
      .wr_addr_i(wr_addr),
      .wr_data_i(wr_data)
  );

  bt_sram_1r1w_array #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_model (
      .clk       (clk),
      .rd_ce_in  (rd_en),
      .rd_addr_in(rd_addr),
      .rd_out    (model_rdata),
      .wr_ce_in  (wr_en),
      .wr_addr_in(wr_addr),
      .wd_in     (wr_data)
  );

  // STIMULUS
  int unsigned hot[HotAddresses];
  bit written[DEPTH];
  bit hold_valid = 1'b0;  // the last read found a written row
  int unsigned last_read;

  initial begin
    foreach (hot[i]) hot[i] = $urandom_range(DEPTH - 1);
    foreach (written[i]) written[i] = 1'b0;
    compared = 0;
    collisions = 0;
    rd_en = 1'b0;
    wr_en = 1'b0;
  end

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] value;
    value = '0;
    for (int i = 0; i < WIDTH; i += 32) value = (value << 32) | WIDTH'($urandom);
    return value;
  endfunction

  function automatic int unsigned pick();
    return $urandom_range(1) == 1 ? hot[$urandom_range(HotAddresses-1)] : $urandom_range(DEPTH - 1);
  endfunction

  // Read data is compared from the cycle after a read until the next read. A read that meets a
  // write of its row returns the old data in the model and in the flip-flop view. The register
  // files do not define that case, so a macro view is not compared on it.
  always @(posedge clk) begin
    if (hold_valid) begin
      compared <= compared + 1;
      bt_tb_pkg::check(view_rdata == model_rdata, $sformatf(
                       "1r1w %0dx%0d: row %0d reads %h in the view, %h in the model",
                       DEPTH,
                       WIDTH,
                       last_read,
                       view_rdata,
                       model_rdata
                       ));
    end

    if (rd_en) begin
      hold_valid = written[rd_addr];
      last_read  = int'(rd_addr);
      if (wr_en && wr_addr == rd_addr && InMacros) begin
        hold_valid = 1'b0;
        collisions <= collisions + 1;
      end
    end
    if (wr_en) written[wr_addr] = 1'b1;

    rd_en   <= $urandom_range(99) < 60;
    wr_en   <= $urandom_range(99) < 50;
    rd_addr <= AddrW'(pick());
    wr_addr <= AddrW'(pick());
    wr_data <= random_word();
  end

endmodule
