// Formal harness of the map-cache tag rows of mm_xlt at two sets and eight map pages.
module mm_xlt_tags_formal
  import mm_pkg::*;
#(
    localparam int unsigned CACHE_SLOTS = 2 * MM_CACHE_WAYS,
    localparam int unsigned PAGE_W = 3,
    localparam int unsigned LOGICAL_PAGES = (2 ** PAGE_W) * MM_ENTRIES_PER_MAP_PAGE
) (
    input logic clk,

    // FREE INPUTS
    input logic     [        2:0] req_valid_in,
    input xlt_op_e                req_op_in        [3],
    input logic     [ PAGE_W-1:0] req_page_in      [3],
    input logic                   mshr_op_valid_in,
    input mshr_op_e               mshr_op_kind_in,
    input logic     [        4:0] mshr_op_slot_in,
    input logic                   mshr_op_unc_in,
    input xlt_op_e                mshr_op_req_op_in,
    input logic     [ PAGE_W-1:0] mshr_op_page_in,
    input logic     [MM_MISS_W:0] free_count_in,
    input miss_id_t               free_id_in,
    input logic                   mshr_init_done_in,
    input logic                   sweep_only_in,
    input logic     [        4:0] cache_ways_in,
    input logic     [        4:0] cache_set_bits_in,
    input logic     [        4:0] dirty_ways_in,
    input logic                   delta_afull_in
);

  localparam int unsigned SETS = CACHE_SLOTS / MM_CACHE_WAYS;
  localparam int unsigned SET_W = 1;
  localparam int unsigned WAY_W = MM_CWAY_W;
  localparam int unsigned SLOTS = CACHE_SLOTS;

  // RESET
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // REQUESTS AND CONFIGURATION
  function automatic lpn_t page_lpn(logic [PAGE_W-1:0] page);
    return MM_LPN_W'(page) << MM_MAP_INDEX_W;
  endfunction

  xlt_req_t req           [3];
  cfg_t     cfg;
  mshr_op_t mshr_op;
  logic     mshr_op_valid;

  always_comb begin
    for (int requester = 0; requester < 3; requester++) begin
      req[requester]     = '0;
      req[requester].op  = req_op_in[requester];
      req[requester].src = requester_e'(requester);
      req[requester].lpn = page_lpn(req_page_in[requester]);
    end
    cfg                = '0;
    cfg.cache_ways     = cache_ways_in;
    cfg.cache_set_bits = cache_set_bits_in;
    cfg.dirty_ways     = dirty_ways_in;
    mshr_op            = '0;
    mshr_op.kind       = mshr_op_kind_in;
    mshr_op.cslot      = MM_CSLOT_W'(mshr_op_slot_in);
    mshr_op.unc        = mshr_op_unc_in;
    mshr_op.req.op     = mshr_op_req_op_in;
    mshr_op.req.lpn    = page_lpn(mshr_op_page_in);
  end

  // DUT
  logic         cmd_ready;
  logic         alloc_ready;
  logic         gc_ready;
  logic         mshr_op_ready;
  logic         free_pop;
  logic         miss_valid;
  xlt_miss_t    miss;
  logic         wb_valid;
  map_wb_t      wb;
  logic         init_done;

  logic         unused_cmd_rsp_valid;
  xlt_rsp_t     unused_cmd_rsp;
  logic         unused_alloc_rsp_valid;
  xlt_rsp_t     unused_alloc_rsp;
  logic         unused_gc_rsp_valid;
  xlt_rsp_t     unused_gc_rsp;
  logic         unused_release_ready;
  logic         unused_cmd_release_valid;
  wb_slot_t     unused_cmd_release_slot;
  logic         unused_delta_valid;
  blk_delta_t   unused_delta;
  epoch_event_t unused_epoch_inc;
  logic         unused_ar_valid;
  dram_a_t      unused_ar;
  logic         unused_aw_valid;
  dram_a_t      unused_aw;
  logic         unused_w_valid;
  dram_w_t      unused_w;
  logic         unused_unpark_valid;
  cslot_t       unused_unpark;
  logic         unused_fill_ack;
  logic         unused_sweep_valid;
  map_sweep_t   unused_sweep;
  fence_t       unused_ring_head;
  fence_t       unused_ring_tail;
  stat_t        unused_stat;
  version_t     unused_version;

  mm_xlt #(
      .CACHE_SLOTS  (CACHE_SLOTS),
      .LOGICAL_PAGES(LOGICAL_PAGES)
  ) u_xlt (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cfg                    (cfg),
      .cmd_xlt_req_valid      (req_valid_in[0]),
      .cmd_xlt_req_ready      (cmd_ready),
      .cmd_xlt_req            (req[0]),
      .alloc_xlt_req_valid    (req_valid_in[1]),
      .alloc_xlt_req_ready    (alloc_ready),
      .alloc_xlt_req          (req[1]),
      .gc_xlt_req_valid       (req_valid_in[2]),
      .gc_xlt_req_ready       (gc_ready),
      .gc_xlt_req             (req[2]),
      .xlt_cmd_rsp_valid      (unused_cmd_rsp_valid),
      .xlt_cmd_rsp            (unused_cmd_rsp),
      .xlt_alloc_rsp_valid    (unused_alloc_rsp_valid),
      .xlt_alloc_rsp          (unused_alloc_rsp),
      .xlt_gc_rsp_valid       (unused_gc_rsp_valid),
      .xlt_gc_rsp             (unused_gc_rsp),
      .cmd_xlt_wbdone_valid   (1'b0),
      .cmd_xlt_wbdone_slot    ('0),
      .alloc_xlt_release_valid(1'b0),
      .alloc_xlt_release_ready(unused_release_ready),
      .alloc_xlt_release      ('0),
      .xlt_cmd_release_valid  (unused_cmd_release_valid),
      .xlt_cmd_release_ready  (1'b1),
      .xlt_cmd_release_slot   (unused_cmd_release_slot),
      .xlt_blk_delta_valid    (unused_delta_valid),
      .xlt_blk_delta          (unused_delta),
      .blk_xlt_delta_afull    (delta_afull_in),
      .blk_epoch              ('0),
      .xlt_blk_epoch_inc      (unused_epoch_inc),
      .xlt_dram_ar_valid      (unused_ar_valid),
      .xlt_dram_ar_ready      (1'b1),
      .xlt_dram_ar            (unused_ar),
      .dram_xlt_r_valid       (1'b0),
      .dram_xlt_r             ('0),
      .xlt_dram_aw_valid      (unused_aw_valid),
      .xlt_dram_aw_ready      (1'b1),
      .xlt_dram_aw            (unused_aw),
      .xlt_dram_w_valid       (unused_w_valid),
      .xlt_dram_w_ready       (1'b1),
      .xlt_dram_w             (unused_w),
      .dram_xlt_b_valid       (1'b0),
      .dram_xlt_b             ('0),
      .mshr_xlt_op_valid      (mshr_op_valid),
      .mshr_xlt_op_ready      (mshr_op_ready),
      .mshr_xlt_op            (mshr_op),
      .mshr_xlt_free_count    (free_count_in),
      .mshr_xlt_free_id       (free_id_in),
      .mshr_xlt_init_done     (mshr_init_done_in),
      .mshr_xlt_sweep_only    (sweep_only_in),
      .xlt_mshr_free_pop      (free_pop),
      .xlt_mshr_miss_valid    (miss_valid),
      .xlt_mshr_miss          (miss),
      .xlt_mshr_wb_valid      (wb_valid),
      .xlt_mshr_wb            (wb),
      .xlt_mshr_unpark_valid  (unused_unpark_valid),
      .xlt_mshr_unpark        (unused_unpark),
      .xlt_mshr_fill_ack      (unused_fill_ack),
      .xlt_mshr_sweep_valid   (unused_sweep_valid),
      .xlt_mshr_sweep         (unused_sweep),
      .xlt_mshr_ring_head     (unused_ring_head),
      .xlt_mshr_ring_tail     (unused_ring_tail),
      .xlt_csr_stat           (unused_stat),
      .xlt_csr_init_done      (init_done),
      .csr_xlt_format         (1'b0),
      .xlt_csr_clearing       (),
      .xlt_ckpt_version       (unused_version),
      .rebuild_xlt_version_set(1'b0),
      .rebuild_xlt_version    ('0),
      .rebuild_xlt_wb_versions(1'b0)
  );

  // MISS HANDLER MODEL
  // A fill done names a way whose take was reported and not yet filled, and a write-back done a
  // way whose write-back start was reported and not yet done. Unpins, visits and replays are free.
  logic [      SLOTS-1:0] fill_pending_q;
  logic [      SLOTS-1:0] wb_pending_q;
  logic [SET_W+WAY_W-1:0] op_slot;
  logic [SET_W+WAY_W-1:0] miss_slot;
  logic [SET_W+WAY_W-1:0] wb_slot;
  logic                   mshr_op_fire;

  assign op_slot   = mshr_op_slot_in;
  assign miss_slot = miss.cslot[SET_W+WAY_W-1:0];
  assign wb_slot   = wb.cslot[SET_W+WAY_W-1:0];

  always_comb begin
    mshr_op_valid = mshr_op_valid_in;
    if (mshr_op_kind_in == MSHR_OP_FILL_DONE && !fill_pending_q[op_slot]) begin
      mshr_op_valid = 1'b0;
    end
    if (mshr_op_kind_in == MSHR_OP_WB_DONE && !wb_pending_q[op_slot]) begin
      mshr_op_valid = 1'b0;
    end
    if (mshr_op_kind_in > MSHR_OP_SWEEP) begin
      mshr_op_valid = 1'b0;
    end
  end

  assign mshr_op_fire = mshr_op_valid && mshr_op_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_pending_q <= '0;
      wb_pending_q   <= '0;
    end else begin
      if (mshr_op_fire && mshr_op_kind_in == MSHR_OP_FILL_DONE) begin
        fill_pending_q[op_slot] <= 1'b0;
      end
      if (mshr_op_fire && mshr_op_kind_in == MSHR_OP_WB_DONE) begin
        wb_pending_q[op_slot] <= 1'b0;
      end
      if (miss_valid && miss.kind == MISS_TAKE) begin
        fill_pending_q[miss_slot] <= 1'b1;
      end
      if (wb_valid) begin
        wb_pending_q[wb_slot] <= 1'b1;
      end
    end
  end

  // TAG STATE OF THE DUT
  tag_row_t             memory                                                  [SETS];
  tag_row_t             row;
  tag_row_t             s3_row;
  tag_row_t             write_data;
  logic                 write_enable;
  logic     [SET_W-1:0] write_set;
  logic     [SET_W-1:0] write_offset;
  logic     [SET_W-1:0] read_offset;
  logic     [SET_W-1:0] sweep_set;
  logic                 swept;
  logic                 s1_valid;
  logic                 s2_valid;
  logic                 s3_valid;
  logic     [SET_W-1:0] s1_set;
  logic     [SET_W-1:0] s2_set;
  logic     [SET_W-1:0] s3_set;
  tag_row_t             current_row;  // row of s2 once this cycle's write is in

  assign memory[0]    = u_xlt.u_tag_ram.g_bank[0].u_ram.g_array.memory_q[0];
  assign memory[1]    = u_xlt.u_tag_ram.g_bank[0].u_ram.g_array.memory_q[1];
  assign write_offset = u_xlt.u_tag_ram.g_bank[0].wr_offset_q;
  assign read_offset  = u_xlt.u_tag_ram.g_bank[0].rd_offset_q;
  assign row          = u_xlt.row;
  assign s3_row       = u_xlt.s3_row_q;
  assign write_data   = u_xlt.tag_wr_data;
  assign write_enable = u_xlt.tag_wr_en;
  assign sweep_set    = u_xlt.sweep_set_q;
  assign swept        = u_xlt.init_done_q;
  assign s1_valid     = u_xlt.s1_valid_q;
  assign s2_valid     = u_xlt.s2_valid_q;
  assign s3_valid     = u_xlt.s3_valid_q;
  assign s1_set       = u_xlt.s1_q.set;
  assign s2_set       = u_xlt.s2_q.set;
  assign s3_set       = u_xlt.s3_q.set;
  assign write_set    = swept ? s3_set : sweep_set;

  // Ops and reports in flight that name a way
  logic                        s4_valid;
  logic                        s4_take;
  logic                        s4_wb_start;
  logic      [SET_W+WAY_W-1:0] s4_take_slot;
  logic      [SET_W+WAY_W-1:0] s4_wb_slot;
  xlt_kind_e                   stage_kind   [3];
  logic      [SET_W+WAY_W-1:0] stage_slot   [3];
  logic      [            2:0] stage_valid;

  assign s4_valid = u_xlt.s4_valid_q;
  assign s4_take      = s4_valid && u_xlt.s4_q.kind == XLT_REQUEST &&
      u_xlt.s4_decision_q.outcome == XLT_TAKE;
  assign s4_wb_start = s4_valid && u_xlt.s4_decision_q.wb_start;
  assign s4_take_slot = u_xlt.s4_cslot_q[SET_W+WAY_W-1:0];
  assign s4_wb_slot = {u_xlt.s4_q.set, u_xlt.s4_decision_q.wb_way};
  assign stage_valid = {s3_valid, s2_valid, s1_valid};
  assign stage_kind[0] = u_xlt.s1_q.kind;
  assign stage_kind[1] = u_xlt.s2_q.kind;
  assign stage_kind[2] = u_xlt.s3_q.kind;
  assign stage_slot[0] = {u_xlt.s1_q.set, u_xlt.s1_q.way};
  assign stage_slot[1] = {u_xlt.s2_q.set, u_xlt.s2_q.way};
  assign stage_slot[2] = {u_xlt.s3_q.set, u_xlt.s3_q.way};
  assign current_row = (write_enable && write_set == s2_set) ? write_data : memory[s2_set];

  function automatic logic row_unique(tag_row_t tags);
    for (int first = 0; first < MM_CACHE_WAYS; first++) begin
      for (int second = first + 1; second < MM_CACHE_WAYS; second++) begin
        if (tags[first].state != TAG_INVALID && tags[second].state != TAG_INVALID &&
            tags[first].mpn == tags[second].mpn) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  function automatic logic evictable(tag_way_t way);
    return way.state == TAG_INVALID || (way.state == TAG_RESIDENT && !way.dirty && way.pin == '0);
  endfunction

  function automatic tag_state_e slot_state(logic [SET_W+WAY_W-1:0] slot);
    return memory[slot[WAY_W+:SET_W]][slot[WAY_W-1:0]].state;
  endfunction

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      // No two valid ways of a set hold one map page
      for (int set = 0; set < SETS; set++) begin
        if (swept || SET_W'(set) < sweep_set) begin
          assert (row_unique(memory[set]));
        end
      end

      // A way takes a new page only as a take of an invalid or clean, unpinned RESIDENT way,
      // never while a fill or write-back of it is pending, and a valid way never turns invalid
      if (swept && write_enable) begin
        for (int way = 0; way < MM_CACHE_WAYS; way++) begin
          if (write_data[way].state != TAG_INVALID &&
              (memory[write_set][way].state == TAG_INVALID ||
               memory[write_set][way].mpn != write_data[way].mpn)) begin
            assert (write_data[way].state == TAG_LOADING);
            assert (evictable(memory[write_set][way]));
            assert (!fill_pending_q[{write_set, WAY_W'(way)}]);
            assert (!wb_pending_q[{write_set, WAY_W'(way)}]);
          end
          if (memory[write_set][way].state != TAG_INVALID) begin
            assert (write_data[way].state != TAG_INVALID);
          end
        end
      end

      // HELPERS FOR INDUCTION
      // The compare sees the row as it stands once the write of this cycle is in, and stage 3
      // holds the row that it now writes over.
      if (swept && s2_valid) begin
        assert (row == current_row);
      end
      if (swept && s3_valid) begin
        assert (s3_row == memory[s3_set]);
      end
      if (write_enable) begin
        assert (write_offset == write_set);
      end
      if (s1_valid) begin
        assert (read_offset == s1_set);
      end
      if (!swept) begin
        assert (!s1_valid && !s2_valid && !s3_valid);
        for (int set = 0; set < SETS; set++) begin
          if (SET_W'(set) < sweep_set) begin
            assert (memory[set] == '0);
          end
        end
      end
      // A take or write-back start is in the tag RAM before mm_mshr hears of it, and a done op
      // finds its way still LOADING or WRITING
      if (swept && s4_take) begin
        assert (slot_state(s4_take_slot) == TAG_LOADING && !fill_pending_q[s4_take_slot]);
      end
      if (swept && miss_valid && miss.kind == MISS_TAKE) begin
        assert (slot_state(miss_slot) == TAG_LOADING && !fill_pending_q[miss_slot]);
      end
      if (swept && s4_wb_start) begin
        assert (slot_state(s4_wb_slot) == TAG_WRITING && !wb_pending_q[s4_wb_slot]);
      end
      if (swept && wb_valid) begin
        assert (slot_state(wb_slot) == TAG_WRITING && !wb_pending_q[wb_slot]);
      end
      if (s4_valid) begin
        assert (u_xlt.s4_q.kind <= XLT_SWEEP);
      end
      for (int stage = 0; stage < 3; stage++) begin
        if (stage_valid[stage]) begin
          assert (stage_kind[stage] <= XLT_SWEEP);
        end
        if (stage_valid[stage] && stage_kind[stage] == XLT_FILL_DONE) begin
          assert (slot_state(stage_slot[stage]) == TAG_LOADING);
          assert (!fill_pending_q[stage_slot[stage]]);
        end
        if (stage_valid[stage] && stage_kind[stage] == XLT_WB_DONE) begin
          assert (slot_state(stage_slot[stage]) == TAG_WRITING);
          assert (!wb_pending_q[stage_slot[stage]]);
        end
      end
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (fill_pending_q[slot]) begin
          assert (memory[slot/MM_CACHE_WAYS][slot%MM_CACHE_WAYS].state == TAG_LOADING);
          assert (!wb_pending_q[slot]);
        end
        if (wb_pending_q[slot]) begin
          assert (memory[slot/MM_CACHE_WAYS][slot%MM_CACHE_WAYS].state == TAG_WRITING);
        end
      end
    end
  end

endmodule
