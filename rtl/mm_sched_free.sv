// Free list of table indices held in a RAM, filled by a sweep after reset.
module mm_sched_free #(
    parameter  int unsigned DEPTH   = 1024,
    localparam int unsigned INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic               clk,
    input  logic               rst_n,
    output logic               sweep_done,
    input  logic               push_valid,
    input  logic [INDEX_W-1:0] push_index,
    output logic               pop_valid,
    input  logic               pop_ready,
    output logic [INDEX_W-1:0] pop_index
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam logic [INDEX_W-1:0] LAST_INDEX = INDEX_W'(DEPTH - 1);

  logic               sweeping_q;
  logic [INDEX_W-1:0] sweep_index_q;
  logic [INDEX_W-1:0] write_pointer_q;
  logic [INDEX_W-1:0] read_pointer_q;
  logic [COUNT_W-1:0] stored_q;
  logic               read_return_q;
  logic [INDEX_W-1:0] ram_rd_data;
  logic               ram_wr_en;
  logic [INDEX_W-1:0] ram_wr_addr;
  logic [INDEX_W-1:0] ram_wr_data;
  logic               issue_read;
  logic               pop;
  logic [        1:0] held_after_pop;

  // Two prefetched indices cover the read latency at one pop per cycle
  logic [INDEX_W-1:0] prefetch_q       [2];
  logic               prefetch_write_q;
  logic               prefetch_read_q;
  logic [        1:0] prefetch_count_q;

  // SWEEP
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweeping_q    <= 1'b1;
      sweep_index_q <= '0;
    end else if (sweeping_q) begin
      sweeping_q    <= sweep_index_q != LAST_INDEX;
      sweep_index_q <= sweep_index_q + INDEX_W'(1);
    end
  end

  assign sweep_done  = !sweeping_q;

  // STORAGE
  assign ram_wr_en   = sweeping_q || push_valid;
  assign ram_wr_addr = sweeping_q ? sweep_index_q : write_pointer_q;
  assign ram_wr_data = sweeping_q ? sweep_index_q : push_index;

  mm_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(INDEX_W)
  ) u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (issue_read),
      .rd_addr(read_pointer_q),
      .rd_data(ram_rd_data),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data)
  );

  // POINTERS
  assign pop            = pop_valid && pop_ready;
  assign held_after_pop = prefetch_count_q + 2'(read_return_q) - 2'(pop);
  assign issue_read     = !sweeping_q && (stored_q != '0) && (held_after_pop <= 2'd1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
    end else if (push_valid && !sweeping_q) begin
      write_pointer_q <= (write_pointer_q == LAST_INDEX) ? '0 : write_pointer_q + INDEX_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pointer_q <= '0;
    end else if (issue_read) begin
      read_pointer_q <= (read_pointer_q == LAST_INDEX) ? '0 : read_pointer_q + INDEX_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored_q <= '0;
    end else if (sweeping_q) begin
      stored_q <= stored_q + COUNT_W'(1);
    end else if (push_valid != issue_read) begin
      stored_q <= push_valid ? stored_q + COUNT_W'(1) : stored_q - COUNT_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_return_q <= 1'b0;
    end else begin
      read_return_q <= issue_read;
    end
  end

  // PREFETCH
  always_ff @(posedge clk) begin
    if (read_return_q) begin
      prefetch_q[prefetch_write_q] <= ram_rd_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefetch_write_q <= 1'b0;
      prefetch_read_q  <= 1'b0;
      prefetch_count_q <= '0;
    end else begin
      if (read_return_q) begin
        prefetch_write_q <= !prefetch_write_q;
      end
      if (pop) begin
        prefetch_read_q <= !prefetch_read_q;
      end
      if (read_return_q != pop) begin
        prefetch_count_q <= held_after_pop;
      end
    end
  end

  assign pop_valid = prefetch_count_q != '0;
  assign pop_index = prefetch_q[prefetch_read_q];

endmodule
