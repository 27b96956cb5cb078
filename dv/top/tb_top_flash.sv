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
  localparam longint unsigned GC_FRAME_LIMIT = (GC_BASE + 2 * SUMMARY_BYTES + 256 * 1024) >> 12;

  // SCALED NAND TIMING (cycles of 2.35 ns, NAND times divided by 100)
  localparam int unsigned T_READ = 149;
  localparam int unsigned T_PROGRAM = 1660;
  localparam int unsigned T_ERASE = 17021;
  localparam int unsigned T_SLOT = 26;
  localparam int unsigned T_FAST_READ = 20;
  localparam int unsigned T_FAST_OTHER = 40;

  typedef struct {
    fw_hdr_t hdr;
    fw_slot_t slots[$];
    int unsigned stage;
    longint unsigned due;
  } flash_op_t;

  // CONTENTS
  token_t slot_token[longint unsigned];
  line_t slot_line[longint unsigned];
  line_t slot_image[longint unsigned][$];
  int unsigned next_page[longint unsigned];
  longint unsigned map_newest_version[longint unsigned];
  longint unsigned map_newest_ppa[longint unsigned];
  longint unsigned copies_of_data[longint unsigned];  // data id -> programmed slots holding it

  // A map image is named by the sequence of the write-back that made it. A relocated copy keeps
  // the name of the image it was read from, which the GC buffer frames remember.
  longint unsigned image_of_slot[longint unsigned];
  longint unsigned image_of_frame[longint unsigned];

  // WEAR
  int unsigned block_erases[longint unsigned];
  int unsigned sb_block_erases[int unsigned];  // blocks of the superblock erased, over all erases
  bit programmed_sb[int unsigned];  // superblocks programmed at least once

  // FAILURE HOOKS
  bit unc_map_page[longint unsigned];  // map pages whose next load fails
  bit unc_lpn[longint unsigned];  // LPNs whose next host read fails
  int unsigned program_fail_next;
  int unsigned erase_fail_next;

  bit trace;

  initial trace = $test$plusargs("flash_trace");

  // STATISTICS
  longint unsigned map_reads;
  longint unsigned host_reads;
  longint unsigned programs;
  longint unsigned erases;
  longint unsigned erase_fails;
  longint unsigned map_unc_events;
  longint unsigned gc_reads;
  longint unsigned summary_reads;
  longint unsigned map_relocations;
  longint unsigned live_data_erased;

  // PROGRAMMED SLOTS BY TOKEN, counted as the beats cross the flash work port
  longint unsigned slots_host;  // data slots of a version not seen before
  longint unsigned slots_moved;  // data slots of a version already programmed
  longint unsigned slots_map;
  longint unsigned slots_summary;
  longint unsigned slots_pad;
  bit seen_version[longint unsigned];

  // Extra array-program time, for a slow flash
  int unsigned program_extra;

  // RELOCATION SEEN AT THE PORT
  bit collect_relocating;
  longint unsigned relocating_lpns[$];  // LPNs of one-slot GC reads, as their headers arrive
  bit map_victim_sb[int unsigned];  // superblocks whose map pages GC has started to read
  longint unsigned loads_from_map_victim;  // map loads sent to such a superblock before its erase

  // QUEUES
  flash_op_t die_queue[int unsigned][$];
  flash_op_t fast_reads[$];
  flash_op_t fast_programs[$];
  flash_op_t fast_others[$];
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
                                      int unsigned block);
    longint unsigned key = block_key(die, plane, block);
    if (spare_of_bad.exists(key)) begin
      fail($sformatf("flash: %s of factory bad block die %0d plane %0d block %0d", what, die, plane,
                     block));
    end else if (sb_of_spare.exists(key)) begin
      spare_accesses++;
    end else if (block >= SUPERBLOCKS) begin
      fail($sformatf("flash: %s of block %0d in die %0d plane %0d, which is no assigned spare",
                     what, block, die, plane));
    end
  endfunction

  // A PPA names its superblock, and the block is the spare where that block is bad
  function automatic longint unsigned ppa_key(longint unsigned ppa);
    int unsigned slot, plane, die, page, sb;
    slot = ppa & 3;
    plane = (ppa >> 2) & ((1 << PLANE_W) - 1);
    die = (ppa >> (2 + PLANE_W)) & ((1 << DIE_W) - 1);
    page = (ppa >> (2 + PLANE_W + DIE_W)) & ((1 << PAGE_W) - 1);
    sb = ppa >> (2 + PLANE_W + DIE_W + PAGE_W);
    return slot_key(die, plane, physical_block(die, plane, sb), page, slot);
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
    slot_line.delete();
    slot_image.delete();
    next_page.delete();
    map_newest_version.delete();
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

  // OPERATION EFFECTS
  function automatic void finish_read(flash_op_t op);
    fw_hdr_t hdr;
    fs_desc_t status;
    longint unsigned key;
    int unsigned block;
    token_t token;
    hdr   = op.hdr;
    block = hdr.block[hdr.plane];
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
    if (!slot_token.exists(key)) begin
      fail($sformatf(
           "flash: read of erased slot die %0d plane %0d block %0d page %0d slot %0d",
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
        model_map_unc(token.id);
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
      if (slot_token.exists(key) && token.kind != TOKEN_DATA) begin
        fail($sformatf("flash: one-slot GC read of a slot holding token kind %0d", token.kind));
      end
      if (slot_line.exists(key)) frame_write(hdr.dest, slot_line[key]);
    end else begin
      host_reads++;
      flash_read_key[hdr.dest] = key;
      if (slot_token.exists(key) && unc_lpn.exists(token.id)) begin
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
      check_block("program", hdr.die, p, block);
      programmed_sb[superblock_of(hdr.die, p, block)] = 1;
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
            if (!copies_of_data.exists(line[191:128])) copies_of_data[line[191:128]] = 0;
            copies_of_data[line[191:128]]++;
            model_version(line[191:128], beat.token.id, beat.token.version);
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
              image_of_slot[key] = beat.token.version;
              if (!map_newest_version.exists(
                      beat.token.id
                  ) || map_newest_version[beat.token.id] < beat.token.version) begin
                map_newest_version[beat.token.id] = beat.token.version;
                map_newest_ppa[beat.token.id] = make_ppa(hdr.die, p, block, hdr.page, 0);
              end
            end
          end
          TOKEN_SUMMARY: begin
            slot_image[key] = {};
            for (int i = 0; i < 128; i++) slot_image[key].push_back(frame_read(beat.source, i));
          end
          default: ;
        endcase
      end
    end
    status = '0;
    status.op_id = hdr.op_id;
    status.status = FS_OK;
    if (program_fail_next > 0) begin
      program_fail_next--;
      status.status = FS_PROGRAM_FAIL;
      status.fail_mask = hdr.plane_mask;
    end
    status_queue.push_back(status);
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
          slot_line.delete(key);
          slot_image.delete(key);
          image_of_slot.delete(key);
        end
      end
    end
    status = '0;
    status.op_id = hdr.op_id;
    status.status = FS_OK;
    if (erase_fail_next > 0) begin
      erase_fail_next--;
      erase_fails++;
      status.status = FS_ERASE_FAIL;
      status.fail_mask = hdr.plane_mask;
    end
    status_queue.push_back(status);
  endfunction

  function automatic void finish(flash_op_t op);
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
      default: slots_pad++;
    endcase
  endfunction

  function automatic void note_read(fw_hdr_t hdr);
    longint unsigned key;
    int unsigned block;
    token_t token;
    block = hdr.block[hdr.plane];
    key = slot_key(hdr.die, hdr.plane, block, hdr.page, hdr.whole_page ? 0 : hdr.slot);
    if (!slot_token.exists(key)) return;
    token = slot_token[key];
    if (in_gc_buffer(hdr.dest)) begin
      if (!hdr.whole_page && token.kind == TOKEN_DATA && collect_relocating) begin
        relocating_lpns.push_back(token.id);
      end
      if (hdr.whole_page && token.kind == TOKEN_MAP) begin
        map_victim_sb[superblock_of(hdr.die, hdr.plane, block)] = 1;
      end
    end else if (hdr.whole_page && map_victim_sb.exists(block)) begin
      loads_from_map_victim++;
    end
  endfunction

  // NAND TIMING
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
            op.due   = cycle + T_PROGRAM + program_extra;
            op.stage = 2;
          end
        end
      end
      default: begin
        if (op.due <= cycle) begin
          finish(op);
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
      fast_others.delete();
      directory_checks.delete();
      channel_free_at.delete();
      status_queue.delete();
      op_in_flight.delete();
      receiving_busy = 0;
      clear_contents();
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
          if (flash_fast) begin
            receiving.due = cycle + (receiving.hdr.op == FW_READ ? T_FAST_READ : T_FAST_OTHER);
            if (receiving.hdr.op == FW_PROGRAM) receiving.due += program_extra;
            if (receiving.hdr.op == FW_READ) fast_reads.push_back(receiving);
            else if (receiving.hdr.op == FW_PROGRAM) fast_programs.push_back(receiving);
            else fast_others.push_back(receiving);
          end else begin
            die_queue[receiving.hdr.die].push_back(receiving);
          end
        end
      end

      // OPERATIONS
      recheck_directory();
      while (fast_reads.size() > 0 && fast_reads[0].due <= cycle) finish(fast_reads.pop_front());
      while (fast_programs.size() > 0 && fast_programs[0].due <= cycle) begin
        finish(fast_programs.pop_front());
      end
      while (fast_others.size() > 0 && fast_others[0].due <= cycle) begin
        finish(fast_others.pop_front());
      end
      foreach (die_queue[d]) begin
        if (die_queue[d].size() > 0) advance_die(d);
      end

      // STATUS OUT
      if (s_fs_tvalid && s_fs_tready) begin
        sent = s_fs_tdata;
        op_in_flight.delete(sent.op_id);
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
