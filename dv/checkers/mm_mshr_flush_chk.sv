// Handshake and bookkeeping checks for the write-back on request of mm_mshr.
module mm_mshr_flush_chk #(
    parameter int unsigned SETS = 64,
    parameter int unsigned SET_W = 6,
    parameter int unsigned COUNT_W = 11,
    parameter int unsigned OUTSTANDING_W = 8
) (
    input logic clk,
    input logic rst_n,

    input logic ckpt_mshr_flush_valid,
    input logic ckpt_mshr_flush_ready,
    input logic mshr_ckpt_flush_done_valid,
    input logic visit_valid,
    input logic visit_accept,
    input logic revisit_valid,
    input logic [SET_W-1:0] visit_set,

    // INTERNALS
    input logic                     event_valid_q,
    input logic                     cleared,
    input logic                     push,
    input logic                     visit_arrived,
    input logic [      COUNT_W-1:0] pending_q,
    input logic [OUTSTANDING_W-1:0] outstanding_q,
    input logic [        SET_W:0]   queued_count_q
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  bit          busy;
  int unsigned first_visits;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy         <= 1'b0;
      first_visits <= 0;
    end else begin
      // The request after a flush may be taken in the cycle of its done pulse
      if (mshr_ckpt_flush_done_valid) busy <= 1'b0;
      if (ckpt_mshr_flush_valid && ckpt_mshr_flush_ready) begin
        busy         <= 1'b1;
        first_visits <= 0;
      end
      if (visit_accept && !revisit_valid) first_visits <= first_visits + 1;
    end
  end

  // HANDSHAKES
  request_held :
  assert property (ckpt_mshr_flush_valid && !ckpt_mshr_flush_ready |=> ckpt_mshr_flush_valid);
  no_request_while_busy :
  assert property (busy && !mshr_ckpt_flush_done_valid |-> !ckpt_mshr_flush_ready);
  done_only_for_a_request :
  assert property (mshr_ckpt_flush_done_valid |-> busy);
  done_is_a_pulse :
  assert property (mshr_ckpt_flush_done_valid |=> !mshr_ckpt_flush_done_valid);
  visits_only_while_busy :
  assert property (visit_valid |-> busy);
  visit_in_range :
  assert property (visit_valid |-> 32'(visit_set) < SETS);

  // Every set is visited once before the done pulse, and nothing is owed at the pulse
  done_after_every_set :
  assert property (mshr_ckpt_flush_done_valid |-> first_visits == SETS && pending_q == '0);

  // COUNTS
  no_clear_of_nothing :
  assert property (event_valid_q && cleared |-> pending_q != '0);
  no_visit_unasked :
  assert property (visit_arrived |-> outstanding_q != '0);
  revisit_room :
  assert property (push |-> 32'(queued_count_q) < SETS);

endmodule
