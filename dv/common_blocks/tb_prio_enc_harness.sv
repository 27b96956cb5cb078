// Drives one mm_prio_enc against a bit-scan model.
module tb_prio_enc_harness
  import tb_common_blocks_pkg::*;
#(
    parameter  int unsigned WIDTH   = 8,
    localparam int unsigned INDEX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1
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

  logic [  WIDTH-1:0] request;
  logic               valid;
  logic [INDEX_W-1:0] index;
  logic [  WIDTH-1:0] onehot;
  int                 expected_index;

  mm_prio_enc #(
      .WIDTH(WIDTH)
  ) u_dut (
      .request(request),
      .valid  (valid),
      .index  (index),
      .onehot (onehot)
  );

  // STIMULUS
  // Sparse vectors come from ANDing several random words, so high first-set positions are seen.
  initial begin
    void'($urandom(seed));
    request = '0;
    forever begin
      @(negedge clk);
      case ($urandom_range(
          3
      ))
        0: request = '0;
        1: request = WIDTH'(random_bits());
        2: request = WIDTH'(random_bits() & random_bits() & random_bits());
        default: request = WIDTH'(1) << $urandom_range(WIDTH - 1);
      endcase
      if (!traffic) begin
        request = '0;
      end
    end
  end

  // MODEL AND CHECKS
  always @(posedge clk) begin
    if (rst_n) begin
      expected_index = -1;
      for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
        if (expected_index < 0 && request[bit_index]) begin
          expected_index = bit_index;
        end
      end
      if (valid != (expected_index >= 0) ||
          (expected_index >= 0 && (index != INDEX_W'(expected_index) ||
                                   onehot != WIDTH'(1) << expected_index)) ||
          (expected_index < 0 && onehot != '0)) begin
        $error("encoder %0d: request %0h gave valid %0b index %0d onehot %0h, expected %0d", WIDTH,
               request, valid, index, onehot, expected_index);
        errors++;
      end
      if (expected_index >= 0) begin
        transfers++;
      end
    end
  end

  assign idle = 1'b1;

endmodule
