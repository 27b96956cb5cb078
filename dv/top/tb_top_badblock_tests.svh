// BAD-BLOCK TABLE
// Two percent of the blocks of the drive, drawn at random in random order, then two entries that
// repeat earlier ones and two outside the geometry
function automatic void choose_bad_table_2pct();
  longint unsigned wanted;
  longint unsigned block;
  bit taken[longint unsigned];
  bad_blocks.delete();
  wanted = (BLOCKS * 2 + 99) / 100;
  while (bad_blocks.size() < wanted) begin
    block = {$urandom, $urandom} % BLOCKS;
    if (taken.exists(block)) continue;
    taken[block] = 1;
    bad_blocks.push_back('{sb: sb_t'(block / (DIES * PLANES)), die: die_t'((block / PLANES) % DIES),
                           plane: 2'(block % PLANES)});
  end
  for (int i = 0; i < 2; i++) bad_blocks.push_back(bad_blocks[$urandom%wanted]);
  bad_blocks.push_back('{sb: sb_t'(1), die: die_t'(DIES), plane: 2'(0)});
  if (SUPERBLOCKS < 4096) begin
    bad_blocks.push_back('{sb: sb_t'(SUPERBLOCKS), die: die_t'(0), plane: 2'(0)});
  end else if (PLANES < 4) begin
    bad_blocks.push_back('{sb: sb_t'(0), die: die_t'(0), plane: 2'(PLANES)});
  end
endfunction

// Every block-table entry after the format, against the spares the bench expects. Erases may
// already have changed erase counts, so only the block fields and the state are compared.
task automatic check_bad_table_format();
  logic [63:0] entry;
  logic [63:0] expected;
  int unsigned remapped;
  int unsigned wrong;
  remapped = 0;
  wrong = 0;
  for (longint unsigned block = 0; block < BLOCKS; block++) begin
    entry = {dram_word(BLK_BASE + block * 8 + 4), dram_word(BLK_BASE + block * 8)};
    expected = '0;
    expected[12:0] = 13'(block / (DIES * PLANES));
    if (bad_spare.exists(block)) begin
      expected[25:13] = 13'(bad_spare[block]);
      expected[36:34] = 3'd1;
      remapped++;
    end else begin
      expected[25:13] = 13'h1FFF;
    end
    if (entry[36:0] != expected[36:0]) begin
      if (wrong < 8) begin
        fail($sformatf("block %0d entry %h after the format, expected fields %h", block, entry,
                       expected[36:0]));
      end
      wrong++;
    end
  end
  $display("MEASURE bad_table_entries %0d remapped %0d of %0d blocks", bad_blocks.size(),
           remapped, BLOCKS);
  if (wrong != 0) fail($sformatf("%0d block-table entries wrong after the format", wrong));
  if (remapped * 100 < BLOCKS * 2) fail($sformatf("only %0d blocks remapped", remapped));
endtask

// Format over a two-percent table on the full test geometry, then mixed traffic and a read-back
// of every LPN it touched
task automatic test_bad_table_2pct();
  longint unsigned format_start;
  choose_bad_table_2pct();
  format_start = cycle;
  start_up();
  $display("MEASURE bad_table_start_up_cycles %0d", cycle - format_start);
  check_bad_table_format();
  random_traffic(1200, 0, 200000, 64, 64, 45, 35, 12);
  settle();
  audit(0);
  $display("MEASURE bad_table_spare_accesses %0d", u_flash.spare_accesses);
  if (u_flash.spare_accesses == 0) fail("no flash operation reached a spare block");
endtask

// The same table rate on the small GC geometry, where collection starts after a few thousand
// writes, so erases and relocations also meet the spares
task automatic test_gc_bad_table_2pct();
  longint unsigned span;
  gc_stats_t stats;
  gc_settings(RAISED_LOW, CRITICAL_MIN);
  flash_fast = 1;
  choose_bad_table_2pct();
  start_up();
  check_bad_table_format();
  span = DATA_SLOTS * 12;
  fill_sequential(0, span, 16);
  overwrite(6000, span, 4, 20, 0, 0, 48);
  settle();
  read_gc_stats(stats);
  check_erase_count();
  if (stats.victims == 0 || stats.relocated == 0) fail("no victim or relocation counted");
  audit(0);
  $display("MEASURE gc_bad_table_spare_accesses %0d", u_flash.spare_accesses);
  if (u_flash.spare_accesses == 0) fail("no flash operation reached a spare block");
endtask

// Translation throughput with one bad block in every superblock (3.1% of the blocks at the test
// geometry), listed in random order. At least 2% of the measured reads must land on a spare.
task automatic test_translation_throughput_2pct();
  longint unsigned lpns[$];
  longint unsigned spare_before;
  longint unsigned spare_reads;
  longint unsigned base;
  real throughput;
  flash_fast = 1;
  die_cap_setting = 15;
  dram_latency_mean = 80;
  dram_latency_spread = 20;
  dram_ar_stall_percent = 6;
  dram_r_stall_percent = 6;
  dram_aw_stall_percent = 0;
  dram_w_stall_percent = 0;
  dram_b_stall_percent = 0;
  cpl_stall_percent = 6;
  fw_stall_percent = 6;
  bad_blocks.delete();
  for (int unsigned sb = 0; sb < SUPERBLOCKS; sb++) begin
    bad_blocks.push_back('{sb: sb_t'(sb), die: die_t'($urandom % DIES),
                           plane: 2'($urandom % PLANES)});
  end
  bad_blocks.shuffle();
  start_up();
  check_bad_table_format();

  // PREPARATION
  for (int unsigned page = 0; page < 256; page++) begin
    base = longint'(page) * 4096 + ($urandom % 4000);
    write(base, 32);
    for (int unsigned i = 0; i < 32; i++) lpns.push_back(base + i);
  end
  settle();

  // MEASURED SET
  count_target = 100000;
  count_seen = 0;
  count_on = 1;
  spare_before = u_flash.spare_accesses;
  for (int unsigned i = 0; i < 100000; i++) read(lpns[$urandom%lpns.size()], 1);
  settle();
  count_on = 0;
  spare_reads = u_flash.spare_accesses - spare_before;
  throughput = real'(count_seen) / real'(count_last - count_first + 1);
  $display("MEASURE translation_throughput_badblocks_2pct %0.4f", throughput);
  $display("MEASURE translation_badblock_reads %0d", spare_reads);
  $display("MEASURE translation_window_cycles %0d", count_last - count_first + 1);
  check_event("measured_hits", count_seen, 100000);
  if (count_seen != 100000) fail($sformatf("%0d responses counted", count_seen));
  if (spare_reads * 50 < 100000) begin
    fail($sformatf("%0d of 100,000 measured reads reached a spare, below 2%%", spare_reads));
  end
  if (throughput < 0.85) fail($sformatf("translation throughput %0.4f below 0.85", throughput));
  audit(0);
endtask
