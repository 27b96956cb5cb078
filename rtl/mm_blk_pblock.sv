// Physical block lookup through the remapped-block bitmap and, for remapped blocks, the block table.
module mm_blk_pblock
  import mm_pkg::*;
#(
    parameter int unsigned CHANNELS = MM_CHANNELS,
    parameter int unsigned WAYS = MM_WAYS,
    parameter int unsigned PLANES = MM_PLANES,
    parameter int unsigned SUPERBLOCKS = MM_SUPERBLOCKS,
    parameter int unsigned ID_BASE = 8  // first read id, the ones below belong to the deltas
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic        [MM_DRAM_ADDR_W-1:0] blk_base,
    input  logic                             sched_blk_pblock_req_valid,
    output logic                             sched_blk_pblock_req_ready,
    input  pblock_req_t                      sched_blk_pblock_req,
    output logic                             blk_sched_pblock_rsp_valid,
    output pblock_rsp_t                      blk_sched_pblock_rsp,
    input  logic                             csr_blk_remap_valid,
    output logic                             remap_ready,
    input  blk_remap_t                       csr_blk_remap,
    output logic                             remap_idle,
    input  logic                             hold,
    input  logic                             sweep_start,
    output logic                             sweep_done,
    output logic                             quiet,
    output logic                             ar_valid,
    input  logic                             ar_ready,
    output dram_a_t                          ar,
    input  logic                             r_valid,
    // Response codes and last flags are not checked, every read is a single beat
    /* verilator lint_off UNUSEDSIGNAL */
    input  dram_r_t                          r
    /* verilator lint_on UNUSEDSIGNAL */
);

  // GEOMETRY
  localparam int unsigned DIES = CHANNELS * WAYS;
  localparam int unsigned PLANE_W = mm_log2(PLANES);
  localparam int unsigned DIE_W = mm_log2(DIES);
  localparam int unsigned SB_W = (SUPERBLOCKS > 1) ? $clog2(SUPERBLOCKS) : 1;
  localparam int unsigned GROUP_W = SB_W + DIE_W;  // one (superblock, die) pair
  localparam int unsigned GROUPS = SUPERBLOCKS * DIES;
  localparam int unsigned WORD_GROUPS = (GROUPS < 256 / PLANES) ? GROUPS : 256 / PLANES;
  localparam int unsigned WORD_GROUPS_W = $clog2(WORD_GROUPS);
  localparam int unsigned WORD_W = WORD_GROUPS * PLANES;
  localparam int unsigned WORDS = GROUPS / WORD_GROUPS;
  localparam int unsigned WORD_ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1;
  localparam int unsigned ENTRY_BYTES_W = 3;
  localparam int unsigned LINE_BYTES_W = 5;

  // DRAM READ CONTEXTS
  localparam int unsigned CONTEXTS = 16;  // block-table reads in flight
  localparam int unsigned CONTEXT_W = $clog2(CONTEXTS);
  localparam logic [MM_PBLOCK_W-1:0] NO_SPARE = '1;

  typedef logic [GROUP_W-1:0] group_t;
  typedef logic [WORD_ADDR_W-1:0] word_addr_t;

  function automatic group_t request_group(sb_t sb, die_t die);
    return group_t'((32'(sb) << DIE_W) | (32'(die) & ((32'd1 << DIE_W) - 1)));
  endfunction

  function automatic word_addr_t group_word(group_t group);
    return word_addr_t'(32'(group) >> WORD_GROUPS_W);
  endfunction

  function automatic int unsigned group_bit(group_t group);
    return (32'(group) & (WORD_GROUPS - 1)) * PLANES;
  endfunction

  // Open primitive outputs, watched by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(4+1)-1:0] remap_fifo_count;
  logic remap_almost_full;
  logic ctx_free_valid;
  logic [CONTEXTS-1:0] free_onehot;
  logic [CONTEXTS-1:0] done_onehot;
  logic fetch_ready;
  logic fetch_almost_full;
  // verilator lint_on UNUSEDSIGNAL

  // SWEEP
  logic sweeping_q;
  word_addr_t sweep_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweeping_q <= 1'b1;
      sweep_index_q <= '0;
    end else if (sweep_start) begin
      sweeping_q <= 1'b1;
      sweep_index_q <= '0;
    end else if (sweeping_q) begin
      sweep_index_q <= sweep_index_q + 1'b1;
      if (sweep_index_q == word_addr_t'(WORDS - 1)) begin
        sweeping_q <= 1'b0;
      end
    end
  end

  assign sweep_done = !sweeping_q;

  // REMAP SETS
  logic remap_valid;
  blk_remap_t remap;
  logic remap_write_q;
  logic remap_fifo_ready;
  group_t remap_group;

  mm_fifo #(
      .WIDTH($bits(blk_remap_t)),
      .DEPTH(4)
  ) u_remap_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (csr_blk_remap_valid),
      .in_ready   (remap_fifo_ready),
      .in_data    (csr_blk_remap),
      .out_valid  (remap_valid),
      .out_ready  (remap_write_q),
      .out_data   (remap),
      .count      (remap_fifo_count),
      .almost_full(remap_almost_full)
  );

  assign remap_group = request_group(remap.sb, remap.die);
  assign remap_ready = remap_fifo_ready;
  assign remap_idle  = !remap_valid && !remap_write_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remap_write_q <= 1'b0;
    end else begin
      remap_write_q <= !remap_write_q && remap_valid && !sweeping_q;
    end
  end

  // CONTEXTS
  logic ctx_valid_q[CONTEXTS];
  logic ctx_done_q[CONTEXTS];
  pblock_req_t ctx_request_q[CONTEXTS];
  logic [PLANES-1:0] ctx_bits_q[CONTEXTS];
  pblock_t [3:0] ctx_block_q[CONTEXTS];

  logic [CONTEXTS-1:0] ctx_free;
  logic [CONTEXT_W-1:0] ctx_free_index;
  logic [CONTEXT_W:0] ctx_free_count;
  logic [CONTEXTS-1:0] ctx_done;
  logic ctx_done_valid;
  logic [CONTEXT_W-1:0] ctx_done_index;

  always_comb begin
    ctx_free_count = '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      ctx_free[c] = !ctx_valid_q[c];
      ctx_done[c] = ctx_valid_q[c] && ctx_done_q[c];
      ctx_free_count += (CONTEXT_W + 1)'(ctx_free[c]);
    end
  end

  mm_prio_enc #(
      .WIDTH(CONTEXTS)
  ) u_free_enc (
      .request(ctx_free),
      .valid  (ctx_free_valid),
      .index  (ctx_free_index),
      .onehot (free_onehot)
  );

  mm_prio_enc #(
      .WIDTH(CONTEXTS)
  ) u_done_enc (
      .request(ctx_done),
      .valid  (ctx_done_valid),
      .index  (ctx_done_index),
      .onehot (done_onehot)
  );

  // ACCEPT AND BITMAP READ
  // A finished block-table read holds off new requests for one cycle to find a free output slot.
  logic valid_s1;
  pblock_req_t request_s1;
  logic accept;
  group_t accept_group;
  word_addr_t bitmap_addr;
  logic bitmap_en;
  logic bitmap_we;
  logic [WORD_W-1:0] bitmap_wr_data;
  logic [WORD_W-1:0] bitmap_rd_data;

  assign sched_blk_pblock_req_ready = !sweeping_q && !hold && !remap_valid && !ctx_done_valid &&
      ctx_free_count > (CONTEXT_W + 1)'(valid_s1);
  assign accept = sched_blk_pblock_req_valid && sched_blk_pblock_req_ready;
  assign accept_group = request_group(sched_blk_pblock_req.sb, sched_blk_pblock_req.die);

  always_comb begin
    bitmap_en = 1'b0;
    bitmap_we = 1'b0;
    bitmap_addr = group_word(accept_group);
    bitmap_wr_data = '0;
    if (sweeping_q) begin
      bitmap_en   = 1'b1;
      bitmap_we   = 1'b1;
      bitmap_addr = sweep_index_q;
    end else if (remap_write_q) begin
      bitmap_en = 1'b1;
      bitmap_we = 1'b1;
      bitmap_addr = group_word(remap_group);
      bitmap_wr_data = bitmap_rd_data;
      bitmap_wr_data[group_bit(remap_group)+32'(remap.plane)] = 1'b1;
    end else if (remap_valid) begin
      bitmap_en   = 1'b1;
      bitmap_addr = group_word(remap_group);
    end else if (accept) begin
      bitmap_en = 1'b1;
    end
  end

  mm_ram_1p #(
      .DEPTH(WORDS),
      .WIDTH(WORD_W)
  ) u_bitmap_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .en     (bitmap_en),
      .we     (bitmap_we),
      .addr   (bitmap_addr),
      .wr_data(bitmap_wr_data),
      .rd_data(bitmap_rd_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= accept;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      request_s1 <= sched_blk_pblock_req;
    end
  end

  // STAGE 1
  logic [PLANES-1:0] bits_s1;
  logic [PLANES-1:0] lookup_bits_s1;
  logic fast_s1;
  logic remapped_s1;
  pblock_t [3:0] block_s1;

  assign bits_s1 = bitmap_rd_data[group_bit(request_group(request_s1.sb, request_s1.die))+:PLANES];
  // Only the planes that the operation addresses decide, so a read of a good plane next to a
  // remapped one stays on the fast path. Its other planes are answered with their own blocks.
  assign lookup_bits_s1 = request_s1.from_table ? '1 : bits_s1;
  assign fast_s1 = valid_s1 && (lookup_bits_s1 & request_s1.planes[PLANES-1:0]) == '0;
  assign remapped_s1 = valid_s1 && (lookup_bits_s1 & request_s1.planes[PLANES-1:0]) != '0;

  always_comb begin
    for (int p = 0; p < 4; p++) begin
      block_s1[p] = (p < PLANES) ? pblock_t'(request_s1.sb) : '0;
    end
  end

  // BLOCK-TABLE READS
  dram_a_t fetch_request;
  logic [$clog2(CONTEXTS+1)-1:0] fetch_count;
  group_t group_s1;

  assign group_s1 = request_group(request_s1.sb, request_s1.die);
  assign fetch_request.id = MM_DRAM_LID_W'(ID_BASE) + MM_DRAM_LID_W'(ctx_free_index);
  assign fetch_request.addr = blk_base + (((MM_DRAM_ADDR_W'(group_s1) << (PLANE_W + ENTRY_BYTES_W))
      >> LINE_BYTES_W) << LINE_BYTES_W);
  assign fetch_request.len = '0;

  mm_fifo #(
      .WIDTH($bits(dram_a_t)),
      .DEPTH(CONTEXTS)
  ) u_fetch_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (remapped_s1),
      .in_ready   (fetch_ready),
      .in_data    (fetch_request),
      .out_valid  (ar_valid),
      .out_ready  (ar_ready),
      .out_data   (ar),
      .count      (fetch_count),
      .almost_full(fetch_almost_full)
  );

  // The spare takes over from the switch page on, and a block without a spare keeps its own block
  logic r_here;
  logic [CONTEXT_W-1:0] r_context;
  pblock_t [3:0] r_block;
  int unsigned r_first_entry;

  assign r_here = r_valid && r.id >= MM_DRAM_LID_W'(ID_BASE);
  assign r_context = CONTEXT_W'(r.id - MM_DRAM_LID_W'(ID_BASE));

  sb_t   r_sb;
  page_t r_page;

  assign r_sb = ctx_request_q[r_context].sb;
  assign r_page = ctx_request_q[r_context].page;
  assign r_first_entry = (32'(request_group(r_sb, ctx_request_q[r_context].die)) * PLANES) & 3;

  always_comb begin
    for (int p = 0; p < 4; p++) begin
      pblock_t physical;
      pblock_t spare;
      page_t   switch_page;
      physical = r.data[((r_first_entry+p)&3)*64+:MM_PBLOCK_W];
      spare = r.data[((r_first_entry+p)&3)*64+MM_PBLOCK_W+:MM_PBLOCK_W];
      switch_page = r.data[((r_first_entry+p)&3)*64+2*MM_PBLOCK_W+:MM_PAGE_W];
      if (p >= PLANES) begin
        r_block[p] = '0;
      end else if (!ctx_bits_q[r_context][p%PLANES]) begin
        r_block[p] = pblock_t'(r_sb);
      end else if (spare != NO_SPARE && r_page >= switch_page) begin
        r_block[p] = spare;
      end else begin
        r_block[p] = physical;
      end
    end
  end

  // OUTPUT
  logic dram_out;

  assign dram_out = ctx_done_valid && !fast_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CONTEXTS; c++) begin
        ctx_valid_q[c] <= 1'b0;
        ctx_done_q[c]  <= 1'b0;
      end
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (remapped_s1 && ctx_free_index == CONTEXT_W'(c)) begin
          ctx_valid_q[c] <= 1'b1;
          ctx_done_q[c]  <= 1'b0;
        end else if (r_here && r_context == CONTEXT_W'(c)) begin
          ctx_done_q[c] <= 1'b1;
        end else if (dram_out && ctx_done_index == CONTEXT_W'(c)) begin
          ctx_valid_q[c] <= 1'b0;
          ctx_done_q[c]  <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CONTEXTS; c++) begin
      if (remapped_s1 && ctx_free_index == CONTEXT_W'(c)) begin
        ctx_request_q[c] <= request_s1;
        ctx_bits_q[c] <= lookup_bits_s1;
      end
      if (r_here && r_context == CONTEXT_W'(c)) begin
        ctx_block_q[c] <= r_block;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blk_sched_pblock_rsp_valid <= 1'b0;
    end else begin
      blk_sched_pblock_rsp_valid <= fast_s1 || dram_out;
    end
  end

  always_ff @(posedge clk) begin
    if (fast_s1) begin
      blk_sched_pblock_rsp.tag   <= request_s1.tag;
      blk_sched_pblock_rsp.block <= block_s1;
    end else if (dram_out) begin
      blk_sched_pblock_rsp.tag   <= ctx_request_q[ctx_done_index].tag;
      blk_sched_pblock_rsp.block <= ctx_block_q[ctx_done_index];
    end
  end

  // STATUS
  always_comb begin
    quiet = !valid_s1 && fetch_count == '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      quiet = quiet && !ctx_valid_q[c];
    end
  end

endmodule
