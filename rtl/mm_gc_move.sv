// Relocation frames, the reads of live slots into them, and their hand-over to mm_alloc.
module mm_gc_move
  import mm_pkg::*;
#(
    localparam int unsigned FRAME_INDEX_W = $clog2(MM_GC_FRAMES)
) (
    input  logic   clk,
    input  logic   rst_n,
    input  frame_t frame_base,   // first relocation frame of the GC buffer
    input  logic   map_pending,  // keep a frame group for a map victim
    input  logic   data_hold,    // keep data slots back from mm_alloc
    output logic   map_room,

    // LIVE SLOTS
    input  logic live_valid,
    output logic live_ready,
    input  logic live_map,
    input  ppa_t live_ppa,
    input  lpn_t live_id,

    // SLOT READS
    output logic             read_valid,
    input  logic             read_ready,
    output flash_read_t      read,
    input  logic             read_done_valid,
    input  flash_read_done_t read_done,

    // RELOCATION
    output logic          gc_alloc_page_valid,
    input  logic          gc_alloc_page_ready,
    output gc_page_t      gc_alloc_page,
    input  logic          alloc_gc_done_valid,
    input  gc_page_done_t alloc_gc_done,
    input  logic          gtd_gc_done_valid,
    input  gc_page_done_t gtd_gc_done,

    // UNCORRECTABLE MARKS
    output logic                     cas_valid,
    input  logic                     cas_ready,
    output logic [FRAME_INDEX_W-1:0] cas_frame,
    output ppa_t                     cas_ppa,
    output lpn_t                     cas_lpn,
    input  logic                     cas_done_valid,
    input  logic [FRAME_INDEX_W-1:0] cas_done_frame,

    output logic [1:0] frames_busy,
    output logic       stat_relocated,
    output logic       stat_lost_swap
);

  localparam int unsigned FRAMES = MM_GC_FRAMES;
  localparam int unsigned GROUPS = FRAMES / MM_SLOTS_PER_PAGE;
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned COUNT_W = $clog2(FRAMES + 1);
  localparam int unsigned PENDING_W = COUNT_W;  // every frame may finish before one pulse
  localparam int unsigned SLOT_READ_BIT = MM_CTX_W - 2;

  typedef struct packed {
    logic [FRAME_INDEX_W-1:0] frame;
    version_t                 version;
  } ready_entry_t;

  // FRAME TABLE
  logic [       FRAMES-1:0] used_q;
  logic [       FRAMES-1:0] map_q;
  ppa_t                     ppa_q              [FRAMES];
  lpn_t                     id_q               [FRAMES];
  logic [       FRAMES-1:0] take;
  logic [       FRAMES-1:0] release_mask;

  // FREE FRAMES
  // A data slot takes the lowest free frame and a map page the lowest free group of four.
  logic [       FRAMES-1:0] single_onehot;
  logic                     single_any;
  logic [FRAME_INDEX_W-1:0] single_index;
  logic [       GROUPS-1:0] group_free;
  logic [       GROUPS-1:0] group_onehot;
  logic                     group_any;
  logic [      GROUP_W-1:0] group_index;
  logic                     single_keeps_group;
  logic                     frame_ok;
  logic [FRAME_INDEX_W-1:0] chosen;
  logic                     accept;

  mm_prio_enc #(
      .WIDTH(FRAMES)
  ) u_single_pick (
      .request(~used_q),
      .valid  (single_any),
      .index  (single_index),
      .onehot (single_onehot)
  );

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      group_free[group] = used_q[group*MM_SLOTS_PER_PAGE+:MM_SLOTS_PER_PAGE] == '0;
    end
  end

  mm_prio_enc #(
      .WIDTH(GROUPS)
  ) u_group_pick (
      .request(group_free),
      .valid  (group_any),
      .index  (group_index),
      .onehot (group_onehot)
  );

  // While a map victim is pending, a data slot takes a frame only if a free group is left for map
  // pages. Data frames can then stay taken until the map victim is erased, because their swaps may
  // wait for a held write-back.
  assign single_keeps_group = group_any &&
      (!group_free[single_index[FRAME_INDEX_W-1:MM_SLOT_W]] || |(group_free & ~group_onehot));
  assign frame_ok = live_map ? group_any : single_any && (!map_pending || single_keeps_group);
  assign map_room = group_any;
  assign chosen = live_map ? {group_index, 2'b00} : single_index;
  assign read_valid = live_valid && frame_ok;
  assign accept = read_valid && read_ready;
  assign live_ready = accept;

  assign read = '{
          ctx: ctx_t'((1 << SLOT_READ_BIT) | 32'(chosen)),
          ppa: live_ppa,
          dest: frame_base + frame_t'(chosen),
          epoch: '0,
          whole_page: live_map
      };

  always_comb begin
    take = '0;
    if (accept) begin
      for (int frame = 0; frame < FRAMES; frame++) begin
        take[frame] = live_map ? group_onehot[frame/MM_SLOTS_PER_PAGE] : single_onehot[frame];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q <= '0;
      map_q  <= '0;
    end else begin
      used_q <= (used_q & ~release_mask) | take;
      map_q  <= (map_q & ~take) | (live_map ? take : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      ppa_q[chosen] <= live_ppa;
      id_q[chosen]  <= live_id;
    end
  end

  assign frames_busy[0] = |(used_q & ~map_q);
  assign frames_busy[1] = |(used_q & map_q);

  // READ RESULTS
  logic         [FRAME_INDEX_W-1:0] done_frame;
  logic                             done_ok;
  logic                             done_map;
  logic                             ready_push;
  logic                             failed_push;
  logic                             map_failed;
  ready_entry_t                     ready_in;

  assign done_frame = FRAME_INDEX_W'(read_done.ctx);
  assign done_ok = read_done.status == FS_OK;
  assign done_map = map_q[done_frame];
  assign ready_push = read_done_valid && done_ok;
  assign failed_push = read_done_valid && !done_ok && !done_map;

  // An uncorrectable map page is left in place and its frames are freed. Its four slots stay
  // counted, so the victim is cleared before its erase.
  assign map_failed = read_done_valid && !done_ok && done_map;
  assign ready_in = '{frame: done_frame, version: read_done.token.version};

  // Map pages and data slots queue apart, so a data slot that mm_alloc cannot take yet does not
  // hold back the map victim.
  logic         [        1:0] ready_valid;
  logic         [        1:0] ready_pop;
  ready_entry_t               ready_head        [2];
  logic         [        1:0] ready_in_ready;
  logic         [COUNT_W-1:0] ready_count       [2];
  logic         [        1:0] ready_almost_full;
  logic                       ready_map;
  ready_entry_t               ready_pick;

  for (genvar kind = 0; kind < 2; kind++) begin : g_ready
    mm_fifo #(
        .WIDTH($bits(ready_entry_t)),
        .DEPTH(FRAMES)
    ) u_ready_fifo (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (ready_push && (done_map == 1'(kind))),
        .in_ready   (ready_in_ready[kind]),
        .in_data    (ready_in),
        .out_valid  (ready_valid[kind]),
        .out_ready  (ready_pop[kind]),
        .out_data   (ready_head[kind]),
        .count      (ready_count[kind]),
        .almost_full(ready_almost_full[kind])
    );
  end

  logic                     failed_valid;
  logic [FRAME_INDEX_W-1:0] failed_head;
  logic                     failed_in_ready;
  logic [      COUNT_W-1:0] failed_count;
  logic                     failed_almost_full;

  mm_fifo #(
      .WIDTH(FRAME_INDEX_W),
      .DEPTH(FRAMES)
  ) u_failed_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (failed_push),
      .in_ready   (failed_in_ready),
      .in_data    (done_frame),
      .out_valid  (failed_valid),
      .out_ready  (cas_ready),
      .out_data   (failed_head),
      .count      (failed_count),
      .almost_full(failed_almost_full)
  );

  assign cas_valid = failed_valid;
  assign cas_frame = failed_head;
  assign cas_ppa   = ppa_q[failed_head];
  assign cas_lpn   = id_q[failed_head];

  // HAND-OVER
  logic     page_valid_q;
  gc_page_t page_q;

  // A data slot is not handed over while data_hold is set, because mm_alloc may not take it until
  // the map victim has been erased, and the register must then stay free for map pages.
  assign ready_map = ready_valid[1];
  assign ready_pick = ready_map ? ready_head[1] : ready_head[0];
  assign ready_pop[1] = ready_valid[1] && (!page_valid_q || gc_alloc_page_ready);
  assign ready_pop[0] = ready_valid[0] && !ready_valid[1] && !data_hold &&
      (!page_valid_q || gc_alloc_page_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      page_valid_q <= 1'b0;
    end else if (|ready_pop) begin
      page_valid_q <= 1'b1;
    end else if (gc_alloc_page_ready) begin
      page_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (|ready_pop) begin
      page_q <= '{
          map: map_q[ready_pick.frame],
          id: id_q[ready_pick.frame],
          version: ready_pick.version,
          frame: frame_base + frame_t'(ready_pick.frame),
          old_ppa: ppa_q[ready_pick.frame]
      };
    end
  end

  assign gc_alloc_page_valid = page_valid_q;
  assign gc_alloc_page = page_q;

  // FINISHED RELOCATIONS
  logic                     alloc_done_q;
  logic                     alloc_won_q;
  logic [FRAME_INDEX_W-1:0] alloc_frame_q;
  logic                     gtd_done_q;
  logic                     gtd_won_q;
  logic [FRAME_INDEX_W-1:0] gtd_frame_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_done_q <= 1'b0;
      gtd_done_q   <= 1'b0;
    end else begin
      alloc_done_q <= alloc_gc_done_valid;
      gtd_done_q   <= gtd_gc_done_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_gc_done_valid) begin
      alloc_won_q   <= alloc_gc_done.cas_ok;
      alloc_frame_q <= FRAME_INDEX_W'(alloc_gc_done.frame - frame_base);
    end
    if (gtd_gc_done_valid) begin
      gtd_won_q   <= gtd_gc_done.cas_ok;
      gtd_frame_q <= FRAME_INDEX_W'(gtd_gc_done.frame - frame_base);
    end
  end

  always_comb begin
    release_mask = '0;
    if (alloc_done_q) begin
      release_mask[alloc_frame_q] = 1'b1;
    end
    if (cas_done_valid) begin
      release_mask[cas_done_frame] = 1'b1;
    end
    for (int slot = 0; slot < MM_SLOTS_PER_PAGE; slot++) begin
      if (gtd_done_q) begin
        release_mask[gtd_frame_q+FRAME_INDEX_W'(slot)] = 1'b1;
      end
      if (map_failed) begin
        release_mask[done_frame+FRAME_INDEX_W'(slot)] = 1'b1;
      end
    end
  end

  // STATISTICS
  // Both kinds of relocation can finish in one cycle, and each statistic pulses once a cycle.
  logic [PENDING_W-1:0] relocated_q;
  logic [PENDING_W-1:0] lost_q;
  logic [PENDING_W-1:0] relocated_sum;
  logic [PENDING_W-1:0] lost_sum;

  assign relocated_sum = relocated_q + PENDING_W'(alloc_done_q && alloc_won_q) +
      PENDING_W'(gtd_done_q && gtd_won_q);
  assign lost_sum = lost_q + PENDING_W'(alloc_done_q && !alloc_won_q) +
      PENDING_W'(gtd_done_q && !gtd_won_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      relocated_q    <= '0;
      lost_q         <= '0;
      stat_relocated <= 1'b0;
      stat_lost_swap <= 1'b0;
    end else begin
      relocated_q    <= (relocated_sum != '0) ? relocated_sum - PENDING_W'(1) : '0;
      lost_q         <= (lost_sum != '0) ? lost_sum - PENDING_W'(1) : '0;
      stat_relocated <= relocated_sum != '0;
      stat_lost_swap <= lost_sum != '0;
    end
  end

  // UNUSED
  logic unused_inputs;
  assign unused_inputs = ^{ready_in_ready, ready_count[0], ready_count[1], ready_almost_full,
      failed_in_ready, failed_count, failed_almost_full, read_done.ctx[MM_CTX_W-1:FRAME_INDEX_W],
      read_done.token.kind, read_done.token.id, alloc_gc_done.map, gtd_gc_done.map};

endmodule
