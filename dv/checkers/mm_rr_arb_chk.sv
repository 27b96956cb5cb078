// Grant and fairness checks for mm_rr_arb.
module mm_rr_arb_chk #(
    parameter int unsigned REQUESTERS = 4,
    localparam int unsigned INDEX_W = (REQUESTERS > 1) ? $clog2(REQUESTERS) : 1,
    localparam int unsigned WAIT_W = $clog2(REQUESTERS + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [REQUESTERS-1:0] request,
    input logic                  accept,
    input logic                  grant_valid,
    input logic [REQUESTERS-1:0] grant,
    input logic [   INDEX_W-1:0] grant_index
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic [WAIT_W-1:0] wait_count_q[REQUESTERS];

  // GRANT SHAPE
  grant_onehot :
  assert property ($onehot0(grant));

  grant_valid_matches :
  assert property (grant_valid == (|request) && grant_valid == (|grant));

  grant_requested :
  assert property ((grant & ~request) == '0);

  grant_index_matches :
  assert property (grant_valid |-> grant[grant_index]);

  // FAIRNESS
  // Count the grants accepted by others while a request waits. Round robin serves every other
  // requester at most once before it, so the count stays below REQUESTERS.
  for (genvar requester = 0; requester < REQUESTERS; requester++) begin : g_wait
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_count_q[requester] <= '0;
      end else if (!request[requester] || (grant[requester] && accept)) begin
        wait_count_q[requester] <= '0;
      end else if (grant_valid && accept) begin
        wait_count_q[requester] <= wait_count_q[requester] + WAIT_W'(1);
      end
    end

    wait_bound :
    assert property (wait_count_q[requester] < WAIT_W'(REQUESTERS));
  end

endmodule
