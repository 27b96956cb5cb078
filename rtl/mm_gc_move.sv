// Relocation frames, the reads of live slots into them, and their hand-over to mm_alloc.
module mm_gc_move
  import mm_pkg::*;
#(
    parameter  int unsigned PLANES        = 4,
    localparam int unsigned FRAME_INDEX_W = $clog2(MM_GC_FRAMES)
) (
    input  logic   clk,
    input  logic   rst_n,
    input  frame_t frame_base,   // first relocation frame of the GC buffer
    input  logic   map_pending,  // keep the map frame groups for a map victim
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

    // UNCORRECTABLE MARKS (0 data slot, 1 map page)
    output logic cas_valid,
    input logic cas_ready,
    output logic [FRAME_INDEX_W-1:0] cas_frame,
    output ppa_t cas_ppa,
    output lpn_t cas_lpn,
    input logic cas_done_valid,
    input logic cas_done_ok,
    input version_t cas_done_version,
    output logic gc_gtd_lost_valid,
    input logic gc_gtd_lost_ready,
    output gc_map_lost_t gc_gtd_lost,
    output logic mark_record_valid,
    input logic mark_record_ready,
    output journal_event_t mark_record,
    input logic mark_record_ack,
    output logic mark_unc_valid,  // a data slot was marked uncorrectable
    output lpn_t mark_unc_lpn,
    output logic mark_lost_valid,  // a map page was marked lost

    output logic [1:0] frames_busy,
    output logic [1:0] frames_in_transit,  // read or waiting for hand-over (0 data, 1 map)
    output logic       stat_relocated,
    output logic       stat_lost_swap
);

  localparam int unsigned FRAMES = MM_GC_FRAMES;
  localparam int unsigned GROUPS = FRAMES / MM_SLOTS_PER_PAGE;
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned COUNT_W = $clog2(FRAMES + 1);
  localparam int unsigned PENDING_W = COUNT_W;  // every frame may finish before one pulse
  localparam int unsigned SLOT_READ_BIT = MM_CTX_W - 2;
  localparam int unsigned MAP_GROUPS = PLANES;  // map pages in a program unit
  localparam int unsigned MAP_FIRST = FRAMES - MAP_GROUPS * MM_SLOTS_PER_PAGE;

  typedef struct packed {
    logic [FRAME_INDEX_W-1:0] frame;
    version_t                 version;
  } ready_entry_t;

  // FRAME TABLE
  logic [       FRAMES-1:0] used_q;
  logic [       FRAMES-1:0] map_q;
  ppa_t                     ppa_q          [FRAMES];
  lpn_t                     id_q           [FRAMES];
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
  logic                     single_allowed;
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

  // While a map victim is pending, data slots keep out of the top MAP_GROUPS groups, and the victim
  // starts only once those are free. A partial map unit then always leaves the map pages a group,
  // even though data frames can stay taken until the victim is erased (their swaps may wait for a
  // held write-back).
  assign single_allowed = !map_pending || (single_index < FRAME_INDEX_W'(MAP_FIRST));
  assign frame_ok = live_map ? group_any : single_any && single_allowed;
  assign map_room = &group_free[GROUPS-1-:MAP_GROUPS];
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
  ready_entry_t                     ready_in;

  assign done_frame = FRAME_INDEX_W'(read_done.ctx);
  assign done_ok = read_done.status == FS_OK;
  assign done_map = map_q[done_frame];
  assign ready_push = read_done_valid && done_ok;
  assign failed_push = read_done_valid && !done_ok;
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

  // Answers of relocations and lost-page swaps, registered below
  logic                     alloc_done_q;
  logic                     alloc_won_q;
  logic [FRAME_INDEX_W-1:0] alloc_frame_q;
  logic                     gtd_done_q;
  logic                     gtd_won_q;
  logic [FRAME_INDEX_W-1:0] gtd_frame_q;
  logic                     gtd_moved;

  // MARKS
  // Failed reads are marked in the map, a data slot through mm_xlt and a map page in the directory
  // through mm_gtd. A data mark that won is recorded in the journal here, and the frames stay taken
  // until the record is acknowledged, so the lane cannot erase the victim before that. mm_gtd
  // writes the record of a map mark itself and answers only once the marker is in DRAM. The two
  // kinds have their own engines, because a data swap can wait in mm_xlt for a write-back that a
  // map victim holds until its own marks are done.
  localparam int unsigned KIND_DATA = 0;
  localparam int unsigned KIND_MAP = 1;

  logic     [              1:0] mark_failed;
  logic     [              1:0] mark_busy;
  logic     [              1:0] mark_swap_valid;
  logic     [              1:0] mark_swap_ready;
  logic     [FRAME_INDEX_W-1:0] mark_frame      [2];
  logic     [              1:0] mark_waiting;
  logic     [              1:0] mark_answer;
  logic     [              1:0] mark_won;
  logic     [              1:0] mark_release;
  logic     [              1:0] mark_won_valid;
  logic                         gtd_lost_answer;
  version_t                     unc_version_q;

  assign mark_failed[KIND_DATA] = failed_push && !done_map;
  assign mark_failed[KIND_MAP] = failed_push && done_map;

  // A directory answer for the frames under a map mark is the answer of its lost-page swap
  assign gtd_lost_answer = gtd_done_q && mark_waiting[KIND_MAP] &&
      (gtd_frame_q == mark_frame[KIND_MAP]);
  assign gtd_moved = gtd_done_q && !gtd_lost_answer;

  assign mark_swap_ready[KIND_DATA] = cas_ready;
  assign mark_swap_ready[KIND_MAP] = gc_gtd_lost_ready;
  assign mark_answer[KIND_DATA] = cas_done_valid;
  assign mark_answer[KIND_MAP] = gtd_lost_answer;
  assign mark_won[KIND_DATA] = cas_done_ok;
  assign mark_won[KIND_MAP] = gtd_won_q;

  logic [1:0] mark_record_valids;
  logic [1:0] mark_record_readies;
  logic [1:0] mark_record_acks;

  assign mark_record_valid = mark_record_valids[KIND_DATA];
  assign mark_record_readies = {1'b0, mark_record_ready};
  assign mark_record_acks = {1'b0, mark_record_ack};

  for (genvar kind = 0; kind < 2; kind++) begin : g_mark
    mm_gc_mark #(
        .RECORD(kind == KIND_DATA)
    ) u_mark (
        .clk          (clk),
        .rst_n        (rst_n),
        .failed_valid (mark_failed[kind]),
        .failed_frame (done_frame),
        .busy         (mark_busy[kind]),
        .swap_valid   (mark_swap_valid[kind]),
        .swap_ready   (mark_swap_ready[kind]),
        .swap_frame   (mark_frame[kind]),
        .waiting      (mark_waiting[kind]),
        .answer_valid (mark_answer[kind]),
        .answer_won   (mark_won[kind]),
        .record_valid (mark_record_valids[kind]),
        .record_ready (mark_record_readies[kind]),
        .record_ack   (mark_record_acks[kind]),
        .release_valid(mark_release[kind]),
        .won_valid    (mark_won_valid[kind])
    );
  end

  always_ff @(posedge clk) begin
    if (cas_done_valid) begin
      unc_version_q <= cas_done_version;
    end
  end

  assign cas_valid = mark_swap_valid[KIND_DATA];
  assign cas_frame = mark_frame[KIND_DATA];
  assign cas_ppa = ppa_q[mark_frame[KIND_DATA]];
  assign cas_lpn = id_q[mark_frame[KIND_DATA]];

  assign gc_gtd_lost_valid = mark_swap_valid[KIND_MAP];
  assign gc_gtd_lost = '{
          mpn: mpn_t'(id_q[mark_frame[KIND_MAP]]),
          expected: ppa_q[mark_frame[KIND_MAP]],
          frame: frame_base + frame_t'(mark_frame[KIND_MAP])
      };

  journal_unc_t unc_payload;

  assign unc_payload = '{map: 1'b0, id: id_q[mark_frame[KIND_DATA]], version: unc_version_q};
  assign mark_record = '{kind: JR_UNC, payload: MM_JOURNAL_PAYLOAD_W'(unc_payload)};

  assign mark_unc_valid = mark_won_valid[KIND_DATA];
  assign mark_unc_lpn = id_q[mark_frame[KIND_DATA]];
  assign mark_lost_valid = mark_won_valid[KIND_MAP];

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

  // FRAMES IN TRANSIT
  // A frame counts from its take until its page is handed over or its read fails. A map page is
  // tracked on the first frame of its group.
  logic [FRAMES-1:0] transit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      transit_q <= '0;
    end else begin
      for (int frame = 0; frame < FRAMES; frame++) begin
        if (accept && (chosen == FRAME_INDEX_W'(frame))) begin
          transit_q[frame] <= 1'b1;
        end else if ((|ready_pop && (ready_pick.frame == FRAME_INDEX_W'(frame))) ||
                     (failed_push && (done_frame == FRAME_INDEX_W'(frame)))) begin
          transit_q[frame] <= 1'b0;
        end
      end
    end
  end

  assign frames_in_transit[0] = |(transit_q & ~map_q) || (page_valid_q && !page_q.map);
  assign frames_in_transit[1] = |(transit_q & map_q) || (page_valid_q && page_q.map);

  // FINISHED RELOCATIONS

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
    if (mark_release[KIND_DATA]) begin
      release_mask[mark_frame[KIND_DATA]] = 1'b1;
    end
    for (int slot = 0; slot < MM_SLOTS_PER_PAGE; slot++) begin
      if (gtd_moved) begin
        release_mask[gtd_frame_q+FRAME_INDEX_W'(slot)] = 1'b1;
      end
      if (mark_release[KIND_MAP]) begin
        release_mask[mark_frame[KIND_MAP]+FRAME_INDEX_W'(slot)] = 1'b1;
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
      PENDING_W'(gtd_moved && gtd_won_q);
  assign lost_sum = lost_q + PENDING_W'(alloc_done_q && !alloc_won_q) +
      PENDING_W'(gtd_moved && !gtd_won_q);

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
      mark_busy, read_done.ctx[MM_CTX_W-1:FRAME_INDEX_W],
      read_done.token.kind, read_done.token.id, alloc_gc_done.map, gtd_gc_done.map};

endmodule
