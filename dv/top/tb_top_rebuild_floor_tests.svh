// CUT WITH THE POOL AT ITS LOWEST
localparam longint unsigned FLOOR_REBUILD_LIMIT = 600000;
localparam longint unsigned FLOOR_TRIM_LIMIT = 200000;
localparam longint unsigned FLOOR_STUCK_CYCLES = 2000;
localparam int unsigned FLOOR_FILL_DEPTH = 8;
localparam int unsigned FLOOR_FILL_DIE_CAP = 4;
localparam int unsigned FLOOR_TRIM_DEPTH = 1;  // leaves the page unpinned, so it is written back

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
// early. Erases are then held at the flash, so that GC returns nothing, and trims dirty a map page
// each while every update starts a write-back. The cut is meant to land where the map stream
// waits for a superblock, with the pool as low as the reserve rules let it fall. A held erase
// also keeps its die busy, so the write-backs do not reach the flash and the test fails before
// the cut (see known_issues.rst). The rebuild runs with one map-cache way, and its trim step
// dirties the pages again, so its write-backs take map superblocks before GC may run.
task automatic test_rebuild_floor_lowest_pool();
  longint unsigned cut;
  longint unsigned start;
  longint unsigned written;
  int unsigned pool_at_cut;
  int unsigned reserves_at_cut;
  power_cut_settings();
  gc_settings(CRITICAL_MIN + 1, CRITICAL_MIN);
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
  u_flash.hold_left[u_flash.HOLD_ERASE] = 1000;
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
  u_flash.hold_left[u_flash.HOLD_ERASE] = 0;
  $display(
      "COVER cut at cycle %0d with %0d superblocks in the pool, %0d reserves, %0d erases held",
      cut, pool_at_cut, reserves_at_cut, u_flash.held_count[u_flash.HOLD_ERASE]);
  check_event("held_erases", u_flash.held_count[u_flash.HOLD_ERASE], 1);

  // REBUILD
  cache_limit_setting = 32'h0001;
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
