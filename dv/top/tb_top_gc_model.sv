// Transaction-level model of superblock allocation, greedy garbage collection and wear leveling.
package tb_top_gc_model_pkg;

  typedef enum int {
    GM_FREE,
    GM_RESERVED,
    GM_OPEN,
    GM_CLOSED,
    GM_VICTIM
  } gm_state_e;

  localparam int GM_HOT = 0;
  localparam int GM_COLD = 1;
  localparam int GM_GC = 2;
  localparam int GM_STREAMS = 3;
  localparam int NONE = -1;

  // SETTINGS
  bit gm_enabled;  // fed by the front end with every write and trim it has accepted
  int unsigned gm_cold_pages;
  int unsigned gm_superblocks;
  int unsigned gm_data_slots;  // data slots of a superblock, summary left out
  int unsigned gm_floor;  // free superblocks held for a rebuild, outside the watermarks
  int unsigned gm_free_low;
  int unsigned gm_free_critical;
  int unsigned gm_wear_threshold;

  // SUPERBLOCKS
  gm_state_e gm_state[];
  int unsigned gm_valid[];
  int unsigned gm_erases[];
  bit gm_used[];  // opened at least once, so its wear counts
  longint unsigned gm_content[][$];  // LPN of each slot written, in program order

  // STREAMS AND RESERVES
  int gm_open[GM_STREAMS];
  int gm_gc_reserve;
  int gm_map_reserve;

  // LOCATION OF EACH LPN
  int gm_where_sb[longint unsigned];
  int unsigned gm_where_slot[longint unsigned];

  // COUNTS
  longint unsigned gm_host_slots;
  longint unsigned gm_gc_slots;
  longint unsigned gm_erase_total;
  longint unsigned gm_victims;
  longint unsigned gm_wear_swaps;
  longint unsigned gm_host_waits;  // host writes that found no superblock until GC ran
  int unsigned gm_errors;
  int unsigned gm_spread_peak;

  // Measurement window, given in host slots, with the GC slots seen at each end
  longint unsigned gm_mark[2];
  longint unsigned gm_gc_at_mark[2];
  bit gm_marked[2];

  function automatic void gm_error(string message);
    gm_errors++;
    $error("gc model: %s", message);
  endfunction

  function automatic int unsigned gm_free_count();
    int unsigned count;
    count = 0;
    foreach (gm_state[sb]) if (gm_state[sb] == GM_FREE) count++;
    return count;
  endfunction

  // The pool above the floor, which the watermarks see
  function automatic int unsigned gm_usable_count();
    int unsigned count;
    count = gm_free_count();
    return count > gm_floor ? count - gm_floor : 0;
  endfunction

  // Host and map streams take the least-worn free superblock, GC the most-worn
  function automatic int gm_pick_free(bit most_worn);
    int choice;
    choice = NONE;
    foreach (gm_state[sb]) begin
      if (gm_state[sb] != GM_FREE) continue;
      if (choice == NONE || (most_worn ? gm_erases[sb] > gm_erases[choice] :
                             gm_erases[sb] < gm_erases[choice])) begin
        choice = sb;
      end
    end
    return choice;
  endfunction

  // Reserves are refilled before the pool keeps anything, GC first, and never from the floor
  function automatic void gm_refill_reserves();
    if (gm_gc_reserve == NONE && gm_usable_count() > 0) begin
      gm_gc_reserve = gm_pick_free(1);
      if (gm_gc_reserve != NONE) gm_state[gm_gc_reserve] = GM_RESERVED;
    end
    if (gm_map_reserve == NONE && gm_usable_count() > 0) begin
      gm_map_reserve = gm_pick_free(0);
      if (gm_map_reserve != NONE) gm_state[gm_map_reserve] = GM_RESERVED;
    end
  endfunction

  function automatic void gm_init(int unsigned superblocks, int unsigned data_slots,
                                  int unsigned floor, int unsigned free_low,
                                  int unsigned free_critical, int unsigned wear_threshold);
    gm_superblocks = superblocks;
    gm_data_slots = data_slots;
    gm_floor = floor;
    gm_free_low = free_low;
    gm_free_critical = free_critical;
    gm_wear_threshold = wear_threshold;
    gm_state = new[superblocks];
    gm_valid = new[superblocks];
    gm_erases = new[superblocks];
    gm_used = new[superblocks];
    gm_content = new[superblocks];
    foreach (gm_state[sb]) begin
      gm_state[sb] = GM_FREE;
      gm_valid[sb] = 0;
      gm_erases[sb] = 0;
      gm_used[sb] = 0;
      gm_content[sb] = {};
    end
    foreach (gm_open[stream]) gm_open[stream] = NONE;
    gm_gc_reserve = NONE;
    gm_map_reserve = NONE;
    gm_where_sb.delete();
    gm_where_slot.delete();
    gm_host_slots = 0;
    gm_gc_slots = 0;
    gm_erase_total = 0;
    gm_victims = 0;
    gm_wear_swaps = 0;
    gm_host_waits = 0;
    gm_errors = 0;
    gm_spread_peak = 0;
    gm_marked = '{0, 0};
    gm_mark = '{0, 0};
    gm_refill_reserves();
  endfunction

  // A host stream stops at the critical watermark. The GC stream takes from the pool down to the
  // floor and opens its reserve only when nothing is left above it.
  function automatic int gm_take(int stream);
    int sb;
    if (stream == GM_GC) begin
      sb = gm_usable_count() > 0 ? gm_pick_free(1) : NONE;
      if (sb == NONE) begin
        sb = gm_gc_reserve;
        gm_gc_reserve = NONE;
      end
    end else begin
      if (gm_usable_count() <= gm_free_critical) return NONE;
      sb = gm_pick_free(0);
    end
    if (sb != NONE) begin
      gm_state[sb] = GM_OPEN;
      gm_used[sb] = 1;
      gm_content[sb] = {};
      gm_valid[sb] = 0;
    end
    return sb;
  endfunction

  // Places one slot; returns 0 when the stream has no superblock to write into
  function automatic bit gm_place(int stream, longint unsigned lpn);
    int sb;
    sb = gm_open[stream];
    if (sb != NONE && gm_content[sb].size() == gm_data_slots) begin
      gm_state[sb] = GM_CLOSED;
      gm_open[stream] = NONE;
      sb = NONE;
    end
    if (sb == NONE) begin
      sb = gm_take(stream);
      if (sb == NONE) return 0;
      gm_open[stream] = sb;
    end
    if (gm_where_sb.exists(lpn)) gm_valid[gm_where_sb[lpn]]--;
    gm_where_sb[lpn] = sb;
    gm_where_slot[lpn] = gm_content[sb].size();
    gm_content[sb].push_back(lpn);
    gm_valid[sb]++;
    if (stream == GM_GC) begin
      gm_gc_slots++;
    end else begin
      gm_host_slots++;
      for (int m = 0; m < 2; m++) begin
        if (gm_host_slots == gm_mark[m]) begin
          gm_gc_at_mark[m] = gm_gc_slots;
          gm_marked[m] = 1;
        end
      end
    end
    return 1;
  endfunction

  // VICTIMS
  function automatic int gm_greedy_victim();
    int choice;
    choice = NONE;
    foreach (gm_state[sb]) begin
      if (gm_state[sb] == GM_CLOSED && (choice == NONE || gm_valid[sb] < gm_valid[choice])) begin
        choice = sb;
      end
    end
    return choice;
  endfunction

  function automatic int gm_wear_victim();
    int coldest;
    int most_worn_free;
    coldest = NONE;
    most_worn_free = gm_pick_free(1);
    foreach (gm_state[sb]) begin
      if (gm_state[sb] == GM_CLOSED && (coldest == NONE || gm_erases[sb] < gm_erases[coldest])) begin
        coldest = sb;
      end
    end
    if (coldest == NONE || most_worn_free == NONE) return NONE;
    if (gm_erases[most_worn_free] > gm_erases[coldest] + gm_wear_threshold) return coldest;
    return NONE;
  endfunction

  function automatic void gm_note_spread();
    int unsigned lowest;
    int unsigned highest;
    lowest  = '1;
    highest = 0;
    foreach (gm_erases[sb]) begin
      if (!gm_used[sb]) continue;
      if (gm_erases[sb] < lowest) lowest = gm_erases[sb];
      if (gm_erases[sb] > highest) highest = gm_erases[sb];
    end
    if (highest - lowest > gm_spread_peak) gm_spread_peak = highest - lowest;
  endfunction

  // Relocates the live slots of the victim in slot order, then erases it
  function automatic void gm_collect(int victim);
    longint unsigned lpn;
    gm_victims++;
    gm_state[victim] = GM_VICTIM;
    foreach (gm_content[victim][slot]) begin
      lpn = gm_content[victim][slot];
      if (gm_where_sb[lpn] == victim && gm_where_slot[lpn] == slot) begin
        if (!gm_place(GM_GC, lpn)) begin
          gm_error($sformatf("no superblock for the GC stream while relocating %0d", victim));
          return;
        end
      end
    end
    if (gm_valid[victim] != 0) begin
      gm_error($sformatf("victim %0d keeps %0d valid slots", victim, gm_valid[victim]));
    end
    gm_content[victim] = {};
    gm_state[victim] = GM_FREE;
    gm_erases[victim]++;
    gm_erase_total++;
    gm_refill_reserves();
    gm_note_spread();
  endfunction

  // Runs GC until the pool is at FREE_LOW and above FREE_CRITICAL, and no wear-leveling swap is
  // due
  function automatic void gm_run_gc();
    int victim;
    for (int unsigned round = 0; round < 4 * gm_superblocks; round++) begin
      if (gm_usable_count() < gm_free_low || gm_usable_count() <= gm_free_critical) begin
        victim = gm_greedy_victim();
        if (victim == NONE) return;
      end else begin
        victim = gm_wear_victim();
        if (victim == NONE) return;
        gm_wear_swaps++;
      end
      gm_collect(victim);
    end
  endfunction

  // HOST WRITE
  function automatic void gm_host_write(longint unsigned lpn, bit cold);
    int stream;
    stream = cold ? GM_COLD : GM_HOT;
    if (!gm_place(stream, lpn)) begin
      gm_host_waits++;
      gm_run_gc();
      if (!gm_place(stream, lpn)) begin
        gm_error($sformatf("host write of LPN %0d finds no superblock after GC", lpn));
        return;
      end
    end
    gm_run_gc();
  endfunction

  function automatic void gm_host_trim(longint unsigned lpn);
    if (!gm_where_sb.exists(lpn)) return;
    gm_valid[gm_where_sb[lpn]]--;
    gm_where_sb.delete(lpn);
    gm_where_slot.delete(lpn);
  endfunction

  function automatic real gm_write_amplification(longint unsigned host_slots,
                                                 longint unsigned gc_slots);
    if (host_slots == 0) return 0.0;
    return real'(host_slots + gc_slots) / real'(host_slots);
  endfunction

endpackage
