// One geometry of the allocator with models of mm_cmd, mm_mshr, mm_gc, mm_blk, mm_sched, mm_xlt,
// mm_gtd and the DRAM.
module tb_alloc_harness
  import mm_pkg::*;
#(
    parameter int unsigned CHANNELS = 4,
    parameter int unsigned WAYS = 1,
    parameter int unsigned PLANES = 4,
    parameter int unsigned PAGES_PER_BLOCK = 4,
    parameter int unsigned SUPERBLOCKS = 64
) (
    input  logic        clk,
    input  logic        run,
    output int unsigned errors,
    output logic        finished
);

  // GEOMETRY, FROM THE SUPERBLOCK LAYOUT
  localparam int unsigned DIES = CHANNELS * WAYS;
  localparam int unsigned UNIT_SLOTS = PLANES * 4;
  localparam int unsigned UNITS = DIES * PAGES_PER_BLOCK;
  localparam int unsigned SLOTS_PER_SB = UNITS * UNIT_SLOTS;
  localparam int unsigned SUMMARY_UNITS_CEIL = (SLOTS_PER_SB * 4 + 4096 * UNIT_SLOTS - 1) /
      (4096 * UNIT_SLOTS);
  localparam int unsigned SUMMARY_UNITS = (SUMMARY_UNITS_CEIL > 0) ? SUMMARY_UNITS_CEIL : 1;
  localparam int unsigned DATA_UNITS = UNITS - SUMMARY_UNITS;
  localparam int unsigned CREDITS = MM_ALLOC_CREDITS;
  localparam longint unsigned WB_BASE = 64'h10_0000_0000;
  localparam longint unsigned CACHE_BASE = 64'h20_0000_0000;
  localparam longint unsigned SUMMARY_BASE = 64'h30_0000_0000;
  localparam longint unsigned GC_FRAME_BASE = 64'h40_0000_0000 >> 12;
  localparam int unsigned GC_FRAMES = MM_GC_FRAMES;
  localparam longint unsigned SUMMARY_STRIDE = (longint'(SLOTS_PER_SB) * 4 + 4095) / 4096 * 4096;
  localparam int unsigned KIND_DATA = 0;
  localparam int unsigned KIND_MAP = 1;
  localparam int unsigned KIND_SUMMARY = 2;
  localparam int unsigned PAD_OFF = 65535;

  // SETTINGS
  int unsigned    seed;
  int unsigned    host_pages;
  int unsigned    map_pages;
  int unsigned    host_rate;
  int unsigned    map_rate;
  int unsigned    cold_percent;
  int unsigned    ready_percent;
  int unsigned    flush_rate;
  int unsigned    pad_timeout;
  int unsigned    reset_at;
  int unsigned    fail_percent;
  int unsigned    max_cycles;
  int unsigned    pad_upper;
  int unsigned    done_delay;
  int unsigned    quiet_flush;
  int unsigned    hold_answers;
  int unsigned    gc_pages;
  int unsigned    gc_rate;
  int unsigned    gc_map_percent;
  int unsigned    lost_percent;
  int unsigned    cas_delay;
  int unsigned    gtd_delay;
  int unsigned    hold_percent;
  int unsigned    min_closes;
  int unsigned    ring_hold;  // keep the oldest accepted page back, so no unit is the oldest
  int unsigned    ring_bound;  // cycles the oldest unreleased page may wait once handed over
  int unsigned    max_command;
  int unsigned    shuffle;
  int unsigned    prog_fail;  // per thousand data and map programs, one plane fails
  int unsigned    summary_fail;  // per thousand summary programs, one plane fails
  int unsigned    skip_percent;  // failed planes that mm_fail answers as out of spares
  int unsigned    answer_delay;

  // DUT PORTS
  logic           rst_n;
  cfg_t           cfg;
  logic           cmd_alloc_page_valid;
  host_page_t     cmd_alloc_page;
  logic           alloc_cmd_credit;
  logic           cmd_alloc_flush;
  ring_epoch_t    alloc_cmd_ring_epoch;
  logic           cmd_alloc_accept_valid;
  ring_accept_t   cmd_alloc_accept;
  logic           alloc_xlt_req_valid;
  logic           alloc_xlt_req_ready;
  xlt_req_t       alloc_xlt_req;
  logic           xlt_alloc_rsp_valid;
  xlt_rsp_t       xlt_alloc_rsp;
  logic           alloc_xlt_release_valid;
  logic           alloc_xlt_release_ready;
  wb_release_t    alloc_xlt_release;
  logic           mshr_alloc_wb_valid;
  logic           mshr_alloc_wb_ready;
  map_wb_t        mshr_alloc_wb;
  logic           alloc_gtd_update_valid;
  logic           alloc_gtd_update_ready;
  map_update_t    alloc_gtd_update;
  logic           gtd_alloc_update_done_valid;
  logic           gc_alloc_page_valid;
  logic           gc_alloc_page_ready;
  gc_page_t       gc_alloc_page;
  logic           alloc_gc_done_valid;
  gc_page_done_t  alloc_gc_done;
  logic           gc_alloc_map_hold;
  logic [    1:0] gc_alloc_moving = '0;  // no victim, so units pad on the timeout alone
  logic           alloc_sched_prog_valid;
  logic           alloc_sched_prog_ready;
  prog_req_t      alloc_sched_prog;
  logic           sched_alloc_beat_req_valid;
  logic           sched_alloc_beat_req_ready;
  prog_beat_req_t sched_alloc_beat_req;
  logic           alloc_sched_beat_valid;
  prog_beat_t     alloc_sched_beat;
  logic           sched_alloc_prog_done_valid;
  prog_done_t     sched_alloc_prog_done;
  logic           alloc_blk_take_valid;
  logic           alloc_blk_take_ready;
  stream_e        alloc_blk_take;
  logic           blk_alloc_grant_valid;
  sb_grant_t      blk_alloc_grant;
  logic           alloc_blk_close_valid;
  sb_t            alloc_blk_close;
  logic           alloc_ckpt_event_valid;
  logic           alloc_ckpt_event_ready;
  journal_event_t alloc_ckpt_event;
  logic           ckpt_alloc_event_ack;
  logic           ckpt_alloc_open_hold;
  logic           alloc_dram_ar_valid;
  dram_a_t        alloc_dram_ar;
  logic           alloc_dram_aw_valid;
  logic           alloc_dram_aw_ready;
  dram_a_t        alloc_dram_aw;
  logic           alloc_dram_w_valid;
  logic           alloc_dram_w_ready;
  dram_w_t        alloc_dram_w;
  logic           dram_alloc_b_valid;
  dram_b_t        dram_alloc_b;
  stat_t          alloc_csr_stat;
  logic           alloc_csr_init_done;
  logic           alloc_csr_settled;
  logic           alloc_fail_prog_valid;
  fail_prog_t     alloc_fail_prog;
  logic           fail_alloc_answer_valid;
  fail_answer_t   fail_alloc_answer;

  mm_alloc #(
      .CHANNELS(CHANNELS),
      .WAYS(WAYS),
      .PLANES(PLANES),
      .PAGES_PER_BLOCK(PAGES_PER_BLOCK),
      .SUPERBLOCKS(SUPERBLOCKS)
  ) u_dut (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .cfg                        (cfg),
      .cmd_alloc_page_valid       (cmd_alloc_page_valid),
      .cmd_alloc_page             (cmd_alloc_page),
      .alloc_cmd_credit           (alloc_cmd_credit),
      .cmd_alloc_flush            (cmd_alloc_flush),
      .alloc_cmd_ring_epoch       (alloc_cmd_ring_epoch),
      .cmd_alloc_accept_valid     (cmd_alloc_accept_valid),
      .cmd_alloc_accept           (cmd_alloc_accept),
      .alloc_xlt_req_valid        (alloc_xlt_req_valid),
      .alloc_xlt_req_ready        (alloc_xlt_req_ready),
      .alloc_xlt_req              (alloc_xlt_req),
      .xlt_alloc_rsp_valid        (xlt_alloc_rsp_valid),
      .xlt_alloc_rsp              (xlt_alloc_rsp),
      .alloc_xlt_release_valid    (alloc_xlt_release_valid),
      .alloc_xlt_release_ready    (alloc_xlt_release_ready),
      .alloc_xlt_release          (alloc_xlt_release),
      .mshr_alloc_wb_valid        (mshr_alloc_wb_valid),
      .mshr_alloc_wb_ready        (mshr_alloc_wb_ready),
      .mshr_alloc_wb              (mshr_alloc_wb),
      .alloc_gtd_update_valid     (alloc_gtd_update_valid),
      .alloc_gtd_update_ready     (alloc_gtd_update_ready),
      .alloc_gtd_update           (alloc_gtd_update),
      .gtd_alloc_update_done_valid(gtd_alloc_update_done_valid),
      .gc_alloc_page_valid        (gc_alloc_page_valid),
      .gc_alloc_page_ready        (gc_alloc_page_ready),
      .gc_alloc_page              (gc_alloc_page),
      .alloc_gc_done_valid        (alloc_gc_done_valid),
      .alloc_gc_done              (alloc_gc_done),
      .gc_alloc_map_hold          (gc_alloc_map_hold),
      .gc_alloc_moving            (gc_alloc_moving),
      .alloc_sched_prog_valid     (alloc_sched_prog_valid),
      .alloc_sched_prog_ready     (alloc_sched_prog_ready),
      .alloc_sched_prog           (alloc_sched_prog),
      .sched_alloc_beat_req_valid (sched_alloc_beat_req_valid),
      .sched_alloc_beat_req_ready (sched_alloc_beat_req_ready),
      .sched_alloc_beat_req       (sched_alloc_beat_req),
      .alloc_sched_beat_valid     (alloc_sched_beat_valid),
      .alloc_sched_beat           (alloc_sched_beat),
      .sched_alloc_prog_done_valid(sched_alloc_prog_done_valid),
      .sched_alloc_prog_done      (sched_alloc_prog_done),
      .alloc_fail_prog_valid      (alloc_fail_prog_valid),
      .alloc_fail_prog            (alloc_fail_prog),
      .fail_alloc_answer_valid    (fail_alloc_answer_valid),
      .fail_alloc_answer          (fail_alloc_answer),
      .alloc_blk_take_valid       (alloc_blk_take_valid),
      .alloc_blk_take_ready       (alloc_blk_take_ready),
      .alloc_blk_take             (alloc_blk_take),
      .blk_alloc_grant_valid      (blk_alloc_grant_valid),
      .blk_alloc_grant            (blk_alloc_grant),
      .alloc_blk_close_valid      (alloc_blk_close_valid),
      .alloc_blk_close            (alloc_blk_close),
      .alloc_ckpt_event_valid     (alloc_ckpt_event_valid),
      .alloc_ckpt_event_ready     (alloc_ckpt_event_ready),
      .alloc_ckpt_event           (alloc_ckpt_event),
      .ckpt_alloc_event_ack       (ckpt_alloc_event_ack),
      .ckpt_alloc_open_hold       (ckpt_alloc_open_hold),
      .ckpt_alloc_image_valid     (1'b0),
      .ckpt_alloc_image_ready     (),
      .ckpt_alloc_image           ('0),
      .alloc_ckpt_image_done_valid(),
      .alloc_ckpt_image_failed    (),
      .alloc_dram_ar_valid        (alloc_dram_ar_valid),
      .alloc_dram_ar_ready        (1'b1),
      .alloc_dram_ar              (alloc_dram_ar),
      .dram_alloc_r_valid         (1'b0),
      .dram_alloc_r               ('0),
      .alloc_dram_aw_valid        (alloc_dram_aw_valid),
      .alloc_dram_aw_ready        (alloc_dram_aw_ready),
      .alloc_dram_aw              (alloc_dram_aw),
      .alloc_dram_w_valid         (alloc_dram_w_valid),
      .alloc_dram_w_ready         (alloc_dram_w_ready),
      .alloc_dram_w               (alloc_dram_w),
      .dram_alloc_b_valid         (dram_alloc_b_valid),
      .dram_alloc_b               (dram_alloc_b),
      .alloc_csr_stat             (alloc_csr_stat),
      .alloc_csr_init_done        (alloc_csr_init_done),
      .alloc_csr_settled          (alloc_csr_settled),
      .csr_alloc_format           (1'b0)
  );

  // REFERENCE RECORDS
  // A relocated page names its first GC buffer frame and the PPA it was copied from
  typedef struct {
    bit              is_map;
    int unsigned     id;
    longint unsigned version;
    int unsigned     aux;
    int unsigned     handed;    // cycle the page was handed over
    bit              relocate;
    int unsigned     frame;
    int unsigned     old_ppa;
  } item_t;

  class program_c;
    int unsigned     index;
    int unsigned     prog;
    int unsigned     stream;
    int unsigned     sb;
    int unsigned     page;
    int unsigned     die;
    int unsigned     unit;
    int unsigned     kind;
    int unsigned     issued;
    int unsigned     beats;
    int unsigned     slots;
    bit              padded;
    int unsigned     first_handed;
    int unsigned     opened;  // cycle its superblock was granted
    int unsigned     cas_lpn                                     [$];
    int unsigned     cas_slot                                    [$];
    int unsigned     cas_ppa                                     [$];
    bit              cas_gc                                      [$];
    int unsigned     cas_old                                     [$];
    int unsigned     cas_frame                                   [$];
    int unsigned     gtd_mpn                                     [$];
    int unsigned     gtd_cslot                                   [$];
    int unsigned     gtd_ppa                                     [$];
    bit              gtd_relocate                                [$];
    int unsigned     gtd_old                                     [$];
    int unsigned     gtd_frame                                   [$];
    int unsigned     open_work;
    int unsigned     unaccepted;
    int unsigned     cas_sent;
    int unsigned     current_mpn;
    longint unsigned current_version;
    int unsigned     current_cslot;
    bit              current_relocate;
    int unsigned     current_frame;
    bit              ring_ok;  // the oldest unreleased page had been handed over at issue
    logic [3:0]      plane_mask;
    item_t           cas_item                                    [$];
    int unsigned     cas_plane                                   [$];
    item_t           gtd_item                                    [$];
    int unsigned     gtd_plane                                   [$];
  endclass

  // FAILED PROGRAMS (mm_fail)
  // A failed plane is reported with the first page of its die that the stream has not issued,
  // and the stream issues nothing at or above that page until the answer.
  typedef struct {
    program_c    job;
    logic [3:0]  mask;
  } fail_expect_t;

  typedef struct {
    int unsigned due;
    int unsigned prog;
    logic [3:0]  mask;
    logic [3:0]  skipped;
    int unsigned stream;
    int unsigned sb;
    int unsigned die;
    int unsigned switch_page;
  } fail_pending_t;

  typedef struct {
    int unsigned lpn;
    int unsigned slot;
    int unsigned ctx;
    bit          answered;
    int unsigned fence;
    program_c    owner;
    bit          gc;
    int unsigned frame;
    bit          cas_ok;
  } cas_record_t;

  typedef struct {
    int unsigned due;
    program_c    owner;
    bit          relocate;
    int unsigned frame;
  } update_t;

  typedef struct {
    int unsigned due;
    program_c    job;
  } timed_program_t;

  typedef struct {
    int unsigned due;
    int unsigned stream;
    int unsigned sb;
  } grant_t;

  typedef struct {
    int unsigned     due;
    int unsigned     id;
    longint unsigned address[$];
    logic [255:0]    data[$];
    logic [31:0]     strobe[$];
  } write_t;

  typedef struct {
    int unsigned due;
    int unsigned ctx;
  } answer_t;

  int unsigned cycle = 0;
  item_t expected[4][$];
  int unsigned stream_sb[4];
  bit stream_open[4];
  int unsigned stream_unit[4];
  int unsigned stream_live[4];
  int unsigned stream_granted[4];
  int unsigned summary_ids[4][];
  int unsigned summary_snapshot[4][];
  program_c programs[int unsigned];  // by prog id, issued and not retired
  program_c fetch_queue[$];
  timed_program_t done_list[$];
  int unsigned program_count;
  int unsigned program_base;  // programs accepted before the last reset
  int unsigned padded_count;
  int unsigned early_pads;  // padded before the timeout could have expired
  int unsigned flush_count;
  int unsigned stat_programs;
  int unsigned stat_slots[$];
  int unsigned stat_streams[$];
  int unsigned cas_fail_count;
  int unsigned released_count;
  int unsigned gtd_count;
  int unsigned close_count;
  int unsigned free_low_mark = MM_PROGRAMS;

  function automatic void fail(string message);
    $error("[planes %0d] cycle %0d: %s", PLANES, cycle, message);
    errors++;
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic int unsigned ppa_of(int unsigned sb, int unsigned page, int unsigned die,
                                         int unsigned plane, int unsigned slot);
    return (((sb * PAGES_PER_BLOCK + page) * DIES + die) * PLANES + plane) * 4 + slot;
  endfunction

  function automatic longint unsigned summary_frame(int unsigned stream, int unsigned index);
    return (SUMMARY_BASE + longint'(stream) * SUMMARY_STRIDE + longint'(index) * 4096) >> 12;
  endfunction

  // DRAM MEMORY, WRITTEN WHEN THE RESPONSE IS SENT
  logic [7:0] memory[longint unsigned];

  function automatic int unsigned memory_word(longint unsigned address);
    int unsigned word;
    word = 0;
    for (int index = 3; index >= 0; index--) begin
      word = word << 8;
      if (memory.exists(address + index)) word = word | memory[address+index];
      else word = word | 8'hA5;
    end
    return word;
  endfunction

  // CLOCKED STATE SHARED BY THE MODELS
  int unsigned credits;
  int unsigned host_sent;
  int unsigned next_lpn;
  longint unsigned next_version;
  int unsigned next_wb_slot;
  int unsigned map_offered;
  int unsigned map_accepted;
  int unsigned next_mpn;
  bit traffic_on;
  bit end_flush;
  int unsigned next_sb;
  bit take_waiting[4];
  grant_t grants[$];
  cas_record_t cas_order[$];
  answer_t answers[$];
  program_c cas_expect[int unsigned];  // by LPN
  int unsigned cas_expect_slot[int unsigned];
  int unsigned cas_expect_ppa[int unsigned];
  program_c gtd_expect[int unsigned];  // by map page number
  int unsigned gtd_expect_cslot[int unsigned];
  int unsigned gtd_expect_ppa[int unsigned];
  bit gtd_expect_relocate[int unsigned];
  int unsigned gtd_expect_old[int unsigned];
  int unsigned gtd_expect_frame[int unsigned];
  bit cas_expect_gc[int unsigned];
  int unsigned cas_expect_old[int unsigned];
  int unsigned cas_expect_frame[int unsigned];
  update_t updates[$];  // accepted by mm_gtd, not yet finished
  int unsigned sb_swaps[int unsigned];  // placed slots whose swap has not finished
  bit frame_busy[GC_FRAMES];
  int unsigned gc_offered;
  int unsigned gc_accepted;
  int unsigned gc_answered;
  int unsigned gc_lost;
  int unsigned relocations;
  int unsigned relocations_held;  // map relocations taken while write-backs were held
  int unsigned held_waits;  // cycles a write-back waited on the hold
  int unsigned next_gc_lpn;
  int unsigned next_gc_mpn;
  int unsigned stream_closes[4];
  dram_a_t aw_queue[$];
  dram_w_t w_queue[$];
  write_t writes[$];
  program_c fetch_current;
  int unsigned fetch_beat;
  int unsigned beat_requests[$];
  int unsigned last_flush;

  // RING ORDER MODEL
  // Pages are numbered in acceptance order, which is ring order. A page is waiting while accepted
  // and not handed over, and unreleased until its release passes.
  typedef struct {
    longint unsigned seq;
    ring_epoch_t     epoch;
    int unsigned     accepted;
    bit              held;
    int unsigned     stream;
  } accepted_page_t;

  accepted_page_t waiting[$];
  longint unsigned next_seq;
  longint unsigned seq_of_slot[int unsigned][$];  // slots are reused once the ring wraps
  int unsigned unreleased[longint unsigned];  // by sequence, handed cycle or 0 while waiting
  bit hold_done;
  bit release_hold;
  longint unsigned oldest_seq;
  int unsigned oldest_since;
  int unsigned host_accepted;
  int unsigned ring_pads;
  int unsigned oldest_wait_max;
  item_t replay_items[4][$];  // slots of failed planes, to be programmed again
  fail_expect_t fail_reports[$];
  fail_pending_t fail_pending[$];
  int unsigned absent_page[4][int unsigned];  // die x 4 + plane -> first page left out
  int unsigned fails_injected;
  int unsigned summary_fails;
  int unsigned slots_replayed;
  int unsigned planes_skipped;
  int unsigned units_skipped;

  task automatic clear_models();
    for (int stream = 0; stream < 4; stream++) begin
      expected[stream].delete();
      stream_open[stream]  = 1'b0;
      stream_unit[stream]  = 0;
      stream_live[stream]  = 0;
      take_waiting[stream] = 1'b0;
    end
    programs.delete();
    fetch_queue.delete();
    done_list.delete();
    grants.delete();
    record_acks.delete();
    closes_acked.delete();
    closed_early.delete();
    cas_order.delete();
    answers.delete();
    cas_expect.delete();
    cas_expect_slot.delete();
    cas_expect_ppa.delete();
    gtd_expect.delete();
    gtd_expect_cslot.delete();
    gtd_expect_ppa.delete();
    gtd_expect_relocate.delete();
    gtd_expect_old.delete();
    gtd_expect_frame.delete();
    cas_expect_gc.delete();
    cas_expect_old.delete();
    cas_expect_frame.delete();
    updates.delete();
    sb_swaps.delete();
    foreach (frame_busy[frame]) frame_busy[frame] = 1'b0;
    gc_offered  = 0;
    gc_accepted = 0;
    gc_answered = 0;
    relocations = 0;
    aw_queue.delete();
    w_queue.delete();
    writes.delete();
    stat_slots.delete();
    stat_streams.delete();
    beat_requests.delete();
    fetch_current = null;
    credits = CREDITS;
    waiting.delete();
    seq_of_slot.delete();
    unreleased.delete();
    hold_done = 1'b0;
    oldest_since = cycle;
    stat_programs = 0;
    program_base = program_count;
    map_accepted = 0;
    map_offered = 0;
    for (int stream = 0; stream < 4; stream++) begin
      replay_items[stream].delete();
      absent_page[stream].delete();
    end
    fail_reports.delete();
    fail_pending.delete();
  endtask

  // Planes of a program of the stream at this page and die, with the planes left out removed
  function automatic logic [3:0] present_planes(int unsigned stream, int unsigned page,
                                                int unsigned die);
    logic [3:0] mask;
    mask = 4'((1 << PLANES) - 1);
    for (int plane = 0; plane < PLANES; plane++) begin
      if (absent_page[stream].exists(die * 4 + plane) && page >= absent_page[stream][die*4+plane])
        mask[plane] = 1'b0;
    end
    return mask;
  endfunction

  // Units of a die without any plane left are passed over, their summary entries pads
  function automatic void pass_absent_units(int unsigned stream);
    while (stream_open[stream] && stream_unit[stream] < UNITS &&
           present_planes(stream, stream_unit[stream] / DIES, stream_unit[stream] % DIES) == 0) begin
      if (stream_unit[stream] < DATA_UNITS) begin
        for (int beat = 0; beat < UNIT_SLOTS; beat++) begin
          summary_ids[stream][stream_unit[stream]*UNIT_SLOTS+beat] = 32'hFFFF_FFFF;
        end
      end
      stream_unit[stream]++;
      units_skipped++;
    end
  endfunction

  // CONFIGURATION
  always_comb begin
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.wb_base = MM_DRAM_ADDR_W'(WB_BASE);
    cfg.cache_base = MM_DRAM_ADDR_W'(CACHE_BASE);
    cfg.summary_base = MM_DRAM_ADDR_W'(SUMMARY_BASE);
    cfg.pad_timeout = 16'(pad_timeout);
    cfg.wb_slots = 31'd4096;
  end

  // HOST PAGES (mm_cmd)
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && int'(u_dut.free_count_q) < free_low_mark) free_low_mark = int'(u_dut.free_count_q);
  end

  always @(posedge clk) begin
    cmd_alloc_page_valid <= 1'b0;
    cmd_alloc_accept_valid <= 1'b0;
    cmd_alloc_flush <= 1'b0;
    if (!rst_n) begin
      credits = CREDITS;
    end else begin
      if (alloc_cmd_credit) begin
        credits++;
        if (credits > CREDITS) fail("more credits returned than taken");
      end
      // Accept a write of one to max_command pages, tagged with the epoch offered now
      if (traffic_on && alloc_csr_init_done && waiting.size() < 8 &&
          ((ring_hold != 0 && !hold_done) || (host_accepted < host_pages && chance(host_rate)))) begin
        int unsigned pages;
        int unsigned stream;
        pages = (ring_hold != 0 && !hold_done) ? 1 : 1 + $urandom % max_command;
        if (host_accepted + pages > host_pages && hold_done) pages = host_pages - host_accepted;
        stream = chance(cold_percent) ? STREAM_COLD : STREAM_HOT;
        for (int page = 0; page < pages; page++) begin
          waiting.push_back('{
              seq: next_seq,
              epoch: alloc_cmd_ring_epoch,
              accepted: cycle,
              held: ring_hold != 0 && !hold_done,
              stream: stream
          });
          unreleased[next_seq] = 0;
          next_seq++;
        end
        if (!(ring_hold != 0 && !hold_done)) host_accepted += pages;
        hold_done = 1'b1;
        cmd_alloc_accept_valid <= 1'b1;
        cmd_alloc_accept <= '{epoch: alloc_cmd_ring_epoch, pages: MM_PAGE_COUNT_W'(pages)};
      end

      // Hand over a page accepted in an earlier cycle, now and then out of ring order
      if (credits > 0 && waiting.size() != 0) begin
        int pick;
        pick = -1;
        foreach (waiting[index]) begin
          if (pick < 0 && waiting[index].accepted < cycle &&
              (!waiting[index].held || release_hold) &&
              (shuffle == 0 || index + 1 == waiting.size() || chance(50))) begin
            pick = index;
          end
        end
        if (pick >= 0) begin
          host_page_t     page;
          item_t          item;
          accepted_page_t record;
          record = waiting[pick];
          waiting.delete(pick);
          page.lpn = MM_LPN_W'(next_lpn);
          page.version = next_version;
          page.slot = MM_WB_SLOT_W'(next_wb_slot);
          page.stream = stream_e'(record.stream);
          page.ring_epoch = record.epoch;
          item = '{
              is_map: 1'b0,
              id: next_lpn,
              version: next_version,
              aux: next_wb_slot,
              handed: cycle,
              relocate: 1'b0,
              frame: 0,
              old_ppa: 0
          };
          expected[page.stream].push_back(item);
          seq_of_slot[next_wb_slot].push_back(record.seq);
          unreleased[record.seq] = cycle;
          cmd_alloc_page_valid <= 1'b1;
          cmd_alloc_page <= page;
          credits--;
          host_sent++;
          next_lpn = next_lpn + 1 + ($urandom % 3);
          next_version = next_version + 1 + ($urandom % 2);
          next_wb_slot = (next_wb_slot + 1) % 4096;
        end
      end

      // The oldest unreleased page, once handed over, must not wait long without the timeout
      if (unreleased.size() != 0) begin
        longint unsigned oldest;
        void'(unreleased.first(oldest));
        if (oldest != oldest_seq || unreleased[oldest] == 0) begin
          oldest_seq   = oldest;
          oldest_since = cycle;
        end else begin
          if (cycle - oldest_since > oldest_wait_max) oldest_wait_max = cycle - oldest_since;
          if (ring_bound != 0 && cycle - oldest_since == ring_bound) begin
            fail($sformatf("oldest page %0d unreleased %0d cycles after it became the oldest",
                           oldest, ring_bound));
          end
        end
      end
      if ((traffic_on && flush_rate != 0 && ($urandom % 10000) < flush_rate) || end_flush) begin
        cmd_alloc_flush <= 1'b1;
        flush_count++;
        last_flush = cycle;
        end_flush  = 1'b0;
      end
    end
  end

  // MAP WRITE-BACKS (mm_mshr)
  always @(posedge clk) begin
    if (!rst_n) begin
      mshr_alloc_wb_valid <= 1'b0;
    end else begin
      if (mshr_alloc_wb_valid && mshr_alloc_wb_ready) begin
        item_t item;
        item = '{
            is_map: 1'b1,
            id: 32'(mshr_alloc_wb.mpn),
            version: mshr_alloc_wb.stamp,
            aux: 32'(mshr_alloc_wb.cslot),
            handed: cycle,
            relocate: 1'b0,
            frame: 0,
            old_ppa: 0
        };
        expected[STREAM_MAP].push_back(item);
        map_accepted++;
        mshr_alloc_wb_valid <= 1'b0;
      end
      if ((!mshr_alloc_wb_valid || mshr_alloc_wb_ready) && traffic_on && alloc_csr_init_done &&
          map_offered < map_pages && ($urandom % 1000) < map_rate) begin
        mshr_alloc_wb_valid <= 1'b1;
        mshr_alloc_wb.mpn   <= MM_MPN_W'(next_mpn);
        mshr_alloc_wb.cslot <= MM_CSLOT_W'($urandom);
        mshr_alloc_wb.stamp <= version_t'({$urandom, $urandom});
        next_mpn = next_mpn + 1;
        map_offered++;
      end
    end
  end

  // SUPERBLOCK POOL (mm_blk)
  always @(posedge clk) begin
    blk_alloc_grant_valid <= 1'b0;
    alloc_blk_take_ready  <= chance(ready_percent);
    if (rst_n) begin
      if (alloc_blk_take_valid && alloc_blk_take_ready) begin
        int unsigned stream;
        stream = int'(alloc_blk_take);
        if (take_waiting[stream]) fail("take for a stream that waits for a grant");
        // A stream takes again once it has closed its superblock, which can be before the close
        // record is accepted, so the close is checked here and its record matched later
        if (stream_open[stream]) begin
          closed_early[stream] = stream_sb[stream];
          check_close(stream, stream_sb[stream]);
        end
        take_waiting[stream] = 1'b1;
        grants.push_back('{due: cycle + 1 + ($urandom % 20), stream: stream, sb: next_sb});
        next_sb = (next_sb + 1) % SUPERBLOCKS;
      end
      if (grants.size() != 0 && grants[0].due <= cycle) begin
        grant_t grant;
        grant = grants.pop_front();
        blk_alloc_grant_valid <= 1'b1;
        blk_alloc_grant <= '{stream: stream_e'(grant.stream), sb: sb_t'(grant.sb)};
        take_waiting[grant.stream] = 1'b0;
        stream_open[grant.stream] = 1'b1;
        stream_sb[grant.stream] = grant.sb;
        stream_granted[grant.stream] = cycle;
        stream_unit[grant.stream] = 0;
        absent_page[grant.stream].delete();
        summary_ids[grant.stream] = new[DATA_UNITS * UNIT_SLOTS];
        foreach (summary_ids[grant.stream][index]) summary_ids[grant.stream][index] = 32'hDEAD_0000;
      end
      if (alloc_blk_close_valid) begin
        if (!closes_acked.exists(int'(alloc_blk_close))) begin
          fail($sformatf("close of superblock %0d reached mm_blk before its record was acknowledged",
                         alloc_blk_close));
        end
        closes_acked.delete(int'(alloc_blk_close));
      end
    end
  end

  // JOURNAL (mm_ckpt)
  // An open record must name the stream and superblock of a grant, and a close record the
  // superblock its stream holds. The checks of a close are made when its record is accepted,
  // since mm_blk sees the close only after the acknowledge.
  typedef struct {
    int unsigned due;
    bit          close;
    int unsigned sb;
  } record_ack_t;

  record_ack_t record_acks[$];
  bit closes_acked[int unsigned];
  int unsigned closed_early[int unsigned];  // by stream, superblock closed before its record
  int unsigned open_records;

  // The hold of stream opens comes and goes in stretches. While it is up, only map opens may be
  // offered anew.
  int unsigned open_hold_stretch;
  int unsigned map_opens_past_hold;
  bit offered_q;

  always @(posedge clk) begin
    ckpt_alloc_event_ack <= 1'b0;
    alloc_ckpt_event_ready <= chance(ready_percent);
    if (!rst_n) begin
      ckpt_alloc_open_hold <= 1'b0;
      open_hold_stretch <= 0;
      offered_q <= 1'b0;
    end else begin
      if (open_hold_stretch == 0) begin
        ckpt_alloc_open_hold <= chance(30);
        open_hold_stretch <= 20 + $urandom % 400;
      end else begin
        open_hold_stretch <= open_hold_stretch - 1;
      end
      offered_q <= alloc_ckpt_event_valid && !alloc_ckpt_event_ready;
    end
    if (rst_n) begin
      if (alloc_ckpt_event_valid && !offered_q && ckpt_alloc_open_hold &&
          alloc_ckpt_event.kind == JR_SB_OPEN) begin
        journal_sb_t offered;
        offered = journal_sb_t'(alloc_ckpt_event.payload[$bits(journal_sb_t)-1:0]);
        if (offered.stream != STREAM_MAP) begin
          fail($sformatf("open of stream %0d offered while stream opens are held", offered.stream));
        end else begin
          map_opens_past_hold++;
        end
      end
      if (alloc_ckpt_event_valid && alloc_ckpt_event_ready) begin
        journal_sb_t record;
        int unsigned due;
        record = journal_sb_t'(alloc_ckpt_event.payload[$bits(journal_sb_t)-1:0]);
        if (alloc_ckpt_event.kind == JR_SB_OPEN) begin
          open_records++;
          if (!stream_open[int'(record.stream)] ||
              stream_sb[int'(record.stream)] != int'(record.sb)) begin
            fail($sformatf("open record of superblock %0d stream %0d that was not granted",
                           record.sb, record.stream));
          end
        end else if (alloc_ckpt_event.kind == JR_SB_CLOSE) begin
          if (closed_early.exists(int'(record.stream)) &&
              closed_early[int'(record.stream)] == int'(record.sb)) begin
            closed_early.delete(int'(record.stream));
          end else begin
            check_close(int'(record.stream), int'(record.sb));
          end
        end else begin
          fail($sformatf("journal event of kind %0d", alloc_ckpt_event.kind));
        end
        due = cycle + 1 + ($urandom % 40);
        if (record_acks.size() != 0 && record_acks[$].due >= due) due = record_acks[$].due + 1;
        record_acks.push_back('{due: due, close: alloc_ckpt_event.kind == JR_SB_CLOSE,
                                sb: int'(record.sb)});
      end
      if (record_acks.size() != 0 && record_acks[0].due <= cycle) begin
        record_ack_t acked;
        acked = record_acks.pop_front();
        if (acked.close) closes_acked[acked.sb] = 1'b1;
        ckpt_alloc_event_ack <= 1'b1;
      end
    end
  end

  function automatic void check_close(int unsigned stream, int unsigned sb);
    if (!stream_open[stream] || stream_sb[stream] != sb) begin
      fail($sformatf("close of superblock %0d that stream %0d does not hold", sb, stream));
      return;
    end
    pass_absent_units(stream);
    if (stream_unit[stream] != UNITS) begin
      fail($sformatf("close of superblock %0d before its summary units", sb));
    end
    if (stream_live[stream] != 0) begin
      fail($sformatf("close of superblock %0d with %0d programs unfinished", sb,
                     stream_live[stream]));
    end
    if (sb_swaps.exists(sb) && sb_swaps[sb] != 0) begin
      fail($sformatf("close of superblock %0d before %0d of its swaps finished", sb,
                     sb_swaps[sb]));
    end
    // mm_fail marks a lost summary page before its answer, so no answer may still be owed
    foreach (fail_reports[index]) begin
      if (fail_reports[index].job.sb == sb) begin
        fail($sformatf("close of superblock %0d before its failed program %0d was reported", sb,
                       fail_reports[index].job.prog));
      end
    end
    foreach (fail_pending[index]) begin
      if (fail_pending[index].sb == sb) begin
        fail($sformatf("close of superblock %0d before mm_fail answered the fail of program %0d",
                       sb, fail_pending[index].prog));
      end
    end
    sb_swaps.delete(sb);
    stream_open[stream] = 1'b0;
    stream_closes[stream]++;
    close_count++;
  endfunction

  // PROGRAM ACCEPTANCE (mm_sched)
  always @(posedge clk) begin
    alloc_sched_prog_ready <= chance(ready_percent);
    if (rst_n && alloc_sched_prog_valid && alloc_sched_prog_ready) begin
      program_c    job;
      int unsigned stream;
      stream = int'(alloc_sched_prog.stream);
      job = new;
      job.index = program_count;
      job.prog = int'(alloc_sched_prog.prog);
      job.stream = stream;
      job.sb = int'(alloc_sched_prog.sb);
      job.page = int'(alloc_sched_prog.page);
      job.die = int'(alloc_sched_prog.die);
      job.unit = job.page * DIES + job.die;
      job.issued = cycle;
      job.opened = stream_granted[stream];
      job.ring_ok = 1'b1;
      if (unreleased.size() != 0) begin
        longint unsigned oldest;
        void'(unreleased.first(oldest));
        job.ring_ok = unreleased[oldest] != 0;
      end
      program_count++;
      pass_absent_units(stream);
      job.plane_mask = present_planes(stream, job.page, job.die);
      if (alloc_sched_prog.plane_mask != job.plane_mask) begin
        fail($sformatf("plane mask %b at page %0d die %0d, expected %b", alloc_sched_prog.plane_mask,
                       job.page, job.die, job.plane_mask));
      end
      foreach (fail_pending[index]) begin
        if (fail_pending[index].stream == stream && fail_pending[index].sb == job.sb &&
            fail_pending[index].die == job.die && job.page >= fail_pending[index].switch_page) begin
          fail($sformatf("program at page %0d die %0d before the answer for switch page %0d",
                         job.page, job.die, fail_pending[index].switch_page));
        end
      end
      if (programs.exists(job.prog)) fail($sformatf("prog id %0d reused while busy", job.prog));
      if (!stream_open[stream]) begin
        fail($sformatf("program on stream %0d without a superblock", stream));
      end else begin
        if (job.sb != stream_sb[stream]) begin
          fail($sformatf("program sb %0d, stream %0d holds %0d", job.sb, stream, stream_sb[stream]
               ));
        end
        if (job.unit != stream_unit[stream] || job.page >= PAGES_PER_BLOCK || job.die >= DIES) begin
          fail($sformatf(
               "program at page %0d die %0d, expected unit %0d",
               job.page,
               job.die,
               stream_unit[stream]
               ));
        end
        stream_unit[stream]++;
      end
      if (job.unit >= DATA_UNITS) job.kind = KIND_SUMMARY;
      else if (stream == STREAM_MAP) job.kind = KIND_MAP;
      else job.kind = KIND_DATA;
      // The summary buffer must hold every data unit entry when the summary is programmed
      if (job.kind == KIND_SUMMARY && job.unit == DATA_UNITS) begin
        summary_snapshot[stream] = new[DATA_UNITS * UNIT_SLOTS];
        foreach (summary_snapshot[stream][index]) begin
          summary_snapshot[stream][index] =
              memory_word(SUMMARY_BASE + longint'(stream) * SUMMARY_STRIDE + longint'(index) * 4);
        end
      end
      programs[job.prog] = job;
      fetch_queue.push_back(job);
      stream_live[stream]++;
    end
    if (rst_n && alloc_csr_stat.programmed) begin
      stat_programs++;
      stat_slots.push_back(int'(alloc_csr_stat.slots));
      stat_streams.push_back(int'(alloc_csr_stat.slots_stream));
    end
  end

  // A slot of a failed plane comes back with its own LPN and version, once
  function automatic bit take_replay(int unsigned stream, token_t token, output item_t item);
    foreach (replay_items[stream][index]) begin
      if (replay_items[stream][index].id == int'(token.id) &&
          replay_items[stream][index].version == longint'(token.version)) begin
        item = replay_items[stream][index];
        replay_items[stream].delete(index);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // BEAT CHECK
  function automatic void check_beat(program_c job, int unsigned beat, fw_slot_t slot);
    int unsigned plane;
    int unsigned slot_index;
    int unsigned stream;
    longint unsigned source;
    plane = beat / 4;
    slot_index = beat % 4;
    stream = job.stream;
    source = longint'(slot.source);
    if (job.kind == KIND_SUMMARY) begin
      int unsigned index;
      index = (job.unit - DATA_UNITS) * UNIT_SLOTS + beat;
      if (!job.plane_mask[plane]) begin
        if (slot.token.kind != TOKEN_PAD) fail("summary beat of a plane left out is not a pad");
        return;
      end
      if (longint'(index) * 4096 >= SUMMARY_STRIDE) begin
        if (slot.token != '{kind: TOKEN_PAD, id: '0, version: '0} || source != 0) begin
          fail($sformatf("summary beat %0d past the summary buffer is not a pad with source 0", beat));
        end
        return;
      end
      if (slot.token.kind != TOKEN_SUMMARY) fail("summary unit beat without a summary token");
      if (source != summary_frame(stream, index)) begin
        fail($sformatf(
             "summary beat %0d source %0h, expected %0h", beat, source, summary_frame(stream, index)
             ));
      end
      if (int'(slot.token.id) != job.sb) fail("summary token does not name the superblock");
      if (beat == 0 && job.unit == DATA_UNITS) begin
        for (int entry = 0; entry < DATA_UNITS * UNIT_SLOTS; entry++) begin
          if (summary_snapshot[stream][entry] != summary_ids[stream][entry]) begin
            fail($sformatf(
                 "summary entry %0d of stream %0d is %0h at program time, expected %0h",
                 entry,
                 stream,
                 summary_snapshot[stream][entry],
                 summary_ids[stream][entry]
                 ));
            break;
          end
        end
      end
      return;
    end
    if (!job.plane_mask[plane]) begin
      if (slot.token.kind != TOKEN_PAD || source != 0) fail("beat of a plane left out is not a pad");
      summary_ids[stream][job.unit*UNIT_SLOTS+beat] = 32'hFFFF_FFFF;
      return;
    end
    if (slot.token.kind == TOKEN_PAD) begin
      if (job.slots == 0) fail("program unit starts with a pad");
      if (source != 0) fail("pad with a source");
      job.padded = 1'b1;
      summary_ids[stream][job.unit*UNIT_SLOTS+beat] = 32'hFFFF_FFFF;
      return;
    end
    if (job.padded) fail("data slot after a pad");
    job.slots++;
    if (job.kind == KIND_DATA) begin
      item_t item;
      if (slot.token.kind != TOKEN_DATA) fail("host stream beat without a data token");
      if (take_replay(stream, slot.token, item)) begin
        slots_replayed++;
      end else if (expected[stream].size() == 0) begin
        fail($sformatf("stream %0d programs a slot that was never handed over", stream));
        return;
      end else begin
        item = expected[stream].pop_front();
      end
      if (beat == 0) job.first_handed = item.handed;
      if (int'(slot.token.id) != item.id || slot.token.version != item.version) begin
        fail($sformatf(
             "beat %0d token lpn %0d version %0d, expected lpn %0d version %0d",
             beat,
             slot.token.id,
             slot.token.version,
             item.id,
             item.version
             ));
      end
      if (item.relocate) begin
        if (source != longint'(item.frame)) begin
          fail($sformatf("GC beat %0d source %0h, expected frame %0h", beat, source, item.frame));
        end
      end else if (source != (WB_BASE >> 12) + item.aux) begin
        fail($sformatf("beat %0d source %0h, expected write-buffer slot %0d", beat, source, item.aux
             ));
      end
      job.cas_lpn.push_back(item.id);
      job.cas_slot.push_back(item.aux);
      job.cas_ppa.push_back(ppa_of(job.sb, job.page, job.die, plane, slot_index));
      job.cas_gc.push_back(item.relocate);
      job.cas_old.push_back(item.old_ppa);
      job.cas_frame.push_back(item.frame);
      job.cas_item.push_back(item);
      job.cas_plane.push_back(plane);
      summary_ids[stream][job.unit*UNIT_SLOTS+beat] = item.id;
      sb_swaps[job.sb] = sb_swaps.exists(job.sb) ? sb_swaps[job.sb] + 1 : 1;
    end else begin
      if (slot.token.kind != TOKEN_MAP) fail("map stream beat without a map token");
      if (slot_index == 0) begin
        item_t item;
        bit    replayed;
        replayed = take_replay(stream, slot.token, item);
        if (replayed) begin
          slots_replayed++;
        end else if (expected[stream].size() == 0) begin
          fail("map stream programs a page that was never handed over");
          return;
        end else begin
          item = expected[stream].pop_front();
        end
        if (beat == 0) job.first_handed = item.handed;
        // A relocated or repeated map page keeps its version, and a write-back carries its stamp
        if (slot.token.version != item.version) begin
          fail($sformatf("map page version %0d, expected %0d", slot.token.version, item.version));
        end
        job.current_mpn = item.id;
        job.current_version = slot.token.version;
        job.current_cslot = item.aux;
        job.current_relocate = item.relocate;
        job.current_frame = item.frame;
        job.gtd_mpn.push_back(item.id);
        job.gtd_cslot.push_back(item.aux);
        job.gtd_ppa.push_back(ppa_of(job.sb, job.page, job.die, plane, 0));
        job.gtd_relocate.push_back(item.relocate);
        job.gtd_old.push_back(item.old_ppa);
        job.gtd_frame.push_back(item.frame);
        item.version = slot.token.version;
        job.gtd_item.push_back(item);
        job.gtd_plane.push_back(plane);
        sb_swaps[job.sb] = sb_swaps.exists(job.sb) ? sb_swaps[job.sb] + 1 : 1;
      end
      if (int'(slot.token.id) != job.current_mpn || slot.token.version != job.current_version) begin
        fail($sformatf(
             "map beat %0d token %0d/%0d, expected %0d/%0d",
             beat,
             slot.token.id,
             slot.token.version,
             job.current_mpn,
             job.current_version
             ));
      end
      if (job.current_relocate) begin
        if (source != longint'(job.current_frame) + slot_index) begin
          fail($sformatf(
               "relocated map beat %0d source %0h, expected frame %0h",
               beat,
               source,
               job.current_frame + slot_index
               ));
        end
      end else if (source != (CACHE_BASE >> 12) + longint'(job.current_cslot) * 4 + slot_index) begin
        fail($sformatf("map beat %0d source %0h", beat, source));
      end
      summary_ids[stream][job.unit*UNIT_SLOTS+beat] = job.current_mpn;
    end
  endfunction

  function automatic void finish_beats(program_c job);
    int unsigned stat;
    int unsigned start;
    if (stat_slots.size() == 0) begin
      fail("no programmed statistic for a program");
    end else begin
      stat = stat_slots.pop_front();
      if (stat != job.slots) begin
        fail($sformatf("statistic counts %0d slots, program holds %0d", stat, job.slots));
      end
      stat = stat_streams.pop_front();
      if (stat != job.stream) begin
        fail($sformatf("statistic counts stream %0d for a program of stream %0d", stat, job.stream
             ));
      end
    end
    if (job.padded) begin
      padded_count++;
      // A pad that comes before the timeout needs a flush to explain it
      // A pad for the oldest slot needs every older page to have been handed over
      if (job.issued < job.first_handed + pad_timeout && job.stream != STREAM_GC &&
          (ring_hold == 0 || release_hold) && job.ring_ok) begin
        ring_pads++;
      end else if (job.issued < job.first_handed + pad_timeout) begin
        early_pads++;
        if (job.stream == STREAM_GC) begin
          fail($sformatf(
               "GC unit padded %0d cycles after its first slot, timeout %0d",
               job.issued - job.first_handed,
               pad_timeout
               ));
        end
        if (flush_count == 0) begin
          fail($sformatf(
               "unit padded %0d cycles after its first page with no flush, timeout %0d",
               job.issued - job.first_handed,
               pad_timeout
               ));
        end
      end
      // A page can wait for its superblock, so the upper bound counts from the later of the two
      start = (job.opened > job.first_handed) ? job.opened : job.first_handed;
      if (pad_upper != 0 && flush_count == 0 && job.issued > start + pad_timeout + pad_upper) begin
        fail($sformatf(
             "unit padded only %0d cycles after its first page, timeout %0d",
             job.issued - start,
             pad_timeout
             ));
      end
    end
    done_list.push_back('{due: cycle + 2 + ($urandom % (done_delay + 1)), job: job});
  endfunction

  // BEAT FETCH AND COMPLETION (mm_sched)
  always @(posedge clk) begin
    sched_alloc_prog_done_valid <= 1'b0;
    if (!rst_n) begin
      sched_alloc_beat_req_valid <= 1'b0;
    end else begin
      if (sched_alloc_beat_req_valid && sched_alloc_beat_req_ready) begin
        sched_alloc_beat_req_valid <= 1'b0;
      end
      if (!sched_alloc_beat_req_valid || sched_alloc_beat_req_ready) begin
        if (fetch_current == null && fetch_queue.size() != 0) begin
          fetch_current = fetch_queue.pop_front();
          fetch_beat = 0;
        end
        if (fetch_current != null && chance(ready_percent)) begin
          sched_alloc_beat_req_valid <= 1'b1;
          sched_alloc_beat_req <= '{
              prog: prog_id_t'(fetch_current.prog),
              beat: MM_BEAT_W'(fetch_beat)
          };
          beat_requests.push_back(fetch_current.prog * 64 + fetch_beat);
          fetch_beat++;
          if (fetch_beat == UNIT_SLOTS) fetch_current = null;
        end
      end
      if (alloc_sched_beat_valid) begin
        int unsigned request;
        program_c    job;
        if (beat_requests.size() == 0) begin
          fail("beat without a request");
        end else begin
          request = beat_requests.pop_front();
          if (request != int'(alloc_sched_beat.prog) * 64 + int'(alloc_sched_beat.beat)) begin
            fail($sformatf(
                 "beat for prog %0d beat %0d out of request order",
                 alloc_sched_beat.prog,
                 alloc_sched_beat.beat
                 ));
          end else if (!programs.exists(int'(alloc_sched_beat.prog))) begin
            fail("beat of an unknown program");
          end else begin
            job = programs[int'(alloc_sched_beat.prog)];
            check_beat(job, int'(alloc_sched_beat.beat), alloc_sched_beat.slot);
            job.beats++;
            if (job.beats == UNIT_SLOTS) finish_beats(job);
          end
        end
      end
      // Completions leave in random order once due
      if (done_list.size() != 0) begin
        int unsigned pick;
        int unsigned ripe [$];
        ripe.delete();
        foreach (done_list[index]) if (done_list[index].due <= cycle) ripe.push_back(index);
        if (ripe.size() != 0) begin
          program_c job;
          pick = ripe[$urandom%ripe.size()];
          job  = done_list[pick].job;
          done_list.delete(pick);
          sched_alloc_prog_done_valid <= 1'b1;
          sched_alloc_prog_done.prog <= prog_id_t'(job.prog);
          sched_alloc_prog_done.status <= chance(fail_percent) ? FS_PROGRAM_FAIL : FS_OK;
          sched_alloc_prog_done.fail_mask <= '0;
          if (job.kind != KIND_SUMMARY && ($urandom % 1000) < prog_fail) begin
            int unsigned plane;
            plane = $urandom % PLANES;
            while (!job.plane_mask[plane]) plane = (plane + 1) % PLANES;
            sched_alloc_prog_done.status <= FS_PROGRAM_FAIL;
            sched_alloc_prog_done.fail_mask <= 4'(1 << plane);
            fail_reports.push_back('{job: job, mask: 4'(1 << plane)});
            fails_injected++;
            drop_failed_slots(job, plane);
          end
          if (job.kind == KIND_SUMMARY && ($urandom % 1000) < summary_fail) begin
            int unsigned plane;
            plane = $urandom % PLANES;
            while (!job.plane_mask[plane]) plane = (plane + 1) % PLANES;
            sched_alloc_prog_done.status <= FS_PROGRAM_FAIL;
            sched_alloc_prog_done.fail_mask <= 4'(1 << plane);
            fail_reports.push_back('{job: job, mask: 4'(1 << plane)});
            summary_fails++;
          end
          if (job.kind == KIND_DATA) begin
            job.open_work = job.cas_lpn.size();
            foreach (job.cas_lpn[index]) begin
              cas_expect[job.cas_lpn[index]] = job;
              cas_expect_slot[job.cas_lpn[index]] = job.cas_slot[index];
              cas_expect_ppa[job.cas_lpn[index]] = job.cas_ppa[index];
              cas_expect_gc[job.cas_lpn[index]] = job.cas_gc[index];
              cas_expect_old[job.cas_lpn[index]] = job.cas_old[index];
              cas_expect_frame[job.cas_lpn[index]] = job.cas_frame[index];
            end
          end else if (job.kind == KIND_MAP) begin
            job.open_work  = job.gtd_mpn.size();
            job.unaccepted = job.gtd_mpn.size();
            foreach (job.gtd_mpn[index]) begin
              gtd_expect[job.gtd_mpn[index]] = job;
              gtd_expect_cslot[job.gtd_mpn[index]] = job.gtd_cslot[index];
              gtd_expect_ppa[job.gtd_mpn[index]] = job.gtd_ppa[index];
              gtd_expect_relocate[job.gtd_mpn[index]] = job.gtd_relocate[index];
              gtd_expect_old[job.gtd_mpn[index]] = job.gtd_old[index];
              gtd_expect_frame[job.gtd_mpn[index]] = job.gtd_frame[index];
            end
          end else begin
            job.open_work = 0;
          end
          if (job.open_work == 0) retire(job);
        end
      end
    end
  end

  // The slots of the failed plane get no swap or update and wait to be placed again
  function automatic void drop_failed_slots(program_c job, int unsigned plane);
    program_c kept;
    kept = new;
    foreach (job.cas_lpn[index]) begin
      if (job.cas_plane[index] == plane) begin
        replay_items[job.stream].push_back(job.cas_item[index]);
        sb_swaps[job.sb]--;
      end else begin
        kept.cas_lpn.push_back(job.cas_lpn[index]);
        kept.cas_slot.push_back(job.cas_slot[index]);
        kept.cas_ppa.push_back(job.cas_ppa[index]);
        kept.cas_gc.push_back(job.cas_gc[index]);
        kept.cas_old.push_back(job.cas_old[index]);
        kept.cas_frame.push_back(job.cas_frame[index]);
      end
    end
    foreach (job.gtd_mpn[index]) begin
      if (job.gtd_plane[index] == plane) begin
        replay_items[job.stream].push_back(job.gtd_item[index]);
        sb_swaps[job.sb]--;
      end else begin
        kept.gtd_mpn.push_back(job.gtd_mpn[index]);
        kept.gtd_cslot.push_back(job.gtd_cslot[index]);
        kept.gtd_ppa.push_back(job.gtd_ppa[index]);
        kept.gtd_relocate.push_back(job.gtd_relocate[index]);
        kept.gtd_old.push_back(job.gtd_old[index]);
        kept.gtd_frame.push_back(job.gtd_frame[index]);
      end
    end
    job.cas_lpn = kept.cas_lpn;
    job.cas_slot = kept.cas_slot;
    job.cas_ppa = kept.cas_ppa;
    job.cas_gc = kept.cas_gc;
    job.cas_old = kept.cas_old;
    job.cas_frame = kept.cas_frame;
    job.gtd_mpn = kept.gtd_mpn;
    job.gtd_cslot = kept.gtd_cslot;
    job.gtd_ppa = kept.gtd_ppa;
    job.gtd_relocate = kept.gtd_relocate;
    job.gtd_old = kept.gtd_old;
    job.gtd_frame = kept.gtd_frame;
  endfunction

  // FAIL REPORTS AND ANSWERS (mm_fail)
  always @(posedge clk) begin
    fail_alloc_answer_valid <= 1'b0;
    if (rst_n && alloc_fail_prog_valid) begin
      fail_expect_t  report;
      fail_pending_t pending;
      int unsigned   first_free;
      bit            in_superblock;
      if (fail_reports.size() == 0) begin
        fail("fail report with no failed program");
      end else begin
        report = fail_reports.pop_front();
        if (int'(alloc_fail_prog.prog) != report.job.prog || int'(alloc_fail_prog.sb) != report.job.sb ||
            int'(alloc_fail_prog.page) != report.job.page ||
            int'(alloc_fail_prog.die) != report.job.die || alloc_fail_prog.fail_mask != report.mask) begin
          fail($sformatf("fail report prog %0d sb %0d page %0d die %0d mask %b, expected %0d %0d %0d %0d %b",
                         alloc_fail_prog.prog, alloc_fail_prog.sb, alloc_fail_prog.page,
                         alloc_fail_prog.die, alloc_fail_prog.fail_mask, report.job.prog,
                         report.job.sb, report.job.page, report.job.die, report.mask));
        end
        // Every page of the die that the stream has issued lies below the switch page
        in_superblock = stream_open[report.job.stream] && stream_sb[report.job.stream] == report.job.sb;
        first_free = 0;
        while (first_free * DIES + report.job.die < stream_unit[report.job.stream]) first_free++;
        if (in_superblock && int'(alloc_fail_prog.switch_page) < first_free &&
            alloc_fail_prog.switch_ok) begin
          fail($sformatf("switch page %0d of die %0d, but page %0d was already issued",
                         alloc_fail_prog.switch_page, report.job.die, first_free - 1));
        end
        if (alloc_fail_prog.switch_ok && !in_superblock) begin
          fail("switch page offered for a superblock the stream has left");
        end
        pending = '{
            due: cycle + 4 + ($urandom % (answer_delay + 1)),
            prog: report.job.prog,
            mask: report.mask,
            skipped: (!alloc_fail_prog.switch_ok || report.job.kind == KIND_SUMMARY ||
                      chance(skip_percent)) ? report.mask : 4'b0000,
            stream: report.job.stream,
            sb: report.job.sb,
            die: report.job.die,
            switch_page: alloc_fail_prog.switch_ok ? int'(alloc_fail_prog.switch_page) : PAGES_PER_BLOCK
        };
        fail_pending.push_back(pending);
      end
    end
    if (rst_n && fail_pending.size() != 0 && fail_pending[0].due <= cycle) begin
      fail_pending_t answer;
      answer = fail_pending.pop_front();
      fail_alloc_answer_valid <= 1'b1;
      fail_alloc_answer <= '{
          prog: prog_id_t'(answer.prog),
          spared: answer.mask & ~answer.skipped,
          skipped: answer.skipped
      };
      if (stream_open[answer.stream] && stream_sb[answer.stream] == answer.sb) begin
        for (int plane = 0; plane < PLANES; plane++) begin
          if (answer.skipped[plane] && answer.switch_page < PAGES_PER_BLOCK &&
              !absent_page[answer.stream].exists(answer.die * 4 + plane)) begin
            absent_page[answer.stream][answer.die*4+plane] = answer.switch_page;
            planes_skipped++;
          end
        end
      end
    end
  end

  // A map program gives its id back once mm_gtd has taken its last update, but it stays live for
  // the close until every update has finished.
  function automatic void free_id(program_c job);
    if (programs.exists(job.prog) && programs[job.prog] == job) programs.delete(job.prog);
  endfunction

  function automatic void retire(program_c job);
    free_id(job);
    stream_live[job.stream]--;
  endfunction

  // FORMAT WAIT
  // A format may be released only while no program of any stream is live
  always @(posedge clk) begin
    if (rst_n && alloc_csr_settled) begin
      for (int stream = 0; stream < 4; stream++) begin
        if (stream_live[stream] != 0) begin
          fail($sformatf("settled with %0d programs of stream %0d live", stream_live[stream],
                         stream));
        end
      end
    end
  end

  // TRANSLATION (mm_xlt)
  always @(posedge clk) begin
    xlt_alloc_rsp_valid <= 1'b0;
    alloc_xlt_req_ready <= chance(ready_percent);
    alloc_xlt_release_ready <= chance(ready_percent);
    if (rst_n) begin
      if (alloc_xlt_req_valid && alloc_xlt_req_ready) begin
        int unsigned lpn;
        lpn = int'(alloc_xlt_req.lpn);
        if (!cas_expect.exists(lpn)) begin
          fail($sformatf("compare-and-swap of lpn %0d that is not due", lpn));
        end else begin
          // A host slot expects its write-buffer slot, a GC slot the PPA it was copied from
          if (cas_expect_gc[lpn]) begin
            if (int'(alloc_xlt_req.expected.value) != cas_expect_old[lpn] ||
                alloc_xlt_req.expected.wb) begin
              fail($sformatf(
                   "GC compare-and-swap of lpn %0d expects %0h, old ppa %0h",
                   lpn,
                   alloc_xlt_req.expected,
                   cas_expect_old[lpn]
                   ));
            end
          end else if (int'(alloc_xlt_req.expected.value) != cas_expect_slot[lpn] ||
                       !alloc_xlt_req.expected.wb) begin
            fail($sformatf("compare-and-swap of lpn %0d expects %0h", lpn, alloc_xlt_req.expected));
          end
          if (int'(alloc_xlt_req.value.value) != cas_expect_ppa[lpn] || alloc_xlt_req.value.wb) begin
            fail($sformatf(
                 "compare-and-swap of lpn %0d writes %0h, expected ppa %0h",
                 lpn,
                 alloc_xlt_req.value,
                 cas_expect_ppa[lpn]
                 ));
          end
          if (alloc_xlt_req.op != XOP_CAS || alloc_xlt_req.src != REQ_ALLOC) begin
            fail("translation request is not an allocator compare-and-swap");
          end
          // Slots of one program are swapped in slot order
          if (cas_expect[lpn].cas_lpn[cas_expect[lpn].cas_sent] != lpn) begin
            fail($sformatf("compare-and-swap of lpn %0d out of slot order", lpn));
          end
          cas_expect[lpn].cas_sent++;
          cas_order.push_back('{lpn: lpn, slot: cas_expect_slot[lpn],
                              ctx: int'(alloc_xlt_req.ctx), answered: 1'b0, fence: 0,
                              owner: cas_expect[lpn], gc: cas_expect_gc[lpn],
                              frame: cas_expect_frame[lpn], cas_ok: 1'b0});
          answers.push_back('{due: cycle + 1 + ($urandom % (cas_delay + 1)),
                            ctx: int'(alloc_xlt_req.ctx)});
          cas_expect.delete(lpn);
          cas_expect_slot.delete(lpn);
          cas_expect_ppa.delete(lpn);
          cas_expect_gc.delete(lpn);
          cas_expect_old.delete(lpn);
          cas_expect_frame.delete(lpn);
        end
      end
      // With hold_answers, a compare-and-swap behaves as a miss on a map page that needs a
      // write-back, so no answer leaves while a map page waits for the map stream.
      if (answers.size() != 0 &&
          !(hold_answers != 0 && (expected[STREAM_MAP].size() != 0 || mshr_alloc_wb_valid))) begin
        int unsigned pick;
        int unsigned ripe [$];
        ripe.delete();
        foreach (answers[index]) if (answers[index].due <= cycle) ripe.push_back(index);
        if (ripe.size() != 0) begin
          int unsigned ctx;
          bit          found;
          pick = ripe[$urandom%ripe.size()];
          ctx  = answers[pick].ctx;
          answers.delete(pick);
          found = 1'b0;
          foreach (cas_order[index]) begin
            if (!found && !cas_order[index].answered && cas_order[index].ctx == ctx) begin
              found = 1'b1;
              cas_order[index].answered = 1'b1;
              cas_order[index].fence = $urandom % 256;
              cas_order[index].cas_ok = !chance(cas_order[index].gc ? lost_percent : fail_percent);
              sb_swaps[cas_order[index].owner.sb]--;
              xlt_alloc_rsp_valid <= 1'b1;
              xlt_alloc_rsp <= '{
                  op: XOP_CAS,
                  src: REQ_ALLOC,
                  ctx: ctx_t'(ctx),
                  lpn: lpn_t'(cas_order[index].lpn),
                  entry: '{wb: 1'b1, value: ppa_t'(cas_order[index].slot)},
                  version: '0,
                  cas_ok: cas_order[index].cas_ok,
                  epoch: '0,
                  fence: fence_t'(cas_order[index].fence)
              };
            end
          end
          if (!found) fail("answer for a context the bench does not hold");
        end
      end
      // Releases follow the compare-and-swap order of host slots, and GC slots are never released
      if (alloc_xlt_release_valid && alloc_xlt_release_ready) begin
        int first;
        first = -1;
        foreach (cas_order[index]) if (first < 0 && !cas_order[index].gc) first = index;
        if (first < 0 || !cas_order[first].answered) begin
          fail("release before its compare-and-swap was answered");
        end else begin
          cas_record_t record;
          record = cas_order[first];
          cas_order.delete(first);
          if (int'(alloc_xlt_release.slot) != record.slot ||
              int'(alloc_xlt_release.fence) != record.fence) begin
            fail($sformatf(
                 "release of slot %0d fence %0d, expected slot %0d fence %0d",
                 alloc_xlt_release.slot,
                 alloc_xlt_release.fence,
                 record.slot,
                 record.fence
                 ));
          end
          released_count++;
          if (!seq_of_slot.exists(record.slot) || seq_of_slot[record.slot].size() == 0) begin
            fail($sformatf("release of slot %0d, which no accepted page holds", record.slot));
          end else begin
            unreleased.delete(seq_of_slot[record.slot].pop_front());
          end
          record.owner.open_work--;
          if (record.owner.open_work == 0) retire(record.owner);
        end
      end
      // Each GC slot is answered once, after its swap, with the outcome of the swap
      if (alloc_gc_done_valid) begin
        int found;
        found = -1;
        foreach (cas_order[index]) begin
          if (found < 0 && cas_order[index].gc && cas_order[index].answered &&
              cas_order[index].frame == int'(alloc_gc_done.frame)) begin
            found = index;
          end
        end
        if (found < 0) begin
          fail($sformatf(
               "relocation answer for frame %0h with no finished swap", alloc_gc_done.frame));
        end else begin
          cas_record_t record;
          record = cas_order[found];
          cas_order.delete(found);
          if (alloc_gc_done.map || alloc_gc_done.cas_ok != record.cas_ok) begin
            fail($sformatf(
                 "relocation answer for frame %0h: map %0d cas_ok %0d, swap gave %0d",
                 alloc_gc_done.frame,
                 alloc_gc_done.map,
                 alloc_gc_done.cas_ok,
                 record.cas_ok
                 ));
          end
          frame_busy[record.frame-int'(GC_FRAME_BASE)] = 1'b0;
          gc_answered++;
          if (!record.cas_ok) gc_lost++;
          record.owner.open_work--;
          if (record.owner.open_work == 0) retire(record.owner);
        end
      end
    end
  end

  // DIRECTORY (mm_gtd)
  // Updates finish in order, each after a random delay, with one pulse back per update.
  always @(posedge clk) begin
    alloc_gtd_update_ready <= chance(ready_percent);
    gtd_alloc_update_done_valid <= 1'b0;
    if (rst_n && alloc_gtd_update_valid && alloc_gtd_update_ready) begin
      int unsigned mpn;
      mpn = int'(alloc_gtd_update.mpn);
      if (!gtd_expect.exists(mpn)) begin
        fail($sformatf("directory update of map page %0d that is not due", mpn));
      end else begin
        program_c owner;
        if (int'(alloc_gtd_update.ppa) != gtd_expect_ppa[mpn]) begin
          fail($sformatf(
               "directory update of map page %0d: ppa %0h, expected %0h",
               mpn,
               alloc_gtd_update.ppa,
               gtd_expect_ppa[mpn]
               ));
        end
        if (gtd_expect_relocate[mpn]) begin
          if (!alloc_gtd_update.relocate || int'(alloc_gtd_update.expected) != gtd_expect_old[mpn] ||
              longint'(alloc_gtd_update.frame) != longint'(gtd_expect_frame[mpn])) begin
            fail($sformatf(
                 "relocation of map page %0d: relocate %0d expected %0h frame %0h, want %0h %0h",
                 mpn,
                 alloc_gtd_update.relocate,
                 alloc_gtd_update.expected,
                 alloc_gtd_update.frame,
                 gtd_expect_old[mpn],
                 gtd_expect_frame[mpn]
                 ));
          end
        end else if (alloc_gtd_update.relocate || alloc_gtd_update.expected != '0 ||
                     alloc_gtd_update.frame != '0 ||
                     int'(alloc_gtd_update.cslot) != gtd_expect_cslot[mpn]) begin
          fail($sformatf(
               "write-back of map page %0d: relocate %0d cslot %0d, expected cslot %0d",
               mpn,
               alloc_gtd_update.relocate,
               alloc_gtd_update.cslot,
               gtd_expect_cslot[mpn]
               ));
        end
        owner = gtd_expect[mpn];
        updates.push_back('{due: cycle + 1 + ($urandom % (gtd_delay + 1)), owner: owner,
                          relocate: gtd_expect_relocate[mpn], frame: gtd_expect_frame[mpn]});
        gtd_expect.delete(mpn);
        gtd_expect_cslot.delete(mpn);
        gtd_expect_ppa.delete(mpn);
        gtd_expect_relocate.delete(mpn);
        gtd_expect_old.delete(mpn);
        gtd_expect_frame.delete(mpn);
        gtd_count++;
        owner.unaccepted--;
        if (owner.unaccepted == 0) free_id(owner);
      end
    end
    if (rst_n && updates.size() != 0 && updates[0].due <= cycle) begin
      update_t update;
      update = updates.pop_front();
      gtd_alloc_update_done_valid <= 1'b1;
      sb_swaps[update.owner.sb]--;
      if (update.relocate) begin
        for (int frame = 0; frame < 4; frame++) begin
          frame_busy[update.frame-int'(GC_FRAME_BASE)+frame] = 1'b0;
        end
        relocations++;
      end
      update.owner.open_work--;
      if (update.owner.open_work == 0) retire(update.owner);
    end
  end

  // RELOCATIONS (mm_gc)
  // Frames come from a pool of 64, four aligned ones for a map page, and return when the page
  // is answered.
  function automatic int free_frame(bit map);
    for (int frame = 0; frame < GC_FRAMES; frame += map ? 4 : 1) begin
      bit taken;
      taken = 1'b0;
      for (int member = 0; member < (map ? 4 : 1); member++) taken |= frame_busy[frame+member];
      if (!taken) return frame;
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      gc_alloc_page_valid <= 1'b0;
      gc_alloc_map_hold   <= 1'b0;
    end else begin
      if (gc_alloc_page_valid && gc_alloc_page_ready) begin
        item_t item;
        item = '{
            is_map: gc_alloc_page.map,
            id: int'(gc_alloc_page.id),
            version: longint'(gc_alloc_page.version),
            aux: 0,
            handed: cycle,
            relocate: 1'b1,
            frame: int'(gc_alloc_page.frame),
            old_ppa: int'(gc_alloc_page.old_ppa)
        };
        expected[gc_alloc_page.map?STREAM_MAP : STREAM_GC].push_back(item);
        if (gc_alloc_page.map && gc_alloc_map_hold) relocations_held++;
        gc_accepted++;
        gc_alloc_page_valid <= 1'b0;
      end
      if ((!gc_alloc_page_valid || gc_alloc_page_ready) && traffic_on && alloc_csr_init_done &&
          gc_offered < gc_pages && ($urandom % 1000) < gc_rate) begin
        bit map;
        int frame;
        map   = chance(gc_map_percent);
        frame = free_frame(map);
        if (frame >= 0) begin
          gc_page_t page;
          for (int member = 0; member < (map ? 4 : 1); member++) frame_busy[frame+member] = 1'b1;
          page.map = map;
          page.version = {$urandom, $urandom};
          page.frame = frame_t'(GC_FRAME_BASE + longint'(frame));
          if (map) begin
            page.id = MM_LPN_W'(next_gc_mpn);
            page.old_ppa = ppa_t'(($urandom % 32'h7FFF_FFF0) & ~32'd3);
            next_gc_mpn = next_gc_mpn + 1;
          end else begin
            page.id = MM_LPN_W'(next_gc_lpn);
            page.old_ppa = ppa_t'($urandom % 32'h7FFF_FFF0);
            next_gc_lpn = next_gc_lpn + 1 + ($urandom % 5);
          end
          gc_alloc_page_valid <= 1'b1;
          gc_alloc_page <= page;
          gc_offered++;
        end
      end
      // The hold changes in phases of 500 cycles
      if (cycle % 500 == 0) gc_alloc_map_hold <= traffic_on && chance(hold_percent);
      if (mshr_alloc_wb_valid && mshr_alloc_wb_ready && gc_alloc_map_hold) begin
        fail("write-back taken while the map hold is high");
      end
      if (mshr_alloc_wb_valid && gc_alloc_map_hold) held_waits++;
    end
  end

  // DRAM
  always @(posedge clk) begin
    dram_alloc_b_valid  <= 1'b0;
    alloc_dram_aw_ready <= chance(ready_percent);
    alloc_dram_w_ready  <= chance(ready_percent);
    if (rst_n) begin
      if (alloc_dram_aw_valid && alloc_dram_aw_ready) aw_queue.push_back(alloc_dram_aw);
      if (alloc_dram_w_valid && alloc_dram_w_ready) w_queue.push_back(alloc_dram_w);
      if (aw_queue.size() != 0 && w_queue.size() > int'(aw_queue[0].len)) begin
        dram_a_t burst;
        write_t  write;
        burst = aw_queue.pop_front();
        write.address.delete();
        write.data.delete();
        write.strobe.delete();
        write.due = cycle + 1 + ($urandom % 30);
        write.id  = int'(burst.id);
        if (burst.addr[4:0] != 0) fail("summary write not aligned to a line");
        for (int beat = 0; beat <= int'(burst.len); beat++) begin
          dram_w_t data;
          data = w_queue.pop_front();
          if (data.last != (beat == int'(burst.len))) fail("write last flag misplaced");
          write.address.push_back(longint'(burst.addr) + beat * 32);
          write.data.push_back(data.data);
          write.strobe.push_back(data.strb);
        end
        writes.push_back(write);
      end
      if (writes.size() != 0 && writes[0].due <= cycle) begin
        write_t write;
        write = writes.pop_front();
        foreach (write.address[beat]) begin
          for (int lane = 0; lane < 32; lane++) begin
            if (write.strobe[beat][lane])
              memory[write.address[beat]+lane] = write.data[beat][lane*8+:8];
          end
        end
        dram_alloc_b_valid <= 1'b1;
        dram_alloc_b <= '{id: MM_DRAM_LID_W'(write.id), resp: 2'b00};
      end
    end
  end

  // TEST SEQUENCE
  // A superblock whose summary units are all issued must also have been closed
  function automatic bit drained();
    if (fail_reports.size() != 0 || fail_pending.size() != 0) return 1'b0;
    for (int stream = 0; stream < 4; stream++) begin
      if (expected[stream].size() != 0 || replay_items[stream].size() != 0) return 1'b0;
      if (stream_open[stream] && stream_unit[stream] == UNITS) return 1'b0;
    end
    return programs.size() == 0 && fetch_queue.size() == 0 && fetch_current == null &&
        done_list.size() == 0 && cas_order.size() == 0 && cas_expect.size() == 0 &&
        gtd_expect.size() == 0 && updates.size() == 0 && credits == CREDITS &&
        writes.size() == 0 && !mshr_alloc_wb_valid && !gc_alloc_page_valid;
  endfunction

  initial begin
    errors = 0;
    finished = 1'b0;
    rst_n = 1'b0;
    traffic_on = 1'b0;
    end_flush = 1'b0;
    next_lpn = 100;
    next_version = 1;
    next_wb_slot = 0;
    next_seq = 0;
    host_accepted = 0;
    release_hold = 1'b0;
    ring_pads = 0;
    oldest_wait_max = 0;
    cmd_alloc_accept_valid = 1'b0;
    cmd_alloc_accept = '0;
    next_mpn = 7;
    next_sb = 1;
    host_sent = 0;
    program_count = 0;
    padded_count = 0;
    early_pads = 0;
    flush_count = 0;
    stat_programs = 0;
    released_count = 0;
    gtd_count = 0;
    close_count = 0;
    last_flush = 0;
    gc_lost = 0;
    relocations_held = 0;
    held_waits = 0;
    next_gc_lpn = 32'h1000_0000;
    next_gc_mpn = 200000;
    fails_injected = 0;
    summary_fails = 0;
    slots_replayed = 0;
    planes_skipped = 0;
    units_skipped = 0;
    fail_alloc_answer = '0;
    foreach (stream_closes[stream]) stream_closes[stream] = 0;
    gc_alloc_page = '0;
    cmd_alloc_page = '0;
    mshr_alloc_wb = '0;
    sched_alloc_beat_req = '0;
    sched_alloc_prog_done = '0;
    xlt_alloc_rsp = '0;
    blk_alloc_grant = '0;
    dram_alloc_b = '0;
    clear_models();
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("pages=%d", host_pages)) host_pages = 1000;
    if (!$value$plusargs("maps=%d", map_pages)) map_pages = 0;
    if (!$value$plusargs("host_rate=%d", host_rate)) host_rate = 80;
    if (!$value$plusargs("map_rate=%d", map_rate)) map_rate = 100;  // per thousand cycles
    if (!$value$plusargs("cold=%d", cold_percent)) cold_percent = 30;
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 70;
    if (!$value$plusargs("flush_rate=%d", flush_rate)) flush_rate = 0;
    if (!$value$plusargs("pad_timeout=%d", pad_timeout)) pad_timeout = PAD_OFF;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("fail=%d", fail_percent)) fail_percent = 0;
    if (!$value$plusargs("cycles=%d", max_cycles)) max_cycles = 200000;
    if (!$value$plusargs("pad_upper=%d", pad_upper)) pad_upper = 0;
    if (!$value$plusargs("done_delay=%d", done_delay)) done_delay = 200;
    if (!$value$plusargs("quiet_flush=%d", quiet_flush)) quiet_flush = 0;
    if (!$value$plusargs("hold_answers=%d", hold_answers)) hold_answers = 0;
    if (!$value$plusargs("gc=%d", gc_pages)) gc_pages = 0;
    if (!$value$plusargs("gc_rate=%d", gc_rate)) gc_rate = 300;  // per thousand cycles
    if (!$value$plusargs("gc_map=%d", gc_map_percent)) gc_map_percent = 0;
    if (!$value$plusargs("lost=%d", lost_percent)) lost_percent = 0;
    if (!$value$plusargs("cas_delay=%d", cas_delay)) cas_delay = 40;
    if (!$value$plusargs("gtd_delay=%d", gtd_delay)) gtd_delay = 0;
    if (!$value$plusargs("hold=%d", hold_percent)) hold_percent = 0;
    if (!$value$plusargs("min_closes=%d", min_closes)) min_closes = 0;
    if (!$value$plusargs("ring_hold=%d", ring_hold)) ring_hold = 1;
    if (!$value$plusargs("ring_bound=%d", ring_bound)) ring_bound = 0;
    if (!$value$plusargs("max_command=%d", max_command)) max_command = 1;
    if (!$value$plusargs("shuffle=%d", shuffle)) shuffle = 0;
    if (!$value$plusargs("prog_fail=%d", prog_fail)) prog_fail = 0;
    if (!$value$plusargs("summary_fail=%d", summary_fail)) summary_fail = 0;
    if (!$value$plusargs("skip=%d", skip_percent)) skip_percent = 0;
    if (!$value$plusargs("answer_delay=%d", answer_delay)) answer_delay = 300;
    void'($urandom(seed * 7 + PLANES));

    wait (run === 1'b1);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    traffic_on = 1'b1;

    // Reset in mid-traffic, then carry on with the pages still to send
    if (reset_at != 0) begin
      repeat (reset_at) @(negedge clk);
      rst_n = 1'b0;
      repeat (2) @(negedge clk);
      clear_models();
      repeat (2) @(negedge clk);
      rst_n = 1'b1;
      $display("[planes %0d] reset at cycle %0d", PLANES, cycle);
    end

    while (host_accepted < host_pages || waiting.size() > (ring_hold != 0 ? 1 : 0) ||
           map_offered < map_pages || mshr_alloc_wb_valid || gc_offered < gc_pages ||
           gc_alloc_page_valid) begin
      @(negedge clk);
    end
    // A flush after a quiet spell must pad every partial unit within a few cycles, and the page
    // held back joins only after that
    if (quiet_flush != 0) begin
      repeat (quiet_flush) @(negedge clk);
      if (early_pads != 0) fail("pads before any flush");
      end_flush = 1'b1;
      repeat (150) @(negedge clk);
      for (int stream = 0; stream < 4; stream++) begin
        if (expected[stream].size() != 0) begin
          fail($sformatf(
               "stream %0d still holds %0d slots 150 cycles after a flush",
               stream,
               expected[stream].size()
               ));
        end
      end
      release_hold = 1'b1;
    end else begin
      release_hold = 1'b1;
      while (waiting.size() != 0) @(negedge clk);
      end_flush = 1'b1;
    end

    while (!drained() && cycle < max_cycles) @(negedge clk);
    repeat (20) @(negedge clk);
    traffic_on = 1'b0;

    // END OF TEST CHECKS
    if (!drained()) begin
      fail($sformatf(
           "not drained: %0d/%0d/%0d/%0d slots, %0d programs, %0d compare-and-swaps",
           expected[0].size(),
           expected[1].size(),
           expected[2].size(),
           expected[3].size(),
           programs.size(),
           cas_order.size()
           ));
    end
    if (unreleased.size() != 0) fail($sformatf("%0d accepted pages never released", unreleased.size()));
    // The last records can still wait for their acknowledge
    while (record_acks.size() != 0 && cycle < max_cycles) @(negedge clk);
    repeat (4) @(negedge clk);
    if (!alloc_csr_settled) begin
      fail($sformatf(
           "not settled once drained: streams %b, summaries %b, holds %b, owed %b, %0d free entries, close %0d, journal %0d, replay %0d",
           u_dut.stream_settled, u_dut.summary_idle, u_dut.stream_hold, u_dut.stream_owed,
           u_dut.free_count_q, u_dut.close_idle, u_dut.journal_idle, u_dut.replay_valid));
    end
    if (ring_bound != 0 && ring_pads == 0) fail("no unit was padded for the oldest slot");
    $display("[planes %0d] %0d units padded for the oldest slot, oldest page waited %0d cycles at most",
             PLANES, ring_pads, oldest_wait_max);
    if (early_pads > 3 * flush_count) begin
      fail($sformatf("%0d units padded early for %0d flushes", early_pads, flush_count));
    end
    if (u_dut.u_mm_alloc_chk.failures != 0) begin
      fail($sformatf("%0d checker properties failed", u_dut.u_mm_alloc_chk.failures));
    end
    if (close_count < min_closes) begin
      fail($sformatf("%0d superblocks closed, the test needs %0d", close_count, min_closes));
    end
    if (gc_answered + relocations != gc_accepted) begin
      fail($sformatf(
           "%0d relocations taken, %0d slots and %0d map pages answered",
           gc_accepted,
           gc_answered,
           relocations
           ));
    end
    // A test with the hold and both kinds of map traffic must see write-backs wait on the hold
    // while relocations go ahead
    if (hold_percent != 0 && gc_map_percent != 0 && map_pages != 0 &&
        (relocations_held == 0 || held_waits == 0)) begin
      fail($sformatf(
           "hold not exercised: %0d relocations held, %0d write-back waits",
           relocations_held,
           held_waits
           ));
    end
    if (lost_percent != 0 && gc_lost == 0) fail("no lost swap was answered");
    if (prog_fail != 0 && (fails_injected == 0 || slots_replayed == 0)) begin
      fail($sformatf("%0d programs failed and %0d slots were programmed again", fails_injected,
                     slots_replayed));
    end
    if (skip_percent != 0 && planes_skipped == 0) fail("no plane was left out");
    if (summary_fail != 0 && summary_fails < min_closes) begin
      fail($sformatf("%0d summary programs failed, the test needs %0d", summary_fails, min_closes));
    end
    for (int stream = 0; stream < 4; stream++) begin
      foreach (replay_items[stream][index]) begin
        fail($sformatf("slot %0d of a failed plane of stream %0d was never programmed again",
                       replay_items[stream][index].id, stream));
      end
    end
    if (stat_programs != program_count - program_base) begin
      fail($sformatf(
           "%0d program statistics for %0d programs", stat_programs, program_count - program_base));
    end
    $display(
        "[planes %0d] %0d cycles, %0d programs, %0d padded, %0d releases, %0d directory updates, %0d closes, %0d flushes, %0d free entries at least, %0d errors",
        PLANES, cycle, program_count, padded_count, released_count, gtd_count, close_count,
        flush_count, free_low_mark, errors);
    $display(
        "[planes %0d] %0d GC slots answered (%0d lost), %0d map pages relocated (%0d under the hold), closes per stream %0d/%0d/%0d/%0d",
        PLANES, gc_answered, gc_lost, relocations, relocations_held, stream_closes[0],
        stream_closes[1], stream_closes[2], stream_closes[3]);
    $display("[planes %0d] %0d programs failed, %0d slots programmed again, %0d planes left out, %0d units passed over, %0d summary programs failed",
             PLANES, fails_injected, slots_replayed, planes_skipped, units_skipped, summary_fails);
    finished = 1'b1;
  end

endmodule
