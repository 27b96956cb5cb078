// Turns the checkpoint's write-back pulse into the flush request of mm_mshr and returns its done.
module mm_ckpt_writeback (
    input logic clk,
    input logic rst_n,

    input  logic ckpt_mshr_writeback,
    output logic mshr_ckpt_writeback_done,

    output logic ckpt_mshr_flush_valid,
    input  logic ckpt_mshr_flush_ready,
    input  logic mshr_ckpt_flush_done_valid
);

  // REQUEST
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ckpt_mshr_flush_valid <= 1'b0;
    end else if (ckpt_mshr_writeback) begin
      ckpt_mshr_flush_valid <= 1'b1;
    end else if (ckpt_mshr_flush_ready) begin
      ckpt_mshr_flush_valid <= 1'b0;
    end
  end

  // DONE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mshr_ckpt_writeback_done <= 1'b0;
    end else begin
      mshr_ckpt_writeback_done <= mshr_ckpt_flush_done_valid;
    end
  end

endmodule
