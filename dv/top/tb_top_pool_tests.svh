// Waits until fewer than limit commands are in flight. Fails when no command has completed for
// stall_cycles, which is how a pool that stopped between the watermarks shows.
task automatic wait_in_flight_below(input int unsigned limit, input longint unsigned stall_cycles,
                                    output bit stalled);
  longint unsigned completed;
  longint unsigned since;
  logic [31:0] count;
  logic [31:0] victims;
  completed = u_front.completed_count;
  since = cycle;
  stalled = 0;
  while (u_front.in_flight_count() >= limit) begin
    @(posedge clk);
    if (u_front.completed_count != completed) begin
      completed = u_front.completed_count;
      since = cycle;
    end else if (cycle - since > stall_cycles) begin
      apb_read(REG_FREE_COUNT, count);
      apb_read(REG_STAT_GC_VICTIMS, victims);
      fail($sformatf(
           "%0d commands in flight made no progress for %0d cycles, FREE_COUNT %0d, STAT_GC_VICTIMS %0d",
           u_front.in_flight_count(), stall_cycles, count, victims));
      stalled = 1;
      return;
    end
  end
endtask

// FREE_LOW equal to FREE_CRITICAL: GC has to run while the host streams are held
task automatic test_gc_equal_watermarks();
  longint unsigned span;
  longint unsigned target;
  logic [31:0] victims;
  bit stalled;
  free_low_setting = RAISED_CRITICAL;
  free_critical_setting = RAISED_CRITICAL;
  flash_fast = 1;
  start_up();

  // 8-page writes over six superblocks of LPNs until 30 superblocks have been written
  span = DATA_SLOTS * 6;
  target = DATA_SLOTS * 30;
  stalled = 0;
  while (u_front.pages_written < target && !stalled) begin
    wait_in_flight_below(32, 200000, stalled);
    if (!stalled) write({$urandom, $urandom} % (span - 7), 8);
  end
  if (!stalled) wait_in_flight_below(1, 200000, stalled);
  apb_read(REG_STAT_GC_VICTIMS, victims);
  check_event("gc_victims", victims, 1);
  if (stalled) return;
  settle();
  audit(0);
endtask

// PAD_TIMEOUT 0: each victim has to free more slots than GC writes for it, and GC has to stop
// once the pool is back at FREE_LOW
task automatic test_gc_pad_timeout_zero();
  longint unsigned span;
  longint unsigned idle_cycles;
  longint unsigned moved;
  longint unsigned pads;
  longint unsigned idle_start;
  int unsigned span_superblocks;
  int unsigned traffic_victims;
  logic [31:0] victims_start;
  logic [31:0] victims_late;
  logic [31:0] victims_end;
  logic [31:0] count;
  bit stalled;
  if (!$value$plusargs("idle_cycles=%d", idle_cycles)) idle_cycles = 150000;
  if (!$value$plusargs("span_superblocks=%d", span_superblocks)) span_superblocks = 14;
  if (!$value$plusargs("victims=%d", traffic_victims)) traffic_victims = 24;
  gc_settings(RAISED_LOW, RAISED_CRITICAL);
  pad_timeout_setting = 0;
  wear_threshold_setting = 65535;
  flash_fast = 1;
  start_up();

  // Writes of 1 to 8 pages until GC has taken victims
  span = DATA_SLOTS * span_superblocks;
  stalled = 0;
  victims_start = 0;
  while (victims_start < traffic_victims && !stalled) begin
    wait_in_flight_below(32, 200000, stalled);
    if (stalled) break;
    write({$urandom, $urandom} % (span - 7), 1 + $urandom % 8);
    if (u_front.accepted_count % 16 == 0) apb_read(REG_STAT_GC_VICTIMS, victims_start);
  end
  if (!stalled) wait_in_flight_below(1, 200000, stalled);
  if (stalled) return;

  // GC goes ahead of host slots in mm_alloc, so the last host units can still be on their way
  idle_start = cycle;
  while (u_flash.slots_host < u_front.pages_written && cycle - idle_start < 200000) @(posedge clk);
  if (u_flash.slots_host < u_front.pages_written) begin
    fail($sformatf("%0d of %0d written pages programmed 200,000 cycles after the last write",
                   u_flash.slots_host, u_front.pages_written));
    return;
  end

  // Idle drive
  apb_read(REG_STAT_GC_VICTIMS, victims_start);
  moved = u_flash.slots_moved;
  pads = u_flash.slots_pad - u_flash.slots_image;
  repeat (idle_cycles * 2 / 3) @(posedge clk);
  apb_read(REG_STAT_GC_VICTIMS, victims_late);
  repeat (idle_cycles / 3) @(posedge clk);
  apb_read(REG_STAT_GC_VICTIMS, victims_end);
  apb_read(REG_FREE_COUNT, count);
  moved = u_flash.slots_moved - moved;
  pads = u_flash.slots_pad - u_flash.slots_image - pads;
  $display("COVER idle drive: %0d victims, %0d slots moved, %0d pads, FREE_COUNT %0d",
           victims_end - victims_start, moved, pads, count);
  check_event("idle_victims", victims_end - victims_start, 1);
  if (moved + pads >= longint'(victims_end - victims_start) * DATA_SLOTS) begin
    fail($sformatf("GC wrote %0d slots (%0d moved, %0d pads) for %0d victims of %0d data slots",
                   moved + pads, moved, pads, victims_end - victims_start, DATA_SLOTS));
  end
  // One padded unit for each victim, and one for a victim already running at the start
  if (pads > longint'(victims_end - victims_start + 1) * (UNIT_SLOTS - 1)) begin
    fail($sformatf("%0d pads for %0d victims, more than one padded unit each", pads,
                   victims_end - victims_start));
  end
  if (count < free_low_setting) begin
    fail($sformatf("FREE_COUNT %0d still below FREE_LOW %0d after %0d idle cycles", count,
                   free_low_setting, idle_cycles));
  end
  if (victims_end != victims_late) begin
    fail($sformatf("GC took %0d victims in the last third of the idle window",
                   victims_end - victims_late));
  end
  settle();
  audit(0);
endtask

// Cycles of a map victim in which data slots hold a frame in every group below the map groups
longint unsigned map_lane_crowded;

always @(posedge clk) begin
  logic [MM_GC_FRAMES-1:0] data_frames;
  bit crowded;
  data_frames = u_dut.u_gc.u_move.used_q & ~u_dut.u_gc.u_move.map_q;
  crowded = u_dut.u_gc.lane_active[1];
  for (int group = 0; group < MM_GC_FRAMES / 4 - PLANES; group++) begin
    if (data_frames[group*4+:4] == '0) crowded = 0;
  end
  if (crowded) map_lane_crowded++;
end

// Map victims picked while data relocations hold most of the GC frames. At four planes a unit
// holds four map pages, and each victim may end with one padded unit of relocated pages.
task automatic test_map_victim_pads();
  gc_stats_t stats;
  longint unsigned span;
  longint unsigned stride;
  longint unsigned limit;
  int unsigned wanted;
  if (!$value$plusargs("map_victims=%d", wanted)) wanted = 2;
  // GC runs below FREE_LOW from the first take on, so it keeps relocating full superblocks
  gc_settings(SUPERBLOCKS - 2, CRITICAL_MIN);
  dirty_ways_setting = 0;
  pad_timeout_setting = 64;
  wear_threshold_setting = 65535;
  flash_fast = 1;
  start_up();

  // LPNs spread over the map, so that each write and relocation dirties another map page
  span = DATA_SLOTS * 2;
  stride = LOGICAL_PAGES / span;
  stats.map_victims = 0;
  while (stats.map_victims < wanted && u_front.accepted_count < span * 2) begin
    overwrite(256, span, 1, 0, 0, 0, 64, stride);
    apb_read(REG_STAT_MAP_VICTIMS, stats.map_victims);
  end
  $display("COVER %0d map victims after %0d writes at cycle %0d", stats.map_victims,
           u_front.accepted_count, cycle);

  // GC stops after the victim it holds once FREE_LOW is back at its usual value
  u_front.wait_quiet();
  apb_write(REG_CTRL, 32'h0);
  free_low_setting = FREE_LOW_GC;
  apb_write(REG_FREE_LOW, free_low_setting);
  apb_write(REG_CTRL, 32'h1);
  settle();
  read_gc_stats(stats);
  limit = longint'(stats.map_victims) * (UNIT_SLOTS - 4);
  $display("COVER %0d map relocations in %0d units with %0d pads, %0d map victims",
           u_flash.map_relocations, u_flash.map_relocation_units, u_flash.map_relocation_pads,
           stats.map_victims);
  check_event("map_victims", stats.map_victims, wanted);
  check_event("map_lane_crowded_cycles", map_lane_crowded, 1);
  if (u_flash.map_relocation_pads > limit) begin
    fail($sformatf("%0d pads among relocated map pages of %0d victims, more than %0d",
                   u_flash.map_relocation_pads, stats.map_victims, limit));
  end
  audit(0);
endtask
