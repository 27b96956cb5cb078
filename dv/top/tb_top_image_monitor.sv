// Checkpoint images and checkpoint superblocks, judged at the flash ports and in the journal.
module tb_top_image_monitor
  import mm_pkg::*;
  import tb_top_pkg::*;
  import tb_top_journal_pkg::*;
#(
    parameter int unsigned CHANNELS = 4,
    parameter int unsigned WAYS = 1,
    parameter int unsigned PLANES = 1,
    parameter int unsigned PAGES_PER_BLOCK = 16,
    parameter int unsigned SUPERBLOCKS = 32,
    parameter longint unsigned MAP_PAGES = 2,
    parameter longint unsigned DIR_BASE = 64'h00_8000_0000,
    parameter longint unsigned BLK_BASE = 64'h00_9000_0000
) (
    input logic         clk,
    input logic         rst_n,
    input logic         m_fw_tvalid,
    input logic         m_fw_tready,
    input logic [127:0] m_fw_tdata,
    input logic         s_fs_tvalid,
    input logic         s_fs_tready,
    input logic [127:0] s_fs_tdata
);

  localparam int unsigned DIES = CHANNELS * WAYS;
  localparam longint unsigned BLOCKS = longint'(SUPERBLOCKS) * DIES * PLANES;
  localparam int unsigned PLANE_W = mm_log2(PLANES);
  localparam int unsigned DIE_W = mm_log2(DIES);
  localparam int unsigned PAGE_W = mm_log2(PAGES_PER_BLOCK);
  localparam int unsigned SB_SHIFT = 2 + PLANE_W + DIE_W + PAGE_W;
  localparam longint unsigned UNIT_SLOTS = PLANES * 4;
  localparam longint unsigned DIR_SLOTS = (MAP_PAGES * 4 + 4095) / 4096;
  localparam longint unsigned BLK_SLOTS = (BLOCKS * 8 + 4095) / 4096;
  localparam longint unsigned SB_PAGE_SLOTS = UNIT_SLOTS * DIES;
  localparam longint unsigned COPY_OFFSET = (BLK_SLOTS + SB_PAGE_SLOTS - 1) / SB_PAGE_SLOTS *
      SB_PAGE_SLOTS;  // second copy of the block table
  localparam longint unsigned FIRST_COPY = DIR_SLOTS + COPY_OFFSET;
  localparam longint unsigned IMAGE_SLOTS = FIRST_COPY + BLK_SLOTS;
  localparam longint unsigned ENTRIES = DIES * PLANES;  // block-table entries of a superblock
  localparam longint unsigned TABLE_SLOTS = (ENTRIES * 8 + 4095) / 4096;
  localparam logic [30:0] IMAGE_ID = 31'h7FFF_FFFF;
  localparam logic [30:0] PAD_ID = 31'd0;
  localparam int unsigned SHOWN_LIMIT = 12;

  // STATE
  bit watch;  // set by a test before its start-up, together with the journal monitor
  bit judge_images = 1;  // roots and pad tokens, left out by tests of other features

  typedef struct {
    token_t token;
    longint unsigned source;
    longint unsigned arrived;
    longint unsigned done;  // status accepted, NEVER until then
    bit failed;
    int unsigned block;  // physical block that the program went to
  } slot_record_t;

  slot_record_t slot_of[longint unsigned];  // PPA -> last program into a checkpoint superblock
  line_t content_of[longint unsigned][$];  // PPA -> the 4 KiB of an image slot at its arrival
  longint unsigned ppas_of_sb[int unsigned][$];
  longint unsigned ppas_of_op[int unsigned][$];  // op id -> PPAs awaiting the status

  bit ckpt_open[int unsigned];  // opened with the checkpoint flag and not closed
  bit ckpt_held[int unsigned];  // opened with the checkpoint flag and not erased since
  longint unsigned live_image;  // first PPA named by the latest acknowledged root, NEVER for none

  // Set by a test after a format that keeps grown bad blocks: flash model block keys and
  // superblocks that no program or erase may reach
  bit bad_block[longint unsigned];
  bit retired_sb[int unsigned];
  longint unsigned cursor;  // next journal record to take
  int unsigned roots_checked;

  typedef struct {
    longint unsigned cycle;
    logic [63:0] old_value;
    logic [63:0] new_value;
  } change_t;

  change_t history[longint unsigned][$];  // journal monitor key -> DRAM changes since the format

  // COUNTS
  int unsigned images_good;
  int unsigned table_blocks_checked;
  int unsigned images_bad;
  int unsigned ckpt_opens;
  int unsigned ckpt_closes;
  int unsigned ckpt_erases;
  int unsigned image_slots_failed;
  int unsigned entries_checked;
  int unsigned entries_after_start;  // image entries that took a change journaled after the start
  int unsigned shown;

  function automatic void image_fail(string message);
    if (shown++ < SHOWN_LIMIT) fail({"image: ", message});
    else error_count++;
  endfunction

  // Token faults of pads come with every padded unit, so only the first few are shown
  int unsigned pad_faults;

  function automatic void pad_fail(string message);
    if (!judge_images) return;
    if (pad_faults++ < 3) fail({"image: ", message});
    else error_count++;
  endfunction

  function automatic void restart();
    slot_of.delete();
    content_of.delete();
    ppas_of_sb.delete();
    ppas_of_op.delete();
    ckpt_open.delete();
    ckpt_held.delete();
    history.delete();
    live_image = NEVER;
    cursor = 0;
    roots_checked = 0;
  endfunction

  initial restart();

  function automatic int unsigned sb_of_ppa(longint unsigned ppa);
    return int'(ppa >> SB_SHIFT);
  endfunction

  function automatic longint unsigned ppa_of(int unsigned sb, int unsigned page, int unsigned die,
                                             int unsigned plane, int unsigned slot);
    return ((((longint'(sb) << PAGE_W | page) << DIE_W | die) << PLANE_W | plane) << 2) | slot;
  endfunction

  function automatic longint unsigned source_of(longint unsigned index);
    if (index < DIR_SLOTS) return (DIR_BASE >> 12) + index;
    if (index >= FIRST_COPY) return (BLK_BASE >> 12) + index - FIRST_COPY;
    return (BLK_BASE >> 12) + index - DIR_SLOTS;
  endfunction

  // Slots between the two copies of the block table are pads
  function automatic bit gap_slot(longint unsigned index);
    return index >= DIR_SLOTS + BLK_SLOTS && index < FIRST_COPY;
  endfunction

  // ENTRY HISTORY
  function automatic logic [63:0] mask_of(longint unsigned key);
    return key < MAP_PAGES ? 64'hFFFF_FFFF : 64'h001F_FFFF_FFFF_FFFF;
  endfunction

  function automatic void take_changes();
    jw_entry_change_t change;
    while (jw_entry_changes.size() > 0) begin
      change = jw_entry_changes.pop_front();
      if (((change.old_value ^ change.new_value) & mask_of(change.key)) == 0) continue;
      history[change.key].push_back('{cycle: change.cycle, old_value: change.old_value,
                                    new_value: change.new_value});
    end
  endfunction

  function automatic logic [63:0] value_at(longint unsigned key, longint unsigned at);
    logic [63:0] value;
    if (!history.exists(key) || history[key].size() == 0) return jw_entry_now[key];
    value = history[key][0].old_value;
    foreach (history[key][i]) begin
      if (history[key][i].cycle > at) break;
      value = history[key][i].new_value;
    end
    return value;
  endfunction

  // First cycle at or after from in which the masked entry equals want, NEVER if it never did
  function automatic longint unsigned reached(longint unsigned key, logic [63:0] want,
                                              logic [63:0] mask, longint unsigned from);
    if (((value_at(key, from) ^ want) & mask) == 0) return from;
    if (!history.exists(key)) return NEVER;
    foreach (history[key][i]) begin
      if (history[key][i].cycle > from && ((history[key][i].new_value ^ want) & mask) == 0) begin
        return history[key][i].cycle;
      end
    end
    return NEVER;
  endfunction

  // The queue arguments and locals of a function inlined into a clocked process are built and freed
  // in every cycle. This pure function is therefore kept out of line, the program beats are passed
  // by reference and the scratch queue of note_erase is static.
  function automatic longint unsigned last_before(longint unsigned numbers[$],
                                                  longint unsigned limit);
    /* verilator no_inline_task */
    longint unsigned found;
    found = NEVER;
    foreach (numbers[i]) if (numbers[i] < limit) found = numbers[i];
    return found;
  endfunction

  // The entry must show every change journaled before the start record. From the cycle in
  // which the last of them reached DRAM, any value the entry held up to the read is accepted,
  // because a change journaled after the start may be in the image too.
  function automatic void check_entry(int unsigned k, longint unsigned index, longint unsigned key,
                                      logic [63:0] seen, longint unsigned read_at);
    longint unsigned start;
    longint unsigned low;
    longint unsigned number;
    longint unsigned at;
    logic [63:0] mask;
    logic [63:0] want;
    logic [63:0] cleared;
    int unsigned sb;
    longint unsigned block;
    bit found;
    start = jw_ckpts[k].start;
    low   = jw_ckpts[k].start_written;
    mask  = mask_of(key);
    entries_checked++;

    // LATEST RECORDS BEFORE THE START
    if (key < MAP_PAGES) begin
      number = NEVER;
      if (jw_dir_records.exists(key)) number = last_before(jw_dir_records[key], start);
      if (jw_lost_records.exists(key)) begin
        at = last_before(jw_lost_records[key], start);
        if (at != NEVER && (number == NEVER || at > number)) number = at;
      end
      if (number != NEVER) begin
        want = jw_log[number].kind == JW_MAP_LOST ? 64'h7FFF_FFFE :
            64'({1'b0, jw_log[number].payload[30:0]});
        at = reached(key, want, mask, jw_log[number].written);
        if (at == NEVER || at > read_at) begin
          image_fail($sformatf(
                     "checkpoint %0d: map page %0d of image slot %0d was read at cycle %0d before its directory entry took %08h from record %0d, journaled before the start",
                     k,
                     key,
                     index,
                     read_at,
                     want[31:0],
                     number
                     ));
          return;
        end
        if (at > low) low = at;
      end
    end else begin
      block = key - MAP_PAGES;
      sb = block / (DIES * PLANES);
      if (jw_erase_records.exists(sb)) begin
        number = last_before(jw_erase_records[sb], start);
        if (number != NEVER) begin
          want = 64'(jw_log[number].payload[31:16]) << 37;
          at   = reached(key, want, 64'h001F_FFE0_0000_0000, jw_log[number].written);
          if (at == NEVER || at > read_at) begin
            image_fail($sformatf(
                       "checkpoint %0d: block %0d of image slot %0d was read at cycle %0d before its erase count %0d from record %0d, journaled before the start",
                       k,
                       block,
                       index,
                       read_at,
                       jw_log[number].payload[31:16],
                       number
                       ));
            return;
          end
          if (at > low) low = at;
        end
      end
      if (jw_remap_records.exists(block)) begin
        number = last_before(jw_remap_records[block], start);
        if (number != NEVER) begin
          // A later erase may already have taken the switch page of the named spare back to 0
          want = 64'(jw_log[number].payload[36:0]);
          cleared = want;
          cleared[33:26] = '0;
          at = reached(key, want, 64'h1F_FFFF_FFFF, jw_log[number].written);
          if (at == NEVER) at = reached(key, cleared, 64'h1F_FFFF_FFFF, jw_log[number].written);
          if (at == NEVER || at > read_at) begin
            image_fail($sformatf(
                       "checkpoint %0d: block %0d of image slot %0d was read at cycle %0d before the remap of record %0d, journaled before the start",
                       k,
                       block,
                       index,
                       read_at,
                       number
                       ));
            return;
          end
          if (at > low) low = at;
        end
      end
    end

    // VALUES HELD FROM THEN TO THE READ
    if (((value_at(key, low) ^ seen) & mask) == 0) return;
    found = 0;
    if (history.exists(key)) begin
      foreach (history[key][i]) begin
        if (history[key][i].cycle > low && history[key][i].cycle <= read_at &&
            ((history[key][i].new_value ^ seen) & mask) == 0) begin
          found = 1;
        end
      end
    end
    if (found) begin
      entries_after_start++;
      return;
    end
    image_fail($sformatf(
               "checkpoint %0d: image slot %0d holds %016h for %0s %0d, which the table did not hold between cycle %0d and the read at %0d (it held %016h)",
               k,
               index,
               seen & mask,
               key < MAP_PAGES ? "map page" : "block",
               key < MAP_PAGES ? key : key - MAP_PAGES,
               low,
               read_at,
               value_at(
                   key, low
               ) & mask
               ));
  endfunction

  // ROOTS
  // An acknowledged root must name an image that completed before the root was written, in one
  // checkpoint superblock that is still held, with the directory and block table of the start.
  function automatic void check_image(int unsigned k);
    longint unsigned first;
    longint unsigned ppa;
    longint unsigned unit_end;
    longint unsigned table_slot;
    int unsigned sb;
    int unsigned errors_before;
    slot_record_t slot;
    logic [63:0] seen;
    errors_before = error_count;
    first = jw_ckpts[k].image;
    if (first == longint'(JW_NO_IMAGE)) begin
      image_fail($sformatf("root of checkpoint %0d names no image", k));
      images_bad++;
      live_image = NEVER;
      return;
    end
    sb = sb_of_ppa(first);
    if (first % UNIT_SLOTS != 0) begin
      image_fail($sformatf("checkpoint %0d: image at %08h does not start a program unit", k, first
                 ));
    end
    if (sb_of_ppa(first + IMAGE_SLOTS - 1) != sb) begin
      image_fail($sformatf(
                 "checkpoint %0d: image of %0d slots at %08h runs past superblock %0d",
                 k,
                 IMAGE_SLOTS,
                 first,
                 sb
                 ));
    end
    if (!ckpt_held.exists(sb)) begin
      image_fail($sformatf(
                 "checkpoint %0d: image at %08h lies in superblock %0d, not opened as a checkpoint superblock since its erase",
                 k,
                 first,
                 sb
                 ));
    end

    // Root part 0 names the physical block of each slot with the entries of the image's own
    // superblock
    // superblock, and its copy lies in the same block
    for (longint unsigned t = 0; t < 2 * TABLE_SLOTS && error_count == errors_before; t++) begin
      ppa = first + DIR_SLOTS + longint'(sb) * ENTRIES * 8 / 4096 + t % TABLE_SLOTS +
          (t >= TABLE_SLOTS ? COPY_OFFSET : 0);
      if (slot_of.exists(ppa) &&
          slot_of[ppa].block != int'(jw_ckpts[k].table_block[t%TABLE_SLOTS])) begin
        image_fail($sformatf(
                   "checkpoint %0d: own table slot %0d at %08h lies in block %0d, the root names %0d",
                   k,
                   t,
                   ppa,
                   slot_of[ppa].block,
                   jw_ckpts[k].table_block[t%TABLE_SLOTS]
                   ));
      end
    end
    table_blocks_checked++;

    for (longint unsigned i = 0; i < IMAGE_SLOTS && error_count == errors_before; i++) begin
      ppa = first + i;
      if (!slot_of.exists(ppa)) begin
        image_fail($sformatf(
                   "checkpoint %0d: image slot %0d at %08h was never programmed", k, i, ppa));
        break;
      end
      slot = slot_of[ppa];
      if (gap_slot(i)) begin
        if (slot.token.kind != TOKEN_PAD || slot.token.id != PAD_ID) begin
          image_fail($sformatf(
                     "checkpoint %0d: slot %0d at %08h between the block-table copies is no pad",
                     k, i, ppa));
        end
        continue;
      end
      if (slot.token.kind != TOKEN_PAD || slot.token.id != IMAGE_ID ||
          slot.token.version != jw_image_version(k, i)) begin
        image_fail($sformatf(
                   "checkpoint %0d: image slot %0d at %08h carries kind %0d id %08h version %0d",
                   k,
                   i,
                   ppa,
                   slot.token.kind,
                   slot.token.id,
                   slot.token.version
                   ));
      end
      if (slot.source != source_of(i)) begin
        image_fail($sformatf(
                   "checkpoint %0d: image slot %0d sourced from frame %0h, expected %0h",
                   k,
                   i,
                   slot.source,
                   source_of(
                       i
                   )
                   ));
      end
      if (slot.failed || slot.done == NEVER || slot.done >= jw_ckpts[k].root_written) begin
        image_fail($sformatf(
                   "checkpoint %0d: image slot %0d at %08h %0s before root part 0 at cycle %0d",
                   k,
                   i,
                   ppa,
                   slot.failed ? "failed" : "had not completed",
                   jw_ckpts[k].root_written
                   ));
      end
      if (slot.arrived <= jw_ckpts[k].start_written) begin
        image_fail($sformatf(
                   "checkpoint %0d: image slot %0d was programmed at %0d, before the start record at %0d",
                   k,
                   i,
                   slot.arrived,
                   jw_ckpts[k].start_written
                   ));
      end
      if (error_count != errors_before) break;

      // CONTENT
      if (i < DIR_SLOTS) begin
        for (longint unsigned w = 0; w < 1024 && i * 1024 + w < MAP_PAGES; w++) begin
          seen = 64'(content_of[ppa][w/8][(w%8)*32+:32]);
          check_entry(k, i, i * 1024 + w, seen, slot.arrived);
        end
      end else begin
        table_slot = i >= FIRST_COPY ? i - FIRST_COPY : i - DIR_SLOTS;
        for (longint unsigned e = 0; e < 512 && table_slot * 512 + e < BLOCKS; e++) begin
          seen = content_of[ppa][e/4][(e%4)*64+:64];
          check_entry(k, i, MAP_PAGES + table_slot * 512 + e, seen, slot.arrived);
        end
      end
    end

    // PADS OF THE LAST UNIT
    unit_end = (first + IMAGE_SLOTS + UNIT_SLOTS - 1) / UNIT_SLOTS * UNIT_SLOTS;
    for (ppa = first + IMAGE_SLOTS; ppa < unit_end && error_count == errors_before; ppa++) begin
      if (!slot_of.exists(
              ppa
          ) || slot_of[ppa].token.kind != TOKEN_PAD || slot_of[ppa].token.id != PAD_ID) begin
        image_fail($sformatf(
                   "checkpoint %0d: slot %08h after the image in its last unit is no pad", k, ppa));
      end
    end

    if (error_count == errors_before) images_good++;
    else images_bad++;
    live_image = first;
  endfunction

  // JOURNAL RECORDS
  function automatic void take_record(longint unsigned number);
    logic [95:0] payload;
    int unsigned sb;
    payload = jw_log[number].payload;
    sb = payload[11:0];
    case (jw_log[number].kind)
      JW_SB_OPEN: begin
        if (payload[15]) begin
          ckpt_open[sb] = 1;
          ckpt_held[sb] = 1;
          ckpt_opens++;
        end else if (ckpt_held.exists(sb)) begin
          image_fail($sformatf(
                     "open record %0d makes checkpoint superblock %0d a stream superblock before its erase",
                     number,
                     sb
                     ));
        end
      end
      JW_SB_CLOSE: begin
        if (ckpt_open.exists(sb)) begin
          if (!payload[15]) begin
            image_fail($sformatf(
                       "close record %0d of checkpoint superblock %0d lacks the checkpoint flag",
                       number,
                       sb
                       ));
          end
          ckpt_open.delete(sb);
          ckpt_closes++;
        end else if (payload[15]) begin
          image_fail($sformatf(
                     "close record %0d has the checkpoint flag for superblock %0d, not opened as one",
                     number,
                     sb
                     ));
        end
      end
      JW_SB_ERASE_START: begin
        if (ckpt_held.exists(sb) && live_image != NEVER && sb_of_ppa(live_image) == sb) begin
          image_fail($sformatf(
                     "erase-start record %0d of checkpoint superblock %0d, which holds the live image at %08h",
                     number,
                     sb,
                     live_image
                     ));
        end
      end
      // A retire record can come at a refused remap, before the erase, so only the erase record
      // ends a checkpoint superblock
      JW_SB_ERASE: begin
        if (ckpt_held.exists(sb)) begin
          if (live_image != NEVER && sb_of_ppa(live_image) == sb) begin
            image_fail($sformatf(
                       "erase record %0d of checkpoint superblock %0d, which holds the live image at %08h",
                       number,
                       sb,
                       live_image
                       ));
          end
          ckpt_erases++;
          ckpt_held.delete(sb);
          ckpt_open.delete(sb);
        end
      end
      default: ;
    endcase
  endfunction

  // FLASH PORT
  function automatic bit holds_running_image(int unsigned sb);
    if (!jw_running || jw_ckpts.size() == 0) return 0;
    foreach (ppas_of_sb[sb][i]) begin
      if (slot_of.exists(
              ppas_of_sb[sb][i]
          ) && slot_of[ppas_of_sb[sb][i]].arrived > jw_ckpts[$].start_written &&
              slot_of[ppas_of_sb[sb][i]].token.id == IMAGE_ID) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic void check_bad(string what, fw_hdr_t hdr, int unsigned plane, int unsigned sb);
    if (bad_block.exists(tb_top.u_flash.block_key(hdr.die, plane, hdr.block[plane]))) begin
      image_fail($sformatf(
                 "%0s of die %0d plane %0d block %0d, a bad block kept by the format",
                 what,
                 hdr.die,
                 plane,
                 hdr.block[plane]
                 ));
    end
    if (retired_sb.exists(sb)) begin
      image_fail($sformatf(
                 "%0s of die %0d plane %0d in superblock %0d, retired before the format",
                 what,
                 hdr.die,
                 plane,
                 sb
                 ));
    end
  endfunction

  function automatic void note_program(fw_hdr_t hdr, const ref fw_slot_t beats[$]);
    int unsigned sb;
    longint unsigned ppa;
    fw_slot_t beat;
    for (int unsigned p = 0; p < PLANES; p++) begin
      if (!hdr.plane_mask[p]) continue;
      sb = tb_top.u_flash.superblock_of(hdr.die, p, hdr.block[p]);
      check_bad("program", hdr, p, sb);
      for (int unsigned s = 0; s < 4; s++) begin
        beat = beats[p*4+s];
        ppa  = ppa_of(sb, hdr.page, hdr.die, p, s);
        // A pad carries id 0, version 0 and source 0 wherever it lies
        if (beat.token.kind == TOKEN_PAD && beat.token.id != IMAGE_ID &&
            (beat.token.id != PAD_ID || beat.token.version != 0 || beat.source != 0)) begin
          pad_fail($sformatf("pad slot %08h of superblock %0d carries id %08h version %0d source %0h",
                             ppa, sb, beat.token.id, beat.token.version, beat.source));
        end
        if (!ckpt_held.exists(sb)) begin
          if (beat.token.kind == TOKEN_PAD && beat.token.id == IMAGE_ID) begin
            pad_fail($sformatf(
                     "slot %08h of superblock %0d, no checkpoint superblock, carries kind 3 id %08h version %0d source %0h, an image token where only a pad (id 0) may be",
                     ppa, sb, beat.token.id, beat.token.version, beat.source));
          end
          continue;
        end
        if (beat.token.kind != TOKEN_PAD) begin
          image_fail($sformatf("slot %08h of checkpoint superblock %0d programmed with kind %0d id %08h",
                               ppa, sb, beat.token.kind, beat.token.id));
        end
        if (!slot_of.exists(ppa)) ppas_of_sb[sb].push_back(ppa);
        slot_of[ppa] = '{
            token: beat.token,
            source: beat.source,
            arrived: cycle,
            done: NEVER,
            failed: 0,
            block: hdr.block[p]
        };
        content_of.delete(ppa);
        if (beat.token.id == IMAGE_ID) begin
          for (int unsigned line = 0; line < 128; line++) begin
            content_of[ppa].push_back(frame_read(beat.source, line));
          end
        end
        ppas_of_op[hdr.op_id].push_back(ppa);
      end
    end
  endfunction

  function automatic void note_erase(fw_hdr_t hdr);
    int unsigned sb;
    static longint unsigned kept[$];
    for (int unsigned p = 0; p < PLANES; p++) begin
      if (!hdr.plane_mask[p]) continue;
      sb = tb_top.u_flash.superblock_of(hdr.die, p, hdr.block[p]);
      check_bad("erase", hdr, p, sb);
      if (!ckpt_held.exists(sb)) continue;
      if (live_image != NEVER && sb_of_ppa(live_image) == sb) begin
        image_fail($sformatf(
                   "erase of die %0d plane %0d of checkpoint superblock %0d, which holds the live image at %08h",
                   hdr.die,
                   p,
                   sb,
                   live_image
                   ));
      end else if (holds_running_image(sb)) begin
        image_fail($sformatf(
                   "erase of die %0d plane %0d of checkpoint superblock %0d, which holds the image of the running checkpoint",
                   hdr.die,
                   p,
                   sb
                   ));
      end
      kept = {};
      foreach (ppas_of_sb[sb][i]) begin
        if (((ppas_of_sb[sb][i] >> 2) & ((1 << (PLANE_W + DIE_W)) - 1)) ==
            ((longint'(hdr.die) << PLANE_W) | p)) begin
          slot_of.delete(ppas_of_sb[sb][i]);
          content_of.delete(ppas_of_sb[sb][i]);
        end else begin
          kept.push_back(ppas_of_sb[sb][i]);
        end
      end
      ppas_of_sb[sb] = kept;
    end
  endfunction

  function automatic void note_read(fw_hdr_t hdr);
    int unsigned sb;
    sb = tb_top.u_flash.superblock_of(hdr.die, hdr.plane, hdr.block[hdr.plane]);
    if (ckpt_held.exists(sb)) begin
      image_fail($sformatf(
                 "read of die %0d page %0d plane %0d of checkpoint superblock %0d into frame %0h, as if it were a GC victim",
                 hdr.die,
                 hdr.page,
                 hdr.plane,
                 sb,
                 hdr.dest
                 ));
    end
  endfunction

  function automatic void note_status(fs_desc_t status);
    longint unsigned ppa;
    if (!ppas_of_op.exists(status.op_id)) return;
    foreach (ppas_of_op[status.op_id][i]) begin
      ppa = ppas_of_op[status.op_id][i];
      if (!slot_of.exists(ppa)) continue;
      slot_of[ppa].done = cycle;
      if (status.status != FS_OK && status.fail_mask[(ppa>>2)&((1<<PLANE_W)-1)]) begin
        slot_of[ppa].failed = 1;
        image_slots_failed++;
      end
    end
    ppas_of_op.delete(status.op_id);
  endfunction

  // PROCESS
  fw_hdr_t receiving_hdr;
  fw_slot_t receiving_beats[$];
  int unsigned beats_left;

  always @(posedge clk) begin
    fw_hdr_t hdr;
    if (!rst_n) begin
      beats_left = 0;
      ppas_of_op.delete();
    end else if (watch) begin
      if (jw_log.size() < cursor) restart();
      take_changes();
      while (roots_checked < jw_ckpts.size() && jw_ckpts[roots_checked].root_acked != NEVER) begin
        if (judge_images) check_image(roots_checked);
        roots_checked++;
      end
      while (cursor < jw_log.size()) begin
        take_record(cursor);
        cursor++;
      end

      if (m_fw_tvalid && m_fw_tready) begin
        if (beats_left == 0) begin
          hdr = m_fw_tdata;
          case (hdr.op)
            FW_PROGRAM: begin
              receiving_hdr = hdr;
              receiving_beats.delete();
              beats_left = PLANES * 4;
            end
            FW_ERASE: note_erase(hdr);
            default:  note_read(hdr);
          endcase
        end else begin
          receiving_beats.push_back(fw_slot_t'(m_fw_tdata));
          beats_left--;
          if (beats_left == 0) note_program(receiving_hdr, receiving_beats);
        end
      end
      if (s_fs_tvalid && s_fs_tready) note_status(fs_desc_t'(s_fs_tdata));
    end
  end

  // END OF TEST
  // Run once the journal is quiet. Every root must have been judged, and every checkpoint
  // superblock that holds no live image must have been erased (R2-2).
  function automatic void finish(int unsigned least_images);
    longint unsigned duration_sum;
    duration_sum = 0;
    take_changes();
    if (roots_checked != jw_acked_checkpoints) begin
      image_fail($sformatf(
                 "%0d roots judged of %0d acknowledged", roots_checked, jw_acked_checkpoints));
    end
    if (images_good < least_images) begin
      image_fail($sformatf("%0d good images, the test needs at least %0d", images_good, least_images
                 ));
    end
    foreach (ckpt_held[sb]) begin
      if (judge_images && (live_image == NEVER || sb_of_ppa(live_image) != sb)) begin
        image_fail($sformatf("checkpoint superblock %0d holds no live image and was not erased", sb
                   ));
      end
    end
    $display(
        "COVER images %0d good %0d bad of %0d slots (%0d directory), %0d entries checked, %0d of them changed after the start",
        images_good, images_bad, IMAGE_SLOTS, DIR_SLOTS, entries_checked, entries_after_start);
    $display(
        "COVER checkpoint superblocks %0d opened %0d closed %0d erased, %0d held at the end, %0d image slots failed",
        ckpt_opens, ckpt_closes, ckpt_erases, ckpt_held.num(), image_slots_failed);
    foreach (jw_ckpts[k]) begin
      if (jw_ckpts[k].root_acked != NEVER) begin
        duration_sum += jw_ckpts[k].root_acked - jw_ckpts[k].start_written;
      end
    end
    $display("COVER %0d pad token faults, checkpoints took %0d cycles on average", pad_faults,
             jw_acked_checkpoints == 0 ? 0 : duration_sum / jw_acked_checkpoints);
  endfunction

endmodule
