// Credit counter that starts full and counts taken credits back in.
module mm_credit #(
    parameter  int unsigned CREDITS = 4,
    localparam int unsigned COUNT_W = $clog2(CREDITS + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               credit_take,
    input  logic               credit_return,
    output logic               available,
    output logic [COUNT_W-1:0] count
);

  logic [COUNT_W-1:0] count_q;
  logic               count_en;
  logic [COUNT_W-1:0] count_next;

  assign count_en   = credit_take != credit_return;
  assign count_next = credit_take ? count_q - COUNT_W'(1) : count_q + COUNT_W'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= COUNT_W'(CREDITS);
    end else if (count_en) begin
      count_q <= count_next;
    end
  end

  assign available = count_q != '0;
  assign count     = count_q;

endmodule
