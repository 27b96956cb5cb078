// Handshake and occupancy checks for mm_fifo.
module mm_fifo_chk #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4,
    parameter bit INPUT_HOLD = 1'b1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic               in_ready,
    input logic [  WIDTH-1:0] in_data,
    input logic               out_valid,
    input logic               out_ready,
    input logic [  WIDTH-1:0] out_data,
    input logic [COUNT_W-1:0] count
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic push;
  logic pop;
  logic [COUNT_W-1:0] count_next;

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign count_next = count + COUNT_W'(push) - COUNT_W'(pop);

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

  output_known :
  assert property (out_valid |-> !$isunknown(out_data));

  // OCCUPANCY
  count_bound :
  assert property (count <= COUNT_W'(DEPTH));

  no_push_when_full :
  assert property (count == COUNT_W'(DEPTH) |-> !in_ready);

  no_pop_when_empty :
  assert property (count == '0 |-> !out_valid);

  count_tracks_transfers :
  assert property (1'b1 |=> count == $past(count_next));

endmodule
