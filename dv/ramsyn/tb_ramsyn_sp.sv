// One single-port RAM wrapper in its synthesis view beside the SRAM model, on random traffic.
module tb_ramsyn_sp #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 8
) (
    input  logic   clk,
    output longint compared
);

  localparam int AddrW = $clog2(DEPTH);
  localparam int HotAddresses = 8;

  logic             en;
  logic             we;
  logic [AddrW-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] view_rdata;
  logic [WIDTH-1:0] model_rdata;

  bt_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_view (
      .clk    (clk),
      .en_i   (en),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(view_rdata)
  );

  bt_sram_sp_array #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_model (
      .clk    (clk),
      .ce_in  (en),
      .we_in  (we),
      .addr_in(addr),
      .wd_in  (wdata),
      .rd_out (model_rdata)
  );

  // STIMULUS
  int unsigned hot[HotAddresses];
  bit written[DEPTH];
  bit hold_valid = 1'b0;  // the last access read a written row
  int unsigned last_read;

  initial begin
    foreach (hot[i]) hot[i] = $urandom_range(DEPTH - 1);
    foreach (written[i]) written[i] = 1'b0;
    compared = 0;
    en = 1'b0;
  end

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] value;
    value = '0;
    for (int i = 0; i < WIDTH; i += 32) value = (value << 32) | WIDTH'($urandom);
    return value;
  endfunction

  // Read data is compared from the cycle after a read until the next access, as the wrapper
  // defines it, and only for rows written before.
  always @(posedge clk) begin
    if (hold_valid) begin
      compared <= compared + 1;
      bt_tb_pkg::check(view_rdata == model_rdata, $sformatf(
                       "sp %0dx%0d: row %0d reads %h in the view, %h in the model",
                       DEPTH,
                       WIDTH,
                       last_read,
                       view_rdata,
                       model_rdata
                       ));
    end

    if (en) begin
      if (we) begin
        written[addr] = 1'b1;
        hold_valid = 1'b0;
      end else begin
        hold_valid = written[addr];
        last_read  = int'(addr);
      end
    end

    en <= $urandom_range(99) < 70;
    we <= $urandom_range(99) < 40;
    addr <= AddrW'($urandom_range(
        1
    ) == 1 ? hot[$urandom_range(
        HotAddresses-1
    )] : $urandom_range(
        DEPTH - 1
    ));
    wdata <= random_word();
  end

endmodule
