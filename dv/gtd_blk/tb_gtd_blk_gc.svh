// Garbage-collection side of the directory: relocations, GC lookups, update order and epochs.
// Included in the harness, so it shares its model and drivers.

// GC MODEL
bit gc_lookup_enable = 0;
bit relocate_enable = 0;
int unsigned gc_lookup_rate = 40;
int unsigned relocate_rate = 5;
int unsigned epoch_period = 61;

map_update_t mixed_queue[$];  // write-backs and relocations in one order
bit lost_enable = 0;
int unsigned lost_rate = 3;
gc_map_lost_t lost_queue[$];
bit lost_done_expect[int unsigned];  // swap result by frame
blk_delta_t lost_delta_expect[int unsigned];  // by the location left
int unsigned lost_won;
int unsigned lost_failed;
int unsigned gc_lookup_queue[$];
int unsigned gc_loc_expect[int unsigned];  // by ctx
int unsigned gc_ctx_next;
int unsigned frame_next;
bit gc_done_expect[int unsigned];  // swap result by frame
int unsigned relocation_order_of_frame[int unsigned];
int unsigned update_order_of_mpn[int unsigned];
int unsigned update_order[$];  // accepted updates, oldest first
longint unsigned update_finished[int unsigned];  // cycle of each answer, by acceptance number
int unsigned update_accepted;
int unsigned done_pulses;
int unsigned reorders;  // answers that overtook an older update
int unsigned unanswered_of_mpn[int unsigned];  // updates of each map page not answered yet
int unsigned mpn_of_frame[int unsigned];
int unsigned same_page_overlaps;  // updates accepted while another of their page was unanswered
int unsigned gc_lookups_done;
int unsigned relocations_won;
int unsigned relocations_lost;
int unsigned loads_counted[MM_EPOCHS];
int unsigned alternations;  // lookup grants while both lookup ports waited
int unsigned passed_over[2];  // grants to the other port since this one began to wait (0 mshr, 1 GC)
int unsigned passed_over_max;
epoch_t blk_epoch_last;

function automatic void gc_model_reset();
  mixed_queue.delete();
  gc_lookup_queue.delete();
  gc_loc_expect.delete();
  gc_done_expect.delete();
  relocation_order_of_frame.delete();
  update_order_of_mpn.delete();
  update_order.delete();
  update_finished.delete();
  unanswered_of_mpn.delete();
  mpn_of_frame.delete();
  lost_queue.delete();
  lost_done_expect.delete();
  lost_delta_expect.delete();
  foreach (loads_counted[epoch]) loads_counted[epoch] = 0;
  passed_over = '{0, 0};
endfunction

function automatic bit gc_busy();
  return mixed_queue.size() != 0 || gc_lookup_queue.size() != 0 || gc_loc_expect.size() != 0 ||
      gc_done_expect.size() != 0 || update_order.size() != 0 || alloc_gtd_update_valid ||
      gc_gtd_lookup_valid || lost_queue.size() != 0 || lost_done_expect.size() != 0 ||
      gc_gtd_lost_valid;
endfunction

// A page whose directory entry names a flash copy. GC moves or loses only such a copy, never the
// never-written value or the lost-page marker.
function automatic bit in_flash(int unsigned mpn);
  return dir_model.exists(mpn) && dir_model[mpn] != int'(MM_PPA_UNMAPPED) &&
      dir_model[mpn] != int'(MM_PPA_MAP_LOST);
endfunction

// A relocation of map page mpn from its current location, or from one it no longer holds
function automatic map_update_t relocation(int unsigned mpn, bit current);
  map_update_t update = '0;
  update.relocate = 1'b1;
  update.mpn = mpn_t'(mpn);
  update.cslot = cslot_t'($urandom());
  update.ppa = ppa_t'(next_map_location());
  update.expected = (current && in_flash(mpn)) ? ppa_t'(dir_model[mpn]) :
      ppa_t'(ppa_make(MAP_SB_FIRST, 0, 0, 0, 0));
  update.frame = frame_t'(frame_next);
  frame_next += 4;
  return update;
endfunction

function automatic void note_accepted(int unsigned mpn);
  if (unanswered_of_mpn.exists(mpn) && unanswered_of_mpn[mpn] != 0) same_page_overlaps++;
  unanswered_of_mpn[mpn] = unanswered_of_mpn.exists(mpn) ? unanswered_of_mpn[mpn] + 1 : 1;
endfunction

// A later update of the same page may land in DRAM before an earlier one is answered
function automatic bit alone_in_flight(int unsigned mpn);
  return !unanswered_of_mpn.exists(mpn) || unanswered_of_mpn[mpn] <= 1;
endfunction

function automatic void note_answered(int unsigned mpn);
  if (unanswered_of_mpn.exists(mpn) && unanswered_of_mpn[mpn] != 0) unanswered_of_mpn[mpn]--;
endfunction

// Directory updates apply in acceptance order, so the swap is decided against the model here
function automatic void accept_relocation(map_update_t update);
  int unsigned mpn = int'(update.mpn);
  bit won = dir_model.exists(mpn) && dir_model[mpn] == int'(update.expected);
  if (won) begin
    blk_delta_t delta = '0;
    delta.dec_valid = 1'b1;
    delta.dec_ppa = update.expected;
    delta.inc_valid = 1'b1;
    delta.inc_ppa = update.ppa;
    delta.count = 3'd4;
    gtd_delta_expect[int'(update.ppa)] = delta;
    dir_model[mpn] = int'(update.ppa);
    relocation_target[int'(update.ppa)] = 1'b1;
  end
  `CHECK(!gc_done_expect.exists(int'(update.frame)), ("frame %0d relocated twice", update.frame))
  gc_done_expect[int'(update.frame)] = won;
  mpn_of_frame[int'(update.frame)]   = mpn;
  note_accepted(mpn);
  relocation_order_of_frame[int'(update.frame)] = update_accepted;
  update_order.push_back(update_accepted++);
endfunction

// A lost-page swap of map page mpn from its current location, or from one it no longer holds
function automatic gc_map_lost_t lost_swap(int unsigned mpn, bit current);
  gc_map_lost_t swap = '0;
  swap.mpn = mpn_t'(mpn);
  swap.expected = (current && in_flash(mpn)) ? ppa_t'(dir_model[mpn]) :
      ppa_t'(ppa_make(MAP_SB_FIRST, 0, 0, 0, 0));
  swap.frame = frame_t'(frame_next);
  frame_next += 4;
  return swap;
endfunction

// Decided against the model at acceptance, like a relocation, and given no update place
function automatic void accept_lost(gc_map_lost_t swap);
  int unsigned mpn = int'(swap.mpn);
  bit won = dir_model.exists(mpn) && dir_model[mpn] == int'(swap.expected);
  if (won) begin
    blk_delta_t delta = '0;
    delta.dec_valid = 1'b1;
    delta.dec_ppa = swap.expected;
    delta.inc_valid = 1'b0;
    delta.inc_ppa = MM_PPA_MAP_LOST;
    delta.count = 3'd4;
    `CHECK(!lost_delta_expect.exists(int'(swap.expected)),
           ("two lost-page swaps won from %h", swap.expected))
    lost_delta_expect[int'(swap.expected)] = delta;
    dir_model[mpn] = int'(MM_PPA_MAP_LOST);
    expect_dir_record(JR_MAP_LOST, mpn, int'(swap.expected));
  end
  `CHECK(!lost_done_expect.exists(int'(swap.frame)), ("frame %0d swapped twice", swap.frame))
  lost_done_expect[int'(swap.frame)] = won;
  note_accepted(mpn);
  mpn_of_frame[int'(swap.frame)] = mpn;
endfunction

always @(posedge clk) begin
  blk_epoch_last <= model_blk_epoch;
  if (!rst_n) begin
    gc_gtd_lookup_valid <= 1'b0;
    gc_gtd_lost_valid <= 1'b0;
    model_blk_epoch <= '0;
  end else begin
    // LOST-PAGE SWAPS
    if (gc_gtd_lost_valid && gc_gtd_lost_ready) begin
      accept_lost(gc_gtd_lost);
      gc_gtd_lost_valid <= 1'b0;
    end
    if (!gc_gtd_lost_valid || gc_gtd_lost_ready) begin
      if (lost_queue.size() != 0) begin
        gc_gtd_lost_valid <= 1'b1;
        gc_gtd_lost <= lost_queue.pop_front();
      end else if (lost_enable && $urandom_range(99) < lost_rate && touched_mpns.size() != 0) begin
        automatic int unsigned mpn = touched_mpns[$urandom_range(touched_mpns.size()-1)];
        gc_gtd_lost_valid <= 1'b1;
        gc_gtd_lost <= lost_swap(mpn, $urandom_range(99) < 70);
      end
    end

    if (epoch_period != 0 && cycle % epoch_period == 0)
      model_blk_epoch <= model_blk_epoch + epoch_t'(1);

    // RELOCATION ANSWERS
    if (gtd_gc_done_valid && lost_done_expect.exists(int'(gtd_gc_done.frame))) begin
      automatic int unsigned frame = int'(gtd_gc_done.frame);
      `CHECK(gtd_gc_done.map && gtd_gc_done.cas_ok == lost_done_expect[frame],
             ("lost-page swap of frame %0d answered swap %0b, expected %0b", frame,
              gtd_gc_done.cas_ok, lost_done_expect[frame]))
      if (lost_done_expect[frame]) lost_won++;
      else lost_failed++;
      note_answered(mpn_of_frame[frame]);
      mpn_of_frame.delete(frame);
      lost_done_expect.delete(frame);
    end else if (gtd_gc_done_valid) begin
      automatic int unsigned frame = int'(gtd_gc_done.frame);
      `CHECK(gc_done_expect.exists(frame), ("relocation done for frame %0d not in flight", frame))
      if (gc_done_expect.exists(frame)) begin
        `CHECK(
            gtd_gc_done.map && gtd_gc_done.cas_ok == gc_done_expect[frame],
            ("relocation of frame %0d answered map %0b swap %0b, expected swap %0b", frame, gtd_gc_done.map, gtd_gc_done.cas_ok, gc_done_expect[frame]))
        if (gc_done_expect[frame]) relocations_won++;
        else relocations_lost++;
        update_finished[relocation_order_of_frame[frame]] = cycle;
        note_answered(mpn_of_frame[frame]);
        mpn_of_frame.delete(frame);
        gc_done_expect.delete(frame);
        relocation_order_of_frame.delete(frame);
      end
    end

    // UPDATE DONE ORDER
    // Each pulse belongs to the oldest accepted update, which must have been answered already
    if (gtd_alloc_update_done_valid) begin
      done_pulses++;
      `CHECK(update_order.size() != 0, ("update done pulse with no update in flight"))
      if (update_order.size() != 0) begin
        automatic int unsigned oldest = update_order.pop_front();
        `CHECK(update_finished.exists(oldest),
                   ("update done pulse before update %0d was applied", oldest))
        update_finished.delete(oldest);
      end
    end

    // LOAD EPOCHS
    if (gtd_blk_epoch_inc.valid) loads_counted[gtd_blk_epoch_inc.epoch]++;

    // GC LOOKUPS
    if (gtd_gc_loc_valid) begin
      automatic int unsigned ctx = int'(gtd_gc_loc.ctx);
      `CHECK(gc_loc_expect.exists(ctx), ("GC location for ctx %0d not in flight", ctx))
      if (gc_loc_expect.exists(ctx)) begin
        `CHECK(
            int'(gtd_gc_loc.ppa) == gc_loc_expect[ctx],
            ("GC lookup ctx %0d returned %h, expected %h", ctx, gtd_gc_loc.ppa, gc_loc_expect[ctx]))
        gc_loc_expect.delete(ctx);
        gc_lookups_done++;
      end
    end
    // A waiting lookup port is passed over at most once
    if (gc_gtd_lookup_valid && mshr_gtd_lookup_valid &&
        (gc_gtd_lookup_ready || mshr_gtd_lookup_ready)) begin
      alternations++;
    end
    if (mshr_gtd_lookup_valid && !mshr_gtd_lookup_ready && gc_gtd_lookup_valid &&
        gc_gtd_lookup_ready) begin
      passed_over[0]++;
    end
    if (gc_gtd_lookup_valid && !gc_gtd_lookup_ready && mshr_gtd_lookup_valid &&
        mshr_gtd_lookup_ready) begin
      passed_over[1]++;
    end
    if (mshr_gtd_lookup_valid && mshr_gtd_lookup_ready) passed_over[0] = 0;
    if (gc_gtd_lookup_valid && gc_gtd_lookup_ready) passed_over[1] = 0;
    foreach (passed_over[port]) begin
      if (passed_over[port] > passed_over_max) passed_over_max = passed_over[port];
    end
    if (gc_gtd_lookup_valid && gc_gtd_lookup_ready) begin
      automatic int unsigned mpn = int'(gc_gtd_lookup.mpn);
      gc_loc_expect[int'(gc_gtd_lookup.ctx)] = dir_model.exists(mpn) ? dir_model[mpn] :
          MM_PPA_UNMAPPED;
      gc_gtd_lookup_valid <= 1'b0;
    end
    if ((!gc_gtd_lookup_valid || gc_gtd_lookup_ready) && (gc_lookup_queue.size() != 0 ||
                                                          (gc_lookup_enable && $urandom_range(
            99
        ) < gc_lookup_rate))) begin
      automatic
      int unsigned
      mpn = (gc_lookup_queue.size() != 0) ? gc_lookup_queue.pop_front() : random_mpn();
      gc_gtd_lookup_valid <= 1'b1;
      gc_gtd_lookup.ctx   <= ctx_t'(gc_ctx_next);
      gc_gtd_lookup.mpn   <= mpn_t'(mpn);
      gc_ctx_next = (gc_ctx_next + 1) % 65536;
    end
  end
end

// Answers arrive in acceptance order except where a line fetch holds an older update back
always @(posedge clk) begin
  if (rst_n && (gtd_mshr_wb_done_valid || (gtd_gc_done_valid &&
      relocation_order_of_frame.exists(int'(gtd_gc_done.frame)))) && update_order.size() != 0) begin
    automatic
    int unsigned
    answered = gtd_gc_done_valid ?
        relocation_order_of_frame[int'(gtd_gc_done.frame)] :
        update_order_of_mpn[int'(gtd_mshr_wb_done.mpn)];
    if (answered != update_order[0]) reorders++;
  end
end

task automatic check_gc_state();
  int unsigned counted = 0;
  quiesce();
  `CHECK(gc_loc_expect.size() == 0, ("%0d GC lookups never answered", gc_loc_expect.size()))
  `CHECK(gc_done_expect.size() == 0, ("%0d relocations never answered", gc_done_expect.size()))
  `CHECK(lost_done_expect.size() == 0 && lost_delta_expect.size() == 0,
         ("%0d lost-page swaps never answered, %0d deltas never sent", lost_done_expect.size(),
          lost_delta_expect.size()))
  `CHECK(update_order.size() == 0 && done_pulses == update_accepted,
         ("%0d done pulses for %0d updates", done_pulses, update_accepted))
  foreach (loads_counted[epoch]) counted += loads_counted[epoch];
  `CHECK(counted == lookups_done,
         ("%0d load lookups counted for %0d answered", counted, lookups_done))
  $display("gc: %0d GC lookups, %0d relocations won, %0d lost, %0d done pulses, %0d reorders",
           gc_lookups_done, relocations_won, relocations_lost, done_pulses, reorders);
  $display("gc: %0d lost-page swaps won, %0d failed", lost_won, lost_failed);
  $display("gc: %0d updates met another of their page in flight", same_page_overlaps);
  $display("gc: %0d lookup grants under contention, a waiting port passed over at most %0d times",
           alternations, passed_over_max);
  `CHECK(passed_over_max <= 1, ("a waiting lookup port was passed over %0d times", passed_over_max))
endtask

task automatic directed_relocation();
  int unsigned page = 5;
  int unsigned far = (3 * 256 * 8 + 2) % MAP_PAGES;  // a line the directory cache has not seen
  map_update_t update;
  map_update_t writeback;
  int unsigned first;

  // Write-back, then a relocation from that copy wins and one from an old copy loses
  update_queue.push_back(page);
  wait_cycles(400);
  first = dir_model[page];
  mixed_queue.push_back(relocation(page, 1));
  wait_cycles(300);
  update = relocation(page, 0);
  update.expected = ppa_t'(first);
  mixed_queue.push_back(update);
  lookup_queue.push_back(page);
  gc_lookup_queue.push_back(page);
  wait_cycles(400);
  `CHECK(relocations_won == 1 && relocations_lost == 1,
         ("relocations won %0d lost %0d, expected 1 and 1", relocations_won, relocations_lost))

  // Write-back first, with the relocation right behind it: the relocation loses
  writeback = '0;
  writeback.mpn = mpn_t'(far);
  writeback.cslot = cslot_t'(7);
  writeback.ppa = ppa_t'(next_map_location());
  mixed_queue.push_back(writeback);
  wait_cycles(600);
  writeback.ppa = ppa_t'(next_map_location());
  update = relocation(far, 1);
  mixed_queue.push_back(writeback);
  mixed_queue.push_back(update);
  gc_lookup_queue.push_back(far);
  wait_cycles(600);
  `CHECK(relocations_lost == 2, ("relocation behind a write-back won"))
  `CHECK(dir_model[far] == int'(writeback.ppa), ("write-back lost to a stale relocation"))

  // Relocation first: it wins, and the write-back behind it invalidates the relocated copy
  update = relocation(far, 1);
  writeback.ppa = ppa_t'(next_map_location());
  mixed_queue.push_back(update);
  mixed_queue.push_back(writeback);
  lookup_queue.push_back(far);
  wait_cycles(600);
  `CHECK(relocations_won == 2, ("relocation ahead of a write-back lost"))
  `CHECK(same_page_overlaps >= 2,
         ("only %0d updates met another of their page in flight", same_page_overlaps))
  `CHECK(dir_model[far] == int'(writeback.ppa), ("write-back did not replace the relocated copy"))

  // Updates that finish out of order still end in done pulses in acceptance order
  for (int i = 0; i < 12; i++) begin
    int unsigned mpn = (i % 2 == 0) ? (5 * 256 * 8 + i * 8 * 256 * 2 + 1) % MAP_PAGES : 4;
    if (i % 3 == 2 && dir_model.exists(4)) mixed_queue.push_back(relocation(4, 1));
    else if (!update_busy.exists(mpn)) update_queue.push_back(mpn);
  end
  wait_cycles(1500);

  // Both lookup ports busy at once
  for (int i = 0; i < 40; i++) begin
    lookup_queue.push_back(random_mpn());
    gc_lookup_queue.push_back(random_mpn());
  end
  wait_cycles(2000);
  `CHECK(reorders > 0, ("no update finished ahead of an older one"))
  `CHECK(alternations > 10, ("only %0d lookup grants under contention", alternations))

  // DR-17: a lost-page swap from the current copy marks the page, and a miss and a GC lookup then
  // find the marker. One from a copy a write-back has replaced loses. A write-back of the marked
  // page names a new copy and decrements nothing.
  lost_queue.push_back(lost_swap(page, 1));
  wait_cycles(400);
  `CHECK(lost_won == 1 && dir_model[page] == int'(MM_PPA_MAP_LOST),
         ("lost-page swap from the current copy did not win"))
  lookup_queue.push_back(page);
  gc_lookup_queue.push_back(page);
  wait_cycles(400);
  lost_queue.push_back(lost_swap(far, 0));
  wait_cycles(400);
  `CHECK(lost_failed == 1 && dir_model[far] != int'(MM_PPA_MAP_LOST),
         ("lost-page swap from a replaced copy won"))
  writeback.mpn = mpn_t'(page);
  writeback.ppa = ppa_t'(next_map_location());
  mixed_queue.push_back(writeback);
  wait_cycles(600);
  `CHECK(dir_model[page] == int'(writeback.ppa), ("write-back did not replace the marker"))

  // A write-back and a lost-page swap of one page back to back. Updates go first when both wait,
  // so the swap loses. Then the swap is taken first and the write-back replaces its marker.
  writeback.mpn = mpn_t'(far);
  writeback.ppa = ppa_t'(next_map_location());
  mixed_queue.push_back(writeback);
  lost_queue.push_back(lost_swap(far, 1));
  wait_cycles(600);
  `CHECK(lost_failed == 2 && dir_model[far] == int'(writeback.ppa),
         ("lost-page swap taken ahead of a waiting write-back"))
  lost_queue.push_back(lost_swap(far, 1));
  wait_cycles(20);
  writeback.ppa = ppa_t'(next_map_location());
  mixed_queue.push_back(writeback);
  lookup_queue.push_back(far);
  wait_cycles(600);
  `CHECK(lost_won == 2 && dir_model[far] == int'(writeback.ppa),
         ("lost-page swap %0d won, write-back behind it %0d", lost_won, dir_model[far]))
endtask
