// Summary words read from DRAM, validity lookups of their slots, and the slots found live.
module mm_gc_scan
  import mm_pkg::*;
#(
    parameter int unsigned CHANNELS = MM_CHANNELS,
    parameter int unsigned WAYS = MM_WAYS,
    parameter int unsigned PLANES = MM_PLANES,
    parameter int unsigned PAGES_PER_BLOCK = MM_PAGES_PER_BLOCK,
    parameter int unsigned LOGICAL_PAGES = MM_LOGICAL_PAGES,
    localparam int unsigned FRAME_INDEX_W = $clog2(MM_GC_FRAMES)
) (
    input logic clk,
    input logic rst_n,

    // LANES (0 data, 1 map)
    input  logic [MM_DRAM_ADDR_W-1:0] area_address[2],
    input  sb_t                       lane_sb     [2],
    input  logic [               1:0] lane_start,
    input  logic                      target_valid,
    input  logic                      target_lane,
    output logic [               1:0] scan_done,
    output logic [               1:0] lookups_busy,
    input  logic                      map_pending,      // keep a context for a map victim
    output logic                      context_room,

    // DRAM
    output logic    gc_dram_ar_valid,
    input  logic    gc_dram_ar_ready,
    output dram_a_t gc_dram_ar,
    input  logic    dram_gc_r_valid,
    input  dram_r_t dram_gc_r,

    // LOOKUPS
    output logic           gc_xlt_req_valid,
    input  logic           gc_xlt_req_ready,
    output xlt_req_t       gc_xlt_req,
    input  logic           xlt_gc_rsp_valid,
    input  xlt_rsp_t       xlt_gc_rsp,
    output logic           gc_gtd_lookup_valid,
    input  logic           gc_gtd_lookup_ready,
    output gc_gtd_lookup_t gc_gtd_lookup,
    input  logic           gtd_gc_loc_valid,
    input  gtd_gc_loc_t    gtd_gc_loc,

    // LIVE SLOTS
    output logic live_valid,
    input  logic live_ready,
    output logic live_map,
    output ppa_t live_ppa,
    output lpn_t live_id,

    // UNCORRECTABLE MARKS
    input  logic                         cas_valid,
    output logic                         cas_ready,
    input  logic     [FRAME_INDEX_W-1:0] cas_frame,
    input  ppa_t                         cas_ppa,
    input  lpn_t                         cas_lpn,
    output logic                         cas_done_valid,
    output logic     [FRAME_INDEX_W-1:0] cas_done_frame,
    output logic                         cas_done_ok,
    output version_t                     cas_done_version
);

  localparam int unsigned DIES = CHANNELS * WAYS;
  localparam int unsigned PLANE_W = mm_log2(PLANES);
  localparam int unsigned DIE_W = mm_log2(DIES);
  localparam int unsigned PAGE_W = mm_log2(PAGES_PER_BLOCK);
  localparam int unsigned INDEX_W = MM_SLOT_W + PLANE_W + DIE_W + PAGE_W;  // slot within a superblock
  localparam int unsigned UNIT_SLOTS = PLANES * MM_SLOTS_PER_PAGE;
  localparam int unsigned UNITS = DIES * PAGES_PER_BLOCK;
  localparam int unsigned SUMMARY_BYTES = UNITS * UNIT_SLOTS * 4;
  localparam int unsigned UNIT_FLASH_BYTES = UNIT_SLOTS * 4096;
  localparam int unsigned SUMMARY_UNITS_CEIL = (SUMMARY_BYTES + UNIT_FLASH_BYTES - 1) / UNIT_FLASH_BYTES;
  localparam int unsigned SUMMARY_UNITS = (SUMMARY_UNITS_CEIL > 0) ? SUMMARY_UNITS_CEIL : 1;
  localparam int unsigned DATA_SLOTS = (UNITS - SUMMARY_UNITS) * UNIT_SLOTS;
  localparam int unsigned LINE_WORDS = MM_DRAM_DATA_W / 32;
  localparam int unsigned LINE_SHIFT = mm_log2(MM_DRAM_DATA_W / 8);
  localparam int unsigned LINES = (DATA_SLOTS + LINE_WORDS - 1) / LINE_WORDS;
  localparam int unsigned POSITION_W = INDEX_W + 1;
  localparam int unsigned WORD_W = $clog2(LINE_WORDS);  // word within a line
  localparam int unsigned LINE_W = POSITION_W - WORD_W;
  localparam int unsigned MAP_PAGES = (LOGICAL_PAGES + MM_ENTRIES_PER_MAP_PAGE - 1) /
      MM_ENTRIES_PER_MAP_PAGE;
  localparam int unsigned LINE_DEPTH = MM_READS_GC;
  localparam int unsigned LINE_COUNT_W = $clog2(LINE_DEPTH + 1);
  localparam int unsigned CONTEXTS = MM_XLT_CREDITS_GC;
  localparam int unsigned CONTEXT_W = $clog2(CONTEXTS);
  localparam int unsigned CONTEXT_COUNT_W = $clog2(CONTEXTS + 1);
  localparam int unsigned CREDIT_COUNT_W = $clog2(MM_XLT_CREDITS_GC + 1);
  localparam logic [31:0] PAD_WORD = 32'hFFFF_FFFF;
  localparam int unsigned CAS_BIT = MM_CTX_W - 1;

  // DRAM LINE READS
  // Every read of a lane uses one id, so its lines return in order. A read is counted from the
  // cycle it is loaded, so a detach waits for all of them before the next lane starts.
  logic                         attached_q;
  logic                         lane_q;
  logic    [        LINE_W-1:0] line_next_q;
  logic    [  LINE_COUNT_W-1:0] in_flight_q;
  logic                         ar_valid_q;
  dram_a_t                      ar_q;
  logic                         ar_load;
  logic                         line_push;
  logic                         line_pop;
  logic                         line_fifo_valid;
  logic    [MM_DRAM_DATA_W-1:0] line_fifo_data;
  logic    [  LINE_COUNT_W-1:0] line_fifo_count;
  logic                         line_fifo_ready;
  logic                         line_fifo_almost_full;
  logic                         drained;
  logic                         line_valid_q;
  logic                         stay;
  logic    [    POSITION_W-1:0] resume_q              [2];

  assign stay = target_valid && (target_lane == lane_q);
  assign ar_load = attached_q && stay && (line_next_q < LINE_W'(LINES)) &&
      (in_flight_q < LINE_COUNT_W'(LINE_DEPTH)) && (!ar_valid_q || gc_dram_ar_ready);
  assign line_push = dram_gc_r_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
    end else if (ar_load) begin
      ar_valid_q <= 1'b1;
    end else if (gc_dram_ar_ready) begin
      ar_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load) begin
      ar_q.id   <= MM_DRAM_LID_W'(lane_q);
      ar_q.addr <= area_address[lane_q] + (MM_DRAM_ADDR_W'(line_next_q) << LINE_SHIFT);
      ar_q.len  <= '0;
    end
  end

  assign gc_dram_ar_valid = ar_valid_q;
  assign gc_dram_ar = ar_q;

  // A line counts as in flight from its load until it leaves the line FIFO
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= '0;
    end else if (ar_load != line_pop) begin
      in_flight_q <= ar_load ? in_flight_q + LINE_COUNT_W'(1) : in_flight_q - LINE_COUNT_W'(1);
    end
  end

  mm_fifo #(
      .WIDTH(MM_DRAM_DATA_W),
      .DEPTH(LINE_DEPTH)
  ) u_line_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (line_push),
      .in_ready   (line_fifo_ready),
      .in_data    (dram_gc_r.data),
      .out_valid  (line_fifo_valid),
      .out_ready  (line_pop),
      .out_data   (line_fifo_data),
      .count      (line_fifo_count),
      .almost_full(line_fifo_almost_full)
  );

  // ATTACHMENT
  // A lane change drops the lines already read, and the lane resumes from its own position.
  assign drained = (in_flight_q == '0) && !ar_valid_q && !line_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      attached_q <= 1'b0;
      lane_q     <= 1'b0;
    end else if (attached_q && !stay) begin
      attached_q <= 1'b0;
    end else if (!attached_q && drained && target_valid) begin
      attached_q <= 1'b1;
      lane_q     <= target_lane;
    end
  end

  logic [LINE_W-1:0] line_head_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_next_q <= '0;
      line_head_q <= '0;
    end else if (!attached_q) begin
      line_next_q <= LINE_W'(resume_q[target_lane] >> WORD_W);
      line_head_q <= LINE_W'(resume_q[target_lane] >> WORD_W);
    end else begin
      if (ar_load) begin
        line_next_q <= line_next_q + LINE_W'(1);
      end
      if (line_pop && stay) begin
        line_head_q <= line_head_q + LINE_W'(1);
      end
    end
  end

  // LINE STAGE
  logic [LINE_WORDS-1:0]       line_mask_q;
  logic [LINE_WORDS-1:0][31:0] line_words_q;
  logic [    LINE_W-1:0]       line_index_q;
  logic [LINE_WORDS-1:0]       head_mask;
  logic [LINE_WORDS-1:0]       pick_onehot;
  logic [    WORD_W-1:0]       pick_word;
  logic                        pick_any;
  logic                        issue;
  logic                        line_retire;
  logic [POSITION_W-1:0]       pick_position;
  logic [POSITION_W-1:0]       line_end;

  always_comb begin
    for (int word = 0; word < LINE_WORDS; word++) begin
      logic [POSITION_W-1:0] position;
      logic [          31:0] value;
      position = {line_head_q, WORD_W'(word)};
      value = line_fifo_data[word*32+:32];
      head_mask[word] = (position >= resume_q[lane_q]) &&
          (position < POSITION_W'(DATA_SLOTS)) && (value != PAD_WORD);
      if (lane_q) begin
        head_mask[word] = head_mask[word] && (position[MM_SLOT_W-1:0] == '0) &&
            (value < 32'(MAP_PAGES));
      end else begin
        head_mask[word] = head_mask[word] && (value < 32'(LOGICAL_PAGES));
      end
    end
  end

  mm_prio_enc #(
      .WIDTH(LINE_WORDS)
  ) u_word_pick (
      .request(line_mask_q),
      .valid  (pick_any),
      .index  (pick_word),
      .onehot (pick_onehot)
  );

  assign line_retire = line_valid_q && (!pick_any || (issue && ((line_mask_q & ~pick_onehot) == '0)));
  assign line_pop = line_fifo_valid && (!attached_q || !stay || !line_valid_q || line_retire);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid_q <= 1'b0;
    end else if (!attached_q || !stay) begin
      line_valid_q <= 1'b0;
    end else if (line_pop) begin
      line_valid_q <= 1'b1;
    end else if (line_retire) begin
      line_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_mask_q <= '0;
    end else if (line_pop) begin
      line_mask_q <= head_mask;
    end else if (issue) begin
      line_mask_q <= line_mask_q & ~pick_onehot;
    end
  end

  always_ff @(posedge clk) begin
    if (line_pop) begin
      line_words_q <= line_fifo_data;
      line_index_q <= line_head_q;
    end
  end

  assign pick_position = {line_index_q, pick_word};
  assign line_end = {line_index_q + LINE_W'(1), WORD_W'(0)};

  // POSITIONS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resume_q[0] <= '0;
      resume_q[1] <= '0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (lane_start[lane]) begin
          resume_q[lane] <= '0;
        end else if (attached_q && stay && (lane_q == 1'(lane))) begin
          if (line_retire) begin
            resume_q[lane] <= line_end;
          end else if (issue) begin
            resume_q[lane] <= pick_position + POSITION_W'(1);
          end
        end
      end
    end
  end

  assign scan_done[0] = resume_q[0] >= POSITION_W'(LINES * LINE_WORDS);
  assign scan_done[1] = resume_q[1] >= POSITION_W'(LINES * LINE_WORDS);

  // CONTEXTS
  logic [ CONTEXTS-1:0] context_used_q;
  logic [ CONTEXTS-1:0] context_map_q;
  ppa_t                 context_ppa_q       [CONTEXTS];
  lpn_t                 context_id_q        [CONTEXTS];
  logic                 context_free_any;
  logic [CONTEXT_W-1:0] context_free;
  logic [ CONTEXTS-1:0] context_free_onehot;
  logic [ CONTEXTS-1:0] context_take;
  logic [ CONTEXTS-1:0] context_release;
  logic                 context_spare;

  mm_prio_enc #(
      .WIDTH(CONTEXTS)
  ) u_context_pick (
      .request(~context_used_q),
      .valid  (context_free_any),
      .index  (context_free),
      .onehot (context_free_onehot)
  );

  // TRANSLATION CREDITS
  logic                      credit_available;
  logic [CREDIT_COUNT_W-1:0] credit_count;
  logic                      xlt_load;

  mm_credit #(
      .CREDITS(MM_XLT_CREDITS_GC)
  ) u_xlt_credit (
      .clk          (clk),
      .rst_n        (rst_n),
      .credit_take  (xlt_load),
      .credit_return(xlt_gc_rsp_valid),
      .available    (credit_available),
      .count        (credit_count)
  );

  // LOOKUP ISSUE
  // An uncorrectable mark goes ahead of lookups, because it holds a frame.
  logic           xlt_valid_q;
  xlt_req_t       xlt_q;
  logic           gtd_valid_q;
  gc_gtd_lookup_t gtd_q;
  logic           xlt_free;
  logic           gtd_free;
  logic           cas_load;
  logic           lookup_load;
  lpn_t           pick_id;
  ppa_t           pick_ppa;

  assign xlt_free = !xlt_valid_q || gc_xlt_req_ready;
  assign gtd_free = !gtd_valid_q || gc_gtd_lookup_ready;
  assign cas_load = cas_valid && xlt_free && credit_available;
  assign cas_ready = cas_load;

  assign pick_id = lpn_t'(line_words_q[pick_word]);
  assign pick_ppa = ppa_t'((32'(lane_sb[lane_q]) << INDEX_W) | 32'(pick_position[INDEX_W-1:0]));

  // While a map victim is pending, a data lookup leaves one context to the map lane. Data lookups
  // can stay parked in mm_xlt until the map victim is erased.
  assign context_spare = |(~context_used_q & ~context_free_onehot);
  assign context_room = context_free_any;

  always_comb begin
    issue = 1'b0;
    if (attached_q && stay && line_valid_q && pick_any && context_free_any) begin
      if (lane_q) begin
        issue = gtd_free;
      end else begin
        issue = xlt_free && credit_available && !cas_valid && (!map_pending || context_spare);
      end
    end
  end

  assign lookup_load = issue && !lane_q;
  assign xlt_load = cas_load || lookup_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xlt_valid_q <= 1'b0;
    end else if (xlt_load) begin
      xlt_valid_q <= 1'b1;
    end else if (gc_xlt_req_ready) begin
      xlt_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (cas_load) begin
      xlt_q <= '{
          op: XOP_CAS,
          src: REQ_GC,
          ctx: ctx_t'((1 << CAS_BIT) | 32'(cas_frame)),
          lpn: cas_lpn,
          value: MM_ENTRY_UNC,
          expected: '{wb: 1'b0, value: cas_ppa},
          uncounted: 1'b0
      };
    end else if (lookup_load) begin
      xlt_q <= '{
          op: XOP_LOOKUP,
          src: REQ_GC,
          ctx: ctx_t'(context_free),
          lpn: pick_id,
          value: '0,
          expected: '0,
          uncounted: 1'b0
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gtd_valid_q <= 1'b0;
    end else if (issue && lane_q) begin
      gtd_valid_q <= 1'b1;
    end else if (gc_gtd_lookup_ready) begin
      gtd_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue && lane_q) begin
      gtd_q <= '{ctx: ctx_t'(context_free), mpn: mpn_t'(pick_id)};
    end
  end

  assign gc_xlt_req_valid = xlt_valid_q;
  assign gc_xlt_req = xlt_q;
  assign gc_gtd_lookup_valid = gtd_valid_q;
  assign gc_gtd_lookup = gtd_q;

  always_ff @(posedge clk) begin
    if (issue) begin
      context_ppa_q[context_free] <= pick_ppa;
      context_id_q[context_free]  <= pick_id;
    end
  end

  assign context_take = issue ? context_free_onehot : '0;

  // ANSWERS
  logic                     xlt_answer_q;
  logic                     xlt_cas_q;
  logic                     xlt_cas_ok_q;
  version_t                 xlt_version_q;
  logic     [CONTEXT_W-1:0] xlt_context_q;
  entry_t                   xlt_entry_q;
  logic                     gtd_answer_q;
  logic     [CONTEXT_W-1:0] gtd_context_q;
  ppa_t                     gtd_ppa_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xlt_answer_q <= 1'b0;
      gtd_answer_q <= 1'b0;
    end else begin
      xlt_answer_q <= xlt_gc_rsp_valid;
      gtd_answer_q <= gtd_gc_loc_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (xlt_gc_rsp_valid) begin
      xlt_cas_q     <= xlt_gc_rsp.ctx[CAS_BIT];
      xlt_cas_ok_q  <= xlt_gc_rsp.cas_ok;
      xlt_version_q <= xlt_gc_rsp.version;
      xlt_context_q <= CONTEXT_W'(xlt_gc_rsp.ctx);
      xlt_entry_q   <= xlt_gc_rsp.entry;
    end
    if (gtd_gc_loc_valid) begin
      gtd_context_q <= CONTEXT_W'(gtd_gc_loc.ctx);
      gtd_ppa_q     <= gtd_gc_loc.ppa;
    end
  end

  logic data_live;
  logic data_dead;
  logic map_live;
  logic map_dead;

  assign data_live = xlt_answer_q && !xlt_cas_q && !xlt_entry_q.wb &&
      (xlt_entry_q.value == context_ppa_q[xlt_context_q]);
  assign data_dead = xlt_answer_q && !xlt_cas_q && !data_live;
  assign map_live = gtd_answer_q && (gtd_ppa_q == context_ppa_q[gtd_context_q]);
  assign map_dead = gtd_answer_q && !map_live;

  assign cas_done_valid = xlt_answer_q && xlt_cas_q;
  assign cas_done_frame = FRAME_INDEX_W'(xlt_context_q);
  assign cas_done_ok = xlt_cas_ok_q;
  assign cas_done_version = xlt_version_q;

  // LIVE QUEUES
  // Each queue holds contexts only, so it never holds more than the contexts in use.
  logic                       data_queue_ready;
  logic                       data_queue_valid;
  logic [      CONTEXT_W-1:0] data_queue_head;
  logic [CONTEXT_COUNT_W-1:0] data_queue_count;
  logic                       data_queue_almost_full;
  logic                       data_queue_pop;
  logic                       map_queue_ready;
  logic                       map_queue_valid;
  logic [      CONTEXT_W-1:0] map_queue_head;
  logic [CONTEXT_COUNT_W-1:0] map_queue_count;
  logic                       map_queue_almost_full;
  logic                       map_queue_pop;

  mm_fifo #(
      .WIDTH(CONTEXT_W),
      .DEPTH(CONTEXTS)
  ) u_data_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (data_live),
      .in_ready   (data_queue_ready),
      .in_data    (xlt_context_q),
      .out_valid  (data_queue_valid),
      .out_ready  (data_queue_pop),
      .out_data   (data_queue_head),
      .count      (data_queue_count),
      .almost_full(data_queue_almost_full)
  );

  mm_fifo #(
      .WIDTH(CONTEXT_W),
      .DEPTH(CONTEXTS)
  ) u_map_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (map_live),
      .in_ready   (map_queue_ready),
      .in_data    (gtd_context_q),
      .out_valid  (map_queue_valid),
      .out_ready  (map_queue_pop),
      .out_data   (map_queue_head),
      .count      (map_queue_count),
      .almost_full(map_queue_almost_full)
  );

  // Map pages go first, so a suspended data victim does not hold back the map victim
  logic [CONTEXT_W-1:0] live_context;

  assign live_valid = map_queue_valid || data_queue_valid;
  assign live_map = map_queue_valid;
  assign live_context = map_queue_valid ? map_queue_head : data_queue_head;
  assign live_ppa = context_ppa_q[live_context];
  assign live_id = context_id_q[live_context];
  assign map_queue_pop = live_ready && map_queue_valid;
  assign data_queue_pop = live_ready && !map_queue_valid && data_queue_valid;

  always_comb begin
    context_release = '0;
    if (data_dead) begin
      context_release[xlt_context_q] = 1'b1;
    end
    if (map_dead) begin
      context_release[gtd_context_q] = 1'b1;
    end
    if (live_valid && live_ready) begin
      context_release[live_context] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      context_used_q <= '0;
      context_map_q  <= '0;
    end else begin
      context_used_q <= (context_used_q & ~context_release) | context_take;
      if (issue) begin
        context_map_q[context_free] <= lane_q;
      end
    end
  end

  assign lookups_busy[0] = |(context_used_q & ~context_map_q);
  assign lookups_busy[1] = |(context_used_q & context_map_q);

  // UNUSED
  logic unused_inputs;
  assign unused_inputs = ^{line_fifo_ready, line_fifo_count, line_fifo_almost_full, credit_count,
      data_queue_ready, data_queue_count, data_queue_almost_full, map_queue_ready, map_queue_count,
      map_queue_almost_full, dram_gc_r.id, dram_gc_r.resp, dram_gc_r.last, xlt_gc_rsp.op,
      xlt_gc_rsp.src, xlt_gc_rsp.lpn, xlt_gc_rsp.epoch,
      xlt_gc_rsp.fence, xlt_gc_rsp.ctx[MM_CTX_W-2:CONTEXT_W], gtd_gc_loc.ctx[MM_CTX_W-1:CONTEXT_W]};

endmodule
