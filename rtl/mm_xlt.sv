// Map-cache translation pipeline: tag lookup, entry reads and the update engine.
module mm_xlt
  import mm_pkg::*;
#(
    parameter int unsigned CACHE_SLOTS = MM_CACHE_SLOTS,
    parameter int unsigned LOGICAL_PAGES = MM_LOGICAL_PAGES,
    localparam int unsigned SETS = CACHE_SLOTS / MM_CACHE_WAYS,
    localparam int unsigned SET_W = mm_log2(SETS),
    localparam int unsigned MAP_PAGES = (LOGICAL_PAGES + MM_ENTRIES_PER_MAP_PAGE - 1) /
        MM_ENTRIES_PER_MAP_PAGE,
    localparam int unsigned MPN_USED_W = (MAP_PAGES > 1) ? mm_log2(MAP_PAGES) : 1
) (
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,

    // REQUESTERS
    input  logic     cmd_xlt_req_valid,
    output logic     cmd_xlt_req_ready,
    input  xlt_req_t cmd_xlt_req,
    input  logic     alloc_xlt_req_valid,
    output logic     alloc_xlt_req_ready,
    input  xlt_req_t alloc_xlt_req,
    input  logic     gc_xlt_req_valid,
    output logic     gc_xlt_req_ready,
    input  xlt_req_t gc_xlt_req,
    output logic     xlt_cmd_rsp_valid,
    output xlt_rsp_t xlt_cmd_rsp,
    output logic     xlt_alloc_rsp_valid,
    output xlt_rsp_t xlt_alloc_rsp,
    output logic     xlt_gc_rsp_valid,
    output xlt_rsp_t xlt_gc_rsp,

    // WRITE-BUFFER RECORDS AND RELEASES
    input  logic        cmd_xlt_wbdone_valid,
    input  wb_slot_t    cmd_xlt_wbdone_slot,
    input  logic        alloc_xlt_release_valid,
    output logic        alloc_xlt_release_ready,
    input  wb_release_t alloc_xlt_release,
    output logic        xlt_cmd_release_valid,
    input  logic        xlt_cmd_release_ready,
    output wb_slot_t    xlt_cmd_release_slot,

    // VALID-COUNT DELTAS
    output logic       xlt_blk_delta_valid,
    output blk_delta_t xlt_blk_delta,
    input  logic       blk_xlt_delta_afull,

    // LOCATION EPOCHS
    input  epoch_t       blk_epoch,
    output epoch_event_t xlt_blk_epoch_inc,

    // DRAM CLIENT
    output logic    xlt_dram_ar_valid,
    input  logic    xlt_dram_ar_ready,
    output dram_a_t xlt_dram_ar,
    input  logic    dram_xlt_r_valid,
    input  dram_r_t dram_xlt_r,
    output logic    xlt_dram_aw_valid,
    input  logic    xlt_dram_aw_ready,
    output dram_a_t xlt_dram_aw,
    output logic    xlt_dram_w_valid,
    input  logic    xlt_dram_w_ready,
    output dram_w_t xlt_dram_w,
    input  logic    dram_xlt_b_valid,
    input  dram_b_t dram_xlt_b,

    // MAP CACHE INTERNAL PORTS
    input  logic                     mshr_xlt_op_valid,
    output logic                     mshr_xlt_op_ready,
    input  mshr_op_t                 mshr_xlt_op,
    input  logic       [MM_MISS_W:0] mshr_xlt_free_count,
    input  miss_id_t                 mshr_xlt_free_id,
    input  logic                     mshr_xlt_init_done,
    input  logic                     mshr_xlt_sweep_only,
    output logic                     xlt_mshr_free_pop,
    output logic                     xlt_mshr_miss_valid,
    output xlt_miss_t                xlt_mshr_miss,
    output logic                     xlt_mshr_wb_valid,
    output map_wb_t                  xlt_mshr_wb,
    output logic                     xlt_mshr_unpark_valid,
    output cslot_t                   xlt_mshr_unpark,
    output logic                     xlt_mshr_fill_ack,
    output logic                     xlt_mshr_sweep_valid,
    output map_sweep_t               xlt_mshr_sweep,
    output fence_t                   xlt_mshr_ring_head,
    output fence_t                   xlt_mshr_ring_tail,

    output stat_t    xlt_csr_stat,
    output logic     xlt_csr_init_done,
    input  logic     csr_xlt_format,
    output logic     xlt_csr_clearing,         // tag sweep of a format
    output version_t xlt_ckpt_version,         // for the checkpoint start record
    input  logic     rebuild_xlt_version_set,
    input  version_t rebuild_xlt_version,
    input  logic     rebuild_xlt_wb_versions   // each write-back takes a version
);

  localparam int unsigned WAY_W = MM_CWAY_W;
  localparam int unsigned REQUESTERS = 3;
  localparam int unsigned AR_DEPTH = 16;
  localparam int unsigned RSP_DEPTH = 8;
  localparam int unsigned RING = 128;
  localparam int unsigned KEY_W = MM_CSLOT_W + MM_MAP_INDEX_W;
  localparam int unsigned WB_COUNT_W = $clog2(MM_WB_CREDITS + 1);

  // Fields common to every stage
  typedef struct packed {
    xlt_kind_e kind;
    logic replay;
    xlt_req_t req;
    logic [SET_W-1:0] set;
    logic [WAY_W-1:0] way;
    logic unc;
    logic [MM_XLT_UPDATE_W-1:0] slot;
  } stage_t;

  // SIGNALS
  logic                                      init_done_q;
  logic                                      swept_q;
  logic            [              SET_W-1:0] sweep_set_q;
  logic                                      sweep_last;

  logic            [         REQUESTERS-1:0] req_valid;
  xlt_req_t                                  req_payload       [REQUESTERS];
  logic            [         REQUESTERS-1:0] req_ok;
  logic            [         REQUESTERS-1:0] arb_request;
  logic                                      arb_valid;
  logic            [         REQUESTERS-1:0] arb_grant;
  logic            [                    1:0] arb_index;
  logic            [                    2:0] in_pipe;
  logic            [                    2:0] updates_in_pipe;
  logic                                      space_ok;
  logic                                      update_ok;
  logic                                      id_ok;
  logic                                      mshr_op_ok;
  logic                                      req_ok_mshr;
  logic                                      pick_unpin;
  logic                                      pick_mshr;
  logic                                      pick_request;
  stage_t                                    s0;

  logic                                      s1_valid_q;
  stage_t                                    s1_q;
  logic                                      s2_valid_q;
  stage_t                                    s2_q;
  logic                                      s3_valid_q;
  stage_t                                    s3_q;
  xlt_decision_t                             s3_decision_q;
  xlt_decision_t                             s3_decision;
  tag_row_t                                  s3_row_q;
  logic                                      s4_valid_q;
  stage_t                                    s4_q;
  xlt_decision_t                             s4_decision_q;
  cslot_t                                    s4_cslot_q;
  logic            [     MM_DRAM_ADDR_W-1:0] s4_addr_q;
  logic                                      s4_wrote_q;
  tag_row_t                                  s4_wdata_q;
  logic            [      MM_CACHE_WAYS-1:0] s4_dirty_q;
  logic            [      MM_CACHE_WAYS-1:0] s4_writing_q;

  // tag RAM
  logic                                      tag_wr_en;
  logic            [              SET_W-1:0] tag_rd_addr_early;
  logic            [              SET_W-1:0] tag_wr_addr_early;
  tag_row_t                                  tag_wr_data;
  tag_row_t                                  tag_rd_data;
  tag_row_t                                  s3_wdata;

  // compare
  tag_row_t                                  row;
  xlt_decision_t                             decision;
  logic                                      wb_credit_ok;
  logic                                      miss_id_ok;
  logic            [         WB_COUNT_W-1:0] wb_outstanding_q;

  // last stage
  logic                                      s4_request;
  logic                                      s4_hit;
  logic                                      s4_lookup;
  logic                                      s4_update;
  logic                                      s4_bypass;
  logic                                      ring_alloc;
  xlt_ring_entry_t                           ring_entry;
  logic            [              KEY_W-1:0] s4_key;
  logic            [    MM_XLT_UPDATE_W-1:0] update_alloc_slot;
  logic                                      update_alloc_read;
  logic            [      MM_XLT_UPDATE_W:0] update_free_count;
  logic                                      probe_hit;
  entry_t                                    probe_entry;
  xlt_rsp_t                                  retire_rsp;
  logic                                      unpin_valid;
  logic            [    MM_XLT_UPDATE_W-1:0] unpin_slot;
  cslot_t                                    unpin_cslot;

  // ring
  fence_t                                    ring_head;
  fence_t                                    ring_tail;
  logic            [                    7:0] ring_count;
  logic            [                    7:0] read_count;
  logic            [ $clog2(AR_DEPTH+1)-1:0] ar_count;
  logic                                      ring_rsp_valid;
  xlt_rsp_t                                  ring_rsp;
  logic                                      ring_update_valid;
  logic            [    MM_XLT_UPDATE_W-1:0] ring_update_slot;
  entry_t                                    ring_update_entry;

  // responses
  logic                                      rspq_push;
  xlt_rsp_t                                  rspq_in;
  logic                                      rspq_valid;
  xlt_rsp_t                                  rspq_out;
  logic                                      rspq_pop;
  logic            [$clog2(RSP_DEPTH+1)-1:0] rspq_count;
  logic                                      unused_rspq_ready;
  logic                                      unused_rspq_full;
  logic                                      unused_fields;
  logic                                      release_ready;
  logic            [         REQUESTERS-1:0] port_valid;
  xlt_rsp_t                                  port_rsp          [REQUESTERS];

  // CACHE LIMIT
  // The test limits of CACHE_LIMIT are registered, so a write takes effect a cycle later
  logic            [              SET_W-1:0] set_mask_q;
  logic            [      MM_CACHE_WAYS-1:0] way_mask_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_mask_q <= '1;
      way_mask_q <= '1;
    end else begin
      for (int bit_index = 0; bit_index < SET_W; bit_index++) begin
        set_mask_q[bit_index] <= 32'(cfg.cache_set_bits) > bit_index;
      end
      for (int way = 0; way < MM_CACHE_WAYS; way++) begin
        way_mask_q[way] <= cfg.cache_ways == '0 || 32'(cfg.cache_ways) > way;
      end
    end
  end

  function automatic logic [SET_W-1:0] set_hash(mpn_t mpn);
    logic [SET_W-1:0] hash = '0;
    for (int base = 0; base < MPN_USED_W; base += SET_W) begin
      hash = hash ^ SET_W'(mpn >> base);
    end
    return hash;
  endfunction

  function automatic logic is_update(xlt_op_e op);
    return op != XOP_LOOKUP;
  endfunction

  // TAG SWEEP
  // A format runs the sweep of reset again, so that no page of the old map stays resident. The
  // block is quiet by then, so the pipeline holds nothing that the sweep could overwrite.
  assign sweep_last = sweep_set_q == SET_W'(SETS - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
      sweep_set_q <= '0;
    end else if (csr_xlt_format) begin
      init_done_q <= 1'b0;
      sweep_set_q <= '0;
    end else if (!init_done_q) begin
      sweep_set_q <= sweep_set_q + SET_W'(1);
      if (sweep_last) begin
        init_done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swept_q <= 1'b0;
    end else if (init_done_q) begin
      swept_q <= 1'b1;
    end
  end

  assign xlt_csr_init_done = init_done_q || swept_q;
  assign xlt_csr_clearing = !init_done_q;

  // ADMISSION
  assign req_valid = {gc_xlt_req_valid, alloc_xlt_req_valid, cmd_xlt_req_valid};
  assign req_payload[0] = cmd_xlt_req;
  assign req_payload[1] = alloc_xlt_req;
  assign req_payload[2] = gc_xlt_req;

  always_comb begin
    in_pipe = 3'(s1_valid_q) + 3'(s2_valid_q) + 3'(s3_valid_q) + 3'(s4_valid_q);
    updates_in_pipe = 3'(s1_valid_q && s1_q.kind == XLT_REQUEST && is_update(s1_q.req.op)) +
        3'(s2_valid_q && s2_q.kind == XLT_REQUEST && is_update(s2_q.req.op)) +
        3'(s3_valid_q && s3_q.kind == XLT_REQUEST && is_update(s3_q.req.op)) +
        3'(s4_valid_q && s4_q.kind == XLT_REQUEST && is_update(s4_q.req.op));
  end

  // Every op past admission may need one DRAM read, one ring entry, one read address and one
  // response, so admission keeps room for all of them and nothing downstream ever stalls. Only
  // reads still at DRAM count against the read budget, and returned entries waiting to retire in
  // order use the rest of the ring.
  assign space_ok = init_done_q && mshr_xlt_init_done &&
      (32'(read_count) + 32'(in_pipe) < MM_READS_XLT) && (32'(ring_count) + 32'(in_pipe) < RING) &&
      (32'(ar_count) + 32'(in_pipe) < AR_DEPTH) && (32'(rspq_count) + 32'(in_pipe) < RSP_DEPTH);
  assign update_ok = (32'(update_free_count) > 32'(updates_in_pipe)) && !blk_xlt_delta_afull;
  assign id_ok = 32'(mshr_xlt_free_count) > 32'(in_pipe);

  always_comb begin
    for (int requester = 0; requester < REQUESTERS; requester++) begin
      req_ok[requester] = !is_update(req_payload[requester].op) || update_ok;
    end
  end

  assign pick_unpin = unpin_valid && space_ok;
  assign mshr_op_ok = mshr_xlt_op.kind != MSHR_OP_REPLAY || req_ok_mshr;
  assign req_ok_mshr = !is_update(mshr_xlt_op.req.op) || update_ok;
  assign pick_mshr = !pick_unpin && mshr_xlt_op_valid && space_ok && mshr_op_ok;

  // New requests also keep a miss id for every op ahead of them, so that a miss finds an id.
  // Replays and tag changes skip this check because the ids come back only after them.
  assign arb_request = req_valid & req_ok &
      {REQUESTERS{space_ok && id_ok && !pick_unpin && !pick_mshr}};

  mm_rr_arb #(
      .REQUESTERS(REQUESTERS)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (arb_request),
      .accept     (arb_valid),
      .grant_valid(arb_valid),
      .grant      (arb_grant),
      .grant_index(arb_index)
  );

  assign pick_request        = arb_valid;
  assign cmd_xlt_req_ready   = arb_grant[0];
  assign alloc_xlt_req_ready = arb_grant[1];
  assign gc_xlt_req_ready    = arb_grant[2];
  assign mshr_xlt_op_ready   = pick_mshr;

  // STAGE 0: SELECT AND HASH
  always_comb begin
    s0         = '0;
    s0.req     = req_payload[arb_index];
    s0.req.src = requester_e'(arb_index);
    s0.kind    = XLT_REQUEST;
    if (pick_unpin) begin
      s0.kind = XLT_UNPIN_UPDATE;
      s0.req  = '0;
      s0.slot = unpin_slot;
      s0.set  = unpin_cslot[WAY_W+:SET_W];
      s0.way  = unpin_cslot[WAY_W-1:0];
    end else if (pick_mshr) begin
      s0.req    = mshr_xlt_op.req;
      s0.unc    = mshr_xlt_op.unc;
      s0.set    = mshr_xlt_op.cslot[WAY_W+:SET_W];
      s0.way    = mshr_xlt_op.cslot[WAY_W-1:0];
      s0.replay = mshr_xlt_op.kind == MSHR_OP_REPLAY;
      unique case (mshr_xlt_op.kind)
        MSHR_OP_FILL_DONE: s0.kind = XLT_FILL_DONE;
        MSHR_OP_UNPIN:     s0.kind = XLT_UNPIN;
        MSHR_OP_WB_DONE:   s0.kind = XLT_WB_DONE;
        MSHR_OP_SWEEP:     s0.kind = XLT_SWEEP;
        default:           s0.kind = XLT_REQUEST;
      endcase
    end
    if (s0.kind == XLT_REQUEST) begin
      s0.set = set_hash(mm_lpn_mpn(s0.req.lpn)) & set_mask_q;
    end
  end

  // STAGE 1: TAG READ
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
      s4_wrote_q <= 1'b0;
    end else begin
      s1_valid_q <= pick_unpin || pick_mshr || pick_request;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q;
      s4_wrote_q <= s3_valid_q && s3_decision_q.modify;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_unpin || pick_mshr || pick_request) begin
      s1_q <= s0;
    end
    if (s1_valid_q) begin
      s2_q <= s1_q;
    end
    if (s2_valid_q) begin
      s3_q          <= s2_q;
      s3_decision_q <= decision;
      s3_row_q      <= row;
    end
    if (s3_valid_q) begin
      s4_q          <= s3_q;
      s4_decision_q <= s3_decision;
      for (int way = 0; way < MM_CACHE_WAYS; way++) begin
        s4_dirty_q[way]   <= s3_row_q[way].state != TAG_INVALID && s3_row_q[way].dirty;
        s4_writing_q[way] <= s3_row_q[way].state == TAG_WRITING;
      end
    end
    if (s3_valid_q && s3_decision_q.modify) begin
      s4_wdata_q <= s3_wdata;
    end
  end

  // At the full size one address drives 256 macro tiles, so the tag banks take each address a
  // cycle early and register their own copies
  assign tag_rd_addr_early = (pick_unpin || pick_mshr || pick_request) ? s0.set : s1_q.set;

  mm_xlt_tags #(
      .SETS (SETS),
      .WIDTH($bits(tag_row_t))
  ) u_tag_ram (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_en        (s1_valid_q),
      .rd_addr_early(tag_rd_addr_early),
      .rd_data      (tag_rd_data),
      .wr_en        (tag_wr_en),
      .wr_addr_early(tag_wr_addr_early),
      .wr_data      (tag_wr_data)
  );

  // STAGE 2: FORWARD AND COMPARE
  // The row read in stage 1 misses the write made in that same cycle and the one being made now,
  // so both are forwarded here.
  always_comb begin
    row = tag_rd_data;
    if (s4_wrote_q && s4_q.set == s2_q.set) begin
      row = s4_wdata_q;
    end
    if (s3_valid_q && s3_decision_q.modify && s3_q.set == s2_q.set) begin
      row = s3_wdata;
    end
  end

  assign wb_credit_ok = 32'(wb_outstanding_q) + 32'(s3_valid_q && s3_decision_q.wb_start) <
      MM_WB_CREDITS;
  assign miss_id_ok = 32'(mshr_xlt_free_count) >
      32'(s3_valid_q && s3_decision_q.modify && s3_decision_q.outcome == XLT_TAKE &&
          s3_q.kind == XLT_REQUEST);

  mm_xlt_compare u_compare (
      .clk         (clk),
      .rst_n       (rst_n),
      .kind        (s2_q.kind),
      .replay      (s2_q.replay),
      .op          (s2_q.req.op),
      .mpn         (mm_lpn_mpn(s2_q.req.lpn)),
      .op_way      (s2_q.way),
      .unc         (s2_q.unc),
      .row         (row),
      .dirty_ways  (cfg.dirty_ways),
      .way_mask    (way_mask_q),
      .wb_credit_ok(wb_credit_ok),
      .sweep_only  (mshr_xlt_sweep_only),
      .miss_id_ok  (miss_id_ok),
      .decision    (decision)
  );

  // Write-backs between their start and the return of the way to RESIDENT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_outstanding_q <= '0;
    end else begin
      wb_outstanding_q <= wb_outstanding_q + WB_COUNT_W'(s3_valid_q && s3_decision_q.wb_start) -
          WB_COUNT_W'(pick_mshr && mshr_xlt_op.kind == MSHR_OP_WB_DONE);
    end
  end

  // STAGE 3: TAG WRITE AND ADDRESS
  always_comb begin
    s3_wdata = s3_row_q;
    s3_wdata[s3_decision_q.modify_way] = s3_decision_q.modify_entry;
    if (s3_q.kind == XLT_REQUEST && s3_decision_q.outcome == XLT_TAKE) begin
      s3_wdata[s3_decision_q.modify_way].pin = MM_PIN_W'(mshr_xlt_free_id);
    end
  end

  assign xlt_mshr_free_pop = s3_valid_q && s3_q.kind == XLT_REQUEST &&
      s3_decision_q.outcome == XLT_TAKE;

  // A take carries the miss id popped here
  always_comb begin
    s3_decision = s3_decision_q;
    if (xlt_mshr_free_pop) begin
      s3_decision.miss = mshr_xlt_free_id;
    end
  end

  always_comb begin
    tag_wr_en   = s3_valid_q && s3_decision_q.modify;
    tag_wr_data = s3_wdata;
    if (!init_done_q) begin
      tag_wr_en   = 1'b1;
      tag_wr_data = '0;
    end
  end

  // The write address of the next cycle: the next sweep set, or the set that stage 3 will hold
  always_comb begin
    tag_wr_addr_early = s2_valid_q ? s2_q.set : s3_q.set;
    if (!init_done_q && !sweep_last) begin
      tag_wr_addr_early = sweep_set_q + SET_W'(1);
    end
    if (csr_xlt_format) begin
      tag_wr_addr_early = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid_q) begin
      s4_cslot_q <= MM_CSLOT_W'({s3_q.set, s3_decision_q.hit_way});
      if (s3_decision_q.outcome == XLT_TAKE) begin
        s4_cslot_q <= MM_CSLOT_W'({s3_q.set, s3_decision_q.modify_way});
      end
      s4_addr_q <= cfg.cache_base + MM_DRAM_ADDR_W'({
        s3_q.set, s3_decision_q.hit_way, s3_q.req.lpn[MM_MAP_INDEX_W-1:3], 5'd0
      });
    end
  end

  // STAGE 4: ENTRY READ, UPDATE, MISS
  assign s4_request = s4_valid_q && s4_q.kind == XLT_REQUEST;
  assign s4_hit     = s4_request && s4_decision_q.outcome == XLT_HIT;
  assign s4_lookup  = s4_hit && !is_update(s4_q.req.op);
  assign s4_update  = s4_hit && is_update(s4_q.req.op);
  assign s4_key     = {s4_cslot_q, s4_q.req.lpn[MM_MAP_INDEX_W-1:0]};
  assign s4_bypass  = s4_lookup && probe_hit;
  assign ring_alloc = (s4_lookup && !probe_hit) || (s4_update && update_alloc_read);

  always_comb begin
    ring_entry        = '0;
    ring_entry.update = s4_update;
    ring_entry.slot   = update_alloc_slot;
    ring_entry.src    = s4_q.req.src;
    ring_entry.ctx    = s4_q.req.ctx;
    ring_entry.lpn    = s4_q.req.lpn;
    ring_entry.epoch  = blk_epoch;
  end

  // LOCATION EPOCHS
  // A host lookup is counted when it takes its entry, from DRAM or from the update table. A miss
  // or park takes none and is counted on the replay that hits.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xlt_blk_epoch_inc <= '0;
    end else begin
      xlt_blk_epoch_inc.valid <= s4_lookup && s4_q.req.src == REQ_CMD;
      xlt_blk_epoch_inc.epoch <= blk_epoch;
    end
  end

  mm_xlt_ring #(
      .RING(RING)
  ) u_ring (
      .clk              (clk),
      .rst_n            (rst_n),
      .alloc_valid      (ring_alloc),
      .alloc_entry      (ring_entry),
      .alloc_addr       (s4_addr_q),
      .ring_head        (ring_head),
      .ring_tail        (ring_tail),
      .ring_count       (ring_count),
      .read_count       (read_count),
      .ar_count         (ar_count),
      .xlt_dram_ar_valid(xlt_dram_ar_valid),
      .xlt_dram_ar_ready(xlt_dram_ar_ready),
      .xlt_dram_ar      (xlt_dram_ar),
      .dram_xlt_r_valid (dram_xlt_r_valid),
      .dram_xlt_r       (dram_xlt_r),
      .ring_rsp_valid   (ring_rsp_valid),
      .ring_rsp         (ring_rsp),
      .ring_update_valid(ring_update_valid),
      .ring_update_slot (ring_update_slot),
      .ring_update_entry(ring_update_entry)
  );

  // Write-backs of a rebuild are not journaled, so each takes a version of its own. The next
  // rebuild then tells the copies of a page apart by stamp alone.
  logic     wb_version_take;
  version_t wb_version;

  assign wb_version_take = rebuild_xlt_wb_versions && s4_valid_q && s4_decision_q.wb_start;

  mm_xlt_update u_update (
      .clk                (clk),
      .rst_n              (rst_n),
      .alloc_valid        (s4_update),
      .alloc_req          (s4_q.req),
      .alloc_key          (s4_key),
      .alloc_addr         (s4_addr_q),
      .alloc_slot         (update_alloc_slot),
      .alloc_read         (update_alloc_read),
      .free_count         (update_free_count),
      .probe_key          (s4_key),
      .probe_hit          (probe_hit),
      .probe_entry        (probe_entry),
      .ring_update_valid  (ring_update_valid),
      .ring_update_slot   (ring_update_slot),
      .ring_update_entry  (ring_update_entry),
      .ring_tail          (ring_tail),
      .unpin_valid        (unpin_valid),
      .unpin_slot         (unpin_slot),
      .unpin_cslot        (unpin_cslot),
      .unpin_accept       (pick_unpin),
      .retire_valid       (s4_valid_q && s4_q.kind == XLT_UNPIN_UPDATE),
      .retire_slot        (s4_q.slot),
      .retire_rsp         (retire_rsp),
      .xlt_blk_delta_valid(xlt_blk_delta_valid),
      .xlt_blk_delta      (xlt_blk_delta),
      .blk_xlt_delta_afull(blk_xlt_delta_afull),
      .xlt_dram_aw_valid  (xlt_dram_aw_valid),
      .xlt_dram_aw_ready  (xlt_dram_aw_ready),
      .xlt_dram_aw        (xlt_dram_aw),
      .xlt_dram_w_valid   (xlt_dram_w_valid),
      .xlt_dram_w_ready   (xlt_dram_w_ready),
      .xlt_dram_w         (xlt_dram_w),
      .dram_xlt_b_valid   (dram_xlt_b_valid),
      .dram_xlt_b         (dram_xlt_b),
      .version_set        (rebuild_xlt_version_set),
      .version_next       (rebuild_xlt_version),
      .version_take       (wb_version_take),
      .version_taken      (wb_version),
      .version_counter    (xlt_ckpt_version)
  );

  // MESSAGES TO THE MISS HANDLER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xlt_mshr_miss_valid   <= 1'b0;
      xlt_mshr_wb_valid     <= 1'b0;
      xlt_mshr_unpark_valid <= 1'b0;
      xlt_mshr_fill_ack     <= 1'b0;
      xlt_mshr_sweep_valid  <= 1'b0;
    end else begin
      xlt_mshr_miss_valid   <= s4_request && s4_decision_q.outcome != XLT_HIT;
      xlt_mshr_wb_valid     <= s4_valid_q && s4_decision_q.wb_start;
      xlt_mshr_unpark_valid <= s4_valid_q && s4_decision_q.unpark;
      xlt_mshr_fill_ack     <= s4_valid_q && s4_q.kind == XLT_FILL_DONE;
      xlt_mshr_sweep_valid  <= s4_valid_q && (s4_q.kind == XLT_SWEEP || s4_q.kind == XLT_WB_DONE);
    end
  end

  always_ff @(posedge clk) begin
    if (s4_valid_q) begin
      xlt_mshr_miss.kind    <= s4_decision_q.outcome == XLT_TAKE ? MISS_TAKE :
          s4_decision_q.outcome == XLT_COALESCE ? MISS_COALESCE : MISS_PARK;
      xlt_mshr_miss.miss <= s4_decision_q.miss;
      xlt_mshr_miss.cslot <= s4_cslot_q;
      xlt_mshr_miss.mpn <= mm_lpn_mpn(s4_q.req.lpn);
      xlt_mshr_miss.take <= ring_tail;
      xlt_mshr_miss.any_set <= s4_decision_q.any_set;
      xlt_mshr_miss.req <= s4_q.req;
      xlt_mshr_wb.mpn <= s4_decision_q.wb_mpn;
      xlt_mshr_wb.cslot <= MM_CSLOT_W'({s4_q.set, s4_decision_q.wb_way});
      xlt_mshr_wb.stamp <= rebuild_xlt_wb_versions ? wb_version : xlt_ckpt_version;
      xlt_mshr_unpark <= MM_CSLOT_W'({s4_q.set, WAY_W'(0)});
      xlt_mshr_sweep.done <= s4_q.kind == XLT_WB_DONE;
      xlt_mshr_sweep.cslot <= MM_CSLOT_W'({s4_q.set, s4_q.way});
      xlt_mshr_sweep.dirty <= s4_dirty_q;
      xlt_mshr_sweep.writing <= s4_writing_q;
    end
  end

  assign xlt_mshr_ring_head = ring_head;
  assign xlt_mshr_ring_tail = ring_tail;

  // RESPONSES
  always_comb begin
    rspq_push = 1'b0;
    rspq_in   = retire_rsp;
    if (s4_valid_q && s4_q.kind == XLT_UNPIN_UPDATE) begin
      rspq_push = 1'b1;
    end else if (s4_bypass) begin
      rspq_push     = 1'b1;
      rspq_in       = '0;
      rspq_in.op    = XOP_LOOKUP;
      rspq_in.src   = s4_q.req.src;
      rspq_in.ctx   = s4_q.req.ctx;
      rspq_in.lpn   = s4_q.req.lpn;
      rspq_in.entry = probe_entry;
      rspq_in.epoch = blk_epoch;
      rspq_in.fence = ring_tail;
    end
  end

  mm_fifo #(
      .WIDTH($bits(xlt_rsp_t)),
      .DEPTH(RSP_DEPTH)
  ) u_rsp_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (rspq_push),
      .in_ready   (unused_rspq_ready),
      .in_data    (rspq_in),
      .out_valid  (rspq_valid),
      .out_ready  (rspq_pop),
      .out_data   (rspq_out),
      .count      (rspq_count),
      .almost_full(unused_rspq_full)
  );

  // DRAM returns go straight out, and the queue fills the cycles their port is idle
  assign rspq_pop = rspq_valid && !(ring_rsp_valid && ring_rsp.src == rspq_out.src);

  always_comb begin
    for (int requester = 0; requester < REQUESTERS; requester++) begin
      port_valid[requester] = 1'b0;
      port_rsp[requester]   = ring_rsp;
      if (ring_rsp_valid && ring_rsp.src == requester_e'(requester)) begin
        port_valid[requester] = 1'b1;
      end else if (rspq_valid && rspq_out.src == requester_e'(requester)) begin
        port_valid[requester] = 1'b1;
        port_rsp[requester]   = rspq_out;
      end
    end
  end

  assign xlt_cmd_rsp_valid       = port_valid[0];
  assign xlt_cmd_rsp             = port_rsp[0];
  assign xlt_alloc_rsp_valid     = port_valid[1];
  assign xlt_alloc_rsp           = port_rsp[1];
  assign xlt_gc_rsp_valid        = port_valid[2];
  assign xlt_gc_rsp              = port_rsp[2];

  // RELEASES
  assign alloc_xlt_release_ready = release_ready && init_done_q;

  mm_xlt_release u_release (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ring_record_valid      (ring_rsp_valid && ring_rsp.src == REQ_CMD && ring_rsp.entry.wb),
      .ring_record_slot       (ring_rsp.entry.value),
      .bypass_record_valid    (s4_bypass && s4_q.req.src == REQ_CMD && probe_entry.wb),
      .bypass_record_slot     (probe_entry.value),
      .cmd_xlt_wbdone_valid   (cmd_xlt_wbdone_valid),
      .cmd_xlt_wbdone_slot    (cmd_xlt_wbdone_slot),
      .ring_head              (ring_head),
      .ring_tail              (ring_tail),
      .alloc_xlt_release_valid(alloc_xlt_release_valid && init_done_q),
      .alloc_xlt_release_ready(release_ready),
      .alloc_xlt_release      (alloc_xlt_release),
      .xlt_cmd_release_valid  (xlt_cmd_release_valid),
      .xlt_cmd_release_ready  (xlt_cmd_release_ready),
      .xlt_cmd_release_slot   (xlt_cmd_release_slot)
  );

  assign unused_fields = ^{
    cfg,
    unpin_cslot,
    s4_q.unc,
    s4_q.replay,
    s4_decision_q.modify_entry,
    s4_decision_q.modify_way,
    s4_decision_q.map_hit,
    s4_decision_q.map_miss,
    s4_decision_q.modify,
    s4_decision_q.hit_way
  };

  // STATISTICS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xlt_csr_stat <= '0;
    end else begin
      xlt_csr_stat <= '0;
      xlt_csr_stat.map_hit <= s3_valid_q && s3_q.kind == XLT_REQUEST && s3_decision_q.map_hit;
      xlt_csr_stat.map_miss <= s3_valid_q && s3_q.kind == XLT_REQUEST && s3_decision_q.map_miss;
      xlt_csr_stat.coalesced <= s3_valid_q && s3_q.kind == XLT_REQUEST &&
          s3_decision_q.map_miss && s3_decision_q.outcome == XLT_COALESCE;
    end
  end

endmodule
