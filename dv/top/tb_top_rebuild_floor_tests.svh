// CUT WITH THE POOL AT ITS LOWEST
localparam longint unsigned FLOOR_REBUILD_LIMIT = 600000;
localparam longint unsigned FLOOR_TRIM_LIMIT = 200000;
localparam longint unsigned FLOOR_STUCK_CYCLES = 2000;
localparam int unsigned FLOOR_FILL_DEPTH = 8;
localparam int unsigned FLOOR_FILL_DIE_CAP = 4;
localparam int unsigned FLOOR_TRIM_DEPTH = 1;  // leaves the page unpinned, so it is written back
localparam int unsigned FLOOR_OPEN_CYCLES = 2000;  // from a map grant to its acknowledged open

int unsigned floor_rebuild_map_grants;
longint unsigned floor_map_wait;

always @(posedge clk) begin
  if (rst_n && u_dut.rebuild_busy && u_dut.blk_alloc_grant_valid &&
      u_dut.blk_alloc_grant.stream == STREAM_MAP) begin
    floor_rebuild_map_grants++;
  end
  if (rst_n && u_dut.u_blk.u_pool.take_pending_q[STREAM_MAP]) floor_map_wait++;
  else floor_map_wait = 0;
end

function automatic int unsigned reserves_held();
  return int'(u_dut.u_blk.u_pool.reserve_valid_q[0]) + int'(u_dut.u_blk.u_pool.reserve_valid_q[1]);
endfunction

task automatic floor_trims(input longint unsigned written);
  traffic_running = 1;
  for (longint unsigned i = 0; !traffic_stop; i++) begin
    while (u_front.in_flight_count() >= FLOOR_TRIM_DEPTH && !traffic_stop) @(posedge clk);
    if (traffic_stop) break;
    trim((i * 4099) % written, 1);
  end
  traffic_running = 0;
endtask

// Single pages go to fresh LPNs with every unit padded at once, so the pool falls to FREE_LOW
// early. With no spare allowed, every erase then fails and retires its victim, so that GC returns
// nothing while the dies stay free, and trims dirty a map page each while every update starts a
// write-back. The cut lands where the map stream waits for a superblock, with the pool as low as
// the reserve rules let it fall. The rebuild runs with one map-cache way, and its trim step
// dirties the pages again, so its write-backs take map superblocks before GC may run. With
// rebuild_cuts set, that many rebuilds are cut once the map stream has opened a superblock.
// Starts a rebuild and cuts it once the map stream has taken a superblock and journaled its open
task automatic floor_cut_at_map_grant(output bit interrupted);
  longint unsigned cut;
  longint unsigned start;
  floor_rebuild_map_grants = 0;
  rebuild_posted++;
  start = cycle;
  while (rebuild_served != rebuild_posted && floor_rebuild_map_grants == 0 &&
         cycle - start < FLOOR_REBUILD_LIMIT)
    @(posedge clk);
  repeat (FLOOR_OPEN_CYCLES) @(posedge clk);
  rebuild_interrupt_after = 0;
  while (rebuild_served != rebuild_posted) @(posedge clk);
  rebuild_interrupt_after = NEVER;
  interrupted = rebuild_running && floor_rebuild_map_grants > 0;
  if (!rebuild_running) return;
  power_cut(cut);
  u_flash.rebuild_reads = 0;
  rebuild_running = 0;
  $display("COVER rebuild cut at cycle %0d, %0d cycles after its start, %0d map superblocks granted",
           cut, cut - start, floor_rebuild_map_grants);
endtask

task automatic test_rebuild_floor_lowest_pool(input int unsigned rebuild_cuts);
  bit interrupted;
  longint unsigned cut;
  longint unsigned start;
  longint unsigned written;
  int unsigned pool_at_cut;
  int unsigned reserves_at_cut;
  power_cut_settings();
  gc_settings(CRITICAL_MIN + 1, CRITICAL_MIN);
  spare_limit_setting = 0;
  pad_timeout_setting = 0;
  die_cap_setting = FLOOR_FILL_DIE_CAP;
  start_up();

  // POOL DOWN TO FREE_LOW
  start = cycle;
  written = 0;
  while (u_dut.blk_sched_free_count > free_low_setting && cycle - start < 2000000) begin
    while (u_front.in_flight_count() >= FLOOR_FILL_DEPTH) @(posedge clk);
    write(written, 1);
    written++;
  end
  wait_quiet_commands();
  if (u_dut.blk_sched_free_count > free_low_setting) begin
    fail("the pool did not fall to FREE_LOW");
    return;
  end
  $display("COVER pool at FREE_LOW after %0d writes in %0d cycles", written, cycle - start);

  // TRIMS WITH THE ERASES HELD
  u_flash.erase_fail_next = 100000;
  apb_write(REG_CKPT_CLOSES, 32'hFFFF);
  apb_write(REG_DIRTY_WAYS, 0);
  traffic_stop = 0;
  fork
    floor_trims(written);
  join_none
  start = cycle;
  while (floor_map_wait < FLOOR_STUCK_CYCLES && cycle - start < FLOOR_TRIM_LIMIT) @(posedge clk);
  if (floor_map_wait < FLOOR_STUCK_CYCLES) begin
    traffic_stop = 1;
    fail($sformatf("the map stream did not wait for a superblock within %0d cycles",
                   FLOOR_TRIM_LIMIT));
    return;
  end
  pool_at_cut = u_dut.u_blk.u_pool.free_count_q;
  reserves_at_cut = reserves_held();
  power_cut(cut);
  u_flash.erase_fail_next = 0;
  $display(
      "COVER cut at cycle %0d with %0d superblocks in the pool, %0d reserves, %0d erases failed",
      cut, pool_at_cut, reserves_at_cut, u_flash.erase_fails);
  check_event("failed_erases", u_flash.erase_fails, 1);

  // REBUILDS CUT AFTER A MAP TAKE
  cache_limit_setting = 32'h0001;
  for (int unsigned i = 0; i < rebuild_cuts; i++) begin
    floor_cut_at_map_grant(interrupted);
    if (!interrupted) begin
      fail($sformatf("rebuild %0d took no map superblock before its cut", i + 1));
      return;
    end
  end

  // REBUILD
  rebuild_limit = FLOOR_REBUILD_LIMIT;
  floor_rebuild_map_grants = 0;
  rebuild();
  rebuild_limit = REBUILD_LIMIT;
  if (!rebuild_ok) return;
  $display("COVER %0d map superblocks granted during the rebuild", floor_rebuild_map_grants);
  check_event("rebuild_map_grants", floor_rebuild_map_grants, 1);
  settle();
  audit(0);
endtask
