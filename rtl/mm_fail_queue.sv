// Event queue in a RAM, popped one entry at a time with the entry read in the next cycle.
module mm_fail_queue #(
    parameter  int unsigned WIDTH   = 32,
    parameter  int unsigned DEPTH   = 256,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push_valid,
    input  logic [  WIDTH-1:0] push_data,
    input  logic               pop,
    output logic [  WIDTH-1:0] pop_data,
    output logic               empty,
    output logic [COUNT_W-1:0] count
);

  localparam int unsigned POINTER_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [POINTER_W-1:0] LAST_ENTRY = POINTER_W'(DEPTH - 1);

  logic [POINTER_W-1:0] write_pointer_q;
  logic [POINTER_W-1:0] read_pointer_q;
  logic [  COUNT_W-1:0] count_q;

  // POINTERS AND COUNT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
    end else if (push_valid) begin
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
    end else if (push_valid != pop) begin
      count_q <= push_valid ? count_q + COUNT_W'(1) : count_q - COUNT_W'(1);
    end
  end

  // STORAGE
  // An entry is popped at the earliest in the cycle after its push, so the read never meets the
  // write of the same entry.
  mm_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (pop),
      .rd_addr(read_pointer_q),
      .rd_data(pop_data),
      .wr_en  (push_valid),
      .wr_addr(write_pointer_q),
      .wr_data(push_data)
  );

  assign empty = count_q == '0;
  assign count = count_q;

endmodule
