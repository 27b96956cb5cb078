// Drives one mm_skid against a queue model.
module tb_skid_harness
  import tb_common_blocks_pkg::*;
#(
    parameter int unsigned WIDTH = 8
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

  logic             in_valid;
  logic             in_ready;
  logic [WIDTH-1:0] in_data;
  logic             out_valid;
  logic             out_ready;
  logic [WIDTH-1:0] out_data;
  logic [WIDTH-1:0] model     [$];
  bit               pushed;

  mm_skid #(
      .WIDTH(WIDTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

  // STIMULUS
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
  // The buffer holds at most two words, takes input while it holds fewer than two and shows a
  // word whenever it holds one.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model.delete();
      pushed = 1'b0;
    end else begin
      if (in_ready != (model.size() < 2) || out_valid != (model.size() != 0)) begin
        $error("skid %0d: in_ready %0b out_valid %0b with %0d words", WIDTH, in_ready, out_valid,
               model.size());
        errors++;
      end
      if (out_valid && out_ready && model.size() != 0) begin
        if (out_data != model[0]) begin
          $error("skid %0d: popped %0h, expected %0h", WIDTH, out_data, model[0]);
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
