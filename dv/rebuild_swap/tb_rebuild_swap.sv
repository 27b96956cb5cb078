// Swap bench: random scans, maps and trim lists, with the final map checked against a rule model.
module tb_rebuild_swap;
  import mm_pkg::*;

  localparam int unsigned CHANNELS = 4;
  localparam int unsigned WAYS = 1;
  localparam int unsigned PLANES = 1;
  localparam int unsigned PAGES_PER_BLOCK = 16;
  localparam int unsigned SUPERBLOCKS = 16;
  localparam int unsigned CONTEXTS = 4;
  localparam int unsigned SLOT_BITS = 8;  // slot, die and page bits at this geometry
  localparam int unsigned SLOTS_PER_SB = 1 << SLOT_BITS;
  localparam longint unsigned DIR_BASE = 64'h01_0000_0000;
  localparam longint unsigned BLK_BASE = 64'h02_0000_0000;
  localparam int unsigned BLOCKS = SUPERBLOCKS * CHANNELS * WAYS * PLANES;
  localparam longint unsigned REBUILD_BASE = 64'h03_0000_0000;
  localparam int unsigned JOURNAL_SIZE = 8192;
  localparam int unsigned JOURNAL_RECORDS = JOURNAL_SIZE / 16;
  localparam longint unsigned JOURNAL_BASE = 64'h04_0000_0000;
  localparam longint unsigned CHOSEN_BASE = 64'h05_0000_0000;
  localparam longint unsigned TABLE_BASE = REBUILD_BASE + JOURNAL_SIZE + (1 << 20);
  localparam frame_t READ_FRAME = frame_t'((REBUILD_BASE + JOURNAL_SIZE) >> 12);
  localparam int unsigned MAP_PAGES = 8;
  localparam int unsigned LPNS_PER_PAGE = 24;
  localparam int unsigned LOGICAL_PAGES = MAP_PAGES * MM_ENTRIES_PER_MAP_PAGE;

  // Superblocks 0 to 5 are live and not scanned, 6 and 7 erased in the replay, 8 to 13 scanned,
  // 14 scanned and erased later in the replay, and 15 retired. The erase of 7 has only started,
  // and so has the erase of 5, which is a map victim and still counts as live. 12 and 13 were
  // erased in the replay and opened again, and 12 was closed again after that.
  function automatic bit sb_scanned(int unsigned sb);
    return sb >= 8 && sb <= 14;
  endfunction

  function automatic bit sb_erased(int unsigned sb);
    return sb == 6 || sb == 7 || sb == 14 || sb == 15;
  endfunction

  function automatic bit sb_reused(int unsigned sb);
    return sb == 12 || sb == 13;
  endfunction

  // An unreadable slot there is most likely a program that the cut stopped
  function automatic bit sb_reused_open(int unsigned sb);
    return sb == 13;
  endfunction

  function automatic int unsigned scan_index(int unsigned sb);
    return sb - 8;
  endfunction

  typedef struct {
    fs_status_e status;
    token_t token;
  } slot_t;

  typedef struct {
    bit mark;
    version_t version;
  } trim_t;

  logic clk;
  logic rst_n;
  logic start;
  logic busy;
  logic done;
  logic dropped;
  logic sb_read_valid;
  sb_t sb_read;
  rebuild_sb_t sb_state;
  logic sb_erase_mark;
  logic xlt_req_valid;
  logic xlt_req_ready;
  xlt_req_t xlt_req;
  logic xlt_rsp_valid;
  xlt_rsp_t xlt_rsp;
  logic flash_valid;
  logic flash_ready;
  flash_read_t flash_read;
  logic flash_done_valid;
  flash_read_done_t flash_done;
  logic ar_valid;
  logic ar_ready;
  dram_a_t ar;
  logic r_valid;
  dram_r_t r;
  logic aw_valid;
  logic aw_ready;
  dram_a_t aw;
  logic w_valid;
  logic w_ready;
  dram_w_t w;
  logic b_valid;
  dram_b_t b;
  journal_seq_t trim_count;
  journal_seq_t head_slot;
  journal_seq_t head_seq;
  version_t start_stamp;
  logic count_start;
  logic count_busy;
  logic count_done;
  logic count_facts_done;
  logic count_sb_read_valid;
  sb_t count_sb_read;
  logic count_xlt_valid;
  xlt_req_t count_xlt;
  logic swap_xlt_ready;
  logic count_xlt_ready;
  logic model_xlt_valid;
  xlt_req_t model_xlt;
  logic swap_ar_valid;
  logic swap_ar_ready;
  dram_a_t swap_ar;
  logic count_ar_valid;
  logic count_ar_ready;
  dram_a_t count_ar;

  // SETTINGS
  string test;
  int unsigned seed;
  int unsigned rounds;
  int unsigned interfere_percent;
  int unsigned relocate_weight;
  int unsigned trim_weight;
  int unsigned lost_percent;  // share of rounds with a lost map page in the trim list
  int unsigned rebuild_mark_percent;  // share of rounds with a map fill mark after the head
  int stamp_seed;  // own generator, so that the other draws of a round do not move
  int unsigned past_map_count;  // damaged tokens per round
  int unsigned past_map_planted;
  int unsigned drop_pulses;
  int unsigned flash_ready_percent;
  int unsigned flash_latency;
  logic [4:0] window_bits;  // map pages of a pass, as a power of two

  // SCENARIO
  slot_t flash[ppa_t];  // slots that hold something, the rest read erased
  lpn_t lpns[$];
  entry_t start_entry[lpn_t];
  entry_t expected[lpn_t];
  version_t page_stamp[int unsigned];
  version_t chosen_stamp[int unsigned];  // stamp of the copy that the map-page step chose
  int unsigned page_copy[int unsigned];
  logic [31:0] directory_word[int unsigned];
  bit recount;
  token_t scanned_tokens[lpn_t][$];
  ppa_t scanned_slots[lpn_t][$];
  logic [127:0] trim_list[$];
  logic [127:0] rebuild_marks[$];  // map fill marks of the rebuild, in the trim list layout
  bit used_version[version_t];
  bit used_slot[ppa_t];
  version_t version_base;

  // STATISTICS
  int unsigned errors = 0;
  int unsigned flash_reads = 0;
  int unsigned foreign_reads = 0;
  int unsigned case_seen[string];

  mm_rebuild_swap #(
      .CHANNELS       (CHANNELS),
      .WAYS           (WAYS),
      .PLANES         (PLANES),
      .PAGES_PER_BLOCK(PAGES_PER_BLOCK),
      .SUPERBLOCKS    (SUPERBLOCKS),
      .LOGICAL_PAGES  (LOGICAL_PAGES),
      .CONTEXTS       (CONTEXTS)
  ) u_dut (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .dir_base                     (MM_DRAM_ADDR_W'(DIR_BASE)),
      .chosen_base                  (MM_DRAM_ADDR_W'(CHOSEN_BASE)),
      .rebuild_base                 (MM_DRAM_ADDR_W'(REBUILD_BASE)),
      .journal_base                 (MM_DRAM_ADDR_W'(JOURNAL_BASE)),
      .journal_size                 (MM_JOURNAL_SIZE_W'(JOURNAL_SIZE)),
      .head_slot                    (head_slot),
      .head_seq                     (head_seq),
      .trim_count                   (trim_count),
      .window_bits                  (window_bits),
      .start_stamp                  (start_stamp),
      .start                        (start),
      .busy                         (busy),
      .done                         (done),
      .dropped                      (dropped),
      .sb_read_valid                (sb_read_valid),
      .sb_read                      (sb_read),
      .sb_state                     (sb_state),
      .sb_erased                    (sb_erase_mark),
      .rebuild_xlt_req_valid        (xlt_req_valid),
      .rebuild_xlt_req_ready        (swap_xlt_ready),
      .rebuild_xlt_req              (xlt_req),
      .xlt_rebuild_rsp_valid        (xlt_rsp_valid),
      .xlt_rebuild_rsp              (xlt_rsp),
      .rebuild_sched_read_valid     (flash_valid),
      .rebuild_sched_read_ready     (flash_ready),
      .rebuild_sched_read           (flash_read),
      .sched_rebuild_read_done_valid(flash_done_valid),
      .sched_rebuild_read_done      (flash_done),
      .rebuild_dram_ar_valid        (swap_ar_valid),
      .rebuild_dram_ar_ready        (swap_ar_ready),
      .rebuild_dram_ar              (swap_ar),
      .dram_rebuild_r_valid         (r_valid),
      .dram_rebuild_r               (r)
  );

  // The recount runs after the swaps on the same map and DRAM, as step 7 follows step 6
  mm_rebuild_count #(
      .CHANNELS       (CHANNELS),
      .WAYS           (WAYS),
      .PLANES         (PLANES),
      .PAGES_PER_BLOCK(PAGES_PER_BLOCK),
      .SUPERBLOCKS    (SUPERBLOCKS),
      .LOGICAL_PAGES  (LOGICAL_PAGES),
      .LOOKUPS        (16)
  ) u_count (
      .clk                  (clk),
      .rst_n                (rst_n),
      .dir_base             (MM_DRAM_ADDR_W'(DIR_BASE)),
      .blk_base             (MM_DRAM_ADDR_W'(BLK_BASE)),
      .token_base           (MM_DRAM_ADDR_W'(TABLE_BASE)),
      .start                (count_start),
      .busy                 (count_busy),
      .done                 (count_done),
      .facts_done           (count_facts_done),
      .sb_read_valid        (count_sb_read_valid),
      .sb_read              (count_sb_read),
      .sb_state             (sb_state),
      .sb_erased            (sb_erase_mark),
      .rebuild_xlt_req_valid(count_xlt_valid),
      .rebuild_xlt_req_ready(count_xlt_ready),
      .rebuild_xlt_req      (count_xlt),
      .xlt_rebuild_rsp_valid(xlt_rsp_valid),
      .xlt_rebuild_rsp      (xlt_rsp),
      .rebuild_dram_ar_valid(count_ar_valid),
      .rebuild_dram_ar_ready(count_ar_ready),
      .rebuild_dram_ar      (count_ar),
      .dram_rebuild_r_valid (r_valid),
      .dram_rebuild_r       (r),
      .rebuild_dram_aw_valid(aw_valid),
      .rebuild_dram_aw_ready(aw_ready),
      .rebuild_dram_aw      (aw),
      .rebuild_dram_w_valid (w_valid),
      .rebuild_dram_w_ready (w_ready),
      .rebuild_dram_w       (w),
      .dram_rebuild_b_valid (b_valid),
      .dram_rebuild_b       (b)
  );

  assign model_xlt_valid = count_busy ? count_xlt_valid : xlt_req_valid;
  assign model_xlt = count_busy ? count_xlt : xlt_req;
  assign swap_xlt_ready = xlt_req_ready && !count_busy;
  assign count_xlt_ready = xlt_req_ready && count_busy;
  assign ar_valid = count_busy ? count_ar_valid : swap_ar_valid;
  assign ar = count_busy ? count_ar : swap_ar;
  assign swap_ar_ready = ar_ready && !count_busy;
  assign count_ar_ready = ar_ready && count_busy;

  tb_rebuild_xlt u_xlt (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(model_xlt_valid),
      .req_ready(xlt_req_ready),
      .req      (model_xlt),
      .rsp_valid(xlt_rsp_valid),
      .rsp      (xlt_rsp)
  );

  tb_rebuild_dram u_dram (
      .clk     (clk),
      .rst_n   (rst_n),
      .ar_valid(ar_valid),
      .ar_ready(ar_ready),
      .ar      (ar),
      .r_valid (r_valid),
      .r       (r),
      .aw_valid(aw_valid),
      .aw_ready(aw_ready),
      .aw      (aw),
      .w_valid (w_valid),
      .w_ready (w_ready),
      .w       (w),
      .b_valid (b_valid),
      .b       (b)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  function automatic void fail(string message);
    $error("%s", message);
    errors++;
  endfunction

  function automatic void seen(string name);
    case_seen[name] = case_seen.exists(name) ? case_seen[name] + 1 : 1;
  endfunction

  // PASSES
  // Within the token step and within the trim step, lookups and swaps visit the windows of map
  // pages in rising order, because a pass starts only once every swap of the pass before is done.
  // LPNs past the map go with the last window.
  localparam logic [2:0] TOKEN_STEP = 3'd1;  // STEP_TOKENS of the swap unit
  int unsigned window_high;
  int unsigned window_changes;
  bit tokens_step_q;

  always @(posedge clk) begin
    int unsigned window;
    if (!rst_n || start || (u_dut.step_q == TOKEN_STEP) != tokens_step_q) window_high = 0;
    tokens_step_q <= (u_dut.step_q == TOKEN_STEP);
    if (rst_n && xlt_req_valid && swap_xlt_ready) begin
      window = 32'(mm_lpn_mpn(xlt_req.lpn)) >> window_bits;
      if (window > (MAP_PAGES - 1) >> window_bits) window = (MAP_PAGES - 1) >> window_bits;
      if (window < window_high) begin
        fail($sformatf("LPN %0d of window %0d looked up after window %0d", xlt_req.lpn, window,
                       window_high));
      end else if (window > window_high) begin
        window_high = window;
        window_changes++;
      end
    end
  end

  always @(posedge clk) begin
    if (dropped) drop_pulses++;
  end

  // APPLIER MODEL
  // Answers the superblock state and the erase mark one cycle after the read. The mark is also
  // set on superblocks that the state already gives as erased.
  always @(posedge clk) begin
    sb_state <= '0;
    sb_erase_mark <= 1'b0;
    if (sb_read_valid || count_sb_read_valid) begin
      rebuild_sb_t state;
      int unsigned sb;
      sb = int'(count_sb_read_valid ? count_sb_read : sb_read);
      sb_erase_mark <= sb_reused(sb) || sb inside {6, 7, 14};
      state = '0;
      state.scan = sb_scanned(sb);
      if (sb == 15) state.state = RB_SB_RETIRED;
      else if (sb == 7) state.state = RB_SB_ERASING;
      else if (sb_erased(sb)) state.state = RB_SB_FREE;
      else if (sb == 12) state.state = RB_SB_CLOSED;
      else if (sb_scanned(sb)) state.state = RB_SB_OPEN;
      else if (sb == 5) state = '{scan: 1'b0, state: RB_SB_ERASING, stream: STREAM_MAP, default: '0};
      else state.state = RB_SB_CLOSED;
      sb_state <= state;
    end
  end

  // FLASH MODEL
  // One-slot token reads answered out of order after a random latency. Only slots outside the
  // scanned set should ever be read.
  flash_read_t flash_pending[$];
  longint unsigned flash_due[$];
  longint unsigned now = 0;

  always @(posedge clk) begin
    flash_ready <= ($urandom % 100) < flash_ready_percent;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flash_done_valid <= 1'b0;
      flash_done <= '0;
    end else begin
      int chosen;
      now++;
      if (flash_valid && flash_ready) begin
        int unsigned sb;
        sb = int'(flash_read.ppa) >> SLOT_BITS;
        flash_pending.push_back(flash_read);
        flash_due.push_back(now + 2 + $urandom % (flash_latency + 1));
        flash_reads++;
        if (sb_scanned(sb) || sb_erased(sb)) begin
          foreign_reads++;
          fail(
              $sformatf(
              "flash read of slot %h, whose superblock %0d is scanned or erased", flash_read.ppa, sb
              ));
        end
        if (flash_read.whole_page || flash_read.dest != READ_FRAME) begin
          fail($sformatf("token read of %h into frame %h", flash_read.ppa, flash_read.dest));
        end
      end
      flash_done_valid <= 1'b0;
      chosen = -1;
      foreach (flash_pending[index]) begin
        if (flash_due[index] <= now) begin
          chosen = index;
          break;
        end
      end
      if (chosen >= 0) begin
        ppa_t ppa;
        ppa = flash_pending[chosen].ppa;
        flash_done_valid <= 1'b1;
        flash_done.ctx   <= flash_pending[chosen].ctx;
        if (flash.exists(ppa)) begin
          flash_done.status <= flash[ppa].status;
          flash_done.token  <= flash[ppa].status == FS_OK ? flash[ppa].token : '0;
        end else begin
          flash_done.status <= FS_ERASED;
          flash_done.token  <= '0;
        end
        flash_pending.delete(chosen);
        flash_due.delete(chosen);
      end
    end
  end

  // SCENARIO HELPERS
  function automatic version_t new_version(version_t centre, int unsigned spread);
    version_t version;
    int unsigned attempts = 0;
    do begin
      version = centre - version_t'(spread) + version_t'($urandom % (2 * spread + 1));
      attempts++;

      // A crowded neighbourhood widens, since the scenarios of one round can use up a narrow one
      if (attempts % 1000 == 0) spread = spread * 2;
      if (attempts > 100000) $fatal(1, "no unused version within %0d of %0h", spread, centre);
    end while (used_version.exists(
        version
    ));
    used_version[version] = 1;
    return version;
  endfunction

  function automatic bit slot_taken(ppa_t ppa, bit plane_page);
    return used_slot.exists(ppa) || (plane_page && (used_slot.exists(ppa + 1) ||
        used_slot.exists(ppa + 2) || used_slot.exists(ppa + 3)));
  endfunction

  // A superblock that has no room left passes the draw on to the next one of its group, so a
  // draw can never spin for good
  function automatic ppa_t free_slot(int unsigned sb, bit plane_page);
    int unsigned group_base = sb < 6 ? 0 : (sb >= 8 && sb < 14) ? 8 : sb;
    int unsigned group_size = (sb < 6 || (sb >= 8 && sb < 14)) ? 6 : 1;
    ppa_t ppa;
    bit found = 0;
    for (int unsigned attempt = 0; attempt < 1024 && !found; attempt++) begin
      int unsigned slot = $urandom % SLOTS_PER_SB;
      if (plane_page) slot &= ~32'd3;
      ppa = ppa_t'((sb << SLOT_BITS) | slot);
      found = !slot_taken(ppa, plane_page);
    end
    for (int unsigned step = 0; step < group_size && !found; step++) begin
      int unsigned target = group_base + (sb - group_base + step) % group_size;
      for (int unsigned slot = 0; slot < SLOTS_PER_SB && !found; slot += plane_page ? 4 : 1) begin
        ppa = ppa_t'((target << SLOT_BITS) | slot);
        found = !slot_taken(ppa, plane_page);
      end
    end
    if (!found) $fatal(1, "no free slot left near superblock %0d", sb);
    used_slot[ppa] = 1;
    if (plane_page) begin
      used_slot[ppa+1] = 1;
      used_slot[ppa+2] = 1;
      used_slot[ppa+3] = 1;
    end
    return ppa;
  endfunction

  function automatic int unsigned random_sb(bit scanned);
    return scanned ? 8 + $urandom % 6 : $urandom % 6;
  endfunction

  function automatic void put_slot(ppa_t ppa, fs_status_e status, token_t token);
    flash[ppa] = '{status: status, token: token};
  endfunction

  function automatic void poke_word(longint unsigned address, logic [31:0] value);
    logic [255:0] line = u_dram.peek(address & ~64'd31);
    line[(address%32)*8+:32] = value;
    u_dram.poke(address & ~64'd31, line);
  endfunction

  function automatic void poke_entry(longint unsigned address, logic [127:0] value);
    logic [255:0] line = u_dram.peek(address & ~64'd31);
    line[(address%32)*8+:128] = value;
    u_dram.poke(address & ~64'd31, line);
  endfunction

  // RULE MODEL
  // The token of a slot comes from the scan when its superblock was scanned and from flash
  // otherwise, and a slot of a superblock erased in the replay counts as a slot of another LPN.
  // So does an unreadable slot of a superblock erased and opened again and still open at the cut.
  typedef enum {
    TARGET_SAME,
    TARGET_OTHER,
    TARGET_UNREAD
  } target_kind_e;

  function automatic target_kind_e target_of(ppa_t ppa, lpn_t lpn, output version_t version);
    int unsigned sb = int'(ppa) >> SLOT_BITS;
    version = '0;
    if (sb_erased(sb)) return TARGET_OTHER;
    if (!flash.exists(ppa) || flash[ppa].status == FS_ERASED) return TARGET_OTHER;
    if (flash[ppa].status != FS_OK) return sb_reused_open(sb) ? TARGET_OTHER : TARGET_UNREAD;
    if (flash[ppa].token.kind != TOKEN_DATA || flash[ppa].token.id != lpn) return TARGET_OTHER;
    version = flash[ppa].token.version;
    return TARGET_SAME;
  endfunction

  // A map page with a mark at or above its stamp, which turns every untouched LPN of it
  // uncorrectable
  function automatic bit page_marked(mpn_t page);
    logic [127:0] records[$] = {trim_list, rebuild_marks};
    foreach (records[index]) begin
      journal_unc_t unc = records[index][$bits(journal_unc_t)-1:0];
      if (journal_kind_e'(records[index][119:116]) inside {JR_UNC, JR_MAP_LOST} && unc.map &&
          mpn_t'(unc.id) == page && unc.version >= page_stamp[page])
        return 1;
    end
    return 0;
  endfunction

  // A slot outside the scan holds a write no newer than the stamp of its page, so a token or trim
  // above the stamp wins over it without a read
  function automatic bit outside_scan(entry_t entry);
    int unsigned sb = int'(entry.value) >> SLOT_BITS;
    return mm_entry_is_ppa(entry) && !sb_scanned(sb) && !sb_erased(sb);
  endfunction

  function automatic entry_t model_final(lpn_t lpn);
    entry_t entry = start_entry[lpn];
    version_t stamp = page_stamp[mm_lpn_mpn(lpn)];
    version_t threshold = stamp;
    bit every = 0;  // every token may win
    bit outside = outside_scan(entry);
    int best = -1;
    logic [127:0] records[$];
    version_t chosen = chosen_stamp.exists(mm_lpn_mpn(lpn)) ? chosen_stamp[mm_lpn_mpn(lpn)] : stamp;
    version_t target_version;
    // Step 5: the newest token that the first entry lets in wins, since each applied token only
    // lets newer ones in after it. A slot that cannot be read holds a write no newer than the
    // stamp of the copy that the map-page step chose.
    if (mm_entry_is_ppa(entry)) begin
      target_kind_e kind = target_of(entry.value, lpn, threshold);
      every = kind == TARGET_OTHER;
      if (kind == TARGET_UNREAD) threshold = chosen;
    end
    // A write-buffer index lets every token in
    if (entry.wb) every = 1;
    foreach (scanned_tokens[lpn][index]) begin
      version_t version = scanned_tokens[lpn][index].version;
      if (((every || version > threshold) || (outside && version > stamp)) &&
          (best < 0 || version > scanned_tokens[lpn][best].version)) begin
        best = index;
      end
    end
    if (best >= 0 && mm_entry_is_ppa(entry) && target_of(entry.value, lpn, target_version) ==
        TARGET_UNREAD)
      seen("token over an unreadable slot");
    if (best >= 0) entry = '{wb: 1'b0, value: scanned_slots[lpn][best]};
    // Step 6: kept trims and marks newer than the stamp, in journal order, and then the marks of
    // the map fills of the rebuild. Each wins unless the entry's slot is scanned and holds a newer
    // write of the LPN, or cannot be read and the trim is not newer than the stamp of the copy that
    // the map-page step chose. A lost map page marks every LPN of its page.
    records = {trim_list, rebuild_marks};
    foreach (records[index]) begin
      logic [127:0] record = records[index];
      journal_kind_e kind = journal_kind_e'(record[119:116]);
      journal_trim_t trim = record[$bits(journal_trim_t)-1:0];
      journal_unc_t unc = record[$bits(journal_unc_t)-1:0];
      lpn_t subject = kind == JR_TRIM ? trim.lpn : lpn_t'(unc.id);
      version_t version = kind == JR_TRIM ? trim.version : unc.version;
      version_t target_version;
      // A map-page mark is a mark of every LPN of its page, and one that equals the stamp is
      // still applied
      if (kind inside {JR_UNC, JR_MAP_LOST} && unc.map) begin
        if (mm_lpn_mpn(lpn) != mpn_t'(unc.id) || version < stamp) continue;
      end else if (subject != lpn || version <= stamp) begin
        continue;
      end
      if (mm_entry_is_ppa(entry) && !outside_scan(entry)) begin
        target_kind_e target = target_of(entry.value, lpn, target_version);
        bit page_mark = kind != JR_TRIM && unc.map;
        if (target == TARGET_UNREAD) begin
          if (page_mark ? version < chosen : version <= chosen) begin
            seen("trim kept by an unreadable slot");
            continue;
          end
          seen("trim over an unreadable slot");
        end
        if (target == TARGET_SAME && target_version > version) continue;
      end
      entry = kind == JR_TRIM ? MM_ENTRY_UNMAPPED : MM_ENTRY_UNC;
    end
    return entry;
  endfunction

  // ROUND SETUP
  bit map_marked;  // the trim list of the round holds a map-page mark

  task automatic setup_round();
    flash.delete();
    lpns.delete();
    start_entry.delete();
    expected.delete();
    page_stamp.delete();
    page_copy.delete();
    directory_word.delete();
    scanned_tokens.delete();
    scanned_slots.delete();
    trim_list.delete();
    used_version.delete();
    used_slot.delete();
    u_xlt.map.delete();
    u_xlt.interfere_entry.delete();
    version_base += 100000;

    // Directory copies and their stamps. A page without a readable copy, and a lost page, take
    // the stamp of the start record, which falls among the token versions of the pages.
    start_stamp = version_base + version_t'($unsigned($random(stamp_seed)) % (MAP_PAGES * 1000));
    for (int unsigned page = 0; page < MAP_PAGES; page++) begin
      int unsigned pick = $urandom % 10;
      version_t stamp = new_version(version_base + page * 1000, 5);
      logic [31:0] word;
      page_copy[page] = pick;
      if (pick < 7) begin
        // A copy in a scanned superblock, or in an older one read from flash
        ppa_t copy = free_slot(random_sb(pick < 4), 1);
        put_slot(copy, FS_OK, '{kind: TOKEN_MAP, id: lpn_t'(page), version: stamp});
        word = 32'(copy);
        page_stamp[page] = stamp;
        seen(pick < 4 ? "copy scanned" : "copy in flash");
      end else if (pick == 7) begin
        ppa_t copy = free_slot(random_sb(0), 1);
        put_slot(copy, FS_UNCORRECTABLE, '0);
        word = 32'(copy);
        page_stamp[page] = start_stamp;
        seen("copy unreadable");
      end else if (pick == 8) begin
        word = 32'h7FFF_FFFF;
        page_stamp[page] = '0;
        seen("no copy");
      end else begin
        word = 32'h7FFF_FFFE;
        page_stamp[page] = start_stamp;
        seen("lost page");
      end
      poke_word(DIR_BASE + page * 4, word);
      directory_word[page] = word;
    end

    // Copies that the map-page step chose. A page keeps zero where the step kept the copy that
    // the replay names, and otherwise the token of the newer copy, whose stamp falls among the
    // trim versions of the page.
    chosen_stamp.delete();
    for (int unsigned page = 0; page < MAP_PAGES; page++) begin
      logic [127:0] entry = '0;
      if ($urandom % 2 == 0) begin
        chosen_stamp[page] = new_version(version_base + page * 1000 + 20, 30);
        entry[$bits(token_t)-1:0] = token_t'{
            kind: TOKEN_MAP, id: lpn_t'(page), version: chosen_stamp[page]};
        seen("chosen copy");
      end
      poke_entry(CHOSEN_BASE + page * 16, entry);
    end

    // LPNs, each with its first entry, scanned tokens and trims
    for (int unsigned page = 0; page < MAP_PAGES; page++) begin
      for (int unsigned index = 0; index < LPNS_PER_PAGE; index++) begin
        lpn_t lpn = lpn_t'(page * 4096 + index * 7);
        version_t stamp = version_base + page * 1000;
        int unsigned tokens = $urandom % 4;
        int unsigned pick = $urandom % (12 + relocate_weight);
        // A page without a readable copy loads as unmapped if never written, and uncorrectable
        // otherwise
        if (page_copy[page] >= 7) pick = page_copy[page] == 8 ? 0 : 1;
        lpns.push_back(lpn);
        scanned_tokens[lpn] = {};
        scanned_slots[lpn]  = {};
        case (pick)
          0: begin
            start_entry[lpn] = MM_ENTRY_UNMAPPED;
            seen("first entry unmapped");
          end
          1: begin
            start_entry[lpn] = MM_ENTRY_UNC;
            seen("first entry uncorrectable");
          end
          2: begin
            start_entry[lpn] = '{wb: 1'b1, value: ppa_t'($urandom % 1024)};
            seen("first entry in the write buffer");
          end
          3, 4: begin
            // An older write of the LPN outside the scanned set
            ppa_t old = free_slot(random_sb(0), 0);
            put_slot(old, FS_OK,
                     '{kind: TOKEN_DATA, id: lpn, version: new_version(stamp - 50, 40)});
            start_entry[lpn] = '{wb: 1'b0, value: old};
            seen("older write in flash");
          end
          5: begin
            // A slot that now holds another LPN
            ppa_t old = free_slot(random_sb(0), 0);
            put_slot(old, FS_OK,
                     '{kind: TOKEN_DATA, id: lpn + 1, version: new_version(stamp, 40)});
            start_entry[lpn] = '{wb: 1'b0, value: old};
            seen("slot of another LPN");
          end
          6: begin
            ppa_t old = free_slot(random_sb(0), 0);
            put_slot(old, FS_ERASED, '0);
            start_entry[lpn] = '{wb: 1'b0, value: old};
            seen("slot reads erased");
          end
          7: begin
            ppa_t old = free_slot(random_sb(0), 0);
            put_slot(old, FS_UNCORRECTABLE, '0);
            start_entry[lpn] = '{wb: 1'b0, value: old};
            seen("slot reads uncorrectable");
          end
          8: begin
            // A write of the LPN in a scanned superblock, which the scan reports as a token too
            ppa_t   old = free_slot(random_sb(1), 0);
            token_t token = '{kind: TOKEN_DATA, id: lpn, version: new_version(stamp - 20, 15)};
            put_slot(old, FS_OK, token);
            scanned_tokens[lpn].push_back(token);
            scanned_slots[lpn].push_back(old);
            start_entry[lpn] = '{wb: 1'b0, value: old};
            seen("scanned write");
          end
          9: begin
            ppa_t old = free_slot(random_sb(1), 0);
            fs_status_e status = ($urandom % 2) ? FS_ERASED : FS_UNCORRECTABLE;
            put_slot(old, status, '0);
            start_entry[lpn] = '{wb: 1'b0, value: old};
            seen("scanned slot unreadable or erased");
            if (int'(old) >> SLOT_BITS == 12 && status == FS_UNCORRECTABLE)
              seen("unreadable slot of a superblock closed again");
          end
          10: begin
            // Relocated by GC after the checkpoint, and the victim erased and opened again, with
            // the program of the old slot cut in the new fill (DR-20)
            ppa_t   old = free_slot(13, 0);
            ppa_t   moved = free_slot(8 + $urandom % 5, 0);
            token_t token = '{kind: TOKEN_DATA, id: lpn, version: new_version(stamp - 30, 20)};
            put_slot(old, FS_UNCORRECTABLE, '0);
            put_slot(moved, FS_OK, token);
            scanned_tokens[lpn].push_back(token);
            scanned_slots[lpn].push_back(moved);
            start_entry[lpn] = '{wb: 1'b0, value: old};
            seen("relocated from a superblock opened again");
          end
          default: begin
            // Relocated by GC after the checkpoint with its version, and the victim erased in
            // the replay while its data is still in flash (DR-20)
            int unsigned pick_sb = $urandom % 4;
            ppa_t   old = free_slot(pick_sb == 0 ? 15 : pick_sb == 1 ? 14 : 6 + $urandom % 2, 0);
            ppa_t   moved = free_slot(random_sb(1), 0);
            token_t token = '{kind: TOKEN_DATA, id: lpn, version: new_version(stamp - 30, 20)};
            put_slot(old, FS_OK, token);
            put_slot(moved, FS_OK, token);
            scanned_tokens[lpn].push_back(token);
            scanned_slots[lpn].push_back(moved);
            start_entry[lpn] = '{wb: 1'b0, value: old};
            seen("relocated");
          end
        endcase
        for (int unsigned count = 0; count < tokens; count++) begin
          ppa_t   slot = free_slot(random_sb(1), 0);
          token_t token = '{kind: TOKEN_DATA, id: lpn, version: new_version(stamp, 60)};
          put_slot(slot, FS_OK, token);
          scanned_tokens[lpn].push_back(token);
          scanned_slots[lpn].push_back(slot);
        end
        u_xlt.map[lpn] = start_entry[lpn];
      end
    end

    // Trim list in journal order, with at most one map-page mark in a round, because a mark
    // turns into one swap for each of the 4,096 LPNs of its page
    map_marked = 0;
    for (int unsigned count = 0; count < lpns.size() * trim_weight / 4; count++) begin
      lpn_t lpn = lpns[$urandom%lpns.size()];
      version_t version = new_version(version_base + mm_lpn_mpn(lpn) * 1000, 60);
      logic [127:0] record = '0;
      int unsigned pick = $urandom % 8;
      if (pick == 7 && (map_marked || $urandom % 64 != 0)) pick = 6;
      if (pick == 7) map_marked = 1;
      if (pick < 5) begin
        record[119:116] = JR_TRIM;
        record[$bits(journal_trim_t)-1:0] = journal_trim_t'{lpn: lpn, version: version};
      end else begin
        record[119:116] = JR_UNC;
        record[$bits(journal_unc_t)-1:0] = journal_unc_t'{
            map: pick == 7, id: pick == 7 ? 31'(mm_lpn_mpn(lpn)) : 31'(lpn), version: version};
      end
      trim_list.push_back(record);
    end
    // A lost page with its version among the token versions of the page, so that older tokens
    // must turn uncorrectable and newer ones stay
    if (lost_percent > 0 && !map_marked && $urandom % 100 < lost_percent) begin
      for (int unsigned page = 0; page < MAP_PAGES && !map_marked; page++) begin
        logic [127:0] record = '0;
        if (page_copy[page] != 9) continue;
        record[119:116] = JR_MAP_LOST;
        record[$bits(journal_unc_t)-1:0] = journal_unc_t'{
            map: 1'b1, id: 31'(page), version: new_version(version_base + page * 1000, 60)};
        trim_list.push_back(record);
        map_marked = 1;
        seen("lost page marked");
      end
    end
    // Records lie in the journal in the order of their versions
    trim_list.sort() with (item[47:0]);
    foreach (trim_list[index]) begin
      trim_list[index][115:96] = journal_seq_t'(index);
      poke_entry(REBUILD_BASE + index * 16, trim_list[index]);
    end
    trim_count = journal_seq_t'(trim_list.size());

    // Records after the head in the journal layout, an open and then at times the mark of a map
    // fill above every version of the round, ended by a record of the lap before. The run may wrap
    // at the end of the journal. A quarter of the marks are torn, with a bad check, and must end
    // the run unapplied.
    rebuild_marks.delete();
    head_slot = ($urandom % 4 == 0) ? journal_seq_t'(JOURNAL_RECORDS - 1) :
        journal_seq_t'($urandom % JOURNAL_RECORDS);
    head_seq = journal_seq_t'($urandom);
    for (int unsigned k = 0; k < 3; k++) begin
      logic [127:0] record = '0;
      logic [127:0] journal = '0;
      bit torn = 0;
      longint unsigned slot = (longint'(head_slot) + k) % JOURNAL_RECORDS;
      if (k == 0) begin
        record[119:116] = JR_SB_OPEN;
        record[40:0] = 41'($urandom);
      end else if (k == 1 && !map_marked && $urandom % 100 < rebuild_mark_percent) begin
        mpn_t page = mpn_t'($urandom % MAP_PAGES);
        record[119:116] = JR_UNC;
        record[$bits(journal_unc_t)-1:0] = journal_unc_t'{
            map: 1'b1, id: 31'(page), version: version_base + 99000};
        torn = $urandom % 4 == 0;
        if (torn) begin
          seen("torn mark after the head");
        end else begin
          rebuild_marks.push_back(record);
          map_marked = 1;
          seen("map fill marked in the rebuild");
        end
      end else begin
        record[119:116] = JR_SB_CLOSE;
      end
      record[115:96] = k == 2 ? head_seq + journal_seq_t'(k) - journal_seq_t'(JOURNAL_RECORDS) :
          head_seq + journal_seq_t'(k);
      journal = {record[119:0], 8'h00};
      journal[7:0] = tb_rebuild_ref_pkg::record_crc(journal) ^ (torn ? 8'h01 : 8'h00);
      poke_entry(JOURNAL_BASE + slot * 16, journal);
    end

    // Damaged tokens whose LPN lies past the map, the last one at the highest LPN
    for (int unsigned count = 0; count < past_map_count; count++) begin
      lpn_t lpn = (count == past_map_count - 1) ? lpn_t'(32'h7FFF_FFFF) :
          lpn_t'(LOGICAL_PAGES + $urandom % (32'h7FFF_FFFF - LOGICAL_PAGES));
      put_slot(free_slot(random_sb(1), 0), FS_OK,
               '{kind: TOKEN_DATA, id: lpn, version: new_version(version_base, 60)});
      past_map_planted++;
    end

    // Token table of the scanned superblocks. Slots with nothing read erased.
    for (int unsigned sb = 8; sb <= 14; sb++) begin
      for (int unsigned slot = 0; slot < SLOTS_PER_SB; slot++) begin
        ppa_t ppa = ppa_t'((sb << SLOT_BITS) | slot);
        logic [127:0] entry = '0;
        if (flash.exists(ppa)) begin
          entry[$bits(token_t)+:3] = flash[ppa].status;
          if (flash[ppa].status == FS_OK) entry[$bits(token_t)-1:0] = flash[ppa].token;
        end else if ($urandom % 4 == 0) begin
          // A pad or summary slot of an open superblock
          entry[$bits(token_t)-1:0] = token_t'{kind: ($urandom % 2) ? TOKEN_PAD : TOKEN_SUMMARY,
                                               id: lpn_t'($urandom), version: '0};
          put_slot(ppa, FS_OK, entry[$bits(token_t)-1:0]);
        end else begin
          entry[$bits(token_t)+:3] = FS_ERASED;
        end
        poke_entry(TABLE_BASE + ((longint'(scan_index(sb)) << SLOT_BITS) | slot) * 16, entry);
      end
    end

    // Expected map, and the interfering swaps that stand for another token winning first
    foreach (lpns[index]) begin
      lpn_t lpn = lpns[index];
      expected[lpn] = model_final(lpn);
      if (scanned_tokens[lpn].size() > 0 && ($urandom % 100) < interfere_percent) begin
        int unsigned pick = $urandom % scanned_tokens[lpn].size();
        entry_t entry = '{wb: 1'b0, value: scanned_slots[lpn][pick]};
        // Only a token that the rule would apply at some point may get there first
        if (interference_allowed(lpn, pick)) u_xlt.interfere_entry[lpn] = entry;
      end
    end
  endtask

  // An interfering swap installs a token that the model would also install on the way to its
  // result, so the expected map does not change.
  function automatic bit interference_allowed(lpn_t lpn, int unsigned pick);
    entry_t   entry = start_entry[lpn];
    version_t version = scanned_tokens[lpn][pick].version;
    version_t target;
    if (!mm_entry_is_ppa(entry)) return version > page_stamp[mm_lpn_mpn(lpn)];
    case (target_of(
        entry.value, lpn, target
    ))
      TARGET_OTHER: return 1;
      TARGET_SAME: return version > target;
      default: return 0;
    endcase
  endfunction

  // VALID COUNTS
  // The recount leaves out a slot in a superblock erased in the replay, and one in a superblock
  // opened again that holds no token of the LPN. The swaps must move the counts of the first map
  // into those of the final one, sending no decrement for a slot that was left out.
  function automatic bit counted_slot(lpn_t lpn, entry_t entry);
    ppa_t ppa = entry.value;
    int unsigned sb = int'(ppa) >> SLOT_BITS;
    if (!mm_entry_is_ppa(entry) || sb_erased(sb)) return 0;
    if (!sb_reused(sb)) return 1;
    if (!flash.exists(ppa) || flash[ppa].status == FS_ERASED) return 0;
    if (flash[ppa].status != FS_OK) return !sb_reused_open(sb);
    return flash[ppa].token.kind == TOKEN_DATA && flash[ppa].token.id == lpn;
  endfunction

  int ledger[BLOCKS];

  function automatic void open_ledger();
    foreach (ledger[block]) ledger[block] = 0;
    foreach (u_xlt.map[lpn]) begin
      if (counted_slot(lpn, u_xlt.map[lpn])) ledger[block_of(u_xlt.map[lpn].value)]++;
    end
    u_xlt.changes.delete();
  endfunction

  function automatic void close_ledger(int unsigned round);
    int tally[BLOCKS];
    foreach (u_xlt.changes[index]) begin
      xlt_req_t change = u_xlt.changes[index];
      bit counted = counted_slot(change.lpn, change.expected);
      if (change.op == XOP_CAS && mm_entry_is_ppa(change.expected) && change.uncounted == counted) begin
        fail($sformatf("round %0d: swap of LPN %0d from %h marks the slot uncounted %0d", round,
                       change.lpn, change.expected, change.uncounted));
      end
      if (counted) ledger[block_of(change.expected.value)]--;
      if (mm_entry_is_ppa(change.value)) ledger[block_of(change.value.value)]++;
      if (change.op == XOP_CAS && mm_entry_is_ppa(change.expected) && !counted)
        seen("swap over an uncounted slot");
    end
    foreach (tally[block]) tally[block] = 0;
    foreach (u_xlt.map[lpn]) begin
      if (counted_slot(lpn, u_xlt.map[lpn])) tally[block_of(u_xlt.map[lpn].value)]++;
    end
    foreach (tally[block]) begin
      if (ledger[block] != tally[block]) begin
        fail($sformatf("round %0d: the swaps leave block %0d at %0d, the final map counts %0d",
                       round, block, ledger[block], tally[block]));
      end
    end
  endfunction

  task automatic check_round(int unsigned round);
    close_ledger(round);
    foreach (lpns[index]) begin
      lpn_t   lpn = lpns[index];
      entry_t final_entry = u_xlt.entry_of(lpn);
      if (final_entry != expected[lpn]) begin
        fail($sformatf(
             "round %0d: LPN %0d ends at %h, expected %h (started at %h, %0d tokens)",
             round,
             lpn,
             final_entry,
             expected[lpn],
             start_entry[lpn],
             scanned_tokens[lpn].size()
             ));
      end
      if (final_entry != start_entry[lpn]) seen("entry changed");
      if (final_entry == MM_ENTRY_UNMAPPED && start_entry[lpn] != MM_ENTRY_UNMAPPED)
        seen("trimmed");
      if (final_entry == MM_ENTRY_UNC && start_entry[lpn] != MM_ENTRY_UNC) seen("marked");
    end
    foreach (u_xlt.map[lpn]) begin
      if (expected.exists(lpn)) continue;
      if (!page_marked(mm_lpn_mpn(lpn))) begin
        fail($sformatf("round %0d: LPN %0d was touched", round, lpn));
      end else if (u_xlt.map[lpn] != MM_ENTRY_UNC) begin
        fail($sformatf("round %0d: LPN %0d of a marked map page ends at %h", round, lpn,
                       u_xlt.map[lpn]));
      end else begin
        seen("map page marked");
      end
    end
    foreach (u_xlt.lookups_of[lpn]) begin
      if (lpn >= LOGICAL_PAGES) fail($sformatf("round %0d: lookup of LPN 0x%0h", round, lpn));
    end
  endtask

  // RECOUNT
  // Block b is superblock b / 4 and die b mod 4 at this geometry. Every counted entry counts one
  // and every directory copy four.
  function automatic int unsigned block_of(ppa_t ppa);
    return (int'(ppa) >> SLOT_BITS) * CHANNELS * WAYS * PLANES + ((int'(ppa) >> 2) % (CHANNELS * WAYS));
  endfunction

  task automatic run_recount(int unsigned round);
    int unsigned tally[BLOCKS];
    logic [52:0] kept[BLOCKS];
    longint unsigned total = 0;
    longint unsigned expected_total = 0;
    int unsigned done_pulses = 0;
    foreach (tally[block]) tally[block] = 0;
    foreach (u_xlt.map[lpn]) begin
      if (counted_slot(lpn, u_xlt.map[lpn])) tally[block_of(u_xlt.map[lpn].value)]++;
    end
    foreach (directory_word[page]) begin
      if (mm_entry_is_ppa(entry_t'(directory_word[page]))) begin
        tally[block_of(ppa_t'(directory_word[page]))] += 4;
      end
    end
    for (int unsigned block = 0; block < BLOCKS; block++) begin
      logic [255:0] line = u_dram.peek(BLK_BASE + (block / 4) * 32);
      logic [ 63:0] entry = {$urandom, $urandom};
      line[(block%4)*64+:64] = entry;
      kept[block] = entry[52:0];
      u_dram.poke(BLK_BASE + (block / 4) * 32, line);
      expected_total += tally[block];
    end
    @(posedge clk);
    count_start <= 1'b1;
    @(posedge clk);
    count_start <= 1'b0;
    for (int unsigned cycle = 0; cycle < 2000000; cycle++) begin
      @(posedge clk);
      if (count_done) done_pulses++;
      if (done_pulses > 0 && !count_busy) break;
    end
    repeat (5) @(posedge clk);
    if (done_pulses != 1) fail($sformatf("round %0d: %0d recount done pulses", round, done_pulses));
    if (!u_xlt.quiet() || !u_dram.quiet())
      fail($sformatf("round %0d: recount traffic left", round));
    for (int unsigned block = 0; block < BLOCKS; block++) begin
      logic [255:0] line = u_dram.peek(BLK_BASE + (block / 4) * 32);
      logic [ 63:0] entry = line[(block%4)*64+:64];
      total += entry[63:53];
      if (entry[63:53] != tally[block] || entry[52:0] != kept[block]) begin
        fail($sformatf(
             "round %0d: block %0d entry %h, expected count %0d over %h",
             round,
             block,
             entry,
             tally[block],
             kept[block]
             ));
      end
    end
    if (total != expected_total) begin
      fail($sformatf("round %0d: counts sum to %0d, expected %0d", round, total, expected_total));
    end
    seen("recounted");
  endtask

  // TEST
  initial begin
    longint unsigned limit;
    int unsigned done_pulses;
    if (!$value$plusargs("test=%s", test)) test = "unnamed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 4;
    if (!$value$plusargs("interfere=%d", interfere_percent)) interfere_percent = 0;
    if (!$value$plusargs("relocate=%d", relocate_weight)) relocate_weight = 2;
    if (!$value$plusargs("trims=%d", trim_weight)) trim_weight = 2;
    if (!$value$plusargs("lost=%d", lost_percent)) lost_percent = 0;
    if (!$value$plusargs("rebuild_marks=%d", rebuild_mark_percent)) rebuild_mark_percent = 0;
    if (!$value$plusargs("past_map=%d", past_map_count)) past_map_count = 0;
    if (!$value$plusargs("flash_ready=%d", flash_ready_percent)) flash_ready_percent = 100;
    if (!$value$plusargs("flash_latency=%d", flash_latency)) flash_latency = 80;
    if (!$value$plusargs("window_bits=%d", window_bits)) window_bits = 31;
    if (!$value$plusargs("xlt_ready=%d", u_xlt.ready_percent)) u_xlt.ready_percent = 100;
    if (!$value$plusargs("xlt_latency=%d", u_xlt.latency_max)) u_xlt.latency_max = 40;
    if (!$value$plusargs("ar_ready=%d", u_dram.ar_ready_percent)) u_dram.ar_ready_percent = 100;
    if (!$value$plusargs("r_gap=%d", u_dram.r_gap_percent)) u_dram.r_gap_percent = 0;
    if (!$value$plusargs("read_latency=%d", u_dram.read_latency)) u_dram.read_latency = 40;
    process::self().srandom(seed);
    stamp_seed = int'(seed);
    version_base = 48'h1000_0000;
    past_map_planted = 0;
    drop_pulses = 0;
    start = 1'b0;
    count_start = 1'b0;
    trim_count = '0;
    recount = $test$plusargs("recount");

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    for (int unsigned round = 0; round < rounds; round++) begin
      setup_round();
      open_ledger();
      @(posedge clk);
      start <= 1'b1;
      @(posedge clk);
      start <= 1'b0;
      done_pulses = 0;
      limit = 2000000;
      for (longint unsigned cycle = 0; cycle < limit; cycle++) begin
        @(posedge clk);
        if (done) done_pulses++;
        if (done_pulses > 0 && !busy) break;
      end
      repeat (5) @(posedge clk);
      if (done_pulses != 1) fail($sformatf("round %0d: %0d done pulses", round, done_pulses));
      if (!u_xlt.quiet() || flash_pending.size() > 0 || !u_dram.quiet()) begin
        fail($sformatf("round %0d: traffic left after done", round));
      end
      check_round(round);
      if (recount) run_recount(round);
    end

    $display("%s: %0d lookups, %0d swaps, %0d won, %0d lost, %0d flash reads", test, u_xlt.lookups,
             u_xlt.swaps, u_xlt.swaps_won, u_xlt.swaps - u_xlt.swaps_won, flash_reads);
    foreach (case_seen[name]) $display("  %s: %0d", name, case_seen[name]);
    $display("%s: %0d tokens past the map planted, %0d dropped", test, past_map_planted,
             drop_pulses);
    if (drop_pulses != past_map_planted) fail("dropped tokens differ from those planted");
    $display("%s: %0d changes of window in the lookups", test, window_changes);
    if (32'(window_bits) < $clog2(MAP_PAGES) && window_changes == 0) begin
      fail("every lookup fell in the first window");
    end
    if (interfere_percent > 0 && u_xlt.swaps == u_xlt.swaps_won) fail("no swap was lost");
    if (flash_reads == 0) fail("no slot was read from flash");
    if (!case_seen.exists("entry changed")) fail("no entry changed");
    if ($test$plusargs("every_case")) begin
      string cases[$] = '{
          "first entry unmapped",
          "first entry uncorrectable",
          "first entry in the write buffer",
          "older write in flash",
          "slot of another LPN",
          "slot reads erased",
          "slot reads uncorrectable",
          "scanned write",
          "scanned slot unreadable or erased",
          "relocated",
          "relocated from a superblock opened again",
          "copy scanned",
          "copy in flash",
          "copy unreadable",
          "no copy",
          "lost page",
          "chosen copy",
          "trim over an unreadable slot",
          "trim kept by an unreadable slot",
          "token over an unreadable slot",
          "swap over an uncounted slot",
          "unreadable slot of a superblock closed again"
      };
      foreach (cases[index]) begin
        if (!case_seen.exists(cases[index])) fail($sformatf("case never drawn: %s", cases[index]));
      end
    end
    if (trim_weight > 0 && (!case_seen.exists("trimmed") || !case_seen.exists("marked"))) begin
      fail("no trim or no mark took effect");
    end
    if (lost_percent > 0 && !case_seen.exists("lost page marked")) fail("no lost page was marked");
    if (rebuild_mark_percent > 0 && (!case_seen.exists("map fill marked in the rebuild") ||
                                     !case_seen.exists("torn mark after the head")))
      fail("no map fill of the rebuild was marked, or no mark was torn");
    errors += u_xlt.errors + u_dram.errors + u_dut.u_chk.failures;
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule
