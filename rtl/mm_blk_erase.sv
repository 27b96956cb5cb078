// Erase step: count reset, block-table rewrite of the erased superblock, and return to the pool.
module mm_blk_erase
  import mm_pkg::*;
#(
    parameter int unsigned CHANNELS = MM_CHANNELS,
    parameter int unsigned WAYS = MM_WAYS,
    parameter int unsigned PLANES = MM_PLANES,
    parameter int unsigned ID_BASE = 24,
    parameter int unsigned LINE_READS = 4,  // reads shared with the delta lines
    parameter int unsigned SUPERBLOCKS = MM_SUPERBLOCKS,
    parameter int unsigned OP_COUNT_W = 4,
    localparam int unsigned SB_W = (SUPERBLOCKS > 1) ? $clog2(SUPERBLOCKS) : 1
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic       [MM_DRAM_ADDR_W-1:0] blk_base,
    input  logic                            hold,
    input  logic                            swept,
    output logic                            quiet,
    input  logic                            gc_blk_erased_valid,
    output logic                            gc_blk_erased_ready,
    // A failed erase is handled with the third release, so the flag is not used yet
    /* verilator lint_off UNUSEDSIGNAL */
    input  gc_erased_t                      gc_blk_erased,
    /* verilator lint_on UNUSEDSIGNAL */
    // Count pipeline
    output logic                            erase_valid,
    input  logic                            erase_ready,
    output logic       [          SB_W-1:0] erase_sb,
    input  logic                            erase_done,
    input  logic       [    MM_ERASE_W-1:0] erase_count,
    // Order against the delta lines
    input  logic       [    OP_COUNT_W-1:0] op_queued,
    input  logic                            op_pop,
    output logic                            guard_valid,
    output logic       [          SB_W-1:0] guard_sb,
    input  logic                            guard_lines_busy,
    output logic                            table_active,
    input  logic       [               3:0] delta_reads,
    // Return to the pool
    output logic                            release_valid,
    input  logic                            release_ready,
    output logic       [          SB_W-1:0] release_sb,
    // DRAM
    output logic                            ar_valid,
    input  logic                            ar_ready,
    output dram_a_t                         ar,
    input  logic                            r_valid,
    // Every read is a single beat
    /* verilator lint_off UNUSEDSIGNAL */
    input  dram_r_t                         r,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                            aw_valid,
    input  logic                            aw_ready,
    output dram_a_t                         aw,
    output logic                            w_valid,
    input  logic                            w_ready,
    output dram_w_t                         w,
    input  logic                            b_valid
);

  // GEOMETRY
  localparam int unsigned DIES = CHANNELS * WAYS;
  localparam int unsigned ENTRIES_PER_LINE = MM_DRAM_DATA_W / 64;
  localparam int unsigned LINES = DIES * PLANES / ENTRIES_PER_LINE;  // block-table lines per superblock
  localparam int unsigned LINE_COUNT_W = $clog2(LINES + 1);
  localparam int unsigned LINE_BYTES_W = 5;
  localparam int unsigned READS = 2;
  localparam int unsigned ERASE_LSB = 37;
  localparam int unsigned VALID_LSB = 53;
  localparam int unsigned VALID_W = 11;

  typedef enum logic [2:0] {
    ERASE_IDLE,
    ERASE_COUNT,
    ERASE_DRAIN,
    ERASE_LINES,
    ERASE_TABLE,
    ERASE_RELEASE
  } erase_state_e;

  typedef struct packed {
    logic [MM_DRAM_ADDR_W-1:0] addr;
    logic [MM_DRAM_DATA_W-1:0] data;
  } line_write_t;

  erase_state_e state_q;
  logic [SB_W-1:0] sb_q;
  logic counted_q;
  logic [MM_ERASE_W-1:0] erase_count_q;
  logic [OP_COUNT_W-1:0] ops_left_q;

  // Open FIFO outputs and checker flags
  // verilator lint_off UNUSEDSIGNAL
  logic erased_out_of_range;
  logic write_fifo_ready;
  logic write_almost_full;
  // verilator lint_on UNUSEDSIGNAL

  // SEQUENCE
  logic table_done;

  assign gc_blk_erased_ready = state_q == ERASE_IDLE && swept && !hold;
  assign erased_out_of_range = gc_blk_erased_valid && 32'(gc_blk_erased.sb) >= SUPERBLOCKS;
  assign erase_valid = state_q == ERASE_COUNT;
  assign erase_sb = sb_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ERASE_IDLE;
      counted_q <= 1'b0;
      ops_left_q <= '0;
    end else begin
      if (erase_done) begin
        counted_q <= 1'b1;
      end
      unique case (state_q)
        ERASE_IDLE: begin
          counted_q <= 1'b0;
          if (gc_blk_erased_valid && gc_blk_erased_ready) begin
            state_q <= ERASE_COUNT;
          end
        end
        // Operations queued ahead of the count reset must reach the line table first
        ERASE_COUNT: begin
          if (erase_ready) begin
            state_q <= ERASE_DRAIN;
            ops_left_q <= op_queued - OP_COUNT_W'(op_pop);
          end
        end
        ERASE_DRAIN: begin
          if (op_pop && ops_left_q != '0) begin
            ops_left_q <= ops_left_q - 1'b1;
          end
          if (counted_q && ops_left_q == '0) begin
            state_q <= ERASE_LINES;
          end
        end
        ERASE_LINES: begin
          if (!guard_lines_busy) begin
            state_q <= ERASE_TABLE;
          end
        end
        ERASE_TABLE: begin
          if (table_done) begin
            state_q <= ERASE_RELEASE;
          end
        end
        ERASE_RELEASE: begin
          if (release_ready) begin
            state_q <= ERASE_IDLE;
          end
        end
        default: state_q <= ERASE_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (gc_blk_erased_valid && gc_blk_erased_ready) begin
      sb_q <= SB_W'(gc_blk_erased.sb);
    end
    if (erase_done) begin
      erase_count_q <= erase_count;
    end
  end

  assign guard_valid = state_q == ERASE_LINES || state_q == ERASE_TABLE;
  assign guard_sb = sb_q;
  assign table_active = state_q == ERASE_TABLE;
  assign release_valid = state_q == ERASE_RELEASE;
  assign release_sb = sb_q;
  assign quiet = state_q == ERASE_IDLE;

  // LINE READS
  // A read is reserved only with room for its write, so read data is always taken.
  logic [LINE_COUNT_W-1:0] lines_read_q;
  logic [1:0] reads_out_q;
  logic slot_busy_q;  // slot 0; slot 1 is free whenever fewer than two reads are out
  logic [MM_DRAM_ADDR_W-1:0] slot_addr_q[READS];
  logic ar_pending_q;
  logic [$clog2(READS)-1:0] ar_slot_q;
  logic [MM_DRAM_ADDR_W-1:0] next_addr_q;
  logic [$clog2(READS+1)-1:0] write_count;
  logic reserve;
  logic [$clog2(READS)-1:0] free_slot;
  logic [$clog2(READS)-1:0] r_slot;
  logic r_here;

  assign free_slot = slot_busy_q ? 1'b1 : 1'b0;
  assign reserve = state_q == ERASE_TABLE && !ar_pending_q &&
      lines_read_q != LINE_COUNT_W'(LINES) && 3'(reads_out_q) + 3'(write_count) < 3'(READS) &&
      5'(delta_reads) + 5'(reads_out_q) < 5'(LINE_READS);
  assign r_here = r_valid;
  assign r_slot = r.id[$clog2(READS)-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lines_read_q <= '0;
      reads_out_q  <= '0;
      slot_busy_q  <= 1'b0;
      ar_pending_q <= 1'b0;
    end else begin
      if (state_q == ERASE_LINES) begin
        lines_read_q <= '0;
      end else if (reserve) begin
        lines_read_q <= lines_read_q + 1'b1;
      end
      if (reserve != r_here) begin
        reads_out_q <= reserve ? reads_out_q + 1'b1 : reads_out_q - 1'b1;
      end
      if (reserve && free_slot == 1'b0) begin
        slot_busy_q <= 1'b1;
      end else if (r_here && r_slot == 1'b0) begin
        slot_busy_q <= 1'b0;
      end
      if (reserve) begin
        ar_pending_q <= 1'b1;
      end else if (ar_ready) begin
        ar_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == ERASE_LINES) begin
      next_addr_q <= blk_base + (MM_DRAM_ADDR_W'(32'(sb_q) * LINES) << LINE_BYTES_W);
    end else if (reserve) begin
      next_addr_q <= next_addr_q + (MM_DRAM_ADDR_W'(1) << LINE_BYTES_W);
      slot_addr_q[free_slot] <= next_addr_q;
      ar_slot_q <= free_slot;
    end
  end

  assign ar_valid = ar_pending_q;
  assign ar.id = MM_DRAM_LID_W'(ID_BASE) + MM_DRAM_LID_W'(ar_slot_q);
  assign ar.addr = slot_addr_q[ar_slot_q];
  assign ar.len = '0;

  // LINE WRITES
  // Each entry takes the new erase count and a zero valid count, and keeps its other fields.
  line_write_t write_in;
  line_write_t write_head;
  logic write_head_valid;
  logic write_pop;
  logic aw_sent_q;
  logic w_sent_q;
  logic aw_done;
  logic w_done;
  logic [LINE_COUNT_W-1:0] writes_out_q;

  always_comb begin
    write_in.addr = slot_addr_q[r_slot];
    write_in.data = r.data;
    for (int e = 0; e < ENTRIES_PER_LINE; e++) begin
      write_in.data[e*64+ERASE_LSB+:MM_ERASE_W] = erase_count_q;
      write_in.data[e*64+VALID_LSB+:VALID_W] = '0;
    end
  end

  mm_fifo #(
      .WIDTH($bits(line_write_t)),
      .DEPTH(READS)
  ) u_write_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (r_here),
      .in_ready   (write_fifo_ready),
      .in_data    (write_in),
      .out_valid  (write_head_valid),
      .out_ready  (write_pop),
      .out_data   (write_head),
      .count      (write_count),
      .almost_full(write_almost_full)
  );

  assign aw_done = aw_sent_q || (aw_valid && aw_ready);
  assign w_done = w_sent_q || (w_valid && w_ready);
  assign write_pop = write_head_valid && aw_done && w_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_sent_q <= 1'b0;
      w_sent_q <= 1'b0;
      writes_out_q <= '0;
    end else begin
      if (write_pop) begin
        aw_sent_q <= 1'b0;
        w_sent_q  <= 1'b0;
      end else if (write_head_valid) begin
        aw_sent_q <= aw_done;
        w_sent_q  <= w_done;
      end
      if (write_pop != b_valid) begin
        writes_out_q <= write_pop ? writes_out_q + 1'b1 : writes_out_q - 1'b1;
      end
    end
  end

  assign aw_valid = write_head_valid && !aw_sent_q;
  assign aw.id = MM_DRAM_LID_W'(ID_BASE);
  assign aw.addr = write_head.addr;
  assign aw.len = '0;
  assign w_valid = write_head_valid && !w_sent_q;
  assign w.data = write_head.data;
  assign w.strb = '1;
  assign w.last = 1'b1;

  assign table_done = lines_read_q == LINE_COUNT_W'(LINES) && reads_out_q == '0 &&
      !write_head_valid && writes_out_q == '0 && !ar_pending_q;

endmodule
