// One geometry of mm_gc with models of mm_blk, mm_xlt, mm_gtd, mm_sched, mm_alloc and the DRAM.
module tb_gc_harness
  import mm_pkg::*;
#(
    parameter int unsigned CHANNELS = 4,
    parameter int unsigned WAYS = 1,
    parameter int unsigned PLANES = 1,
    parameter int unsigned PAGES_PER_BLOCK = 16,
    parameter int unsigned SUPERBLOCKS = 32,
    parameter int unsigned LOGICAL_PAGES = 4960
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
  localparam int unsigned SUMMARY_WORDS_PER_SLOT = 1024;
  localparam int unsigned SUMMARY_SLOTS = (SLOTS_PER_SB + SUMMARY_WORDS_PER_SLOT - 1) /
      SUMMARY_WORDS_PER_SLOT;
  localparam int unsigned SUMMARY_UNITS = (SUMMARY_SLOTS + UNIT_SLOTS - 1) / UNIT_SLOTS;
  localparam int unsigned DATA_SLOTS = SLOTS_PER_SB - SUMMARY_UNITS * UNIT_SLOTS;
  localparam int unsigned MAP_PAGES = (LOGICAL_PAGES + 4095) / 4096;
  localparam longint unsigned GC_BASE = 64'h40_0000_0000;
  localparam longint unsigned SUMMARY_BYTES = longint'(SLOTS_PER_SB) * 4;
  localparam longint unsigned AREA_BYTES = (SUMMARY_BYTES + 16383) / 16384 * 16384;
  localparam int unsigned AREA_FRAMES = int'(AREA_BYTES >> 12);
  localparam longint unsigned FRAME_BASE = (GC_BASE + 2 * AREA_BYTES) >> 12;
  localparam int unsigned FRAMES = 64;
  localparam longint unsigned TOKEN_FRAME = FRAME_BASE + FRAMES;
  localparam int unsigned TRAP_LPNS = 64;  // LPNs that only summary slots name
  localparam int unsigned DEST_SB = SUPERBLOCKS - 1;
  localparam int unsigned HOST_SB = SUPERBLOCKS - 2;
  localparam int unsigned OTHER_SB = SUPERBLOCKS - 3;
  localparam int unsigned PAD = 32'hFFFF_FFFF;
  localparam int unsigned ENTRY_UNMAPPED = 32'h7FFF_FFFF;
  localparam int unsigned ENTRY_UNC = 32'h7FFF_FFFE;
  localparam int unsigned ST_FREE = 0;
  localparam int unsigned ST_CLOSED = 1;
  localparam int unsigned ST_VICTIM = 2;
  localparam int unsigned ST_FENCING = 3;
  localparam int unsigned ST_FENCED = 4;
  localparam int unsigned ST_ERASED = 5;

  function automatic int unsigned index_width();
    return $clog2(SLOTS_PER_SB);
  endfunction

  // SETTINGS
  int unsigned seed;
  int unsigned data_count;
  int unsigned map_count;
  int unsigned cold_count;
  int unsigned empty_count;
  int unsigned valid_percent;
  int unsigned pad_percent;
  int unsigned live_percent;
  int unsigned host_rate;
  int unsigned dir_rate;
  int unsigned stale;
  int unsigned ready_percent;
  int unsigned latency;
  int unsigned done_delay;
  int unsigned unc_percent;
  int unsigned lost_percent;  // victims whose summary the block table marks as lost
  bit sb_lost[int unsigned];
  int unsigned token_reads;
  int unsigned summary_writes;
  int unsigned lost_victims;
  int unsigned map_unc_percent;
  int unsigned erase_fail_percent;
  int unsigned preempt_after;
  int unsigned reset_at;
  int unsigned max_cycles;
  int expect_clears;
  int unsigned min_frames;
  int unsigned min_lookups;
  int unsigned mark_race;  // percent of marks that a host write or write-back overtakes
  int unsigned ack_delay;
  bit ack_now;  // acknowledge each record in the cycle it is taken
  int min_map_lost;

  // DUT PORTS
  logic rst_n;
  cfg_t cfg;
  logic [MM_SB_W:0] blk_gc_free_count;
  blk_gc_status_t blk_gc_status;
  logic gc_blk_victim_req_valid;
  logic gc_blk_victim_req_ready;
  victim_kind_e gc_blk_victim_req;
  logic blk_gc_victim_valid;
  gc_victim_t blk_gc_victim;
  logic blk_gc_zero_valid;
  sb_t blk_gc_zero;
  logic gc_blk_clear_valid;
  logic gc_blk_clear_ready;
  sb_t gc_blk_clear;
  logic gc_blk_fence_valid;
  logic gc_blk_fence_ready;
  sb_t gc_blk_fence;
  logic blk_gc_fence_done_valid;
  sb_t blk_gc_fence_done;
  logic gc_blk_erased_valid;
  logic gc_blk_erased_ready;
  gc_erased_t gc_blk_erased;
  logic gc_fail_erase_valid;
  fail_erase_t gc_fail_erase;
  fail_erase_t expected_erase_fails[$];
  logic gc_xlt_req_valid;
  logic gc_xlt_req_ready;
  xlt_req_t gc_xlt_req;
  logic xlt_gc_rsp_valid;
  xlt_rsp_t xlt_gc_rsp;
  logic gc_gtd_lookup_valid;
  logic gc_gtd_lookup_ready;
  gc_gtd_lookup_t gc_gtd_lookup;
  logic gtd_gc_loc_valid;
  gtd_gc_loc_t gtd_gc_loc;
  logic gc_sched_read_valid;
  logic gc_sched_read_ready;
  flash_read_t gc_sched_read;
  logic sched_gc_read_done_valid;
  flash_read_done_t sched_gc_read_done;
  logic gc_sched_erase_valid;
  logic gc_sched_erase_ready;
  erase_req_t gc_sched_erase;
  logic sched_gc_erase_done_valid;
  erase_done_t sched_gc_erase_done;
  logic gc_alloc_page_valid;
  logic gc_alloc_page_ready;
  gc_page_t gc_alloc_page;
  logic alloc_gc_done_valid;
  gc_page_done_t alloc_gc_done;
  logic gtd_gc_done_valid;
  gc_page_done_t gtd_gc_done;
  logic gc_alloc_map_hold;
  logic [1:0] gc_alloc_moving;
  logic gc_dram_ar_valid;
  logic gc_dram_ar_ready;
  dram_a_t gc_dram_ar;
  logic dram_gc_r_valid;
  dram_r_t dram_gc_r;
  logic gc_dram_aw_valid;
  logic gc_dram_aw_ready;
  logic gc_dram_w_ready;
  logic dram_gc_b_valid;
  dram_a_t gc_dram_aw;
  logic gc_dram_w_valid;
  dram_w_t gc_dram_w;
  logic gc_gtd_lost_valid;
  logic gc_gtd_lost_ready;
  gc_map_lost_t gc_gtd_lost;
  logic gc_ckpt_event_valid;
  logic gc_ckpt_event_ready;
  journal_event_t gc_ckpt_event;
  logic ckpt_gc_event_ack;
  logic model_ack;
  logic gc_ckpt_mark_valid;
  logic gc_ckpt_mark_ready;
  journal_event_t gc_ckpt_mark;
  logic ckpt_gc_mark_ack;
  logic model_mark_ack;
  gc_stat_t gc_csr_stat;
  irq_event_t gc_csr_irq;
  logic gc_csr_init_done;

  mm_gc #(
      .CHANNELS(CHANNELS),
      .WAYS(WAYS),
      .PLANES(PLANES),
      .PAGES_PER_BLOCK(PAGES_PER_BLOCK),
      .SUPERBLOCKS(SUPERBLOCKS),
      .LOGICAL_PAGES(LOGICAL_PAGES)
  ) u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .cfg                      (cfg),
      .blk_gc_free_count        (blk_gc_free_count),
      .blk_gc_status            (blk_gc_status),
      .gc_blk_victim_req_valid  (gc_blk_victim_req_valid),
      .gc_blk_victim_req_ready  (gc_blk_victim_req_ready),
      .gc_blk_victim_req        (gc_blk_victim_req),
      .blk_gc_victim_valid      (blk_gc_victim_valid),
      .blk_gc_victim            (blk_gc_victim),
      .blk_gc_zero_valid        (blk_gc_zero_valid),
      .blk_gc_zero              (blk_gc_zero),
      .blk_gc_release_valid     (1'b0),
      .gc_blk_release_ready     (),
      .blk_gc_release           ('0),
      .gc_blk_clear_valid       (gc_blk_clear_valid),
      .gc_blk_clear_ready       (gc_blk_clear_ready),
      .gc_blk_clear             (gc_blk_clear),
      .gc_blk_fence_valid       (gc_blk_fence_valid),
      .gc_blk_fence_ready       (gc_blk_fence_ready),
      .gc_blk_fence             (gc_blk_fence),
      .blk_gc_fence_done_valid  (blk_gc_fence_done_valid),
      .blk_gc_fence_done        (blk_gc_fence_done),
      .gc_blk_erased_valid      (gc_blk_erased_valid),
      .gc_blk_erased_ready      (gc_blk_erased_ready),
      .gc_blk_erased            (gc_blk_erased),
      .gc_fail_erase_valid      (gc_fail_erase_valid),
      .gc_fail_erase            (gc_fail_erase),
      .gc_xlt_req_valid         (gc_xlt_req_valid),
      .gc_xlt_req_ready         (gc_xlt_req_ready),
      .gc_xlt_req               (gc_xlt_req),
      .xlt_gc_rsp_valid         (xlt_gc_rsp_valid),
      .xlt_gc_rsp               (xlt_gc_rsp),
      .gc_gtd_lookup_valid      (gc_gtd_lookup_valid),
      .gc_gtd_lookup_ready      (gc_gtd_lookup_ready),
      .gc_gtd_lookup            (gc_gtd_lookup),
      .gtd_gc_loc_valid         (gtd_gc_loc_valid),
      .gtd_gc_loc               (gtd_gc_loc),
      .gc_gtd_lost_valid        (gc_gtd_lost_valid),
      .gc_gtd_lost_ready        (gc_gtd_lost_ready),
      .gc_gtd_lost              (gc_gtd_lost),
      .gc_sched_read_valid      (gc_sched_read_valid),
      .gc_sched_read_ready      (gc_sched_read_ready),
      .gc_sched_read            (gc_sched_read),
      .sched_gc_read_done_valid (sched_gc_read_done_valid),
      .sched_gc_read_done       (sched_gc_read_done),
      .gc_sched_erase_valid     (gc_sched_erase_valid),
      .gc_sched_erase_ready     (gc_sched_erase_ready),
      .gc_sched_erase           (gc_sched_erase),
      .sched_gc_erase_done_valid(sched_gc_erase_done_valid),
      .sched_gc_erase_done      (sched_gc_erase_done),
      .gc_alloc_page_valid      (gc_alloc_page_valid),
      .gc_alloc_page_ready      (gc_alloc_page_ready),
      .gc_alloc_page            (gc_alloc_page),
      .alloc_gc_done_valid      (alloc_gc_done_valid),
      .alloc_gc_done            (alloc_gc_done),
      .gtd_gc_done_valid        (gtd_gc_done_valid),
      .gtd_gc_done              (gtd_gc_done),
      .gc_alloc_map_hold        (gc_alloc_map_hold),
      .gc_alloc_moving          (gc_alloc_moving),
      .gc_dram_ar_valid         (gc_dram_ar_valid),
      .gc_dram_ar_ready         (gc_dram_ar_ready),
      .gc_dram_ar               (gc_dram_ar),
      .dram_gc_r_valid          (dram_gc_r_valid),
      .dram_gc_r                (dram_gc_r),
      .gc_dram_aw_valid         (gc_dram_aw_valid),
      .gc_dram_aw_ready         (gc_dram_aw_ready),
      .gc_dram_aw               (gc_dram_aw),
      .gc_dram_w_valid          (gc_dram_w_valid),
      .gc_dram_w_ready          (gc_dram_w_ready),
      .gc_dram_w                (gc_dram_w),
      .dram_gc_b_valid          (dram_gc_b_valid),
      .dram_gc_b                ('0),
      .gc_ckpt_event_valid      (gc_ckpt_event_valid),
      .gc_ckpt_event_ready      (gc_ckpt_event_ready),
      .gc_ckpt_event            (gc_ckpt_event),
      .ckpt_gc_event_ack        (ckpt_gc_event_ack),
      .gc_ckpt_mark_valid       (gc_ckpt_mark_valid),
      .gc_ckpt_mark_ready       (gc_ckpt_mark_ready),
      .gc_ckpt_mark             (gc_ckpt_mark),
      .ckpt_gc_mark_ack         (ckpt_gc_mark_ack),
      .gc_csr_stat              (gc_csr_stat),
      .gc_csr_irq               (gc_csr_irq),
      .gc_csr_init_done         (gc_csr_init_done),
      .csr_gc_format            (1'b0),
      .csr_gc_format_busy       (1'b0),
      .gc_csr_idle              ()
  );

  assign ckpt_gc_event_ack = ack_now ? gc_ckpt_event_valid && gc_ckpt_event_ready : model_ack;
  assign ckpt_gc_mark_ack = ack_now ? gc_ckpt_mark_valid && gc_ckpt_mark_ready : model_mark_ack;

  // MODEL STATE
  typedef struct {
    int unsigned due;
    int unsigned value;
  } timed_t;

  typedef struct {
    int unsigned due;
    xlt_req_t    request;
  } timed_xlt_t;

  typedef struct {
    int unsigned    due;
    gc_gtd_lookup_t request;
  } timed_gtd_t;

  typedef struct {
    int unsigned due;
    flash_read_t request;
  } timed_read_t;

  typedef struct {
    int unsigned due;
    erase_req_t  request;
  } timed_erase_t;

  typedef struct {
    int unsigned due;
    gc_page_t    page;
  } timed_page_t;

  typedef struct {
    int unsigned due;
    dram_a_t     request;
  } timed_line_t;

  typedef struct {
    int unsigned  due;
    gc_map_lost_t request;
  } timed_lost_t;

  // A record the journal expects, and the frames and victim it holds until its acknowledge
  typedef struct {
    journal_event_t content;
    int unsigned    first_frame;
    int unsigned    frames;
    int             sb;
  } record_t;

  typedef struct {
    int unsigned due;
    record_t     record;
  } timed_record_t;

  int unsigned cycle = 0;
  int unsigned map_entry[int unsigned];  // LPN to entry
  int unsigned dir_entry[int unsigned];  // map page to PPA
  token_t flash_token[int unsigned];  // PPA to token
  int unsigned summary_word[int unsigned];  // PPA to its summary word
  int unsigned dram_word[longint unsigned];  // DRAM word address to word
  int sb_count[int unsigned];
  int unsigned sb_state[int unsigned];
  bit sb_map[int unsigned];
  bit sb_cold[int unsigned];
  int unsigned sb_nonpad[int unsigned];  // slots (data) or plane pages (map) to look up
  int unsigned sb_checked[int unsigned];  // lookups answered
  int unsigned sb_reads[int unsigned];  // reads in flight
  int unsigned sb_moves[int unsigned];  // pages handed over and not yet done
  int unsigned sb_summary_reads[int unsigned];
  bit sb_erased_die[int unsigned][int unsigned];
  int unsigned sb_erase_done[int unsigned];
  logic [MM_ERASE_W-1:0] sb_erases[int unsigned];  // erase count the block unit reports
  bit sb_erase_fail[int unsigned];
  bit sb_zero_sent[int unsigned];
  bit sb_was_empty[int unsigned];
  int unsigned zero_cycle[int unsigned];
  int unsigned clear_rise;
  bit clear_prev;
  int unsigned lpn_sb[int unsigned];
  int unsigned lpn_looked[int unsigned];
  bit lpn_overwritten[int unsigned];
  int unsigned lpn_ppa[int unsigned];  // the victim slot of each LPN
  bit valid_at_start[int unsigned];  // PPA
  int unsigned relocated_times[int unsigned];  // PPA
  bit frame_busy[int unsigned];
  int unsigned tracked_lpns[$];
  int unsigned tracked_mpns[$];
  int unsigned next_lpn;
  longint unsigned next_version;
  int unsigned next_dest;
  int unsigned next_host;
  timed_t zero_queue[$];
  timed_t fence_queue[$];
  timed_t victim_queue[$];
  timed_xlt_t xlt_queue[$];
  timed_gtd_t gtd_queue[$];
  timed_read_t read_queue[$];
  timed_erase_t erase_queue[$];
  timed_page_t alloc_queue[$];
  timed_page_t relocate_queue[$];
  timed_line_t line_queue[$];
  timed_lost_t lost_queue[$];
  record_t expected_records[$];
  timed_record_t ack_queue[$];
  timed_record_t mark_ack_queue[$];
  bit erase_recorded[int unsigned];
  bit erase_started[int unsigned];  // erase-start record answered
  int unsigned unc_lpns[$];  // LPNs of won data marks, in order
  int unsigned unc_irqs;
  int unsigned map_irqs;
  int unsigned stat_map_lost;
  int unsigned map_lost_won;
  int unsigned map_lost_failed;
  int unsigned unc_failed;
  int unsigned records_taken;
  int unsigned unc_records;
  int unsigned erase_records;
  int unsigned erase_start_records;
  int unsigned xlt_outstanding;
  int unsigned dram_outstanding;
  int unsigned victims_found;
  int unsigned map_victims_found;
  int unsigned cold_victims_found;
  int unsigned erased_count;
  int unsigned relocated_expected;
  int unsigned lost_expected;
  int unsigned unc_marked;
  int unsigned reserve_opens;
  int unsigned stat_victim;
  int unsigned stat_map_victim;
  int unsigned stat_wear;
  int unsigned stat_erase;
  int unsigned stat_relocated;
  int unsigned stat_lost;
  int unsigned stat_reserve;
  int unsigned data_lookups;
  int unsigned map_pick_cycle;
  int unsigned map_last_lookup;
  int unsigned lookup_cycles[$];
  bit map_picked;
  bit map_active;
  bit reserve_request;
  bit reserve_prev;
  int unsigned clears;
  bit lost_mpns[int unsigned];
  int unsigned map_unc_reads;
  int unsigned frame_peak;
  int unsigned lookup_peak;

  function automatic void fail(string message);
    $error("[planes %0d] cycle %0d: %s", PLANES, cycle, message);
    errors++;
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic int unsigned delay();
    return 1 + $urandom % latency;
  endfunction

  function automatic int unsigned ppa_of(int unsigned sb, int unsigned index);
    return (sb << index_width()) | index;
  endfunction

  function automatic int unsigned sb_of(int unsigned ppa);
    return ppa >> index_width();
  endfunction

  function automatic int unsigned index_of(int unsigned ppa);
    return ppa & (SLOTS_PER_SB - 1);
  endfunction

  function automatic int unsigned marker(int unsigned ppa);
    return 32'hC0DE_0000 ^ ppa;
  endfunction

  function automatic bit tracked(int unsigned sb);
    return sb_state.exists(sb);
  endfunction

  function automatic bit in_summary(longint unsigned address, longint unsigned area);
    return address >= area && address < area + SUMMARY_BYTES;
  endfunction

  function automatic void dram_write(longint unsigned address, int unsigned word);
    dram_word[address>>2] = word;
  endfunction

  // VALID COUNTS
  // A count that falls to zero on a victim sends the zero report, as mm_blk does.
  function automatic void count_down(int unsigned sb, int unsigned amount);
    if (!tracked(sb)) return;
    if (sb_count[sb] < int'(amount)) begin
      fail($sformatf("valid count of superblock %0d would go below zero", sb));
      return;
    end
    sb_count[sb] = sb_count[sb] - int'(amount);
    if (sb_count[sb] == 0 && sb_state[sb] == ST_VICTIM) begin
      zero_queue.push_back('{due: cycle + delay(), value: sb});
    end
  endfunction

  // SCENARIO
  function automatic void build_data(int unsigned sb, bit cold, bit empty, int unsigned extra);
    int unsigned valid;
    valid = 0;
    sb_state[sb] = ST_CLOSED;
    sb_map[sb] = 1'b0;
    sb_cold[sb] = cold;
    sb_nonpad[sb] = 0;
    for (int unsigned index = 0; index < SLOTS_PER_SB; index++) begin
      int unsigned ppa;
      ppa = ppa_of(sb, index);
      if (index >= DATA_SLOTS) begin
        // Summary slots carry no words, so trap LPNs stand in for whatever the buffer held
        summary_word[ppa] = $urandom % TRAP_LPNS;
        flash_token[ppa]  = '{kind: TOKEN_SUMMARY, id: sb, version: index - DATA_SLOTS};
      end else if (chance(pad_percent)) begin
        summary_word[ppa] = PAD;
        flash_token[ppa]  = '{kind: TOKEN_PAD, id: '0, version: '0};
      end else begin
        int unsigned lpn;
        lpn = next_lpn++;
        summary_word[ppa] = lpn;
        flash_token[ppa] = '{kind: TOKEN_DATA, id: lpn, version: next_version};
        next_version = next_version + 1 + $urandom % 3;
        lpn_sb[lpn] = sb;
        lpn_ppa[lpn] = ppa;
        sb_nonpad[sb]++;
        if (!empty && chance(valid_percent)) begin
          map_entry[lpn] = ppa;
          valid_at_start[ppa] = 1'b1;
          valid++;
          tracked_lpns.push_back(lpn);
        end else begin
          map_entry[lpn] = chance(50) ? ENTRY_UNMAPPED : ppa_of(OTHER_SB, index);
        end
      end
    end
    sb_count[sb] = int'(valid + extra);
  endfunction

  function automatic void build_map(int unsigned sb);
    int unsigned valid;
    valid = 0;
    sb_state[sb] = ST_CLOSED;
    sb_map[sb] = 1'b1;
    sb_cold[sb] = 1'b0;
    sb_nonpad[sb] = 0;
    for (int unsigned index = 0; index < SLOTS_PER_SB; index += 4) begin
      int unsigned ppa;
      ppa = ppa_of(sb, index);
      if (index >= DATA_SLOTS) begin
        for (int slot = 0; slot < 4; slot++) begin
          summary_word[ppa+slot] = $urandom % MAP_PAGES;
          flash_token[ppa+slot] = '{
              kind: TOKEN_SUMMARY,
              id: sb,
              version: index + slot - DATA_SLOTS
          };
        end
      end else if (chance(pad_percent)) begin
        for (int slot = 0; slot < 4; slot++) begin
          summary_word[ppa+slot] = PAD;
          flash_token[ppa+slot]  = '{kind: TOKEN_PAD, id: '0, version: '0};
        end
      end else begin
        int unsigned mpn;
        mpn = $urandom % MAP_PAGES;
        for (int slot = 0; slot < 4; slot++) begin
          summary_word[ppa+slot] = mpn;
          flash_token[ppa+slot]  = '{kind: TOKEN_MAP, id: mpn, version: next_version};
        end
        next_version++;
        sb_nonpad[sb]++;
        if (!dir_entry.exists(mpn) && chance(live_percent)) begin
          dir_entry[mpn] = ppa;
          valid_at_start[ppa] = 1'b1;
          valid += 4;
          tracked_mpns.push_back(mpn);
        end
      end
    end
    sb_count[sb] = int'(valid);
  endfunction

  task automatic clear_models();
    sb_lost.delete();
    write_queue.delete();
    map_entry.delete();
    dir_entry.delete();
    flash_token.delete();
    summary_word.delete();
    dram_word.delete();
    sb_count.delete();
    sb_state.delete();
    sb_map.delete();
    sb_cold.delete();
    sb_nonpad.delete();
    sb_checked.delete();
    sb_reads.delete();
    sb_moves.delete();
    sb_summary_reads.delete();
    sb_erased_die.delete();
    sb_erase_done.delete();
    sb_erase_fail.delete();
    sb_zero_sent.delete();
    sb_was_empty.delete();
    zero_cycle.delete();
    lpn_sb.delete();
    lpn_looked.delete();
    lpn_overwritten.delete();
    lpn_ppa.delete();
    valid_at_start.delete();
    relocated_times.delete();
    frame_busy.delete();
    tracked_lpns.delete();
    tracked_mpns.delete();
    zero_queue.delete();
    fence_queue.delete();
    victim_queue.delete();
    xlt_queue.delete();
    gtd_queue.delete();
    read_queue.delete();
    erase_queue.delete();
    alloc_queue.delete();
    relocate_queue.delete();
    line_queue.delete();
    lost_queue.delete();
    expected_records.delete();
    ack_queue.delete();
    mark_ack_queue.delete();
    erase_recorded.delete();
    erase_started.delete();
    unc_lpns.delete();
    unc_irqs = 0;
    map_irqs = 0;
    stat_map_lost = 0;
    map_lost_won = 0;
    map_lost_failed = 0;
    unc_failed = 0;
    records_taken = 0;
    unc_records = 0;
    erase_records = 0;
    erase_start_records = 0;
    next_lpn = TRAP_LPNS;
    next_version = 1;
    next_dest = 0;
    next_host = 0;
    xlt_outstanding = 0;
    dram_outstanding = 0;
    victims_found = 0;
    map_victims_found = 0;
    cold_victims_found = 0;
    erased_count = 0;
    relocated_expected = 0;
    lost_expected = 0;
    unc_marked = 0;
    reserve_opens = 0;
    stat_victim = 0;
    stat_map_victim = 0;
    stat_wear = 0;
    stat_erase = 0;
    stat_relocated = 0;
    stat_lost = 0;
    stat_reserve = 0;
    data_lookups = 0;
    map_pick_cycle = 0;
    map_last_lookup = 0;
    lookup_cycles.delete();
    map_picked = 1'b0;
    map_active = 1'b0;
    reserve_request = 1'b0;
    reserve_prev = 1'b0;
    clears = 0;
    lost_mpns.delete();
    map_unc_reads = 0;
    frame_peak = 0;
    lookup_peak = 0;
  endtask

  task automatic build_scenario();
    int unsigned sb;
    sb = 1;
    for (int unsigned victim = 0; victim < data_count; victim++) begin
      build_data(sb, 1'b0, victim < empty_count, (victim == 0) ? stale : 0);
      sb++;
    end
    for (int unsigned victim = 0; victim < cold_count; victim++) begin
      build_data(sb, 1'b1, 1'b0, 0);
      sb++;
    end
    for (int unsigned victim = 0; victim < map_count; victim++) begin
      build_map(sb);
      sb++;
    end
    foreach (sb_state[index]) begin
      sb_checked[index] = 0;
      sb_reads[index] = 0;
      sb_moves[index] = 0;
      sb_summary_reads[index] = 0;
      sb_erase_done[index] = 0;
      sb_erases[index] = ($urandom % 8 == 0) ? '1 : MM_ERASE_W'($urandom);
      sb_erase_fail[index] = 1'b0;
      sb_zero_sent[index] = 1'b0;
      sb_was_empty[index] = 1'b0;
    end
  endtask

  function automatic int unsigned closed_of(bit map, bit cold_only);
    int unsigned total;
    total = 0;
    foreach (sb_state[sb]) begin
      if (sb_state[sb] == ST_CLOSED && sb_map[sb] == map && (!cold_only || sb_cold[sb])) total++;
    end
    return total;
  endfunction

  function automatic int unsigned data_left();
    int unsigned total;
    total = 0;
    foreach (sb_state[sb]) begin
      if (!sb_map[sb] && !sb_cold[sb] && sb_state[sb] != ST_ERASED) total++;
    end
    return total;
  endfunction

  function automatic bit all_erased();
    foreach (sb_state[sb]) begin
      if (sb_state[sb] != ST_ERASED) return 1'b0;
    end
    return 1'b1;
  endfunction

  // STATUS AND POOL
  // The pool is low while data superblocks wait, and the wear condition holds while a cold one is
  // closed. The map reserve opens once enough data lookups have gone by.
  always @(posedge clk) begin
    blk_gc_free_count <= (data_left() != 0) ? (MM_SB_W + 1)'(2) : (MM_SB_W + 1)'(20);
    blk_gc_status <= '{
        closed_any: closed_of(1'b0, 1'b1) != 0,
        closed_min: 16'd10,
        free_any: 1'b1,
        free_max: 16'd100,
        map_reserve_open: reserve_request && closed_of(1'b1, 1'b0) != 0,
        map_closed: (MM_SB_W + 1)'(closed_of(1'b1, 1'b0))
    };
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && data_lookups >= preempt_after && map_count != 0) reserve_request <= 1'b1;
    reserve_prev <= blk_gc_status.map_reserve_open;
    if (rst_n && blk_gc_status.map_reserve_open && !reserve_prev)
      reserve_opens <= reserve_opens + 1;
  end

  // RESET BEHAVIOUR
  always @(posedge clk) begin
    if (!rst_n && cycle > 1) begin
      if (gc_blk_victim_req_valid || gc_blk_clear_valid || gc_blk_fence_valid ||
          gc_blk_erased_valid || gc_xlt_req_valid || gc_gtd_lookup_valid || gc_sched_read_valid ||
          gc_sched_erase_valid || gc_alloc_page_valid || gc_dram_ar_valid || gc_alloc_map_hold ||
          gc_gtd_lost_valid || gc_ckpt_event_valid || gc_ckpt_mark_valid || gc_csr_init_done ||
          gc_dram_aw_valid || gc_dram_w_valid) begin
        fail("output active during reset");
      end
    end
  end

  // SUMMARY WORDS REBUILT FROM TOKENS
  // Address and data are taken together, one word per beat, and answered after a random delay
  typedef struct {
    longint unsigned due;
    longint unsigned address;
    int unsigned word;
  } summary_write_t;

  summary_write_t write_queue[$];

  always @(posedge clk) begin
    dram_gc_b_valid  <= 1'b0;
    gc_dram_aw_ready <= 1'b0;
    gc_dram_w_ready  <= 1'b0;
    if (rst_n) begin
      if (gc_dram_aw_valid && gc_dram_w_valid && !gc_dram_aw_ready && chance(ready_percent)) begin
        gc_dram_aw_ready <= 1'b1;
        gc_dram_w_ready  <= 1'b1;
      end
      if (gc_dram_aw_valid && gc_dram_aw_ready) begin
        longint unsigned address;
        int unsigned word;
        int unsigned lanes;
        lanes = 0;
        word = 0;
        address = longint'(gc_dram_aw.addr);
        for (int lane = 0; lane < MM_DRAM_STRB_W / 4; lane++) begin
          if (gc_dram_w.strb[lane*4+:4] == 4'hF) begin
            lanes++;
            word = gc_dram_w.data[lane*32+:32];
            address = longint'(gc_dram_aw.addr) + lane * 4;
          end else if (gc_dram_w.strb[lane*4+:4] != 4'h0) begin
            fail("summary write with a partial word");
          end
        end
        if (lanes != 1 || !gc_dram_w.last || gc_dram_aw.len != '0) fail("summary write shape");
        if (!in_summary(address, GC_BASE) && !in_summary(address, GC_BASE + AREA_BYTES)) begin
          fail($sformatf("DRAM write at %0h outside the summary areas", address));
        end
        if (lost_percent == 0) fail("DRAM write from mm_gc with no summary lost");
        write_queue.push_back('{due: cycle + delay(), address: address, word: word});
        summary_writes++;
      end
      if (write_queue.size() != 0 && write_queue[0].due <= cycle) begin
        dram_write(write_queue[0].address, write_queue[0].word);
        void'(write_queue.pop_front());
        dram_gc_b_valid <= 1'b1;
      end
    end
  end

  // VICTIMS (mm_blk)
  always @(posedge clk) begin
    blk_gc_victim_valid <= 1'b0;
    gc_blk_victim_req_ready <= chance(ready_percent);
    if (!rst_n) begin
      gc_blk_victim_req_ready <= 1'b0;
    end else begin
      if (gc_blk_victim_req_valid && gc_blk_victim_req_ready) begin
        if (victim_queue.size() != 0) fail("second victim request before the answer");
        victim_queue.push_back('{due: cycle + delay(), value: int'(gc_blk_victim_req)});
      end
      if (victim_queue.size() != 0 && victim_queue[0].due <= cycle) begin
        victim_kind_e kind;
        int unsigned best;
        bit found;
        kind = victim_kind_e'(victim_queue[0].value);
        void'(victim_queue.pop_front());
        found = 1'b0;
        best  = 0;
        foreach (sb_state[sb]) begin
          bit fits;
          fits = sb_state[sb] == ST_CLOSED;
          case (kind)
            VICTIM_MAP: fits = fits && sb_map[sb];
            VICTIM_COLD: fits = fits && sb_cold[sb];
            default: fits = fits && !sb_map[sb];
          endcase
          if (fits && (!found || sb_count[sb] < sb_count[best])) begin
            found = 1'b1;
            best  = sb;
          end
        end
        blk_gc_victim_valid <= 1'b1;
        blk_gc_victim <= '0;
        blk_gc_victim.found <= found;
        blk_gc_victim.kind <= kind;
        if (found) begin
          blk_gc_victim.sb <= sb_t'(best);
          blk_gc_victim.stream <= sb_map[best] ? STREAM_MAP : STREAM_HOT;
          blk_gc_victim.valid <= MM_SBCOUNT_W'(sb_count[best]);
          blk_gc_victim.erase <= sb_erases[best];
          sb_state[best] = ST_VICTIM;
          sb_was_empty[best] = sb_count[best] == 0;
          if (chance(lost_percent)) begin
            blk_gc_victim.summary_lost <= 1'b1;
            sb_lost[best] = 1'b1;
            lost_victims++;
          end
          victims_found++;
          if (kind == VICTIM_MAP) begin
            map_victims_found++;
            map_active = 1'b1;
            if (!map_picked) map_pick_cycle = cycle;
            map_picked = 1'b1;
          end
          if (kind == VICTIM_COLD) cold_victims_found++;
        end
      end
    end
  end

  // ZERO REPORTS, CLEARS, FENCES AND ERASED REPORTS (mm_blk)
  // A slot is finished when it is looked up, read and handed back, so a clear or a fence must
  // find nothing of its victim in flight.
  function automatic void check_finished(int unsigned sb, string what);
    if (sb_reads[sb] != 0 || sb_moves[sb] != 0) begin
      fail($sformatf(
           "%s of superblock %0d with %0d reads and %0d relocations in flight",
           what,
           sb,
           sb_reads[sb],
           sb_moves[sb]
           ));
    end
  endfunction

  always @(posedge clk) begin
    blk_gc_zero_valid <= 1'b0;
    blk_gc_fence_done_valid <= 1'b0;
    gc_blk_clear_ready <= chance(ready_percent);
    clear_prev <= gc_blk_clear_valid;
    if (gc_blk_clear_valid && !clear_prev) clear_rise = cycle;
    gc_blk_fence_ready  <= chance(ready_percent);
    gc_blk_erased_ready <= chance(ready_percent);
    if (!rst_n) begin
      gc_blk_clear_ready  <= 1'b0;
      gc_blk_fence_ready  <= 1'b0;
      gc_blk_erased_ready <= 1'b0;
    end else begin
      if (zero_queue.size() != 0 && zero_queue[0].due <= cycle) begin
        blk_gc_zero_valid <= 1'b1;
        blk_gc_zero <= sb_t'(zero_queue[0].value);
        sb_zero_sent[zero_queue[0].value] = 1'b1;
        zero_cycle[zero_queue[0].value]   = cycle;
        void'(zero_queue.pop_front());
      end
      if (gc_blk_clear_valid && gc_blk_clear_ready) begin
        int unsigned sb;
        sb = int'(gc_blk_clear);
        clears++;
        if (!tracked(sb) || sb_state[sb] != ST_VICTIM)
          fail($sformatf("clear of superblock %0d", sb));
        else begin
          check_finished(sb, "clear");
          if (sb_checked[sb] != sb_nonpad[sb]) begin
            fail($sformatf(
                 "clear of superblock %0d after %0d of %0d lookups",
                 sb,
                 sb_checked[sb],
                 sb_nonpad[sb]
                 ));
          end
          // The last decrement and the last relocation done race, so a zero only just sent
          // may cross the clear
          if (sb_zero_sent[sb] && zero_cycle[sb] + 4 < clear_rise) begin
            fail($sformatf("clear of superblock %0d after its zero", sb));
          end
          if (sb_count[sb] != 0) begin
            sb_count[sb] = 0;
            zero_queue.push_back('{due: cycle + delay(), value: sb});
          end
        end
      end
      if (gc_blk_fence_valid && gc_blk_fence_ready) begin
        int unsigned sb;
        sb = int'(gc_blk_fence);
        if (!tracked(sb) || sb_state[sb] != ST_VICTIM)
          fail($sformatf("fence of superblock %0d", sb));
        else begin
          check_finished(sb, "fence");
          if (sb_count[sb] != 0) fail($sformatf("fence of superblock %0d with valid slots", sb));
          if (!sb_zero_sent[sb] && !sb_was_empty[sb]) begin
            fail($sformatf("fence of superblock %0d before its zero", sb));
          end
          sb_state[sb] = ST_FENCING;
          fence_queue.push_back('{due: cycle + 10 + $urandom % (4 * latency), value: sb});
        end
      end
      if (fence_queue.size() != 0 && fence_queue[0].due <= cycle) begin
        journal_sb_t payload;
        blk_gc_fence_done_valid <= 1'b1;
        blk_gc_fence_done <= sb_t'(fence_queue[0].value);
        sb_state[fence_queue[0].value] = ST_FENCED;
        payload = '{
            erase: '0,
            ckpt: 1'b0,
            fail: 1'b0,
            stream: sb_map[fence_queue[0].value] ? STREAM_MAP : STREAM_HOT,
            sb: sb_t'(fence_queue[0].value)
        };
        expected_records.push_back('{
            content: '{kind: JR_SB_ERASE_START, payload: MM_JOURNAL_PAYLOAD_W'(payload)},
            first_frame: 0,
            frames: 0,
            sb: int'(fence_queue[0].value)
        });
        void'(fence_queue.pop_front());
      end
      if (gc_blk_erased_valid && gc_blk_erased_ready) begin
        int unsigned sb;
        sb = int'(gc_blk_erased.sb);
        if (!tracked(sb) || sb_state[sb] != ST_FENCED) begin
          fail($sformatf("erased report of superblock %0d", sb));
        end else begin
          if (sb_erase_done[sb] != DIES) begin
            fail($sformatf(
                 "erased report of superblock %0d after %0d of %0d erases",
                 sb,
                 sb_erase_done[sb],
                 DIES
                 ));
          end
          if (gc_blk_erased.fail != sb_erase_fail[sb]) fail("erase fail flag differs");
          if (!erase_recorded.exists(sb)) begin
            fail($sformatf("erased report of superblock %0d before its erase record was answered",
                           sb));
          end
          sb_state[sb] = ST_ERASED;
          erased_count++;
          if (sb_map[sb]) map_active = 1'b0;
        end
      end
    end
  end

  // TRANSLATION (mm_xlt)
  always @(posedge clk) begin
    xlt_gc_rsp_valid <= 1'b0;
    gc_xlt_req_ready <= chance(ready_percent);
    if (!rst_n) begin
      gc_xlt_req_ready <= 1'b0;
    end else begin
      if (gc_xlt_req_valid && gc_xlt_req_ready) begin
        xlt_req_t request;
        request = gc_xlt_req;
        xlt_outstanding++;
        if (xlt_outstanding > MM_XLT_CREDITS_GC) fail("more GC translation requests than credits");
        if (request.src != REQ_GC) fail("translation request not from REQ_GC");
        if (request.op == XOP_LOOKUP) begin
          int unsigned lpn;
          lpn = int'(request.lpn);
          data_lookups++;
          lookup_cycles.push_back(cycle);
          if (lpn < TRAP_LPNS) fail($sformatf("lookup of LPN %0d named by a summary slot", lpn));
          else if (!lpn_sb.exists(lpn)) fail($sformatf("lookup of unknown LPN %0d", lpn));
          else begin
            if (sb_state[lpn_sb[lpn]] != ST_VICTIM)
              fail($sformatf("lookup of LPN %0d off victim", lpn));
            if (lpn_looked.exists(lpn)) fail($sformatf("second lookup of LPN %0d", lpn));
            lpn_looked[lpn] = 1;
          end
        end else if (request.op == XOP_CAS) begin
          int unsigned lpn;
          lpn = int'(request.lpn);
          if (request.value != MM_ENTRY_UNC || request.expected.wb || !lpn_ppa.exists(
                  lpn
              ) || request.expected.value != lpn_ppa[lpn]) begin
            fail($sformatf("uncorrectable mark of LPN %0d malformed", lpn));
          end else if (chance(mark_race) && map_entry[lpn] == lpn_ppa[lpn]) begin
            // A host write lands first, so the mark loses and nothing is lost
            map_entry[lpn] = ppa_of(HOST_SB, next_host++ % SLOTS_PER_SB);
            lpn_overwritten[lpn] = 1'b1;
            count_down(sb_of(lpn_ppa[lpn]), 1);
          end
        end else begin
          fail("GC sent a translation write or trim");
        end
        xlt_queue.push_back('{due: cycle + delay(), request: request});
      end
      foreach (xlt_queue[position]) begin
        if (xlt_queue[position].due <= cycle) begin
          xlt_req_t request;
          int unsigned lpn;
          int unsigned entry;
          request = xlt_queue[position].request;
          xlt_queue.delete(position);
          lpn   = int'(request.lpn);
          entry = map_entry.exists(lpn) ? map_entry[lpn] : ENTRY_UNMAPPED;
          xlt_outstanding--;
          xlt_gc_rsp_valid <= 1'b1;
          xlt_gc_rsp <= '0;
          xlt_gc_rsp.op <= request.op;
          xlt_gc_rsp.src <= request.src;
          xlt_gc_rsp.ctx <= request.ctx;
          xlt_gc_rsp.lpn <= request.lpn;
          xlt_gc_rsp.entry <= entry;
          if (request.op == XOP_LOOKUP) begin
            if (lpn_sb.exists(lpn)) sb_checked[lpn_sb[lpn]]++;
          end else begin
            int unsigned frame;
            frame = int'(request.ctx) & (FRAMES - 1);
            if (!frame_busy.exists(frame)) fail("uncorrectable mark names a free frame");
            // A won mark is stamped like a trim and holds its frame until its record is answered
            if (entry == int'(request.expected)) begin
              journal_unc_t payload;
              map_entry[lpn] = ENTRY_UNC;
              xlt_gc_rsp.cas_ok <= 1'b1;
              xlt_gc_rsp.version <= version_t'(next_version);
              payload = '{map: 1'b0, id: lpn_t'(lpn), version: version_t'(next_version)};
              next_version++;
              unc_marked++;
              unc_lpns.push_back(lpn);
              count_down(sb_of(entry), 1);
              expected_records.push_back('{
                  content: '{kind: JR_UNC, payload: MM_JOURNAL_PAYLOAD_W'(payload)},
                  first_frame: frame,
                  frames: 1,
                  sb: lpn_sb.exists(lpn) ? int'(lpn_sb[lpn]) : -1
              });
            end else begin
              frame_busy.delete(frame);
              unc_failed++;
              if (lpn_sb.exists(lpn)) sb_moves[lpn_sb[lpn]]--;
            end
          end
          break;
        end
      end
    end
  end

  // DIRECTORY (mm_gtd)
  always @(posedge clk) begin
    gtd_gc_loc_valid <= 1'b0;
    gc_gtd_lookup_ready <= chance(ready_percent);
    if (!rst_n) begin
      gc_gtd_lookup_ready <= 1'b0;
    end else begin
      if (gc_gtd_lookup_valid && gc_gtd_lookup_ready) begin
        if (!map_active) fail("directory lookup without a map victim");
        if (int'(gc_gtd_lookup.mpn) >= MAP_PAGES) fail("directory lookup past the map");
        if (map_victims_found == 1) map_last_lookup = cycle;
        gtd_queue.push_back('{due: cycle + delay(), request: gc_gtd_lookup});
      end
      foreach (gtd_queue[position]) begin
        if (gtd_queue[position].due <= cycle) begin
          gc_gtd_lookup_t request;
          int unsigned mpn;
          request = gtd_queue[position].request;
          gtd_queue.delete(position);
          mpn = int'(request.mpn);
          gtd_gc_loc_valid <= 1'b1;
          gtd_gc_loc.ctx   <= request.ctx;
          gtd_gc_loc.ppa   <= ppa_t'(dir_entry.exists(mpn) ? dir_entry[mpn] : ENTRY_UNMAPPED);
          foreach (sb_state[sb]) begin
            if (sb_map[sb] && sb_state[sb] == ST_VICTIM) sb_checked[sb]++;
          end
          break;
        end
      end
    end
  end

  // FLASH (mm_sched)
  // A read writes the summary words, or a marker word per slot, into its DRAM frames when it ends.
  function automatic void flash_read(flash_read_t request);
    int unsigned slots;
    slots = request.whole_page ? 4 : 1;
    for (int unsigned slot = 0; slot < slots; slot++) begin
      int unsigned ppa;
      int unsigned index;
      longint unsigned address;
      ppa = int'(request.ppa) + slot;
      index = index_of(ppa);
      address = (longint'(request.dest) + slot) << 12;
      if (index >= DATA_SLOTS) begin
        int unsigned first;
        first = (index - DATA_SLOTS) * SUMMARY_WORDS_PER_SLOT;
        for (int unsigned word = 0; word < SUMMARY_WORDS_PER_SLOT; word++) begin
          int unsigned source;
          source = ppa_of(sb_of(ppa), first + word);
          if (first + word < SLOTS_PER_SB) dram_write(address + word * 4, summary_word[source]);
          else dram_write(address + word * 4, $urandom);
        end
      end else begin
        dram_write(address, marker(ppa));
      end
    end
  endfunction

  always @(posedge clk) begin
    sched_gc_read_done_valid <= 1'b0;
    sched_gc_erase_done_valid <= 1'b0;
    gc_sched_read_ready <= chance(ready_percent);
    gc_sched_erase_ready <= chance(ready_percent);
    if (!rst_n) begin
      gc_sched_read_ready  <= 1'b0;
      gc_sched_erase_ready <= 1'b0;
    end else begin
      if (gc_sched_read_valid && gc_sched_read_ready) begin
        flash_read_t request;
        int unsigned sb;
        int unsigned index;
        request = gc_sched_read;
        sb = sb_of(int'(request.ppa));
        index = index_of(int'(request.ppa));
        if (!tracked(sb) || sb_state[sb] != ST_VICTIM) begin
          fail($sformatf("read of superblock %0d, which is not a victim before its fence", sb));
        end else begin
          sb_reads[sb]++;
          if (request.epoch != '0) fail("GC read carries an epoch");
          if (request.whole_page && index % 4 != 0) fail("whole-page read not at slot 0");
          if (request.ctx[MM_CTX_W-1-:2] == 2'b11) begin
            token_reads++;
            if (!sb_lost.exists(sb)) fail($sformatf("token read of superblock %0d", sb));
            if (request.whole_page || longint'(request.dest) != TOKEN_FRAME) begin
              fail("token read shape");
            end
            if (index >= DATA_SLOTS) fail("token read of a summary slot");
            if (sb_map[sb] && index % 4 != 0) fail("token read of a map victim past slot 0");
          end else if (index >= DATA_SLOTS) begin
            longint unsigned area;
            area = (GC_BASE + (sb_map[sb] ? AREA_BYTES : 0)) >> 12;
            if (sb_lost.exists(sb)) fail($sformatf("summary read of superblock %0d, marked lost", sb));
            sb_summary_reads[sb]++;
            if (sb_summary_reads[sb] > (SUMMARY_SLOTS + 3) / 4) fail("summary page read twice");
            if (sb_was_empty[sb]) fail("summary read of a victim that was empty at its pick");
            if (longint'(request.dest) != area + (index - DATA_SLOTS)) begin
              fail($sformatf(
                   "summary slot %0d read into frame %0h", index - DATA_SLOTS, request.dest));
            end
            if (!request.whole_page) fail("summary read width");
            if (index - DATA_SLOTS >= SUMMARY_SLOTS) fail("summary read past the summary");
            if (index - DATA_SLOTS + 4 > AREA_FRAMES) fail("summary read past its area");
          end else begin
            longint unsigned frame;
            int unsigned slots;
            frame = longint'(request.dest) - FRAME_BASE;
            slots = request.whole_page ? 4 : 1;
            if (request.whole_page != sb_map[sb]) fail("slot read width does not fit the victim");
            if (!valid_at_start.exists(int'(request.ppa))) begin
              fail($sformatf("read of slot %0h that was never valid", request.ppa));
            end
            if (frame + slots > FRAMES) fail($sformatf("read into frame %0h", request.dest));
            for (int unsigned slot = 0; slot < slots; slot++) begin
              if (frame_busy.exists(int'(frame) + slot)) fail("read into a frame in use");
              frame_busy[int'(frame)+slot] = 1'b1;
            end
          end
        end
        read_queue.push_back('{due: cycle + delay() + ((latency > 20) ? 20 : 0), request: request
                             });
      end
      foreach (read_queue[position]) begin
        if (read_queue[position].due <= cycle) begin
          flash_read_t request;
          int unsigned sb;
          bit unc;
          request = read_queue[position].request;
          read_queue.delete(position);
          sb = sb_of(int'(request.ppa));
          unc = index_of(int'(request.ppa)) < DATA_SLOTS &&
              chance(sb_map[sb] ? map_unc_percent : unc_percent);
          if (request.ctx[MM_CTX_W-1-:2] == 2'b11) unc = 1'b0;
          else flash_read(request);
          sched_gc_read_done_valid <= 1'b1;
          sched_gc_read_done.ctx <= request.ctx;
          sched_gc_read_done.status <= unc ? FS_UNCORRECTABLE : FS_OK;
          sched_gc_read_done.token <= flash_token[int'(request.ppa)];
          // A failed read keeps its frames until its mark has lost or its record is answered
          if (tracked(sb)) begin
            sb_reads[sb]--;
            if (index_of(int'(request.ppa)) < DATA_SLOTS && request.ctx[MM_CTX_W-1-:2] != 2'b11) begin
              sb_moves[sb]++;
              if (unc && sb_map[sb]) map_unc_reads++;
            end
          end
          break;
        end
      end
      if (gc_sched_erase_valid && gc_sched_erase_ready) begin
        int unsigned sb;
        sb = int'(gc_sched_erase.sb);
        if (!tracked(sb) || sb_state[sb] != ST_FENCED) begin
          fail($sformatf("erase of superblock %0d before its fence was met", sb));
        end else if (!erase_started.exists(sb)) begin
          fail($sformatf("erase of superblock %0d before its erase-start record was answered", sb));
        end else begin
          if (gc_sched_erase.plane_mask != 4'((1 << PLANES) - 1)) fail("erase plane mask");
          if (int'(gc_sched_erase.die) >= DIES) fail("erase of a die past the last");
          if (sb_erased_die[sb].exists(int'(gc_sched_erase.die))) fail("die erased twice");
          sb_erased_die[sb][int'(gc_sched_erase.die)] = 1'b1;
        end
        erase_queue.push_back('{due: cycle + delay() * 3, request: gc_sched_erase});
      end
      if (erase_queue.size() != 0 && erase_queue[0].due <= cycle) begin
        bit failed;
        int unsigned sb;
        sb = int'(erase_queue[0].request.sb);
        failed = chance(erase_fail_percent);
        sched_gc_erase_done_valid <= 1'b1;
        sched_gc_erase_done.ctx <= erase_queue[0].request.ctx;
        sched_gc_erase_done.status <= failed ? FS_ERASE_FAIL : FS_OK;
        sched_gc_erase_done.fail_mask <= failed ? 4'b0001 : 4'b0000;
        if (tracked(sb)) begin
          journal_sb_t payload;
          sb_erase_done[sb]++;
          if (failed) sb_erase_fail[sb] = 1'b1;
          if (sb_erase_done[sb] == DIES) begin
            payload = '{
                erase: sb_erases[sb] + MM_ERASE_W'(1),
                ckpt: 1'b0,
                fail: sb_erase_fail[sb],
                stream: stream_e'(0),
                sb: sb_t'(sb)
            };
            expected_records.push_back('{
                content: '{kind: JR_SB_ERASE, payload: MM_JOURNAL_PAYLOAD_W'(payload)},
                first_frame: 0,
                frames: 0,
                sb: int'(sb)
            });
          end
        end
        if (failed) begin
          expected_erase_fails.push_back('{
              sb: erase_queue[0].request.sb,
              die: erase_queue[0].request.die,
              fail_mask: 4'b0001
          });
        end
        void'(erase_queue.pop_front());
      end
    end
  end

  // ERASE FAIL REPORTS
  always @(posedge clk) begin
    if (rst_n && gc_fail_erase_valid) begin
      if (expected_erase_fails.size() == 0) begin
        fail("erase fail reported that was not injected");
      end else begin
        if (gc_fail_erase != expected_erase_fails[0]) begin
          fail($sformatf("erase fail report sb %0d die %0d mask %b, expected sb %0d die %0d",
                         gc_fail_erase.sb, gc_fail_erase.die, gc_fail_erase.fail_mask,
                         expected_erase_fails[0].sb, expected_erase_fails[0].die));
        end
        void'(expected_erase_fails.pop_front());
      end
    end
  end

  // DRAM
  always @(posedge clk) begin
    dram_gc_r_valid  <= 1'b0;
    gc_dram_ar_ready <= chance(ready_percent);
    if (!rst_n) begin
      gc_dram_ar_ready <= 1'b0;
    end else begin
      if (gc_dram_ar_valid && gc_dram_ar_ready) begin
        int unsigned due;
        dram_outstanding++;
        if (dram_outstanding > MM_READS_GC) fail("more DRAM reads outstanding than the budget");
        if (gc_dram_ar.len != 0) fail("DRAM burst longer than one line");
        if (gc_dram_ar.addr[4:0] != 0) fail("DRAM read not line aligned");
        if (!in_summary(longint'(gc_dram_ar.addr), GC_BASE) &&
            !in_summary(longint'(gc_dram_ar.addr), GC_BASE + AREA_BYTES)) begin
          fail("DRAM read outside the summaries");
        end
        due = cycle + delay();
        if (line_queue.size() != 0 && line_queue[$].due >= due) due = line_queue[$].due + 1;
        line_queue.push_back('{due: due, request: gc_dram_ar});
      end
      if (line_queue.size() != 0 && line_queue[0].due <= cycle) begin
        logic [255:0] data;
        longint unsigned address;
        address = longint'(line_queue[0].request.addr);
        for (int word = 0; word < 8; word++) begin
          longint unsigned key;
          key = (address >> 2) + word;
          data[word*32+:32] = dram_word.exists(key) ? dram_word[key] : 32'hA5A5_A5A5;
        end
        dram_gc_r_valid <= 1'b1;
        dram_gc_r <= '{id: line_queue[0].request.id, data: data, resp: 2'b00, last: 1'b1};
        dram_outstanding--;
        void'(line_queue.pop_front());
      end
    end
  end

  // ALLOCATOR (mm_alloc, and the directory swaps of mm_gtd)
  // One directory answer leaves per cycle, and a lost-page swap goes ahead of a relocation.
  always @(posedge clk) begin
    bit gtd_used;
    gtd_used = 1'b0;
    alloc_gc_done_valid <= 1'b0;
    gtd_gc_done_valid   <= 1'b0;
    gc_alloc_page_ready <= chance(ready_percent);
    gc_gtd_lost_ready   <= chance(ready_percent);
    if (!rst_n) begin
      gc_alloc_page_ready <= 1'b0;
      gc_gtd_lost_ready   <= 1'b0;
    end else begin
      if (gc_gtd_lost_valid && gc_gtd_lost_ready) begin
        gc_map_lost_t request;
        int unsigned mpn;
        int unsigned expected;
        longint unsigned frame;
        request = gc_gtd_lost;
        mpn = int'(request.mpn);
        expected = int'(request.expected);
        frame = longint'(request.frame) - FRAME_BASE;
        if (!map_active) fail("lost-page swap without a map victim");
        if (!tracked(sb_of(expected)) || !sb_map[sb_of(expected)] ||
            sb_state[sb_of(expected)] != ST_VICTIM) begin
          fail($sformatf("lost-page swap from %0h off a map victim", expected));
        end else if (!valid_at_start.exists(expected) || flash_token[expected].id != mpn) begin
          fail($sformatf("lost-page swap of map page %0d from %0h", mpn, expected));
        end
        if (frame % 4 != 0 || frame + 4 > FRAMES) fail("lost-page swap names a frame off a group");
        for (int slot = 0; slot < 4; slot++) begin
          if (!frame_busy.exists(int'(frame) + slot)) fail("lost-page swap names a free frame");
        end
        if (chance(mark_race) && dir_entry.exists(mpn) && dir_entry[mpn] == expected) begin
          // A write-back finishes first, so the page is not lost
          dir_entry[mpn] = ppa_of(HOST_SB, (next_host++ * 4) % SLOTS_PER_SB);
          count_down(sb_of(expected), 4);
        end
        lost_queue.push_back('{due: cycle + delay(), request: request});
      end
      if (lost_queue.size() != 0 && lost_queue[0].due <= cycle) begin
        gc_map_lost_t request;
        int unsigned mpn;
        int unsigned expected;
        int unsigned frame;
        bit won;
        request = lost_queue[0].request;
        void'(lost_queue.pop_front());
        mpn = int'(request.mpn);
        expected = int'(request.expected);
        frame = int'(longint'(request.frame) - FRAME_BASE);
        won = dir_entry.exists(mpn) && dir_entry[mpn] == expected;
        // The directory unit writes the record of a won swap before it answers, so the frames
        // are free at the answer either way
        if (won) begin
          dir_entry[mpn] = ENTRY_UNC;
          count_down(sb_of(expected), 4);
          lost_mpns[mpn] = 1'b1;
          map_lost_won++;
        end else begin
          map_lost_failed++;
        end
        for (int slot = 0; slot < 4; slot++) frame_busy.delete(frame + slot);
        if (tracked(sb_of(expected))) sb_moves[sb_of(expected)]--;
        gtd_gc_done_valid <= 1'b1;
        gtd_gc_done <= '{map: 1'b1, frame: request.frame, cas_ok: won};
        gtd_used = 1'b1;
      end
      if (gc_alloc_page_valid && gc_alloc_page_ready) begin
        gc_page_t page;
        int unsigned old_ppa;
        int unsigned sb;
        longint unsigned frame;
        page = gc_alloc_page;
        old_ppa = int'(page.old_ppa);
        sb = sb_of(old_ppa);
        frame = longint'(page.frame) - FRAME_BASE;
        if (!tracked(sb) || sb_state[sb] != ST_VICTIM) begin
          fail($sformatf("relocation of slot %0h off a victim", old_ppa));
        end else begin
          if (page.map != sb_map[sb]) fail("relocation kind differs from its victim");
          if (page.map && !gc_alloc_map_hold) fail("map page handed over without the hold");
          if (!valid_at_start.exists(old_ppa))
            fail($sformatf("relocation of slot %0h never valid", old_ppa));
          if (page.id != flash_token[old_ppa].id)
            fail($sformatf("relocation of slot %0h names id %0d", old_ppa, page.id));
          if (page.version != flash_token[old_ppa].version) begin
            fail($sformatf("relocation of slot %0h carries version %0d", old_ppa, page.version));
          end
          for (int unsigned slot = 0; slot < (page.map ? 4 : 1); slot++) begin
            longint unsigned key;
            key = ((longint'(page.frame) + slot) << 12) >> 2;
            if (!frame_busy.exists(int'(frame) + slot)) fail("relocation from a free frame");
            if (!dram_word.exists(key) || dram_word[key] != marker(old_ppa + slot)) begin
              fail($sformatf("frame %0h does not hold slot %0h", page.frame + slot, old_ppa + slot
                   ));
            end
          end
          if (relocated_times.exists(old_ppa)) fail($sformatf("slot %0h relocated twice", old_ppa));
          relocated_times[old_ppa] = 1;
        end
        relocate_queue.push_back('{due: cycle + 1 + $urandom % done_delay, page: page});
      end
      foreach (relocate_queue[position]) begin
        if (relocate_queue[position].due <= cycle &&
            !(gtd_used && relocate_queue[position].page.map)) begin
          gc_page_t page;
          int unsigned old_ppa;
          int unsigned id;
          bit won;
          page = relocate_queue[position].page;
          old_ppa = int'(page.old_ppa);
          id = int'(page.id);
          relocate_queue.delete(position);
          if (page.map) begin
            won = dir_entry.exists(id) && dir_entry[id] == old_ppa;
            if (won) begin
              dir_entry[id] = ppa_of(DEST_SB, (next_dest++ * 4) % SLOTS_PER_SB);
              count_down(sb_of(old_ppa), 4);
            end
            gtd_gc_done_valid <= 1'b1;
            gtd_gc_done <= '{map: 1'b1, frame: page.frame, cas_ok: won};
            for (int slot = 0; slot < 4; slot++)
            frame_busy.delete(int'(longint'(page.frame) - FRAME_BASE) + slot);
          end else begin
            won = map_entry.exists(id) && map_entry[id] == old_ppa;
            if (won) begin
              map_entry[id] = ppa_of(DEST_SB, next_dest++ % SLOTS_PER_SB);
              count_down(sb_of(old_ppa), 1);
            end
            alloc_gc_done_valid <= 1'b1;
            alloc_gc_done <= '{map: 1'b0, frame: page.frame, cas_ok: won};
            frame_busy.delete(int'(longint'(page.frame) - FRAME_BASE));
          end
          if (won) relocated_expected++;
          else lost_expected++;
          if (tracked(sb_of(old_ppa))) sb_moves[sb_of(old_ppa)]--;
          break;
        end
      end
    end
  end

  // HOST TRAFFIC
  // Overwrites of victim LPNs and write-backs of map pages, each taking the entry off its slot.
  always @(posedge clk) begin
    if (rst_n) begin
      if (tracked_lpns.size() != 0 && ($urandom % 1000) < host_rate) begin
        int unsigned lpn;
        int unsigned old;
        lpn = tracked_lpns[$urandom%tracked_lpns.size()];
        old = map_entry[lpn];
        map_entry[lpn] = ppa_of(HOST_SB, next_host++ % SLOTS_PER_SB);
        lpn_overwritten[lpn] = 1'b1;
        if (old != ENTRY_UNMAPPED && old != ENTRY_UNC) count_down(sb_of(old), 1);
      end
      if (tracked_mpns.size() != 0 && ($urandom % 1000) < dir_rate) begin
        int unsigned mpn;
        int unsigned old;
        mpn = tracked_mpns[$urandom%tracked_mpns.size()];
        old = dir_entry[mpn];
        dir_entry[mpn] = ppa_of(HOST_SB, (next_host++ * 4) % SLOTS_PER_SB);
        count_down(sb_of(old), 4);
      end
    end
  end

  // JOURNAL
  // Each record must be one the models expect. Acknowledges return in order after a delay, or in
  // the cycle of acceptance, and only then free what the record holds.
  function automatic void answer_record(record_t record);
    for (int unsigned slot = 0; slot < record.frames; slot++) begin
      if (!frame_busy.exists(record.first_frame + slot)) fail("record held a free frame");
      frame_busy.delete(record.first_frame + slot);
    end
    if (record.content.kind == JR_SB_ERASE_START) begin
      erase_started[record.sb] = 1'b1;
    end else if (record.content.kind == JR_SB_ERASE) begin
      erase_recorded[record.sb] = 1'b1;
    end else if (record.sb >= 0 && tracked(record.sb)) begin
      sb_moves[record.sb]--;
    end
  endfunction

  // Erase records and marks come on ports of their own, each answered in its own order
  function automatic void take_record(journal_event_t content, journal_kind_e port_kind,
                                      ref timed_record_t queue[$]);
    int found;
    found = -1;
    foreach (expected_records[position]) begin
      if (found < 0 && expected_records[position].content == content) found = position;
    end
    records_taken++;
    if (content.kind != port_kind &&
        !(port_kind == JR_SB_ERASE && content.kind == JR_SB_ERASE_START)) begin
      fail($sformatf("journal record of kind %0d on the port of kind %0d", content.kind,
                     port_kind));
    end
    case (content.kind)
      JR_UNC: unc_records++;
      JR_SB_ERASE: erase_records++;
      JR_SB_ERASE_START: erase_start_records++;
      default: ;
    endcase
    if (found < 0) begin
      fail($sformatf("journal record kind %0d payload %h not expected", content.kind,
                     content.payload));
    end else begin
      record_t record;
      int unsigned due;
      record = expected_records[found];
      expected_records.delete(found);
      if (ack_now) begin
        answer_record(record);
      end else begin
        due = cycle + 1 + $urandom % (ack_delay + 1);
        if (queue.size() != 0 && queue[$].due >= due) due = queue[$].due + 1;
        queue.push_back('{due: due, record: record});
      end
    end
  endfunction

  always @(posedge clk) begin
    model_ack <= 1'b0;
    model_mark_ack <= 1'b0;
    gc_ckpt_event_ready <= chance(ready_percent);
    gc_ckpt_mark_ready <= chance(ready_percent);
    if (!rst_n) begin
      gc_ckpt_event_ready <= 1'b0;
      gc_ckpt_mark_ready  <= 1'b0;
    end else begin
      if (gc_ckpt_event_valid && gc_ckpt_event_ready) begin
        take_record(gc_ckpt_event, JR_SB_ERASE, ack_queue);
      end
      if (gc_ckpt_mark_valid && gc_ckpt_mark_ready) begin
        take_record(gc_ckpt_mark, JR_UNC, mark_ack_queue);
      end
      if (ack_queue.size() != 0 && ack_queue[0].due <= cycle) begin
        model_ack <= 1'b1;
        answer_record(ack_queue[0].record);
        void'(ack_queue.pop_front());
      end
      if (mark_ack_queue.size() != 0 && mark_ack_queue[0].due <= cycle) begin
        model_mark_ack <= 1'b1;
        answer_record(mark_ack_queue[0].record);
        void'(mark_ack_queue.pop_front());
      end
    end
  end

  // INTERRUPTS
  always @(posedge clk) begin
    if (rst_n) begin
      if (gc_csr_irq.read_unc) begin
        unc_irqs++;
        if (unc_lpns.size() == 0) begin
          fail("uncorrectable-read event without a won mark");
        end else begin
          if (int'(gc_csr_irq.read_unc_lpn) != unc_lpns[0]) begin
            fail($sformatf("uncorrectable-read event names LPN %0d, expected %0d",
                           gc_csr_irq.read_unc_lpn, unc_lpns[0]));
          end
          void'(unc_lpns.pop_front());
        end
      end
      if (gc_csr_irq.map_unc) map_irqs++;
      if (gc_csr_irq.pool_empty || gc_csr_irq.program_fail || gc_csr_irq.erase_fail) begin
        fail("GC raised an interrupt it does not own");
      end
      stat_map_lost <= stat_map_lost + int'(gc_csr_stat.map_lost);
    end
  end

  // STATISTICS AND THE MAP HOLD
  always @(posedge clk) begin
    if (rst_n) begin
      if (frame_busy.size() > frame_peak) frame_peak = frame_busy.size();
      if (xlt_outstanding > lookup_peak) lookup_peak = xlt_outstanding;
      stat_victim <= stat_victim + int'(gc_csr_stat.victim);
      stat_map_victim <= stat_map_victim + int'(gc_csr_stat.map_victim);
      stat_wear <= stat_wear + int'(gc_csr_stat.wear_swap);
      stat_erase <= stat_erase + int'(gc_csr_stat.erase);
      stat_relocated <= stat_relocated + int'(gc_csr_stat.relocated);
      stat_lost <= stat_lost + int'(gc_csr_stat.lost_swap);
      stat_reserve <= stat_reserve + int'(gc_csr_stat.map_reserve_open);
      if (gtd_gc_done_valid && !gc_alloc_map_hold) fail("map relocation finished without the hold");
    end
  end

  // MAIN SEQUENCE
  task automatic start_up();
    clear_models();
    build_scenario();
  endtask

  task automatic final_checks();
    int unsigned checker_failures;
    foreach (map_entry[lpn]) begin
      int unsigned entry;
      entry = map_entry[lpn];
      if (entry != ENTRY_UNMAPPED && entry != ENTRY_UNC && tracked(
              sb_of(entry)
          ) && sb_state[sb_of(
              entry
          )] == ST_ERASED) begin
        fail($sformatf("LPN %0d still points into erased superblock %0d", lpn, sb_of(entry)));
      end
    end
    foreach (dir_entry[mpn]) begin
      if (tracked(
              sb_of(dir_entry[mpn])
          ) && sb_state[sb_of(
              dir_entry[mpn]
          )] == ST_ERASED && !lost_mpns.exists(
              mpn
          )) begin
        fail($sformatf("map page %0d still points into an erased superblock", mpn));
      end
    end
    foreach (valid_at_start[ppa]) begin
      int unsigned sb;
      sb = sb_of(ppa);
      if (sb_state[sb] == ST_ERASED && !sb_map[sb]) begin
        int unsigned lpn;
        lpn = flash_token[ppa].id;
        if (!lpn_overwritten.exists(
                lpn
            ) && map_entry[lpn] != ENTRY_UNC && !relocated_times.exists(
                ppa
            )) begin
          fail($sformatf("valid slot %0h (LPN %0d) was never relocated", ppa, lpn));
        end
      end
    end
    if (stat_victim != victims_found)
      fail($sformatf("%0d victim pulses for %0d victims", stat_victim, victims_found));
    if (stat_map_victim != map_victims_found) fail("map victim pulses");
    if (stat_wear != cold_victims_found) fail("wear swap pulses");
    if (stat_erase != erased_count)
      fail($sformatf("%0d erase pulses for %0d erases", stat_erase, erased_count));
    if (stat_relocated != relocated_expected) begin
      fail($sformatf("%0d relocated pulses for %0d swaps won", stat_relocated, relocated_expected));
    end
    if (stat_lost != lost_expected) begin
      fail($sformatf("%0d lost-swap pulses for %0d swaps lost", stat_lost, lost_expected));
    end
    if (stat_reserve != reserve_opens) fail("map reserve pulses");
    if (expected_records.size() != 0 || ack_queue.size() != 0 || mark_ack_queue.size() != 0) begin
      fail($sformatf("%0d journal records never taken, %0d never answered",
                     expected_records.size(), ack_queue.size() + mark_ack_queue.size()));
    end
    if (unc_records != unc_marked || unc_irqs != unc_marked || unc_lpns.size() != 0) begin
      fail($sformatf("%0d marks won, %0d JR_UNC records, %0d uncorrectable-read events",
                     unc_marked, unc_records, unc_irqs));
    end
    if (map_irqs != map_lost_won || stat_map_lost != map_lost_won) begin
      fail($sformatf("%0d map pages lost, %0d events, %0d counted", map_lost_won, map_irqs,
                     stat_map_lost));
    end
    if (erase_records != erased_count) begin
      fail($sformatf("%0d erase records for %0d erased victims", erase_records, erased_count));
    end
    if (erase_start_records != erase_records) begin
      fail($sformatf("%0d erase-start records for %0d erase records", erase_start_records,
                     erase_records));
    end
    foreach (lost_mpns[mpn]) begin
      if (dir_entry[mpn] != ENTRY_UNC) fail($sformatf("lost map page %0d not marked", mpn));
    end
    if (xlt_queue.size() != 0 || gtd_queue.size() != 0 || read_queue.size() != 0 ||
        relocate_queue.size() != 0 || line_queue.size() != 0 || lost_queue.size() != 0 ||
        frame_busy.size() != 0 || write_queue.size() != 0) begin
      fail("work still in flight at the end");
    end
    if (lost_percent != 0) begin
      $display("[planes %0d] %0d victims with a lost summary, %0d token reads, %0d words rebuilt",
               PLANES, lost_victims, token_reads, summary_writes);
      if (lost_victims == 0) fail("no victim had a lost summary");
      else if (token_reads == 0 || summary_writes == 0) fail("no summary word was rebuilt");
    end
    checker_failures = u_dut.u_mm_gc_chk.failures + u_dut.u_move.u_mm_gc_move_chk.failures +
        u_dut.u_scan.u_mm_gc_scan_chk.failures + u_dut.g_lane[0].u_lane.u_mm_gc_lane_chk.failures +
        u_dut.g_lane[1].u_lane.u_mm_gc_lane_chk.failures;
    if (checker_failures != 0) fail($sformatf("%0d checker properties failed", checker_failures));
  endtask

  initial begin
    finished = 1'b0;
    errors = 0;
    rst_n = 1'b0;
    cfg = '0;
    blk_gc_victim = '0;
    blk_gc_victim_valid = 1'b0;
    blk_gc_zero_valid = 1'b0;
    blk_gc_zero = '0;
    blk_gc_fence_done_valid = 1'b0;
    blk_gc_fence_done = '0;
    xlt_gc_rsp_valid = 1'b0;
    xlt_gc_rsp = '0;
    gtd_gc_loc_valid = 1'b0;
    gtd_gc_loc = '0;
    sched_gc_read_done_valid = 1'b0;
    sched_gc_read_done = '0;
    sched_gc_erase_done_valid = 1'b0;
    sched_gc_erase_done = '0;
    alloc_gc_done_valid = 1'b0;
    alloc_gc_done = '0;
    gtd_gc_done_valid = 1'b0;
    gtd_gc_done = '0;
    gc_gtd_lost_ready = 1'b0;
    gc_ckpt_event_ready = 1'b0;
    model_ack = 1'b0;
    gc_ckpt_mark_ready = 1'b0;
    model_mark_ack = 1'b0;
    dram_gc_r_valid = 1'b0;
    dram_gc_r = '0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("data=%d", data_count)) data_count = 2;
    if (!$value$plusargs("maps=%d", map_count)) map_count = 0;
    if (!$value$plusargs("cold=%d", cold_count)) cold_count = 0;
    if (!$value$plusargs("empty=%d", empty_count)) empty_count = 0;
    if (!$value$plusargs("valid=%d", valid_percent)) valid_percent = 50;
    if (!$value$plusargs("pad=%d", pad_percent)) pad_percent = 10;
    if (!$value$plusargs("live=%d", live_percent)) live_percent = 50;
    if (!$value$plusargs("host_rate=%d", host_rate)) host_rate = 0;  // per thousand cycles
    if (!$value$plusargs("dir_rate=%d", dir_rate)) dir_rate = 0;
    if (!$value$plusargs("stale=%d", stale)) stale = 0;
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 100;
    if (!$value$plusargs("latency=%d", latency)) latency = 8;
    if (!$value$plusargs("done_delay=%d", done_delay)) done_delay = 20;
    if (!$value$plusargs("unc=%d", unc_percent)) unc_percent = 0;
    if (!$value$plusargs("lost=%d", lost_percent)) lost_percent = 0;
    if (!$value$plusargs("map_unc=%d", map_unc_percent)) map_unc_percent = 0;
    if (!$value$plusargs("erase_fail=%d", erase_fail_percent)) erase_fail_percent = 0;
    if (!$value$plusargs("preempt_after=%d", preempt_after)) preempt_after = 0;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("cycles=%d", max_cycles)) max_cycles = 200000;
    if (!$value$plusargs("expect_clears=%d", expect_clears)) expect_clears = -1;
    if (!$value$plusargs("min_frames=%d", min_frames)) min_frames = 0;
    if (!$value$plusargs("min_lookups=%d", min_lookups)) min_lookups = 0;
    if (!$value$plusargs("mark_race=%d", mark_race)) mark_race = 0;
    if (!$value$plusargs("ack_delay=%d", ack_delay)) ack_delay = 30;
    if (!$value$plusargs("ack_now=%d", ack_now)) ack_now = 1'b0;
    if (!$value$plusargs("min_map_lost=%d", min_map_lost)) min_map_lost = -1;
    void'($urandom(seed * 13 + PLANES));
    cfg.enable = 1'b1;
    cfg.gc_base = MM_DRAM_ADDR_W'(GC_BASE);
    cfg.free_low = (MM_SB_W + 1)'(8);
    cfg.free_critical = (MM_SB_W + 1)'(6);
    cfg.wear_threshold = 16'd64;
    start_up();

    wait (run === 1'b1);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Reset in mid-victim, then a fresh set of victims
    if (reset_at != 0) begin
      repeat (reset_at) @(negedge clk);
      if (victims_found == 0 || erased_count == victims_found)
        fail("reset did not land in a victim");
      rst_n = 1'b0;
      repeat (3) @(negedge clk);
      start_up();
      repeat (2) @(negedge clk);
      rst_n = 1'b1;
      $display("[planes %0d] reset at cycle %0d", PLANES, cycle);
    end

    while (!all_erased() && cycle < max_cycles) @(negedge clk);
    repeat (300) @(negedge clk);
    if (!all_erased()) begin
      foreach (sb_state[sb]) begin
        if (sb_state[sb] != ST_ERASED) begin
          fail($sformatf(
               "superblock %0d ends in state %0d with count %0d, %0d of %0d looked up",
               sb,
               sb_state[sb],
               sb_count[sb],
               sb_checked[sb],
               sb_nonpad[sb]
               ));
        end
      end
    end
    // Only a lookup already loaded when the map victim was picked may still go out
    if (map_count != 0 && data_count != 0 && preempt_after != 0) begin
      int unsigned during;
      int unsigned after;
      during = 0;
      after  = 0;
      foreach (lookup_cycles[position]) begin
        if (lookup_cycles[position] > map_pick_cycle + 2 &&
            lookup_cycles[position] <= map_last_lookup)
          during++;
        if (lookup_cycles[position] > map_last_lookup) after++;
      end
      if (during > 1) fail($sformatf("%0d data lookups while a map victim was scanned", during));
      if (after == 0) fail("the data victim did not resume after the map victim");
      $display("[planes %0d] map victim picked at %0d, scanned until %0d, %0d data lookups after",
               PLANES, map_pick_cycle, map_last_lookup, after);
    end
    final_checks();
    if (expect_clears >= 0 && clears != expect_clears) begin
      fail($sformatf("%0d clears where %0d victims had stale counts", clears, expect_clears));
    end
    if (min_map_lost >= 0 && map_lost_won < min_map_lost) begin
      fail($sformatf("%0d map pages lost, at least %0d expected", map_lost_won, min_map_lost));
    end
    if (mark_race != 0 && unc_percent + map_unc_percent != 0 &&
        unc_failed + map_lost_failed == 0) begin
      fail("no mark lost its swap to a newer write");
    end
    if (frame_peak < min_frames || lookup_peak < min_lookups) begin
      fail($sformatf("at most %0d frames and %0d lookups in flight", frame_peak, lookup_peak));
    end
    if (cold_count != 0 && data_count == 0 && cold_victims_found != cold_count) begin
      fail("cold superblock not taken as a wear-leveling victim");
    end
    $display("[planes %0d] peak %0d frames in use, peak %0d translation requests outstanding",
             PLANES, frame_peak, lookup_peak);
    $display(
        "[planes %0d] %0d cycles, %0d victims (%0d map, %0d cold), %0d erased, %0d relocated, %0d lost, %0d marked uncorrectable (%0d overtaken), %0d map pages unreadable, %0d lost (%0d overtaken), %0d records, %0d clears, %0d errors",
        PLANES, cycle, victims_found, map_victims_found, cold_victims_found, erased_count,
        relocated_expected, lost_expected, unc_marked, unc_failed, map_unc_reads, map_lost_won,
        map_lost_failed, records_taken, clears, errors);
    finished = 1'b1;
  end

endmodule
