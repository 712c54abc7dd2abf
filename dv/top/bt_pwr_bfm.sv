// Every task and function is kept out of line, and Verilator reports each one that uses a
// module variable as IMPURE. They run only from initial and clocked processes, so the warning
// is waived here.
// verilator lint_off IMPURE
module bt_pwr_bfm
  import bt_ref_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    output logic pwr_req,
    input  logic pwr_accept,
    input  logic pwr_deny
);

  initial pwr_req = 0;

  // Raise the request and wait for an answer, at most timeout cycles.
  task automatic request(input int timeout, output pwr_outcome_e outcome, output int cycles);
    /*verilator no_inline_task*/
    outcome = PWR_NONE;
    cycles  = 0;
    @(posedge clk);
    pwr_req <= 1;
    while (outcome == PWR_NONE && cycles < timeout) begin
      @(posedge clk);
      cycles++;
      if (pwr_accept) outcome = PWR_ACCEPT;
      else if (pwr_deny) outcome = PWR_DENY;
    end
  endtask

  task automatic release_request();
    /*verilator no_inline_task*/
    @(posedge clk);
    pwr_req <= 0;
  endtask

  // Raise the request and return, so that the caller can act while the power-down runs.
  task automatic raise();
    /*verilator no_inline_task*/
    @(posedge clk);
    pwr_req <= 1;
  endtask

  task automatic wait_answer(input int timeout, output pwr_outcome_e outcome, output int cycles);
    /*verilator no_inline_task*/
    outcome = PWR_NONE;
    cycles  = 0;
    while (outcome == PWR_NONE && cycles < timeout) begin
      @(posedge clk);
      cycles++;
      if (pwr_accept) outcome = PWR_ACCEPT;
      else if (pwr_deny) outcome = PWR_DENY;
    end
  endtask

  // The cluster drops the request together with the power, at the reset.
  function automatic void cut();
    /*verilator no_inline_task*/
    pwr_req <= 0;
  endfunction

  // accept and deny are exclusive and hold until the request falls
  logic accept_q, deny_q, req_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      accept_q <= 0;
      deny_q <= 0;
      req_q <= 0;
    end else begin
      if (pwr_accept && pwr_deny) $fatal(1, "pwr: accept and deny together");
      if (!req_q && (pwr_accept || pwr_deny) && !(accept_q || deny_q)) begin
        $fatal(1, "pwr: answer without a request");
      end
      if (req_q && pwr_req && accept_q && !pwr_accept) $fatal(1, "pwr: accept dropped early");
      if (req_q && pwr_req && deny_q && !pwr_deny) $fatal(1, "pwr: deny dropped early");
      accept_q <= pwr_accept;
      deny_q <= pwr_deny;
      req_q <= pwr_req;
    end
  end

endmodule
