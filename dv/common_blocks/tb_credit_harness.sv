// Drives one mm_credit against a counting model.
module tb_credit_harness
  import tb_common_blocks_pkg::*;
#(
    parameter  int unsigned CREDITS = 4,
    localparam int unsigned COUNT_W = $clog2(CREDITS + 1)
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

  logic                      credit_take;
  logic                      credit_return;
  logic                      available;
  logic        [COUNT_W-1:0] count;
  int unsigned               model;

  mm_credit #(
      .CREDITS(CREDITS)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .credit_take  (credit_take),
      .credit_return(credit_return),
      .available    (available),
      .count        (count)
  );

  // STIMULUS
  // Only legal pulses are driven, and the draining phase returns every credit.
  initial begin
    static bit reset_seen = 1'b1;
    static bit first_edge;
    void'($urandom(seed));
    credit_take   = 1'b0;
    credit_return = 1'b0;
    forever begin
      @(negedge clk);
      first_edge = reset_seen && rst_n;
      reset_seen = !rst_n;
      if (!rst_n) begin
        credit_take   = 1'b1;
        credit_return = 1'b0;
      end else begin
        credit_take   = first_edge || (traffic && model != 0 && chance(load_percent));
        credit_return = model < CREDITS && (!traffic || chance(100 - ready_percent / 2));
      end
    end
  end

  // MODEL AND CHECKS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model = CREDITS;
    end else begin
      if (available != (model != 0) || count != COUNT_W'(model)) begin
        $error("credit %0d: available %0b count %0d, model holds %0d", CREDITS, available, count,
               model);
        errors++;
      end
      if (credit_take) begin
        model--;
        transfers++;
      end
      if (credit_return) begin
        model++;
      end
    end
  end

  assign idle = model == CREDITS;

endmodule
