// Flash back end: per-die timing, spare-area tokens, map-page images and failure hooks.
module tb_top_flash
  import mm_pkg::*;
  import tb_top_pkg::*;
#(
    parameter int unsigned CHANNELS = 4,
    parameter int unsigned WAYS = 1,
    parameter int unsigned PLANES = 1,
    parameter int unsigned PAGES_PER_BLOCK = 16,
    parameter int unsigned SUPERBLOCKS = 32,
    parameter longint unsigned DIR_BASE = 64'h00_8000_0000,
    parameter longint unsigned GC_BASE = 64'h00_B000_0000
) (
    input logic clk,
    input logic rst_n,

    input  logic                    m_fw_tvalid,
    output logic                    m_fw_tready,
    input  logic [           127:0] m_fw_tdata,
    input  logic                    m_fw_tlast,
    input  logic [MM_CHANNEL_W-1:0] m_fw_tdest,

    output logic         s_fs_tvalid,
    input  logic         s_fs_tready,
    output logic [127:0] s_fs_tdata
);

  localparam int unsigned DIES = CHANNELS * WAYS;
  localparam int unsigned PLANE_W = mm_log2(PLANES);
  localparam int unsigned DIE_W = mm_log2(DIES);
  localparam int unsigned PAGE_W = mm_log2(PAGES_PER_BLOCK);
  localparam longint unsigned SLOTS_PER_SB = longint'(DIES) * PLANES * 4 * PAGES_PER_BLOCK;
  localparam longint unsigned SUMMARY_BYTES = (SLOTS_PER_SB * 4 + 16383) / 16384 * 16384;
  localparam longint unsigned GC_FRAME_FIRST = GC_BASE >> 12;
  // The relocation frames and the token frame
  localparam longint unsigned GC_FRAME_LIMIT = (GC_BASE + 2 * SUMMARY_BYTES + 260 * 1024) >> 12;

  // SCALED NAND TIMING (cycles of 2.35 ns, NAND times divided by 100)
  localparam int unsigned T_READ = 149;
  localparam int unsigned T_PROGRAM = 1660;
  localparam int unsigned T_ERASE = 17021;
  localparam int unsigned T_SLOT = 26;
  localparam int unsigned T_FAST_READ = 20;
  localparam int unsigned T_FAST_OTHER = 40;

  // Stream codes of a program, as the flash port shows them
  localparam int STREAM_ANY = -1;
  localparam int STREAM_SUMMARY = 4;
  localparam int STREAM_PADS = 5;

  typedef struct {
    fw_hdr_t hdr;
    fw_slot_t slots[$];
    int unsigned stage;
    longint unsigned due;
    logic [3:0] fail_mask;  // planes the fault rules fail
    int stream;
    longint unsigned received;
  } flash_op_t;

  // CONTENTS
  token_t slot_token[longint unsigned];
  frame_t slot_source[longint unsigned];  // DRAM frame each programmed slot was read from
  line_t slot_line[longint unsigned];
  line_t slot_image[longint unsigned][$];
  int unsigned next_page[longint unsigned];
  longint unsigned map_newest_image[longint unsigned];
  longint unsigned map_newest_ppa[longint unsigned];
  longint unsigned copies_of_data[longint unsigned];  // data id -> programmed slots holding it

  // A map image is named by the count of write-backs programmed up to its own, because stamps of
  // two write-backs can be equal. A relocated copy keeps the name of the image it was read from,
  // which the GC buffer frames remember.
  longint unsigned map_images = 0;
  longint unsigned image_of_slot[longint unsigned];
  longint unsigned image_of_frame[longint unsigned];

  // WEAR
  int unsigned block_erases[longint unsigned];
  int unsigned sb_block_erases[int unsigned];  // blocks of the superblock erased, over all erases
  bit programmed_sb[int unsigned];  // superblocks programmed at least once

  // FAILURE HOOKS
  bit unc_map_page[longint unsigned];  // map pages whose next load fails
  bit unc_map_copy[longint unsigned];  // PPAs of the map-page copies whose load failed
  bit unc_lpn[longint unsigned];  // LPNs whose next host read fails
  bit unc_gc_lpn[longint unsigned];  // the next one-slot GC read of any of these LPNs fails
  bit unc_gc_map_page[longint unsigned];  // the next whole-page GC read of any of these fails
  bit unc_gc_summary;  // the next whole-page GC read of the summary of a data superblock fails
  // The first release treats the data of a failed program as written, and these two hooks keep
  // that behaviour: the status fails, but the slots or the erase take effect.
  int unsigned program_fail_next;
  int unsigned erase_fail_next;

  // FAULT RULES
  // A rule fails the planes of matching programs or erases, and the failed slots are not
  // written. Fields at STREAM_ANY or -1 match anything.
  typedef struct {
    bit erase;
    int stream;
    int sb;
    int die;
    int page;
    logic [3:0] planes;  // planes to fail within the operation's mask, zero for all of them
    int unsigned count;  // matching operations still to fail
    int unsigned per_mille;  // chance that a match fails
    int page_limit;  // with page -1, only pages below this match, -1 for all
  } fault_rule_t;

  fault_rule_t fault_rules[$];

  function automatic void add_fault(bit erase, int stream, int sb, int die, int page,
                                    logic [3:0] planes, int unsigned count,
                                    int unsigned per_mille = 1000, int page_limit = -1);
    fault_rules.push_back('{erase: erase, stream: stream, sb: sb, die: die, page: page,
                            planes: planes, count: count, per_mille: per_mille,
                            page_limit: page_limit});
  endfunction

  // One entry per failed plane of a program or erase
  typedef struct {
    bit erase;
    longint unsigned cycle;
    longint unsigned reported;  // cycle its status was accepted, 0 until then
    int unsigned die;
    int unsigned plane;
    int unsigned block;
    int unsigned sb;
    int unsigned page;
    int stream;
    bit spare_expected;  // a spare was left in the plane at the report
    longint unsigned data_ids[$];
    longint unsigned map_pages[$];
  } fault_event_t;

  fault_event_t fault_log[$];
  int unsigned faults_of_op[int unsigned][$];  // op id -> fault_log indexes awaiting the status

  // BLOCK STATE AFTER FAILS
  // A block that failed a program or erase is bad from the report of its status on. Programs of a
  // program-failed block may continue below its switch point, which is the first page of its
  // superblock and die that a program after the report placed elsewhere (on the spare, or with the
  // plane left out).
  bit failed_slot[longint unsigned];  // slots of failed and cut programs, never readable
  bit unc_slot[longint unsigned];  // slots whose GC read failed; host reads fail too
  int unsigned bad_block_fault[longint unsigned];  // block key -> fault_log index
  longint unsigned bad_of_position[longint unsigned][$];  // key of (die, plane, sb) -> bad blocks
  int unsigned switch_point[longint unsigned];  // bad block key -> first page served elsewhere
  int unsigned spare_of_grown[longint unsigned];  // bad block key -> its spare
  longint unsigned owner_of_spare[longint unsigned];  // block key of a run-time spare -> bad block
  bit spare_programmed[longint unsigned];  // bad block keys whose spare has taken a program
  bit replaced_block[longint unsigned];  // bad blocks whose superblock has been erased since
  int unsigned spares_used[int unsigned];  // die x 4 + plane -> spares taken, factory ones included
  int unsigned spare_limit;  // SPARE_LIMIT as the test set it
  bit retire_mark[int unsigned];  // superblocks to retire at their next erase
  bit summary_lost[int unsigned];  // superblocks with a summary page that cannot be read
  bit retired_sb[int unsigned];
  int unsigned retire_expected;
  longint unsigned program_fails;
  longint unsigned bad_block_accesses;

  initial spare_limit = 13'h1FFF;

  bit trace;

  initial trace = $test$plusargs("flash_trace");

  // STATISTICS
  longint unsigned map_reads;
  longint unsigned host_reads;
  longint unsigned programs;
  longint unsigned erases;
  longint unsigned erase_fails;
  longint unsigned map_unc_events;
  longint unsigned gc_unc_events;
  longint unsigned gc_unc_ppa;
  longint unsigned gc_unc_lpn;
  longint unsigned gc_map_unc_events;
  longint unsigned gc_map_unc_page;
  longint unsigned gc_map_unc_ppa;
  int unsigned gc_map_unc_sb;
  bit lost_map_page[longint unsigned];  // map pages lost to a failed GC read (DR-17)
  longint unsigned lost_page_loads;  // map loads of a slot whose GC read failed
  longint unsigned gc_summary_unc_events;
  int unsigned gc_summary_unc_sb;
  longint unsigned token_reads;  // one-slot GC reads in superblocks without a summary
  int unsigned live_at_gc_start[int unsigned];  // live slots of such a superblock at its first GC read
  longint unsigned gc_reads;
  longint unsigned summary_reads;
  longint unsigned map_relocations;
  longint unsigned map_relocation_units;  // map-stream programs that hold a relocated map page
  longint unsigned map_relocation_pads;  // pad slots in those programs
  longint unsigned live_data_erased;
  longint unsigned summary_arrived[int unsigned];  // superblock -> arrival of its summary program
  longint unsigned gc_read_first[int unsigned];  // superblock -> first GC read since its erase

  // PROGRAMMED SLOTS BY TOKEN, counted as the beats cross the flash work port
  longint unsigned slots_host;  // data slots of a version not seen before
  longint unsigned slots_moved;  // data slots of a version already programmed
  longint unsigned slots_map;
  longint unsigned slots_summary;
  longint unsigned slots_pad;
  longint unsigned slots_image;  // checkpoint image slots, which carry a pad token and count as pads
  bit seen_version[longint unsigned];
  bit version_written[longint unsigned];  // data versions with a successful program

  // Extra array-program time, for a slow flash
  int unsigned program_extra;
  int unsigned map_program_extra;  // added to programs of the map stream only
  int unsigned summary_program_extra;  // added to summary programs only
  int unsigned erase_extra;  // added to erases in the fast mode

  // HELD PROGRAMS
  // In the fast mode a test can hold programs of chosen kinds, or erases, at the flash and let
  // them finish later. A program or erase that arrives for a block with a held operation waits
  // behind it, so that the pages of a block still finish in order.
  localparam int HOLD_SUMMARY = 0;
  localparam int HOLD_PAD = 1;  // a data or GC unit with a pad slot
  localparam int HOLD_MAP = 2;
  localparam int HOLD_IMAGE = 3;
  localparam int HOLD_GC = 4;
  localparam int HOLD_ERASE = 5;
  localparam int HOLD_KINDS = 6;

  int unsigned hold_left[HOLD_KINDS];  // programs of each kind still to hold
  int unsigned held_count[HOLD_KINDS];  // programs of each kind held so far
  flash_op_t held_ops[$];
  bit held_block[longint unsigned];

  // DRAWN TIMING
  // With drawn_timing set, each operation takes a latency drawn from the range of its kind. Programs
  // and erases of a die still finish in their order of arrival, while reads pass them.
  bit drawn_timing;
  int unsigned read_min = 20;
  int unsigned read_max = 80;
  int unsigned relocation_read_min = 20;  // reads of data or map slots into the GC buffer
  int unsigned relocation_read_max = 80;
  int unsigned program_min = 60;  // programs and erases
  int unsigned program_max = 250;
  flash_op_t drawn_ops[$];
  longint unsigned die_write_due[int unsigned];

  // Every one-slot GC read of a data slot reads uncorrectable while this is set
  bit unc_gc_data;

  // An operation still at the flash when software erases it finishes with status 0 and leaves the
  // erased contents alone
  bit stale_op[int unsigned];
  longint unsigned stale_finished;

  // RELOCATION SEEN AT THE PORT
  bit collect_relocating;
  longint unsigned relocating_lpns[$];  // LPNs of one-slot GC reads, as their headers arrive
  bit map_victim_sb[int unsigned];  // superblocks whose map pages GC has started to read
  longint unsigned loads_from_map_victim;  // map loads sent to such a superblock before its erase
  longint unsigned loads_behind_erase;  // map loads queued behind an erase on their die

  // QUEUES
  flash_op_t die_queue[int unsigned][$];
  flash_op_t fast_reads[$];
  flash_op_t fast_programs[$];
  flash_op_t fast_map_programs[$];  // held longer by map_program_extra
  flash_op_t fast_summary_programs[$];  // held longer by summary_program_extra
  flash_op_t fast_others[$];
  flash_op_t due_ops[$];  // operations finishing in this cycle
  longint unsigned channel_free_at[int unsigned];
  fs_desc_t status_queue[$];
  bit op_in_flight[int unsigned];
  flash_op_t receiving;
  bit receiving_busy;
  int unsigned beats_left;
  logic [MM_CHANNEL_W-1:0] receiving_dest;

  function automatic longint unsigned slot_key(int unsigned die, int unsigned plane,
                                               int unsigned block, int unsigned page,
                                               int unsigned slot);
    return (((longint'(block) * 256 + page) * 256 + die) * 4 + plane) * 4 + slot;
  endfunction

  function automatic longint unsigned block_key(int unsigned die, int unsigned plane,
                                                int unsigned block);
    return (longint'(block) * 256 + die) * 4 + plane;
  endfunction

  // FACTORY BAD BLOCKS
  // A listed bad block is never touched, and its spare stands in for it under the superblock's
  // PPAs. The spares are the ones the format is expected to choose, from a model of its own.
  int unsigned spare_of_bad[longint unsigned];  // block key of a bad block -> its spare
  int unsigned sb_of_spare[longint unsigned];  // block key of a spare -> its superblock
  longint unsigned spare_accesses;

  function automatic void declare_bad_block(int unsigned die, int unsigned plane, int unsigned sb,
                                            int unsigned spare);
    spare_of_bad[block_key(die, plane, sb)] = spare;
    sb_of_spare[block_key(die, plane, spare)] = sb;
    if (!spares_used.exists(die * 4 + plane)) spares_used[die*4+plane] = 0;
    spares_used[die*4+plane]++;
  endfunction

  function automatic bit spare_left(int unsigned die, int unsigned plane);
    int unsigned taken;
    taken = spares_used.exists(die * 4 + plane) ? spares_used[die*4+plane] : 0;
    return taken < spare_limit && SUPERBLOCKS + taken < 13'h1FFF;
  endfunction

  // A run-time spare is the next one of its plane in the order the fails are reported, as mm_fail
  // hands them out. A program fail takes its switch page from the first later program that
  // places the plane elsewhere.
  function automatic void take_spare(int unsigned index);
    longint unsigned bad_key;
    int unsigned die;
    int unsigned plane;
    int unsigned spare;
    die = fault_log[index].die;
    plane = fault_log[index].plane;
    bad_key = block_key(die, plane, fault_log[index].block);
    if (!spares_used.exists(die * 4 + plane)) spares_used[die*4+plane] = 0;
    spare = SUPERBLOCKS + spares_used[die*4+plane];
    spares_used[die*4+plane]++;
    spare_of_grown[bad_key] = spare;
    owner_of_spare[block_key(die, plane, spare)] = bad_key;
    sb_of_spare[block_key(die, plane, spare)] = fault_log[index].sb;
    if (fault_log[index].erase) switch_point[bad_key] = 0;
  endfunction

  // A block that serves its position from a switch page above 0, taken by a program fail since
  // the last erase of the superblock. A fail of it is at or above that switch page.
  function automatic bit spare_since_erase(int unsigned die, int unsigned plane, int unsigned sb,
                                           int unsigned block);
    longint unsigned position;
    position = block_key(die, plane, sb);
    if (!bad_of_position.exists(position)) return 0;
    foreach (bad_of_position[position][i]) begin
      if (spare_of_grown.exists(bad_of_position[position][i]) &&
          spare_of_grown[bad_of_position[position][i]] == block &&
          !fault_log[bad_block_fault[bad_of_position[position][i]]].erase &&
          !replaced_block.exists(bad_of_position[position][i]))
        return 1;
    end
    return 0;
  endfunction

  // Superblocks whose summary page is not programmed or cannot be read. A plane left out on
  // a die of the summary units takes its part of the summary with it.
  localparam longint unsigned SUMMARY_UNITS = (SLOTS_PER_SB * 4 + PLANES * 16384 - 1) /
      (PLANES * 16384);

  function automatic void leave_plane_out(int unsigned die, int unsigned plane, int unsigned sb);
    if (longint'(die) + SUMMARY_UNITS >= DIES) summary_lost[sb] = 1;
  endfunction

  // The first page of a bad block's position served elsewhere. The old block must hold no page at
  // or above it.
  function automatic void note_switch(longint unsigned bad_key, int unsigned page);
    if (switch_point.exists(bad_key)) return;
    switch_point[bad_key] = page;
    if (next_page.exists(bad_key) && next_page[bad_key] > page) begin
      fail($sformatf(
           "flash: failed block %0d of die %0d plane %0d holds page %0d, at or above its switch page %0d",
           bad_key >> 10, (bad_key >> 2) & 255, bad_key & 3, next_page[bad_key] - 1, page));
    end
  endfunction

  function automatic int unsigned physical_block(int unsigned die, int unsigned plane,
                                                 int unsigned sb);
    return spare_of_bad.exists(block_key(die, plane, sb)) ? spare_of_bad[block_key(die, plane, sb)]
        : sb;
  endfunction

  function automatic int unsigned superblock_of(int unsigned die, int unsigned plane,
                                                int unsigned block);
    return sb_of_spare.exists(block_key(die, plane, block)) ?
        sb_of_spare[block_key(die, plane, block)] : block;
  endfunction

  function automatic void check_block(string what, int unsigned die, int unsigned plane,
                                      int unsigned block, int unsigned page = 0);
    longint unsigned key = block_key(die, plane, block);
    if (spare_of_bad.exists(key)) begin
      fail($sformatf("flash: %s of factory bad block die %0d plane %0d block %0d", what, die, plane,
                     block));
    end else if (sb_of_spare.exists(key)) begin
      spare_accesses++;
    end else if (block >= SUPERBLOCKS) begin
      fail($sformatf("flash: %s of block %0d in die %0d plane %0d, which is no assigned spare", what,
                     block, die, plane));
    end
    if (what != "erase" && bad_block_fault.exists(key) && fault_log[bad_block_fault[key]].erase &&
        fault_log[bad_block_fault[key]].reported != 0) begin
      bad_block_accesses++;
      fail($sformatf("flash: %s of die %0d plane %0d block %0d after its erase failed", what, die,
                     plane, block));
    end
    if (what != "erase" && replaced_block.exists(key)) begin
      bad_block_accesses++;
      fail($sformatf(
           "flash: %s of die %0d plane %0d block %0d, replaced since its program fail", what, die,
           plane, block));
    end
  endfunction

  // Usable for a live entry: programmed, not failed or cut, not on a block left behind
  function automatic bit slot_usable(longint unsigned key);
    longint unsigned bkey;
    bkey = block_key((key >> 4) & 255, (key >> 2) & 3, key >> 20);
    if (!slot_token.exists(key) || failed_slot.exists(key) || unc_slot.exists(key)) return 0;
    if (cut_slot.exists(key)) return 0;
    if (replaced_block.exists(bkey)) return 0;
    if (bad_block_fault.exists(bkey) && fault_log[bad_block_fault[bkey]].erase) return 0;
    return 1;
  endfunction

  // A PPA names its superblock, and the block is the spare where that block is bad
  function automatic longint unsigned ppa_key(longint unsigned ppa);
    int unsigned slot, plane, die, page, sb, block;
    longint unsigned bkey;
    slot = ppa & 3;
    plane = (ppa >> 2) & ((1 << PLANE_W) - 1);
    die = (ppa >> (2 + PLANE_W)) & ((1 << DIE_W) - 1);
    page = (ppa >> (2 + PLANE_W + DIE_W)) & ((1 << PAGE_W) - 1);
    sb = ppa >> (2 + PLANE_W + DIE_W + PAGE_W);
    block = physical_block(die, plane, sb);
    bkey = block_key(die, plane, block);
    // A spare that failed in a later erase cycle has a spare of its own
    while (spare_of_grown.exists(bkey) && switch_point.exists(bkey) && page >= switch_point[bkey])
    begin
      block = spare_of_grown[bkey];
      bkey  = block_key(die, plane, block);
    end
    return slot_key(die, plane, block, page, slot);
  endfunction

  function automatic longint unsigned make_ppa(int unsigned die, int unsigned plane,
                                               int unsigned block, int unsigned page,
                                               int unsigned slot);
    longint unsigned sb = superblock_of(die, plane, block);
    return ((((sb << PAGE_W) | page) << DIE_W | die) << PLANE_W | plane) << 2 | slot;
  endfunction

  function automatic bit in_gc_buffer(longint unsigned frame);
    return frame >= GC_FRAME_FIRST && frame < GC_FRAME_LIMIT;
  endfunction

  function automatic void clear_contents();
    slot_token.delete();
    slot_source.delete();
    slot_line.delete();
    slot_image.delete();
    next_page.delete();
    map_newest_image.delete();
    map_newest_ppa.delete();
    copies_of_data.delete();
    image_of_slot.delete();
    image_of_frame.delete();
    seen_version.delete();
    programmed_sb.delete();
    block_erases.delete();
    sb_block_erases.delete();
    map_victim_sb.delete();
    relocating_lpns.delete();
    flash_read_key.delete();
    flash_unc_frame.delete();
    live_at_gc_start.delete();
    summary_arrived.delete();
    gc_read_first.delete();
    version_written.delete();
    failed_slot.delete();
    unc_slot.delete();
    lost_map_page.delete();
    unc_map_copy.delete();
    bad_block_fault.delete();
    bad_of_position.delete();
    switch_point.delete();
    spare_of_grown.delete();
    owner_of_spare.delete();
    spare_programmed.delete();
    replaced_block.delete();
    retire_mark.delete();
    summary_lost.delete();
    retired_sb.delete();
    fault_log.delete();
    faults_of_op.delete();
    cut_programs = 0;
    cut_erases = 0;
    cut_slot.delete();
    sb_events.delete();
    sb_open_seen.delete();
    sb_episodes.delete();
    erase_arrivals.delete();
    data_history.delete();
  endfunction

  // SUPERBLOCK EVENTS SEEN AT THE PORT
  // An open is the first program into a superblock since its erase, a close is implied by a GC
  // read of its summary, and an erase is its first block erase after a program.
  typedef struct {
    journal_kind_e kind;
    longint unsigned cycle;
    int stream;
  } sb_event_t;

  sb_event_t sb_events[int unsigned][$];
  bit sb_open_seen[int unsigned];

  // Stream of the program that opened the superblock last, as the port showed it
  function automatic int opened_stream(int unsigned sb);
    if (!sb_events.exists(sb)) return STREAM_ANY;
    for (int i = sb_events[sb].size() - 1; i >= 0; i--) begin
      if (sb_events[sb][i].kind == JR_SB_OPEN) return sb_events[sb][i].stream;
    end
    return STREAM_ANY;
  endfunction

  function automatic void note_sb_event(int unsigned sb, journal_kind_e kind, int stream);
    if (kind == JR_SB_OPEN) begin
      if (sb_open_seen.exists(sb)) return;
      sb_open_seen[sb] = 1;
    end else if (kind == JR_SB_ERASE) begin
      if (!sb_open_seen.exists(sb)) return;
      sb_open_seen.delete(sb);
    end else if (sb_events.exists(sb) && sb_events[sb].size() > 0 &&
                 sb_events[sb][$].kind == JR_SB_CLOSE) begin
      return;
    end
    sb_events[sb].push_back('{kind: kind, cycle: cycle, stream: stream});
  endfunction

  // OPEN EPISODES
  // An episode of a superblock runs from its first program after an erase to its next erase, as
  // the port shows them. It is full once every die page of the superblock has a program.
  typedef struct {
    longint unsigned first;
    longint unsigned full;
    longint unsigned erased;
    int unsigned programs;
    longint unsigned last;  // latest program
  } episode_t;

  episode_t sb_episodes[int unsigned][$];
  longint unsigned erase_arrivals[$];  // cycles of erase descriptors, kept with keep_history
  longint unsigned data_history[longint unsigned][$];  // slot -> data ids, kept with keep_history

  function automatic void note_episode(int unsigned sb, bit erase);
    bit open;
    open = sb_episodes.exists(sb) && sb_episodes[sb].size() > 0 &&
        sb_episodes[sb][$].erased == NEVER;
    if (erase) begin
      if (open) sb_episodes[sb][$].erased = cycle;
      return;
    end
    if (!open) begin
      sb_episodes[sb].push_back('{first: cycle, full: NEVER, erased: NEVER, programs: 0, last: cycle});
    end
    sb_episodes[sb][$].programs++;
    sb_episodes[sb][$].last = cycle;
    if (sb_episodes[sb][$].programs == DIES * PAGES_PER_BLOCK) sb_episodes[sb][$].full = cycle;
  endfunction

  // POWER CUT
  // The flash keeps what it holds. A program that has arrived and not finished leaves its pages
  // unreadable, and an erase leaves each of its blocks either erased or unreadable, at random.
  // Work not yet finished is dropped, and no status is sent. The reset that follows keeps the
  // contents.
  bit keep_contents;
  longint unsigned cut_programs;
  longint unsigned cut_erases;
  longint unsigned cut_blocks_unreadable;
  bit cut_slot[longint unsigned];  // slots left unreadable by a cut, until their block is erased

  // Reads of the token scan may find erased, cut and failed slots, which other reads never may
  bit rebuild_reads;
  longint unsigned rebuild_token_reads;
  bit note_rebuild_reads;
  bit rebuild_read_keys[longint unsigned];  // with note_rebuild_reads, slots a rebuild has read
  longint unsigned erased_answers;

  longint unsigned image_arrivals[$];  // cycles image programs arrived

  // With watch_relocations, every page whose data slot GC reads for a relocation is noted, and the
  // first program that arrives on such a page after the erase of its superblock is flagged
  bit watch_relocations;
  longint unsigned relocation_read_at[longint unsigned];  // page key -> cycle of the last read
  longint unsigned reused_page_arrival;  // 0 until flagged
  longint unsigned reused_page_key;

  // Programs of checkpoint images carry pads with this id in every slot
  localparam logic [30:0] IMAGE_ID = 31'h7FFF_FFFF;

  function automatic bit image_program(flash_op_t op);
    if (op.hdr.op != FW_PROGRAM || op.slots.size() == 0) return 0;
    return op.slots[0].token.kind == TOKEN_PAD && op.slots[0].token.id == IMAGE_ID;
  endfunction

  function automatic void cut_program(flash_op_t op);
    for (int p = 0; p < PLANES; p++) begin
      if (!op.hdr.plane_mask[p]) continue;
      for (int s = 0; s < 4; s++) begin
        cut_slot[slot_key(op.hdr.die, p, op.hdr.block[p], op.hdr.page, s)] = 1;
      end
      next_page[block_key(op.hdr.die, p, op.hdr.block[p])] = op.hdr.page + 1;
    end
    cut_programs++;
  endfunction

  // The erase runs to its end in the model, and a block chosen unreadable then reads
  // uncorrectable on every page until it is erased again
  function automatic void cut_erase(flash_op_t op);
    finish_erase(op);
    for (int p = 0; p < PLANES; p++) begin
      if (!op.hdr.plane_mask[p] || chance(50)) continue;
      /* verilator unroll_disable */
      for (int page = 0; page < PAGES_PER_BLOCK; page++) begin
        for (int s = 0; s < 4; s++) cut_slot[slot_key(op.hdr.die, p, op.hdr.block[p], page, s)] = 1;
      end
      cut_blocks_unreadable++;
    end
    cut_erases++;
  endfunction

  function automatic void cut_op(flash_op_t op);
    if (op.hdr.op == FW_PROGRAM) cut_program(op);
    else if (op.hdr.op == FW_ERASE) cut_erase(op);
  endfunction

  // A fail whose status was never reported is unknown to the block, so its slots count as cut
  // and its block is not bad
  function automatic void forget_unreported_faults(longint unsigned cut);
    longint unsigned bkey;
    longint unsigned position;
    foreach (fault_log[i]) begin
      if (fault_log[i].reported != 0) continue;
      fault_log[i].reported = cut;
      bkey = block_key(fault_log[i].die, fault_log[i].plane, fault_log[i].block);
      if (!fault_log[i].erase) begin
        for (int s = 0; s < 4; s++) begin
          failed_slot.delete(slot_key(fault_log[i].die, fault_log[i].plane, fault_log[i].block,
                                      fault_log[i].page, s));
          cut_slot[slot_key(fault_log[i].die, fault_log[i].plane, fault_log[i].block,
                            fault_log[i].page, s)] = 1;
        end
      end
      if (!bad_block_fault.exists(bkey) || bad_block_fault[bkey] != i) continue;
      bad_block_fault.delete(bkey);
      position = block_key(fault_log[i].die, fault_log[i].plane, fault_log[i].sb);
      foreach (bad_of_position[position][k]) begin
        if (bad_of_position[position][k] == bkey) begin
          bad_of_position[position].delete(k);
          break;
        end
      end
      if (bad_of_position[position].size() == 0) bad_of_position.delete(position);
    end
  endfunction

  // The operations are cut in one loop, so that the cut functions are inlined once per call
  function automatic void power_cut();
    flash_op_t cut_ops[$];
    foreach (die_queue[d]) cut_ops = {cut_ops, die_queue[d]};
    cut_ops = {cut_ops, fast_programs, fast_map_programs, fast_summary_programs, fast_others,
               held_ops, drawn_ops};
    foreach (cut_ops[i]) cut_op(cut_ops[i]);
    if (receiving_busy) cut_program(receiving);
    fast_map_programs.delete();
    fast_summary_programs.delete();
    held_ops.delete();
    held_block.delete();
    drawn_ops.delete();
    forget_unreported_faults(cycle);
    mark_unsummarized();
    keep_contents = 1;
  endfunction

  // A superblock that holds programs and no readable summary page was open at the cut. The load
  // of mm_blk marks its summary as lost, so GC reads the tokens of its slots.
  function automatic void mark_unsummarized();
    bit summarized[int unsigned];
    int unsigned die;
    int unsigned plane;
    int unsigned block;
    foreach (slot_token[key]) begin
      if (slot_token[key].kind != TOKEN_SUMMARY || cut_slot.exists(key) || failed_slot.exists(key))
        continue;
      block = key >> 20;
      die   = (key >> 4) & 255;
      plane = (key >> 2) & 3;
      summarized[superblock_of(die, plane, block)] = 1;
    end
    foreach (sb_episodes[sb]) begin
      if (sb_episodes[sb].size() == 0 || sb_episodes[sb][$].erased != NEVER) continue;
      if (!summarized.exists(sb)) summary_lost[sb] = 1;
    end
  endfunction

  // Operations in flight at the flash, for the classes of a cut
  function automatic void activity(output int unsigned programs_by_stream[6],
                                   output int unsigned images, output int unsigned erases_now,
                                   output int unsigned gc_reads_now);
    flash_op_t ops[$];
    foreach (die_queue[d]) foreach (die_queue[d][i]) ops.push_back(die_queue[d][i]);
    foreach (fast_reads[i]) ops.push_back(fast_reads[i]);
    foreach (fast_programs[i]) ops.push_back(fast_programs[i]);
    foreach (fast_map_programs[i]) ops.push_back(fast_map_programs[i]);
    foreach (fast_summary_programs[i]) ops.push_back(fast_summary_programs[i]);
    foreach (fast_others[i]) ops.push_back(fast_others[i]);
    foreach (held_ops[i]) ops.push_back(held_ops[i]);
    foreach (drawn_ops[i]) ops.push_back(drawn_ops[i]);
    if (receiving_busy && receiving.slots.size() > 0) ops.push_back(receiving);
    programs_by_stream = '{0, 0, 0, 0, 0, 0};
    images = 0;
    erases_now = 0;
    gc_reads_now = 0;
    foreach (ops[i]) begin
      case (ops[i].hdr.op)
        FW_PROGRAM: begin
          if (image_program(ops[i])) images++;
          else if (ops[i].stream >= 0 && ops[i].stream < 6) programs_by_stream[ops[i].stream]++;
        end
        FW_ERASE: erases_now++;
        default: if (in_gc_buffer(ops[i].hdr.dest)) gc_reads_now++;
      endcase
    end
  endfunction

  // Erase count of a superblock, taken as the erases of its least-erased block
  function automatic int unsigned sb_erase_count(int unsigned sb);
    int unsigned lowest;
    lowest = '1;
    for (int unsigned die = 0; die < DIES; die++) begin
      for (int unsigned plane = 0; plane < PLANES; plane++) begin
        if (!block_erases.exists(block_key(die, plane, sb))) return 0;
        if (block_erases[block_key(die, plane, sb)] < lowest) begin
          lowest = block_erases[block_key(die, plane, sb)];
        end
      end
    end
    return lowest;
  endfunction

  // Spread over the superblocks that have been programmed, since a reserve held from the format
  // on is never worn
  function automatic void erase_spread(output int unsigned lowest, output int unsigned highest);
    int unsigned count;
    lowest  = '1;
    highest = 0;
    foreach (programmed_sb[sb]) begin
      count = sb_erase_count(sb);
      if (count < lowest) lowest = count;
      if (count > highest) highest = count;
    end
  endfunction

  // Spread over the superblocks that wear leveling acts on, free ones and closed data ones, as the
  // port shows them. Open superblocks and map superblocks are left out, and so is a superblock
  // never programmed, since a reserve held from the format on is never worn.
  function automatic void wear_spread(output int unsigned lowest, output int unsigned highest,
                                      output int unsigned open_lowest);
    int unsigned count;
    bit free;
    bit closed;
    lowest = '1;
    highest = 0;
    open_lowest = '1;
    foreach (programmed_sb[sb]) begin
      if (retired_sb.exists(sb)) continue;
      count = sb_erase_count(sb);
      free = sb_episodes.exists(sb) && sb_episodes[sb][$].erased != NEVER;
      closed = sb_episodes.exists(sb) && sb_episodes[sb][$].erased == NEVER &&
          sb_episodes[sb][$].full != NEVER;
      if (!free && !closed) begin
        if (count < open_lowest) open_lowest = count;
        continue;
      end
      if (closed && opened_stream(sb) == int'(STREAM_MAP)) continue;
      if (count < lowest) lowest = count;
      if (count > highest) highest = count;
    end
  endfunction

  // OPERATION EFFECTS
  function automatic void finish_read(flash_op_t op);
    fw_hdr_t hdr;
    fs_desc_t status;
    longint unsigned key;
    int unsigned block;
    int unsigned sb;
    token_t token;
    bit token_read;
    bit lost_summary_read;
    hdr   = op.hdr;
    block = hdr.block[hdr.plane];
    sb = superblock_of(hdr.die, hdr.plane, block);
    check_block("read", hdr.die, hdr.plane, block);
    if (trace) begin
      $display("[%0d] flash: read die %0d page %0d plane %0d slot %0d block %0d whole %0d dest %0h",
               cycle, hdr.die, hdr.page, hdr.plane, hdr.slot, block, hdr.whole_page, hdr.dest);
    end
    status = '0;
    status.op_id = hdr.op_id;
    status.status = FS_OK;
    key = slot_key(hdr.die, hdr.plane, block, hdr.page, hdr.whole_page ? 0 : hdr.slot);
    token = slot_token.exists(key) ? slot_token[key] : '0;
    status.token = token;

    // Without its summary page GC reads the token of every slot the page covers. Erased slots
    // and slots of failed programs are among them, and those read uncorrectable.
    token_read = !hdr.whole_page && in_gc_buffer(hdr.dest) && summary_lost.exists(sb);
    if (token_read) token_reads++;

    // A superblock left open or with a failed summary program at an earlier cut loses its summary
    // mark at the next cut, so GC reads its summary page again and rebuilds from tokens when the
    // read is not ok
    lost_summary_read = hdr.whole_page && in_gc_buffer(hdr.dest) && summary_lost.exists(sb) &&
        hdr.page == PAGES_PER_BLOCK - 1 && longint'(hdr.die) + SUMMARY_UNITS >= DIES;

    // TOKEN SCAN
    // During a rebuild a one-slot read outside the GC buffer is a token read. An erased slot
    // answers the erased status, and a slot of a failed or cut program reads uncorrectable.
    if (rebuild_reads && !hdr.whole_page && !in_gc_buffer(hdr.dest)) begin
      rebuild_token_reads++;
      if (note_rebuild_reads) rebuild_read_keys[key] = 1;
      if (failed_slot.exists(key) || cut_slot.exists(key) || unc_slot.exists(key)) begin
        status.status = FS_UNCORRECTABLE;
      end else if (!slot_token.exists(key)) begin
        status.status = FS_ERASED;
        erased_answers++;
      end else if (slot_image.exists(key)) begin
        foreach (slot_image[key][i]) frame_write(hdr.dest, slot_image[key][i], i);
      end else if (slot_line.exists(key)) begin
        frame_write(hdr.dest, data_line(MARK_FLASH, slot_line[key][223:192], slot_line[key][191:128],
                                        token));
      end
      status_queue.push_back(status);
      return;
    end

    // A page whose program was cut reads uncorrectable, and only the token scan and the token reads
    // of a lost summary may read it
    if (cut_slot.exists(key)) begin
      status.status = FS_UNCORRECTABLE;
      if (!token_read && !lost_summary_read) begin
        fail($sformatf("flash: read of die %0d plane %0d block %0d page %0d slot %0d, left unreadable by a power cut",
                       hdr.die, hdr.plane, block, hdr.page, hdr.slot));
      end
      status_queue.push_back(status);
      return;
    end

    // A page whose program failed or was cut holds no good data, so its read is uncorrectable
    if (failed_slot.exists(key)) begin
      status.status = FS_UNCORRECTABLE;
      if (!token_read && !lost_summary_read) fail($sformatf(
           "flash: read of die %0d plane %0d block %0d page %0d slot %0d, whose program failed or was cut",
           hdr.die,
           hdr.plane,
           block,
           hdr.page,
           hdr.slot
           ));
    end else if (!slot_token.exists(key) && token_read) begin
      status.status = FS_UNCORRECTABLE;
    end else if (!slot_token.exists(key) && lost_summary_read) begin
      status.status = FS_ERASED;
      erased_answers++;
    end else if (!slot_token.exists(key)) begin
      status.status = FS_ERASED;
      erased_answers++;
      fail($sformatf(
           "flash: %0s read of erased slot die %0d plane %0d block %0d page %0d slot %0d",
           in_gc_buffer(hdr.dest) ? "GC" : "host",
           hdr.die,
           hdr.plane,
           block,
           hdr.page,
           hdr.slot
           ));
    end
    if (hdr.whole_page) begin
      if (in_gc_buffer(hdr.dest)) begin
        if (token.kind == TOKEN_SUMMARY) summary_reads++;
        else gc_reads++;
      end else begin
        map_reads++;
      end
      if (slot_token.exists(key) && token.kind != TOKEN_MAP &&
          !(token.kind == TOKEN_SUMMARY && in_gc_buffer(hdr.dest))) begin
        fail($sformatf("flash: whole-page read of a slot holding token kind %0d", token.kind));
      end
      if (unc_map_page.exists(token.id) && token.kind == TOKEN_MAP && !in_gc_buffer(hdr.dest)) begin
        unc_map_page.delete(token.id);
        status.status = FS_UNCORRECTABLE;
        map_unc_events++;
        unc_map_copy[make_ppa(hdr.die, hdr.plane, block, hdr.page, 0)] = 1;
        model_map_unc(token.id);
      end else if (unc_gc_map_page.exists(token.id) && token.kind == TOKEN_MAP &&
                   in_gc_buffer(hdr.dest)) begin
        // DR-17: the relocation read of a live map page fails, and the page is lost
        unc_gc_map_page.delete();
        for (int s = 0; s < 4; s++) unc_slot[slot_key(hdr.die, hdr.plane, block, hdr.page, s)] = 1;
        status.status = FS_UNCORRECTABLE;
        gc_map_unc_events++;
        gc_map_unc_page = token.id;
        gc_map_unc_ppa = make_ppa(hdr.die, hdr.plane, block, hdr.page, 0);
        gc_map_unc_sb = superblock_of(hdr.die, hdr.plane, block);
        lost_map_page[token.id] = 1;
        model_map_unc(token.id);
      end else if (unc_gc_summary && token.kind == TOKEN_SUMMARY && in_gc_buffer(hdr.dest) &&
                   slot_token.exists(key) && opened_stream(sb) != int'(STREAM_MAP)) begin
        // The summary read of a data victim fails, and the page stays unreadable
        unc_gc_summary = 0;
        for (int s = 0; s < 4; s++) unc_slot[slot_key(hdr.die, hdr.plane, block, hdr.page, s)] = 1;
        status.status = FS_UNCORRECTABLE;
        gc_summary_unc_events++;
        gc_summary_unc_sb = sb;
        summary_lost[sb] = 1;
        live_at_gc_start[sb] = live_slots(sb);
      end else if (unc_slot.exists(key)) begin
        // A load that took the old location before the directory swap reads the failed page
        status.status = FS_UNCORRECTABLE;
        if (!in_gc_buffer(hdr.dest)) lost_page_loads++;
      end else begin
        for (int s = 0; s < 4; s++) begin
          key = slot_key(hdr.die, hdr.plane, block, hdr.page, s);
          if (slot_image.exists(key)) begin
            foreach (slot_image[key][i]) frame_write(hdr.dest + s, slot_image[key][i], i);
          end
          if (in_gc_buffer(hdr.dest + s) && image_of_slot.exists(key)) begin
            image_of_frame[hdr.dest+s] = image_of_slot[key];
          end
        end
      end
    end else if (in_gc_buffer(hdr.dest)) begin
      // A relocation read copies the slot as it was programmed
      gc_reads++;
      if (slot_token.exists(key) && token.kind != TOKEN_DATA && !token_read) begin
        fail($sformatf("flash: one-slot GC read of a slot holding token kind %0d (id %0d, superblock %0d)",
                       token.kind, token.id, sb));
      end
      if (slot_token.exists(key) && token.kind == TOKEN_DATA &&
          (unc_gc_lpn.exists(token.id) || unc_gc_data)) begin
        unc_gc_lpn.delete();
        unc_slot[key] = 1;
        gc_unc_events++;
        gc_unc_ppa = make_ppa(hdr.die, hdr.plane, block, hdr.page, hdr.slot);
        gc_unc_lpn = token.id;
        status.status = FS_UNCORRECTABLE;
        model_slot_unc(token.id);
      end else if (unc_slot.exists(key)) begin
        status.status = FS_UNCORRECTABLE;
      end else if (slot_line.exists(key)) begin
        frame_write(hdr.dest, slot_line[key]);
      end
    end else begin
      host_reads++;
      flash_read_key[hdr.dest] = key;
      if (unc_slot.exists(key)) begin
        flash_unc_frame[hdr.dest] = 1;
        status.status = FS_UNCORRECTABLE;
      end else if (slot_token.exists(key) && unc_lpn.exists(token.id)) begin
        unc_lpn.delete(token.id);
        flash_unc_frame[hdr.dest] = 1;
        status.status = FS_UNCORRECTABLE;
      end else if (slot_token.exists(key)) begin
        frame_write(hdr.dest, data_line(
                    MARK_FLASH, slot_line[key][223:192], slot_line[key][191:128], token));
      end
    end
    status_queue.push_back(status);
  endfunction

  function automatic void finish_program(flash_op_t op);
    fw_hdr_t hdr;
    fs_desc_t status;
    longint unsigned key;
    longint unsigned bkey;
    fw_slot_t beat;
    line_t line;
    int unsigned block;
    hdr = op.hdr;
    programs++;
    if (trace) begin
      $display(
          "[%0d] flash: program die %0d page %0d blocks %0d/%0d/%0d/%0d mask %b kinds %0d %0d %0d %0d",
          cycle, hdr.die, hdr.page, hdr.block[0], hdr.block[1], hdr.block[2], hdr.block[3],
          hdr.plane_mask, op.slots[0].token.kind, op.slots[1].token.kind,
          op.slots[op.slots.size()-1].token.kind, op.slots[op.slots.size()-1].token.id);
    end
    for (int p = 0; p < PLANES; p++) begin
      if (!hdr.plane_mask[p]) continue;
      block = hdr.block[p];
      bkey  = block_key(hdr.die, p, block);
      check_block("program", hdr.die, p, block, hdr.page);
      programmed_sb[superblock_of(hdr.die, p, block)] = 1;
      if (op.fail_mask[p]) begin
        fail_plane(op, p);
        continue;
      end
      if (!next_page.exists(bkey)) next_page[bkey] = 0;
      if (next_page[bkey] != hdr.page) begin
        fail($sformatf(
             "flash: program of page %0d in die %0d plane %0d block %0d, expected %0d",
             hdr.page,
             hdr.die,
             p,
             block,
             next_page[bkey]
             ));
      end
      next_page[bkey] = hdr.page + 1;
      for (int s = 0; s < 4; s++) begin
        beat = op.slots[p*4+s];
        key  = slot_key(hdr.die, p, block, hdr.page, s);
        if (slot_token.exists(key)) begin
          fail($sformatf(
               "flash: program of programmed slot die %0d plane %0d block %0d page %0d",
               hdr.die,
               p,
               block,
               hdr.page
               ));
        end
        slot_token[key] = beat.token;
        slot_source[key] = beat.source;
        case (beat.token.kind)
          TOKEN_DATA: begin
            line = frame_read(beat.source);
            if (line[255:224] != MARK_DATA || line[223:192] != 32'(beat.token.id)) begin
              fail($sformatf(
                   "flash: data slot for LPN %0d sourced from frame %0h holding %0h/%0d",
                   beat.token.id,
                   beat.source,
                   line[255:224],
                   line[223:192]
                   ));
            end
            slot_line[key] = line;
            if (keep_history) data_history[key].push_back(line[191:128]);
            if (!copies_of_data.exists(line[191:128])) copies_of_data[line[191:128]] = 0;
            copies_of_data[line[191:128]]++;
            model_version(line[191:128], beat.token.id, beat.token.version);
            version_written[beat.token.version] = 1;
          end
          TOKEN_MAP: begin
            slot_image[key] = {};
            for (int i = 0; i < 128; i++) slot_image[key].push_back(frame_read(beat.source, i));
            if (s == 0 && in_gc_buffer(beat.source)) begin
              map_relocations++;
              if (image_of_frame.exists(beat.source)) begin
                image_of_slot[key] = image_of_frame[beat.source];
              end else begin
                fail($sformatf("flash: map page %0d relocated from a frame no map page was read into",
                               beat.token.id));
              end
            end else if (s == 0) begin
              map_images++;
              image_of_slot[key] = map_images;
              map_newest_image[beat.token.id] = map_images;
              map_newest_ppa[beat.token.id] = make_ppa(hdr.die, p, block, hdr.page, 0);
              unc_map_copy.delete(map_newest_ppa[beat.token.id]);
            end
          end
          TOKEN_SUMMARY: begin
            slot_image[key] = {};
            for (int i = 0; i < 128; i++) slot_image[key].push_back(frame_read(beat.source, i));
          end
          default: begin
            // An image slot is read back whole by the rebuild
            if (beat.token.id == IMAGE_ID) begin
              slot_image[key] = {};
              for (int i = 0; i < 128; i++) slot_image[key].push_back(frame_read(beat.source, i));
            end
          end
        endcase
      end
    end
    status = '0;
    status.op_id = hdr.op_id;
    status.status = FS_OK;
    if (op.fail_mask != 0) begin
      program_fails++;
      status.status = FS_PROGRAM_FAIL;
      status.fail_mask = op.fail_mask;
    end else if (program_fail_next > 0) begin
      program_fail_next--;
      status.status = FS_PROGRAM_FAIL;
      status.fail_mask = hdr.plane_mask;
    end
    status_queue.push_back(status);
  endfunction

  // The slots of a failed plane are left unwritten and unreadable, and the block turns bad once
  // the status is reported
  function automatic void fail_plane(flash_op_t op, int unsigned plane);
    fault_event_t event_entry;
    longint unsigned key;
    longint unsigned bkey;
    fw_slot_t beat;
    line_t line;
    int unsigned block;
    block = op.hdr.block[plane];
    bkey = block_key(op.hdr.die, plane, block);
    event_entry.erase = 0;
    event_entry.cycle = cycle;
    event_entry.reported = 0;
    event_entry.die = op.hdr.die;
    event_entry.plane = plane;
    event_entry.block = block;
    event_entry.sb = superblock_of(op.hdr.die, plane, block);
    event_entry.page = op.hdr.page;
    event_entry.stream = op.stream;
    event_entry.spare_expected = 0;
    event_entry.data_ids = {};
    event_entry.map_pages = {};
    if (!next_page.exists(bkey)) next_page[bkey] = 0;
    if (next_page[bkey] != op.hdr.page) begin
      fail($sformatf("flash: program of page %0d in die %0d plane %0d block %0d, expected %0d",
                     op.hdr.page, op.hdr.die, plane, block, next_page[bkey]));
    end
    next_page[bkey] = op.hdr.page + 1;
    for (int s = 0; s < 4; s++) begin
      beat = op.slots[plane*4+s];
      key  = slot_key(op.hdr.die, plane, block, op.hdr.page, s);
      failed_slot[key] = 1;
      if (beat.token.kind == TOKEN_DATA) begin
        line = frame_read(beat.source);
        event_entry.data_ids.push_back(line[191:128]);
      end else if (beat.token.kind == TOKEN_MAP && s == 0) begin
        event_entry.map_pages.push_back(beat.token.id);
      end
    end
    if (trace) begin
      $display("[%0d] flash: program fail die %0d plane %0d block %0d page %0d stream %0d", cycle,
               op.hdr.die, plane, block, op.hdr.page, op.stream);
    end
    if (!bad_block_fault.exists(bkey)) begin
      bad_block_fault[bkey] = fault_log.size();
      bad_of_position[block_key(op.hdr.die, plane, event_entry.sb)].push_back(bkey);
    end
    foreach (op.slots[i]) begin
      if (i / 4 == plane && op.slots[i].token.kind == TOKEN_SUMMARY) summary_lost[event_entry.sb] = 1;
    end
    faults_of_op[op.hdr.op_id].push_back(fault_log.size());
    fault_log.push_back(event_entry);
  endfunction

  // The directory in DRAM may trail the on-chip copy of mm_gtd, so an erased map page that it
  // still names is checked again after DIRECTORY_LAG cycles before it counts as live.
  localparam int unsigned DIRECTORY_LAG = 1000;

  typedef struct {
    longint unsigned mpn;
    longint unsigned ppa;
    longint unsigned due;
  } directory_check_t;

  directory_check_t directory_checks[$];

  function automatic void recheck_directory();
    directory_check_t check;
    logic [31:0] entry;
    longint unsigned key;
    bit rewritten;
    while (directory_checks.size() > 0 && directory_checks[0].due <= cycle) begin
      check = directory_checks.pop_front();
      entry = dram_word(DIR_BASE + check.mpn * 4);
      key = ppa_key(check.ppa);
      rewritten = slot_token.exists(key) && slot_token[key].kind == TOKEN_MAP &&
          64'(slot_token[key].id) == check.mpn;
      if (entry == {1'b0, 31'(check.ppa)} && !rewritten) begin
        live_data_erased++;
        fail($sformatf("flash: erase of PPA %08h, which the directory names for map page %0d",
                       check.ppa, check.mpn));
      end
    end
  endfunction

  // An erase must not take the last copy of data a read may still return, or the map page the
  // directory names.
  function automatic void check_erased_slot(int unsigned die, int unsigned plane,
                                            int unsigned block, int unsigned page,
                                            int unsigned slot);
    longint unsigned key;
    longint unsigned data_id;
    longint unsigned ppa;
    token_t token;
    logic [31:0] entry;
    key = slot_key(die, plane, block, page, slot);
    if (!slot_token.exists(key)) return;
    token = slot_token[key];
    ppa   = make_ppa(die, plane, block, page, slot);
    if (token.kind == TOKEN_DATA && slot_line.exists(key)) begin
      data_id = slot_line[key][191:128];
      copies_of_data[data_id]--;
      if (copies_of_data[data_id] == 0) begin
        copies_of_data.delete(data_id);
        if (model_only_value(token.id, data_id)) begin
          live_data_erased++;
          fail($sformatf("flash: erase of PPA %08h takes the only copy of LPN %0d (data id %0h)",
                         ppa, token.id, data_id));
        end
      end
    end else if (token.kind == TOKEN_MAP && slot == 0) begin
      entry = dram_word(DIR_BASE + longint'(token.id) * 4);
      if (entry == {1'b0, 31'(ppa)}) begin
        directory_checks.push_back('{mpn: token.id, ppa: ppa, due: cycle + DIRECTORY_LAG});
      end
    end
  endfunction

  function automatic void finish_erase(flash_op_t op);
    fs_desc_t status;
    fw_hdr_t  hdr;
    longint unsigned bkey;
    longint unsigned key;
    int unsigned sb;
    hdr = op.hdr;
    erases++;
    if (trace) begin
      $display("[%0d] flash: erase die %0d blocks %0d/%0d/%0d/%0d mask %b", cycle, hdr.die,
               hdr.block[0], hdr.block[1], hdr.block[2], hdr.block[3], hdr.plane_mask);
    end
    for (int p = 0; p < PLANES; p++) begin
      if (!hdr.plane_mask[p]) continue;
      bkey = block_key(hdr.die, p, hdr.block[p]);
      check_block("erase", hdr.die, p, hdr.block[p]);
      sb = superblock_of(hdr.die, p, hdr.block[p]);
      note_sb_event(sb, JR_SB_ERASE, STREAM_ANY);
      leave_bad_blocks(sb);
      summary_lost.delete(sb);
      gc_read_first.delete(sb);
      if (retire_mark.exists(sb)) begin
        retire_mark.delete(sb);
        retired_sb[sb] = 1;
      end
      next_page.delete(bkey);
      map_victim_sb.delete(superblock_of(hdr.die, p, hdr.block[p]));
      if (!block_erases.exists(bkey)) block_erases[bkey] = 0;
      block_erases[bkey]++;
      sb = superblock_of(hdr.die, p, hdr.block[p]);
      if (!sb_block_erases.exists(sb)) sb_block_erases[sb] = 0;
      sb_block_erases[sb]++;
      for (int page = 0; page < PAGES_PER_BLOCK; page++) begin
        for (int s = 0; s < 4; s++) begin
          check_erased_slot(hdr.die, p, hdr.block[p], page, s);
          key = slot_key(hdr.die, p, hdr.block[p], page, s);
          slot_token.delete(key);
          slot_source.delete(key);
          slot_line.delete(key);
          slot_image.delete(key);
          image_of_slot.delete(key);
          // The read error belonged to the data erased here, not to the slot
          unc_slot.delete(key);
          cut_slot.delete(key);
        end
      end
    end
    status = '0;
    status.op_id = hdr.op_id;
    status.status = FS_OK;
    if (op.fail_mask != 0) begin
      erase_fails++;
      status.status = FS_ERASE_FAIL;
      status.fail_mask = op.fail_mask;
      for (int p = 0; p < PLANES; p++) begin
        if (op.fail_mask[p]) fail_erase_plane(op, p);
      end
    end else if (erase_fail_next > 0) begin
      erase_fail_next--;
      erase_fails++;
      status.status = FS_ERASE_FAIL;
      status.fail_mask = hdr.plane_mask;
    end
    status_queue.push_back(status);
  endfunction

  // The erase of a superblock leaves its program-failed blocks behind: a spare serves the whole
  // block from then on, and the old block is never used again
  function automatic void leave_bad_blocks(int unsigned sb);
    foreach (bad_block_fault[bad_key]) begin
      if (fault_log[bad_block_fault[bad_key]].erase || fault_log[bad_block_fault[bad_key]].sb != sb)
        continue;
      if (fault_log[bad_block_fault[bad_key]].reported == 0 || replaced_block.exists(bad_key))
        continue;
      replaced_block[bad_key] = 1;
      if (spare_of_grown.exists(bad_key)) switch_point[bad_key] = 0;
    end
  endfunction

  function automatic void fail_erase_plane(flash_op_t op, int unsigned plane);
    fault_event_t event_entry;
    longint unsigned bkey;
    bkey = block_key(op.hdr.die, plane, op.hdr.block[plane]);
    event_entry.erase = 1;
    event_entry.cycle = cycle;
    event_entry.reported = 0;
    event_entry.die = op.hdr.die;
    event_entry.plane = plane;
    event_entry.block = op.hdr.block[plane];
    event_entry.sb = superblock_of(op.hdr.die, plane, op.hdr.block[plane]);
    event_entry.page = 0;
    event_entry.stream = STREAM_ANY;
    event_entry.spare_expected = 0;
    event_entry.data_ids = {};
    event_entry.map_pages = {};
    bad_block_fault[bkey] = fault_log.size();
    bad_of_position[block_key(op.hdr.die, plane, event_entry.sb)].push_back(bkey);
    faults_of_op[op.hdr.op_id].push_back(fault_log.size());
    fault_log.push_back(event_entry);
  endfunction

  // The block learns of the fail when it accepts the status, and mm_fail handles the fails in
  // that order. A plane with a spare left takes the next one. Otherwise its superblock is retired,
  // at once for an erase fail and at its next erase for a program fail. A later fail of a block
  // already left behind lies below its switch page and changes nothing (covered).
  function automatic void report_faults(int unsigned op_id);
    int unsigned index;
    bit refused;
    if (!faults_of_op.exists(op_id)) return;
    foreach (faults_of_op[op_id][i]) begin
      index = faults_of_op[op_id][i];
      fault_log[index].reported = cycle;
      if (bad_block_fault[block_key(
              fault_log[index].die, fault_log[index].plane, fault_log[index].block
          )] != index) begin
        continue;
      end

      // A fail of a spare that a program fail placed since the last erase is refused, and a
      // fail on the last page leaves no switch page. Both count as out of spares.
      refused = !fault_log[index].erase &&
          (fault_log[index].page + 1 >= PAGES_PER_BLOCK ||
           spare_since_erase(fault_log[index].die, fault_log[index].plane, fault_log[index].sb,
                             fault_log[index].block));
      if (!refused && spare_left(fault_log[index].die, fault_log[index].plane)) begin
        fault_log[index].spare_expected = 1;
        take_spare(index);
      end else if (fault_log[index].erase) begin
        if (!retired_sb.exists(fault_log[index].sb)) retire_expected++;
        retired_sb[fault_log[index].sb] = 1;
      end else begin
        if (!retire_mark.exists(fault_log[index].sb) && !retired_sb.exists(fault_log[index].sb))
          retire_expected++;
        retire_mark[fault_log[index].sb] = 1;
        leave_plane_out(fault_log[index].die, fault_log[index].plane, fault_log[index].sb);
      end
    end
    faults_of_op.delete(op_id);
  endfunction

  // Stream of a program as the port shows it: a data version programmed before is a relocation,
  // and host data goes to the stream its command chose
  function automatic int program_stream(flash_op_t op);
    line_t line;
    foreach (op.slots[i]) begin
      case (op.slots[i].token.kind)
        TOKEN_DATA: begin
          if (version_written.exists(op.slots[i].token.version)) return int'(STREAM_GC);
          line = frame_read(op.slots[i].source);
          return cold_data.exists(line[191:128]) ? int'(STREAM_COLD) : int'(STREAM_HOT);
        end
        TOKEN_MAP: return int'(STREAM_MAP);
        TOKEN_SUMMARY: return STREAM_SUMMARY;
        default: ;
      endcase
    end
    return STREAM_PADS;
  endfunction

  function automatic int unsigned op_superblock(fw_hdr_t hdr);
    for (int p = 0; p < PLANES; p++) begin
      if (hdr.plane_mask[p]) return superblock_of(hdr.die, p, hdr.block[p]);
    end
    return 0;
  endfunction

  function automatic void apply_faults(ref flash_op_t op);
    int unsigned sb;
    logic [3:0] planes;
    op.fail_mask = '0;
    op.stream = op.hdr.op == FW_PROGRAM ? program_stream(op) : STREAM_ANY;
    if (op.hdr.op == FW_READ) return;
    sb = op_superblock(op.hdr);
    foreach (fault_rules[i]) begin
      if (fault_rules[i].erase != (op.hdr.op == FW_ERASE)) continue;
      if (fault_rules[i].stream != STREAM_ANY && fault_rules[i].stream != op.stream) continue;
      if (fault_rules[i].sb >= 0 && fault_rules[i].sb != int'(sb)) continue;
      if (fault_rules[i].die >= 0 && fault_rules[i].die != int'(op.hdr.die)) continue;
      if (op.hdr.op == FW_PROGRAM && fault_rules[i].page >= 0 &&
          fault_rules[i].page != int'(op.hdr.page))
        continue;
      if (op.hdr.op == FW_PROGRAM && fault_rules[i].page_limit >= 0 &&
          int'(op.hdr.page) >= fault_rules[i].page_limit)
        continue;
      planes = fault_rules[i].planes == 0 ? op.hdr.plane_mask :
          fault_rules[i].planes & op.hdr.plane_mask;
      if (planes == 0) continue;
      if (($urandom % 1000) >= fault_rules[i].per_mille) continue;
      op.fail_mask = planes;
      fault_rules[i].count--;
      if (fault_rules[i].count == 0) fault_rules.delete(i);
      return;
    end
  endfunction

  // Checks of a program as it arrives: no program into a retired superblock, none into a failed
  // block at or above its switch point, and a plane left out or moved to a spare sets that point
  function automatic void note_reused_page(fw_hdr_t hdr);
    longint unsigned key;
    int unsigned sb;
    for (int p = 0; p < PLANES; p++) begin
      if (!hdr.plane_mask[p]) continue;
      key = slot_key(hdr.die, p, hdr.block[p], hdr.page, 0);
      if (!relocation_read_at.exists(key)) continue;
      sb = superblock_of(hdr.die, p, hdr.block[p]);
      foreach (sb_episodes[sb][i]) begin
        if (sb_episodes[sb][i].erased != NEVER && sb_episodes[sb][i].erased > relocation_read_at[key])
        begin
          reused_page_arrival = cycle;
          reused_page_key = key;
          return;
        end
      end
    end
  endfunction

  function automatic void check_program_arrival(fw_hdr_t hdr);
    int unsigned sb;
    longint unsigned bkey;
    longint unsigned position;
    sb = op_superblock(hdr);
    if (retired_sb.exists(sb)) begin
      fail($sformatf("flash: program of die %0d page %0d in superblock %0d, which is retired",
                     hdr.die, hdr.page, sb));
    end
    for (int p = 0; p < PLANES; p++) begin
      if (hdr.plane_mask[p] && owner_of_spare.exists(block_key(hdr.die, p, hdr.block[p]))) begin
        spare_programmed[owner_of_spare[block_key(hdr.die, p, hdr.block[p])]] = 1;
      end
      position = block_key(hdr.die, p, sb);
      if (!bad_of_position.exists(position)) continue;
      foreach (bad_of_position[position][i]) begin
        bkey = bad_of_position[position][i];
        if (fault_log[bad_block_fault[bkey]].erase || fault_log[bad_block_fault[bkey]].reported == 0
            || replaced_block.exists(bkey))
          continue;
        if (hdr.plane_mask[p] && hdr.block[p] == bkey >> 10) begin
          if (switch_point.exists(bkey) && hdr.page >= switch_point[bkey]) begin
            bad_block_accesses++;
            fail($sformatf(
                 "flash: program of failed block %0d die %0d plane %0d at page %0d, at or above its switch page %0d",
                 hdr.block[p], hdr.die, p, hdr.page, switch_point[bkey]));
          end
        end else if (!hdr.plane_mask[p]) begin
          note_switch(bkey, hdr.page);
        end else if (spare_of_grown.exists(bkey) && hdr.block[p] == spare_of_grown[bkey]) begin
          // The first program on the spare sets the switch page and the page order of the spare
          if (!switch_point.exists(bkey)) begin
            note_switch(bkey, hdr.page);
            next_page[block_key(hdr.die, p, hdr.block[p])] = hdr.page;
          end
        end
      end
    end
  endfunction

  function automatic int hold_kind(flash_op_t op);
    if (op.hdr.op == FW_ERASE) return HOLD_ERASE;
    if (op.hdr.op != FW_PROGRAM) return -1;
    if (image_program(op)) return HOLD_IMAGE;
    case (op.stream)
      STREAM_SUMMARY: return HOLD_SUMMARY;
      int'(STREAM_MAP): return HOLD_MAP;
      default: ;
    endcase
    foreach (op.slots[i]) begin
      if (op.slots[i].token.kind == TOKEN_PAD && op.slots[i].token.id == 0) return HOLD_PAD;
    end
    return op.stream == int'(STREAM_GC) ? HOLD_GC : -1;
  endfunction

  function automatic bit take_hold(flash_op_t op);
    int kind;
    bit follows;
    if (op.hdr.op == FW_READ) return 0;
    follows = 0;
    for (int p = 0; p < PLANES; p++) begin
      if (op.hdr.plane_mask[p] && held_block.exists(block_key(op.hdr.die, p, op.hdr.block[p])))
        follows = 1;
    end
    kind = hold_kind(op);
    if (!follows && (kind < 0 || hold_left[kind] == 0)) return 0;
    if (!follows) begin
      hold_left[kind]--;
      held_count[kind]++;
    end
    for (int p = 0; p < PLANES; p++) begin
      if (op.hdr.plane_mask[p]) held_block[block_key(op.hdr.die, p, op.hdr.block[p])] = 1;
    end
    held_ops.push_back(op);
    return 1;
  endfunction

  // Releases every held operation in its order of arrival and holds no more
  function automatic void release_held();
    flash_op_t op;
    foreach (hold_left[k]) hold_left[k] = 0;
    foreach (held_ops[i]) begin
      op = held_ops[i];
      op.due = cycle + T_FAST_OTHER;
      if (op.hdr.op == FW_PROGRAM) fast_programs.push_back(op);
      else fast_others.push_back(op);
    end
    held_ops.delete();
    held_block.delete();
  endfunction

  function automatic int unsigned forget_in_flight();
    foreach (op_in_flight[id]) stale_op[id] = 1;
    return stale_op.num();
  endfunction

  function automatic void finish(flash_op_t op);
    fs_desc_t status;
    if (stale_op.exists(op.hdr.op_id)) begin
      status = '0;
      status.op_id = op.hdr.op_id;
      status.status = FS_OK;
      status_queue.push_back(status);
      stale_op.delete(op.hdr.op_id);
      stale_finished++;
      return;
    end
    case (op.hdr.op)
      FW_READ: finish_read(op);
      FW_PROGRAM: finish_program(op);
      default: finish_erase(op);
    endcase
  endfunction

  function automatic void count_slot(fw_slot_t beat);
    case (beat.token.kind)
      TOKEN_DATA: begin
        if (seen_version.exists(beat.token.version)) begin
          slots_moved++;
        end else begin
          slots_host++;
          seen_version[beat.token.version] = 1;
        end
      end
      TOKEN_MAP: slots_map++;
      TOKEN_SUMMARY: slots_summary++;
      default: begin
        slots_pad++;
        if (beat.token.id == '1) slots_image++;
      end
    endcase
  endfunction

  function automatic void count_relocation_pads(flash_op_t op);
    int unsigned pads;
    bit relocated;
    pads = 0;
    relocated = 0;
    foreach (op.slots[i]) begin
      if (op.slots[i].token.kind == TOKEN_PAD) pads++;
      if (op.slots[i].token.kind == TOKEN_MAP && in_gc_buffer(op.slots[i].source)) relocated = 1;
    end
    if (relocated) begin
      map_relocation_units++;
      map_relocation_pads += pads;
    end
  endfunction

  // Data slots of a superblock that hold the only value a read of their LPN may return
  function automatic int unsigned live_slots(int unsigned sb);
    longint unsigned ppa;
    longint unsigned key;
    int unsigned live;
    live = 0;
    for (longint unsigned slot = 0; slot < SLOTS_PER_SB; slot++) begin
      ppa = (longint'(sb) << (PAGE_W + DIE_W + PLANE_W + 2)) | slot;
      key = ppa_key(ppa);
      if (!slot_line.exists(key) || !slot_usable(key) || slot_token[key].kind != TOKEN_DATA) continue;
      if (model_only_value(slot_token[key].id, slot_line[key][191:128])) live++;
    end
    return live;
  endfunction

  function automatic void note_read(fw_hdr_t hdr);
    longint unsigned key;
    int unsigned block;
    int unsigned sb;
    token_t token;
    block = hdr.block[hdr.plane];
    sb = superblock_of(hdr.die, hdr.plane, block);
    if (in_gc_buffer(hdr.dest) && summary_lost.exists(sb) && !live_at_gc_start.exists(sb)) begin
      live_at_gc_start[sb] = live_slots(sb);
    end
    if (in_gc_buffer(hdr.dest) && !gc_read_first.exists(sb)) gc_read_first[sb] = cycle;
    key = slot_key(hdr.die, hdr.plane, block, hdr.page, hdr.whole_page ? 0 : hdr.slot);
    if (!slot_token.exists(key)) return;
    token = slot_token[key];
    if (in_gc_buffer(hdr.dest)) begin
      if (!hdr.whole_page && token.kind == TOKEN_DATA && collect_relocating) begin
        relocating_lpns.push_back(token.id);
      end
      if (!hdr.whole_page && token.kind == TOKEN_DATA && watch_relocations &&
          !summary_lost.exists(sb)) begin
        relocation_read_at[slot_key(hdr.die, hdr.plane, block, hdr.page, 0)] = cycle;
      end
      if (hdr.whole_page && token.kind == TOKEN_MAP) begin
        map_victim_sb[superblock_of(hdr.die, hdr.plane, block)] = 1;
      end
      if (hdr.whole_page && token.kind == TOKEN_SUMMARY) begin
        note_sb_event(superblock_of(hdr.die, hdr.plane, block), JR_SB_CLOSE, STREAM_ANY);
      end
    end else if (hdr.whole_page && map_victim_sb.exists(block)) begin
      loads_from_map_victim++;
    end
  endfunction

  // A read into the GC buffer of anything but a summary page moves a data slot or a map page
  function automatic bit relocation_read(fw_hdr_t hdr);
    longint unsigned key;
    if (hdr.op != FW_READ || !in_gc_buffer(hdr.dest)) return 0;
    key = slot_key(hdr.die, hdr.plane, hdr.block[hdr.plane], hdr.page,
                   hdr.whole_page ? 0 : hdr.slot);
    return !slot_token.exists(key) || slot_token[key].kind != TOKEN_SUMMARY;
  endfunction

  function automatic int unsigned draw(int unsigned low, int unsigned high);
    return high > low ? low + $urandom % (high - low + 1) : low;
  endfunction

  function automatic void start_drawn(ref flash_op_t op);
    longint unsigned due;
    if (op.hdr.op == FW_READ) begin
      due = cycle + (relocation_read(op.hdr) ? draw(relocation_read_min, relocation_read_max) :
                     draw(read_min, read_max));
    end else begin
      due = cycle + draw(program_min, program_max);
      if (die_write_due.exists(op.hdr.die) && due <= die_write_due[op.hdr.die]) begin
        due = die_write_due[op.hdr.die] + 1;
      end
      die_write_due[op.hdr.die] = due;
    end
    op.due = due;
    drawn_ops.push_back(op);
  endfunction

  // One-slot reads of data slots into the GC buffer that have not finished
  function automatic int unsigned relocation_reads_on_flash();
    int unsigned count;
    longint unsigned key;
    count = 0;
    foreach (drawn_ops[i]) begin
      if (drawn_ops[i].hdr.op != FW_READ || drawn_ops[i].hdr.whole_page ||
          !in_gc_buffer(drawn_ops[i].hdr.dest))
        continue;
      key = slot_key(drawn_ops[i].hdr.die, drawn_ops[i].hdr.plane,
                     drawn_ops[i].hdr.block[drawn_ops[i].hdr.plane], drawn_ops[i].hdr.page,
                     drawn_ops[i].hdr.slot);
      if (slot_token.exists(key) && slot_token[key].kind == TOKEN_DATA) count++;
    end
    return count;
  endfunction

  // NAND TIMING
  // No operation waits at scaled timing, so a switch to the fast timing keeps each die in order
  function automatic bit scaled_idle();
    foreach (die_queue[die]) if (die_queue[die].size() != 0) return 0;
    return 1;
  endfunction

  function automatic bit erase_queued(int unsigned die);
    foreach (die_queue[die][i]) if (die_queue[die][i].hdr.op == FW_ERASE) return 1;
    return 0;
  endfunction

  // Stage 0 waits for the die or channel, stage 1 runs the first phase, stage 2 the second.
  function automatic void advance_die(int unsigned die);
    int unsigned channel;
    int unsigned slots;
    flash_op_t   op;
    channel = die % CHANNELS;
    op = die_queue[die][0];
    slots = (op.hdr.op == FW_READ) ? (op.hdr.whole_page ? 4 : 1) : PLANES * 4;
    case (op.stage)
      0: begin
        if (op.hdr.op == FW_READ) begin
          op.due   = cycle + T_READ;
          op.stage = 1;
        end else if (op.hdr.op == FW_ERASE) begin
          op.due   = cycle + T_ERASE;
          op.stage = 2;
        end else if (channel_free_at[channel] <= cycle) begin
          channel_free_at[channel] = cycle + slots * T_SLOT;
          op.due = cycle + slots * T_SLOT;
          op.stage = 1;
        end
      end
      1: begin
        if (op.due <= cycle) begin
          if (op.hdr.op == FW_READ) begin
            if (channel_free_at[channel] <= cycle) begin
              channel_free_at[channel] = cycle + slots * T_SLOT;
              op.due = cycle + slots * T_SLOT;
              op.stage = 2;
            end
          end else begin
            op.due = cycle + T_PROGRAM + program_extra +
                (op.stream == STREAM_MAP ? map_program_extra : 0) +
                (op.stream == STREAM_SUMMARY ? summary_program_extra : 0);
            op.stage = 2;
          end
        end
      end
      default: begin
        if (op.due <= cycle) begin
          due_ops.push_back(op);
          void'(die_queue[die].pop_front());
          return;
        end
      end
    endcase
    die_queue[die][0] = op;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    fw_hdr_t  hdr;
    fs_desc_t sent;
    if (!rst_n) begin
      m_fw_tready <= 1'b0;
      s_fs_tvalid <= 1'b0;
      s_fs_tdata  <= '0;
      die_queue.delete();
      fast_reads.delete();
      fast_programs.delete();
      fast_map_programs.delete();
      fast_summary_programs.delete();
      fast_others.delete();
      held_ops.delete();
      held_block.delete();
      drawn_ops.delete();
      die_write_due.delete();
      stale_op.delete();
      directory_checks.delete();
      channel_free_at.delete();
      status_queue.delete();
      op_in_flight.delete();
      receiving_busy = 0;
      faults_of_op.delete();
      if (!keep_contents) clear_contents();
    end else begin
      // WORK IN
      if (m_fw_tvalid && m_fw_tready) begin
        if (!receiving_busy) begin
          hdr = m_fw_tdata;
          receiving.hdr = hdr;
          receiving.slots.delete();
          receiving.stage = 0;
          receiving_dest  = m_fw_tdest;
          if (op_in_flight.exists(hdr.op_id)) begin
            fail($sformatf("flash: op id %0d reused while in flight", hdr.op_id));
          end
          if (int'(m_fw_tdest) != int'(hdr.die) % CHANNELS || int'(hdr.die) >= DIES) begin
            fail($sformatf("flash: die %0d sent on channel %0d", hdr.die, m_fw_tdest));
          end
          if (hdr.op == FW_READ) note_read(hdr);
          if (hdr.op == FW_ERASE) begin
            if (keep_history) erase_arrivals.push_back(cycle);
            for (int p = 0; p < PLANES; p++) begin
              if (hdr.plane_mask[p]) note_episode(superblock_of(hdr.die, p, hdr.block[p]), 1);
            end
            for (int p = 0; p < 4; p++) begin
              if ((p >= PLANES || !hdr.plane_mask[p]) && hdr.block[p] != 0) begin
                fail($sformatf("flash: erase on die %0d names block %0d for plane %0d outside its mask",
                               hdr.die, hdr.block[p], p));
              end
            end
            if (hdr.plane_mask == 0 || (PLANES < 4 && hdr.plane_mask >> PLANES != 0)) begin
              fail($sformatf("flash: erase on die %0d with plane mask %b", hdr.die, hdr.plane_mask));
            end
          end
          if (hdr.op == FW_PROGRAM) begin
            receiving_busy = 1;
            beats_left = PLANES * 4;
            if (m_fw_tlast) fail("flash: program header with tlast");
          end else begin
            if (!m_fw_tlast) fail("flash: one-beat descriptor without tlast");
          end
        end else begin
          receiving.slots.push_back(fw_slot_t'(m_fw_tdata));
          count_slot(fw_slot_t'(m_fw_tdata));
          beats_left--;
          if (m_fw_tdest != receiving_dest) fail("flash: tdest changed within a program");
          if (m_fw_tlast != (beats_left == 0)) fail("flash: tlast on the wrong program beat");
          if (beats_left == 0) receiving_busy = 0;
        end
        if (!receiving_busy) begin
          op_in_flight[receiving.hdr.op_id] = 1;
          receiving.received = cycle;
          apply_faults(receiving);
          if (receiving.hdr.op == FW_PROGRAM) begin
            check_program_arrival(receiving.hdr);
            if (receiving.stream == STREAM_MAP) count_relocation_pads(receiving);
            note_sb_event(op_superblock(receiving.hdr), JR_SB_OPEN, receiving.stream);
            if (image_program(receiving)) image_arrivals.push_back(cycle);
            if (receiving.stream == STREAM_SUMMARY) begin
              summary_arrived[op_superblock(receiving.hdr)] = cycle;
            end
            note_episode(op_superblock(receiving.hdr), 0);
            if (watch_relocations && reused_page_arrival == 0) note_reused_page(receiving.hdr);
          end
          if (drawn_timing) begin
            start_drawn(receiving);
          end else if (flash_fast) begin
            receiving.due = cycle + (receiving.hdr.op == FW_READ ? T_FAST_READ : T_FAST_OTHER);
            if (receiving.hdr.op == FW_PROGRAM) receiving.due += program_extra;
            if (receiving.hdr.op == FW_ERASE) receiving.due += erase_extra;
            if (!take_hold(receiving)) begin
              if (receiving.hdr.op == FW_PROGRAM && receiving.stream == STREAM_MAP &&
                  map_program_extra != 0) begin
                receiving.due += map_program_extra;
                fast_map_programs.push_back(receiving);
              end else if (receiving.hdr.op == FW_PROGRAM && receiving.stream == STREAM_SUMMARY &&
                           summary_program_extra != 0) begin
                receiving.due += summary_program_extra;
                fast_summary_programs.push_back(receiving);
              end else if (receiving.hdr.op == FW_READ) fast_reads.push_back(receiving);
              else if (receiving.hdr.op == FW_PROGRAM) fast_programs.push_back(receiving);
              else fast_others.push_back(receiving);
            end
          end else begin
            if (receiving.hdr.op == FW_READ && receiving.hdr.whole_page &&
                !in_gc_buffer(receiving.hdr.dest) && erase_queued(receiving.hdr.die))
              loads_behind_erase++;
            die_queue[receiving.hdr.die].push_back(receiving);
          end
        end
      end

      // OPERATIONS
      // The due operations are gathered in their old order and finished at one call site,
      // because Verilator inlines the finish functions at every call and five copies made this
      // block the slowest C++ of the bench to compile.
      recheck_directory();
      due_ops.delete();
      while (fast_reads.size() > 0 && fast_reads[0].due <= cycle) begin
        due_ops.push_back(fast_reads.pop_front());
      end
      while (fast_programs.size() > 0 && fast_programs[0].due <= cycle) begin
        due_ops.push_back(fast_programs.pop_front());
      end
      while (fast_map_programs.size() > 0 && fast_map_programs[0].due <= cycle) begin
        due_ops.push_back(fast_map_programs.pop_front());
      end
      while (fast_summary_programs.size() > 0 && fast_summary_programs[0].due <= cycle) begin
        due_ops.push_back(fast_summary_programs.pop_front());
      end
      while (fast_others.size() > 0 && fast_others[0].due <= cycle) begin
        due_ops.push_back(fast_others.pop_front());
      end
      for (int i = 0; i < drawn_ops.size();) begin
        if (drawn_ops[i].due <= cycle) begin
          due_ops.push_back(drawn_ops[i]);
          drawn_ops.delete(i);
        end else begin
          i++;
        end
      end
      foreach (die_queue[d]) begin
        if (die_queue[d].size() > 0) advance_die(d);
      end
      foreach (due_ops[i]) finish(due_ops[i]);

      // STATUS OUT
      if (s_fs_tvalid && s_fs_tready) begin
        sent = s_fs_tdata;
        op_in_flight.delete(sent.op_id);
        report_faults(sent.op_id);
        s_fs_tvalid <= 1'b0;
      end
      if (!(s_fs_tvalid && !s_fs_tready) && status_queue.size() > 0) begin
        s_fs_tvalid <= 1'b1;
        s_fs_tdata  <= status_queue.pop_front();
      end

      m_fw_tready <= !chance(fw_stall_percent);
    end
  end

endmodule
