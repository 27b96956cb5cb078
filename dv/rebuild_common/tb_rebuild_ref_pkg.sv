// Reference models of the rebuild benches: journal writer, expected replay and applier.
package tb_rebuild_ref_pkg;
  import mm_pkg::*;

  // REGIONS
  localparam longint unsigned JOURNAL_BASE = 64'h00_B800_0000;
  localparam longint unsigned DIR_BASE = 64'h01_0000_0000;
  localparam longint unsigned BLK_BASE = 64'h02_0000_0000;
  localparam longint unsigned REBUILD_BASE = 64'h03_0000_0000;

  localparam longint unsigned SEQ_RANGE = 64'd1 << MM_JOURNAL_SEQ_W;
  localparam int unsigned IN_FLIGHT = 32;  // records the writer can have in flight
  localparam int unsigned OPEN_LIMIT = 8;
  localparam int unsigned NO_SPARE = 13'h1FFF;

  // Damage the writer can put into the root of a checkpoint
  typedef enum int unsigned {
    ROOT_GOOD,
    ROOT_GAP,          // a part skips a number, and the later parts follow it
    ROOT_MIXED_START,  // a part names another start record
    ROOT_REPEAT,       // the last part repeats the number before it
    ROOT_NO_START      // every part names a record that is not the start record
  } root_fault_e;

  // CRC-8 WITH A BYTE TABLE
  // The design computes the check bit by bit, and the models take it byte by byte from a table.
  byte unsigned crc_table[256];
  bit crc_table_built = 1'b0;

  function automatic void build_crc_table();
    for (int value = 0; value < 256; value++) begin
      byte unsigned crc = byte'(value);
      for (int step = 0; step < 8; step++) begin
        crc = crc[7] ? byte'((crc << 1) ^ 8'h07) : byte'(crc << 1);
      end
      crc_table[value] = crc;
    end
    crc_table_built = 1'b1;
  endfunction

  function automatic byte unsigned record_crc(logic [127:0] record);
    byte unsigned crc = 8'hFF;
    if (!crc_table_built) build_crc_table();
    for (int index = 15; index >= 1; index--) begin
      crc = crc_table[crc^record[index*8+:8]];
    end
    return crc;
  endfunction

  // RECORDS
  function automatic logic [127:0] make_record(int unsigned kind, longint unsigned seq,
                                               logic [95:0] payload);
    logic [127:0] record;
    record = {4'(kind), 20'(seq % SEQ_RANGE), payload, 8'h00};
    record[7:0] = record_crc(record);
    return record;
  endfunction

  // A torn slot holds random bits that never pass the check.
  function automatic logic [127:0] torn_record();
    logic [127:0] record;
    record = {$urandom, $urandom, $urandom, $urandom};
    if (record[127:124] >= 1 && record[127:124] <= 13 && record_crc(record) == record[7:0]) begin
      record[7:0] = ~record[7:0];
    end
    return record;
  endfunction

  function automatic logic [95:0] random_bits(int unsigned width);
    logic [95:0] bits;
    bits = {$urandom, $urandom, $urandom};
    return width >= 96 ? bits : bits & ((96'd1 << width) - 96'd1);
  endfunction

  function automatic rebuild_event_t record_event(logic [127:0] record);
    rebuild_event_t item;
    item.kind = journal_kind_e'(record[127:124]);
    item.seq = record[123:104];
    item.payload = record[103:8];
    return item;
  endfunction

  // Block-table entry fields, from the layout of the interface document
  function automatic logic [63:0] make_entry(int unsigned physical, int unsigned spare,
                                             int unsigned switch_page, int unsigned state,
                                             int unsigned erases, int unsigned valid);
    return {11'(valid), 16'(erases), 3'(state), 8'(switch_page), 13'(spare), 13'(physical)};
  endfunction

  // JOURNAL WRITER AND EXPECTED REPLAY
  class journal_writer;
    // Settings
    int unsigned superblocks = MM_SUPERBLOCKS;
    bit bounded = 1'b0;  // payloads inside the geometry below, as the producers keep them
    int unsigned dies = 1;
    int unsigned planes = 1;
    int unsigned map_pages = 1;
    bit no_root = 1'b0;
    int unsigned inflight_max = IN_FLIGHT;
    int unsigned land_percent = 70;
    int unsigned torn_percent = 30;
    bit broken_old = 1'b0;
    bit broken_run = 1'b0;
    bit broken_before_head = 1'b0;  // broken_run picks its victim behind the head, not the newest
    bit broken_seq = 1'b0;  // broken_run keeps the check and gives its victim an older number
    int unsigned root_part_max = MM_JOURNAL_ROOT_SBS;  // superblocks in one root part
    int unsigned root_fault_percent = 0;
    root_fault_e root_faults[$];  // damage to choose from
    bit damage_first = 1'b0;  // damage part 1 rather than the last part
    bit part0_image = 1'b0;  // part 0 names an image or none and lists no superblock
    int unsigned image_percent = 0;  // with part0_image, roots that name an image
    int unsigned slots_per_sb = 0;  // when set, image and directory PPAs inside the geometry
    int unsigned reopen_percent = 0;  // opens that take a superblock listed before

    // Journal
    int unsigned slots;
    logic [127:0] truth[];  // newest record written to each slot
    longint signed truth_seq[];  // its unwrapped sequence number, -1 for the format's zeros
    logic [127:0] image[];  // the slots after the power cut
    longint unsigned written;
    longint unsigned ckpt_start[$];
    longint unsigned ckpt_last[$];
    longint unsigned damaged_start[$];  // checkpoints whose root was damaged
    longint unsigned damaged_last[$];
    root_fault_e damaged_kind[$];
    int unsigned open_set[$];
    int unsigned next_sb;
    int unsigned ckpt_image[$];  // image named by each complete root
    logic [25:0] ckpt_table[$];  // blocks of the own-table slots named with that image
    int unsigned listed_sbs[$];  // recent opens, for reopen_percent
    logic [127:0] old_content[longint unsigned];
    bit landed[longint unsigned];

    // Expected
    rebuild_event_t expect_events[$];
    int unsigned expect_scans[$];
    rebuild_result_t expect_result;
    int unsigned expect_image;  // image of the kept root, 0x7FFF_FFFF for none
    logic [25:0] expect_table;  // blocks of its own-table slots, two of 13 bits
    logic [31:0] expect_image_number;  // checkpoint number of its start record
    rebuild_head_t expect_head;  // where the writer resumes

    // Counts
    int unsigned roots_seen = 0;
    int unsigned wrapped_seen = 0;
    int unsigned errors_seen = 0;
    int unsigned torn_seen = 0;
    int unsigned empty_seen = 0;
    int unsigned old_broken_seen = 0;
    int unsigned damaged_written = 0;
    int unsigned damaged_passed = 0;  // journals with an incomplete root after the kept one
    int unsigned kind_passed[root_fault_e];  // the same, by the damage of that root
    int unsigned no_start_seen = 0;

    // Empties the journal as a format leaves it.
    function void reset(int unsigned slot_count);
      slots = slot_count;
      truth = new[slots];
      truth_seq = new[slots];
      foreach (truth[slot]) begin
        truth[slot] = '0;
        truth_seq[slot] = -1;
      end
      written = 0;
      ckpt_start.delete();
      ckpt_last.delete();
      damaged_start.delete();
      damaged_last.delete();
      damaged_kind.delete();
      ckpt_image.delete();
      ckpt_table.delete();
      listed_sbs.delete();
      open_set.delete();
      old_content.delete();
      next_sb = $urandom % superblocks;
    endfunction

    function void write_record(logic [127:0] record);
      int unsigned slot = int'(written % slots);
      old_content[written] = truth[slot];
      if (old_content.exists(written - IN_FLIGHT - 1)) old_content.delete(written - IN_FLIGHT - 1);
      truth[slot] = record;
      truth_seq[slot] = longint'(written);
      written++;
    endfunction

    // Any payload bits, for the journal side
    function logic [95:0] random_payload(output int unsigned kind, input bit in_ckpt,
                                         ref int unsigned root_list[$]);
      int unsigned choice = $urandom % 10;
      journal_sb_t sb_record;
      sb_record = '0;
      case (choice)
        0: begin
          kind = JR_TRIM;
          return random_bits(79);
        end
        1: begin
          kind = JR_UNC;
          return random_bits(80);
        end
        2, 3: begin
          if (open_set.size() >= OPEN_LIMIT) begin
            int unsigned index = $urandom % open_set.size();
            kind = JR_SB_CLOSE;
            sb_record.stream = stream_e'($urandom % 4);
            sb_record.sb = sb_t'(open_set[index]);
            open_set.delete(index);
          end else begin
            kind = JR_SB_OPEN;
            sb_record.stream = stream_e'($urandom % 4);
            sb_record.sb = sb_t'(next_sb);
            open_set.push_back(next_sb);
            if (in_ckpt) root_list.push_back(next_sb);
            next_sb = (next_sb + 1 + $urandom % 7) % superblocks;
          end
          return 96'(sb_record);
        end
        4: begin
          if (open_set.size() > 0) begin
            int unsigned index = $urandom % open_set.size();
            kind = JR_SB_CLOSE;
            sb_record.stream = stream_e'($urandom % 4);
            sb_record.sb = sb_t'(open_set[index]);
            open_set.delete(index);
            return 96'(sb_record);
          end
          kind = JR_SB_ERASE;
          return random_bits(31);
        end
        5: begin
          case ($urandom % 3)
            0: kind = JR_SB_ERASE;
            1: kind = JR_SB_RETIRE;
            default: kind = JR_SB_ERASE_START;
          endcase
          return random_bits(kind == JR_SB_ERASE ? 31 : kind == JR_SB_ERASE_START ? 14 : 12);
        end
        6: begin
          kind = JR_REMAP;
          return random_bits(59);
        end
        7, 8: begin
          kind = JR_DIR_DELTA;
          return random_bits(50);
        end
        default: begin
          kind = JR_MAP_LOST;
          return random_bits(50);
        end
      endcase
    endfunction

    // Payloads inside the geometry, for a bench that applies them
    function logic [95:0] bounded_payload(output int unsigned kind, input bit in_ckpt,
                                          ref int unsigned root_list[$]);
      int unsigned choice = $urandom % 12;
      logic [95:0] payload = '0;
      case (choice)
        0: begin
          kind = JR_TRIM;
          payload[78:0] = {$urandom, $urandom, $urandom};
        end
        1: begin
          kind = JR_UNC;
          payload[79:0] = {$urandom, $urandom, $urandom};
        end
        2, 3: begin
          if (open_set.size() >= OPEN_LIMIT || (open_set.size() > 0 && $urandom % 2)) begin
            int unsigned index = $urandom % open_set.size();
            kind = JR_SB_CLOSE;
            payload[13:12] = 2'($urandom % 4);
            payload[11:0] = 12'(open_set[index]);
            open_set.delete(index);
          end else begin
            int unsigned sb = next_sb;
            if (reopen_percent > 0 && listed_sbs.size() > 0 && $urandom % 100 < reopen_percent) begin
              sb = listed_sbs[$urandom%listed_sbs.size()];
            end else begin
              next_sb = (next_sb + 1 + $urandom % 7) % superblocks;
            end
            kind = JR_SB_OPEN;
            payload[13:12] = 2'($urandom % 4);
            payload[11:0] = 12'(sb);
            open_set.push_back(sb);
            if (in_ckpt) root_list.push_back(sb);
            if (reopen_percent > 0) begin
              listed_sbs.push_back(sb);
              if (listed_sbs.size() > 16) void'(listed_sbs.pop_front());
            end
          end
        end
        4: begin
          kind = JR_SB_ERASE;
          payload[31:16] = 16'($urandom);
          payload[14] = 1'($urandom % 2);
          payload[11:0] = 12'($urandom % superblocks);
          // A third of them become erase starts, drawn from the count so that the random
          // sequence of the other records stays as it was
          if (payload[31:16] % 3 == 0) begin
            kind = JR_SB_ERASE_START;
            payload[13:12] = payload[14] ? STREAM_MAP : STREAM_HOT;
            payload[31:14] = '0;
          end
        end
        5: begin
          kind = JR_SB_RETIRE;
          payload[11:0] = 12'($urandom % superblocks);
        end
        6: begin
          kind = JR_REMAP;
          payload[58:47] = 12'($urandom % superblocks);
          payload[46:39] = 8'($urandom % dies);
          payload[38:37] = 2'($urandom % planes);
          payload[36:34] = 3'd1;
          payload[33:26] = ($urandom % 3 == 0) ? 8'd0 : 8'(1 + $urandom % 255);
          payload[25:13] = 13'(superblocks + $urandom % 3000);
          payload[12:0] = 13'($urandom % (superblocks + 3000));
        end
        7, 8, 9, 10: begin
          kind = JR_DIR_DELTA;
          payload[49:31] = 19'($urandom % map_pages);
          payload[30:0] = (slots_per_sb > 0) ?
              31'(($urandom % (superblocks * slots_per_sb / 4)) * 4) : 31'($urandom);
        end
        // A lost page turns into a mark of every LPN of its page in the swaps, so it is kept rare.
        // Both kinds take two draws, which keeps the draws of the records after them.
        default: begin
          int unsigned page = $urandom % map_pages;
          int unsigned bits = $urandom;
          if (bits % 1024 == 0) begin
            kind = JR_MAP_LOST;
            payload[79] = 1'b1;
            payload[78:48] = 31'(page);
            payload[47:0] = {16'(page), bits};
          end else begin
            kind = JR_DIR_DELTA;
            payload[49:31] = 19'(page);
            payload[30:0] = 31'(bits);
          end
        end
      endcase
      return payload;
    endfunction

    // Writes records until the power cut. A root moves the tail only once it is past the
    // records that can still be in flight, so a lost root never lets the writer overwrite its
    // start. A damaged root never moves the tail.
    function void write_journal(longint unsigned total);
      longint unsigned tail = 0;
      longint unsigned pending_start[$];
      longint unsigned pending_last[$];
      longint unsigned start_seq = 0;
      int unsigned high;
      bit in_ckpt = 0;
      bit started = 0;
      int unsigned before_root = 0;
      int unsigned part = 0;
      int unsigned number = 0;
      int unsigned root_list[$];
      root_fault_e fault = ROOT_GOOD;
      bit damaged_yet = 0;
      int unsigned image = 32'h7FFF_FFFF;
      logic [25:0] table_blocks = '0;
      high = slots / 8 + $urandom % (slots / 2 - slots / 8 - 8);
      while (written < total) begin
        int unsigned kind;
        logic [95:0] payload;
        while (pending_last.size() > 0 && pending_last[0] + IN_FLIGHT < written) begin
          tail = pending_start.pop_front();
          void'(pending_last.pop_front());
        end
        if (written - tail >= slots) begin
          $fatal(1, "writer model overran its tail at record %0d (tail %0d)", written, tail);
        end

        // Start record
        if (!in_ckpt && written - tail >= high && !(no_root && started)) begin
          journal_start_t start_payload;
          start_payload.cause   = 3'(1 << ($urandom % 3));
          start_payload.number  = number++;
          start_payload.version = version_t'(written) * 3;
          if (root_fault_percent > 0) begin
            bit after_fault = fault != ROOT_GOOD;
            fault = ROOT_GOOD;
            if (!after_fault && $urandom % 100 < root_fault_percent) begin
              fault = root_faults[$urandom%root_faults.size()];
            end
          end
          start_seq = written;
          damaged_yet = 0;
          in_ckpt = 1;
          started = 1;
          part = 0;
          before_root = $urandom % 12;
          root_list = open_set;
          write_record(make_record(JR_CKPT_START, written, 96'(start_payload)));

          // Root part
        end else if (in_ckpt && before_root == 0 && $urandom % 3 != 0 &&
                     !(no_root && root_list.size() <= MM_JOURNAL_ROOT_SBS)) begin
          journal_root_t root_payload;
          root_payload = '0;
          root_payload.start = journal_seq_t'(start_seq % SEQ_RANGE);
          root_payload.part = 3'(part);
          if (part > 7) $fatal(1, "writer model needs a ninth root part at record %0d", written);
          if (part0_image && part == 0) begin
            image = ($urandom % 100 < image_percent) ?
                ($urandom % superblocks) * slots_per_sb + ($urandom % 4) * 4 : 32'h7FFF_FFFF;
            // Made from the image rather than drawn, so that the draws of the writer stay as they were
            table_blocks = 26'(image * 32'h9E37_79B1 + start_seq);
            root_payload.sbs = $bits(root_payload.sbs)'({table_blocks, 31'(image)});
          end else begin
            while (root_payload.count < 4'(root_part_max) && root_list.size() > 0) begin
              root_payload.sbs[root_payload.count] = sb_t'(root_list.pop_front());
              root_payload.count++;
            end
          end
          root_payload.last = root_list.size() == 0;
          // The damage goes into the last part, or into part 1 with damage_first. A part 0 gets
          // the gap instead, and so does a repeat below part 2, so that no part 0 is repeated.
          if (fault != ROOT_GOOD && fault != ROOT_NO_START && !damaged_yet) begin
            damaged_yet = root_payload.last || (damage_first && part == 1 && fault != ROOT_REPEAT);
            if (damaged_yet && fault == ROOT_MIXED_START && part == 0) fault = ROOT_GAP;
            if (damaged_yet && fault == ROOT_REPEAT && part < 2) fault = ROOT_GAP;
            if (damaged_yet && fault == ROOT_GAP && part == 7) fault = ROOT_MIXED_START;
            if (damaged_yet && fault == ROOT_MIXED_START) begin
              root_payload.start = journal_seq_t'((start_seq + 1) % SEQ_RANGE);
            end
          end
          if (damaged_yet && fault == ROOT_GAP) begin
            if (part == 7) $fatal(1, "writer model cannot skip past part 7 at record %0d", written);
            root_payload.part = 3'(part + 1);
          end
          if (damaged_yet && fault == ROOT_REPEAT) root_payload.part = 3'(part - 1);
          if (fault == ROOT_NO_START) begin
            root_payload.start = journal_seq_t'((start_seq + 1) % SEQ_RANGE);
          end
          if (root_payload.last) begin
            in_ckpt = 0;
            if (fault == ROOT_GOOD) begin
              ckpt_start.push_back(start_seq);
              ckpt_last.push_back(written);
              ckpt_image.push_back(image);
              ckpt_table.push_back(table_blocks);
              pending_start.push_back(start_seq);
              pending_last.push_back(written);
            end else begin
              damaged_start.push_back(start_seq);
              damaged_last.push_back(written);
              damaged_kind.push_back(fault);
              damaged_written++;
            end
          end
          part++;
          write_record(make_record(JR_CKPT_ROOT, written, 96'(root_payload)));

          // Other records
        end else begin
          if (bounded) payload = bounded_payload(kind, in_ckpt, root_list);
          else payload = random_payload(kind, in_ckpt, root_list);
          if (in_ckpt && before_root > 0) before_root--;
          write_record(make_record(kind, written, payload));
        end
      end
    endfunction

    // Cuts the power with up to inflight_max records in flight, then predicts the head, the
    // result, the replayed events and the scan list.
    function void cut_and_predict();
      longint signed acked;
      longint signed head;
      longint signed newest;
      longint signed root_index;
      longint signed no_start_index;
      bit passed;
      bit kinds[root_fault_e];
      int unsigned inflight;
      image = truth;
      landed.delete();
      inflight = int'((written < inflight_max) ? written : inflight_max);
      inflight = (inflight == 0) ? 0 : $urandom % (inflight + 1);
      acked = longint'(written) - 1 - longint'(inflight);
      newest = acked;
      for (longint unsigned seq = longint'(acked + 1); seq < written; seq++) begin
        landed[seq] = ($urandom % 100) < land_percent;
        if (landed[seq]) begin
          newest = longint'(seq);
        end else if (($urandom % 100) < torn_percent) begin
          image[seq%slots] = torn_record();
          torn_seen++;
        end else begin
          image[seq%slots] = old_content[seq];
        end
      end
      head = acked;
      while (head + 1 < longint'(written) && landed[head+1]) head++;

      expect_events.delete();
      expect_scans.delete();
      expect_result = '0;
      expect_image  = 32'h7FFF_FFFF;
      expect_table  = '0;
      expect_image_number = '0;
      expect_head   = '0;
      if (head < 0) begin
        expect_result.empty = 1'b1;
        empty_seen++;
        return;
      end
      expect_result.head = journal_seq_t'(longint'(head) % SEQ_RANGE);
      expect_head.slot = journal_seq_t'((longint'(head) + 1) % slots);
      expect_head.seq = journal_seq_t'((longint'(head) + 1) % SEQ_RANGE);
      if (longint'(head) >= slots) wrapped_seen++;

      root_index = -1;
      for (int index = ckpt_last.size() - 1; index >= 0; index--) begin
        if (longint'(ckpt_last[index]) <= head) begin
          root_index = index;
          break;
        end
      end

      // A root that names a record other than its start record is complete, and when it is
      // the latest one the journal is inconsistent.
      no_start_index = -1;
      passed = 1'b0;
      kinds.delete();
      for (int index = damaged_last.size() - 1; index >= 0; index--) begin
        if (longint'(damaged_last[index]) <= head &&
            (root_index < 0 || damaged_last[index] > ckpt_last[root_index])) begin
          if (damaged_kind[index] != ROOT_NO_START) begin
            passed = 1'b1;
            kinds[damaged_kind[index]] = 1'b1;
          end else if (no_start_index < 0) begin
            no_start_index = index;
          end
        end
      end
      if (passed) damaged_passed++;
      foreach (kinds[kind]) begin
        kind_passed[kind] = kind_passed.exists(kind) ? kind_passed[kind] + 1 : 1;
      end
      if (no_start_index >= 0) begin
        expect_result.error = 1'b1;
        errors_seen++;
        no_start_seen++;
        return;
      end

      // A slot broken before the replay changes nothing when a root exists. One broken inside
      // the replay, and older than the walk behind the newest record, makes the journal
      // inconsistent.
      if (broken_old && root_index >= 0) begin
        longint signed oldest = longint'(head) - longint'(slots) + IN_FLIGHT + 2;
        longint signed first = longint'(ckpt_start[root_index]);
        if (oldest < 0) oldest = 0;
        if (first > newest - IN_FLIGHT) first = newest - IN_FLIGHT;
        if (oldest < first) begin
          longint unsigned victim = longint'(oldest) + $urandom % longint'(first - oldest);
          image[victim%slots][7:0] = ~image[victim%slots][7:0];
          old_broken_seen++;
          if ($test$plusargs("trace")) begin
            $display("broken %0d, root %0d to %0d", victim, first, ckpt_last[root_index]);
            foreach (ckpt_start[index]) begin
              $display("ckpt %0d %0d", ckpt_start[index], ckpt_last[index]);
            end
          end
        end
      end
      if (broken_run) begin
        longint signed first = (root_index >= 0) ? longint'(ckpt_start[root_index]) : 0;
        longint signed last = (broken_before_head ? head : newest) - IN_FLIGHT - 1;
        if (last >= first) begin
          longint unsigned victim = longint'(first) + $urandom % longint'(last - first + 1);
          if (broken_seq) begin
            image[victim%slots][123:104] = 20'((victim + SEQ_RANGE - slots) % SEQ_RANGE);
            image[victim%slots][7:0] = record_crc(image[victim%slots]);
          end else begin
            image[victim%slots][7:0] = ~image[victim%slots][7:0];
          end
          expect_result.error = 1'b1;
          errors_seen++;
          return;
        end
      end

      if (root_index >= 0) begin
        longint unsigned first = ckpt_start[root_index];
        longint unsigned last = ckpt_last[root_index];
        expect_result.root = 1'b1;
        roots_seen++;
        if (part0_image) begin
          expect_image = ckpt_image[root_index];
          expect_table = ckpt_table[root_index];
          expect_image_number = truth[first%slots][8+:32];
        end
        if (part0_image && slots_per_sb > 0 && expect_image != 32'h7FFF_FFFF) begin
          expect_head.image_valid = 1'b1;
          expect_head.image_sb = sb_t'(expect_image / slots_per_sb);
        end
        expect_head.tail = journal_seq_t'(first % SEQ_RANGE);
        for (longint unsigned seq = first; seq <= longint'(head); seq++) begin
          logic [127:0] record = truth[seq%slots];
          journal_root_t root_payload = journal_root_t'(record[8+:$bits(journal_root_t)]);
          expect_events.push_back(record_event(record));
          if (record[127:124] == JR_CKPT_START) expect_head.number = record[8+:32] + 32'd1;
          if (record[127:124] == JR_CKPT_ROOT && seq <= last &&
              longint'(root_payload.start) == longint'(first % SEQ_RANGE)) begin
            for (int index = 0; index < int'(root_payload.count); index++) begin
              expect_scans.push_back(root_payload.sbs[index]);
            end
          end else if (record[127:124] == JR_SB_OPEN && seq > last) begin
            expect_scans.push_back(int'(record[8+:MM_SB_W]));
          end
        end
      end else begin
        for (longint unsigned seq = 0; seq <= longint'(head); seq++) begin
          logic [127:0] record = truth[seq%slots];
          expect_events.push_back(record_event(record));
          if (record[127:124] == JR_SB_OPEN) expect_scans.push_back(int'(record[8+:MM_SB_W]));
          if (record[127:124] == JR_CKPT_START) expect_head.number = record[8+:32] + 32'd1;
        end
      end
    endfunction

    // Two slots of the journal after the cut, as one DRAM beat
    function logic [MM_DRAM_DATA_W-1:0] beat(int unsigned index);
      return {image[2*index+1], image[2*index]};
    endfunction
  endclass

  // APPLIER MODEL
  // Holds its own copy of the DRAM lines, the superblock states and the trim list.
  class apply_model;
    int unsigned dies;
    int unsigned planes;
    logic [MM_DRAM_DATA_W-1:0] lines[longint unsigned];
    rebuild_sb_t states[];
    bit erased[];  // a JR_SB_ERASE was replayed, whatever came after it
    logic [127:0] trims[$];

    function new(int unsigned die_count, int unsigned plane_count, int unsigned superblocks);
      dies   = die_count;
      planes = plane_count;
      states = new[superblocks];
      erased = new[superblocks];
      clear();
    endfunction

    function void clear();
      lines.delete();
      foreach (states[sb]) states[sb] = '0;
      foreach (erased[sb]) erased[sb] = 0;
      trims.delete();
    endfunction

    function logic [63:0] read(longint unsigned address, int unsigned bytes);
      logic [MM_DRAM_DATA_W-1:0] line;
      longint unsigned base = address - address % 32;
      line = lines.exists(base) ? lines[base] : '0;
      return 64'(line >> ((address % 32) * 8)) & ((bytes >= 8) ? '1 : (64'd1 << (bytes * 8)) - 1);
    endfunction

    function void write(longint unsigned address, int unsigned bytes, logic [127:0] value);
      logic [MM_DRAM_DATA_W-1:0] line;
      longint unsigned base = address - address % 32;
      line = lines.exists(base) ? lines[base] : '0;
      for (int index = 0; index < int'(bytes); index++) begin
        line[((address%32)+index)*8+:8] = value[index*8+:8];
      end
      lines[base] = line;
    endfunction

    function longint unsigned block_address(longint unsigned block);
      return BLK_BASE + block * 8;
    endfunction

    // Remap payload: superblock 58:47, die 46:39, plane 38:37, entry bits 36:0
    function longint unsigned remap_block(logic [95:0] payload);
      return (longint'(payload[58:47]) * dies + payload[46:39]) * planes + payload[38:37];
    endfunction

    // Directory and block table as a format leaves them
    function void format(int unsigned map_pages);
      for (int unsigned page = 0; page < map_pages; page++) begin
        write(DIR_BASE + page * 4, 4, 128'(32'h7FFF_FFFF));
      end
      for (int unsigned sb = 0; sb < states.size(); sb++) begin
        for (int unsigned entry = 0; entry < dies * planes; entry++) begin
          write(block_address(sb * dies * planes + entry), 8, 128'(make_entry(
                sb, NO_SPARE, 0, 0, 0, 0)));
        end
      end
    endfunction

    // Random block-table entries with one erase count per superblock, as the format and the
    // erases leave them
    function void fill_block_table(int unsigned superblocks_used);
      for (int unsigned sb = 0; sb < superblocks_used; sb++) begin
        int unsigned erases = $urandom % 65536;
        for (
            int unsigned block = sb * dies * planes; block < (sb + 1) * dies * planes; block++
        ) begin
          int unsigned spare = ($urandom % 5 < 3) ? NO_SPARE : states.size() + $urandom % 64;
          write(block_address(block), 8, 128'(make_entry(
                sb,
                spare,
                (spare == NO_SPARE) ? 0 : $urandom % 256,
                (spare == NO_SPARE) ? 0 : 1,
                erases,
                $urandom % 2048
                )));
        end
      end
    endfunction

    // Effect of one event
    function void apply(rebuild_event_t event_item);
      logic [95:0] payload = event_item.payload;
      unique case (event_item.kind)
        JR_DIR_DELTA: write(DIR_BASE + payload[49:31] * 4, 4, 128'({1'b0, payload[30:0]}));
        JR_MAP_LOST: begin
          write(DIR_BASE + payload[78:48] * 4, 4, 128'(32'h7FFF_FFFE));
          write(REBUILD_BASE + trims.size() * 16, 16, {
                8'd0, event_item.kind, event_item.seq, event_item.payload});
          trims.push_back({8'd0, event_item.kind, event_item.seq, event_item.payload});
        end
        JR_REMAP: begin
          longint unsigned block = remap_block(payload);
          logic [63:0] entry = read(block_address(block), 8);
          entry[36:0] = payload[36:0];
          write(block_address(block), 8, 128'(entry));
        end
        JR_SB_ERASE: begin
          int unsigned sb = payload[11:0];
          for (
              int unsigned block = sb * dies * planes; block < (sb + 1) * dies * planes; block++
          ) begin
            logic [63:0] entry = read(block_address(block), 8);
            entry[52:37] = payload[31:16];
            entry[63:53] = '0;
            if (entry[25:13] != NO_SPARE) entry[33:26] = '0;
            write(block_address(block), 8, 128'(entry));
          end
          states[sb].state  = RB_SB_FREE;
          states[sb].stream = STREAM_HOT;
          states[sb].ckpt   = 1'b0;
          erased[sb]        = 1;
        end
        JR_SB_OPEN, JR_SB_CLOSE: begin
          states[payload[11:0]].state = (event_item.kind == JR_SB_OPEN) ? RB_SB_OPEN : RB_SB_CLOSED;
          states[payload[11:0]].stream = stream_e'(payload[13:12]);
          states[payload[11:0]].ckpt = payload[15];
        end
        JR_SB_RETIRE: begin
          states[payload[11:0]].state  = RB_SB_RETIRED;
          states[payload[11:0]].stream = STREAM_HOT;
          states[payload[11:0]].ckpt   = 1'b0;
        end
        JR_SB_ERASE_START: begin
          states[payload[11:0]].state  = RB_SB_ERASING;
          states[payload[11:0]].stream = stream_e'(payload[13:12]);
          states[payload[11:0]].ckpt   = 1'b0;
        end
        JR_TRIM, JR_UNC: begin
          write(REBUILD_BASE + trims.size() * 16, 16, {
                8'd0, event_item.kind, event_item.seq, event_item.payload});
          trims.push_back({8'd0, event_item.kind, event_item.seq, event_item.payload});
        end
        default: begin
        end
      endcase
    endfunction
  endclass

  // TOKEN RULE AND RECOUNT
  // The map the swaps must leave, from the slots as the scan and flash read them, and the valid
  // counts the recount must write from that map and the directory.
  typedef enum {
    TARGET_SAME,
    TARGET_OTHER,
    TARGET_UNREAD
  } target_kind_e;

  class swap_model;
    int unsigned slot_bits;  // slot number bits inside a superblock
    int unsigned blocks_per_sb;
    int unsigned superblocks;
    longint unsigned logical_pages;
    bit erased_sb[int unsigned];  // free, retired or a data victim in its erase after the replay
    bit reused_sb[int unsigned];  // erased in the replay and opened again
    bit closed_sb[int unsigned];  // reused and closed again in the replay
    bit scanned_sb[int unsigned];
    fs_status_e slot_status[ppa_t];  // a slot not listed reads erased
    token_t slot_token[ppa_t];
    version_t page_stamp[int unsigned];
    version_t start_stamp;  // last version stamped before the start record of the root
    version_t scanned_version[lpn_t][$];
    ppa_t scanned_slot[lpn_t][$];
    logic [127:0] trims[$];

    function new(int unsigned slot_width, int unsigned blocks, int unsigned superblock_count,
                 longint unsigned lpns);
      slot_bits = slot_width;
      blocks_per_sb = blocks;
      superblocks = superblock_count;
      logical_pages = lpns;
    endfunction

    function void clear();
      erased_sb.delete();
      reused_sb.delete();
      closed_sb.delete();
      scanned_sb.delete();
      slot_status.delete();
      slot_token.delete();
      page_stamp.delete();
      start_stamp = '0;
      scanned_version.delete();
      scanned_slot.delete();
      trims.delete();
    endfunction

    function void add_scanned(ppa_t ppa);
      if (slot_status.exists(
              ppa
          ) && slot_status[ppa] == FS_OK && slot_token[ppa].kind == TOKEN_DATA) begin
        scanned_version[slot_token[ppa].id].push_back(slot_token[ppa].version);
        scanned_slot[slot_token[ppa].id].push_back(ppa);
      end
    endfunction

    // The stamp of a page is the version of the map-page copy that the replayed directory word
    // names. An unmapped word gives 0, and a lost page or a word that names no readable copy
    // gives the stamp of the start record.
    function void set_stamp(int unsigned page, logic [31:0] word);
      ppa_t ppa = ppa_t'(word);
      page_stamp[page] = start_stamp;
      if (word == 32'(MM_ENTRY_UNMAPPED)) page_stamp[page] = '0;
      if (word[31] || !mm_entry_is_ppa('{wb: 1'b0, value: ppa})) return;
      if (erased_sb.exists(int'(ppa) >> slot_bits)) return;
      if (slot_status.exists(
              ppa
          ) && slot_status[ppa] == FS_OK && slot_token[ppa].kind == TOKEN_MAP) begin
        page_stamp[page] = slot_token[ppa].version;
      end
    endfunction

    function target_kind_e target_of(ppa_t ppa, lpn_t lpn, output version_t version);
      version = '0;
      if (erased_sb.exists(int'(ppa) >> slot_bits)) return TARGET_OTHER;
      if (!slot_status.exists(ppa) || slot_status[ppa] == FS_ERASED) return TARGET_OTHER;
      // Only the fill before the erase can have put an unreadable slot of a reused superblock
      // into a map-page copy while the superblock is still open, since the cut stops only the
      // programs of an open superblock
      if (slot_status[ppa] != FS_OK) begin
        return (reused_sb.exists(int'(ppa) >> slot_bits) && !closed_sb.exists(int'(ppa) >> slot_bits))
            ? TARGET_OTHER : TARGET_UNREAD;
      end
      if (slot_token[ppa].kind != TOKEN_DATA || slot_token[ppa].id != lpn) return TARGET_OTHER;
      version = slot_token[ppa].version;
      return TARGET_SAME;
    endfunction

    // A slot outside the scan holds a write no newer than the stamp of its page
    function bit outside_scan(entry_t entry);
      int unsigned sb = int'(entry.value) >> slot_bits;
      return mm_entry_is_ppa(entry) && !scanned_sb.exists(sb) && !erased_sb.exists(sb);
    endfunction

    // Step 5 lets in the newest token that the first entry admits, since every token applied
    // admits only newer ones after it. Step 6 then applies the kept trims, marks and lost pages
    // newer than the stamp in journal order, each unless the slot is scanned and holds a newer
    // write of the LPN or cannot be read. Over a slot outside the scan a token or trim above the
    // stamp wins without a read.
    function entry_t final_entry(lpn_t lpn, entry_t first);
      entry_t entry = first;
      version_t stamp = page_stamp.exists(mm_lpn_mpn(lpn)) ? page_stamp[mm_lpn_mpn(lpn)] : '0;
      version_t threshold = stamp;
      bit every = 0;
      bit none = 0;
      bit outside = outside_scan(first);
      int best = -1;
      if (mm_entry_is_ppa(entry)) begin
        target_kind_e kind = target_of(entry.value, lpn, threshold);
        every = kind == TARGET_OTHER;
        none  = kind == TARGET_UNREAD;
      end
      if (entry.wb) every = 1;
      if (scanned_version.exists(lpn)) begin
        foreach (scanned_version[lpn][index]) begin
          version_t version = scanned_version[lpn][index];
          if (((!none && (every || version > threshold)) || (outside && version > stamp)) &&
              (best < 0 || version > scanned_version[lpn][best])) begin
            best = index;
          end
        end
      end
      if (best >= 0) entry = '{wb: 1'b0, value: scanned_slot[lpn][best]};
      foreach (trims[index]) begin
        journal_kind_e kind = journal_kind_e'(trims[index][119:116]);
        journal_trim_t trim = trims[index][$bits(journal_trim_t)-1:0];
        journal_unc_t unc = trims[index][$bits(journal_unc_t)-1:0];
        lpn_t subject = (kind == JR_TRIM) ? trim.lpn : lpn_t'(unc.id);
        version_t version = (kind == JR_TRIM) ? trim.version : unc.version;
        version_t target_version;
        // A map-page mark covers every LPN of its page, and one that equals the stamp still counts
        if (kind inside {JR_UNC, JR_MAP_LOST} && unc.map) begin
          if (longint'(mm_lpn_mpn(lpn)) != longint'(unc.id) || version < stamp) continue;
        end else if (subject != lpn || version <= stamp) begin
          continue;
        end
        if (mm_entry_is_ppa(entry) && !outside_scan(entry)) begin
          target_kind_e target = target_of(entry.value, lpn, target_version);
          if (target == TARGET_UNREAD || (target == TARGET_SAME && target_version > version))
            continue;
        end
        entry = (kind == JR_TRIM) ? MM_ENTRY_UNMAPPED : MM_ENTRY_UNC;
      end
      return entry;
    endfunction

    // LPNs whose final entry can differ from the first one
    function void touched(ref bit lpns[lpn_t]);
      foreach (scanned_version[lpn]) lpns[lpn] = 1'b1;
      foreach (trims[index]) begin
        journal_kind_e kind = journal_kind_e'(trims[index][119:116]);
        journal_trim_t trim = trims[index][$bits(journal_trim_t)-1:0];
        journal_unc_t  unc = trims[index][$bits(journal_unc_t)-1:0];
        if (kind == JR_TRIM) begin
          lpns[trim.lpn] = 1'b1;
        end else if (kind == JR_UNC && !unc.map) begin
          lpns[lpn_t'(unc.id)] = 1'b1;
        end else begin
          for (longint unsigned lpn = longint'(unc.id) * 4096;
               lpn < (longint'(unc.id) + 1) * 4096 && lpn < logical_pages; lpn++)
            lpns[lpn_t'(lpn)] = 1'b1;
        end
      end
    endfunction

    // Block number of a slot, or -1 past the table
    function int block_of(ppa_t ppa);
      int unsigned sb = int'(ppa) >> slot_bits;
      if (sb >= superblocks) return -1;
      return int'(sb * blocks_per_sb + ((int'(ppa) >> MM_SLOT_W) % blocks_per_sb));
    endfunction

    // A slot in a superblock erased in the replay is left out, and so is a slot of a superblock
    // opened again after its erase that the token rule takes as a slot of another LPN
    function bit counted(lpn_t lpn, entry_t entry);
      version_t version;
      if (!mm_entry_is_ppa(entry) || erased_sb.exists(int'(entry.value) >> slot_bits)) return 0;
      if (!reused_sb.exists(int'(entry.value) >> slot_bits)) return 1;
      return target_of(entry.value, lpn, version) != TARGET_OTHER;
    endfunction

    // Every counted map entry counts one in its block and every directory copy four. An LPN past
    // the map, which only a damaged token can name, is never looked up.
    function void recount(entry_t map[lpn_t], logic [31:0] directory[$], ref int unsigned counts[]);
      foreach (counts[block]) counts[block] = 0;
      foreach (map[lpn]) begin
        if (lpn < logical_pages && counted(lpn, map[lpn]) && block_of(map[lpn].value) >= 0) begin
          counts[block_of(map[lpn].value)]++;
        end
      end
      foreach (directory[page]) begin
        entry_t entry = entry_t'(directory[page]);
        if (mm_entry_is_ppa(entry) && block_of(entry.value) >= 0) begin
          counts[block_of(entry.value)] += 4;
        end
      end
    endfunction
  endclass

endpackage
