// Checks the bridge between the checkpoint write-back pulse and the flush request of mm_mshr.
module mm_ckpt_writeback_chk (
    input logic clk,
    input logic rst_n,
    input logic ckpt_mshr_writeback,
    input logic mshr_ckpt_writeback_done,
    input logic ckpt_mshr_flush_valid,
    input logic ckpt_mshr_flush_ready,
    input logic mshr_ckpt_flush_done_valid
);

  logic running_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else if (ckpt_mshr_flush_valid && ckpt_mshr_flush_ready) begin
      running_q <= 1'b1;
    end else if (mshr_ckpt_flush_done_valid) begin
      running_q <= 1'b0;
    end
  end

  writeback_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) ckpt_mshr_writeback |-> !ckpt_mshr_flush_valid && !running_q)
  else $error("write-back requested while the previous one runs");

  flush_request_held :
  assert property (@(posedge clk) disable iff (!rst_n) ckpt_mshr_flush_valid && !ckpt_mshr_flush_ready |=> ckpt_mshr_flush_valid);

  flush_done_of_request :
  assert property (@(posedge clk) disable iff (!rst_n) mshr_ckpt_flush_done_valid |-> running_q)
  else $error("mm_mshr flush done with no flush running");

  writeback_done_follows :
  assert property (@(posedge clk) disable iff (!rst_n) mshr_ckpt_flush_done_valid |=> mshr_ckpt_writeback_done);

  writeback_done_only_after :
  assert property (@(posedge clk) disable iff (!rst_n) mshr_ckpt_writeback_done |-> $past(mshr_ckpt_flush_done_valid));

endmodule
