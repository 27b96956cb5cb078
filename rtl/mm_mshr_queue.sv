// SRAM-backed FIFO with a small flop buffer in front of its output.
module mm_mshr_queue #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 256,
    parameter bit MACRO = 1'b0,
    localparam int unsigned POINTER_W = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned BUFFER = 4
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  localparam logic [POINTER_W-1:0] LAST_ENTRY = POINTER_W'(DEPTH - 1);

  logic [       POINTER_W-1:0] write_pointer_q;
  logic [       POINTER_W-1:0] read_pointer_q;
  logic [         COUNT_W-1:0] stored_q;
  logic                        pending_q;
  logic                        push;
  logic                        read;
  logic [           WIDTH-1:0] read_data;
  logic [$clog2(BUFFER+1)-1:0] buffer_count;
  logic                        buffer_ready;  // the read condition keeps room
  logic                        unused_full;
  logic                        unused_fields;

  assign push     = in_valid && in_ready;
  assign in_ready = stored_q != COUNT_W'(DEPTH);

  // Keep a read in flight only while the buffer is sure to have room for it
  assign read     = stored_q != '0 && (32'(buffer_count) + 32'(pending_q) < BUFFER - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      stored_q        <= '0;
      pending_q       <= 1'b0;
    end else begin
      if (push) begin
        write_pointer_q <= (write_pointer_q == LAST_ENTRY) ? '0 : write_pointer_q + POINTER_W'(1);
      end
      if (read) begin
        read_pointer_q <= (read_pointer_q == LAST_ENTRY) ? '0 : read_pointer_q + POINTER_W'(1);
      end
      if (push != read) begin
        stored_q <= push ? stored_q + COUNT_W'(1) : stored_q - COUNT_W'(1);
      end
      pending_q <= read;
    end
  end

  mm_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .MACRO(MACRO)
  ) u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (read),
      .rd_addr(read_pointer_q),
      .rd_data(read_data),
      .wr_en  (push),
      .wr_addr(write_pointer_q),
      .wr_data(in_data)
  );

  assign unused_fields = buffer_ready;

  mm_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(BUFFER)
  ) u_buffer (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (pending_q),
      .in_ready   (buffer_ready),
      .in_data    (read_data),
      .out_valid  (out_valid),
      .out_ready  (out_ready),
      .out_data   (out_data),
      .count      (buffer_count),
      .almost_full(unused_full)
  );

endmodule
