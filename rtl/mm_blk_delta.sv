// Valid-count deltas: input queues, the split into operations, and the block-table lines in DRAM.
module mm_blk_delta
  import mm_pkg::*;
#(
    parameter int unsigned CHANNELS = MM_CHANNELS,
    parameter int unsigned WAYS = MM_WAYS,
    parameter int unsigned PLANES = MM_PLANES,
    parameter int unsigned PAGES_PER_BLOCK = MM_PAGES_PER_BLOCK,
    parameter int unsigned SUPERBLOCKS = MM_SUPERBLOCKS,
    localparam int unsigned SB_W = (SUPERBLOCKS > 1) ? $clog2(SUPERBLOCKS) : 1,
    localparam int unsigned QUEUE_COUNT_W = $clog2(2 * MM_DELTA_MARGIN + 1),
    localparam int unsigned OP_COUNT_W = $clog2(8 + 1)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic       [MM_DRAM_ADDR_W-1:0] blk_base,
    input  logic                            xlt_blk_delta_valid,
    input  blk_delta_t                      xlt_blk_delta,
    output logic                            blk_xlt_delta_afull,
    input  logic                            gtd_blk_delta_valid,
    input  blk_delta_t                      gtd_blk_delta,
    output logic                            blk_gtd_delta_afull,
    input  logic                            hold,
    output logic                            quiet,
    // Superblock count pipeline
    input  logic                            count_allow,
    output logic                            count_issue,
    output logic       [          SB_W-1:0] count_sb,
    output logic                            count_dec,
    output logic       [               2:0] count_amount,
    output logic       [ QUEUE_COUNT_W-1:0] xlt_queued,
    output logic                            xlt_pop,
    output logic       [ QUEUE_COUNT_W-1:0] gtd_queued,
    output logic                            gtd_pop,
    // Erase step
    output logic       [    OP_COUNT_W-1:0] op_queued,
    output logic                            op_pop,
    input  logic                            guard_valid,
    input  logic       [          SB_W-1:0] guard_sb,
    output logic                            guard_lines_busy,
    input  logic                            table_active,
    output logic       [               3:0] line_reads,
    output logic                            ar_valid,
    input  logic                            ar_ready,
    output dram_a_t                         ar,
    input  logic                            r_valid,
    // Response codes and last flags are not checked, every access is a single beat
    /* verilator lint_off UNUSEDSIGNAL */
    input  dram_r_t                         r,
    output logic                            aw_valid,
    input  logic                            aw_ready,
    output dram_a_t                         aw,
    output logic                            w_valid,
    input  logic                            w_ready,
    output dram_w_t                         w,
    input  logic                            b_valid,
    input  dram_b_t                         b
    /* verilator lint_on UNUSEDSIGNAL */
);

  // GEOMETRY
  localparam int unsigned DIES = CHANNELS * WAYS;
  localparam int unsigned PLANE_W = mm_log2(PLANES);
  localparam int unsigned DIE_W = mm_log2(DIES);
  localparam int unsigned PAGE_W = mm_log2(PAGES_PER_BLOCK);
  localparam int unsigned BLOCK_W = SB_W + DIE_W + PLANE_W;
  localparam int unsigned LINE_W = BLOCK_W - 2;
  localparam int unsigned BLOCK_SLOTS = PAGES_PER_BLOCK * MM_SLOTS_PER_PAGE;

  // BUFFERING
  localparam int unsigned DELTA_DEPTH = 2 * MM_DELTA_MARGIN;
  localparam int unsigned OP_DEPTH = 8;
  localparam int unsigned LINES = 8;  // block-table lines with a read-modify-write in flight
  localparam int unsigned LINE_READS = MM_READS_BLK / 2;  // the other half serves block lookups
  localparam int unsigned ERASE_READS = 2;  // taken from LINE_READS while an erase rewrites its lines
  localparam int unsigned LINES_W = $clog2(LINES);
  localparam int unsigned BLOCK_COUNT_W = 11;  // valid field, bits 63:53 of an entry
  localparam int unsigned PENDING_W = 13;  // signed sum of merged deltas
  localparam int unsigned LINE_BYTES_W = 5;

  typedef logic [BLOCK_W-1:0] block_t;
  typedef logic [LINE_W-1:0] line_t;
  typedef logic signed [PENDING_W-1:0] pending_t;

  typedef struct packed {
    block_t block;
    logic dec;
    logic [2:0] count;
  } op_t;

  typedef enum logic [1:0] {
    LINE_READ,
    LINE_WRITE_WAIT,
    LINE_WRITING
  } line_state_e;

  function automatic block_t ppa_block(ppa_t ppa);
    sb_t sb;
    die_t die;
    logic [MM_PLANE_W-1:0] plane;
    sb = mm_ppa_sb(ppa, PLANE_W, DIE_W, PAGE_W);
    die = mm_ppa_die(ppa, PLANE_W, DIE_W);
    plane = mm_ppa_plane(ppa, PLANE_W);
    return BLOCK_W'((32'(sb) << (DIE_W + PLANE_W)) | (32'(die) << PLANE_W) | 32'(plane));
  endfunction

  // Open primitive outputs and checker flags, watched by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  logic xlt_fifo_ready;
  logic gtd_fifo_ready;
  logic [QUEUE_COUNT_W-1:0] xlt_fifo_count;
  logic [QUEUE_COUNT_W-1:0] gtd_fifo_count;
  logic op_almost_full;
  logic fetch_almost_full;
  logic [LINES-1:0] hit_onehot;
  logic [LINES-1:0] free_onehot;
  logic [LINES-1:0] write_onehot;
  logic block_count_bad;
  // verilator lint_on UNUSEDSIGNAL

  // INPUT QUEUES
  logic xlt_head_valid;
  blk_delta_t xlt_head;
  logic gtd_head_valid;
  blk_delta_t gtd_head;

  mm_fifo #(
      .WIDTH      ($bits(blk_delta_t)),
      .DEPTH      (DELTA_DEPTH),
      .ALMOST_FULL(DELTA_DEPTH - MM_DELTA_MARGIN)
  ) u_xlt_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (xlt_blk_delta_valid),
      .in_ready   (xlt_fifo_ready),
      .in_data    (xlt_blk_delta),
      .out_valid  (xlt_head_valid),
      .out_ready  (xlt_pop),
      .out_data   (xlt_head),
      .count      (xlt_fifo_count),
      .almost_full(blk_xlt_delta_afull)
  );

  mm_fifo #(
      .WIDTH      ($bits(blk_delta_t)),
      .DEPTH      (DELTA_DEPTH),
      .ALMOST_FULL(DELTA_DEPTH - MM_DELTA_MARGIN)
  ) u_gtd_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (gtd_blk_delta_valid),
      .in_ready   (gtd_fifo_ready),
      .in_data    (gtd_blk_delta),
      .out_valid  (gtd_head_valid),
      .out_ready  (gtd_pop),
      .out_data   (gtd_head),
      .count      (gtd_fifo_count),
      .almost_full(blk_gtd_delta_afull)
  );

  // SPLIT INTO OPERATIONS
  // A delta with both an increment and a decrement takes two cycles, increment first. The source
  // stays locked between the two halves.
  logic second_half_q;
  logic locked_gtd_q;
  logic last_gtd_q;
  logic pick_gtd;
  logic head_valid;
  blk_delta_t head;
  logic op_room;
  logic op_issue;
  logic op_is_dec;
  logic head_done;
  op_t op;
  logic op_push_ready;

  assign pick_gtd = second_half_q ? locked_gtd_q :
      (gtd_head_valid && (!xlt_head_valid || !last_gtd_q));
  assign head_valid = pick_gtd ? gtd_head_valid : xlt_head_valid;
  assign head = pick_gtd ? gtd_head : xlt_head;
  assign op_room = op_push_ready && !hold && count_allow;
  assign op_issue = head_valid && op_room && (head.inc_valid || head.dec_valid);
  assign op_is_dec = second_half_q || !head.inc_valid;
  assign head_done = head_valid && op_room && (op_is_dec || !head.dec_valid);
  assign xlt_pop = head_done && !pick_gtd;
  assign gtd_pop = head_done && pick_gtd;

  assign op.block = ppa_block(op_is_dec ? head.dec_ppa : head.inc_ppa);
  assign op.dec = op_is_dec;
  assign op.count = head.count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_half_q <= 1'b0;
      locked_gtd_q <= 1'b0;
      last_gtd_q <= 1'b0;
    end else if (head_valid && op_room) begin
      second_half_q <= !head_done;
      locked_gtd_q  <= pick_gtd;
      if (head_done) begin
        last_gtd_q <= pick_gtd;
      end
    end
  end

  assign count_issue = op_issue;
  assign count_sb = op.block[BLOCK_W-1-:SB_W];
  assign count_dec = op.dec;
  assign count_amount = op.count;
  assign xlt_queued = xlt_fifo_count;
  assign gtd_queued = gtd_fifo_count;

  // BLOCK OPERATION QUEUE
  logic op_head_valid;
  op_t op_head;
  logic [OP_COUNT_W-1:0] op_count;

  mm_fifo #(
      .WIDTH($bits(op_t)),
      .DEPTH(OP_DEPTH)
  ) u_op_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (op_issue),
      .in_ready   (op_push_ready),
      .in_data    (op),
      .out_valid  (op_head_valid),
      .out_ready  (op_pop),
      .out_data   (op_head),
      .count      (op_count),
      .almost_full(op_almost_full)
  );

  // LINES IN FLIGHT
  // A line is read once, then every delta that reaches it before its write is acknowledged is
  // merged and written again, so writes to one line never overlap.
  logic line_valid_q[LINES];
  line_state_e line_state_q[LINES];
  line_t line_q[LINES];
  logic [15:0] line_field_q[LINES][4];  // bits 63:48 of each entry
  pending_t line_pending_q[LINES][4];

  line_t head_line;
  logic [1:0] head_quarter;
  pending_t head_delta;
  logic [LINES-1:0] head_match;
  logic head_hit;
  logic [LINES_W-1:0] head_hit_line;
  logic [LINES-1:0] line_free;
  logic line_free_valid;
  logic [LINES_W-1:0] line_free_index;
  logic head_allocate;
  logic fetch_ready;

  assign head_line = op_head.block[BLOCK_W-1:2];
  assign head_quarter = op_head.block[1:0];
  assign head_delta = op_head.dec ? -pending_t'(op_head.count) : pending_t'(op_head.count);

  always_comb begin
    for (int l = 0; l < LINES; l++) begin
      head_match[l] = line_valid_q[l] && line_q[l] == head_line;
      line_free[l]  = !line_valid_q[l];
    end
  end

  mm_prio_enc #(
      .WIDTH(LINES)
  ) u_hit_enc (
      .request(head_match),
      .valid  (head_hit),
      .index  (head_hit_line),
      .onehot (hit_onehot)
  );

  mm_prio_enc #(
      .WIDTH(LINES)
  ) u_free_enc (
      .request(line_free),
      .valid  (line_free_valid),
      .index  (line_free_index),
      .onehot (free_onehot)
  );

  logic [LINES_W:0] reads_in_flight;

  always_comb begin
    reads_in_flight = '0;
    for (int l = 0; l < LINES; l++) begin
      reads_in_flight += (LINES_W + 1)'(line_valid_q[l] && line_state_q[l] == LINE_READ);
    end
  end

  // While an erase rewrites its superblock's lines, that superblock's operations wait at the head
  // and the line reads give up the erase's share.
  logic head_guarded;
  logic [LINES_W:0] read_cap;

  assign head_guarded = guard_valid && op_head.block[BLOCK_W-1-:SB_W] == guard_sb;
  assign read_cap = table_active ? (LINES_W + 1)'(LINE_READS - ERASE_READS) :
      (LINES_W + 1)'(LINE_READS);
  assign head_allocate = op_head_valid && !head_guarded && !head_hit && line_free_valid &&
      fetch_ready && reads_in_flight < read_cap;
  assign op_pop = op_head_valid && !head_guarded && (head_hit || head_allocate);
  assign op_queued = op_count;
  assign line_reads = 4'(reads_in_flight);

  always_comb begin
    guard_lines_busy = 1'b0;
    for (int l = 0; l < LINES; l++) begin
      if (line_valid_q[l] && line_q[l][LINE_W-1-:SB_W] == guard_sb) begin
        guard_lines_busy = 1'b1;
      end
    end
  end

  // Write port choice
  logic [LINES-1:0] write_wait;
  logic write_wait_valid;
  logic [LINES_W-1:0] write_wait_line;
  logic write_busy_q;
  logic [LINES_W-1:0] write_line_q;
  logic write_address_sent_q;
  logic write_data_sent_q;
  logic write_start;
  logic write_address_done;
  logic write_data_done;
  logic write_finish;

  always_comb begin
    for (int l = 0; l < LINES; l++) begin
      write_wait[l] = line_valid_q[l] && line_state_q[l] == LINE_WRITE_WAIT;
    end
  end

  mm_prio_enc #(
      .WIDTH(LINES)
  ) u_write_enc (
      .request(write_wait),
      .valid  (write_wait_valid),
      .index  (write_wait_line),
      .onehot (write_onehot)
  );

  assign write_start = write_wait_valid && !write_busy_q;

  // Response decode
  logic r_line;
  logic b_line;

  assign r_line = r_valid && r.id < MM_DRAM_LID_W'(LINES);
  assign b_line = b_valid && b.id < MM_DRAM_LID_W'(LINES);

  always_comb begin
    block_count_bad = 1'b0;
    for (int l = 0; l < LINES; l++) begin
      for (int q = 0; q < 4; q++) begin
        logic signed [PENDING_W:0] applied;
        logic [BLOCK_COUNT_W-1:0] valid_field;
        valid_field = (r_line && r.id == MM_DRAM_LID_W'(l)) ? r.data[q*64+53+:BLOCK_COUNT_W] :
            line_field_q[l][q][15:5];
        applied = (PENDING_W + 1)'(valid_field) + (PENDING_W + 1)'(line_pending_q[l][q]);
        if (((r_line && r.id == MM_DRAM_LID_W'(l)) ||
             (b_line && b.id == MM_DRAM_LID_W'(l))) &&
            (applied < 0 || applied > (PENDING_W + 1)'(BLOCK_SLOTS))) begin
          block_count_bad = 1'b1;
        end
      end
    end
  end

  logic [LINES-1:0] line_r_here;
  logic [LINES-1:0] line_b_here;
  logic [LINES-1:0] line_rewrite;

  // A line whose write is acknowledged goes round again if anything merged meanwhile
  always_comb begin
    for (int l = 0; l < LINES; l++) begin
      line_r_here[l]  = r_line && r.id == MM_DRAM_LID_W'(l);
      line_b_here[l]  = b_line && b.id == MM_DRAM_LID_W'(l);
      line_rewrite[l] = op_pop && head_hit && head_hit_line == LINES_W'(l);
      for (int q = 0; q < 4; q++) begin
        line_rewrite[l] = line_rewrite[l] || line_pending_q[l][q] != '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int l = 0; l < LINES; l++) begin
        line_valid_q[l] <= 1'b0;
        line_state_q[l] <= LINE_READ;
      end
    end else begin
      for (int l = 0; l < LINES; l++) begin
        if (head_allocate && line_free_index == LINES_W'(l)) begin
          line_valid_q[l] <= 1'b1;
          line_state_q[l] <= LINE_READ;
        end else if (line_r_here[l]) begin
          line_state_q[l] <= LINE_WRITE_WAIT;
        end else if (write_finish && write_line_q == LINES_W'(l)) begin
          line_state_q[l] <= LINE_WRITING;
        end else if (line_b_here[l]) begin
          if (line_rewrite[l]) begin
            line_state_q[l] <= LINE_WRITE_WAIT;
          end else begin
            line_valid_q[l] <= 1'b0;
          end
        end
      end
    end
  end

  // A merge arriving with the read data or the write response lands after the sum is applied
  always_ff @(posedge clk) begin
    for (int l = 0; l < LINES; l++) begin
      logic apply;

      apply = line_r_here[l] || line_b_here[l];

      if (head_allocate && line_free_index == LINES_W'(l)) begin
        line_q[l] <= head_line;
      end
      for (int q = 0; q < 4; q++) begin
        logic [15:0] field;
        pending_t merge;

        field = line_r_here[l] ? r.data[q*64+48+:16] : line_field_q[l][q];
        merge = '0;
        if ((head_allocate && line_free_index == LINES_W'(l) ||
             op_pop && head_hit && head_hit_line == LINES_W'(l)) &&
            head_quarter == 2'(q)) begin
          merge = head_delta;
        end

        if (head_allocate && line_free_index == LINES_W'(l)) begin
          line_pending_q[l][q] <= merge;
        end else if (apply) begin
          line_field_q[l][q]   <= {field[15:5] + BLOCK_COUNT_W'(line_pending_q[l][q]), field[4:0]};
          line_pending_q[l][q] <= merge;
        end else begin
          line_pending_q[l][q] <= line_pending_q[l][q] + merge;
        end
      end
    end
  end

  // LINE READS
  dram_a_t fetch_request;
  logic [$clog2(LINES+1)-1:0] fetch_count;

  assign fetch_request.id   = MM_DRAM_LID_W'(line_free_index);
  assign fetch_request.addr = blk_base + (MM_DRAM_ADDR_W'(head_line) << LINE_BYTES_W);
  assign fetch_request.len  = '0;

  mm_fifo #(
      .WIDTH($bits(dram_a_t)),
      .DEPTH(LINES)
  ) u_fetch_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (head_allocate),
      .in_ready   (fetch_ready),
      .in_data    (fetch_request),
      .out_valid  (ar_valid),
      .out_ready  (ar_ready),
      .out_data   (ar),
      .count      (fetch_count),
      .almost_full(fetch_almost_full)
  );

  // LINE WRITES
  // Only bytes 6 and 7 of each entry are written, which hold the valid count and the top of the
  // erase count.
  localparam logic [MM_DRAM_STRB_W-1:0] FIELD_STRB = {4{8'hC0}};

  assign write_address_done = write_address_sent_q || (aw_valid && aw_ready);
  assign write_data_done = write_data_sent_q || (w_valid && w_ready);
  assign write_finish = write_busy_q && write_address_done && write_data_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_busy_q <= 1'b0;
      write_address_sent_q <= 1'b0;
      write_data_sent_q <= 1'b0;
    end else if (write_finish) begin
      write_busy_q <= 1'b0;
      write_address_sent_q <= 1'b0;
      write_data_sent_q <= 1'b0;
    end else if (write_start) begin
      write_busy_q <= 1'b1;
    end else if (write_busy_q) begin
      write_address_sent_q <= write_address_done;
      write_data_sent_q <= write_data_done;
    end
  end

  logic [MM_DRAM_ADDR_W-1:0] write_address_q;

  always_ff @(posedge clk) begin
    if (write_start) begin
      write_line_q <= write_wait_line;
      write_address_q <= blk_base + (MM_DRAM_ADDR_W'(line_q[write_wait_line]) << LINE_BYTES_W);
    end
  end

  assign aw_valid = write_busy_q && !write_address_sent_q;
  assign aw.id = MM_DRAM_LID_W'(write_line_q);
  assign aw.addr = write_address_q;
  assign aw.len = '0;
  assign w_valid = write_busy_q && !write_data_sent_q;
  assign w.strb = FIELD_STRB;
  assign w.last = 1'b1;

  always_comb begin
    w.data = '0;
    for (int q = 0; q < 4; q++) begin
      w.data[q*64+48+:16] = line_field_q[write_line_q][q];
    end
  end

  // STATUS
  always_comb begin
    quiet = op_count == '0 && !write_busy_q && fetch_count == '0;
    for (int l = 0; l < LINES; l++) begin
      quiet = quiet && !line_valid_q[l];
    end
  end

endmodule
