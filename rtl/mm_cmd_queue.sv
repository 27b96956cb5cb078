// Two-bank RAM queue that takes up to two entries a cycle and shows its head from flops.
module mm_cmd_queue #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 16,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               first_valid,
    input  logic [  WIDTH-1:0] first_data,
    input  logic               second_valid,
    input  logic [  WIDTH-1:0] second_data,
    output logic               out_valid,
    input  logic               out_ready,
    output logic [  WIDTH-1:0] out_data,
    output logic [COUNT_W-1:0] count
);

  localparam int unsigned BANK_DEPTH = DEPTH / 2;
  localparam int unsigned POSITION_W = $clog2(DEPTH);
  localparam int unsigned BANK_ADDR_W = (BANK_DEPTH > 1) ? $clog2(BANK_DEPTH) : 1;
  localparam int unsigned HEAD_DEPTH = 4;
  localparam int unsigned HEAD_COUNT_W = $clog2(HEAD_DEPTH + 1);
  localparam logic [POSITION_W-1:0] LAST_POSITION = POSITION_W'(DEPTH - 1);

  logic [POSITION_W-1:0] write_position_q;
  logic [POSITION_W-1:0] read_position_q;
  logic [COUNT_W-1:0] stored_q;
  logic read_pending_q;
  logic read_bank_q;

  logic lower_valid;
  logic [WIDTH-1:0] lower_data;
  logic upper_valid;
  logic [POSITION_W-1:0] upper_position;
  logic [POSITION_W-1:0] write_position_next;
  logic [1:0] pushes;

  logic bank_write[2];
  logic [BANK_ADDR_W-1:0] bank_write_addr[2];
  logic [WIDTH-1:0] bank_write_data[2];
  logic bank_read[2];
  logic [WIDTH-1:0] bank_read_data[2];

  logic read_issue;
  logic [POSITION_W-1:0] read_position_next;
  logic head_push;
  logic [HEAD_COUNT_W-1:0] head_count;

  // Reads are issued only with room in the head queue, which leaves these outputs unused.
  /* verilator lint_off UNUSEDSIGNAL */
  logic head_in_ready;
  logic head_almost_full;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [POSITION_W-1:0] step(logic [POSITION_W-1:0] position);
    return (position == LAST_POSITION) ? '0 : position + POSITION_W'(1);
  endfunction

  // WRITE PLACEMENT
  // The first entry of a cycle takes the write position and the second the one after, so the two
  // land in different banks.
  assign lower_valid = first_valid || second_valid;
  assign lower_data = first_valid ? first_data : second_data;
  assign upper_valid = first_valid && second_valid;
  assign upper_position = step(write_position_q);
  assign pushes = 2'(lower_valid) + 2'(upper_valid);
  assign write_position_next = upper_valid ? step(
      upper_position
  ) : (lower_valid ? upper_position : write_position_q);

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      bank_write[bank] = 1'b0;
      bank_write_addr[bank] = '0;
      bank_write_data[bank] = lower_data;
    end
    if (lower_valid) begin
      bank_write[write_position_q[0]] = 1'b1;
      bank_write_addr[write_position_q[0]] = BANK_ADDR_W'(write_position_q >> 1);
      bank_write_data[write_position_q[0]] = lower_data;
    end
    if (upper_valid) begin
      bank_write[upper_position[0]] = 1'b1;
      bank_write_addr[upper_position[0]] = BANK_ADDR_W'(upper_position >> 1);
      bank_write_data[upper_position[0]] = second_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_position_q <= '0;
    end else if (lower_valid) begin
      write_position_q <= write_position_next;
    end
  end

  // RAM READS
  // Only entries written in an earlier cycle are read, so a read never meets its own write.
  assign read_issue = (stored_q != '0) && (32'(head_count) + 32'(read_pending_q) < HEAD_DEPTH);
  assign read_position_next = step(read_position_q);

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      bank_read[bank] = read_issue && (read_position_q[0] == 1'(bank));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_position_q <= '0;
    end else if (read_issue) begin
      read_position_q <= read_position_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored_q <= '0;
    end else if (lower_valid || read_issue) begin
      stored_q <= stored_q + COUNT_W'(pushes) - COUNT_W'(read_issue);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending_q <= 1'b0;
      read_bank_q <= 1'b0;
    end else begin
      read_pending_q <= read_issue;
      if (read_issue) begin
        read_bank_q <= read_position_q[0];
      end
    end
  end

  // BANKS
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    mm_ram_1r1w #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk    (clk),
        .rst_n  (rst_n),
        .rd_en  (bank_read[bank]),
        .rd_addr(BANK_ADDR_W'(read_position_q >> 1)),
        .rd_data(bank_read_data[bank]),
        .wr_en  (bank_write[bank]),
        .wr_addr(bank_write_addr[bank]),
        .wr_data(bank_write_data[bank])
    );
  end

  // HEAD ENTRIES
  assign head_push = read_pending_q;

  mm_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(HEAD_DEPTH)
  ) u_head (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (head_push),
      .in_ready   (head_in_ready),
      .in_data    (bank_read_data[read_bank_q]),
      .out_valid  (out_valid),
      .out_ready  (out_ready),
      .out_data   (out_data),
      .count      (head_count),
      .almost_full(head_almost_full)
  );

  assign count = stored_q + COUNT_W'(read_pending_q) + COUNT_W'(head_count);

endmodule
