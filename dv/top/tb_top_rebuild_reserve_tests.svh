// REBUILD AT THE EDGE OF THE JOURNAL
localparam longint unsigned EDGE_REBUILD_LIMIT = 1500000;
localparam longint unsigned EDGE_CKPT_LIMIT = 1500000;
localparam int unsigned EDGE_MAP_PAGES = 7;
localparam int unsigned EDGE_SPAN = 200;  // LPNs written in each map page

int unsigned edge_roots;
longint unsigned edge_held_cycles;  // command port held after CTRL.enable
bit edge_writing;
bit edge_trimming;

always @(posedge clk) begin
  if (rst_n && u_dut.u_ckpt.root_acked) edge_roots++;
  if (rst_n && u_dut.ckpt_enable_hold && u_dut.cfg.enable) edge_held_cycles++;
end

// Rewrites spread over every map page, so that each checkpoint has pages to write back. They keep
// fewer commands in flight than the trims, which would otherwise never get a turn.
task automatic edge_writes(input longint unsigned first);
  for (longint unsigned i = first; edge_writing; i++) begin
    while (u_front.in_flight_count() >= 8 && edge_writing) @(posedge clk);
    if (!edge_writing) break;
    write((i % EDGE_MAP_PAGES) * MM_ENTRIES_PER_MAP_PAGE + (i / EDGE_MAP_PAGES) % EDGE_SPAN, 1);
  end
endtask

task automatic edge_trims();
  for (int unsigned i = 0; edge_trimming; i++) begin
    while (u_front.in_flight_count() >= 16 && edge_trimming) @(posedge clk);
    if (edge_trimming) trim(LOGICAL_PAGES - 1 - i % 2000, 1);
  end
endtask

// Waits for a root after the current count and reports whether it came
task automatic edge_wait_root(input int unsigned roots_before, input string what,
                              output bit seen);
  longint unsigned start;
  start = cycle;
  while (edge_roots == roots_before && cycle - start < EDGE_CKPT_LIMIT) @(posedge clk);
  seen = edge_roots != roots_before;
  if (!seen) fail($sformatf("%0s did not finish in %0d cycles", what, EDGE_CKPT_LIMIT));
endtask

// The journal is the smallest the registers allow for one set of 16 ways. Trims fill it to the
// reserve while rewrites of every map page run, and the power is cut once the checkpoint that
// the trims started has written everything but its root. The rebuild and the first checkpoint
// after it must finish in the room that is left, and so must a second cut and rebuild after more
// traffic.
task automatic test_rebuild_journal_edge();
  longint unsigned cut;
  longint unsigned start;
  longint unsigned room_at_cut;
  longint unsigned room_at_handover;
  int unsigned roots;
  bit seen;
  power_cut_settings();
  cache_limit_setting = 32'h0010;
  journal_size_setting = 32;
  journal_high_setting = 32'hF_FFFF;
  ckpt_closes_setting = 16'hFFFF;
  dirty_ways_setting = 16;
  journal_start();
  start_up();
  for (int unsigned page = 0; page < EDGE_MAP_PAGES; page++) begin
    fill_sequential(page * MM_ENTRIES_PER_MAP_PAGE, EDGE_SPAN, 16);
  end
  wait_quiet_commands();

  // TRIMS TO THE RESERVE
  edge_writing  = 1;
  edge_trimming = 1;
  start = cycle;
  fork
    edge_writes(0);
    edge_trims();
  join_none
  while (!(jw_running && jw_ckpts[$].cause[0] && jw_in_root) && cycle - start < 3000000)
    @(posedge clk);
  if (!(jw_running && jw_in_root)) begin
    edge_writing  = 0;
    edge_trimming = 0;
    fail("no checkpoint started at the reserve reached its root");
    return;
  end
  edge_writing = 0;
  edge_trimming = 0;
  room_at_cut = jw_slots - jw_fill();
  $display("COVER cut at fill %0d of %0d records, reserve %0d, %0d taken by the checkpoint",
           jw_fill(), jw_slots, jw_reserve, jw_fill() + 1 - jw_log[jw_ckpts[$].start].fill);
  power_cut(cut);

  // REBUILD
  rebuild_limit = EDGE_REBUILD_LIMIT;
  roots = edge_roots;
  edge_held_cycles = 0;
  rebuild();
  rebuild_limit = REBUILD_LIMIT;
  if (!rebuild_ok) return;
  room_at_handover = jw_slots - u_dut.u_ckpt.fill_q;
  $display("COVER room %0d at the cut, %0d after the rebuild", room_at_cut, room_at_handover);
  settle();
  audit(1);
  if (error_count > 0) return;

  // TRAFFIC WITH A CHECKPOINT
  edge_writing  = 1;
  edge_trimming = 1;
  fork
    edge_writes(EDGE_MAP_PAGES * EDGE_SPAN);
    edge_trims();
  join_none
  edge_wait_root(roots, "the first checkpoint after the rebuild", seen);
  $display("COVER commands held %0d cycles after CTRL.enable", edge_held_cycles);
  if (jw_slots - room_at_handover >= jw_high && edge_held_cycles == 0) begin
    fail("the fill was at JOURNAL_HIGH after the rebuild, and no command was held");
  end
  if (seen) edge_wait_root(edge_roots, "the second checkpoint after the rebuild", seen);
  edge_writing  = 0;
  edge_trimming = 0;
  if (!seen) return;
  wait_quiet_commands();
  flush_and_wait();

  // SECOND CUT
  power_cut(cut);
  rebuild_limit = EDGE_REBUILD_LIMIT;
  rebuild();
  rebuild_limit = REBUILD_LIMIT;
  if (!rebuild_ok) return;
  settle();
  audit(1);
endtask
