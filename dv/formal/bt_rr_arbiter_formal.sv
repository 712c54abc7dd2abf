// Grant bound of the round-robin arbiter, for one requester picked by a constant input.
module bt_rr_arbiter_formal #(
    parameter int N = 4
) (
    input logic                 clk,
    input logic [        N-1:0] request,
    input logic                 advance,
    input logic [$clog2(N)-1:0] watched
);

  localparam int IndexW = $clog2(N);

  // RESET
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started;

  // UNIT
  logic [N-1:0] grant;
  logic [IndexW-1:0] grant_index;
  logic grant_valid;

  bt_rr_arbiter #(
      .N(N)
  ) u_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .advance    (advance),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  // WATCHED REQUESTER
  // A request stays up until its grant is taken, as every user of the arbiter keeps it.
  logic [IndexW-1:0] watched_q;
  logic pending_q;
  logic [IndexW:0] passed_q;  // grants taken by others while it waits
  logic taken;

  assign taken = advance && grant_valid && grant[watched];

  always_ff @(posedge clk) begin
    watched_q <= watched;
    if (!rst_n) begin
      pending_q <= 1'b0;
      passed_q  <= '0;
    end else begin
      pending_q <= request[watched] && !taken;
      if (!request[watched] || taken) passed_q <= '0;
      else if (advance && grant_valid) passed_q <= passed_q + 1'b1;
    end
  end

  a_watched_constant :
  assume property (@(posedge clk) !started || watched == watched_q);
  a_request_held :
  assume property (@(posedge clk) !rst_n || !pending_q || request[watched]);

  // PROPERTIES
  p_grant_requested :
  assert property (@(posedge clk) !rst_n || (grant & ~request) == '0);
  p_grant_one_hot :
  assert property (@(posedge clk) !rst_n || (grant & (grant - 1'b1)) == '0);
  p_grant_valid :
  assert property (@(posedge clk) !rst_n || grant_valid == (request != '0));
  p_grant_index :
  assert property (@(posedge clk) !rst_n || !grant_valid || grant[grant_index]);
  p_bound :
  assert property (@(posedge clk) !rst_n || int'(passed_q) <= N - 1);
  p_bound_reached :
  assert property (@(posedge clk) !rst_n || !request[watched] || int'(passed_q) < N - 1
                   || grant[watched]);

endmodule
