// JOURNAL AND CHECKPOINT CHECKS
// The journal monitor of tb_top_journal_pkg sees every record and every entry change as the DRAM
// model applies them. The checks below join it with the front end, the flash model and the
// registers.
localparam logic [31:0] IRQ_JOURNAL_FULL = 32'h40;
localparam logic [31:0] ENTRY_UNMAPPED = 32'h7FFF_FFFF;
localparam logic [31:0] ENTRY_UNC = 32'h7FFF_FFFE;

// Settings are taken here, so a test sets CACHE_LIMIT before it calls this
task automatic journal_start();
  journal_watch = 1;
  keep_history = 1;
  jw_cache_limit = cache_limit_setting >= 0 ? 32'(cache_limit_setting) : JW_RESET_CACHE_LIMIT;
  jw_cache_slots = CACHE_SLOTS;
  jw_dies = DIES;
  jw_planes = PLANES;
endtask

// DIRECTORY CHANGES (write-ahead rule)
// A directory entry may change in DRAM only after a JR_DIR_DELTA with the new entry, or a
// JR_MAP_LOST for the marker, has been acknowledged. A relocation swap of GC is exempt, and is
// told by the tokens: the copy it names carries the map page and the stamp of the copy before.
longint unsigned dir_by_record;
longint unsigned dir_by_relocation;
longint unsigned dir_by_lost;
longint unsigned dir_by_rebuild;
int unsigned dir_failures;

// A write-back of a rebuild is exempt too, so the cycles of the latest rebuild are kept
longint unsigned rebuild_busy_first = NEVER;
longint unsigned rebuild_busy_last = NEVER;

always @(posedge clk) begin
  if (rst_n && u_dut.rebuild_busy) begin
    if (rebuild_busy_last == NEVER || rebuild_busy_last + 1 != cycle) rebuild_busy_first = cycle;
    rebuild_busy_last = cycle;
  end
end

always @(posedge clk) begin
  if (journal_watch) begin
    while (jw_dir_changes.size() > 0) judge_dir_change(jw_dir_changes.pop_front());
  end
end

function automatic bit map_token_at(logic [31:0] entry, longint unsigned map_page,
                                    output logic [47:0] stamp);
  longint unsigned key;
  stamp = '0;
  if (entry[31] || entry == ENTRY_UNMAPPED || entry == ENTRY_UNC) return 0;
  key = u_flash.ppa_key(entry[30:0]);
  if (!u_flash.slot_token.exists(key)) return 0;
  if (u_flash.slot_token[key].kind != TOKEN_MAP || u_flash.slot_token[key].id != map_page) return 0;
  stamp = u_flash.slot_token[key].version;
  return 1;
endfunction

int unsigned lost_records_used[longint unsigned];  // map page -> lost records taken

function automatic void judge_dir_change(jw_dir_change_t change);
  longint unsigned page;
  logic [47:0] stamp_before;
  logic [47:0] stamp_after;
  page = change.map_page;
  if (change.new_entry == ENTRY_UNC) begin
    // A lost record carries the version, not the entry, so each one explains one marker write
    if (jw_lost_records.exists(page)) begin
      if (!lost_records_used.exists(page) || lost_records_used[page] > jw_lost_records[page].size())
        lost_records_used[page] = 0;
      for (int i = lost_records_used[page]; i < jw_lost_records[page].size(); i++) begin
        if (jw_acked_by(jw_lost_records[page][i], change.cycle)) begin
          lost_records_used[page] = i + 1;
          dir_by_lost++;
          return;
        end
      end
    end
  end else if (jw_dir_records.exists(page)) begin
    foreach (jw_dir_records[page][i]) begin
      if (jw_acked_by(jw_dir_records[page][i], change.cycle) &&
          jw_log[jw_dir_records[page][i]].payload[30:0] == change.new_entry[30:0]) begin
        dir_by_record++;
        return;
      end
    end
  end
  if (change.new_entry != ENTRY_UNC && rebuild_busy_first != NEVER &&
      change.cycle >= rebuild_busy_first && change.cycle <= rebuild_busy_last + 1) begin
    dir_by_rebuild++;
    return;
  end

  // A map fill of a rebuild that reads uncorrectable swaps in the marker without a record
  if (change.new_entry == ENTRY_UNC && rebuild_busy_first != NEVER &&
      change.cycle >= rebuild_busy_first && change.cycle <= rebuild_busy_last + 1 &&
      u_flash.unc_map_copy.exists(64'(change.old_entry[30:0]))) begin
    dir_by_rebuild++;
    return;
  end
  if (change.new_entry != ENTRY_UNC && map_token_at(change.old_entry, page, stamp_before) &&
      map_token_at(change.new_entry, page, stamp_after) && stamp_before == stamp_after) begin
    dir_by_relocation++;
    return;
  end
  if (dir_failures++ >= 10) begin
    error_count++;
    return;
  end
  fail($sformatf(
       "journal: directory entry of map page %0d changed from %08h to %08h at cycle %0d with no acknowledged %0s record for it, and it is no relocation",
       page, change.old_entry, change.new_entry, change.cycle,
       change.new_entry == ENTRY_UNC ? "JR_MAP_LOST" : "JR_DIR_DELTA"));
endfunction

// FLUSHES
// A flush may complete only once every record written before it was accepted has been
// acknowledged. It programs no map page and erases nothing, which the storm test counts.
int unsigned flushes_checked;
int unsigned flush_failures;
longint unsigned flush_window_erases;
longint unsigned flush_latency_max;
longint unsigned flush_records_checked;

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
  accepted = u_front.flush_log[index].accepted;
  offered  = u_front.flush_log[index].offered;
  for (int i = int'(jw_log.size()) - 1; i >= 0; i--) begin
    if (jw_log[i].written >= accepted) continue;
    flush_records_checked++;
    if (jw_log[i].acked == NEVER || jw_log[i].acked > offered) begin
      if (flush_failures++ < 5) begin
        fail($sformatf(
             "journal: flush accepted at cycle %0d was offered complete at cycle %0d before record %0d (%0s, written at %0d) was acknowledged",
             accepted, offered, i, jw_kind_name(jw_log[i].kind), jw_log[i].written));
      end else begin
        error_count++;
      end
    end
    break;
  end
  if (offered - accepted > flush_latency_max) flush_latency_max = offered - accepted;
  foreach (u_flash.erase_arrivals[i]) begin
    if (u_flash.erase_arrivals[i] >= accepted && u_flash.erase_arrivals[i] <= offered) begin
      flush_window_erases++;
    end
  end
endfunction

// OPEN RECORDS
// Each superblock's open record is acknowledged before its first program after an erase reaches
// the flash port.
longint unsigned opens_checked;

function automatic void check_open_before_program();
  longint unsigned after;
  bit found;
  int unsigned shown;
  shown = 0;
  foreach (u_flash.sb_episodes[sb]) begin
    foreach (u_flash.sb_episodes[sb][e]) begin
      after = e > 0 ? u_flash.sb_episodes[sb][e-1].erased : 0;
      found = 0;
      if (jw_open_records.exists(sb)) begin
        foreach (jw_open_records[sb][i]) begin
          if (jw_open_records[sb][i].written >= after &&
              jw_acked_by(jw_open_records[sb][i].number, u_flash.sb_episodes[sb][e].first)) begin
            found = 1;
          end
        end
      end
      opens_checked++;
      if (!found && shown++ < 5) begin
        fail($sformatf(
             "journal: superblock %0d was programmed at cycle %0d with no open record acknowledged since its erase",
             sb, u_flash.sb_episodes[sb][e].first));
      end else if (!found) begin
        error_count++;
      end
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

// The statistics keep their values over a format without a reset, so a test that formats again
// notes them at the end of that format and the monitor counts from there
longint unsigned stat_checkpoints_base;
longint unsigned stat_records_base;

task automatic check_journal_registers();
  logic [31:0] fill;
  logic [31:0] checkpoints;
  logic [31:0] records;
  apb_read(REG_JOURNAL_FILL, fill);
  apb_read(REG_STAT_CHECKPOINTS, checkpoints);
  apb_read(REG_STAT_JOURNAL_RECORDS, records);
  checkpoints -= 32'(stat_checkpoints_base);
  records -= 32'(stat_records_base);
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

// Reads JOURNAL_FILL during traffic. The register counts accepted records, which lead those
// written by at most 34. The APB master returns one read value to whichever task waits, so the
// watch must have ended before another task reads a register.
bit fill_watch;
bit fill_watch_running;
int unsigned fill_polls;

task automatic stop_fill_watch();
  fill_watch = 0;
  while (fill_watch_running) @(posedge clk);
endtask

task automatic watch_fill();
  logic [31:0] fill;
  longint unsigned fill_before;
  longint unsigned fill_after;
  fill_watch_running = 1;
  while (fill_watch) begin
    repeat (2000) @(posedge clk);
    fill_before = jw_fill();
    apb_read(REG_JOURNAL_FILL, fill);
    fill_after = jw_fill();
    fill_polls++;
    if (longint'(fill) + 4 < (fill_before < fill_after ? fill_before : fill_after) ||
        longint'(fill) > (fill_before > fill_after ? fill_before : fill_after) + 34) begin
      fail($sformatf("JOURNAL_FILL reads %0d while the journal holds %0d to %0d records from the tail",
                     fill, fill_before, fill_after));
    end
    if (fill > jw_slots) fail($sformatf("JOURNAL_FILL reads %0d of %0d slots", fill, jw_slots));
  end
  fill_watch_running = 0;
endtask

// SUPERBLOCKS IN THE ROOT (R2-3)
// A superblock whose first program since its erase reached the flash port before part 0 of a
// root, and which had neither received the program of its last die page nor been closed before
// the start record was written, was open at the start or opened since. The root must list it,
// unless its open record follows the root in the journal, where a rebuild finds it anyway.
// A die left without a spare gets no program in its later units, so such a superblock is never
// full at the flash port and only its close record ends it. That close must follow its last
// program.
int unsigned opened_during_checkpoint;
int unsigned filled_during_checkpoint;
int unsigned closed_short;
int unsigned early_close_failures;

function automatic longint unsigned close_written(int unsigned sb, longint unsigned first,
                                                  longint unsigned erased);
  foreach (jw_log[n]) begin
    if (jw_log[n].kind != JW_SB_CLOSE || jw_log[n].payload[11:0] != 12'(sb)) continue;
    if (jw_log[n].written > first && jw_log[n].written < erased) return jw_log[n].written;
  end
  return NEVER;
endfunction

// An episode of a superblock that a checkpoint-flag open record started holds images, which no
// root lists
function automatic bit image_episode(int unsigned sb, longint unsigned first,
                                     longint unsigned erased);
  if (!jw_ckpt_opens.exists(sb)) return 0;
  foreach (jw_ckpt_opens[sb][i]) begin
    if (jw_ckpt_opens[sb][i] <= first && jw_ckpt_opens[sb][i] < erased) return 1;
  end
  return 0;
endfunction

function automatic void check_root_opens(input bit report);
  longint unsigned started;
  longint unsigned rooted;
  longint unsigned closed;
  longint unsigned ended[int unsigned][$];  // full at the flash port or closed, if earlier
  bit exempt;
  int unsigned shown;
  opened_during_checkpoint = 0;
  filled_during_checkpoint = 0;
  closed_short = 0;
  shown = 0;

  // END OF EACH EPISODE
  foreach (u_flash.sb_episodes[sb]) begin
    foreach (u_flash.sb_episodes[sb][e]) begin
      closed = close_written(sb, u_flash.sb_episodes[sb][e].first,
                             u_flash.sb_episodes[sb][e].erased);
      if (image_episode(sb, u_flash.sb_episodes[sb][e].first, u_flash.sb_episodes[sb][e].erased))
      begin
        closed = NEVER;
      end
      if (closed != NEVER && u_flash.sb_episodes[sb][e].full == NEVER) closed_short++;
      if (report && closed != NEVER && closed < u_flash.sb_episodes[sb][e].last) begin
        if (early_close_failures++ < 5) begin
          fail($sformatf("journal: close record of superblock %0d written at %0d, before its program at %0d",
                         sb, closed, u_flash.sb_episodes[sb][e].last));
        end else begin
          error_count++;
        end
      end
      ended[sb].push_back(closed < u_flash.sb_episodes[sb][e].full ? closed :
                          u_flash.sb_episodes[sb][e].full);
    end
  end

  foreach (jw_ckpts[k]) begin
    if (jw_ckpts[k].root_done == NEVER) continue;
    started = jw_ckpts[k].start_written;
    rooted  = jw_ckpts[k].root_written;
    foreach (u_flash.sb_episodes[sb]) begin
      foreach (u_flash.sb_episodes[sb][e]) begin
        if (u_flash.sb_episodes[sb][e].first >= rooted) continue;
        if (image_episode(sb, u_flash.sb_episodes[sb][e].first,
                          u_flash.sb_episodes[sb][e].erased)) begin
          continue;
        end
        if (ended[sb][e] < started) continue;
        if (u_flash.sb_episodes[sb][e].first >= started) begin
          opened_during_checkpoint++;
          if (ended[sb][e] < rooted) filled_during_checkpoint++;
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
               ended[sb][e] == NEVER ? "neither full nor closed" :
                   $sformatf("full or closed at %0d", ended[sb][e])));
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
    if (jw_log[i].kind != JW_TRIM) continue;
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

// IMAGES
// The image that the latest root names must start at a slot that the flash holds as image slot 0
// (token kind 3, id all ones, the checkpoint number above slot 0). Older images may lie in
// superblocks erased since.
function automatic void check_root_images();
  longint unsigned key;
  int last;
  last = -1;
  foreach (jw_ckpts[k]) if (jw_ckpts[k].root_done != NEVER) last = k;
  foreach (jw_ckpts[k]) begin
    if (k != last) continue;
    if (jw_ckpts[k].image == JW_NO_IMAGE) begin
      fail($sformatf("journal: root of checkpoint %0d names no image", k));
      continue;
    end
    key = u_flash.ppa_key(jw_ckpts[k].image);
    if (!u_flash.slot_token.exists(key) || u_flash.slot_token[key].kind != 2'd3 ||
        u_flash.slot_token[key].id != 31'h7FFF_FFFF ||
        u_flash.slot_token[key].version != jw_image_version(k, 0)) begin
      fail($sformatf("journal: root of checkpoint %0d names image %08h, which holds no image slot 0",
                     k, jw_ckpts[k].image));
    end
  end
endfunction

// END OF TEST
// Run once the traffic is over and the journal is quiet
task automatic check_journal_end();
  int unsigned running;
  int unsigned parts_max;
  longint unsigned dir_records;
  longint unsigned fill_max;
  logic [31:0] irq_status;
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
  dir_records = 0;
  fill_max = 0;
  foreach (jw_ckpts[k]) begin
    if (jw_ckpts[k].root_acked == NEVER) running++;
    if (jw_ckpts[k].parts > parts_max) parts_max = jw_ckpts[k].parts;
    if (jw_ckpts[k].fill_max > fill_max) fill_max = jw_ckpts[k].fill_max;
    dir_records += jw_ckpts[k].dir_records;
  end
  if (running != 0) fail($sformatf("journal: %0d checkpoints never had their root acknowledged", running));
  apb_read(REG_IRQ_STATUS, irq_status);
  if (irq_status & IRQ_JOURNAL_FULL) fail("journal: a record other than a trim or mark waited on a full journal");
  check_root_opens(1);
  check_open_before_program();
  check_trim_records();
  check_root_images();
  $display("COVER journal %0d records (%0d slots, reserve %0d, JOURNAL_HIGH %0d, wrapped %0d times), %0d checkpoints, starts at the reserve %0d, high watermark %0d, closes %0d",
           jw_log.size(), jw_slots, jw_reserve, jw_high, jw_log.size() / jw_slots,
           jw_ckpts.size(), jw_starts_by_cause[0], jw_starts_by_cause[1], jw_starts_by_cause[2]);
  $display("COVER write-ahead: directory changes %0d by record, %0d relocations, %0d lost; block-table changes %0d by erase, %0d by remap; %0d program runs checked for their open record",
           dir_by_record, dir_by_relocation, dir_by_lost, jw_blk_by_erase, jw_blk_by_remap,
           opens_checked);
  $display("COVER journal %0d directory records inside checkpoints, at most %0d root parts, highest fill in a checkpoint %0d, %0d records past the trim reserve, %0d start versions checked",
           dir_records, parts_max, fill_max, jw_reserve_records, jw_version_checks);
  $display("COVER flushes %0d checked, longest %0d cycles, %0d erases during flushes",
           flushes_checked, flush_latency_max, flush_window_erases);
  $display("COVER root superblocks: %0d opened during a checkpoint, %0d of them full or closed before its root, %0d closed short of full",
           opened_during_checkpoint, filled_during_checkpoint, closed_short);
endtask

// Fails when a checkpoint has run longer than the limit since its start record
bit ckpt_watchdog;
longint unsigned ckpt_watchdog_limit;
longint unsigned ckpt_longest;

always @(posedge clk) begin
  if (ckpt_watchdog && jw_running && jw_ckpts.size() > 0) begin
    if (cycle - jw_ckpts[$].start_written > ckpt_longest) begin
      ckpt_longest = cycle - jw_ckpts[$].start_written;
    end
    if (cycle - jw_ckpts[$].start_written == ckpt_watchdog_limit) begin
      fail($sformatf("journal: checkpoint %0d has not had its root acknowledged %0d cycles after its start record (fill %0d of %0d)",
                     jw_ckpts.size() - 1, ckpt_watchdog_limit, jw_fill(), jw_slots));
    end
  end
end

// TESTS
// J5: flushes at a high rate with nothing else that could start a checkpoint, write back a map
// page or erase. The map cache holds every map page of this geometry, so no eviction either.
task automatic test_checkpoint_flush_storm();
  longint unsigned span;
  logic [31:0] count;
  gc_settings(FREE_LOW_GC, CRITICAL_MIN);
  ckpt_closes_setting = 16'hFFFF;
  journal_high_setting = 32'hF_FFFF;
  flash_fast = 1;
  journal_start();
  start_up();
  span = DATA_SLOTS * 12;
  fill_sequential(0, span, 16);
  random_traffic(2500, 0, span, 8, 48, 20, 60, 5);
  flush();
  settle();
  check_journal_end();
  apb_read(REG_FREE_COUNT, count);
  $display("COVER flush storm: %0d flushes, %0d erases, %0d map slots programmed, %0d checkpoints, FREE_COUNT %0d",
           u_front.flushes_done, u_flash.erases, u_flash.slots_map, jw_ckpts.size(), count);
  if (count <= free_low_setting) begin
    fail($sformatf("FREE_COUNT fell to %0d, so GC may have erased and the test proves nothing",
                   count));
  end
  if (u_flash.erases != 0 || flush_window_erases != 0) begin
    fail($sformatf("%0d die erases with GC idle, %0d of them while a flush was pending",
                   u_flash.erases, flush_window_erases));
  end
  if (u_flash.slots_map != 0) begin
    fail($sformatf("%0d map-page slots programmed, and only flushes could have caused them",
                   u_flash.slots_map));
  end
  if (jw_ckpts.size() != 0) fail($sformatf("%0d checkpoints started with no trigger set", jw_ckpts.size()));
  if (flushes_checked < 100) fail($sformatf("only %0d flushes completed", flushes_checked));
  if (flush_records_checked == 0) fail("no flush followed a journal record");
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

// Trims that wait at the reserve must start a checkpoint soon. The counters say what else went on
// meanwhile.
bit trim_storm_watch;
longint unsigned hold_cycles;
longint unsigned hold_since;
longint unsigned hold_gc_slots;
longint unsigned hold_host_slots;
longint unsigned hold_sb_records;
longint unsigned hold_erases;
longint unsigned hold_starts;
longint unsigned hold_map_victims;
longint unsigned last_moved;
longint unsigned last_host;
longint unsigned last_erases;
longint unsigned last_records;
longint unsigned last_starts;

// Map superblocks that GC starts to read. The flash model forgets each at its erase, so only
// increases are counted.
longint unsigned map_victims_seen;
longint unsigned map_victims_new;
longint unsigned map_victims_last;

always @(posedge clk) begin
  map_victims_new = u_flash.map_victim_sb.num() > map_victims_last ?
      u_flash.map_victim_sb.num() - map_victims_last : 0;
  map_victims_seen += map_victims_new;
  map_victims_last = u_flash.map_victim_sb.num();
end

always @(posedge clk) begin
  if (trim_storm_watch) begin
    if (jw_fill() >= jw_slots - jw_reserve && trim_pages_open > 0) begin
      hold_cycles++;
      hold_gc_slots += u_flash.slots_moved - last_moved;
      hold_host_slots += u_flash.slots_host - last_host;
      hold_erases += u_flash.erases - last_erases;
      if (jw_running) hold_map_victims += map_victims_new;
      for (longint unsigned i = last_records; i < jw_log.size(); i++) begin
        if (jw_log[i].kind inside {JW_SB_OPEN, JW_SB_CLOSE, JW_SB_ERASE}) hold_sb_records++;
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

// DR-15: trims fill a small journal while writes keep GC and the streams busy
task automatic test_journal_trim_storm();
  longint unsigned span;
  gc_settings(RAISED_LOW, CRITICAL_MIN);
  cache_limit_setting = 32'h0008;
  journal_size_setting = 2048;
  journal_high_setting = 32'hF_FFFF;
  ckpt_closes_setting = 16'hFFFF;
  flash_fast = 1;
  journal_start();
  start_up();
  span = DATA_SLOTS * 12;
  fill_sequential(0, span, 16);
  hold_since = NEVER;
  trim_storm_watch = 1;
  fork
    // Sequential writes keep the old copies in few superblocks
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
  $display("COVER trim storm: trims waited %0d cycles, meanwhile %0d GC slots, %0d die erases, %0d host slots, %0d superblock records, %0d checkpoint starts",
           hold_cycles, hold_gc_slots, hold_erases, hold_host_slots, hold_sb_records, hold_starts);
  if (hold_cycles == 0) fail("no trim ever waited at the journal reserve");
  if (hold_starts == 0) fail("no checkpoint started while trims waited at the reserve");
  if (jw_starts_by_cause[0] == 0) fail("no start record names a trim at the reserve");
  if (hold_sb_records == 0) fail("no superblock record was written while trims waited at the reserve");
  if (hold_gc_slots + hold_erases == 0) fail("GC neither relocated nor erased while trims waited");
  audit(0);
endtask

// JOURNAL_HIGH and CKPT_CLOSES triggers, the fill register during traffic and at quiet points,
// and a journal that wraps. A small CACHE_LIMIT lets the journal be small.
task automatic test_journal_watermark_closes();
  longint unsigned span;
  gc_settings(RAISED_LOW, CRITICAL_MIN);
  cache_limit_setting = 32'h0002;
  journal_size_setting = 8192;
  journal_high_setting = 200;
  ckpt_closes_setting = 3;
  flash_fast = 1;
  journal_start();
  start_up();
  span = DATA_SLOTS * 12;
  fill_sequential(0, span, 16);
  for (int unsigned round = 0; round < 3; round++) begin
    // Trims raise the fill to the watermark, then writes alone close superblocks
    fill_watch = 1;
    fork
      watch_fill();
    join_none
    random_traffic(500, 0, span, 8, 48, 20, 10, 70);
    random_traffic(400, 0, span, 8, 48, 10, 90, 0);
    stop_fill_watch();
    settle();
    journal_quiet();
    check_journal_registers();
  end
  check_journal_end();
  $display("COVER %0d polls of JOURNAL_FILL during traffic", fill_polls);
  if (jw_starts_by_cause[1] == 0) fail("no checkpoint started at the high watermark");
  if (jw_starts_by_cause[2] == 0) fail("no checkpoint started after CKPT_CLOSES closes");
  if (jw_log.size() < 2 * jw_slots) fail("the journal did not wrap twice");
  audit(0);
endtask

// J1 under write-backs, evictions, map relocation and GC: every directory and block-table change
// follows its acknowledged record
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
    if (event_stop() && jw_ckpts.size() >= 10 && map_victims_seen > 0 && dir_by_record > 0 &&
        jw_blk_by_erase > 0)
      break;
  end
  settle();
  check_journal_end();
  check_event("checkpoints", jw_ckpts.size(), 10);
  check_event("map_victims", map_victims_seen, 1);
  if (dir_by_record == 0) fail("no directory change followed a JR_DIR_DELTA");
  if (jw_blk_by_erase == 0) fail("no block-table change followed a JR_SB_ERASE");
  audit(0);
endtask

// J1 and J3 with program and erase fails: each remap reaches the block table only after a
// JR_REMAP with the whole new entry, each erase after a JR_SB_ERASE with the new erase count, and
// each start record carries a version counter above every earlier trim
task automatic test_journal_write_ahead();
  longint unsigned span;
  int unsigned rounds;
  int unsigned tail_commands;
  if (!$value$plusargs("tail_commands=%d", tail_commands)) tail_commands = 1000;
  gc_settings(RAISED_LOW, CRITICAL_MIN);
  cache_limit_setting = 32'h0002;
  ckpt_closes_setting = 2;
  spare_limit_setting = 4;
  flash_fast = 1;
  journal_start();
  start_up();
  span = DATA_SLOTS * 12;
  fill_sequential(0, span, 16);
  u_flash.add_fault(0, STREAM_ANY_CODE, -1, -1, -1, 4'b0000, 4, 20, PAGES_PER_BLOCK / 2);
  u_flash.add_fault(1, STREAM_ANY_CODE, -1, -1, -1, 4'b0000, 2, 60);
  rounds = 0;
  while (u_flash.fault_rules.size() != 0 && rounds < 30) begin
    random_traffic(500, 0, span, 4, 48, 10, 80, 10);
    rounds++;
  end
  random_traffic(tail_commands, 0, span, 4, 48, 10, 80, 10);
  settle();
  check_journal_end();
  $display("COVER %0d program fails, %0d erase fails", u_flash.program_fails, u_flash.erase_fails);
  check_event("program_fails", u_flash.program_fails, 1);
  check_event("erase_fails", u_flash.erase_fails, 1);
  if (jw_blk_by_remap == 0) fail("no block-table change followed a JR_REMAP");
  if (jw_blk_by_erase == 0) fail("no block-table change followed a JR_SB_ERASE");
  $display("COVER %0d erase descriptors checked for their JR_SB_ERASE_START", erases_checked);
  if (erases_checked == 0) fail("no erase descriptor was checked for its JR_SB_ERASE_START");
  if (jw_version_checks == 0) fail("no start record followed a trim");
  audit(0);
endtask

// DR-18: every way within CACHE_LIMIT dirty when checkpoints start, at the smallest journal the
// clamp allows. Seven ways in one set hold all seven map pages of this geometry, so nothing is
// evicted and no threshold write-back runs, and a checkpoint must write back all of them.
task automatic test_checkpoint_full_cache_small_journal();
  longint unsigned span;
  longint unsigned stride;
  longint unsigned lpn;
  int unsigned full_checkpoints;
  gc_settings(RAISED_LOW, CRITICAL_MIN);
  cache_limit_setting = 32'h0007;
  dirty_ways_setting = 16;
  journal_size_setting = 32;
  journal_high_setting = 32'hF_FFFF;
  ckpt_closes_setting = 16'hFFFF;
  flash_fast = 1;
  journal_start();
  ckpt_watchdog = 1;
  ckpt_watchdog_limit = 200000;
  start_up();

  // A spread of LPNs over every map page, small enough for GC to keep up
  span = DATA_SLOTS * 12;
  stride = LOGICAL_PAGES / span;
  overwrite(span, span, 1, 0, 0, 0, 48, stride);

  // One-page writes keep every page dirty, and trims push the fill to the reserve
  for (int unsigned i = 0; i < 3000; i++) begin
    while (u_front.in_flight_count() >= 48) @(posedge clk);
    lpn = ({$urandom, $urandom} % span) * stride;
    if (chance(25)) trim(lpn, 1);
    else write(lpn, 1);
  end
  settle();
  ckpt_watchdog = 0;
  check_journal_end();
  full_checkpoints = 0;
  foreach (jw_ckpts[k]) if (jw_ckpts[k].dir_records >= MAP_PAGES) full_checkpoints++;
  $display("COVER full cache: %0d checkpoints, %0d wrote back all %0d map pages, longest %0d cycles, journal %0d records with reserve %0d",
           jw_ckpts.size(), full_checkpoints, MAP_PAGES, ckpt_longest, jw_slots, jw_reserve);
  if (jw_slots != (jw_reserve + 256 + 1) / 2 * 2) fail("the journal is not the smallest the clamp allows");
  if (full_checkpoints == 0) fail("no checkpoint wrote back every way of the cache limit");
  audit(0);
endtask

// DR-19: trims hold the journal at its reserve while checkpoints run, map write-backs fill map
// superblocks and GC relocates them. The cache holds all seven map pages and DIRTY_WAYS is 7, so
// no threshold write-back starts and the map stream moves only in checkpoint write-backs. Every
// map superblock then fills inside a checkpoint, and its map victim is taken while that
// checkpoint runs at the reserve. With four dirty ways most map superblocks fill between
// checkpoints, and about half the seeds never take a map victim in the window.
task automatic test_checkpoint_reserve_trim_storm();
  longint unsigned stride;
  int unsigned batches;
  int unsigned batch_commands;
  int unsigned batch_trims;
  int unsigned read_percent;
  int unsigned in_flight;
  int unsigned critical;
  int unsigned dirty_ways;
  int unsigned journal_size;
  int unsigned ckpt_closes;
  int unsigned batches_run;
  if (!$value$plusargs("batches=%d", batches)) batches = 12;
  if (!$value$plusargs("batch_commands=%d", batch_commands)) batch_commands = 400;
  if (!$value$plusargs("batch_trims=%d", batch_trims)) batch_trims = 400;
  if (!$value$plusargs("read_percent=%d", read_percent)) read_percent = 10;
  if (!$value$plusargs("in_flight=%d", in_flight)) in_flight = 48;
  if (!$value$plusargs("critical=%d", critical)) critical = RAISED_CRITICAL;
  if (!$value$plusargs("dirty_ways=%d", dirty_ways)) dirty_ways = 7;
  if (!$value$plusargs("journal_size=%d", journal_size)) journal_size = 32;
  if (!$value$plusargs("ckpt_closes=%d", ckpt_closes)) ckpt_closes = 16'hFFFF;
  void'($value$plusargs("dram_latency=%d", dram_latency_mean));
  gc_settings(critical + 1, critical);
  cache_limit_setting = 32'h0007;
  dirty_ways_setting = dirty_ways;
  journal_size_setting = journal_size;
  journal_high_setting = 32'hF_FFFF;
  ckpt_closes_setting = ckpt_closes;
  flash_fast = !$test$plusargs("slow_flash");
  journal_start();
  ckpt_watchdog = 1;
  ckpt_watchdog_limit = 200000;
  start_up();
  stride = LOGICAL_PAGES / (DATA_SLOTS * 12);
  overwrite(DATA_SLOTS * 12, DATA_SLOTS * 12, 1, 0, 0, 0, 64, stride);
  hold_since = NEVER;
  trim_storm_watch = 1;
  batches_run = 0;
  for (int unsigned batch = 0; batch < batches && hold_map_victims == 0; batch++) begin
    fork
      overwrite(batch_commands, DATA_SLOTS * 12, 1, read_percent, 0, 0, in_flight, stride);
      for (int unsigned i = 0; i < batch_trims; i++) begin
        while (u_front.in_flight_count() >= 56) @(posedge clk);
        trim(LOGICAL_PAGES - 1 - $urandom % 2000, 1);
      end
    join
    batches_run++;
  end
  settle();
  trim_storm_watch = 0;
  ckpt_watchdog = 0;
  check_journal_end();
  $display("COVER reserve storm: %0d batches, trims waited %0d cycles, %0d map victims taken while a checkpoint ran at the reserve and %0d in all, %0d checkpoints, longest %0d cycles",
           batches_run, hold_cycles, hold_map_victims, map_victims_seen, jw_ckpts.size(), ckpt_longest);
  if (hold_cycles == 0) fail("no trim ever waited at the journal reserve");
  if (hold_map_victims == 0) fail("no map superblock was taken by GC while a checkpoint ran at the reserve");
  audit(0);
endtask

// Reset values, the clamps of JOURNAL_SIZE and JOURNAL_HIGH that follow CACHE_LIMIT, and
// CKPT_CLOSES of 0. A format then clears exactly the clamped journal.
task automatic expect_register(input logic [11:0] address, input string name,
                               input longint unsigned expected);
  logic [31:0] value;
  apb_read(address, value);
  $display("REGISTER %0s reads %0d, expected %0d", name, value, expected);
  if (longint'(value) != expected) fail($sformatf("%0s reads %0d, expected %0d", name, value, expected));
endtask

task automatic test_journal_register_clamps();
  longint unsigned size;
  poll_status(0, 2000000);
  jw_cache_slots = CACHE_SLOTS;
  expect_register(REG_JOURNAL_SIZE, "JOURNAL_SIZE", JW_RESET_SIZE);
  expect_register(REG_JOURNAL_HIGH, "JOURNAL_HIGH",
                  jw_high_in_use(JW_RESET_HIGH, JW_RESET_SIZE, JW_RESET_CACHE_LIMIT, CACHE_SLOTS));
  expect_register(REG_CKPT_CLOSES, "CKPT_CLOSES", JW_RESET_CLOSES);
  expect_register(REG_CACHE_LIMIT, "CACHE_LIMIT", JW_RESET_CACHE_LIMIT);

  apb_write(REG_CKPT_CLOSES, 0);
  expect_register(REG_CKPT_CLOSES, "CKPT_CLOSES after 0", 1);
  apb_write(REG_CKPT_CLOSES, 5);
  expect_register(REG_CKPT_CLOSES, "CKPT_CLOSES after 5", 5);

  // Too small for the full cache, then raised high past N - R
  apb_write(REG_JOURNAL_SIZE, 2048);
  size = jw_size_in_use(2048, JW_RESET_CACHE_LIMIT, CACHE_SLOTS);
  expect_register(REG_JOURNAL_SIZE, "JOURNAL_SIZE after 2048", size);
  apb_write(REG_JOURNAL_HIGH, 32'hF_FFFF);
  expect_register(REG_JOURNAL_HIGH, "JOURNAL_HIGH after 0xFFFFF",
                  jw_high_in_use(32'hF_FFFF, size, JW_RESET_CACHE_LIMIT, CACHE_SLOTS));

  // A smaller cache limit lowers the reserve, and both values follow it
  apb_write(REG_CACHE_LIMIT, 32'h0001);
  size = jw_size_in_use(2048, 32'h0001, CACHE_SLOTS);
  expect_register(REG_JOURNAL_SIZE, "JOURNAL_SIZE at CACHE_LIMIT 1", size);
  expect_register(REG_JOURNAL_HIGH, "JOURNAL_HIGH at CACHE_LIMIT 1",
                  jw_high_in_use(32'hF_FFFF, size, 32'h0001, CACHE_SLOTS));
  apb_write(REG_JOURNAL_HIGH, 100);
  expect_register(REG_JOURNAL_HIGH, "JOURNAL_HIGH after 100",
                  jw_high_in_use(100, size, 32'h0001, CACHE_SLOTS));

  // A large journal is kept as written
  apb_write(REG_JOURNAL_SIZE, 32'h80_0000);
  expect_register(REG_JOURNAL_SIZE, "JOURNAL_SIZE after 8 MiB", 32'h80_0000);
  expect_register(REG_JOURNAL_HIGH, "JOURNAL_HIGH in an 8 MiB journal", 100);

  // The format and the records use the clamped journal
  gc_settings(RAISED_LOW, CRITICAL_MIN);
  cache_limit_setting = 32'h0001;
  journal_size_setting = 2048;
  journal_high_setting = 32'hF_FFFF;
  ckpt_closes_setting = 0;
  flash_fast = 1;
  journal_start();
  start_up();
  expect_register(REG_JOURNAL_SIZE, "JOURNAL_SIZE in use", jw_slots * 16);
  random_traffic(600, 0, DATA_SLOTS * 8, 4, 48, 10, 60, 30);
  settle();
  check_journal_end();
  if (jw_cleared.num() != jw_slots) fail($sformatf("the format cleared %0d slots of %0d", jw_cleared.num(), jw_slots));
  if (jw_starts_by_cause[2] == 0) fail("CKPT_CLOSES of 0 started no checkpoint after a close");
  audit(0);
endtask
