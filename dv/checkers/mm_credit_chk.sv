// Bound checks for mm_credit.
module mm_credit_chk #(
    parameter  int unsigned CREDITS = 4,
    localparam int unsigned COUNT_W = $clog2(CREDITS + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               credit_take,
    input logic               credit_return,
    input logic               available,
    input logic [COUNT_W-1:0] count
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n); pulses_known :
  assert property (!$isunknown({credit_take, credit_return}));

  take_needs_credit :
  assert property (credit_take |-> available);

  return_within_credits :
  assert property (credit_return && !credit_take |-> count < COUNT_W'(CREDITS));

  count_bound :
  assert property (count <= COUNT_W'(CREDITS));

  available_matches :
  assert property (available == (count != '0));

endmodule
