// GROWN BAD BLOCKS ACROSS A FORMAT
localparam logic [31:0] CTRL_FORMAT = 32'h2;
localparam logic [31:0] CTRL_KEEP = 32'h4;

typedef struct {
  int unsigned die;
  int unsigned plane;
  int unsigned sb;
  int unsigned spare;  // serves the whole block after the format, or -1 with none left
} keep_position_t;

keep_position_t keep_positions[$];
bit keep_retired[int unsigned];  // superblocks retired or marked before the format
int unsigned keep_highest[int unsigned];  // die x 4 + plane -> highest spare of the old table

// Block that serves a position once every spare serves from page 0, by the spares the flash
// model handed out
function automatic int unsigned keep_serving(int unsigned die, int unsigned plane, int unsigned sb);
  int unsigned block;
  longint unsigned key;
  block = u_flash.physical_block(die, plane, sb);
  key   = u_flash.block_key(die, plane, block);
  while (u_flash.spare_of_grown.exists(key)) begin
    block = u_flash.spare_of_grown[key];
    key   = u_flash.block_key(die, plane, block);
  end
  return block;
endfunction

function automatic logic [63:0] keep_entry(int unsigned die, int unsigned plane, int unsigned sb);
  longint unsigned address;
  address = BLK_BASE + ((longint'(sb) * DIES + die) * PLANES + plane) * 8;
  return {dram_word(address + 4), dram_word(address)};
endfunction

// The positions of every failed block and the superblocks that must stay out of the pool, taken
// from the flash model before the reset clears its fail records
function automatic void keep_capture();
  int unsigned die;
  int unsigned plane;
  int unsigned sb;
  int unsigned block;
  bit seen[longint unsigned];
  keep_positions.delete();
  keep_retired.delete();
  keep_highest.delete();
  foreach (u_flash.retired_sb[s]) keep_retired[s] = 1;
  foreach (u_flash.retire_mark[s]) keep_retired[s] = 1;
  foreach (u_flash.bad_block_fault[key]) begin
    die = (key >> 2) & 255;
    plane = key & 3;
    sb = u_flash.superblock_of(die, plane, key >> 10);
    if (seen.exists(u_flash.block_key(die, plane, sb))) continue;
    seen[u_flash.block_key(die, plane, sb)] = 1;
    block = keep_serving(die, plane, sb);
    if (u_flash.bad_block_fault.exists(u_flash.block_key(die, plane, block))) block = -1;
    keep_positions.push_back('{die: die, plane: plane, sb: sb, spare: block});
    if (block == -1 && !keep_retired.exists(sb)) begin
      fail($sformatf("die %0d plane %0d of superblock %0d has no spare, and it is not retired", die,
                     plane, sb));
    end
  end
  foreach (u_flash.sb_of_spare[key]) begin
    int unsigned slot = ((key >> 2) & 255) * 4 + (key & 3);
    if (!keep_highest.exists(slot) || keep_highest[slot] < (key >> 10)) begin
      keep_highest[slot] = key >> 10;
    end
  end
endfunction

// The flash model treats a kept spare like a factory spare from now on, so a program, read or
// erase of the failed block it replaces is an error, and a failed spare is no spare any more
function automatic void keep_declare();
  foreach (u_flash.bad_block_fault[key]) begin
    if ((key >> 10) >= SUPERBLOCKS) u_flash.sb_of_spare.delete(key);
  end
  foreach (keep_positions[i]) begin
    if (keep_positions[i].spare == -1) continue;
    u_flash.spare_of_bad[u_flash.block_key(keep_positions[i].die, keep_positions[i].plane,
                                           keep_positions[i].sb)] = keep_positions[i].spare;
    u_flash.sb_of_spare[u_flash.block_key(keep_positions[i].die, keep_positions[i].plane,
                                          keep_positions[i].spare)] = keep_positions[i].sb;
  end
endfunction

// Start-up after a reset, with the format that CTRL bits 1 and 2 choose and an empty factory table
task automatic keep_start_up(input bit keep);
  apb_write_base(REG_CACHE_BASE, CACHE_BASE);
  apb_write_base(REG_DIR_BASE, DIR_BASE);
  apb_write_base(REG_BLK_BASE, BLK_BASE);
  apb_write_base(REG_SUMMARY_BASE, SUMMARY_BASE);
  apb_write_base(REG_GC_BASE, GC_BASE);
  apb_write_base(REG_JOURNAL_BASE, JOURNAL_BASE);
  apb_write_base(REG_WB_BASE, WB_BASE);
  u_front.set_ring(wb_slots_setting);
  u_front.cold_pages = cold_pages_setting;
  apb_write(REG_WB_SLOTS, wb_slots_setting);
  apb_write(REG_COLD_PAGES, cold_pages_setting);
  apb_write(REG_PAD_TIMEOUT, pad_timeout_setting);
  apb_write(REG_DIRTY_WAYS, dirty_ways_setting);
  apb_write(REG_FREE_LOW, free_low_setting);
  apb_write(REG_FREE_CRITICAL, free_critical_setting);
  apb_write(REG_DIE_CAP, die_cap_setting);
  apb_write(REG_JOURNAL_SIZE, 32'h1_0000);
  apb_write(REG_IRQ_ENABLE, 32'h1F);
  apb_write_base(REG_BAD_TABLE_BASE, BAD_TABLE_BASE);
  apb_write(REG_BAD_TABLE_COUNT, 0);
  poll_status(0, 2000000);
  apb_write(REG_CTRL, keep ? (CTRL_FORMAT | CTRL_KEEP) : CTRL_FORMAT);
  poll_status(2, 4000000);
endtask

task automatic keep_enable();
  apb_write(REG_CTRL, 32'h1);
  poll_status(3, 100000);
endtask

// Reset with the traffic stopped. The flash model starts from erased blocks, as after a format, and
// its counters start again with those of the block.
task automatic keep_reset();
  traffic_stop = 1;
  while (traffic_running) @(posedge clk);
  reset_pulse(20);
  model_reset();
  fill_base = 0;
  fill_limit = 0;
  u_flash.program_fails = 0;
  u_flash.erase_fails = 0;
  u_flash.erases = 0;
  fail_irq_cleared_at = 0;
  repeat (10) @(posedge clk);
  traffic_stop = 0;
endtask

// Every entry of the table against the kept positions, and the free count against the superblocks
// kept out of the pool
task automatic keep_check_table(input bit keep);
  logic [63:0] entry;
  logic [31:0] free_count;
  bit named[longint unsigned];
  bit retired_seen[int unsigned];
  int unsigned checked;
  int unsigned retired_count;
  checked = 0;
  if (keep) begin
    foreach (keep_positions[i]) begin
      if (keep_positions[i].spare == -1) continue;
      named[u_flash.block_key(keep_positions[i].die, keep_positions[i].plane,
                              keep_positions[i].sb)] = 1;
      entry = keep_entry(keep_positions[i].die, keep_positions[i].plane, keep_positions[i].sb);
      if (entry[12:0] != 13'(keep_positions[i].sb) ||
          entry[25:13] != 13'(keep_positions[i].spare) || entry[33:26] != 0 || !entry[34]) begin
        fail($sformatf("kept entry of die %0d plane %0d superblock %0d is %h, expected spare %0d",
                       keep_positions[i].die, keep_positions[i].plane, keep_positions[i].sb, entry,
                       keep_positions[i].spare));
      end
      checked++;
    end
  end
  for (int unsigned sb = 0; sb < SUPERBLOCKS; sb++) begin
    for (int unsigned die = 0; die < DIES; die++) begin
      for (int unsigned plane = 0; plane < PLANES; plane++) begin
        entry = keep_entry(die, plane, sb);
        if (entry[63:37] != 0 || entry[35]) begin
          fail($sformatf("entry of die %0d plane %0d superblock %0d keeps a count or mark: %h", die,
                         plane, sb, entry));
        end
        if (entry[36]) retired_seen[sb] = 1;
        // An entry of a retired superblock may keep a spare that failed
        if (named.exists(u_flash.block_key(die, plane, sb)) || (keep && keep_retired.exists(sb)))
          continue;
        if (entry[12:0] != 13'(sb) || entry[25:13] != 13'h1FFF || entry[34:26] != 0) begin
          fail($sformatf("entry of die %0d plane %0d superblock %0d is %h, expected a good block",
                         die, plane, sb, entry));
        end
      end
    end
  end
  retired_count = keep ? keep_retired.num() : 0;
  foreach (keep_retired[sb]) begin
    if (keep && !retired_seen.exists(sb)) begin
      fail($sformatf("superblock %0d lost its retired state", sb));
    end
  end
  foreach (retired_seen[sb]) begin
    if (!keep || !keep_retired.exists(sb)) begin
      fail($sformatf("superblock %0d retired in the table", sb));
    end
  end
  apb_read(REG_FREE_COUNT, free_count);
  if (free_count != 32'(SUPERBLOCKS - retired_count - 2 - REBUILD_FLOOR)) begin
    fail($sformatf("FREE_COUNT reads %0d after the format, expected %0d with %0d retired",
                   free_count, SUPERBLOCKS - retired_count - 2 - REBUILD_FLOOR, retired_count));
  end
  $display("COVER format keep %0d: %0d kept spares checked, %0d superblocks kept out of the pool",
           keep, checked, retired_count);
endtask

// Grown bad blocks under GC with two spares per plane, so superblocks are retired too. A format
// with CTRL bit 2 keeps them, GC traffic with new fails runs after it, and a format without the
// bit forgets them.
task automatic test_keep_bad_blocks();
  longint unsigned span;
  int unsigned rounds;
  int unsigned spare;
  gc_settings(RAISED_LOW, CRITICAL_MIN);
  spare_limit_setting = 2;
  flash_fast = 1;
  start_up();
  span = DATA_SLOTS * 12;
  fill_sequential(0, span, 16);
  u_flash.add_fault(0, STREAM_ANY_CODE, -1, -1, -1, 4'b0000, 8, 15, PAGES_PER_BLOCK / 2);
  u_flash.add_fault(1, STREAM_ANY_CODE, -1, -1, -1, 4'b0000, 3, 60);
  rounds = 0;
  while ((u_flash.fault_rules.size() != 0 || u_flash.retired_sb.num() == 0) && rounds < 40) begin
    churn(500, span, 48);
    rounds++;
  end
  check_rules_used();
  settle();
  show_faults();
  if (u_flash.retired_sb.num() == 0) fail("no superblock was retired before the format");
  if (u_flash.spare_of_grown.num() == 0) fail("no spare was taken before the format");
  check_fail_outcome();
  keep_capture();
  $display("COVER before the format: %0d failed positions, %0d superblocks retired or marked",
           keep_positions.size(), keep_retired.num());

  // FORMAT THAT KEEPS THEM
  keep_reset();
  keep_declare();
  u_flash.spare_limit = 13'h1FFF;
  keep_start_up(1);
  keep_check_table(1);
  keep_enable();

  // GC traffic with new fails, whose spares follow the highest kept spare of their plane
  fill_sequential(0, span, 16);
  u_flash.add_fault(0, STREAM_ANY_CODE, -1, -1, -1, 4'b0000, 3, 15, PAGES_PER_BLOCK / 2);
  u_flash.add_fault(1, STREAM_ANY_CODE, -1, -1, -1, 4'b0000, 2, 60);
  rounds = 0;
  while (u_flash.fault_rules.size() != 0 && rounds < 40) begin
    churn(500, span, 48);
    rounds++;
  end
  check_rules_used();
  churn(2000, span, 48);
  settle();
  show_faults();
  foreach (u_flash.fault_log[i]) begin
    int unsigned die = u_flash.fault_log[i].die;
    int unsigned plane = u_flash.fault_log[i].plane;
    int unsigned sb = u_flash.fault_log[i].sb;
    logic [12:0] named;
    if (!u_flash.fault_log[i].spare_expected) continue;
    spare = u_flash.spare_of_grown[u_flash.block_key(die, plane, u_flash.fault_log[i].block)];
    if (keep_highest.exists(die * 4 + plane) && spare <= keep_highest[die*4+plane]) begin
      fail($sformatf("spare %0d of die %0d plane %0d is not above the highest kept spare %0d",
                     spare, die, plane, keep_highest[die*4+plane]));
    end
    named = keep_entry(die, plane, sb) >> 13;
    if (keep_serving(die, plane, sb) == spare && named != 13'(spare)) begin
      fail($sformatf("entry of die %0d plane %0d superblock %0d names spare %0d, expected %0d",
                     die, plane, sb, named, spare));
    end
  end
  if (u_flash.spare_programmed.num() == 0) fail("no spare taken after the format was programmed");
  foreach (keep_retired[sb]) begin
    if (u_flash.programmed_sb.exists(sb) || u_flash.sb_block_erases.exists(sb)) begin
      fail($sformatf("retired superblock %0d was programmed or erased after the format", sb));
    end
  end
  $display("COVER after the format: %0d die erases, %0d fails, %0d spares programmed",
           u_flash.erases, u_flash.fault_log.size(), u_flash.spare_programmed.num());
  check_erase_count();
  check_fail_outcome();
  audit(1);

  // FORMAT THAT FORGETS THEM
  keep_reset();
  foreach (keep_positions[i]) begin
    if (keep_positions[i].spare == -1) continue;
    u_flash.spare_of_bad.delete(u_flash.block_key(keep_positions[i].die, keep_positions[i].plane,
                                                  keep_positions[i].sb));
  end
  keep_start_up(0);
  keep_check_table(0);
  keep_enable();
  churn(2000, span, 48);
  settle();
  audit(0);
endtask
