// Open superblocks of the four streams, packing of slots into program units, and program issue.
module mm_alloc
  import mm_pkg::*;
#(
    parameter int unsigned CHANNELS = MM_CHANNELS,
    parameter int unsigned WAYS = MM_WAYS,
    parameter int unsigned PLANES = MM_PLANES,
    parameter int unsigned PAGES_PER_BLOCK = MM_PAGES_PER_BLOCK,
    parameter int unsigned SUPERBLOCKS = MM_SUPERBLOCKS,
    parameter int unsigned LOGICAL_PAGES = MM_LOGICAL_PAGES
) (
    input logic clk,
    input logic rst_n,
    // The keep bit of a format is not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // HOST PAGES
    input  logic       cmd_alloc_page_valid,
    input  host_page_t cmd_alloc_page,
    output logic       alloc_cmd_credit,
    input  logic       cmd_alloc_flush,

    // RING EPOCHS
    output ring_epoch_t  alloc_cmd_ring_epoch,
    input  logic         cmd_alloc_accept_valid,
    input  ring_accept_t cmd_alloc_accept,

    // TRANSLATION
    output logic        alloc_xlt_req_valid,
    input  logic        alloc_xlt_req_ready,
    output xlt_req_t    alloc_xlt_req,
    input  logic        xlt_alloc_rsp_valid,
    input  xlt_rsp_t    xlt_alloc_rsp,
    output logic        alloc_xlt_release_valid,
    input  logic        alloc_xlt_release_ready,
    output wb_release_t alloc_xlt_release,

    // MAP WRITE-BACK
    input  logic        mshr_alloc_wb_valid,
    output logic        mshr_alloc_wb_ready,
    input  map_wb_t     mshr_alloc_wb,
    output logic        alloc_gtd_update_valid,
    input  logic        alloc_gtd_update_ready,
    output map_update_t alloc_gtd_update,
    input  logic        gtd_alloc_update_done_valid,

    // RELOCATION
    input  logic                gc_alloc_page_valid,
    output logic                gc_alloc_page_ready,
    input  gc_page_t            gc_alloc_page,
    output logic                alloc_gc_done_valid,
    output gc_page_done_t       alloc_gc_done,
    input  logic                gc_alloc_map_hold,
    input  logic          [1:0] gc_alloc_moving,

    // SCHEDULER
    output logic           alloc_sched_prog_valid,
    input  logic           alloc_sched_prog_ready,
    output prog_req_t      alloc_sched_prog,
    input  logic           sched_alloc_beat_req_valid,
    output logic           sched_alloc_beat_req_ready,
    input  prog_beat_req_t sched_alloc_beat_req,
    output logic           alloc_sched_beat_valid,
    output prog_beat_t     alloc_sched_beat,
    input  logic           sched_alloc_prog_done_valid,
    input  prog_done_t     sched_alloc_prog_done,

    // FAILURE HANDLING
    output logic         alloc_fail_prog_valid,
    output fail_prog_t   alloc_fail_prog,
    input  logic         fail_alloc_answer_valid,
    input  fail_answer_t fail_alloc_answer,

    // SUPERBLOCKS
    output logic      alloc_blk_take_valid,
    input  logic      alloc_blk_take_ready,
    output stream_e   alloc_blk_take,
    input  logic      blk_alloc_grant_valid,
    input  sb_grant_t blk_alloc_grant,
    output logic      alloc_blk_close_valid,
    output sb_t       alloc_blk_close,

    // JOURNAL
    output logic           alloc_ckpt_event_valid,
    input  logic           alloc_ckpt_event_ready,
    output journal_event_t alloc_ckpt_event,
    input  logic           ckpt_alloc_event_ack,
    input  logic           ckpt_alloc_open_hold,

    // CHECKPOINT IMAGE
    input  logic        ckpt_alloc_image_valid,
    output logic        ckpt_alloc_image_ready,
    input  image_unit_t ckpt_alloc_image,
    output logic        alloc_ckpt_image_done_valid,
    output logic        alloc_ckpt_image_failed,
    output logic        alloc_ckpt_image_fail_busy,
    output logic        alloc_ckpt_image_no_spare,

    // DRAM
    output logic    alloc_dram_ar_valid,
    input  logic    alloc_dram_ar_ready,
    output dram_a_t alloc_dram_ar,
    input  logic    dram_alloc_r_valid,
    input  dram_r_t dram_alloc_r,
    output logic    alloc_dram_aw_valid,
    input  logic    alloc_dram_aw_ready,
    output dram_a_t alloc_dram_aw,
    output logic    alloc_dram_w_valid,
    input  logic    alloc_dram_w_ready,
    output dram_w_t alloc_dram_w,
    input  logic    dram_alloc_b_valid,
    input  dram_b_t dram_alloc_b,

    output stat_t alloc_csr_stat,
    output logic  alloc_csr_init_done,
    output logic  alloc_csr_settled,    // no slot, program or record of the old drive left
    input  logic  csr_alloc_format
);

  localparam int unsigned DIES = CHANNELS * WAYS;
  localparam int unsigned PLANE_W = mm_log2(PLANES);
  localparam int unsigned DIE_W = mm_log2(DIES);
  localparam int unsigned PAGE_W = mm_log2(PAGES_PER_BLOCK);
  localparam int unsigned SLOT_ADDR_W = MM_PROG_W + PLANE_W + MM_SLOT_W;
  localparam int unsigned UNIT_SLOTS = PLANES * MM_SLOTS_PER_PAGE;
  localparam int unsigned UNIT_W = PAGE_W + DIE_W;
  localparam int unsigned UNITS = DIES * PAGES_PER_BLOCK;
  localparam int unsigned SUMMARY_BYTES = UNITS * UNIT_SLOTS * 4;
  localparam int unsigned UNIT_FLASH_BYTES = UNIT_SLOTS * 4096;
  localparam int unsigned SUMMARY_UNITS_CEIL = (SUMMARY_BYTES + UNIT_FLASH_BYTES - 1) / UNIT_FLASH_BYTES;
  localparam int unsigned SUMMARY_UNITS = (SUMMARY_UNITS_CEIL > 0) ? SUMMARY_UNITS_CEIL : 1;
  localparam int unsigned DATA_UNITS = UNITS - SUMMARY_UNITS;
  localparam int unsigned FILL_W = MM_BEAT_W + 1;
  localparam int unsigned STREAMS = 4;
  localparam int unsigned MAP_RESERVE = 4;  // program entries only the map stream may take
  localparam int unsigned INPUT_DEPTH = MM_ALLOC_CREDITS;
  localparam int unsigned INPUT_COUNT_W = $clog2(INPUT_DEPTH + 1);
  localparam logic [FILL_W-1:0] FULL = FILL_W'(UNIT_SLOTS);

  typedef enum logic [2:0] {
    STATE_NONE          = 3'd0,
    STATE_TAKE          = 3'd1,
    STATE_GRANT_WAIT    = 3'd2,
    STATE_OPEN          = 3'd3,
    STATE_SUMMARY_WAIT  = 3'd4,
    STATE_SUMMARY_ISSUE = 3'd5,
    STATE_DRAIN         = 3'd6
  } stream_state_e;

  function automatic page_t unit_page(logic [UNIT_W-1:0] unit);
    return page_t'(32'(unit) >> DIE_W);
  endfunction

  function automatic die_t unit_die(logic [UNIT_W-1:0] unit);
    return die_t'(32'(unit) & (DIES - 1));
  endfunction

  // INITIALIZATION
  // The program table needs no sweep, because every entry is written before it is read.
  logic init_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= 1'b1;
    end
  end

  assign alloc_csr_init_done = init_done_q;

  // HOST PAGE QUEUE
  logic                           input_valid;
  logic                           input_pop;
  host_page_t                     input_head;
  logic                           input_ready;
  logic       [INPUT_COUNT_W-1:0] input_count;
  logic                           input_almost_full;
  logic                           credit_q;

  mm_fifo #(
      .WIDTH($bits(host_page_t)),
      .DEPTH(INPUT_DEPTH)
  ) u_input_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (cmd_alloc_page_valid),
      .in_ready   (input_ready),
      .in_data    (cmd_alloc_page),
      .out_valid  (input_valid),
      .out_ready  (input_pop),
      .out_data   (input_head),
      .count      (input_count),
      .almost_full(input_almost_full)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= 1'b0;
    end else begin
      credit_q <= input_pop;
    end
  end

  assign alloc_cmd_credit = credit_q;

  // STREAM STATE
  stream_state_e                           state_q        [STREAMS];
  sb_t                                     sb_q           [STREAMS];
  logic          [ UNIT_W-1:0]             unit_q         [STREAMS];
  logic          [ FILL_W-1:0]             fill_q         [STREAMS];
  prog_id_t                                prog_q         [STREAMS];
  logic          [STREAMS-1:0]             pad_request;
  logic          [STREAMS-1:0]             timed_out;
  logic          [STREAMS-1:0]             ring_due;

  // STREAM VIEWS
  logic          [STREAMS-1:0]             stream_open;
  logic          [STREAMS-1:0]             stream_placing;
  sb_t           [STREAMS-1:0]             stream_sb;
  logic          [STREAMS-1:0][UNIT_W-1:0] stream_unit;
  logic          [STREAMS-1:0][FILL_W-1:0] stream_fill;
  logic          [STREAMS-1:0]             stream_started;

  always_comb begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      stream_open[stream] = state_q[stream] inside {STATE_OPEN, STATE_SUMMARY_WAIT,
          STATE_SUMMARY_ISSUE};
      stream_placing[stream] = state_q[stream] == STATE_OPEN;
      stream_sb[stream] = sb_q[stream];
      stream_unit[stream] = unit_q[stream];
      stream_fill[stream] = fill_q[stream];
      stream_started[stream] = fill_q[stream] != '0;
    end
  end

  // FREE PROGRAM ENTRIES
  logic        [MM_PROGRAMS-1:0] free_q;
  logic                          spare_valid;
  prog_id_t                      spare;
  logic                          spare_take;
  alloc_kind_e                   spare_kind;
  alloc_kind_e [MM_PROGRAMS-1:0] prog_kind_q;
  logic        [            2:0] retire_valid;
  prog_id_t    [            2:0] retire_prog;
  stream_e     [            2:0] retire_stream;

  mm_alloc_pick #(
      .WIDTH(MM_PROGRAMS)
  ) u_free_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (free_q),
      .pick_valid(spare_valid),
      .pick_index(spare)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q <= '1;
    end else if (csr_alloc_format) begin
      free_q <= '1;
    end else begin
      if (spare_take) begin
        free_q[spare] <= 1'b0;
      end
      for (int port = 0; port < 3; port++) begin
        if (retire_valid[port]) begin
          free_q[retire_prog[port]] <= 1'b1;
        end
      end
    end
  end

  // Host streams leave the last few entries to the map stream. Otherwise host programs whose
  // compare-and-swap waits on a map miss could hold every entry while the write-back that the
  // miss needs waits for one.
  logic [MM_PROG_W:0] free_count_q;
  logic [MM_PROG_W:0] free_count_next;
  logic               host_may_take;

  always_comb begin
    free_count_next = free_count_q;
    if (spare_take) begin
      free_count_next = free_count_next - (MM_PROG_W + 1)'(1);
    end
    for (int port = 0; port < 3; port++) begin
      if (retire_valid[port]) begin
        free_count_next = free_count_next + (MM_PROG_W + 1)'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_count_q <= (MM_PROG_W + 1)'(MM_PROGRAMS);
    end else if (csr_alloc_format) begin
      free_count_q <= (MM_PROG_W + 1)'(MM_PROGRAMS);
    end else begin
      free_count_q <= free_count_next;
    end
  end

  assign host_may_take = free_count_q > (MM_PROG_W + 1)'(MAP_RESERVE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prog_kind_q <= '0;
    end else if (spare_take) begin
      prog_kind_q[spare] <= spare_kind;
    end
  end

  // CHECKPOINT IMAGE UNITS
  logic          [        2:0]             retire_image;
  sb_t                                     image_sb;
  logic                                    image_open;
  logic          [ UNIT_W-1:0]             image_next_unit;
  logic                                    image_beat_valid;
  prog_beat_t                              image_beat;
  logic                                    stream_beat_valid;
  prog_beat_t                              stream_beat;
  logic                                    fail_report_image;
  logic                                    image_answer_valid;
  logic                                    image_answer_skipped;

  // FAILED SLOTS AND HOLDS
  logic                                    replay_valid;
  alloc_replay_t                           replay_head;
  logic                                    replay_push;
  alloc_replay_t                           replay_push_data;
  // verilator lint_off UNUSEDSIGNAL
  logic                                    replay_taken;  // watched by the bound checker
  sb_t                                     replay_taken_sb;
  // verilator lint_on UNUSEDSIGNAL
  logic          [STREAMS-1:0]             replay_owns;  // failed slots go ahead of new ones
  logic          [STREAMS-1:0]             replay_offer;  // stream of the offered head
  logic          [STREAMS-1:0]             stream_hold;
  logic          [STREAMS-1:0]             stream_owed;
  logic          [STREAMS-1:0][       3:0] stream_planes;
  logic          [STREAMS-1:0][FILL_W-1:0] slot_position;
  logic          [STREAMS-1:0][FILL_W-1:0] fill_after;
  logic          [STREAMS-1:0]             unit_completes;
  logic                                    fail_report_stall;
  stream_e                                 fail_report_stream;
  logic                                    fail_report_held;

  // QUEUE ROOM
  logic                                    issue_room;
  logic                                    summary_room;
  logic                                    queues_room;
  logic          [        3:0]             summary_idle;
  logic          [STREAMS-1:0]             summary_quiet;

  assign queues_room = issue_room && summary_room;

  // ACTION CHOICE
  // One action per cycle, in this order: a pad, a summary unit, a map page, a GC slot, a host page.
  logic    [STREAMS-1:0] pad_due;
  logic    [STREAMS-1:0] summary_due;
  logic                  act_pad;
  logic    [STREAMS-1:0] skip_due;
  logic                  act_skip;
  logic                  act_summary;
  logic    [        1:0] act_stream;
  stream_e               host_stream;
  logic                  host_stream_ok;
  logic                  map_completes;
  logic                  gc_completes;
  logic                  host_completes;
  logic                  map_relocate_valid;
  logic                  map_writeback_valid;
  logic                  gc_data_valid;
  logic                  map_can;
  logic                  gc_can;
  logic                  host_can;
  logic                  act_map;
  logic                  act_relocate;
  logic                  act_gc;
  logic                  act_host;
  logic                  replay_completes;
  logic                  replay_can;
  logic                  act_replay;
  logic                  act_image;

  always_comb begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      pad_due[stream] = (state_q[stream] == STATE_OPEN) && (fill_q[stream] != '0) &&
          !stream_hold[stream] &&
          (pad_request[stream] || timed_out[stream] || ring_due[stream]);
      summary_due[stream] = (state_q[stream] == STATE_SUMMARY_ISSUE) && !stream_hold[stream] &&
          (stream_planes[stream] != '0) && ((stream == int'(STREAM_MAP)) || host_may_take);
      skip_due[stream] = (((state_q[stream] == STATE_OPEN) && (fill_q[stream] == '0)) ||
          (state_q[stream] == STATE_SUMMARY_ISSUE)) && (stream_planes[stream] == '0) &&
          !stream_hold[stream];
    end
  end

  always_comb begin
    act_pad     = 1'b0;
    act_summary = 1'b0;
    act_stream  = '0;
    if (queues_room) begin
      for (int stream = STREAMS - 1; stream >= 0; stream--) begin
        if (pad_due[stream] || skip_due[stream]) begin
          act_pad    = 1'b1;
          act_stream = 2'(stream);
        end
      end
    end
    if (!act_pad && issue_room && spare_valid) begin
      for (int stream = STREAMS - 1; stream >= 0; stream--) begin
        if (summary_due[stream]) begin
          act_summary = 1'b1;
          act_stream  = 2'(stream);
        end
      end
    end
  end

  // A unit whose die has no plane left is passed over like an empty pad, and no program is issued
  assign act_skip = act_pad && skip_due[act_stream];

  assign host_stream = input_head.stream;
  assign host_stream_ok = (host_stream == STREAM_HOT) || (host_stream == STREAM_COLD);

  assign map_completes = unit_completes[STREAM_MAP];
  assign gc_completes = unit_completes[STREAM_GC];
  assign host_completes = unit_completes[host_stream];
  assign replay_completes = unit_completes[replay_head.stream];

  // A map relocation goes ahead of a write-back, and the hold stops write-backs only
  assign map_relocate_valid = gc_alloc_page_valid && gc_alloc_page.map;
  assign map_writeback_valid = mshr_alloc_wb_valid && !gc_alloc_map_hold;
  assign gc_data_valid = gc_alloc_page_valid && !gc_alloc_page.map;

  assign map_can = (state_q[STREAM_MAP] == STATE_OPEN) && !stream_hold[STREAM_MAP] &&
      (stream_planes[STREAM_MAP] != '0) &&
      !replay_owns[STREAM_MAP] && ((fill_q[STREAM_MAP] != '0) || spare_valid) &&
      (!map_completes || queues_room);
  assign gc_can = (state_q[STREAM_GC] == STATE_OPEN) && !stream_hold[STREAM_GC] &&
      (stream_planes[STREAM_GC] != '0) &&
      !replay_owns[STREAM_GC] && ((fill_q[STREAM_GC] != '0) || (spare_valid && host_may_take)) &&
      (!gc_completes || queues_room);
  assign host_can = host_stream_ok && (state_q[host_stream] == STATE_OPEN) &&
      !stream_hold[host_stream] && !replay_owns[host_stream] &&
      (stream_planes[host_stream] != '0) &&
      ((fill_q[host_stream] != '0) || (spare_valid && host_may_take)) &&
      (!host_completes || queues_room);
  assign replay_can = replay_valid && (state_q[replay_head.stream] == STATE_OPEN) &&
      !stream_hold[replay_head.stream] && (stream_planes[replay_head.stream] != '0) &&
      ((fill_q[replay_head.stream] != '0) ||
      (spare_valid && ((replay_head.stream == STREAM_MAP) || host_may_take))) &&
      (!replay_completes || queues_room);

  // An image unit goes ahead of every placement. The image holds about 300 units at most, so the
  // streams lose little, and the map stream keeps its reserved program entries.
  assign act_image = !act_pad && !act_summary && ckpt_alloc_image_valid && issue_room &&
      spare_valid && host_may_take;
  assign ckpt_alloc_image_ready = act_image;

  assign act_replay = !act_pad && !act_summary && !act_image && replay_can;
  assign act_map = !act_pad && !act_summary && !act_image && !act_replay &&
      (map_relocate_valid || map_writeback_valid) && map_can;
  assign act_relocate = act_map && map_relocate_valid;
  assign act_gc = !act_pad && !act_summary && !act_image && !act_replay && !act_map &&
      gc_data_valid && gc_can;
  assign act_host = !act_pad && !act_summary && !act_image && !act_replay && !act_map && !act_gc &&
      input_valid && host_can;

  assign mshr_alloc_wb_ready = act_map && !map_relocate_valid;
  assign gc_alloc_page_ready = act_relocate || act_gc;
  assign input_pop = act_host;

  // SLOT PLACEMENT
  logic                     place;
  stream_e                  place_stream;
  logic        [FILL_W-1:0] place_fill;
  logic        [FILL_W-1:0] place_fill_next;
  logic                     place_new_unit;
  logic                     place_completes;
  alloc_slot_t              place_record;
  logic                     place_relocate;
  ppa_t                     place_old_ppa;

  assign place = act_replay || act_map || act_gc || act_host;
  assign place_stream = act_replay ? replay_head.stream :
      (act_map ? STREAM_MAP : (act_gc ? STREAM_GC : host_stream));
  assign place_fill = fill_q[place_stream];
  assign place_fill_next = fill_after[place_stream];
  assign place_new_unit = place_fill == '0;
  assign place_completes = place && unit_completes[place_stream];

  // A relocated page keeps its own version and names its first GC buffer frame in aux
  assign place_relocate = act_replay ? replay_head.gc : (act_relocate || act_gc);
  assign place_old_ppa = act_replay ? replay_head.old_ppa : gc_alloc_page.old_ppa;

  always_comb begin
    if (act_replay) begin
      place_record = replay_head.slot;
    end else if (place_relocate) begin
      place_record = '{
          id: gc_alloc_page.id,
          version: gc_alloc_page.version,
          aux: MM_WB_SLOT_W'(gc_alloc_page.frame)
      };
    end else if (act_map) begin
      place_record = '{
          id: MM_LPN_W'(mshr_alloc_wb.mpn),
          version: mshr_alloc_wb.stamp,
          aux: MM_WB_SLOT_W'(mshr_alloc_wb.cslot)
      };
    end else begin
      place_record = '{id: input_head.lpn, version: input_head.version, aux: input_head.slot};
    end
  end


  // UNIT FINALIZATION
  logic                        finalize;
  stream_e                     final_stream;
  logic           [FILL_W-1:0] final_fill;
  logic                        unit_write;
  logic                        table_write;  // a stream unit or an image unit
  stream_e                     unit_stream;
  logic                        summary_push;
  alloc_summary_t              summary_job;

  assign finalize = act_pad || place_completes;
  assign final_stream = act_pad ? stream_e'(act_stream) : place_stream;
  assign final_fill = act_pad ? fill_q[act_stream] : FULL;

  assign unit_stream = finalize ? final_stream : stream_e'(act_stream);
  assign unit_write = finalize || act_summary;
  assign table_write = unit_write || act_image;

  // UNIT WRITE CANDIDATES
  // The unit that a placement completes is formed for every stream from flops alone, and the late
  // placement choice only picks one at the end. A pad or a summary unit does not wait on the late
  // inputs.
  logic        [STREAMS-1:0]       completes_onehot;
  logic        [STREAMS-1:0]       stream_place;
  logic        [STREAMS-1:0][31:0] stream_id;
  prog_id_t    [STREAMS-1:0]       complete_prog;
  alloc_unit_t                     complete_unit    [STREAMS];
  prog_id_t                        own_write_addr;
  alloc_unit_t                     own_write_data;
  prog_id_t                        unit_write_addr;
  alloc_unit_t                     unit_write_data;

  always_comb begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      completes_onehot[stream] = unit_completes[stream] && stream_place[stream];
      complete_prog[stream] = (fill_q[stream] == '0) ? spare : prog_q[stream];
      complete_unit[stream] = '{
          stream: stream_e'(stream),
          sb: sb_q[stream],
          page: unit_page(unit_q[stream]),
          die: unit_die(unit_q[stream]),
          fill: FULL,
          planes: stream_planes[stream]
      };
    end
  end

  assign own_write_addr = act_pad ? prog_q[act_stream] : spare;
  assign own_write_data = '{
          stream: stream_e'(act_stream),
          sb: sb_q[act_stream],
          page: unit_page(unit_q[act_stream]),
          die: unit_die(unit_q[act_stream]),
          fill: act_pad ? fill_q[act_stream] : '0,
          planes: stream_planes[act_stream]
      };

  // An image unit is full, and mm_alloc_image turns its beats past the image end into pads
  always_comb begin
    unit_write_addr = '0;
    unit_write_data = '0;
    if (act_image) begin
      unit_write_addr = spare;
      unit_write_data = '{
          stream: STREAM_HOT,
          sb: ckpt_alloc_image.sb,
          page: ckpt_alloc_image.page,
          die: ckpt_alloc_image.die,
          fill: FULL,
          planes: 4'((1 << PLANES) - 1)
      };
    end
    if (act_pad || act_summary) begin
      unit_write_addr = own_write_addr;
      unit_write_data = own_write_data;
    end
    for (int stream = 0; stream < STREAMS; stream++) begin
      if (completes_onehot[stream]) begin
        unit_write_addr = unit_write_addr | complete_prog[stream];
        unit_write_data = unit_write_data | complete_unit[stream];
      end
    end
  end

  // PROGRAM ENTRY ALLOCATION
  assign spare_take = (place && place_new_unit) || act_summary || act_image;
  assign spare_kind = act_image ? ALLOC_KIND_IMAGE : (act_summary ? ALLOC_KIND_SUMMARY :
      ((place_stream == STREAM_MAP) ? ALLOC_KIND_MAP : ALLOC_KIND_DATA));

  // SUPERBLOCK TAKE AND CLOSE
  logic      [STREAMS-1:0] demand;
  logic      [STREAMS-1:0] stream_take;
  logic      [STREAMS-1:0] stream_drain;
  logic                    take_load;
  logic      [        1:0] take_pick;
  logic                    close_go;
  logic      [        1:0] close_pick;
  logic                    close_valid;
  sb_t                     close_sb;
  stream_e                 close_stream;
  logic                    grant_valid;
  sb_grant_t               grant;
  stream_e                 close_out_stream;
  logic                    map_closing;
  logic                    close_idle;
  logic                    journal_idle;

  always_comb begin
    demand = '0;
    demand[STREAM_HOT] = input_valid && (host_stream == STREAM_HOT);
    demand[STREAM_COLD] = input_valid && (host_stream == STREAM_COLD);
    demand[STREAM_GC] = gc_data_valid;
    demand[STREAM_MAP] = map_relocate_valid || map_writeback_valid;
    demand = demand | replay_owns;
  end

  always_comb begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      stream_take[stream]  = state_q[stream] == STATE_TAKE;
      stream_drain[stream] = state_q[stream] == STATE_DRAIN;
    end
  end

  mm_alloc_close u_close (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .stream_take                (stream_take),
      .stream_drain               (stream_drain),
      .stream_owed                (stream_owed),
      .stream_sb                  (stream_sb),
      .take_load                  (take_load),
      .take_pick                  (take_pick),
      .alloc_blk_take_valid       (alloc_blk_take_valid),
      .alloc_blk_take_ready       (alloc_blk_take_ready),
      .alloc_blk_take             (alloc_blk_take),
      .close_go                   (close_go),
      .close_pick                 (close_pick),
      .close_valid                (close_valid),
      .close_stream               (close_stream),
      .close_sb                   (close_sb),
      .close_out_valid            (alloc_blk_close_valid),
      .close_out_stream           (close_out_stream),
      .map_closing                (map_closing),
      .alloc_gtd_update_valid     (alloc_gtd_update_valid),
      .alloc_gtd_update_ready     (alloc_gtd_update_ready),
      .gtd_alloc_update_done_valid(gtd_alloc_update_done_valid),
      .spare_take                 (spare_take && !act_image),
      .act_summary                (act_summary),
      .act_stream                 (act_stream),
      .place_stream               (place_stream),
      .retire_valid               (retire_valid & ~retire_image),
      .retire_stream              (retire_stream),
      .idle                       (close_idle)
  );

  // A stream uses its superblock only after the open record is acknowledged, and mm_blk sees the
  // close only after the close record is acknowledged.
  mm_alloc_journal u_journal (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .grant_in_valid        (blk_alloc_grant_valid),
      .grant_in              (blk_alloc_grant),
      .close_in_valid        (close_valid),
      .close_in_stream       (close_stream),
      .close_in_sb           (close_sb),
      .grant_out_valid       (grant_valid),
      .grant_out             (grant),
      .close_out_valid       (alloc_blk_close_valid),
      .close_out_stream      (close_out_stream),
      .close_out_sb          (alloc_blk_close),
      .alloc_ckpt_event_valid(alloc_ckpt_event_valid),
      .alloc_ckpt_event_ready(alloc_ckpt_event_ready),
      .alloc_ckpt_event      (alloc_ckpt_event),
      .ckpt_alloc_event_ack  (ckpt_alloc_event_ack),
      .ckpt_alloc_open_hold  (ckpt_alloc_open_hold),
      .idle                  (journal_idle)
  );

  // PER-STREAM REGISTERS
  // A format drops the open superblocks of the old pool, and each stream takes a new one at its
  // next demand. The format waits until no stream holds a placed slot.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        state_q[stream] <= STATE_NONE;
      end
    end else if (csr_alloc_format) begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        state_q[stream] <= STATE_NONE;
      end
    end else begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        case (state_q[stream])
          STATE_NONE: begin
            if (demand[stream] && init_done_q &&
                !((stream == int'(STREAM_MAP)) && map_closing)) begin
              state_q[stream] <= STATE_TAKE;
            end
          end
          STATE_TAKE: begin
            if (take_load && (take_pick == 2'(stream))) begin
              state_q[stream] <= STATE_GRANT_WAIT;
            end
          end
          STATE_GRANT_WAIT: begin
            if (grant_valid && (grant.stream == stream_e'(stream))) begin
              state_q[stream] <= STATE_OPEN;
            end
          end
          STATE_OPEN: begin
            if (finalize && (final_stream == stream_e'(stream)) &&
                (unit_q[stream] == UNIT_W'(DATA_UNITS - 1))) begin
              state_q[stream] <= STATE_SUMMARY_WAIT;
            end
          end
          STATE_SUMMARY_WAIT: begin
            if (summary_quiet[stream]) begin
              state_q[stream] <= STATE_SUMMARY_ISSUE;
            end
          end
          STATE_SUMMARY_ISSUE: begin
            if ((act_summary || act_skip) && (act_stream == 2'(stream)) &&
                (unit_q[stream] == UNIT_W'(UNITS - 1))) begin
              state_q[stream] <= STATE_DRAIN;
            end
          end
          STATE_DRAIN: begin
            if (close_go && (close_pick == 2'(stream))) begin
              state_q[stream] <= STATE_NONE;
            end
          end
          default: begin
            state_q[stream] <= STATE_NONE;
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      if (grant_valid && (grant.stream == stream_e'(stream))) begin
        sb_q[stream] <= grant.sb;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        unit_q[stream] <= '0;
        fill_q[stream] <= '0;
      end
    end else if (csr_alloc_format) begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        unit_q[stream] <= '0;
        fill_q[stream] <= '0;
      end
    end else begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        if (grant_valid && (grant.stream == stream_e'(stream))) begin
          unit_q[stream] <= '0;
        end else if (unit_write && (unit_stream == stream_e'(stream))) begin
          unit_q[stream] <= unit_q[stream] + UNIT_W'(1);
        end
        if (finalize && (final_stream == stream_e'(stream))) begin
          fill_q[stream] <= '0;
        end else if (place && (place_stream == stream_e'(stream))) begin
          fill_q[stream] <= place_fill_next;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (place && place_new_unit) begin
      prog_q[place_stream] <= spare;
    end
  end

  // Each stream takes its own source, so the late action choice only enables its slot writes
  always_comb begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      if (stream == int'(STREAM_MAP)) begin
        stream_place[stream] = act_map;
        stream_id[stream] = map_relocate_valid ? 32'(gc_alloc_page.id) :
            32'(MM_LPN_W'(mshr_alloc_wb.mpn));
      end else if (stream == int'(STREAM_GC)) begin
        stream_place[stream] = act_gc;
        stream_id[stream] = 32'(gc_alloc_page.id);
      end else begin
        stream_place[stream] = act_host && (host_stream == stream_e'(stream));
        stream_id[stream] = 32'(input_head.lpn);
      end
      if (replay_offer[stream]) begin
        stream_place[stream] = act_replay;
        stream_id[stream] = 32'(replay_head.slot.id);
      end
    end
  end

  // SLOT IDS AND SUMMARY JOBS
  logic slot_write_q;
  logic [SLOT_ADDR_W-1:0] slot_write_addr_q;
  alloc_slot_t slot_write_data_q;
  logic slot_write_gc_q;
  ppa_t slot_write_old_ppa_q;
  ring_epoch_t slot_write_epoch_q;
  logic [1:0] summary_count;
  // verilator lint_off UNUSEDSIGNAL
  logic summary_in_ready;  // watched by the bound checker
  // verilator lint_on UNUSEDSIGNAL

  mm_alloc_slot #(
      .CHANNELS(CHANNELS),
      .WAYS(WAYS),
      .PLANES(PLANES),
      .PAGES_PER_BLOCK(PAGES_PER_BLOCK)
  ) u_slot (
      .clk                 (clk),
      .rst_n               (rst_n),
      .stream_place        (stream_place),
      .stream_id           (stream_id),
      .stream_slot         (slot_position),
      .stream_prog         (complete_prog),
      .place               (place),
      .place_record        (place_record),
      .place_relocate      (place_relocate),
      .place_old_ppa       (place_old_ppa),
      .place_epoch         (act_replay ? replay_head.ring_epoch : input_head.ring_epoch),
      .slot_write_q        (slot_write_q),
      .slot_write_addr_q   (slot_write_addr_q),
      .slot_write_data_q   (slot_write_data_q),
      .slot_write_gc_q     (slot_write_gc_q),
      .slot_write_old_ppa_q(slot_write_old_ppa_q),
      .slot_write_epoch_q  (slot_write_epoch_q),
      .finalize            (finalize),
      .final_stream        (final_stream),
      .final_fill          (final_fill),
      .final_unit          (unit_q[final_stream]),
      .final_planes        (stream_planes[final_stream]),
      .summary_idle        (summary_idle),
      .summary_count       (summary_count),
      .summary_push        (summary_push),
      .summary_job         (summary_job),
      .summary_room        (summary_room),
      .summary_quiet       (summary_quiet)
  );

  // PAD REQUESTS
  logic               host_release_valid;
  ring_epoch_t        host_release_epoch;
  // verilator lint_off UNUSEDSIGNAL
  logic               release_valid;  // watched by the bound checker
  logic        [31:0] release_count;
  // verilator lint_on UNUSEDSIGNAL

  mm_alloc_pad u_pad (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .pad_timeout           (cfg.pad_timeout),
      .gc_alloc_moving       (gc_alloc_moving),
      .cmd_alloc_flush       (cmd_alloc_flush),
      .input_push            (cmd_alloc_page_valid && input_ready),
      .input_pop             (input_pop),
      .input_count           (input_count),
      .alloc_cmd_ring_epoch  (alloc_cmd_ring_epoch),
      .cmd_alloc_accept_valid(cmd_alloc_accept_valid),
      .cmd_alloc_accept      (cmd_alloc_accept),
      .host_release_valid    (host_release_valid),
      .host_release_epoch    (host_release_epoch),
      .stream_fill           (stream_fill),
      .finalize              (finalize),
      .final_stream          (final_stream),
      .place                 (place),
      .place_stream          (place_stream),
      .place_new_unit        (place_new_unit),
      .act_host              (act_host),
      .host_stream           (host_stream),
      .host_epoch            (input_head.ring_epoch),
      .act_replay            (act_replay),
      .replay_stream         (replay_head.stream),
      .replay_epoch          (replay_head.ring_epoch),
      .pad_request           (pad_request),
      .timed_out             (timed_out),
      .ring_due              (ring_due),
      .release_valid         (release_valid),
      .release_count         (release_count)
  );

  // PROGRAM ISSUE
  logic        unit_issue_q;
  prog_id_t    unit_write_addr_q;
  alloc_unit_t unit_write_data_q;
  // verilator lint_off UNUSEDSIGNAL
  logic        issue_push;  // watched by the bound checker
  logic        issue_in_ready;
  // verilator lint_on UNUSEDSIGNAL

  mm_alloc_issue #(
      .PLANES(PLANES)
  ) u_issue (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .unit_write            (table_write),
      .unit_skip             (act_skip),
      .unit_image            (act_image),
      .unit_write_addr       (unit_write_addr),
      .unit_write_data       (unit_write_data),
      .unit_issue_q          (unit_issue_q),
      .unit_write_addr_q     (unit_write_addr_q),
      .unit_write_data_q     (unit_write_data_q),
      .issue_room            (issue_room),
      .issue_push            (issue_push),
      .issue_in_ready        (issue_in_ready),
      .alloc_sched_prog_valid(alloc_sched_prog_valid),
      .alloc_sched_prog_ready(alloc_sched_prog_ready),
      .alloc_sched_prog      (alloc_sched_prog),
      .alloc_csr_stat        (alloc_csr_stat)
  );

  // SUMMARY WRITES
  mm_alloc_summary #(
      .CHANNELS(CHANNELS),
      .WAYS(WAYS),
      .PLANES(PLANES),
      .PAGES_PER_BLOCK(PAGES_PER_BLOCK)
  ) u_summary (
      .clk                (clk),
      .rst_n              (rst_n),
      .summary_base       (cfg.summary_base),
      .job_valid          (summary_push),
      .job_ready          (summary_in_ready),
      .job                (summary_job),
      .job_count          (summary_count),
      .stream_idle        (summary_idle),
      .alloc_dram_aw_valid(alloc_dram_aw_valid),
      .alloc_dram_aw_ready(alloc_dram_aw_ready),
      .alloc_dram_aw      (alloc_dram_aw),
      .alloc_dram_w_valid (alloc_dram_w_valid),
      .alloc_dram_w_ready (alloc_dram_w_ready),
      .alloc_dram_w       (alloc_dram_w),
      .dram_alloc_b_valid (dram_alloc_b_valid),
      .dram_alloc_b       (dram_alloc_b)
  );

  assign alloc_dram_ar_valid = 1'b0;
  assign alloc_dram_ar = '0;

  // BEAT LOOKUP
  assign sched_alloc_beat_req_ready = init_done_q;

  mm_alloc_beat #(
      .CHANNELS(CHANNELS),
      .WAYS(WAYS),
      .PLANES(PLANES),
      .PAGES_PER_BLOCK(PAGES_PER_BLOCK)
  ) u_beat (
      .clk              (clk),
      .rst_n            (rst_n),
      .wb_base          (cfg.wb_base),
      .cache_base       (cfg.cache_base),
      .summary_base     (cfg.summary_base),
      .slot_write       (slot_write_q),
      .slot_write_addr  (slot_write_addr_q),
      .slot_write_data  (slot_write_data_q),
      .slot_write_gc    (slot_write_gc_q),
      .unit_write       (unit_issue_q),
      .unit_write_addr  (unit_write_addr_q),
      .unit_write_data  (unit_write_data_q),
      .prog_kind        (prog_kind_q),
      .beat_request     (sched_alloc_beat_req_valid && init_done_q),
      .beat_request_data(sched_alloc_beat_req),
      .beat_valid       (stream_beat_valid),
      .beat_data        (stream_beat)
  );

  // CHECKPOINT IMAGE
  // Image programs retire through the summary port of the completion engine, and they are no
  // stream's programs in flight.

  mm_alloc_image #(
      .CHANNELS(CHANNELS),
      .WAYS(WAYS),
      .PLANES(PLANES),
      .PAGES_PER_BLOCK(PAGES_PER_BLOCK),
      .SUPERBLOCKS(SUPERBLOCKS),
      .LOGICAL_PAGES(LOGICAL_PAGES)
  ) u_image (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .format                     (csr_alloc_format),
      .dir_base                   (cfg.dir_base),
      .blk_base                   (cfg.blk_base),
      .take                       (act_image),
      .take_prog                  (spare),
      .take_unit                  (ckpt_alloc_image),
      .prog_kind                  (prog_kind_q),
      .retire_prog                (retire_prog),
      .retire_image               (retire_image),
      .image_open                 (image_open),
      .image_sb                   (image_sb),
      .image_next_unit            (image_next_unit),
      .beat_request               (sched_alloc_beat_req_valid && init_done_q),
      .beat_request_data          (sched_alloc_beat_req),
      .beat_valid                 (image_beat_valid),
      .beat_data                  (image_beat),
      .sched_alloc_prog_done_valid(sched_alloc_prog_done_valid),
      .sched_alloc_prog_done      (sched_alloc_prog_done),
      .report_valid               (alloc_fail_prog_valid && fail_report_image),
      .answer_valid               (image_answer_valid),
      .answer_skipped             (image_answer_skipped),
      .alloc_ckpt_image_done_valid(alloc_ckpt_image_done_valid),
      .alloc_ckpt_image_failed    (alloc_ckpt_image_failed),
      .alloc_ckpt_image_fail_busy (alloc_ckpt_image_fail_busy),
      .alloc_ckpt_image_no_spare  (alloc_ckpt_image_no_spare)
  );

  assign alloc_sched_beat_valid = stream_beat_valid;
  assign alloc_sched_beat = image_beat_valid ? image_beat : stream_beat;

  // COMPLETION
  mm_alloc_done #(
      .CHANNELS(CHANNELS),
      .WAYS(WAYS),
      .PLANES(PLANES),
      .PAGES_PER_BLOCK(PAGES_PER_BLOCK)
  ) u_done (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .slot_write                 (slot_write_q),
      .slot_write_addr            (slot_write_addr_q),
      .slot_write_data            (slot_write_data_q),
      .slot_write_gc              (slot_write_gc_q),
      .slot_write_old_ppa         (slot_write_old_ppa_q),
      .slot_write_ring_epoch      (slot_write_epoch_q),
      .unit_write                 (unit_issue_q),
      .unit_write_addr            (unit_write_addr_q),
      .unit_write_data            (unit_write_data_q),
      .prog_kind                  (prog_kind_q),
      .sched_alloc_prog_done_valid(sched_alloc_prog_done_valid),
      .sched_alloc_prog_done      (sched_alloc_prog_done),
      .alloc_xlt_req_valid        (alloc_xlt_req_valid),
      .alloc_xlt_req_ready        (alloc_xlt_req_ready),
      .alloc_xlt_req              (alloc_xlt_req),
      .xlt_alloc_rsp_valid        (xlt_alloc_rsp_valid),
      .xlt_alloc_rsp              (xlt_alloc_rsp),
      .alloc_xlt_release_valid    (alloc_xlt_release_valid),
      .alloc_xlt_release_ready    (alloc_xlt_release_ready),
      .alloc_xlt_release          (alloc_xlt_release),
      .host_release_valid         (host_release_valid),
      .host_release_epoch         (host_release_epoch),
      .alloc_gtd_update_valid     (alloc_gtd_update_valid),
      .alloc_gtd_update_ready     (alloc_gtd_update_ready),
      .alloc_gtd_update           (alloc_gtd_update),
      .alloc_gc_done_valid        (alloc_gc_done_valid),
      .alloc_gc_done              (alloc_gc_done),
      .replay_push                (replay_push),
      .replay_push_data           (replay_push_data),
      .replay_taken               (replay_taken),
      .replay_taken_sb            (replay_taken_sb),
      .retire_valid               (retire_valid),
      .retire_prog                (retire_prog),
      .retire_stream              (retire_stream)
  );

  // FAILED PROGRAMS
  mm_alloc_fail #(
      .CHANNELS(CHANNELS),
      .WAYS(WAYS),
      .PLANES(PLANES),
      .PAGES_PER_BLOCK(PAGES_PER_BLOCK)
  ) u_fail (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .unit_write                 (table_write && !act_skip),
      .unit_write_image           (act_image),
      .image_sb                   (image_sb),
      .image_unit                 (image_next_unit),
      .image_open                 (image_open),
      .unit_write_addr            (unit_write_addr),
      .unit_write_data            (unit_write_data),
      .stream_open                (stream_open),
      .stream_sb                  (stream_sb),
      .stream_unit                (stream_unit),
      .stream_started             (stream_started),
      .sched_alloc_prog_done_valid(sched_alloc_prog_done_valid),
      .sched_alloc_prog_done      (sched_alloc_prog_done),
      .alloc_fail_prog_valid      (alloc_fail_prog_valid),
      .alloc_fail_prog            (alloc_fail_prog),
      .alloc_fail_stream          (fail_report_stream),
      .alloc_fail_held            (fail_report_held),
      .alloc_fail_image           (fail_report_image),
      .report_stall               (fail_report_stall)
  );

  // REPEATED PROGRAMS
  mm_alloc_replay #(
      .CHANNELS(CHANNELS),
      .WAYS(WAYS),
      .PLANES(PLANES),
      .PAGES_PER_BLOCK(PAGES_PER_BLOCK)
  ) u_replay (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .replay_push            (replay_push),
      .replay_push_data       (replay_push_data),
      .replay_valid           (replay_valid),
      .replay_head            (replay_head),
      .replay_pop             (act_replay),
      .replay_owns            (replay_owns),
      .replay_offer           (replay_offer),
      .report_stall           (fail_report_stall),
      .report_valid           (alloc_fail_prog_valid),
      .report                 (alloc_fail_prog),
      .report_stream          (fail_report_stream),
      .report_held            (fail_report_held),
      .report_image           (fail_report_image),
      .image_answer_valid     (image_answer_valid),
      .image_answer_skipped   (image_answer_skipped),
      .fail_alloc_answer_valid(fail_alloc_answer_valid),
      .fail_alloc_answer      (fail_alloc_answer),
      .stream_open            (stream_open),
      .stream_placing         (stream_placing),
      .stream_sb              (stream_sb),
      .stream_unit            (stream_unit),
      .stream_fill            (stream_fill),
      .unit_write             (unit_write),
      .unit_stream            (unit_stream),
      .grant_valid            (blk_alloc_grant_valid),
      .grant_stream           (blk_alloc_grant.stream),
      .stream_hold            (stream_hold),
      .stream_owed            (stream_owed),
      .stream_planes          (stream_planes),
      .stream_slot            (slot_position),
      .stream_fill_next       (fill_after),
      .stream_completes       (unit_completes)
  );

  // FORMAT WAIT
  // A format is released only once every slot placed before it has been programmed and answered,
  // every failed program has its remap, and every open and close record is acknowledged. None of
  // this waits for CTRL.enable, and a partly filled unit is padded within PAD_TIMEOUT.
  logic [STREAMS-1:0] stream_settled;

  always_comb begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      stream_settled[stream] = state_q[stream] == STATE_NONE ||
          (state_q[stream] == STATE_OPEN && fill_q[stream] == '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_csr_settled <= 1'b0;
    end else begin
      alloc_csr_settled <= &stream_settled && &summary_idle && stream_hold == '0 &&
          stream_owed == '0 && free_count_q == (MM_PROG_W + 1)'(MM_PROGRAMS) && close_idle &&
          journal_idle && !replay_valid && !input_valid && !alloc_fail_prog_valid &&
          !alloc_ckpt_image_fail_busy;
    end
  end

  // UNUSED INPUTS
  logic unused_inputs;
  assign unused_inputs = ^{alloc_dram_ar_ready, dram_alloc_r_valid, dram_alloc_r, input_ready,
      input_almost_full, 32'(SUPERBLOCKS), cfg.enable,
      cfg.gc_base, cfg.journal_base, cfg.wb_slots, cfg.cold_pages,
      cfg.dirty_ways, cfg.free_low, cfg.free_critical, cfg.die_cap, cfg.wear_threshold,
      cfg.cache_ways, cfg.cache_set_bits, cfg.journal_size, cfg.journal_high, cfg.ckpt_closes,
      cfg.spare_limit};

endmodule
