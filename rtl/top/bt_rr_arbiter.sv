// Round-robin arbiter whose priority moves past each grant that is used.
module bt_rr_arbiter #(
    parameter int N = 4
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic [        N-1:0] request,
    input  logic                 advance,      // the grant was taken this cycle
    output logic [        N-1:0] grant,
    output logic [$clog2(N)-1:0] grant_index,
    output logic                 grant_valid
);

  localparam int IndexW = $clog2(N);

  if (N < 2 || (1 << IndexW) != N) begin : g_size_error
    $error("bt_rr_arbiter: N must be a power of two of at least 2");
  end

  logic [IndexW-1:0] pointer_q;  // requester with the highest priority

  // PRIORITY SEARCH
  always_comb begin
    logic [IndexW-1:0] index;
    grant = '0;
    grant_index = '0;
    grant_valid = 1'b0;
    for (int offset = 0; offset < N; offset++) begin
      index = pointer_q + IndexW'(unsigned'(offset));
      if (!grant_valid && request[index]) begin
        grant[index] = 1'b1;
        grant_index  = index;
        grant_valid  = 1'b1;
      end
    end
  end

  // POINTER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pointer_q <= '0;
    end else if (advance && grant_valid) begin
      pointer_q <= grant_index + 1'b1;
    end
  end

endmodule
