// Room and output checks for the SRAM-backed queues of mm_mshr.
module mm_mshr_queue_chk #(
    parameter int unsigned WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Every queue is sized for all the entries that can exist, so a push never waits
  push_has_room :
  assert property (in_valid |-> in_ready);

  output_held :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_data));

  output_known :
  assert property (out_valid |-> !$isunknown(out_data));

endmodule
