// Flop FIFO with valid/ready on both sides and an occupancy count.
module mm_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4,
    parameter int unsigned ALMOST_FULL = DEPTH,
    localparam int unsigned POINTER_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               in_valid,
    output logic               in_ready,
    input  logic [  WIDTH-1:0] in_data,
    output logic               out_valid,
    input  logic               out_ready,
    output logic [  WIDTH-1:0] out_data,
    output logic [COUNT_W-1:0] count,
    output logic               almost_full
);

  localparam logic [POINTER_W-1:0] LAST_ENTRY = POINTER_W'(DEPTH - 1);

  logic [WIDTH-1:0] entry_q[DEPTH];
  logic [POINTER_W-1:0] write_pointer_q;
  logic [POINTER_W-1:0] read_pointer_q;
  logic [COUNT_W-1:0] count_q;
  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // STORAGE
  always_ff @(posedge clk) begin
    if (push) begin
      entry_q[write_pointer_q] <= in_data;
    end
  end

  // POINTERS AND COUNT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
    end else if (push) begin
      write_pointer_q <= (write_pointer_q == LAST_ENTRY) ? '0 : write_pointer_q + POINTER_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pointer_q <= '0;
    end else if (pop) begin
      read_pointer_q <= (read_pointer_q == LAST_ENTRY) ? '0 : read_pointer_q + POINTER_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (push != pop) begin
      count_q <= push ? count_q + COUNT_W'(1) : count_q - COUNT_W'(1);
    end
  end

  // OUTPUTS
  assign in_ready    = count_q != COUNT_W'(DEPTH);
  assign out_valid   = count_q != '0;
  assign out_data    = entry_q[read_pointer_q];
  assign count       = count_q;
  assign almost_full = count_q >= COUNT_W'(ALMOST_FULL);

endmodule
