// Block-table format: every entry written fresh, then the listed factory bad blocks mapped to spares.
module mm_blk_format
  import mm_pkg::*;
#(
    parameter int unsigned CHANNELS = MM_CHANNELS,
    parameter int unsigned WAYS = MM_WAYS,
    parameter int unsigned PLANES = MM_PLANES,
    parameter int unsigned SUPERBLOCKS = MM_SUPERBLOCKS,
    parameter int unsigned FORMAT_ID = 16,
    parameter int unsigned BAD_BLOCKS = MM_BAD_BLOCKS
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic       [MM_DRAM_ADDR_W-1:0] blk_base,
    input  logic                            csr_blk_format,
    input  logic                            csr_blk_remap_valid,
    input  blk_remap_t                      csr_blk_remap,
    output logic                            remap_valid,
    input  logic                            remap_ready,
    output blk_remap_t                      remap,
    input  logic                            remap_idle,
    output logic                            factory_valid,
    output blk_remap_t                      factory,
    input  logic                            init_done,
    input  logic                            all_quiet,
    input  logic                            all_swept,
    output logic                            busy,
    output logic                            sweep_start,
    output logic                            owns_write,
    output logic                            blk_csr_format_done,
    output logic                            aw_valid,
    input  logic                            aw_ready,
    output dram_a_t                         aw,
    output logic                            w_valid,
    input  logic                            w_ready,
    output dram_w_t                         w,
    input  logic                            b_valid,
    input  logic       [ MM_DRAM_LID_W-1:0] b_id
);

  // GEOMETRY
  localparam int unsigned DIES = CHANNELS * WAYS;
  localparam int unsigned PLANE_W = mm_log2(PLANES);
  localparam int unsigned DIE_W = mm_log2(DIES);
  localparam int unsigned ENTRIES = SUPERBLOCKS * DIES * PLANES;
  localparam int unsigned ENTRIES_PER_BEAT = MM_DRAM_DATA_W / 64;
  localparam int unsigned BEATS = ENTRIES / ENTRIES_PER_BEAT;
  localparam int unsigned BEAT_W = (BEATS > 1) ? $clog2(BEATS) : 1;
  localparam int unsigned BEAT_COUNT_W = $clog2(BEATS + 1);
  localparam int unsigned LINE_BYTES_W = 5;
  localparam int unsigned ENTRY_BYTES_W = 3;
  localparam int unsigned BAD_W = $clog2(BAD_BLOCKS);
  localparam int unsigned ENTRY_INDEX_W = MM_SB_W + DIE_W + PLANE_W;
  localparam logic [2:0] STATE_REMAPPED = 3'd1;

  typedef enum logic [3:0] {
    FORMAT_IDLE,
    FORMAT_DRAIN,
    FORMAT_WAIT,
    FORMAT_BAD_NEXT,
    FORMAT_BAD_MATCH,
    FORMAT_BAD_RANK,
    FORMAT_BAD_BIT,
    FORMAT_BAD_ADDRESS,
    FORMAT_BAD_DATA,
    FORMAT_BAD_WAIT
  } format_state_e;

  format_state_e format_state_q;

  // The table is written in bursts, four entries a beat, after the subunits have gone quiet.
  // Their sweeps run at the same time. The bad-block entries that follow are single writes.
  logic [23:0] format_bursts_q;
  logic format_aw_fire;
  logic format_b;
  logic fill_start;
  logic fill_busy;
  logic fill_sending;
  logic [BEAT_W-1:0] fill_beat;
  logic fill_done;
  logic fill_aw_valid;
  dram_a_t fill_aw;
  logic fill_w_valid;
  logic fill_w_last;
  logic unused_fill_ready;
  dram_w_t format_write;

  assign sweep_start = format_state_q == FORMAT_DRAIN && all_quiet;
  assign fill_start = sweep_start;
  assign format_aw_fire = format_state_q == FORMAT_BAD_ADDRESS && aw_ready;
  assign format_b = b_valid && b_id == MM_DRAM_LID_W'(FORMAT_ID) && !fill_busy;

  mm_burst_fill #(
      .MAX_BEATS(BEATS)
  ) u_fill (
      .clk        (clk),
      .rst_n      (rst_n),
      .start_valid(fill_start),
      .start_ready(unused_fill_ready),
      .start_base (blk_base),
      .start_beats(BEAT_COUNT_W'(BEATS)),
      .start_id   (MM_DRAM_LID_W'(FORMAT_ID)),
      .busy       (fill_busy),
      .sending    (fill_sending),
      .beat       (fill_beat),
      .done_valid (fill_done),
      .done_ready (format_state_q == FORMAT_WAIT && all_swept),
      .aw_valid   (fill_aw_valid),
      .aw_ready   (aw_ready),
      .aw         (fill_aw),
      .w_valid    (fill_w_valid),
      .w_ready    (w_ready),
      .w_last     (fill_w_last),
      .b_valid    (b_valid),
      .b_id       (b_id)
  );

  // BAD-BLOCK LIST
  // The list survives a format, because factory bad blocks stay bad, and only a reset empties it.
  // An entry outside the geometry is kept but never remapped.
  blk_remap_t bad_q[BAD_BLOCKS];
  logic bad_in_range_q[BAD_BLOCKS];
  logic [BAD_W:0] bad_count_q;
  logic [BAD_W:0] bad_forward_q;
  logic [BAD_W:0] bad_index_q;
  logic bad_append;
  logic bad_in_range;
  logic bad_forward;
  logic bad_walk_push;

  assign bad_append = csr_blk_remap_valid && bad_count_q != (BAD_W + 1)'(BAD_BLOCKS);
  assign bad_in_range = 32'(csr_blk_remap.sb) < SUPERBLOCKS && 32'(csr_blk_remap.die) < DIES &&
      32'(csr_blk_remap.plane) < PLANES;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_count_q <= '0;
      for (int e = 0; e < BAD_BLOCKS; e++) begin
        bad_in_range_q[e] <= 1'b0;
      end
    end else if (bad_append) begin
      bad_count_q <= bad_count_q + 1'b1;
      bad_in_range_q[bad_count_q[BAD_W-1:0]] <= bad_in_range;
    end
  end

  always_ff @(posedge clk) begin
    if (bad_append) begin
      bad_q[bad_count_q[BAD_W-1:0]] <= csr_blk_remap;
    end
  end

  // Outside a format a new entry only sets its bitmap bit. Its table entry is still good, so the
  // block keeps its own physical block until the next format gives it a spare.
  assign bad_forward = format_state_q == FORMAT_IDLE && bad_forward_q != bad_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_forward_q <= '0;
    end else if (format_state_q == FORMAT_DRAIN) begin
      bad_forward_q <= bad_count_q;
    end else if (bad_forward && (remap_ready || !bad_in_range_q[bad_forward_q[BAD_W-1:0]])) begin
      bad_forward_q <= bad_forward_q + 1'b1;
    end
  end

  // SPARE CHOICE
  // The spare of an entry is SUPERBLOCKS plus the number of earlier in-range entries of its plane.
  // The list is far shorter than the 8,191 - SUPERBLOCKS spare numbers of a plane, so no plane
  // runs out and 0x1FFF is never handed out.
  blk_remap_t bad_entry_q;
  logic bad_entry_in_range_q;
  logic [BAD_BLOCKS-1:0] bad_match_q;
  logic [ENTRY_INDEX_W-1:0] bad_entry_index_q;
  pblock_t bad_spare_q;
  logic [BAD_W:0] bad_rank;
  logic bad_walk_done;

  always_comb begin
    bad_rank = '0;
    for (int e = 0; e < BAD_BLOCKS; e++) begin
      bad_rank += (BAD_W + 1)'(bad_match_q[e]);
    end
  end

  always_ff @(posedge clk) begin
    if (format_state_q == FORMAT_BAD_NEXT) begin
      bad_entry_q <= bad_q[bad_index_q[BAD_W-1:0]];
      bad_entry_in_range_q <= bad_in_range_q[bad_index_q[BAD_W-1:0]];
    end
    if (format_state_q == FORMAT_BAD_MATCH) begin
      for (int e = 0; e < BAD_BLOCKS; e++) begin
        bad_match_q[e] <= (BAD_W + 1)'(e) < bad_index_q && bad_in_range_q[e] &&
            bad_q[e].die == bad_entry_q.die && bad_q[e].plane == bad_entry_q.plane;
      end
      bad_entry_index_q <= ENTRY_INDEX_W'(((32'(bad_entry_q.sb) << DIE_W | 32'(bad_entry_q.die)) <<
          PLANE_W) | 32'(bad_entry_q.plane));
    end
    if (format_state_q == FORMAT_BAD_RANK) begin
      bad_spare_q <= pblock_t'(SUPERBLOCKS) + pblock_t'(bad_rank);
    end
  end

  assign bad_walk_done = bad_index_q == bad_count_q && format_bursts_q == '0 && remap_idle;
  assign bad_walk_push = format_state_q == FORMAT_BAD_BIT && remap_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      format_state_q <= FORMAT_IDLE;
    end else begin
      unique case (format_state_q)
        FORMAT_IDLE: begin
          if (csr_blk_format && init_done) begin
            format_state_q <= FORMAT_DRAIN;
          end
        end
        FORMAT_DRAIN: begin
          if (all_quiet) begin
            format_state_q <= FORMAT_WAIT;
          end
        end
        FORMAT_WAIT: begin
          if (fill_done && all_swept) begin
            format_state_q <= FORMAT_BAD_NEXT;
          end
        end
        FORMAT_BAD_NEXT: begin
          if (bad_index_q == bad_count_q) begin
            if (bad_walk_done) begin
              format_state_q <= FORMAT_IDLE;
            end
          end else begin
            format_state_q <= FORMAT_BAD_MATCH;
          end
        end
        FORMAT_BAD_MATCH: format_state_q <= FORMAT_BAD_RANK;
        FORMAT_BAD_RANK: begin
          if (bad_entry_in_range_q) begin
            format_state_q <= FORMAT_BAD_BIT;
          end else begin
            format_state_q <= FORMAT_BAD_NEXT;
          end
        end
        FORMAT_BAD_BIT: begin
          if (bad_walk_push) begin
            format_state_q <= FORMAT_BAD_ADDRESS;
          end
        end
        FORMAT_BAD_ADDRESS: begin
          if (aw_ready) begin
            format_state_q <= FORMAT_BAD_DATA;
          end
        end
        FORMAT_BAD_DATA: begin
          if (w_ready) begin
            format_state_q <= FORMAT_BAD_WAIT;
          end
        end
        // Each entry waits for its write response, so a block listed twice ends on its later spare
        FORMAT_BAD_WAIT: begin
          if (format_bursts_q == '0) begin
            format_state_q <= FORMAT_BAD_NEXT;
          end
        end
        default: format_state_q <= FORMAT_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_index_q <= '0;
    end else if (format_state_q == FORMAT_WAIT) begin
      bad_index_q <= '0;
    end else if (format_state_q == FORMAT_BAD_RANK) begin
      bad_index_q <= bad_index_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      format_bursts_q <= '0;
    end else if (format_aw_fire != format_b) begin
      format_bursts_q <= format_aw_fire ? format_bursts_q + 1'b1 : format_bursts_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blk_csr_format_done <= 1'b0;
    end else begin
      blk_csr_format_done <= format_state_q == FORMAT_BAD_NEXT && bad_walk_done;
    end
  end

  // Fresh entry: physical block = superblock, no spare, switch page 0, good, erase 0, valid 0
  always_comb begin
    logic [MM_PBLOCK_W-1:0] physical;
    physical = MM_PBLOCK_W'((32'(fill_beat) * ENTRIES_PER_BEAT) >> (DIE_W + PLANE_W));
    for (int e = 0; e < ENTRIES_PER_BEAT; e++) begin
      format_write.data[e*64+:64] = {11'd0, 16'd0, 3'd0, 8'd0, 13'h1FFF, physical};
    end
    format_write.strb = '1;
    format_write.last = fill_w_last;
  end

  // Remapped entry: the superblock as physical block, the spare from page 0, erase 0, valid 0
  dram_a_t bad_address;
  dram_w_t bad_write;
  logic [1:0] bad_lane;

  assign bad_lane = bad_entry_index_q[1:0];
  assign bad_address.id = MM_DRAM_LID_W'(FORMAT_ID);
  assign bad_address.addr = blk_base + (((MM_DRAM_ADDR_W'(bad_entry_index_q) << ENTRY_BYTES_W) >>
      LINE_BYTES_W) << LINE_BYTES_W);
  assign bad_address.len = '0;

  always_comb begin
    bad_write.data = '0;
    bad_write.data[32'(bad_lane)*64+:64] = {
      11'd0, 16'd0, STATE_REMAPPED, 8'd0, bad_spare_q, pblock_t'(bad_entry_q.sb)
    };
    bad_write.strb = MM_DRAM_STRB_W'(8'hFF) << (32'(bad_lane) * 8);
    bad_write.last = 1'b1;
  end

  assign remap_valid = bad_walk_push || (bad_forward && remap_ready &&
      bad_in_range_q[bad_forward_q[BAD_W-1:0]]);
  assign remap = bad_walk_push ? bad_entry_q : bad_q[bad_forward_q[BAD_W-1:0]];

  // Each block mapped onto a spare is counted by mm_fail, so run-time spares follow on
  assign factory_valid = bad_walk_push;
  assign factory = bad_entry_q;

  // DRAM WRITES
  assign busy = format_state_q != FORMAT_IDLE;
  assign owns_write = fill_sending || format_state_q == FORMAT_BAD_ADDRESS ||
      format_state_q == FORMAT_BAD_DATA;
  assign aw_valid = fill_aw_valid || format_state_q == FORMAT_BAD_ADDRESS;
  assign aw = (format_state_q == FORMAT_BAD_ADDRESS) ? bad_address : fill_aw;
  assign w_valid = fill_w_valid || format_state_q == FORMAT_BAD_DATA;
  assign w = (format_state_q == FORMAT_BAD_DATA) ? bad_write : format_write;

endmodule
