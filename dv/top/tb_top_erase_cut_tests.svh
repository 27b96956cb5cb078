// ERASE WRITE-AHEAD
// While the journal monitor runs, every erase descriptor that mm_gc sends must follow an
// acknowledged erase-start record of its superblock, newer than the last erase record of it.
longint unsigned erases_checked;

always @(posedge clk) begin
  int unsigned sb;
  longint unsigned started;
  if (rst_n && jw_on && u_dut.gc_sched_erase_valid && u_dut.gc_sched_erase_ready) begin
    sb = u_dut.gc_sched_erase.sb;
    started = jw_erase_starts.exists(sb) ? jw_erase_starts[sb][$] : NEVER;
    if (started == NEVER || !jw_acked_by(started, cycle) ||
        (jw_erase_records.exists(sb) && jw_erase_records[sb][$] > started)) begin
      fail($sformatf("journal: erase of superblock %0d die %0d sent with no acknowledged JR_SB_ERASE_START since its last erase",
                     sb, u_dut.gc_sched_erase.die));
    end
    erases_checked++;
  end
end

// CUT DURING A VICTIM ERASE
// Random traffic until GC sends the first erase descriptor of a data victim that it picked after
// the newest root, so the map-page copies in flash still name the relocated slots. The power is
// cut 50 to 400 cycles later, and the drive is read back after the rebuild and the replay.
task automatic test_power_cut_victim_erase();
  longint unsigned span;
  longint unsigned start;
  longint unsigned picked;
  longint unsigned moved_at_pick;
  longint unsigned moved;
  int unsigned victim_sb;
  int unsigned victims;
  int unsigned delay;
  bit picking;
  bit found;
  bit recovered;
  power_cut_settings();
  ckpt_closes_setting = 2;
  start_up();
  u_flash.erase_extra = 2000;
  span = DATA_SLOTS * 12;
  fill_sequential(0, span, 16);
  traffic_stop = 0;
  fork
    random_traffic(1000000, 0, span, 6, 32, 25, 60, 10);
  join_none

  // DATA VICTIM
  picking = 0;
  found = 0;
  victims = 0;
  start = cycle;
  while (!found && cycle - start < 3000000) begin
    @(posedge clk);
    if (u_dut.u_gc.lane_start[0] && !u_dut.u_gc.start_empty) begin
      picking = 1;
      picked = cycle;
      victim_sb = u_dut.u_gc.start_sb;
      moved_at_pick = u_flash.slots_moved;
    end
    if (!(u_dut.gc_sched_erase_valid && u_dut.gc_sched_erase_ready) || !picking) continue;
    if (u_dut.gc_sched_erase.ctx[MM_CTX_W-3] != 1'b0 || u_dut.gc_sched_erase.sb != victim_sb)
      continue;
    picking = 0;
    victims++;
    moved = u_flash.slots_moved - moved_at_pick;
    found = moved > 0 && jw_ckpts.size() > 0 && jw_ckpts[$].root_acked < picked;
  end
  if (!found) begin
    fail("no data victim picked after the newest root reached its erase");
    return;
  end
  delay = 50 + $urandom % 351;
  $display("COVER data victim %0d (superblock %0d, %0d slots moved) cut %0d cycles into its erase",
           victims, victim_sb, moved, delay);
  repeat (delay) @(posedge clk);
  cut_and_recover(1, recovered);
endtask
