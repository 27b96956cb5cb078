// JOURNAL AND CHECKPOINT CHECKS
// The journal monitor of tb_top_journal_pkg sees every record as the DRAM model applies it. The
// checks below join it with the front end, the flash model and the registers.
localparam logic [31:0] IRQ_JOURNAL_FULL = 32'h40;
localparam logic [31:0] ENTRY_UNMAPPED = 32'h7FFF_FFFF;
localparam logic [31:0] ENTRY_UNC = 32'h7FFF_FFFE;

task automatic journal_start();
  journal_watch = 1;
  keep_history = 1;
endtask

// FLUSHES
// Each flush is checked as its command done arrives: a root acknowledged before the completion
// was offered, whose start record was written after the flush was accepted, and a directory whose
// flash copies hold every update that completed before the flush was accepted.
int unsigned flushes_checked;
int unsigned flush_failures;  // only the first few are printed
longint unsigned flush_window_erases;
longint unsigned flush_latency_max;
longint unsigned writeback_entries_checked;

always @(posedge clk) begin
  if (journal_watch && rst_n) begin
    while (flushes_checked < u_front.flush_log.size()) begin
      check_flush(flushes_checked);
      flushes_checked++;
    end
  end
end

function automatic void check_flush(int unsigned index);
  longint unsigned accepted;
  longint unsigned offered;
  int found;
  accepted = u_front.flush_log[index].accepted;
  offered  = u_front.flush_log[index].offered;
  found = -1;
  foreach (jw_ckpts[k]) begin
    if (jw_ckpts[k].start_written > accepted && jw_ckpts[k].root_acked < offered) begin
      found = k;
      break;
    end
  end
  if (found < 0 && flush_failures++ >= 5) begin
    error_count++;
  end else if (found < 0) begin
    fail($sformatf(
         "flush accepted at cycle %0d was offered complete at cycle %0d with no checkpoint root acknowledged whose start was written after it (%0d checkpoints in the journal)",
         accepted, offered, jw_ckpts.size()));
  end
  if (offered - accepted > flush_latency_max) flush_latency_max = offered - accepted;
  foreach (u_flash.erase_arrivals[i]) begin
    if (u_flash.erase_arrivals[i] >= accepted && u_flash.erase_arrivals[i] <= offered) begin
      flush_window_erases++;
    end
  end
  check_writeback(accepted, offered);
endfunction

// Entry of LPN lpn in the flash copy that the directory names, unmapped when there is none
function automatic bit copy_entry(longint unsigned lpn, output logic [31:0] entry);
  logic [31:0] directory;
  longint unsigned key;
  int unsigned index;
  line_t line;
  directory = dram_word(DIR_BASE + (lpn >> 12) * 4);
  if (directory == ENTRY_UNMAPPED) begin
    entry = ENTRY_UNMAPPED;
    return 1;
  end
  index = lpn % 4096;
  key = u_flash.ppa_key(directory[30:0]) + index / 1024;
  if (!u_flash.slot_image.exists(key) || u_flash.slot_image[key].size() != 128) return 0;
  line  = u_flash.slot_image[key][(index%1024)/8];
  entry = line[(index%8)*32+:32];
  return 1;
endfunction

function automatic bit entry_holds(logic [31:0] entry, longint unsigned value);
  if (value == VALUE_ZERO) return entry == ENTRY_UNMAPPED;
  if (value == VALUE_UNC) return entry == ENTRY_UNC;
  if (entry[31]) begin
    return wb_slot_of_data.exists(value) &&
        longint'(entry[30:0]) % wb_slots_setting == wb_slot_of_data[value];
  end
  if (entry == ENTRY_UNMAPPED || entry == ENTRY_UNC) return 0;
  if (!u_flash.data_history.exists(u_flash.ppa_key(entry[30:0]))) return 0;
  foreach (u_flash.data_history[u_flash.ppa_key(entry[30:0])][i]) begin
    if (u_flash.data_history[u_flash.ppa_key(entry[30:0])][i] == value) return 1;
  end
  return 0;
endfunction

// Every map page dirty at the start of the flush's checkpoint is written back, so the copy the
// directory names holds, for each LPN, the newest update that completed before the flush was
// accepted or one that is not older
function automatic void check_writeback(longint unsigned accepted, longint unsigned offered);
  op_t ops[$];
  int newest;
  logic [31:0] entry;
  bit ok;
  foreach (lpn_ops[lpn]) begin
    ops = lpn_ops[lpn];
    newest = -1;
    foreach (ops[i]) begin
      if (ops[i].accepted == 0 || ops[i].done == NEVER || ops[i].done >= accepted) continue;
      if (newest < 0 || ops[i].accepted > ops[newest].accepted) newest = i;
    end
    if (newest < 0) continue;
    writeback_entries_checked++;
    if (!copy_entry(lpn, entry)) begin
      if (flush_failures++ >= 5) error_count++;
      else begin
        fail($sformatf("flush offered at %0d: the directory of map page %0d names %08h, which holds no map image",
                       offered, lpn >> 12, dram_word(DIR_BASE + (lpn >> 12) * 4)));
      end
      continue;
    end
    ok = 0;
    foreach (ops[i]) begin
      if (ops[i].done != NEVER && ops[i].done < ops[newest].accepted) continue;
      if (entry_holds(entry, ops[i].value)) ok = 1;
    end
    if (!ok && flush_failures++ >= 5) begin
      error_count++;
    end else if (!ok) begin
      fail($sformatf(
           "flush accepted at %0d, offered at %0d: the flash copy of map page %0d (directory %08h) holds %08h for LPN %0d, older than the update completed at %0d",
           accepted, offered, lpn >> 12, dram_word(DIR_BASE + (lpn >> 12) * 4), entry, lpn,
           ops[newest].done));
    end
  end
endfunction

// QUIET JOURNAL AND REGISTERS
// Waits until no record has been written for a while, every record is acknowledged and no
// checkpoint runs
task automatic journal_quiet();
  longint unsigned start;
  longint unsigned size;
  int unsigned stable;
  start = cycle;
  size = jw_log.size();
  stable = 0;
  while (stable < 3000) begin
    @(posedge clk);
    if (jw_log.size() != size || jw_running || (size > 0 && jw_log[size-1].acked == NEVER)) begin
      stable = 0;
      size   = jw_log.size();
    end else begin
      stable++;
    end
    if (cycle - start > 400000) begin
      fail("journal: records still written or a checkpoint still running 400,000 cycles after the traffic");
      return;
    end
  end
endtask

task automatic check_journal_registers();
  logic [31:0] fill;
  logic [31:0] checkpoints;
  logic [31:0] records;
  apb_read(REG_JOURNAL_FILL, fill);
  apb_read(REG_STAT_CHECKPOINTS, checkpoints);
  apb_read(REG_STAT_JOURNAL_RECORDS, records);
  $display("JOURNAL registers: fill %0d checkpoints %0d records %0d, monitor: fill %0d checkpoints %0d records %0d",
           fill, checkpoints, records, jw_fill(), jw_acked_checkpoints, jw_acked_records);
  if (fill != 32'(jw_fill())) begin
    fail($sformatf("JOURNAL_FILL reads %0d, the journal holds %0d records from the tail", fill,
                   jw_fill()));
  end
  if (checkpoints != 32'(jw_acked_checkpoints)) begin
    fail($sformatf("STAT_CHECKPOINTS reads %0d, %0d roots were acknowledged", checkpoints,
                   jw_acked_checkpoints));
  end
  if (records != 32'(jw_acked_records)) begin
    fail($sformatf("STAT_JOURNAL_RECORDS reads %0d, %0d records were acknowledged", records,
                   jw_acked_records));
  end
endtask

// Reads JOURNAL_FILL during traffic. The register counts records accepted and not yet written,
// so it may lead the monitor by those still waiting for the DRAM port.
bit fill_watch;
int unsigned fill_polls;

task automatic watch_fill();
  logic [31:0] fill;
  longint unsigned fill_before;
  longint unsigned fill_after;
  while (fill_watch) begin
    repeat (2000) @(posedge clk);
    fill_before = jw_fill();
    apb_read(REG_JOURNAL_FILL, fill);
    fill_after = jw_fill();
    fill_polls++;
    if (longint'(fill) + 4 < (fill_before < fill_after ? fill_before : fill_after) ||
        longint'(fill) > (fill_before > fill_after ? fill_before : fill_after) + 64) begin
      fail($sformatf("JOURNAL_FILL reads %0d while the journal holds %0d to %0d records from the tail",
                     fill, fill_before, fill_after));
    end
    if (fill > jw_slots) fail($sformatf("JOURNAL_FILL reads %0d of %0d slots", fill, jw_slots));
  end
endtask

// SUPERBLOCKS IN THE ROOT (R2-3)
// A superblock whose first program since its erase reached the flash port before part 0 of a
// root, and which had not received the program of its last die page before the start record was
// written, was open at the start or opened since. The root must list it, unless its open record
// follows the root in the journal, where a rebuild finds it anyway.
int unsigned opened_during_checkpoint;
int unsigned filled_during_checkpoint;

function automatic void check_root_opens(input bit report);
  longint unsigned started;
  longint unsigned rooted;
  bit exempt;
  int unsigned shown;
  opened_during_checkpoint = 0;
  filled_during_checkpoint = 0;
  shown = 0;
  foreach (jw_ckpts[k]) begin
    if (jw_ckpts[k].root_done == NEVER) continue;
    started = jw_ckpts[k].start_written;
    rooted  = jw_ckpts[k].root_written;
    foreach (u_flash.sb_episodes[sb]) begin
      foreach (u_flash.sb_episodes[sb][e]) begin
        if (u_flash.sb_episodes[sb][e].first >= rooted) continue;
        if (u_flash.sb_episodes[sb][e].full < started) continue;
        if (u_flash.sb_episodes[sb][e].first >= started) begin
          opened_during_checkpoint++;
          if (u_flash.sb_episodes[sb][e].full < rooted) filled_during_checkpoint++;
        end
        if (!report || jw_listed(jw_ckpts[k].listed, sb)) continue;
        exempt = 0;
        if (jw_open_records.exists(sb)) begin
          foreach (jw_open_records[sb][i]) begin
            if (jw_open_records[sb][i].number > jw_ckpts[k].root_first &&
                jw_open_records[sb][i].written < u_flash.sb_episodes[sb][e].erased) begin
              exempt = 1;
            end
          end
        end
        if (!exempt && shown++ >= 8) begin
          error_count++;
        end else if (!exempt) begin
          fail($sformatf(
               "root of checkpoint %0d (start written at %0d, root at %0d) leaves out superblock %0d, first programmed at %0d and %0s",
               k, started, rooted, sb, u_flash.sb_episodes[sb][e].first,
               u_flash.sb_episodes[sb][e].full == NEVER ? "not full" :
                   $sformatf("full at %0d", u_flash.sb_episodes[sb][e].full)));
        end
      end
    end
  end
endfunction

// TRIM RECORDS
// Sorted by the cycle its command done was offered, the n-th trim page of an LPN needs n trim
// records of the LPN acknowledged before that cycle. Once the traffic is over, each trim page has
// exactly one record, and no two trims, nor a trim and a data slot, share a version.
function automatic void check_trim_records();
  longint unsigned acks[longint unsigned][$];
  longint unsigned offered[longint unsigned][$];
  bit version_seen[longint unsigned];
  longint unsigned lpn;
  longint unsigned version;
  int unsigned covered;
  int unsigned shown;
  longint unsigned checked;
  shown   = 0;
  checked = 0;
  foreach (jw_log[i]) begin
    if (jw_log[i].kind != JR_TRIM) continue;
    lpn = jw_log[i].payload[78:48];
    version = jw_log[i].payload[47:0];
    acks[lpn].push_back(jw_log[i].acked);
    if ((version_seen.exists(version) || data_of_version.exists(version)) && shown++ >= 5) begin
      error_count++;
    end else if (version_seen.exists(version) || data_of_version.exists(version)) begin
      fail($sformatf("journal: trim record %0d of LPN %0d repeats version %0d", i, lpn, version));
    end
    version_seen[version] = 1;
  end
  foreach (u_front.trim_log[i]) offered[u_front.trim_log[i].lpn].push_back(u_front.trim_log[i].offered);
  foreach (offered[l]) begin
    offered[l].sort();
    foreach (offered[l][n]) begin
      covered = 0;
      if (acks.exists(l)) foreach (acks[l][r]) if (acks[l][r] < offered[l][n]) covered++;
      checked++;
      if (covered < n + 1) begin
        if (shown++ >= 5) error_count++;
        else begin
          fail($sformatf("journal: trim %0d of LPN %0d, offered complete at cycle %0d, has %0d acknowledged trim records before it",
                         n + 1, l, offered[l][n], covered));
        end
        break;
      end
    end
  end
  foreach (acks[l]) begin
    if ((!offered.exists(l) || acks[l].size() != offered[l].size()) && shown++ >= 5) begin
      error_count++;
    end else if (!offered.exists(l) || acks[l].size() != offered[l].size()) begin
      fail($sformatf("journal: %0d trim records of LPN %0d for %0d completed trim pages",
                     acks[l].size(), l, offered.exists(l) ? offered[l].size() : 0));
    end
  end
  $display("COVER trim records checked against %0d completed trim pages", checked);
endfunction

// END OF TEST
// Run once the traffic is over and the journal is quiet
task automatic check_journal_end();
  int unsigned running;
  int unsigned parts_max;
  longint unsigned dir_deltas;
  longint unsigned blk_deltas;
  journal_quiet();
  check_journal_registers();
  if (jw_high_armed != NEVER) begin
    fail($sformatf("journal: the fill reached JOURNAL_HIGH at record %0d and no checkpoint started",
                   jw_high_armed));
  end
  if (jw_closes_armed != NEVER) begin
    fail($sformatf("journal: close %0d at record %0d started no checkpoint", jw_closes,
                   jw_closes_armed));
  end
  running = 0;
  parts_max = 0;
  dir_deltas = 0;
  blk_deltas = 0;
  foreach (jw_ckpts[k]) begin
    if (jw_ckpts[k].root_acked == NEVER) running++;
    if (jw_ckpts[k].parts > parts_max) parts_max = jw_ckpts[k].parts;
    dir_deltas += jw_ckpts[k].dir_deltas;
    blk_deltas += jw_ckpts[k].blk_deltas;
  end
  if (running != 0) fail($sformatf("journal: %0d checkpoints never had their root acknowledged", running));
  jw_final_delta_check();
  check_root_opens(1);
  check_trim_records();
  $display("COVER journal %0d records (%0d slots, wrapped %0d times), %0d checkpoints, starts by flush %0d, high watermark %0d, closes %0d",
           jw_log.size(), jw_slots, jw_log.size() / jw_slots, jw_ckpts.size(),
           jw_starts_by_cause[0], jw_starts_by_cause[1], jw_starts_by_cause[2]);
  $display("COVER journal %0d directory and %0d block-table deltas, %0d entry checks, at most %0d root parts, %0d records past the trim reserve",
           dir_deltas, blk_deltas, jw_delta_checks, parts_max, jw_reserve_records);
  $display("COVER flushes %0d checked, longest %0d cycles, %0d update entries read from flash copies, %0d erases during flushes",
           flushes_checked, flush_latency_max, writeback_entries_checked, flush_window_erases);
  $display("COVER root superblocks: %0d opened during a checkpoint, %0d of them full before its root",
           opened_during_checkpoint, filled_during_checkpoint);
endtask

// TESTS
// R2-2: flushes at a high rate with GC idle, so any erase would come from a checkpoint
task automatic test_checkpoint_flush_storm();
  longint unsigned span;
  logic [31:0] count;
  gc_settings(FREE_LOW_GC, CRITICAL_MIN);
  ckpt_closes_setting = 0;
  flash_fast = 1;
  journal_start();
  start_up();
  span = DATA_SLOTS * 12;
  fill_sequential(0, span, 16);
  random_traffic(2500, 0, span, 8, 48, 20, 55, 15);
  flush();
  settle();
  check_journal_end();
  apb_read(REG_FREE_COUNT, count);
  $display("COVER flush storm: %0d flushes, %0d erases, FREE_COUNT %0d", u_front.flushes_done,
           u_flash.erases, count);
  if (count <= free_low_setting) begin
    fail($sformatf("FREE_COUNT fell to %0d, so GC may have erased and the test proves nothing",
                   count));
  end
  if (u_flash.erases != 0 || flush_window_erases != 0) begin
    fail($sformatf("%0d die erases with GC idle, %0d of them while a flush was pending",
                   u_flash.erases, flush_window_erases));
  end
  if (flushes_checked < 100) fail($sformatf("only %0d flushes completed", flushes_checked));
  audit(0);
endtask

// R2-3: slow programs and a checkpoint on every close, so that superblocks open, and some fill,
// while a checkpoint runs
task automatic test_checkpoint_root_open_superblocks();
  longint unsigned span;
  gc_settings(RAISED_LOW, CRITICAL_MIN);
  ckpt_closes_setting = 1;
  die_cap_setting = 8;
  flash_fast = 1;
  u_flash.program_extra = 3000;
  journal_start();
  start_up();
  span = DATA_SLOTS * 10;
  fill_sequential(0, span, 16);
  for (int unsigned batch = 0; batch < 24; batch++) begin
    fork
      churn(300, span, 48);
      for (int unsigned i = 0; i < 6; i++) begin
        while (u_front.in_flight_count() >= 48) @(posedge clk);
        write(span + ($urandom % (span - 32)), 32, 1);
      end
    join
    flush();
    check_root_opens(0);
    $display("PROGRESS batch %0d, %0d checkpoints, %0d superblocks opened during one", batch,
             jw_ckpts.size(), opened_during_checkpoint);
    if (batch >= 3 && opened_during_checkpoint >= 3) break;
  end
  settle();
  check_journal_end();
  if (opened_during_checkpoint < 3) begin
    fail($sformatf("only %0d superblocks opened while a checkpoint ran", opened_during_checkpoint));
  end
  audit(0);
endtask

// DR-15: trims fill a small journal while writes keep GC and the streams busy
bit trim_storm_watch;
longint unsigned hold_cycles;
longint unsigned hold_since;
longint unsigned hold_gc_slots;
longint unsigned hold_host_slots;
longint unsigned hold_sb_records;
longint unsigned hold_erases;
longint unsigned hold_starts;
longint unsigned last_moved;
longint unsigned last_host;
longint unsigned last_erases;
longint unsigned last_records;
longint unsigned last_starts;

always @(posedge clk) begin
  if (trim_storm_watch) begin
    if (jw_fill() >= jw_slots - JW_RESERVE && trim_pages_open > 0) begin
      hold_cycles++;
      hold_gc_slots += u_flash.slots_moved - last_moved;
      hold_host_slots += u_flash.slots_host - last_host;
      hold_erases += u_flash.erases - last_erases;
      for (longint unsigned i = last_records; i < jw_log.size(); i++) begin
        if (jw_log[i].kind inside {JR_SB_OPEN, JR_SB_CLOSE, JR_SB_ERASE}) hold_sb_records++;
      end
      hold_starts += jw_ckpts.size() - last_starts;
      if (jw_running) begin
        hold_since = NEVER;
      end else if (hold_since == NEVER) begin
        hold_since = cycle;
      end else if (cycle - hold_since > 5000) begin
        fail($sformatf("trims wait at the reserve (fill %0d of %0d) and no checkpoint has started for 5,000 cycles",
                       jw_fill(), jw_slots));
        hold_since = NEVER;
      end
    end else begin
      hold_since = NEVER;
    end
    last_moved = u_flash.slots_moved;
    last_host = u_flash.slots_host;
    last_erases = u_flash.erases;
    last_records = jw_log.size();
    last_starts = jw_ckpts.size();
  end
end

task automatic test_journal_trim_storm();
  longint unsigned span;
  logic [31:0] irq_status;
  gc_settings(RAISED_LOW, CRITICAL_MIN);
  journal_size_setting = 2048;
  journal_high_setting = 120;
  ckpt_closes_setting = 0;
  flash_fast = 1;
  journal_start();
  start_up();
  span = DATA_SLOTS * 12;
  fill_sequential(0, span, 16);
  hold_since = NEVER;
  trim_storm_watch = 1;
  fork
    // Sequential writes keep the old copies, and so the block-table changes, in few superblocks
    for (longint unsigned i = 0; i < 2400; i++) begin
      while (u_front.in_flight_count() >= 40) @(posedge clk);
      write((i * 4) % (span - 4), 4);
    end
    // Trims of LPNs that hold nothing, so each gives a record and no block-table change
    for (int unsigned i = 0; i < 2000; i++) begin
      while (u_front.in_flight_count() >= 40) @(posedge clk);
      trim(span + $urandom % 8000, 1 + $urandom % 8);
    end
  join
  settle();
  trim_storm_watch = 0;
  check_journal_end();
  apb_read(REG_IRQ_STATUS, irq_status);
  $display("COVER trim storm: trims waited %0d cycles, meanwhile %0d GC slots, %0d die erases, %0d host slots, %0d superblock records, %0d checkpoint starts",
           hold_cycles, hold_gc_slots, hold_erases, hold_host_slots, hold_sb_records, hold_starts);
  if (irq_status & IRQ_JOURNAL_FULL) fail("a superblock or checkpoint record waited on a full journal");
  if (hold_cycles == 0) fail("no trim ever waited at the journal reserve");
  if (hold_starts == 0) fail("no checkpoint started while trims waited at the reserve");
  if (hold_sb_records == 0) fail("no superblock record was written while trims waited at the reserve");
  if (hold_gc_slots + hold_erases == 0) fail("GC neither relocated nor erased while trims waited");
  audit(0);
endtask

// JOURNAL_HIGH and CKPT_CLOSES triggers, the fill register during traffic and at quiet points,
// and a journal that wraps
task automatic test_journal_watermark_closes();
  longint unsigned span;
  gc_settings(RAISED_LOW, CRITICAL_MIN);
  journal_size_setting = 8192;
  journal_high_setting = 256;
  ckpt_closes_setting = 3;
  flash_fast = 1;
  journal_start();
  start_up();
  span = DATA_SLOTS * 12;
  fill_sequential(0, span, 16);
  fill_watch = 1;
  fork
    watch_fill();
  join_none
  for (int unsigned round = 0; round < 3; round++) begin
    // Trims raise the fill to the watermark, then writes alone close superblocks
    random_traffic(500, 0, span, 8, 48, 20, 10, 70);
    random_traffic(400, 0, span, 8, 48, 10, 90, 0);
    settle();
    journal_quiet();
    check_journal_registers();
  end
  fill_watch = 0;
  check_journal_end();
  $display("COVER %0d polls of JOURNAL_FILL during traffic", fill_polls);
  if (jw_starts_by_cause[1] == 0) fail("no checkpoint started at the high watermark");
  if (jw_starts_by_cause[2] == 0) fail("no checkpoint started after CKPT_CLOSES closes");
  if (jw_log.size() < 2 * jw_slots) fail("the journal did not wrap twice");
  audit(0);
endtask

// Directory and block-table deltas under write-backs, evictions, map relocation and GC
task automatic test_checkpoint_deltas();
  longint unsigned stride;
  gc_settings(RAISED_LOW, RAISED_CRITICAL);
  cache_limit_setting = 32'h0002;
  dirty_ways_setting = 0;
  ckpt_closes_setting = 2;
  flash_fast = 1;
  journal_start();
  start_up();
  stride = LOGICAL_PAGES / (DATA_SLOTS * 12);
  overwrite(DATA_SLOTS * 12, DATA_SLOTS * 12, 1, 0, 0, 0, 64, stride);
  for (int unsigned batch = 0; batch < 8; batch++) begin
    overwrite(500, DATA_SLOTS * 12, 1, 20, 0, 0, 64, stride);
    trim(($urandom % (DATA_SLOTS * 12)) * stride, 1);
    flush();
  end
  settle();
  check_journal_end();
  if (jw_ckpts.size() < 10) fail($sformatf("only %0d checkpoints ran", jw_ckpts.size()));
  if (jw_delta_checks == 0) fail("no entry was checked against the deltas");
  audit(0);
endtask
