// Drives one mm_fifo against a queue model.
module tb_fifo_harness
  import tb_common_blocks_pkg::*;
#(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4,
    parameter int unsigned ALMOST_FULL = DEPTH,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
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

  logic               in_valid;
  logic               in_ready;
  logic [  WIDTH-1:0] in_data;
  logic               out_valid;
  logic               out_ready;
  logic [  WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;
  logic               almost_full;
  logic [  WIDTH-1:0] model       [$];
  bit                 pushed;

  mm_fifo #(
      .WIDTH      (WIDTH),
      .DEPTH      (DEPTH),
      .ALMOST_FULL(ALMOST_FULL)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .in_ready   (in_ready),
      .in_data    (in_data),
      .out_valid  (out_valid),
      .out_ready  (out_ready),
      .out_data   (out_data),
      .count      (count),
      .almost_full(almost_full)
  );

  // STIMULUS
  // Inputs change on the falling edge. In reset the producer offers a word so that the first
  // edge after reset carries a push.
  initial begin
    void'($urandom(seed));
    in_valid  = 1'b0;
    in_data   = '0;
    out_ready = 1'b0;
    forever begin
      @(negedge clk);
      if (!rst_n || !in_valid || pushed) begin
        in_valid = !rst_n || (traffic && chance(load_percent));
        in_data  = WIDTH'(random_bits());
      end
      out_ready = !traffic || chance(ready_percent);
    end
  end

  // MODEL AND CHECKS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model.delete();
      pushed = 1'b0;
    end else begin
      if (in_ready != (model.size() < DEPTH)) begin
        $error("fifo %0d: in_ready %0b with %0d entries", DEPTH, in_ready, model.size());
        errors++;
      end
      if (out_valid != (model.size() != 0) || count != COUNT_W'(model.size())) begin
        $error("fifo %0d: out_valid %0b count %0d with %0d entries", DEPTH, out_valid, count,
               model.size());
        errors++;
      end
      if (almost_full != (model.size() >= ALMOST_FULL)) begin
        $error("fifo %0d: almost_full %0b with %0d entries", DEPTH, almost_full, model.size());
        errors++;
      end
      if (out_valid && out_ready && model.size() != 0) begin
        if (out_data != model[0]) begin
          $error("fifo %0d: popped %0h, expected %0h", DEPTH, out_data, model[0]);
          errors++;
        end
        void'(model.pop_front());
        transfers++;
      end
      pushed = in_valid && in_ready;
      if (pushed) begin
        model.push_back(in_data);
      end
    end
  end

  assign idle = model.size() == 0;

endmodule
