// Drives one mm_rr_arb against a rotating-pointer model.
module tb_rr_arb_harness
  import tb_common_blocks_pkg::*;
#(
    parameter int unsigned REQUESTERS = 4,
    localparam int unsigned INDEX_W = (REQUESTERS > 1) ? $clog2(REQUESTERS) : 1
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        traffic,
    input  int unsigned seed,
    input  int unsigned load_percent,
    input  int unsigned ready_percent,
    output int unsigned errors,
    output int unsigned transfers,
    output logic        idle
);

  logic        [REQUESTERS-1:0] request;
  logic                         accept;
  logic                         grant_valid;
  logic        [REQUESTERS-1:0] grant;
  logic        [   INDEX_W-1:0] grant_index;
  int unsigned                  last_winner;
  int                           expected_index;
  logic        [REQUESTERS-1:0] served;

  mm_rr_arb #(
      .REQUESTERS(REQUESTERS)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .accept     (accept),
      .grant_valid(grant_valid),
      .grant      (grant),
      .grant_index(grant_index)
  );

  // STIMULUS
  // A requester keeps its request until it is granted and accepted, and may raise a new one at
  // any time.
  initial begin
    static bit reset_seen = 1'b1;
    static bit first_edge;
    void'($urandom(seed));
    request = '0;
    accept  = 1'b0;
    forever begin
      @(negedge clk);
      first_edge = reset_seen && rst_n;
      reset_seen = !rst_n;
      for (int requester = 0; requester < REQUESTERS; requester++) begin
        if (!rst_n) begin
          request[requester] = chance(50);
        end else if (!request[requester] || served[requester]) begin
          request[requester] = traffic && chance(load_percent);
        end
      end
      accept = !rst_n || first_edge || chance(ready_percent);
    end
  end

  // MODEL AND CHECKS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_winner = REQUESTERS - 1;
      served = '0;
    end else begin
      served = '0;
      expected_index = -1;
      for (int offset = 1; offset <= REQUESTERS; offset++) begin
        automatic int unsigned candidate = (last_winner + offset) % REQUESTERS;
        if (expected_index < 0 && request[candidate]) begin
          expected_index = candidate;
        end
      end
      if (grant_valid != (expected_index >= 0)) begin
        $error("arbiter %0d: grant_valid %0b for request %0b", REQUESTERS, grant_valid, request);
        errors++;
      end else if (expected_index >= 0 && (grant_index != INDEX_W'(expected_index) ||
                                           grant != REQUESTERS'(1) << expected_index)) begin
        $error("arbiter %0d: granted %0d (%0b), expected %0d for request %0b after %0d",
               REQUESTERS, grant_index, grant, expected_index, request, last_winner);
        errors++;
      end
      if (expected_index >= 0 && accept) begin
        last_winner = expected_index;
        transfers++;
        served[expected_index] = 1'b1;
      end
    end
  end

  assign idle = 1'b1;

endmodule
