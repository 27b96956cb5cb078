// Rebuild-sequence bench: random journals and flash contents rebuilt and checked against a model.
module tb_rebuild_seq
  import mm_pkg::*;
  import tb_rebuild_ref_pkg::*;
#(
    parameter int unsigned MAP_PAGES = 64
);

  localparam int unsigned CHANNELS = 4;
  localparam int unsigned WAYS = 2;
  localparam int unsigned PLANES = 2;
  localparam int unsigned SUPERBLOCKS = 64;
  localparam int unsigned DIES = CHANNELS * WAYS;
  localparam int unsigned ENTRIES_PER_SB = DIES * PLANES;
  localparam int unsigned BLOCKS = SUPERBLOCKS * ENTRIES_PER_SB;
  localparam int unsigned PAGES_PER_BLOCK = 4;
  localparam int unsigned LOGICAL_PAGES = MAP_PAGES * MM_ENTRIES_PER_MAP_PAGE;
  localparam int unsigned SLOTS_PER_SB = PAGES_PER_BLOCK * DIES * PLANES * 4;
  localparam int unsigned DIR_SLOTS = (MAP_PAGES * 4 + 4095) / 4096;
  localparam int unsigned BLK_SLOTS = (SUPERBLOCKS * ENTRIES_PER_SB * 8 + 4095) / 4096;
  localparam int unsigned SB_PAGE_SLOTS = DIES * PLANES * 4;
  localparam int unsigned COPY_OFFSET = (BLK_SLOTS + SB_PAGE_SLOTS - 1) / SB_PAGE_SLOTS *
      SB_PAGE_SLOTS;  // second copy of the block table
  localparam int unsigned FIRST_COPY = DIR_SLOTS + COPY_OFFSET;
  localparam int unsigned READ_SLOTS = DIR_SLOTS + BLK_SLOTS;  // read unless lost
  localparam int unsigned IMAGE_SLOTS = FIRST_COPY + BLK_SLOTS;
  localparam longint unsigned FRAMES_SIZE = 64'd1 << 20;
  localparam int unsigned NO_IMAGE = 32'h7FFF_FFFF;
  localparam int unsigned LOST = 32'h7FFF_FFFE;
  localparam int unsigned HOT_LPNS = 512;  // LPNs that many scanned tokens share
  localparam int unsigned COPY_PAGES = (MAP_PAGES < 64) ? MAP_PAGES : 64;  // pages with copies

  logic clk;
  logic rst_n;
  cfg_t cfg;
  logic start;
  logic busy;
  logic done;
  logic rebuild_busy;
  logic ckpt_lent;
  logic mshr_hold;
  logic mshr_writeback;
  logic mshr_writeback_done;
  int unsigned writeback_requests;
  rebuild_result_t result;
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
  logic sched_read_valid;
  logic sched_read_ready;
  flash_read_t sched_read;
  logic read_done_valid;
  flash_read_done_t read_done;
  logic blk_load;
  logic blk_load_done;
  logic ckpt_head_set;
  rebuild_head_t ckpt_head;
  logic version_set;
  version_t version;
  logic xlt_req_valid;
  logic xlt_req_ready;
  xlt_req_t xlt_req;
  logic xlt_rsp_valid;
  xlt_rsp_t xlt_rsp;
  logic gtd_format;
  logic gtd_format_done;
  logic blk_format;
  logic blk_format_done;
  logic sb_read_valid;
  sb_t sb_read;
  rebuild_sb_t sb_state;
  logic sb_erased;

  // SETTINGS
  string test;
  int unsigned seed;
  int unsigned journals;
  int unsigned size_fixed;
  bit size_random;
  longint unsigned records_min;
  longint unsigned records_max;
  int unsigned format_latency;
  int unsigned min_roots;
  int unsigned min_formats;
  int unsigned min_errors;
  int unsigned min_damaged;
  int unsigned bad_image_percent;
  int unsigned stale_image_percent;
  int unsigned min_stale_images;
  int unsigned erased_percent;
  int unsigned map_percent;
  int unsigned unc_percent;
  int unsigned flash_latency;
  int unsigned read_ready_percent;
  int unsigned min_images;
  int unsigned min_bad_images;
  int unsigned min_copy_reads;
  int unsigned min_tables_lost;
  int unsigned min_duplicates;
  int unsigned min_map_changes;

  // MODELS
  journal_writer writer;
  apply_model reference;
  swap_model rule;
  int unsigned slots;
  bit expect_format;

  // FLASH MODEL
  // Slots that were never programmed read erased.
  token_t flash_token[int unsigned];
  bit flash_unc[int unsigned];
  logic [MM_DRAM_DATA_W-1:0] flash_frame[int unsigned][];
  int unsigned flash_reads[int unsigned];  // token reads of each PPA into the scratch frame

  // EXPECTED SCAN
  bit scanned[SUPERBLOCKS];
  int unsigned scan_index[SUPERBLOCKS];
  int unsigned scan_count;
  longint unsigned tables_base;
  longint unsigned token_base;
  logic [111:0] expect_list[$];
  version_t expect_version;
  longint unsigned copy_base;  // of the directory copy in the rebuild region

  // COUNTS
  int unsigned errors = 0;
  int unsigned roots_seen = 0;
  int unsigned probe_marks = 0;  // superblocks that the probe found erased
  int unsigned formats_seen = 0;
  int unsigned errors_seen = 0;
  longint unsigned events_applied = 0;
  longint unsigned lines_checked = 0;
  int unsigned gtd_formats = 0;
  int unsigned blk_formats = 0;
  int unsigned images_seen = 0;
  int unsigned bad_images_seen = 0;
  int unsigned stale_images_seen = 0;
  int unsigned image_reads_sent = 0;
  int unsigned table_answers = 0;
  int unsigned copy_reads = 0;  // reads of second block-table copies
  int unsigned table_slots_bad = 0;  // first block-table copies made bad
  int unsigned table_copies_bad = 0;  // and their copies as well
  int unsigned duplicates_seen = 0;
  int unsigned map_changes = 0;
  int unsigned map_copies_seen = 0;
  int unsigned tokens_dropped = 0;
  longint unsigned tokens_checked = 0;
  int unsigned loads = 0;
  int unsigned head_sets = 0;
  int unsigned version_sets = 0;
  longint unsigned lpns_checked = 0;
  longint unsigned entries_swapped = 0;
  longint unsigned entries_trimmed = 0;
  longint unsigned counts_checked = 0;
  rebuild_head_t head_seen;
  entry_t map_at_load[lpn_t];  // the map the recount saw
  bit handed_over = 0;
  longint unsigned lookups_before = 0;
  longint unsigned swaps_before = 0;
  bit loaded = 0;
  version_t version_seen;

  mm_rebuild #(
      .CHANNELS       (CHANNELS),
      .WAYS           (WAYS),
      .PLANES         (PLANES),
      .PAGES_PER_BLOCK(PAGES_PER_BLOCK),
      .SUPERBLOCKS    (SUPERBLOCKS),
      .LOGICAL_PAGES  (LOGICAL_PAGES)
  ) u_dut (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .cfg                          (cfg),
      .rebuild_base                 (MM_DRAM_ADDR_W'(REBUILD_BASE)),
      .csr_rebuild_start            (start),
      .rebuild_csr_busy             (busy),
      .rebuild_csr_done             (done),
      .rebuild_csr_result           (result),
      .rebuild_busy                 (rebuild_busy),
      .rebuild_ckpt_lent            (ckpt_lent),
      .rebuild_mshr_hold            (mshr_hold),
      .rebuild_mshr_writeback       (mshr_writeback),
      .mshr_rebuild_writeback_done  (mshr_writeback_done),
      .rebuild_dram_ar_valid        (ar_valid),
      .rebuild_dram_ar_ready        (ar_ready),
      .rebuild_dram_ar              (ar),
      .dram_rebuild_r_valid         (r_valid),
      .dram_rebuild_r               (r),
      .rebuild_dram_aw_valid        (aw_valid),
      .rebuild_dram_aw_ready        (aw_ready),
      .rebuild_dram_aw              (aw),
      .rebuild_dram_w_valid         (w_valid),
      .rebuild_dram_w_ready         (w_ready),
      .rebuild_dram_w               (w),
      .dram_rebuild_b_valid         (b_valid),
      .dram_rebuild_b               (b),
      .rebuild_sched_read_valid     (sched_read_valid),
      .rebuild_sched_read_ready     (sched_read_ready),
      .rebuild_sched_read           (sched_read),
      .sched_rebuild_read_done_valid(read_done_valid),
      .sched_rebuild_read_done      (read_done),
      .rebuild_xlt_req_valid        (xlt_req_valid),
      .rebuild_xlt_req_ready        (xlt_req_ready),
      .rebuild_xlt_req              (xlt_req),
      .xlt_rebuild_rsp_valid        (xlt_rsp_valid),
      .xlt_rebuild_rsp              (xlt_rsp),
      .rebuild_gtd_format           (gtd_format),
      .gtd_rebuild_format_done      (gtd_format_done),
      .rebuild_blk_format           (blk_format),
      .blk_rebuild_format_done      (blk_format_done),
      .blk_rebuild_sb_read_valid    (sb_read_valid),
      .blk_rebuild_sb_read          (sb_read),
      .rebuild_blk_sb_state         (sb_state),
      .rebuild_blk_sb_erased        (sb_erased),
      .rebuild_blk_load             (blk_load),
      .blk_rebuild_load_done        (blk_load_done),
      .rebuild_ckpt_head_set        (ckpt_head_set),
      .rebuild_ckpt_head            (ckpt_head),
      .rebuild_xlt_version_set      (version_set),
      .rebuild_xlt_version          (version),
      .rebuild_xlt_wb_versions      (),
      .rebuild_sched_table          ()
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

  tb_rebuild_xlt u_xlt (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(xlt_req_valid),
      .req_ready(xlt_req_ready),
      .req      (xlt_req),
      .rsp_valid(xlt_rsp_valid),
      .rsp      (xlt_rsp)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  function automatic void fail(string message);
    $error("%s", message);
    errors++;
  endfunction

  // Slot 0 of a random plane page
  function automatic int unsigned random_page_ppa();
    return ($urandom % (SUPERBLOCKS * SLOTS_PER_SB / 4)) * 4;
  endfunction

  // Tables as an image holds them: directory entries that are unmapped, lost or name a plane
  // page (often a copy of their own map page), and block-table entries with one erase count per
  // superblock.
  int unsigned map_copies[int unsigned][$];

  function automatic int unsigned random_directory_entry(int unsigned page);
    int unsigned choice = $urandom % 10;
    if (choice == 0) return NO_IMAGE;
    if (choice == 1) return LOST;
    if (choice < 7 && map_copies.exists(page))
      return map_copies[page][$urandom%map_copies[page].size()];
    return random_page_ppa();
  endfunction

  function automatic void fill_image();
    for (int unsigned page = 0; page < MAP_PAGES; page++) begin
      reference.write(DIR_BASE + page * 4, 4, 128'(random_directory_entry(page)));
    end
    reference.fill_block_table(SUPERBLOCKS);
  endfunction

  // FLASH CONTENTS
  // Map-page copies use at most the first 64 map pages and small stamps, so that pages have
  // several copies and stamps tie.
  function automatic version_t random_version();
    return version_t'({$urandom % 256, $urandom});
  endfunction

  function automatic void make_flash();
    flash_token.delete();
    flash_unc.delete();
    flash_frame.delete();
    flash_reads.delete();
    map_copies.delete();
    for (int unsigned ppa = 0; ppa < SUPERBLOCKS * SLOTS_PER_SB; ppa += 4) begin
      int unsigned choice = $urandom % 100;
      if (choice < erased_percent) continue;
      if (choice < erased_percent + map_percent) begin
        token_t copy;
        copy.kind = TOKEN_MAP;
        copy.id = MM_LPN_W'($urandom % COPY_PAGES);
        copy.version = version_t'(1 + $urandom % 8);
        for (int unsigned slot = 0; slot < 4; slot++) flash_token[ppa+slot] = copy;
        map_copies[int'(copy.id)].push_back(ppa);
      end else begin
        for (int unsigned slot = 0; slot < 4; slot++) begin
          token_t data;
          data.kind = ($urandom % 20 == 0) ? TOKEN_PAD : TOKEN_DATA;
          data.id = (data.kind == TOKEN_PAD) ? '0 : MM_LPN_W'($urandom % (($urandom % 2) ?
              HOT_LPNS : LOGICAL_PAGES));
          data.version = (data.kind == TOKEN_PAD) ? '0 : random_version();
          flash_token[ppa+slot] = data;
        end
      end
      for (int unsigned slot = 0; slot < 4; slot++) begin
        if ($urandom % 100 < unc_percent) flash_unc[ppa+slot] = 1'b1;
      end
    end
  endfunction

  // The image slots hold the model tables, the directory in whole slots first and the block table
  // twice. A bad image has one slot that reads uncorrectable or carries a wrong token, and a bad
  // block-table slot has a bad copy as well at times.
  function automatic void program_image();
    for (int unsigned index = 0; index < IMAGE_SLOTS; index++) begin
      longint unsigned base = image_frame(index) * 4096;
      token_t image_token;
      if (index >= READ_SLOTS && index < FIRST_COPY) continue;
      image_token.kind = TOKEN_PAD;
      image_token.id = '1;
      image_token.version = {writer.expect_image_number, 16'(index)};
      flash_token[writer.expect_image+index] = image_token;
      if (flash_unc.exists(writer.expect_image + index))
        flash_unc.delete(writer.expect_image + index);
      flash_frame[writer.expect_image+index] = new[128];
      for (int unsigned line = 0; line < 128; line++) begin
        if (!reference.lines.exists(base + line * 32)) reference.lines[base+line*32] = '0;
        flash_frame[writer.expect_image+index][line] = reference.lines[base+line*32];
      end
    end
    // A slot left by an earlier image at the same place carries the token of another checkpoint
    if (stale_image_percent > 0 && $urandom % 100 < stale_image_percent) begin
      int unsigned stale = $urandom % READ_SLOTS;
      bit both = stale >= DIR_SLOTS && $urandom % 2 == 0;
      make_stale(stale);
      if (both) make_stale(stale + COPY_OFFSET);
      if (stale < DIR_SLOTS || both) lose_image_slot(stale);
      stale_images_seen++;
    end else if ($urandom % 100 < bad_image_percent) begin
      int unsigned bad = $urandom % READ_SLOTS;
      bit both = bad >= DIR_SLOTS && $urandom % 2 == 0;
      make_bad(bad);
      if (both) make_bad(bad + COPY_OFFSET);
      if (bad < DIR_SLOTS || both) lose_image_slot(bad);
      bad_images_seen++;
      if (bad >= DIR_SLOTS) table_slots_bad++;
      if (both) table_copies_bad++;
    end
  endfunction

  // A slot left by an earlier image at the same place carries the token of another checkpoint
  function automatic void make_stale(int unsigned index);
    int unsigned ppa = writer.expect_image + index;
    flash_token[ppa].version[47:16] = flash_token[ppa].version[47:16] - 32'd1 -
        32'($urandom % 1000);
    for (int unsigned line = 0; line < 128; line++) begin
      flash_frame[ppa][line] = {8{$urandom}};
    end
  endfunction

  function automatic void make_bad(int unsigned index);
    int unsigned ppa = writer.expect_image + index;
    unique case ($urandom % 3)
      0: flash_unc[ppa] = 1'b1;
      1: flash_token[ppa].version = flash_token[ppa].version + 1;
      default: flash_token[ppa].kind = TOKEN_DATA;
    endcase
    for (int unsigned line = 0; line < 128; line++) begin
      flash_frame[ppa][line] = {8{$urandom}};
    end
  endfunction

  // The loader overwrites a bad directory slot with the lost-page marker, and a block-table slot
  // whose copy is bad too with the entries of a format without the bad-block table
  function automatic void lose_image_slot(int unsigned index);
    logic [MM_DRAM_DATA_W-1:0] line;
    longint unsigned entry;
    writer.expect_result.image_error = 1'b1;
    if (index >= DIR_SLOTS) writer.expect_result.table_lost = 1'b1;
    for (int unsigned beat = 0; beat < 128; beat++) begin
      if (index < DIR_SLOTS) begin
        line = {(MM_DRAM_DATA_W / 32) {LOST}};
        reference.lines[DIR_BASE+index*4096+beat*32] = line;
      end else begin
        line = '0;
        for (int unsigned word = 0; word < 4; word++) begin
          entry = longint'(index - DIR_SLOTS) * 512 + beat * 4 + word;
          line[word*64+:64] = {27'd0, 3'd0, 8'd0, 13'h1FFF, 13'(entry / ENTRIES_PER_SB)};
        end
        reference.lines[BLK_BASE+(index-DIR_SLOTS)*4096+beat*32] = line;
      end
    end
  endfunction

  // What a one-slot read of ppa returns
  function automatic void flash_answer(int unsigned ppa, output fs_status_e status,
                                       output token_t token);
    token = '0;
    if (!flash_token.exists(ppa)) begin
      status = FS_ERASED;
    end else if (flash_unc.exists(ppa)) begin
      status = FS_UNCORRECTABLE;
    end else begin
      status = FS_OK;
      token  = flash_token[ppa];
    end
  endfunction

  function automatic version_t version_above(version_t a, version_t b);
    return (a > b) ? a : b;
  endfunction

  // TOKEN SCAN
  // Listed superblocks are scanned once each, in ascending number, and every slot gets an entry.
  function automatic void predict_scan();
    version_t highest = '0;
    scan_count = 0;
    foreach (scanned[sb]) scanned[sb] = 1'b0;
    foreach (writer.expect_scans[index]) begin
      if (scanned[writer.expect_scans[index]]) duplicates_seen++;
      scanned[writer.expect_scans[index]] = 1'b1;
    end
    expect_list.delete();
    foreach (writer.expect_events[index]) begin
      if (writer.expect_events[index].kind inside {JR_TRIM, JR_UNC, JR_MAP_LOST}) begin
        highest = version_above(highest, writer.expect_events[index].payload[47:0]);
      end else if (writer.expect_events[index].kind == JR_CKPT_START) begin
        highest = version_above(highest, writer.expect_events[index].payload[82:35]);
      end
    end
    for (int unsigned sb = 0; sb < SUPERBLOCKS; sb++) begin
      if (!scanned[sb]) continue;
      scan_index[sb] = scan_count++;
      for (int unsigned slot = 0; slot < SLOTS_PER_SB; slot++) begin
        int unsigned ppa = sb * SLOTS_PER_SB + slot;
        fs_status_e status;
        token_t token;
        flash_answer(ppa, status, token);
        reference.write(token_base + (longint'(scan_index[sb]) * SLOTS_PER_SB + slot) * 16, 16,
                        128'({status, token}));
        if (status == FS_OK && token.kind inside {TOKEN_DATA, TOKEN_MAP}) begin
          highest = version_above(highest, token.version);
        end
        if (slot % 4 == 0 && status == FS_OK && token.kind == TOKEN_MAP) begin
          expect_list.push_back({31'(ppa), token});
        end
      end
    end
    expect_version = highest + 1;
  endfunction

  // A lost map page turns into one swap for each LPN of its page in the trim step
  localparam longint unsigned MAP_MARK_CYCLES = 4096 * 250;

  function automatic longint unsigned lost_pages(logic [127:0] trims[$]);
    longint unsigned count = 0;
    foreach (trims[index]) if (trims[index][119:116] == JR_MAP_LOST) count++;
    return count;
  endfunction

  // TOKENS PAST THE MAP
  // A scanned data token of an LPN past the map and a listed copy of a page past the directory
  // are dropped, and either sets the result bit.
  function automatic bit past_map(token_t token);
    return token.kind == TOKEN_DATA ? token.id >= LOGICAL_PAGES : token.id >= MAP_PAGES;
  endfunction

  function automatic bit predict_dropped();
    foreach (expect_list[index]) begin
      if (past_map(token_t'(expect_list[index][80:0]))) return 1'b1;
    end
    for (int unsigned sb = 0; sb < SUPERBLOCKS; sb++) begin
      if (!scanned[sb]) continue;
      for (int unsigned slot = 0; slot < SLOTS_PER_SB; slot++) begin
        fs_status_e status;
        token_t token;
        flash_answer(sb * SLOTS_PER_SB + slot, status, token);
        if (status == FS_OK && token.kind == TOKEN_DATA && past_map(token)) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // MAP-PAGE TOKENS
  // The newest copy wins, and the copy the directory names wins a tie, but counts only when it
  // reads as a copy of its own page. A lost page keeps its marker. Among scanned copies of one
  // stamp any may win.
  function automatic void check_map_tokens(int unsigned journal);
    version_t best[int unsigned];
    int unsigned winners[int unsigned][$];
    token_t chosen[int unsigned];
    longint unsigned chosen_base = copy_base + (MAP_PAGES * 4 + 4095) / 4096 * 4096;
    foreach (expect_list[index]) begin
      token_t token = expect_list[index][80:0];
      int unsigned page = token.id;
      if (past_map(token)) begin
        tokens_dropped++;
        continue;
      end
      if (!best.exists(page) || token.version > best[page]) begin
        best[page] = token.version;
        winners[page].delete();
      end
      if (token.version == best[page]) winners[page].push_back(int'(expect_list[index][111:81]));
    end
    map_copies_seen += expect_list.size();
    foreach (best[page]) begin
      int unsigned named = 32'(reference.read(DIR_BASE + page * 4, 4));
      int unsigned got = 32'(u_dram.peek(
          DIR_BASE + page * 4 - (DIR_BASE + page * 4) % 32
      ) >> (((DIR_BASE + page * 4) % 32) * 8));
      int unsigned allowed[$];
      fs_status_e status;
      token_t token;
      if (named == LOST) begin
        allowed.push_back(named);
      end else begin
        bit named_counts = 0;
        if (named != NO_IMAGE && named[31] == 1'b0) begin
          flash_answer(named, status, token);
          named_counts = status == FS_OK && token.kind == TOKEN_MAP && token.id == page &&
              token.version >= best[page];
        end
        if (named_counts) allowed.push_back(named);
        else allowed = winners[page];
      end
      if (!(got inside {allowed})) begin
        fail(
            $sformatf(
            "journal %0d: map page %0d entry 0x%0h, expected one of %p", journal, page, got, allowed
            ));
      end else begin
        if (got != named) begin
          map_changes++;
          foreach (expect_list[index]) begin
            if (int'(expect_list[index][111:81]) == got) chosen[page] = expect_list[index][80:0];
          end
        end
        reference.write(DIR_BASE + page * 4, 4, 128'(got));
      end
    end

    // The step zeroes an entry per map page after the directory copy, and gives each page whose
    // directory entry it changed the token of the copy it chose
    for (int unsigned line = 0; line < (MAP_PAGES + 1) / 2; line++) begin
      logic [MM_DRAM_DATA_W-1:0] value = '0;
      for (int unsigned half = 0; half < 2; half++) begin
        if (chosen.exists(line * 2 + half)) value[half*128+:128] = 128'(chosen[line*2+half]);
      end
      reference.lines[chosen_base+line*32] = value;
    end
  endfunction

  // The list order follows the read answers, so it is compared as a set.
  function automatic void check_map_list(int unsigned journal);
    longint unsigned base = token_base + longint'(scan_count) * SLOTS_PER_SB * 16;
    logic [111:0] got[$];
    logic [111:0] want[$];
    want = expect_list;
    for (int unsigned index = 0; index < expect_list.size(); index++) begin
      longint unsigned address = base + index * 16;
      logic [MM_DRAM_DATA_W-1:0] line = u_dram.peek(address - address % 32);
      logic [127:0] entry = line[(address%32)*8+:128];
      if (entry[127:112] != '0)
        fail($sformatf("journal %0d: list entry %0d high bits set", journal, index));
      got.push_back(entry[111:0]);
      if (!reference.lines.exists(address - address % 32))
        reference.lines[address-address%32] = line;
    end
    got.sort();
    want.sort();
    if (got != want) begin
      fail($sformatf(
           "journal %0d: map-token list differs from the %0d expected copies", journal, want.size()
           ));
    end
  endfunction

  // The directory copy follows the map-token list at the next 4 KiB boundary and holds the
  // directory that the replay left
  function automatic void check_directory_copy(int unsigned journal);
    longint unsigned list_end = token_base + longint'(scan_count) * SLOTS_PER_SB * 16 +
        longint'(expect_list.size()) * 16;
    longint unsigned base = (list_end + 4095) / 4096 * 4096;
    copy_base = base;
    for (int unsigned line = 0; line < (MAP_PAGES * 4 + 31) / 32; line++) begin
      longint unsigned source = DIR_BASE + line * 32;
      // A line past the last map page that no step wrote keeps what the bench put there
      if (!reference.lines.exists(source)) reference.lines[source] = u_dram.peek(source);
      if (u_dram.peek(base + line * 32) !== reference.lines[source]) begin
        fail($sformatf(
             "journal %0d: directory copy line %0d is %h, expected %h",
             journal,
             line,
             u_dram.peek(
                 base + line * 32
             ),
             reference.lines[source]
             ));
      end
      reference.lines[base+line*32] = reference.lines[source];
    end
  endfunction

  // Each scanned slot is read once into the scratch frame, and no other slot of a scanned
  // superblock is read there.
  function automatic void check_scan_reads(int unsigned journal);
    for (int unsigned sb = 0; sb < SUPERBLOCKS; sb++) begin
      if (!scanned[sb]) continue;
      for (int unsigned slot = 0; slot < SLOTS_PER_SB; slot++) begin
        int unsigned ppa = sb * SLOTS_PER_SB + slot;
        int unsigned count = flash_reads.exists(ppa) ? flash_reads[ppa] : 0;
        if (count != 1) begin
          fail($sformatf("journal %0d: slot 0x%0h read %0d times", journal, ppa, count));
          return;
        end
      end
    end
  endfunction

  // Free, retired, or a data victim whose erase started
  function automatic bit replay_erased(int unsigned sb);
    return reference.states[sb].state inside {RB_SB_FREE, RB_SB_RETIRED} ||
        (reference.states[sb].state == RB_SB_ERASING && reference.states[sb].stream != STREAM_MAP);
  endfunction

  // The flash must agree with the replayed state. A listed superblock that the replay leaves free,
  // retired or erasing holds no data token, because the same version would otherwise sit in two
  // live slots, and a block that a directory word names holds no data, so no block counts more
  // slots than it has.
  function automatic void clean_flash();
    bit listed[int unsigned];
    foreach (writer.expect_scans[index]) listed[writer.expect_scans[index]] = 1'b1;
    for (int unsigned sb = 0; sb < SUPERBLOCKS; sb++) begin
      if (!listed.exists(sb) || !replay_erased(sb)) continue;
      for (int unsigned ppa = sb * SLOTS_PER_SB; ppa < (sb + 1) * SLOTS_PER_SB; ppa++) begin
        if (flash_token.exists(ppa) && flash_token[ppa].kind == TOKEN_DATA) flash_token.delete(ppa);
      end
    end
    for (int unsigned page = 0; page < MAP_PAGES; page++) begin
      int unsigned word = 32'(reference.read(DIR_BASE + page * 4, 4));
      int unsigned sb = word / SLOTS_PER_SB;
      if (word[31] || !mm_entry_is_ppa(entry_t'(word)) || sb >= SUPERBLOCKS) continue;
      for (int unsigned ppa = sb * SLOTS_PER_SB; ppa < (sb + 1) * SLOTS_PER_SB; ppa++) begin
        if ((ppa / 4) % ENTRIES_PER_SB == (word / 4) % ENTRIES_PER_SB && flash_token.exists(
                ppa
            ) && flash_token[ppa].kind == TOKEN_DATA) begin
          flash_token.delete(ppa);
        end
      end
    end
  endfunction

  // SWAPS AND RECOUNT
  // The rule model reads the slots as the flash model holds them, the superblock states after
  // the replay and the directory copy.
  function automatic void predict_swaps();
    rule.clear();
    if (writer.expect_result.root && writer.expect_events.size() > 0 &&
        writer.expect_events[0].kind == JR_CKPT_START) begin
      rule.start_stamp = writer.expect_events[0].payload[82:35] - version_t'(1);
    end
    foreach (reference.states[sb]) begin
      if (replay_erased(sb)) rule.erased_sb[sb] = 1'b1;
      else if (reference.erased[sb]) rule.reused_sb[sb] = 1'b1;
      if (!replay_erased(sb) && reference.erased[sb] && reference.states[sb].state == RB_SB_CLOSED)
        rule.closed_sb[sb] = 1'b1;
    end
    foreach (flash_token[ppa]) begin
      fs_status_e status;
      token_t token;
      flash_answer(ppa, status, token);
      rule.slot_status[ppa_t'(ppa)] = status;
      rule.slot_token[ppa_t'(ppa)]  = token;
    end
    for (int unsigned sb = 0; sb < SUPERBLOCKS; sb++) begin
      if (!scanned[sb]) continue;
      rule.scanned_sb[sb] = 1'b1;
      for (int unsigned slot = 0; slot < SLOTS_PER_SB; slot++) begin
        int unsigned ppa = sb * SLOTS_PER_SB + slot;
        fs_status_e status;
        token_t token;
        flash_answer(ppa, status, token);
        if (status == FS_OK && token.kind == TOKEN_DATA && past_map(token)) begin
          tokens_dropped++;
          continue;
        end
        rule.add_scanned(ppa_t'(ppa));
      end
    end
    for (int unsigned page = 0; page < MAP_PAGES; page++) begin
      rule.set_stamp(page, 32'(reference.read(copy_base + page * 4, 4)));
    end
    rule.trims = reference.trims;
  endfunction

  // The map starts empty, so an LPN outside the tokens and trims must stay unmapped
  function automatic void check_map(int unsigned journal);
    bit lpns[lpn_t];
    rule.touched(lpns);
    // The writer draws trim payloads at random, so only a lookup past the map that no trim names
    // comes from a token
    foreach (u_xlt.lookups_of[lpn]) begin
      if (lpn >= LOGICAL_PAGES && !lpns.exists(lpn)) begin
        fail($sformatf("journal %0d: lookup of LPN 0x%0h", journal, lpn));
      end
    end
    foreach (u_xlt.map[lpn]) begin
      if (!lpns.exists(lpn) && u_xlt.map[lpn] != MM_ENTRY_UNMAPPED) begin
        fail($sformatf(
             "journal %0d: LPN %0d set to %h with no token or trim", journal, lpn, u_xlt.map[lpn]));
      end
    end
    foreach (lpns[lpn]) begin
      entry_t want = rule.final_entry(lpn, MM_ENTRY_UNMAPPED);
      entry_t got = u_xlt.entry_of(lpn);
      if (got != want) begin
        fail($sformatf("journal %0d: LPN %0d ends at %h, expected %h", journal, lpn, got, want));
      end else if (mm_entry_is_ppa(got)) begin
        entries_swapped++;
      end else if (got != MM_ENTRY_UNMAPPED) begin
        entries_trimmed++;
      end
      lpns_checked++;
    end
  endfunction

  // The recount rewrites the count field of every block-table entry and keeps the rest. It runs
  // before the swaps, so it counts the map as the load of mm_blk found it, and mm_blk follows the
  // swaps with the deltas of mm_xlt.
  function automatic void predict_counts();
    logic [31:0] directory[$];
    int unsigned counts[] = new[BLOCKS];
    for (int unsigned page = 0; page < MAP_PAGES; page++) begin
      directory.push_back(32'(reference.read(DIR_BASE + page * 4, 4)));
    end
    rule.recount(map_at_load, directory, counts);
    foreach (counts[block]) begin
      logic [63:0] entry = reference.read(reference.block_address(block), 8);
      entry[63:53] = 11'(counts[block]);
      reference.write(reference.block_address(block), 8, 128'(entry));
      counts_checked++;
    end
  endfunction

  // IMAGE ORDER
  // The slot with the entries of the image's own superblock goes first, after the entry of its
  // block holds the block that the root names. No other image slot is read before it answers.
  function automatic int unsigned table_slot();
    return DIR_SLOTS + writer.expect_image / SLOTS_PER_SB * ENTRIES_PER_SB * 8 / 4096;
  endfunction

  function automatic longint unsigned image_frame(int unsigned index);
    if (index < DIR_SLOTS) return DIR_BASE / 4096 + index;
    if (index >= FIRST_COPY) return BLK_BASE / 4096 + index - FIRST_COPY;
    return BLK_BASE / 4096 + index - DIR_SLOTS;
  endfunction

  // The entry that the read of an own-table slot or its copy looks up holds the block the root
  // names
  function automatic void check_table_hint(int unsigned index);
    int unsigned ppa = writer.expect_image + index;
    longint unsigned entry = longint'(ppa / SLOTS_PER_SB) * ENTRIES_PER_SB +
        (ppa / 4) % ENTRIES_PER_SB;
    logic [MM_DRAM_DATA_W-1:0] line;
    logic [63:0] word;
    line = u_dram.peek(BLK_BASE + entry * 8 - (entry % 4) * 8);
    word = line[(entry%4)*64+:64];
    if (word[36:0] != {3'b000, 8'h00, MM_NO_SPARE, writer.expect_table[12:0]}) begin
      fail($sformatf("entry %0d holds %010h when image slot %0d is read, root names block %0d",
                     entry, word[36:0], index, writer.expect_table[12:0]));
    end
  endfunction

  function automatic void check_image_order(int unsigned index);
    if (image_reads_sent++ == 0) begin
      if (index != table_slot()) begin
        fail($sformatf("image read of slot %0d first, its own table is slot %0d", index,
                       table_slot()));
      end
      check_table_hint(index);
    end else if (index == table_slot() + COPY_OFFSET) begin
      check_table_hint(index);
      copy_reads++;
    end else if (index >= FIRST_COPY) begin
      copy_reads++;
    end else if (table_answers == 0) begin
      fail($sformatf("image slot %0d read before its own table slot answered", index));
    end
  endfunction

  // FLASH READ MODEL
  // Reads answer out of order after a random latency. An image slot moves its data into the
  // frame the read names before its status is sent. An uncorrectable read returns a random
  // token, which the scan must not keep.
  flash_read_t flash_queue[$];
  longint unsigned flash_due[$];
  longint unsigned flash_now = 0;

  always @(posedge clk) sched_read_ready <= ($urandom % 100) < read_ready_percent;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_done_valid <= 1'b0;
      read_done <= '0;
    end else begin
      flash_now++;
      read_done_valid <= 1'b0;
      if (sched_read_valid && sched_read_ready) begin
        flash_queue.push_back(sched_read);
        flash_due.push_back(flash_now + flash_latency / 2 + $urandom % (flash_latency + 1));
        if (sched_read.whole_page) fail("whole-page read from the rebuild");
        if (writer.expect_image != NO_IMAGE && int'(sched_read.ppa) >= writer.expect_image &&
            int'(sched_read.ppa) < writer.expect_image + IMAGE_SLOTS &&
            longint'(sched_read.dest) == image_frame(int'(sched_read.ppa) - writer.expect_image))
        begin
          check_image_order(int'(sched_read.ppa) - writer.expect_image);
        end
        if (longint'(sched_read.dest) == tables_base >> 12) begin
          if (flash_reads.exists(int'(sched_read.ppa))) flash_reads[int'(sched_read.ppa)]++;
          else flash_reads[int'(sched_read.ppa)] = 1;
        end
      end
      if (flash_queue.size() > 0) begin
        int pick;
        int first;
        pick  = -1;
        first = $urandom % flash_queue.size();
        for (int offset = 0; offset < flash_queue.size(); offset++) begin
          if (flash_due[(first+offset)%flash_queue.size()] <= flash_now) begin
            pick = (first + offset) % flash_queue.size();
            break;
          end
        end
        if (pick >= 0) begin
          flash_read_t request;
          int unsigned ppa;
          fs_status_e status;
          token_t token;
          request = flash_queue[pick];
          ppa = request.ppa;
          flash_queue.delete(pick);
          flash_due.delete(pick);
          flash_answer(ppa, status, token);
          if (status == FS_UNCORRECTABLE) token = token_t'({$urandom, $urandom, $urandom});
          if (flash_frame.exists(ppa)) begin
            for (int unsigned line = 0; line < 128; line++) begin
              u_dram.poke({request.dest, 12'h000} + line * 32, flash_frame[ppa][line]);
            end
          end
          read_done_valid <= 1'b1;
          read_done <= '{ctx: request.ctx, status: status, token: token};
          if (writer.expect_image != NO_IMAGE && ppa >= writer.expect_image &&
              ppa < writer.expect_image + IMAGE_SLOTS &&
              ppa - writer.expect_image == table_slot()) begin
            table_answers++;
          end
        end
      end
    end
  end

  // LENT PATHS
  // Client 6 writes are lent from the start to the hand-over, and write-backs are held until
  // mm_blk has loaded.
  always @(posedge clk) begin
    if (rst_n && busy && !start) begin
      if (ckpt_lent != !(handed_over || ckpt_head_set)) begin
        fail($sformatf("client 6 lent %0d after hand-over %0d", ckpt_lent, handed_over));
      end
      if (mshr_hold != !loaded)
        fail($sformatf("write-backs held %0d after load %0d", mshr_hold, loaded));
    end
    if (rst_n && !rebuild_busy && (ckpt_lent || mshr_hold)) fail("paths lent while idle");
    if (rst_n && blk_load_done) loaded = 1;
  end

  // WRITE-BACK OF THE MAP CACHE
  // The bench has no map cache, so the request of the rebuild is answered after a random delay. It
  // must come once, after the swaps, and never while write-backs are held.
  initial mshr_writeback_done = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      writeback_requests = 0;
    end else if (mshr_writeback) begin
      writeback_requests++;
      if (mshr_hold || u_dut.swap_busy) fail("write-back requested before the swaps ended");
      if (writeback_requests > 1) fail("second write-back request in one rebuild");
      fork
        begin
          repeat (1 + $urandom % 40) @(posedge clk);
          mshr_writeback_done <= 1'b1;
          @(posedge clk);
          mshr_writeback_done <= 1'b0;
        end
      join_none
    end
    if (rst_n && start) writeback_requests = 0;
  end

  // HAND-OVER PULSES
  task automatic answer_load();
    repeat (1 + $urandom % 50) @(posedge clk);
    blk_load_done <= 1'b1;
    @(posedge clk);
    blk_load_done <= 1'b0;
  endtask

  always @(posedge clk) begin
    if (rst_n && blk_load) begin
      loads++;
      map_at_load = u_xlt.map;
      if (!handed_over) fail("mm_blk asked to load before the hand-over");
      if (u_xlt.swaps != swaps_before) begin
        fail($sformatf("%0d swaps before the load of mm_blk", u_xlt.swaps - swaps_before));
      end
      fork
        answer_load();
      join_none
    end
    if (rst_n && ckpt_head_set) begin
      head_sets++;
      handed_over = 1;
      if (u_xlt.lookups != lookups_before || xlt_req_valid) fail("lookup before the hand-over");
      if (!version_set) fail("head and version pulses apart");
      head_seen = ckpt_head;
    end
    if (rst_n && version_set) begin
      version_sets++;
      version_seen = version;
    end
  end

  // FORMATS
  // The formats land when they are answered, so an event applied before then is overwritten
  // and shows up in the check.
  task automatic answer_format(bit gtd);
    repeat (format_latency + $urandom % (format_latency + 1)) @(posedge clk);
    if (gtd) begin
      // A map smaller than one line leaves the rest of the line as it was
      for (int unsigned page = 0; page < MAP_PAGES; page += 8) begin
        logic [MM_DRAM_DATA_W-1:0] line = u_dram.peek(DIR_BASE + page * 4);
        for (int unsigned word = 0; word < 8 && page + word < MAP_PAGES; word++) begin
          line[word*32+:32] = 32'h7FFF_FFFF;
        end
        u_dram.poke(DIR_BASE + page * 4, line);
      end
      gtd_format_done <= 1'b1;
    end else begin
      for (int unsigned sb = 0; sb < SUPERBLOCKS; sb++) begin
        for (int unsigned entry = 0; entry < ENTRIES_PER_SB; entry += 4) begin
          logic [63:0] formatted = make_entry(sb, NO_SPARE, 0, 0, 0, 0);
          u_dram.poke(BLK_BASE + (sb * ENTRIES_PER_SB + entry) * 8, {4{formatted}});
        end
      end
      blk_format_done <= 1'b1;
    end
    @(posedge clk);
    if (gtd) gtd_format_done <= 1'b0;
    else blk_format_done <= 1'b0;
  endtask

  always @(posedge clk) begin
    if (rst_n && gtd_format) begin
      gtd_formats++;
      fork
        answer_format(1);
      join_none
    end
    if (rst_n && blk_format) begin
      blk_formats++;
      fork
        answer_format(0);
      join_none
    end
  end

  // ONE JOURNAL
  task automatic run_journal(int unsigned index);
    longint unsigned total;
    longint unsigned limit;
    slots = size_random ? (2048 + 32 * ($urandom % 193)) / 16 : size_fixed / 16;
    cfg.journal_size = MM_JOURNAL_SIZE_W'(slots * 16);
    writer.reset(slots);
    total = records_min + ((records_max > records_min) ?
        (longint'($urandom) % (records_max - records_min + 1)) : 0);
    if (writer.no_root && total > slots - IN_FLIGHT - 2) total = slots - IN_FLIGHT - 2;
    writer.write_journal(total);
    writer.cut_and_predict();
    expect_format = !writer.expect_result.error &&
        (!writer.expect_result.root || writer.expect_image == NO_IMAGE);
    make_flash();
    tables_base = REBUILD_BASE + (longint'(slots) * 16 + 4095) / 4096 * 4096;
    token_base  = tables_base + FRAMES_SIZE;

    // Memory before the rebuild: the journal after the cut, and stale tables that the image load
    // or the formats must replace
    u_dram.memory.delete();
    reference.clear();
    fill_image();
    foreach (reference.lines[address]) u_dram.poke(address, reference.lines[address]);
    for (int unsigned index = 0; index < slots / 2; index++) begin
      u_dram.poke(JOURNAL_BASE + index * 32, writer.beat(index));
    end
    image_reads_sent = 0;
    table_answers = 0;
    if (writer.expect_image != NO_IMAGE) begin
      reference.clear();
      fill_image();
      program_image();
      images_seen++;
    end
    if (expect_format) reference.format(MAP_PAGES);
    foreach (writer.expect_events[index]) reference.apply(writer.expect_events[index]);
    foreach (writer.expect_scans[index]) reference.states[writer.expect_scans[index]].scan = 1'b1;
    u_xlt.map.delete();
    u_xlt.lookups_of.delete();
    clean_flash();
    foreach (scanned[sb]) scanned[sb] = 1'b0;
    scan_count = 0;
    expect_list.delete();
    if (!writer.expect_result.error) begin
      predict_scan();
      writer.expect_result.token_dropped = predict_dropped();
    end
    gtd_formats = 0;
    blk_formats = 0;
    loads = 0;
    head_sets = 0;
    version_sets = 0;
    handed_over = 0;
    loaded = 0;
    lookups_before = u_xlt.lookups;
    swaps_before = u_xlt.swaps;
    map_at_load.delete();

    @(posedge clk);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    @(posedge clk);
    if (!busy || !rebuild_busy) fail($sformatf("journal %0d: start not taken", index));
    limit = u_dram.now + 40 * longint'(slots) + 40 * writer.expect_events.size() + 40000 +
        longint'(scan_count) * SLOTS_PER_SB * 40 + longint'(expect_list.size()) * 4000 +
        IMAGE_SLOTS * flash_latency * 4 + 200 * reference.trims.size() + 4 * LOGICAL_PAGES +
        MAP_MARK_CYCLES * lost_pages(reference.trims);
    while (busy && u_dram.now < limit) begin
      @(posedge clk);
      if (busy != rebuild_busy) fail("the two busy outputs differ");
    end
    if (busy) fail($sformatf("journal %0d: still busy after %0d cycles", index, limit));
    if (!done) fail($sformatf("journal %0d: not done", index));
    if (!u_dram.quiet()) fail($sformatf("journal %0d: DRAM traffic after done", index));
    if (!u_xlt.quiet()) fail($sformatf("journal %0d: lookups after done", index));
    repeat (2) @(posedge clk);

    if (result !== writer.expect_result) begin
      fail($sformatf(
           "journal %0d: result root %0d empty %0d error %0d image %0d table %0d dropped %0d head %0d, expected %0d %0d %0d %0d %0d %0d %0d",
           index,
           result.root,
           result.empty,
           result.error,
           result.image_error,
           result.table_lost,
           result.token_dropped,
           result.head,
           writer.expect_result.root,
           writer.expect_result.empty,
           writer.expect_result.error,
           writer.expect_result.image_error,
           writer.expect_result.table_lost,
           writer.expect_result.token_dropped,
           writer.expect_result.head
           ));
    end
    if (!writer.expect_result.error) begin
      check_map_list(index);
      check_directory_copy(index);
      check_map_tokens(index);
      check_scan_reads(index);
      predict_swaps();
      check_map(index);
      predict_counts();
    end
    if (loads != 32'(!writer.expect_result.error) ||
        head_sets != 32'(!writer.expect_result.error) ||
        version_sets != 32'(!writer.expect_result.error)) begin
      fail($sformatf(
           "journal %0d: %0d loads, %0d head and %0d version pulses",
           index,
           loads,
           head_sets,
           version_sets
           ));
    end else if (!writer.expect_result.error) begin
      if (head_seen !== writer.expect_head) begin
        fail($sformatf(
             "journal %0d: head slot %0d seq %0d tail %0d number %0d image %0d %0d, expected %0d %0d %0d %0d %0d %0d",
             index,
             head_seen.slot,
             head_seen.seq,
             head_seen.tail,
             head_seen.number,
             head_seen.image_valid,
             head_seen.image_sb,
             writer.expect_head.slot,
             writer.expect_head.seq,
             writer.expect_head.tail,
             writer.expect_head.number,
             writer.expect_head.image_valid,
             writer.expect_head.image_sb
             ));
      end
      if (version_seen !== expect_version) begin
        fail($sformatf("journal %0d: version %0d, expected %0d", index, version_seen, expect_version
             ));
      end
    end
    if (gtd_formats != 32'(expect_format) || blk_formats != 32'(expect_format)) begin
      fail($sformatf(
           "journal %0d: %0d directory and %0d block-table formats, expected %0d",
           index,
           gtd_formats,
           blk_formats,
           expect_format
           ));
    end

    foreach (reference.lines[address]) begin
      if (u_dram.peek(address) !== reference.lines[address]) begin
        fail($sformatf(
             "journal %0d: line 0x%0h is %h, expected %h",
             index,
             address,
             u_dram.peek(
                 address
             ),
             reference.lines[address]
             ));
      end
      lines_checked++;
    end
    foreach (u_dram.memory[address]) begin
      if (!reference.lines.exists(
              address
          ) && (address < JOURNAL_BASE || address >= JOURNAL_BASE + slots * 16) &&
              (address < tables_base || address >= token_base)) begin
        fail($sformatf("journal %0d: write to 0x%0h", index, address));
      end
    end

    // The image mark names the superblock of the root's image, and only a replay that ran has one.
  // The probe marks a superblock that nothing names when slot 0 of page 0 of every block is
  // erased.
    for (int unsigned sb = 0; sb < SUPERBLOCKS; sb++) begin
      rebuild_sb_t expected;
      bit erased_expected;
      sb_read_valid <= 1'b1;
      sb_read <= sb_t'(sb);
      @(posedge clk);
      #1;
      expected = reference.states[sb];
      expected.image = writer.expect_result.error ? sb_state.image :
          writer.expect_head.image_valid && sb == int'(writer.expect_head.image_sb);
      erased_expected = expected.state == RB_SB_NONE && !expected.scan && !expected.image;
      for (int unsigned block = 0; block < ENTRIES_PER_SB; block++) begin
        if (flash_token.exists(sb * SLOTS_PER_SB + block * 4)) erased_expected = 0;
      end
      if (!writer.expect_result.error && sb_erased !== erased_expected) begin
        fail($sformatf("journal %0d: superblock %0d probe mark %0d, expected %0d", index, sb,
                       sb_erased, erased_expected));
      end
      if (erased_expected) probe_marks++;
      if (sb_state !== expected) begin
        fail($sformatf(
             "journal %0d: superblock %0d state %0d stream %0d scan %0d ckpt %0d image %0d, expected %0d %0d %0d %0d %0d",
             index,
             sb,
             sb_state.state,
             sb_state.stream,
             sb_state.scan,
             sb_state.ckpt,
             sb_state.image,
             expected.state,
             expected.stream,
             expected.scan,
             expected.ckpt,
             expected.image
             ));
      end
    end
    sb_read_valid <= 1'b0;

    events_applied += writer.expect_events.size();
    tokens_checked += longint'(scan_count) * SLOTS_PER_SB;
    if (writer.expect_result.root) roots_seen++;
    if (expect_format) formats_seen++;
    if (writer.expect_result.error) errors_seen++;
    $display(
        "journal %0d: %0d slots, %0d written, %0d replayed, %0d trims, %0d scanned, %0d copies, flags %0d%0d%0d%0d",
        index, slots, writer.written, writer.expect_events.size(), reference.trims.size(),
        scan_count, expect_list.size(), writer.expect_result.root, writer.expect_result.empty,
        writer.expect_result.error, writer.expect_result.image_error);
  endtask

  // TEST
  initial begin
    writer = new();
    writer.superblocks = SUPERBLOCKS;
    writer.bounded = 1'b1;
    writer.dies = DIES;
    writer.planes = PLANES;
    writer.map_pages = MAP_PAGES;
    writer.broken_before_head = 1'b1;
    writer.part0_image = 1'b1;
    writer.slots_per_sb = SLOTS_PER_SB;
    reference = new(DIES, PLANES, SUPERBLOCKS);
    rule = new($clog2(SLOTS_PER_SB), ENTRIES_PER_SB, SUPERBLOCKS, LOGICAL_PAGES);
    if (!$value$plusargs("test=%s", test)) test = "unnamed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("journals=%d", journals)) journals = 10;
    if (!$value$plusargs("size=%d", size_fixed)) size_fixed = 4096;
    size_random = $test$plusargs("random_size");
    if (!$value$plusargs("records_min=%d", records_min)) records_min = 0;
    if (!$value$plusargs("records_max=%d", records_max)) records_max = 2000;
    if (!$value$plusargs("land=%d", writer.land_percent)) writer.land_percent = 70;
    if (!$value$plusargs("torn=%d", writer.torn_percent)) writer.torn_percent = 30;
    if (!$value$plusargs("format_latency=%d", format_latency)) format_latency = 200;
    if (!$value$plusargs("min_roots=%d", min_roots)) min_roots = 0;
    if (!$value$plusargs("min_formats=%d", min_formats)) min_formats = 0;
    if (!$value$plusargs("min_errors=%d", min_errors)) min_errors = 0;
    if (!$value$plusargs("min_damaged=%d", min_damaged)) min_damaged = 0;
    if (!$value$plusargs("ar_ready=%d", u_dram.ar_ready_percent)) u_dram.ar_ready_percent = 100;
    if (!$value$plusargs("aw_ready=%d", u_dram.aw_ready_percent)) u_dram.aw_ready_percent = 100;
    if (!$value$plusargs("w_ready=%d", u_dram.w_ready_percent)) u_dram.w_ready_percent = 100;
    if (!$value$plusargs("r_gap=%d", u_dram.r_gap_percent)) u_dram.r_gap_percent = 0;
    if (!$value$plusargs("read_latency=%d", u_dram.read_latency)) u_dram.read_latency = 40;
    if (!$value$plusargs("write_latency=%d", u_dram.write_latency)) u_dram.write_latency = 40;
    if (!$value$plusargs("image=%d", writer.image_percent)) writer.image_percent = 70;
    if (!$value$plusargs("reopen=%d", writer.reopen_percent)) writer.reopen_percent = 10;
    if (!$value$plusargs("bad_image=%d", bad_image_percent)) bad_image_percent = 0;
    if (!$value$plusargs("stale_image=%d", stale_image_percent)) stale_image_percent = 0;
    if (!$value$plusargs("min_stale_images=%d", min_stale_images)) min_stale_images = 0;
    if (!$value$plusargs("erased=%d", erased_percent)) erased_percent = 30;
    if (!$value$plusargs("maps=%d", map_percent)) map_percent = 10;
    if (!$value$plusargs("unc=%d", unc_percent)) unc_percent = 2;
    if (!$value$plusargs("flash_latency=%d", flash_latency)) flash_latency = 100;
    if (!$value$plusargs("read_ready=%d", read_ready_percent)) read_ready_percent = 80;
    if (!$value$plusargs("xlt_ready=%d", u_xlt.ready_percent)) u_xlt.ready_percent = 100;
    if (!$value$plusargs("xlt_latency=%d", u_xlt.latency_max)) u_xlt.latency_max = 60;
    if (!$value$plusargs("min_images=%d", min_images)) min_images = 0;
    if (!$value$plusargs("min_bad_images=%d", min_bad_images)) min_bad_images = 0;
    if (!$value$plusargs("min_copy_reads=%d", min_copy_reads)) min_copy_reads = 0;
    if (!$value$plusargs("min_tables_lost=%d", min_tables_lost)) min_tables_lost = 0;
    if (!$value$plusargs("min_duplicates=%d", min_duplicates)) min_duplicates = 0;
    if (!$value$plusargs("min_map_changes=%d", min_map_changes)) min_map_changes = 0;
    writer.no_root = $test$plusargs("no_root");
    writer.broken_run = $test$plusargs("broken_run");

    // Damaged roots
    if (!$value$plusargs("root_fault=%d", writer.root_fault_percent)) writer.root_fault_percent = 0;
    if (!$value$plusargs("root_part_max=%d", writer.root_part_max)) begin
      writer.root_part_max = MM_JOURNAL_ROOT_SBS;
    end
    if ($test$plusargs("fault_gap")) writer.root_faults.push_back(ROOT_GAP);
    if ($test$plusargs("fault_mixed_start")) writer.root_faults.push_back(ROOT_MIXED_START);
    if ($test$plusargs("fault_repeat")) writer.root_faults.push_back(ROOT_REPEAT);
    if ($test$plusargs("fault_no_start")) writer.root_faults.push_back(ROOT_NO_START);
    writer.damage_first = $test$plusargs("damage_first");
    process::self().srandom(seed);
    void'($urandom(seed));

    cfg = '0;
    cfg.journal_base = MM_DRAM_ADDR_W'(JOURNAL_BASE);
    cfg.dir_base = MM_DRAM_ADDR_W'(DIR_BASE);
    cfg.blk_base = MM_DRAM_ADDR_W'(BLK_BASE);
    cfg.journal_size = MM_JOURNAL_SIZE_W'(size_fixed);
    start = 1'b0;
    gtd_format_done = 1'b0;
    blk_format_done = 1'b0;
    sb_read_valid = 1'b0;
    sb_read = '0;
    blk_load_done = 1'b0;
    tables_base = REBUILD_BASE;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // A start while commands are enabled is ignored.
    cfg.enable = 1'b1;
    @(posedge clk);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    repeat (20) @(posedge clk);
    if (busy || rebuild_busy || done || u_dram.reads != 0)
      fail("a start with enable set was taken");
    cfg.enable = 1'b0;

    for (int unsigned index = 0; index < journals; index++) run_journal(index);

    if (roots_seen < min_roots) fail($sformatf("%0d journals had a root", roots_seen));
    if (formats_seen < min_formats)
      fail($sformatf("%0d journals needed the formats", formats_seen));
    if (errors_seen < min_errors) fail($sformatf("%0d broken journals", errors_seen));
    if (writer.damaged_passed + writer.no_start_seen < min_damaged) begin
      fail($sformatf(
           "%0d journals passed a damaged root", writer.damaged_passed + writer.no_start_seen));
    end
    if (events_applied == 0 && !writer.broken_run) fail("no event was replayed");
    if (images_seen < min_images) fail($sformatf("%0d images loaded", images_seen));
    if (bad_images_seen < min_bad_images) fail($sformatf("%0d bad images", bad_images_seen));
    if (copy_reads < min_copy_reads) fail($sformatf("%0d block-table copies read", copy_reads));
    if (table_copies_bad < min_tables_lost) begin
      fail($sformatf("%0d block-table slots lost in both copies", table_copies_bad));
    end
    if (stale_images_seen < min_stale_images) begin
      fail($sformatf("%0d images with a slot of another checkpoint", stale_images_seen));
    end
    if (duplicates_seen < min_duplicates)
      fail($sformatf("%0d superblocks listed twice", duplicates_seen));
    if (map_changes < min_map_changes)
      fail($sformatf("%0d directory entries moved to a scanned copy", map_changes));
    $display("%s: %0d events replayed, %0d lines checked, %0d roots, %0d formats, %0d broken, %0d probe marks",
             test, events_applied, lines_checked, roots_seen, formats_seen, errors_seen,
             probe_marks);
    $display("%s: %0d LPNs checked after the swaps, %0d hold a slot, %0d marked, %0d counts", test,
             lpns_checked, entries_swapped, entries_trimmed, counts_checked);
    $display(
        "%s: %0d images (%0d bad), %0d tokens scanned, %0d listed twice, %0d map copies, %0d entries moved, %0d tokens past the map",
        test, images_seen, bad_images_seen, tokens_checked, duplicates_seen, map_copies_seen,
        map_changes, tokens_dropped);
    $display("%s: %0d bad block-table slots, %0d with a bad copy, %0d copy reads", test,
             table_slots_bad, table_copies_bad, copy_reads);
    if (errors == 0 && u_dram.errors == 0 && u_dut.u_journal.u_chk.failures == 0 &&
        u_dut.u_journal.u_read.u_chk.failures == 0 && u_dut.u_apply.u_chk.failures == 0 &&
        u_dut.u_chk.failures == 0 && u_dut.u_swap.u_chk.failures == 0 &&
        u_dut.u_count.u_chk.failures == 0 && u_xlt.errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors + u_dram.errors + u_dut.u_apply.u_chk.failures + u_xlt.errors);
    end
    $finish;
  end

endmodule
