// Round-robin arbiter that moves its pointer only on an accepted grant.
module mm_rr_arb #(
    parameter int unsigned REQUESTERS = 4,
    localparam int unsigned INDEX_W = (REQUESTERS > 1) ? $clog2(REQUESTERS) : 1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [REQUESTERS-1:0] request,
    input  logic                  accept,
    output logic                  grant_valid,
    output logic [REQUESTERS-1:0] grant,
    output logic [   INDEX_W-1:0] grant_index
);

  logic [REQUESTERS-1:0] priority_mask_q;
  logic [REQUESTERS-1:0] masked_request;
  logic                  masked_valid;
  logic [   INDEX_W-1:0] masked_index;
  logic [REQUESTERS-1:0] masked_onehot;
  logic                  plain_valid;
  logic [   INDEX_W-1:0] plain_index;
  logic [REQUESTERS-1:0] plain_onehot;
  logic                  mask_en;
  logic [REQUESTERS-1:0] mask_next;

  // REQUESTS ABOVE THE LAST WINNER FIRST
  assign masked_request = request & priority_mask_q;

  mm_prio_enc #(
      .WIDTH(REQUESTERS)
  ) u_masked_enc (
      .request(masked_request),
      .valid  (masked_valid),
      .index  (masked_index),
      .onehot (masked_onehot)
  );

  mm_prio_enc #(
      .WIDTH(REQUESTERS)
  ) u_plain_enc (
      .request(request),
      .valid  (plain_valid),
      .index  (plain_index),
      .onehot (plain_onehot)
  );

  assign grant_valid = plain_valid;
  assign grant       = masked_valid ? masked_onehot : plain_onehot;
  assign grant_index = masked_valid ? masked_index : plain_index;

  // POINTER UPDATE
  assign mask_en     = grant_valid && accept;

  always_comb begin
    for (int requester = 0; requester < REQUESTERS; requester++) begin
      mask_next[requester] = INDEX_W'(requester) > grant_index;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      priority_mask_q <= '0;
    end else if (mask_en) begin
      priority_mask_q <= mask_next;
    end
  end

endmodule
