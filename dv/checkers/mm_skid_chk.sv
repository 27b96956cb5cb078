// Handshake checks for mm_skid.
module mm_skid_chk #(
    parameter int unsigned WIDTH = 8,
    parameter bit INPUT_HOLD = 1'b1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic             main_valid_q,
    input logic             skid_valid_q
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // PRODUCER SIDE
  if (INPUT_HOLD) begin : g_input_hold
    input_held :
    assert property (in_valid && !in_ready |=> in_valid && $stable(in_data));
  end

  input_known :
  assert property (!$isunknown({in_valid, out_ready}));

  // CONSUMER SIDE
  output_held :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_data));

  // OCCUPANCY
  skid_behind_main :
  assert property (skid_valid_q |-> main_valid_q);

  ready_from_flop :
  assert property (in_ready == !skid_valid_q);

endmodule
