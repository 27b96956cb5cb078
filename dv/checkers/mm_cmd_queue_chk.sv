// Occupancy and handshake checks for mm_cmd_queue.
module mm_cmd_queue_chk #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 16,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               first_valid,
    input logic               second_valid,
    input logic               out_valid,
    input logic               out_ready,
    input logic [  WIDTH-1:0] out_data,
    input logic [COUNT_W-1:0] count
);

  logic [1:0] pushes;

  assign pushes = 2'(first_valid) + 2'(second_valid);

  // The two banks need an even depth.
  initial begin
    depth_even : assert (DEPTH % 2 == 0);
  end

  // OCCUPANCY
  // Every user sizes the queue so that it can never be offered more than it holds.
  no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(count) + 32'(pushes) - 32'(out_valid && out_ready) <= DEPTH);

  count_tracks_transfers :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 $past(
      rst_n
  ) |-> 32'(count) == 32'($past(
      count
  )) + 32'($past(
      pushes
  )) - 32'($past(
      out_valid && out_ready
  )));

  no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) count == '0 |-> !out_valid);

  // HEAD
  output_held :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

  output_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(out_data));

  two_pushes :
  cover property (@(posedge clk) disable iff (!rst_n) first_valid && second_valid);

endmodule
