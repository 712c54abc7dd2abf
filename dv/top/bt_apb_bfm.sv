// Every task and function is kept out of line, and Verilator reports each one that uses a
// module variable as IMPURE. They run only from initial and clocked processes, so the warning
// is waived here.
// verilator lint_off IMPURE
module bt_apb_bfm (
    input  logic        clk,
    input  logic        rst_n,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [11:0] paddr,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr
);

  initial begin
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  // Setup phase, then access phase until pready. Signals are sampled at the clock edge that
  // ends the cycle.
  task automatic access (input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                         input logic [3:0] strb, output logic [31:0] rdata, output bit error);
    /*verilator no_inline_task*/
    @(posedge clk);
    psel <= 1;
    penable <= 0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= wdata;
    pstrb <= write ? strb : 4'b0;
    pprot <= 3'($urandom);
    @(posedge clk);
    penable <= 1;
    do @(posedge clk); while (!pready);
    rdata = prdata;
    error = pslverr;
    psel <= 0;
    penable <= 0;
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data, output bit error);
    /*verilator no_inline_task*/
    access (0, addr, '0, '0, data, error);
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                       output bit error);
    /*verilator no_inline_task*/
    logic [31:0] unused;
    access (1, addr, data, strb, unused, error);
  endtask

  // protocol
  always @(posedge clk) begin
    if (rst_n && penable) begin
      assert (psel)
      else $fatal(1, "apb: penable without psel");
    end
  end

endmodule
