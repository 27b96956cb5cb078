// REBUILD REGISTERS
localparam logic [11:0] REG_REBUILD = 12'h09C;
localparam logic [11:0] REG_REBUILD_RESULT = 12'h0A0;
localparam logic [11:0] REG_REBUILD_BASE = 12'h0A4;
localparam int unsigned STATUS_READY = 3;
localparam int unsigned STATUS_REBUILD_BUSY = 4;
localparam int unsigned STATUS_REBUILD_DONE = 5;
localparam longint unsigned REBUILD_BASE = 64'h00_E000_0000;
localparam longint unsigned REBUILD_LIMIT = 6000000;

// CUT CLASSES
// What was in progress at a cut, as the flash port, the journal region and the registers show
// it. The soak needs every class up to CUT_REBUILD.
typedef enum int {
  CUT_GC,
  CUT_CKPT_START,
  CUT_CKPT_WRITEBACK,
  CUT_CKPT_IMAGE,
  CUT_CKPT_ROOT,
  CUT_IMAGE_PROGRAM,
  CUT_WEAR_SWAP,
  CUT_FAIL_REPLAY,
  CUT_REBUILD,
  CUT_HOST_PROGRAM,
  CUT_ERASE,
  CUT_QUIET
} cut_class_e;

localparam int CUT_CLASSES = 12;
localparam int CUT_REQUIRED = 9;
localparam longint unsigned FAIL_REPLAY_WINDOW = 20000;
localparam int unsigned SOAK_MIN_CUTS = 100;

int unsigned cut_class_count[CUT_CLASSES];
longint unsigned cuts_done;
bit rebuild_running;
bit rebuild_ok;
longint unsigned rebuild_interrupt_after;  // cycles after REBUILD.start at which a cut lands
longint unsigned last_rebuild_cycles;  // start to done of the last rebuild that finished
int unsigned rebuild_posted;
int unsigned rebuild_served;
longint unsigned rebuild_limit = REBUILD_LIMIT;  // cycles from REBUILD.start to a failed check
bit rebuild_hold_enable;  // the sequence stops before CTRL.enable and leaves it to the test

// JOURNAL AT A CUT
// The region is read as a rebuild reads it. Record acknowledges come from the DRAM model.
typedef struct {
  bit any;  // a valid record was acknowledged
  int unsigned head_serial;
  bit root;  // a complete root lies at or before the head
  bit start_written;  // the newest start record has no complete root after it
  bit start_acked;
  bit root_part_written;
  longint unsigned start_slot;
} journal_view_t;

function automatic bit record_acked(longint unsigned slot, longint unsigned cut);
  longint unsigned index;
  index = (JOURNAL_BASE + slot * 16) >> 4;
  return record_acked_at.exists(index) && record_acked_at[index] <= cut;
endfunction

// Walks back from the given slot over consecutive sequence numbers and returns the slots of the
// run, oldest first
function automatic void journal_run(int unsigned from, ref longint unsigned run[$]);
  int unsigned position;
  run.delete();
  run.push_front(from);
  for (longint unsigned k = 1; k < jw_slots; k++) begin
    position = (from + jw_slots - k) % jw_slots;
    if (!cut_records[position].valid ||
        cut_records[position].serial != (cut_records[from].serial - k) % SEQ_MOD)
      break;
    run.push_front(position);
  end
endfunction

// The latest complete root in a run: parts numbered from 0, one start sequence, the last bit on
// the final part, and its start record inside the run
function automatic bit complete_root(longint unsigned run[$]);
  int unsigned next_part[int unsigned];
  bit start_seen[int unsigned];
  record_t record;
  int unsigned start;
  bit found;
  found = 0;
  foreach (run[i]) begin
    record = cut_records[run[i]];
    if (record.kind == JR_CKPT_START) start_seen[record.serial] = 1;
    if (record.kind != JR_CKPT_ROOT) continue;
    start = record.payload[87:68];
    if (record.payload[67:65] == 0) next_part[start] = 0;
    if (!next_part.exists(start) || next_part[start] != record.payload[67:65]) begin
      next_part.delete(start);
      continue;
    end
    next_part[start]++;
    if (record.payload[64] && start_seen.exists(start)) found = 1;
  end
  return found;
endfunction

function automatic void read_journal_view(input longint unsigned cut, output journal_view_t view);
  int newest;
  int head;
  longint unsigned run[$];
  record_t record;
  view = '{default: 0};
  cut_records = new[jw_slots];
  for (int unsigned i = 0; i < jw_slots; i++) cut_records[i] = journal_record(i);

  // HEAD AND ROOT
  head = journal_head();
  if (head >= 0) begin
    view.any = 1;
    view.head_serial = cut_records[head].serial;
    journal_run(head, run);
    view.root = complete_root(run);
  end

  // NEWEST START, WITH RECORDS PAST THE HEAD
  newest = -1;
  foreach (cut_records[i]) begin
    if (!cut_records[i].valid) continue;
    if (newest < 0 || sequence_newer(cut_records[i].serial, cut_records[newest].serial)) newest = i;
  end
  if (newest < 0) return;
  journal_run(newest, run);
  for (int i = run.size() - 1; i >= 0; i--) begin
    record = cut_records[run[i]];
    if (record.kind == JR_CKPT_ROOT && record.payload[64]) break;
    if (record.kind == JR_CKPT_ROOT) view.root_part_written = 1;
    if (record.kind == JR_CKPT_START) begin
      view.start_written = 1;
      view.start_slot = run[i];
      view.start_acked = record_acked(run[i], cut);
      break;
    end
  end
  if (!view.start_written) view.root_part_written = 0;

  // A last root part written but not acknowledged still leaves the root step running
  if (!view.start_written) begin
    for (int i = run.size() - 1; i >= 0; i--) begin
      record = cut_records[run[i]];
      if (record.kind != JR_CKPT_ROOT || !record.payload[64]) continue;
      if (!record_acked(run[i], cut)) begin
        view.start_written = 1;
        view.start_acked = 1;
        view.root_part_written = 1;
      end
      break;
    end
  end
endfunction

// SUPERBLOCKS OPEN IN THE JOURNAL
// The rebuild takes a superblock as open at the cut when its replay ends on a stream open, or when
// the root lists it and the replay names it nowhere. Its summary can have been programmed before
// the close record was acknowledged, and GC then reads its tokens all the same.
function automatic void mark_open_in_journal();
  longint unsigned run[$];
  int unsigned next_part[int unsigned];
  int unsigned listed_of[int unsigned][$];
  bit start_seen[int unsigned];
  bit listed[int unsigned];
  journal_kind_e last[int unsigned];
  bit ckpt[int unsigned];
  record_t record;
  int head;
  int first;
  int unsigned start;
  int unsigned sb;
  bit found;
  head = journal_head();
  if (head < 0) return;
  journal_run(head, run);

  // LATEST COMPLETE ROOT
  found = 0;
  foreach (run[i]) begin
    record = cut_records[run[i]];
    if (record.kind == JR_CKPT_START) start_seen[record.serial] = 1;
    if (record.kind != JR_CKPT_ROOT) continue;
    start = record.payload[87:68];
    if (record.payload[67:65] == 0) begin
      next_part[start] = 0;
      listed_of[start].delete();
    end
    if (!next_part.exists(start) || next_part[start] != record.payload[67:65]) begin
      next_part.delete(start);
      continue;
    end
    next_part[start]++;
    if (record.payload[67:65] != 0) begin
      for (int k = 0; k < int'(record.payload[63:60]) && k < 5; k++)
        listed_of[start].push_back(int'(record.payload[12*k+:12]));
    end
    if (record.payload[64] && start_seen.exists(start)) begin
      found = 1;
      listed.delete();
      foreach (listed_of[start][k]) listed[listed_of[start][k]] = 1;
      first = -1;
      foreach (run[j]) begin
        if (cut_records[run[j]].kind == JR_CKPT_START && cut_records[run[j]].serial == start) begin
          first = j;
        end
      end
    end
  end
  if (!found) first = 0;

  // REPLAY
  for (int i = first; i < run.size(); i++) begin
    record = cut_records[run[i]];
    if (!(record.kind inside {JR_SB_OPEN, JR_SB_CLOSE, JR_SB_ERASE, JR_SB_RETIRE,
                              JR_SB_ERASE_START}))
      continue;
    sb = record.payload[11:0];
    last[sb] = record.kind;
    if (record.kind == JR_SB_OPEN) ckpt[sb] = record.payload[15];
  end

  foreach (u_flash.sb_episodes[sb]) begin
    if (u_flash.sb_episodes[sb].size() == 0 || u_flash.sb_episodes[sb][$].erased != NEVER) continue;
    if (last.exists(sb) ? (last[sb] == JR_SB_OPEN && !ckpt[sb]) : listed.exists(sb))
      u_flash.summary_lost[sb] = 1;
  end
endfunction

// WEAR AND VICTIM POLLER
// Reads the victim counters every 2,000 cycles while on, and notes whether the latest victim was
// a wear-leveling one. The counters restart at 0 after every cut.
// The poll holds off while another process owns the APB, because two callers of apb_read in the
// same window take each other's data.
bit victim_poll;
bit victim_poll_busy;
bit last_victim_wear;
longint unsigned last_victim_seen;
longint unsigned wear_swaps_seen;

initial begin
  logic [31:0] victims;
  logic [31:0] wear;
  logic [31:0] victims_before;
  logic [31:0] wear_before;
  victims_before = 0;
  wear_before = 0;
  forever begin
    repeat (2000) @(posedge clk);
    if (!victim_poll || !rst_n || rebuild_served != rebuild_posted) continue;
    if (service_served != service_posted || apb_served != apb_posted) continue;
    victim_poll_busy = 1;
    apb_read(REG_STAT_GC_VICTIMS, victims);
    apb_read(REG_STAT_WEAR_SWAPS, wear);
    victim_poll_busy = 0;
    if (victims < victims_before || wear < wear_before) begin
      victims_before = 0;
      wear_before = 0;
    end
    if (victims != victims_before) begin
      last_victim_wear = wear != wear_before;
      last_victim_seen = cycle;
      if (wear != wear_before) wear_swaps_seen++;
    end
    victims_before = victims;
    wear_before = wear;
  end
end

function automatic void classify_cut(input longint unsigned cut, ref bit classes[CUT_CLASSES]);
  int unsigned programs[6];
  int unsigned images;
  int unsigned erases_now;
  int unsigned gc_reads_now;
  journal_view_t view;
  longint unsigned image_since;
  foreach (classes[i]) classes[i] = 0;
  u_flash.activity(programs, images, erases_now, gc_reads_now);
  read_journal_view(cut, view);

  // CHECKPOINT STEPS
  image_since = 0;
  foreach (u_flash.image_arrivals[i]) begin
    if (view.start_written && u_flash.image_arrivals[i] > journal_written_cycle(view.start_slot))
      image_since++;
  end
  if (view.start_written && !view.start_acked) classes[CUT_CKPT_START] = 1;
  else if (view.start_written && view.root_part_written) classes[CUT_CKPT_ROOT] = 1;
  else if (view.start_written && (image_since > 0 || images > 0)) classes[CUT_CKPT_IMAGE] = 1;
  else if (view.start_written) classes[CUT_CKPT_WRITEBACK] = 1;

  // FLASH WORK
  classes[CUT_GC] = gc_reads_now > 0 || programs[STREAM_GC] > 0;
  classes[CUT_IMAGE_PROGRAM] = images > 0;
  classes[CUT_WEAR_SWAP] = classes[CUT_GC] && last_victim_wear;
  classes[CUT_HOST_PROGRAM] = programs[STREAM_HOT] > 0 || programs[STREAM_COLD] > 0;
  classes[CUT_ERASE] = erases_now > 0;
  foreach (u_flash.fault_log[i]) begin
    if (u_flash.fault_log[i].erase || u_flash.fault_log[i].cycle > cut) continue;
    if (u_flash.fault_log[i].reported == 0 || cut - u_flash.fault_log[i].reported < FAIL_REPLAY_WINDOW)
      classes[CUT_FAIL_REPLAY] = 1;
  end
  classes[CUT_REBUILD] = rebuild_running;
  classes[CUT_QUIET]   = 1;
  for (int i = 0; i < CUT_QUIET; i++) if (classes[i]) classes[CUT_QUIET] = 0;
endfunction

// Cycle a journal slot was last written, from the start and root records the DRAM model saw
function automatic longint unsigned journal_written_cycle(longint unsigned slot);
  for (int i = watched_records.size() - 1; i >= 0; i--) begin
    if (watched_records[i].kind == JR_CKPT_START &&
        watched_records[i].payload == cut_records[slot].payload)
      return watched_records[i].cycle;
  end
  return 0;
endfunction

function automatic string class_name(int index);
  cut_class_e value;
  value = cut_class_e'(index);
  return value.name();
endfunction

// Accept cycle of the last flush whose completion the front end took before the cut
function automatic longint unsigned last_flush_accepted(longint unsigned cut);
  longint unsigned accepted;
  accepted = 0;
  foreach (u_front.flush_log[i]) begin
    if (u_front.flush_log[i].done < cut && u_front.flush_log[i].accepted > accepted)
      accepted = u_front.flush_log[i].accepted;
  end
  return accepted;
endfunction

// THE CUT
// Acts out a power cut at the current cycle: the flash keeps its contents, DRAM keeps the write
// buffer and the journal, the front end keeps its ring and kept trims, and the block is reset.
task automatic power_cut(output longint unsigned cut);
  longint unsigned keep_base[$];
  longint unsigned keep_limit[$];
  longint unsigned flushed_before;
  bit classes[CUT_CLASSES];
  string names;
  @(negedge clk);
  cut = cycle;
  traffic_stop = 1;
  u_front.power_off = 1;
  u_front.keep_on_reset = 1;
  classify_cut(cut, classes);
  u_flash.power_cut();
  keep_base  = {WB_BASE, JOURNAL_BASE};
  keep_limit = {WB_BASE + longint'(wb_slots_setting) * 4096, JOURNAL_BASE + jw_slots * 16};
  dram_power_cut(keep_base, keep_limit);
  rst_n = 1'b0;

  // MODEL
  flushed_before = last_flush_accepted(cut);
  model_power_cut(cut, flushed_before);

  names = "";
  /* verilator unroll_disable */
  for (int i = 0; i < CUT_CLASSES; i++) begin
    if (!classes[i]) continue;
    cut_class_count[i]++;
    names = {names, " ", class_name(i)};
  end
  cuts_done++;
  $display(
      "COVER power cut %0d at cycle %0d,%0s, %0d programs and %0d erases cut, %0d ring slots unfreed, %0d trims kept, last flush accepted at %0d",
      cuts_done, cut, names, u_flash.cut_programs, u_flash.cut_erases,
      u_front.wb_slots - u_front.ring_free, u_front.kept_trims.size(), flushed_before);
  repeat (20 + $urandom % 60) @(posedge clk);
  while (traffic_running || u_front.submitting) @(posedge clk);

  // The journal monitor follows a format, so it checks the first cut only
  if (jw_on) begin
    void'(check_journal_region(cut));
    jw_on = 0;
    jw_entries_on = 0;
    journal_watch = 0;
  end
  u_front.power_off = 0;
  @(negedge clk) rst_n = 1'b1;
endtask

// REBUILD SEQUENCE OF SOFTWARE
// Region bases and settings as at the start-up, the bad-block table, REBUILD.start, a poll of
// STATUS bit 5, the result, CTRL.enable, and the replay of the front end.
task automatic rebuild_body();
  logic [31:0] value;
  logic [31:0] status;
  logic [31:0] expected;
  logic [31:0] words[$];
  journal_view_t view;
  longint unsigned start;
  bit busy_seen;
  rebuild_ok = 0;
  while (victim_poll_busy) @(posedge clk);
  read_journal_view(cycle, view);
  mark_open_in_journal();
  apb_read(REG_ID, value);
  if (value != BLOCK_ID) fail($sformatf("ID reads %08h after the cut", value));
  apb_write_base(REG_CACHE_BASE, CACHE_BASE);
  apb_write_base(REG_DIR_BASE, DIR_BASE);
  apb_write_base(REG_BLK_BASE, BLK_BASE);
  apb_write_base(REG_SUMMARY_BASE, SUMMARY_BASE);
  apb_write_base(REG_GC_BASE, GC_BASE);
  apb_write_base(REG_JOURNAL_BASE, JOURNAL_BASE);
  apb_write_base(REG_WB_BASE, WB_BASE);
  apb_write(REG_WB_SLOTS, wb_slots_setting);
  apb_write(REG_COLD_PAGES, cold_pages_setting);
  apb_write(REG_PAD_TIMEOUT, pad_timeout_setting);
  apb_write(REG_DIRTY_WAYS, dirty_ways_setting);
  apb_write(REG_FREE_LOW, free_low_setting);
  apb_write(REG_FREE_CRITICAL, free_critical_setting);
  apb_write(REG_DIE_CAP, die_cap_setting);
  if (wear_threshold_setting >= 0) apb_write(REG_WEAR_THRESHOLD, wear_threshold_setting);
  if (cache_limit_setting >= 0) apb_write(REG_CACHE_LIMIT, cache_limit_setting);
  if (spare_limit_setting >= 0) apb_write(REG_SPARE_LIMIT, spare_limit_setting);
  apb_write(REG_JOURNAL_SIZE, journal_size_setting >= 0 ? journal_size_setting : 32'h1_0000);
  if (journal_high_setting >= 0) apb_write(REG_JOURNAL_HIGH, journal_high_setting);
  if (ckpt_closes_setting >= 0) apb_write(REG_CKPT_CLOSES, ckpt_closes_setting);
  apb_write(REG_IRQ_ENABLE, 32'h1F);

  // BAD-BLOCK TABLE
  // The flash model already knows the spares, so only the table goes back into DRAM
  foreach (bad_blocks[i]) words.push_back(32'(bad_blocks[i]));
  dram_put_words(BAD_TABLE_BASE, words);
  apb_write_base(REG_BAD_TABLE_BASE, BAD_TABLE_BASE);
  apb_write(REG_BAD_TABLE_COUNT, words.size());
  apb_write_base(REG_REBUILD_BASE, REBUILD_BASE);
  if (apb_error) begin
    fail("REBUILD_BASE is not decoded, so no rebuild can run");
    return;
  end
  poll_status(0, 2000000);

  // REBUILD
  u_flash.rebuild_reads = 1;
  rebuild_running = 1;
  start = cycle;
  apb_write(REG_REBUILD, 32'h1);
  if (apb_error) begin
    u_flash.rebuild_reads = 0;
    rebuild_running = 0;
    fail("REBUILD is not decoded, so no rebuild can run");
    return;
  end
  busy_seen = 0;
  do begin
    apb_read(REG_STATUS, status);
    if (status[STATUS_REBUILD_BUSY]) busy_seen = 1;
    if (status[STATUS_REBUILD_BUSY] && status[STATUS_READY]) begin
      fail("STATUS shows ready while the rebuild is busy");
    end
    if (rebuild_interrupt_after != NEVER && cycle - start >= rebuild_interrupt_after) return;
    if (cycle - start > rebuild_limit) begin
      u_flash.rebuild_reads = 0;
      rebuild_running = 0;
      fail($sformatf("rebuild not done %0d cycles after its start", rebuild_limit));
      return;
    end
  end while (!status[STATUS_REBUILD_DONE]);
  u_flash.rebuild_reads = 0;
  rebuild_running = 0;
  last_rebuild_cycles = cycle - start;
  $display("COVER rebuild done in %0d cycles, %0d token reads, %0d slots answered erased",
           cycle - start, u_flash.rebuild_token_reads, u_flash.erased_answers);
  if (!busy_seen && cycle - start > 200) fail("STATUS never showed the rebuild busy");

  // RESULT
  // Head sequence in bits 31:12, a complete root in bit 0, no acknowledged record in bit 1, and
  // never the inconsistent bit
  apb_read(REG_REBUILD_RESULT, value);
  expected = {view.head_serial[19:0], 9'd0, 1'b0, !view.any, view.root};
  if (!view.any) expected[31:12] = value[31:12];
  if (value != expected) begin
    fail($sformatf("REBUILD_RESULT reads %08h, the journal region gives %08h", value, expected));
  end

  // ENABLE AND REPLAY
  if (rebuild_hold_enable) begin
    rebuild_ok = 1;
    return;
  end
  apb_write(REG_CTRL, 32'h1);
  poll_status(STATUS_READY, 100000);
  u_front.replay();
  rebuild_ok = 1;
endtask

// The recount of a rebuild counts only entries that hold a PPA, so the slots of a map page lost
// before the load of mm_blk no longer count as valid after it
always @(posedge clk) begin
  if (rst_n && u_dut.rebuild_blk_load) orphan_data.delete();
end

// One process runs the sequence, so its body is compiled once
initial begin
  rebuild_interrupt_after = NEVER;
  forever begin
    @(posedge clk);
    if (rebuild_served != rebuild_posted) begin
      rebuild_body();
      rebuild_served++;
    end
  end
end

task automatic rebuild();
  rebuild_posted++;
  while (rebuild_served != rebuild_posted) @(posedge clk);
endtask

// Starts a rebuild and cuts it at a random point within the given share of the length of the last
// one. Returns 0 when the rebuild finished first, which leaves the block enabled and replayed.
task automatic cut_during_rebuild(input int unsigned percent, output bit interrupted,
                                  output longint unsigned offset);
  longint unsigned cut;
  longint unsigned length;
  length = last_rebuild_cycles > 20000 ? last_rebuild_cycles : 400000;
  offset = 1000 + {$urandom, $urandom} % (length * percent / 100);
  rebuild_interrupt_after = offset;
  rebuild();
  rebuild_interrupt_after = NEVER;
  interrupted = rebuild_running;
  if (!interrupted) return;
  power_cut(cut);
  u_flash.rebuild_reads = 0;
  rebuild_running = 0;
endtask

// A cut, the rebuild and the replay, then the read-back of every LPN the test touched (or of the
// whole drive) against the model, with the slot and valid-count checks of the audit
task automatic cut_and_recover(input bit whole_drive, output bit recovered);
  longint unsigned cut;
  power_cut(cut);
  rebuild();
  recovered = rebuild_ok;
  if (!rebuild_ok) return;
  settle();
  audit(whole_drive);
endtask

task automatic flush_and_wait();
  longint unsigned done_before;
  longint unsigned start;
  done_before = u_front.flushes_done;
  start = cycle;
  flush();
  while (u_front.flushes_done == done_before && cycle - start < 1000000) @(posedge clk);
  if (u_front.flushes_done == done_before) fail("flush did not complete");
endtask

task automatic power_cut_settings();
  gc_settings(RAISED_LOW, CRITICAL_MIN);
  journal_size_setting = JOURNAL_BYTES;
  flash_fast = 1;
  ack_watch_base = JOURNAL_BASE;
  ack_watch_limit = JOURNAL_BASE + JOURNAL_BYTES * 2;
  journal_start();
endtask

// Checkpoints whose root has been acknowledged, as the journal monitor saw them
function automatic int latest_root();
  for (int k = jw_ckpts.size() - 1; k >= 0; k--) begin
    if (jw_ckpts[k].root_acked != NEVER) return k;
  end
  return -1;
endfunction

function automatic bit checkpoint_idle();
  return jw_ckpts.size() > 0 && jw_ckpts[$].root_acked != NEVER;
endfunction

// RANDOM CUTS
// Mixed traffic with GC and checkpoints, cut at random cycles, each cut followed by the rebuild,
// the replay and the read-back
task automatic test_power_cut_random();
  int unsigned cuts;
  longint unsigned span;
  bit recovered;
  if (!$value$plusargs("cuts=%d", cuts)) cuts = 3;
  power_cut_settings();
  ckpt_closes_setting = 4;
  start_up();
  span = DATA_SLOTS * 12;
  fill_sequential(0, span, 16);
  for (int unsigned round = 0; round < cuts; round++) begin
    traffic_stop = 0;
    fork
      random_traffic(1000000, 0, span, 8, 48, 20, 60, 15);
    join_none
    repeat (20000 + $urandom % 150000) @(posedge clk);
    cut_and_recover(1, recovered);
    if (!recovered || error_count + checker_errors() > 0) return;
  end
  $display("COVER %0d cuts recovered", cuts);
endtask

// SOAK
// At least 100 cuts. Most land at a random cycle, and the others wait for an event of a class
// and land a few cycles after it, so that every class gets cuts.
typedef enum int {
  AIM_RANDOM,
  AIM_GC,
  AIM_START,
  AIM_WRITEBACK,
  AIM_IMAGE,
  AIM_ROOT,
  AIM_WEAR,
  AIM_FAIL,
  AIM_REBUILD
} aim_e;

task automatic wait_for_aim(input aim_e aim, input longint unsigned limit);
  longint unsigned start;
  int unsigned records;
  int unsigned images;
  longint unsigned wear;
  int unsigned faults;
  int unsigned programs[6];
  int unsigned image_count;
  int unsigned erases_now;
  int unsigned gc_reads_now;
  start = cycle;
  records = watched_records.size();
  images = u_flash.image_arrivals.size();
  wear = wear_swaps_seen;
  faults = u_flash.fault_log.size();
  if (aim == AIM_FAIL) u_flash.add_fault(0, -1, -1, -1, -1, 4'h0, 1, 200);
  while (cycle - start < limit) begin
    @(posedge clk);
    case (aim)
      AIM_GC: begin
        u_flash.activity(programs, image_count, erases_now, gc_reads_now);
        if (gc_reads_now > 0) break;
      end
      AIM_START, AIM_WRITEBACK, AIM_ROOT: begin
        if (watched_records.size() > records &&
            watched_records[$].kind == (aim == AIM_ROOT ? JR_CKPT_ROOT : JR_CKPT_START)) begin
          if (aim == AIM_WRITEBACK) repeat (100 + $urandom % 2000) @(posedge clk);
          break;
        end
        records = watched_records.size();
      end
      AIM_IMAGE: if (u_flash.image_arrivals.size() > images) break;
      AIM_WEAR:  if (wear_swaps_seen > wear) break;
      AIM_FAIL: begin
        if (u_flash.fault_log.size() > faults && u_flash.fault_log[$].reported != 0) begin
          repeat ($urandom % 3000) @(posedge clk);
          break;
        end
      end
      default:   if (cycle - start >= limit / 4) break;
    endcase
  end

  // The acknowledge of a start record can come within a few cycles of its write, so that cut
  // lands at once
  if (aim != AIM_START) repeat ($urandom % 16) @(posedge clk);
endtask

task automatic test_power_cut_soak();
  int unsigned cuts;
  longint unsigned span;
  longint unsigned cut;
  aim_e aim;
  int unsigned missing;
  bit interrupted;
  longint unsigned offset;
  if (!$value$plusargs("cuts=%d", cuts)) cuts = 120;
  power_cut_settings();
  ckpt_closes_setting = 3;
  wear_threshold_setting = 4;
  start_up();
  span = DATA_SLOTS * 12;
  fill_sequential(0, span, 16);
  victim_poll = 1;
  for (int unsigned round = 0; round < cuts; round++) begin
    aim = round % 2 == 0 ? AIM_RANDOM : aim_e'(1 + (round / 2) % 8);
    traffic_stop = 0;
    fork
      random_traffic(1000000, 0, span, 8, 48, 20, 60, 15);
    join_none
    if (aim == AIM_REBUILD) begin
      // The first rebuild is cut part way through, and the second one must still recover
      repeat (10000 + $urandom % 40000) @(posedge clk);
      power_cut(cut);
      cut_during_rebuild(90, interrupted, offset);
      if (!interrupted) begin
        if (!rebuild_ok) break;
        $display("COVER rebuild finished before the cut meant for it");
        settle();
        audit(1);
        if (error_count + checker_errors() > 0) break;
        continue;
      end
    end else begin
      wait_for_aim(aim, 400000);
      power_cut(cut);
    end
    rebuild();
    if (!rebuild_ok) break;
    settle();
    audit(1);
    if (error_count + checker_errors() > 0) break;
  end

  // CLASSES
  missing = 0;
  for (int i = 0; i < CUT_CLASSES; i++) begin
    $display("COVER cut class %0s: %0d cuts", class_name(i), cut_class_count[i]);
    if (i < CUT_REQUIRED && cut_class_count[i] == 0) begin
      fail($sformatf("no cut landed in class %0s", class_name(i)));
      missing++;
    end
  end
  $display("COVER %0d cuts, %0d classes without a cut", cuts_done, missing);
  if (cuts_done < cuts) fail($sformatf("the soak stopped after %0d of %0d cuts", cuts_done, cuts));
  else if (cuts_done < SOAK_MIN_CUTS)
    fail($sformatf("%0d cuts, the proof needs %0d", cuts_done, SOAK_MIN_CUTS));
endtask

// DIRECTED CUTS
// Each test builds the sequence of one review finding, completes a flush so that the model holds
// the block to every update before it, cuts, rebuilds and reads the whole drive back.

function automatic int unsigned ppa_superblock(logic [30:0] ppa);
  return ppa >> (2 + mm_log2(PLANES) + mm_log2(DIES) + mm_log2(PAGES_PER_BLOCK));
endfunction

function automatic bit erased_between(int unsigned sb, longint unsigned first,
                                      longint unsigned last);
  if (!u_flash.sb_episodes.exists(sb)) return 0;
  foreach (u_flash.sb_episodes[sb][i]) begin
    if (u_flash.sb_episodes[sb][i].erased != NEVER && u_flash.sb_episodes[sb][i].erased > first &&
        u_flash.sb_episodes[sb][i].erased <= last)
      return 1;
  end
  return 0;
endfunction

// Superblock of the flash copy of a data id, or -1
function automatic int data_superblock(longint unsigned data_id);
  foreach (u_flash.slot_line[key]) begin
    if (u_flash.slot_line[key][191:128] == data_id) begin
      return u_flash.superblock_of((key >> 4) & 255, (key >> 2) & 3, key >> 20);
    end
  end
  return -1;
endfunction

function automatic longint unsigned last_data_id(longint unsigned lpn);
  return lpn_ops[lpn][$].value;
endfunction

task automatic wait_quiet_commands();
  while (u_front.in_flight_count() != 0) @(posedge clk);
endtask

task automatic stop_traffic();
  traffic_stop = 1;
  while (traffic_running) @(posedge clk);
  wait_quiet_commands();
endtask

// R2-1. LPN A has an older copy in cold superblock H, open across a checkpoint, and a newer copy
// in a hot superblock closed before it. LPN B has its older copy in H and is trimmed before the
// checkpoint. After the cut A reads the hot copy and B reads zeros.
task automatic test_power_cut_r2_1_stale_token();
  longint unsigned lpn_a;
  longint unsigned lpn_b;
  int cold_sb;
  int hot_sb;
  int k;
  bit recovered;
  power_cut_settings();
  ckpt_closes_setting = 1;
  dirty_ways_setting  = 0;
  start_up();
  lpn_a = 5000;
  lpn_b = 5001;
  write(lpn_a, 2, 1);
  wait_quiet_commands();
  while (data_superblock(last_data_id(lpn_a)) < 0) @(posedge clk);
  cold_sb = data_superblock(last_data_id(lpn_a));
  write(lpn_a, 1);
  trim(lpn_b, 1);
  wait_quiet_commands();

  // Hot writes close the hot superblock, and each close starts a checkpoint
  fill_sequential(10000, DATA_SLOTS * 3, 16);
  settle();
  hot_sb = data_superblock(last_data_id(lpn_a));
  k = latest_root();
  if (k < 0) begin
    fail("no checkpoint completed after the hot superblock closed");
  end else begin
    $display("COVER cold superblock %0d listed by the latest root: %0d, hot copy in superblock %0d",
             cold_sb, jw_listed(jw_ckpts[k].listed, cold_sb), hot_sb);
    if (!jw_listed(jw_ckpts[k].listed, cold_sb))
      fail("the cold superblock was not open across the checkpoint");
    if (jw_listed(jw_ckpts[k].listed, hot_sb))
      fail("the hot superblock is listed by the latest root, so it is scanned");
  end
  flush_and_wait();
  cut_and_recover(1, recovered);
endtask

// R2-2. Checkpoints write images while a flush completes, and the cut lands in the program of an
// image after at least two complete checkpoints. The rebuild must use the image of the latest
// complete root, whose superblock must not have been erased.
task automatic test_power_cut_r2_2_image_superblocks();
  longint unsigned span;
  longint unsigned start;
  int unsigned images;
  int k;
  int unsigned image_sb;
  bit recovered;
  power_cut_settings();
  ckpt_closes_setting = 2;
  start_up();
  span = DATA_SLOTS * 12;
  fill_sequential(0, span, 16);
  traffic_stop = 0;
  fork
    random_traffic(1000000, 0, span, 8, 48, 20, 60, 15);
  join_none
  start = cycle;
  while (latest_root() < 1 && cycle - start < 2000000) @(posedge clk);
  flush_and_wait();
  images = u_flash.image_arrivals.size();
  start  = cycle;
  while (u_flash.image_arrivals.size() == images && cycle - start < 1000000) @(posedge clk);
  if (u_flash.image_arrivals.size() == images)
    fail("no image program reached the flash after the flush");
  k = latest_root();
  if (k >= 0 && jw_ckpts[k].image != JW_NO_IMAGE) begin
    image_sb = ppa_superblock(jw_ckpts[k].image);
    if (erased_between(image_sb, jw_ckpts[k].root_done, cycle)) begin
      fail($sformatf(
           "superblock %0d of the latest complete image was erased before the cut", image_sb));
    end
  end else begin
    fail("the latest complete root names no image");
  end
  cut_and_recover(1, recovered);
endtask

// R2-3. Superblock H opens after a checkpoint starts and closes before its root, while slow map
// programs stretch the write-back. The root must list H, and the cut after the root must leave
// the writes in H readable.
task automatic test_power_cut_r2_3_checkpoint_opens();
  longint unsigned start;
  longint unsigned base;
  int unsigned count;
  int k;
  bit opened[int unsigned];
  bit reached;
  bit recovered;
  power_cut_settings();
  ckpt_closes_setting = 8;
  dirty_ways_setting  = 0;
  start_up();
  fill_sequential(0, DATA_SLOTS * 4, 16);
  settle();
  u_flash.map_program_extra = 20000;
  k = -1;
  base = DATA_SLOTS * 4;
  reached = 0;
  for (int attempt = 0; attempt < 6 && !reached; attempt++) begin
    count = jw_ckpts.size();
    start = cycle;
    fork
      fill_sequential(base, DATA_SLOTS * 10, 16);
    join_none
    while (jw_ckpts.size() == count && cycle - start < 2000000) @(posedge clk);
    if (jw_ckpts.size() == count) break;
    k = jw_ckpts.size() - 1;
    fill_sequential(base + DATA_SLOTS * 10, DATA_SLOTS + 32, 16);
    wait fork;
    base += DATA_SLOTS * 12;
    while (jw_ckpts[k].root_acked == NEVER && cycle - start < 4000000) @(posedge clk);
    if (jw_ckpts[k].root_acked == NEVER) break;
    opened.delete();
    for (longint unsigned n = jw_ckpts[k].start; n < jw_ckpts[k].root_first; n++) begin
      if (jw_log[n].kind == JW_SB_OPEN) opened[jw_log[n].payload[11:0]] = 1;
      if (jw_log[n].kind == JW_SB_CLOSE && opened.exists(jw_log[n].payload[11:0])) reached = 1;
    end
  end
  u_flash.map_program_extra = 0;
  if (!reached) begin
    fail("no superblock opened and closed between a start record and its root");
    return;
  end
  $display("COVER checkpoint %0d saw a superblock open and close before its root", k);
  flush_and_wait();
  cut_and_recover(1, recovered);
endtask

// R2-6. LPN X is written into a ring slot and then trimmed, and both complete while the program
// of the slot is held back. After the cut the replay of the slot and the kept trim leaves X
// reading zeros.
task automatic test_power_cut_r2_6_trim_after_buffered_write();
  longint unsigned lpn;
  bit kept;
  bit recovered;
  power_cut_settings();
  start_up();
  fill_sequential(0, DATA_SLOTS * 2, 16);
  settle();
  lpn = 777;
  u_flash.program_extra = 400000;
  write(lpn, 1);
  wait_quiet_commands();
  trim(lpn, 1);
  wait_quiet_commands();
  flush_and_wait();
  kept = 0;
  foreach (u_front.kept_trims[i]) if (u_front.kept_trims[i].lpn == lpn) kept = 1;
  if (!kept) fail("the trim after the buffered write was not kept by the front end");
  if (u_front.ring_free == u_front.wb_slots) fail("the buffered write left no unfreed ring slot");
  u_flash.program_extra = 0;
  cut_and_recover(1, recovered);
endtask

// DR-13. After a complete checkpoint, map pages are written back elsewhere and map GC erases a
// superblock that held a copy named at the root, with no later root. The cut must not bring
// back the erased copy.
task automatic test_power_cut_dr13_map_writeback_gc();
  logic [31:0] named[$];
  longint unsigned root_cycle;
  longint unsigned start;
  int k;
  int seen;
  bit reached;
  bit recovered;
  power_cut_settings();
  ckpt_closes_setting = 12;
  dirty_ways_setting  = 0;
  start_up();
  fill_sequential(0, DATA_SLOTS * 4, 16);
  traffic_stop = 0;
  fork
    overwrite(1000000, DATA_SLOTS * 3, 1, 10, 0, 0, 32, 36);
  join_none
  seen = -1;
  reached = 0;
  start = cycle;
  while (!reached && cycle - start < 5000000) begin
    repeat (2000) @(posedge clk);
    k = latest_root();
    if (k < 0) continue;
    if (k != seen) begin
      seen = k;
      root_cycle = jw_ckpts[k].root_acked;
      named.delete();
      for (longint unsigned m = 0; m < MAP_PAGES; m++) named.push_back(dram_word(DIR_BASE + m * 4));
    end
    if (jw_ckpts.size() - 1 != k) continue;
    foreach (named[m]) begin
      if (named[m][31] || named[m] >= 32'h7FFF_FFFE) continue;
      if (erased_between(ppa_superblock(named[m][30:0]), root_cycle, cycle)) reached = 1;
    end
  end
  if (!reached) begin
    fail("no map superblock named at a root was erased before a later start record");
    return;
  end
  flush_and_wait();
  if (latest_root() != seen) $display("COVER a later root completed during the flush");
  cut_and_recover(1, recovered);
endtask

// DR-14. A cut during the write-back step of a checkpoint under overwrite traffic. The drive is
// read back after the rebuild, then the traffic goes on until GC has erased every superblock that
// was closed at the cut, and the drive is read back again.
task automatic test_power_cut_dr14_checkpoint_overwrite();
  bit closed[int unsigned];
  longint unsigned start;
  longint unsigned rebuilt;
  int unsigned left;
  bit recovered;
  power_cut_settings();
  ckpt_closes_setting = 4;
  start_up();
  fill_sequential(0, DATA_SLOTS * 8, 16);
  traffic_stop = 0;
  fork
    overwrite(1000000, DATA_SLOTS * 8, 8, 10, 0, 0, 32);
  join_none
  repeat (50000) @(posedge clk);
  flush_and_wait();
  start = cycle;
  while (cycle - start < 2000000 &&
         !(jw_running && jw_log[jw_ckpts[$].start].acked != NEVER && !jw_in_root))
    @(posedge clk);
  if (!jw_running) fail("no checkpoint in its write-back step to cut");
  foreach (u_flash.sb_episodes[sb]) begin
    if (u_flash.sb_episodes[sb][$].erased == NEVER && u_flash.sb_episodes[sb][$].full != NEVER)
      closed[sb] = 1;
  end
  power_cut(start);
  rebuild();
  if (!rebuild_ok) return;
  settle();
  audit(1);
  rebuilt = cycle;

  // GC OF EVERY CLOSED SUPERBLOCK
  traffic_stop = 0;
  fork
    overwrite(10000000, DATA_SLOTS * 8, 8, 10, 0, 0, 32);
  join_none
  start = cycle;
  do begin
    repeat (5000) @(posedge clk);
    left = 0;
    foreach (closed[sb]) if (!erased_between(sb, rebuilt, cycle)) left++;
  end while (left > 0 && cycle - start < 6000000);
  stop_traffic();
  $display("COVER %0d superblocks closed at the cut, %0d not erased since the rebuild",
           closed.num(), left);
  if (left > 0) fail($sformatf("%0d superblocks closed at the cut were never collected", left));
  settle();
  audit(1);
endtask

// DR-15. GC leaves its superblock half full and idle, and a storm of trims over data with older
// copies in it runs through several checkpoints. After the cut every trimmed LPN reads zeros.
task automatic test_power_cut_dr15_trim_storm();
  longint unsigned span;
  int unsigned checkpoints;
  bit recovered;
  power_cut_settings();
  journal_high_setting = 512;
  start_up();
  span = DATA_SLOTS * 10;
  fill_sequential(0, span, 16);
  fill_sequential(0, span / 2, 16);
  settle();
  checkpoints = jw_ckpts.size();
  for (longint unsigned lpn = 0; lpn < span; lpn++) begin
    while (u_front.in_flight_count() >= 32) @(posedge clk);
    trim(lpn, 1);
  end
  settle();
  check_event("checkpoints_during_trims", jw_ckpts.size() - checkpoints, 2);
  flush_and_wait();
  cut_and_recover(1, recovered);
endtask

// DR-20. After a complete checkpoint GC relocates live slots and erases their victim, a flush
// completes and the power is cut before the next root.
task automatic test_power_cut_dr20_relocated_victim_erased();
  longint unsigned root_cycle;
  longint unsigned moved;
  longint unsigned start;
  int k;
  int seen;
  bit reached;
  bit recovered;
  power_cut_settings();
  ckpt_closes_setting = 16;
  start_up();
  fill_sequential(0, DATA_SLOTS * 8, 16);
  traffic_stop = 0;
  fork
    overwrite(1000000, DATA_SLOTS * 8, 8, 10, 0, 0, 32);
  join_none
  seen = -1;
  reached = 0;
  start = cycle;
  while (!reached && cycle - start < 5000000) begin
    repeat (1000) @(posedge clk);
    k = latest_root();
    if (k < 0) continue;
    if (k != seen) begin
      seen = k;
      root_cycle = jw_ckpts[k].root_acked;
      moved = u_flash.slots_moved;
    end
    if (jw_ckpts.size() - 1 != k || u_flash.slots_moved == moved) continue;
    foreach (u_flash.sb_episodes[sb]) begin
      if (u_flash.opened_stream(sb) == int'(STREAM_MAP)) continue;
      if (erased_between(sb, root_cycle, cycle)) reached = 1;
    end
  end
  if (!reached) begin
    fail("no data victim was relocated and erased between a root and the next start record");
    return;
  end
  flush_and_wait();
  cut_and_recover(1, recovered);
endtask

// DR-21. A program fail puts block B of superblock S on spare s1. S is erased, so s1 serves the
// whole block, and after S reopens a later page of s1 fails too, giving (s1, s2, page) while
// checkpoints run back to back. After the cut the pages below the switch page read from s1.
task automatic test_power_cut_dr21_remap_on_spare();
  longint unsigned span;
  longint unsigned start;
  int unsigned sb;
  int unsigned erases;
  longint unsigned first_key;
  int k;
  bit recovered;
  power_cut_settings();
  ckpt_closes_setting = 1;
  start_up();
  span = DATA_SLOTS * 8;
  fill_sequential(0, span, 16);
  u_flash.add_fault(0, -1, -1, 0, 2, 4'h0, 1);
  traffic_stop = 0;
  fork
    overwrite(1000000, span, 8, 10, 0, 0, 32);
  join_none
  start = cycle;
  while (!(u_flash.fault_log.size() > 0 && u_flash.fault_log[0].reported != 0) &&
         cycle - start < 2000000)
    @(posedge clk);
  if (u_flash.fault_log.size() == 0) begin
    fail("the first program fail never happened");
    return;
  end
  sb = u_flash.fault_log[0].sb;
  erases = u_flash.sb_block_erases.exists(sb) ? u_flash.sb_block_erases[sb] : 0;
  while ((u_flash.sb_block_erases.exists(
      sb
  ) ? u_flash.sb_block_erases[sb] : 0) == erases && cycle - start < 5000000)
    @(posedge clk);
  u_flash.add_fault(0, -1, sb, 0, 5, 4'h0, 1);
  while (!(u_flash.fault_log.size() > 1 && u_flash.fault_log[1].reported != 0) &&
         cycle - start < 8000000)
    @(posedge clk);
  if (u_flash.fault_log.size() < 2) begin
    fail($sformatf("superblock %0d never failed again after its erase", sb));
    return;
  end
  $display("COVER superblock %0d failed on block %0d at page 2 and on block %0d at page 5", sb,
           u_flash.fault_log[0].block, u_flash.fault_log[1].block);
  first_key = u_flash.block_key(u_flash.fault_log[0].die, u_flash.fault_log[0].plane,
                                u_flash.fault_log[0].block);
  if (!u_flash.spare_of_grown.exists(
          first_key
      ) || u_flash.spare_of_grown[first_key] != u_flash.fault_log[1].block)
    fail("the second fail did not land on the spare of the first");
  start = cycle;
  k = jw_ckpts.size() - 1;
  while (jw_ckpts[$].root_acked == NEVER && cycle - start < 2000000) @(posedge clk);
  while (jw_ckpts.size() - 1 == k && cycle - start < 2000000) @(posedge clk);
  while (jw_ckpts[$].root_acked == NEVER && cycle - start < 2000000) @(posedge clk);
  flush_and_wait();
  cut_and_recover(1, recovered);
endtask

// DR-22. Many writes of LPN X raise its version, a cut and rebuild follow, X is written once more
// with no checkpoint in between, and a second cut follows. X must read the write between the cuts.
task automatic test_power_cut_dr22_twice();
  longint unsigned lpn;
  bit recovered;
  power_cut_settings();
  ckpt_closes_setting  = 16'hFFFF;
  journal_high_setting = 32'hF_FFFF;
  start_up();
  fill_sequential(0, DATA_SLOTS * 2, 16);
  lpn = 300;
  for (int i = 0; i < 300; i++) begin
    while (u_front.in_flight_count() >= 16) @(posedge clk);
    write(lpn, 1);
    write(1000 + (i * 7) % 400, 4);
  end
  settle();
  flush_and_wait();
  cut_and_recover(1, recovered);
  if (!recovered) return;
  write(lpn, 1);
  write(2000, 8);
  wait_quiet_commands();
  flush_and_wait();
  cut_and_recover(1, recovered);
  check_event("power_cuts", cuts_done, 2);
endtask

// CUT DURING A REBUILD
// A cut under traffic and one full rebuild give the first map. After a flush and a quiet cut, the
// next rebuild is cut part way through and a further one runs to its end. Its map must equal the
// first one slot for slot, and both must match the model.
task automatic test_power_cut_during_rebuild();
  longint unsigned span;
  longint unsigned cut;
  longint unsigned moved;
  longint unsigned first_keys[longint unsigned];
  longint unsigned offset;
  int unsigned differ;
  bit interrupted;
  bit recovered;
  power_cut_settings();
  ckpt_closes_setting = 4;
  start_up();
  span = DATA_SLOTS * 8;
  fill_sequential(0, span, 16);
  traffic_stop = 0;
  fork
    random_traffic(1000000, 0, span, 8, 48, 20, 60, 15);
  join_none
  repeat (20000 + $urandom % 100000) @(posedge clk);

  // FIRST MAP
  // GC is left idle after the rebuilds, since a relocation between the two read-backs would move
  // slots and leave nothing to compare
  gc_settings(FREE_LOW_GC, CRITICAL_MIN);
  cut_and_recover(1, recovered);
  if (!recovered || error_count + checker_errors() > 0) return;
  flush_and_wait();
  settle();
  first_keys = u_front.key_of_lpn;
  moved = u_flash.slots_moved;

  // CUT REBUILD, THEN A FULL ONE
  power_cut(cut);
  cut_during_rebuild(60, interrupted, offset);
  if (!interrupted) begin
    fail("the rebuild finished before its cut, so the case is not covered");
    return;
  end
  rebuild();
  if (!rebuild_ok) return;
  settle();
  audit(1);
  if (u_flash.slots_moved != moved) fail("GC moved slots between the two maps");

  // SAME MAP
  differ = 0;
  foreach (first_keys[lpn]) begin
    if (u_front.key_of_lpn.exists(lpn) && u_front.key_of_lpn[lpn] == first_keys[lpn]) continue;
    if (differ++ < 5) $display("LPN %0d reads another slot after the cut rebuild", lpn);
  end
  foreach (u_front.key_of_lpn[lpn]) begin
    if (first_keys.exists(lpn)) continue;
    if (differ++ < 5) $display("LPN %0d reads flash only after the cut rebuild", lpn);
  end
  $display("COVER cut %0d cycles into a rebuild, the full one took %0d, %0d LPNs in flash", offset,
           last_rebuild_cycles, first_keys.num());
  if (differ > 0) fail($sformatf("%0d LPNs read other slots than after the first rebuild", differ));
endtask
