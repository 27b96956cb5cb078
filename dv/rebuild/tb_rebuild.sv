// Journal-side rebuild bench: a writer model builds each journal, cuts the power and predicts the replay.
module tb_rebuild;
  import mm_pkg::*;

  localparam longint unsigned JOURNAL_BASE = 64'h00_B800_0000;
  localparam longint unsigned SEQ_RANGE = 64'd1 << MM_JOURNAL_SEQ_W;
  localparam int unsigned IN_FLIGHT = 32;  // records the writer can have in flight
  localparam int unsigned OPEN_LIMIT = 8;
  localparam int unsigned BOUNDARY = 512;

  logic clk;
  logic rst_n;

  logic [MM_DRAM_ADDR_W-1:0] journal_base;
  logic [MM_JOURNAL_SIZE_W-1:0] journal_size;
  logic start;
  logic busy;
  logic done;
  rebuild_result_t result;
  logic replay_valid;
  logic replay_ready;
  rebuild_event_t replay_event;
  logic replay_root;
  logic scan_valid;
  logic scan_ready;
  sb_t scan_sb;
  logic rebuild_dram_ar_valid;
  logic rebuild_dram_ar_ready;
  dram_a_t rebuild_dram_ar;
  logic dram_rebuild_r_valid;
  dram_r_t dram_rebuild_r;

  // SETTINGS
  string test;
  int unsigned seed;
  int unsigned journals;
  int unsigned size_fixed;
  bit size_random;
  longint unsigned records_min;
  longint unsigned records_max;
  int unsigned land_percent;
  int unsigned torn_percent;
  int unsigned inflight_max;
  int unsigned ready_percent;
  int unsigned ar_ready_percent;
  int unsigned r_gap_percent;
  int unsigned r_latency;
  bit no_root;
  bit head_near_zero;
  bit broken_old;
  bit broken_run;
  int unsigned min_roots;
  int unsigned min_wrapped;
  int unsigned min_errors;
  int unsigned min_torn;
  int unsigned min_empty;
  int unsigned min_old_broken;

  // JOURNAL MODEL
  int unsigned slots;
  logic [127:0] truth[];  // newest record written to each slot
  longint signed truth_seq[];  // its unwrapped sequence number, -1 for the format's zeros
  logic [127:0] image[];  // the slots after the power cut
  longint unsigned written;
  longint unsigned ckpt_start[$];
  longint unsigned ckpt_last[$];
  int unsigned open_set[$];
  int unsigned next_sb;
  logic [127:0] old_content[longint unsigned];
  bit landed[longint unsigned];

  // EXPECTED
  rebuild_event_t expect_events[$];
  int unsigned expect_scans[$];
  rebuild_result_t expect_result;

  // COUNTS
  int unsigned errors = 0;
  int unsigned roots_seen = 0;
  int unsigned wrapped_seen = 0;
  int unsigned errors_seen = 0;
  int unsigned torn_seen = 0;
  int unsigned empty_seen = 0;
  int unsigned old_broken_seen = 0;
  int unsigned events_checked = 0;
  int unsigned scans_checked = 0;
  longint unsigned now = 0;

  // DRAM MODEL
  logic [MM_DRAM_DATA_W-1:0] memory[longint unsigned];
  dram_a_t read_queue[$];
  longint unsigned read_time[$];
  int unsigned beat_in_burst = 0;

  mm_rebuild_journal u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .journal_base         (journal_base),
      .journal_size         (journal_size),
      .start                (start),
      .busy                 (busy),
      .done                 (done),
      .result               (result),
      .replay_valid         (replay_valid),
      .replay_ready         (replay_ready),
      .replay_event         (replay_event),
      .replay_root          (replay_root),
      .scan_valid           (scan_valid),
      .scan_ready           (scan_ready),
      .scan_sb              (scan_sb),
      .rebuild_dram_ar_valid(rebuild_dram_ar_valid),
      .rebuild_dram_ar_ready(rebuild_dram_ar_ready),
      .rebuild_dram_ar      (rebuild_dram_ar),
      .dram_rebuild_r_valid (dram_rebuild_r_valid),
      .dram_rebuild_r       (dram_rebuild_r)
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

  // CRC-8 WITH A BYTE TABLE
  // The design computes the check bit by bit, and the bench takes it byte by byte from a table.
  byte unsigned crc_table[256];

  function automatic void build_crc_table();
    for (int value = 0; value < 256; value++) begin
      byte unsigned crc = byte'(value);
      for (int step = 0; step < 8; step++) begin
        crc = crc[7] ? byte'((crc << 1) ^ 8'h07) : byte'(crc << 1);
      end
      crc_table[value] = crc;
    end
  endfunction

  function automatic byte unsigned record_crc(logic [127:0] record);
    byte unsigned crc = 8'hFF;
    for (int index = 15; index >= 1; index--) begin
      crc = crc_table[crc^record[index*8+:8]];
    end
    return crc;
  endfunction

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
    if (record[127:124] >= 1 && record[127:124] <= 12 && record_crc(record) == record[7:0]) begin
      record[7:0] = ~record[7:0];
    end
    return record;
  endfunction

  function automatic logic [95:0] random_bits(int unsigned width);
    logic [95:0] bits;
    bits = {$urandom, $urandom, $urandom};
    return width >= 96 ? bits : bits & ((96'd1 << width) - 96'd1);
  endfunction

  // WRITER MODEL
  function automatic void write_record(logic [127:0] record);
    int unsigned slot = int'(written % slots);
    old_content[written] = truth[slot];
    if (old_content.exists(written - IN_FLIGHT - 1)) old_content.delete(written - IN_FLIGHT - 1);
    truth[slot] = record;
    truth_seq[slot] = longint'(written);
    written++;
  endfunction

  function automatic logic [95:0] other_payload(output int unsigned kind, input bit in_ckpt,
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
          next_sb = (next_sb + 1 + $urandom % 7) % MM_SUPERBLOCKS;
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
        kind = ($urandom % 2) ? JR_SB_ERASE : JR_SB_RETIRE;
        return random_bits(kind == JR_SB_ERASE ? 31 : 12);
      end
      6: begin
        kind = JR_REMAP;
        return random_bits(59);
      end
      7: begin
        kind = JR_DIR_DELTA;
        return random_bits(50);
      end
      8: begin
        kind = JR_DIR_DELTA;
        return random_bits(50);
      end
      default: begin
        kind = JR_MAP_LOST;
        return random_bits(50);
      end
    endcase
  endfunction

  // Writes records until the power cut. A root moves the tail only once it is past the records
  // that can still be in flight, so a lost root never lets the writer overwrite its start.
  function automatic void write_journal(longint unsigned total);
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
      if (!in_ckpt && written - tail >= high && !(no_root && started)) begin
        journal_start_t start_payload;
        start_payload.cause = 3'(1 << ($urandom % 3));
        start_payload.number = number++;
        start_payload.version = version_t'(written) * 3;
        start_seq = written;
        in_ckpt = 1;
        started = 1;
        part = 0;
        before_root = $urandom % 12;
        root_list = open_set;
        write_record(make_record(JR_CKPT_START, written, 96'(start_payload)));
      end else if (in_ckpt && before_root == 0 && $urandom % 3 != 0 &&
                   !(no_root && root_list.size() <= MM_JOURNAL_ROOT_SBS)) begin
        journal_root_t root_payload;
        root_payload = '0;
        root_payload.start = journal_seq_t'(start_seq % SEQ_RANGE);
        root_payload.part = 3'(part);
        while (root_payload.count < 4'(MM_JOURNAL_ROOT_SBS) && root_list.size() > 0) begin
          root_payload.sbs[root_payload.count] = sb_t'(root_list.pop_front());
          root_payload.count++;
        end
        root_payload.last = root_list.size() == 0;
        if (root_payload.last) begin
          in_ckpt = 0;
          ckpt_start.push_back(start_seq);
          ckpt_last.push_back(written);
          pending_start.push_back(start_seq);
          pending_last.push_back(written);
        end
        part++;
        write_record(make_record(JR_CKPT_ROOT, written, 96'(root_payload)));
      end else begin
        payload = other_payload(kind, in_ckpt, root_list);
        if (in_ckpt && before_root > 0) before_root--;
        write_record(make_record(kind, written, payload));
      end
    end
  endfunction

  // POWER CUT AND EXPECTED REPLAY
  function automatic void cut_and_predict();
    longint signed acked;
    longint signed head;
    longint signed newest;
    longint signed root_index;
    int unsigned   inflight;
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
    if (head < 0) begin
      expect_result.empty = 1'b1;
      empty_seen++;
      return;
    end
    expect_result.head = journal_seq_t'(longint'(head) % SEQ_RANGE);
    if (longint'(head) >= slots) wrapped_seen++;

    root_index = -1;
    for (int index = ckpt_last.size() - 1; index >= 0; index--) begin
      if (longint'(ckpt_last[index]) <= head) begin
        root_index = index;
        break;
      end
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
          foreach (ckpt_start[index]) $display("ckpt %0d %0d", ckpt_start[index], ckpt_last[index]);
        end
      end
    end
    if (broken_run) begin
      longint signed first = (root_index >= 0) ? longint'(ckpt_start[root_index]) : 0;
      longint signed last = newest - IN_FLIGHT - 1;
      if (last >= first) begin
        longint unsigned victim = longint'(first) + $urandom % longint'(last - first + 1);
        image[victim%slots][7:0] = ~image[victim%slots][7:0];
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
      for (longint unsigned seq = first; seq <= longint'(head); seq++) begin
        logic [127:0] record = truth[seq%slots];
        journal_root_t root_payload = journal_root_t'(record[8+:$bits(journal_root_t)]);
        expect_events.push_back('{kind: journal_kind_e'(record[127:124]), seq: record[123:104],
                                payload: record[103:8]});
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
        expect_events.push_back('{kind: journal_kind_e'(record[127:124]), seq: record[123:104],
                                payload: record[103:8]});
        if (record[127:124] == JR_SB_OPEN) expect_scans.push_back(int'(record[8+:MM_SB_W]));
      end
    end
  endfunction

  function automatic void load_memory();
    memory.delete();
    for (int unsigned beat = 0; beat < slots / 2; beat++) begin
      memory[JOURNAL_BASE+beat*32] = {image[2*beat+1], image[2*beat]};
    end
  endfunction

  // DRAM READS
  always @(posedge clk) begin
    if (rst_n) begin
      now++;
      if (rebuild_dram_ar_valid && rebuild_dram_ar_ready) begin
        longint unsigned first;
        longint unsigned last;
        first = rebuild_dram_ar.addr;
        last  = first + (longint'(rebuild_dram_ar.len) + 1) * 32 - 1;
        if (first % 32 != 0) fail($sformatf("read address 0x%0h not beat aligned", first));
        if (first / BOUNDARY != last / BOUNDARY) begin
          fail($sformatf(
               "burst at 0x%0h of %0d beats crosses 512 bytes", first, rebuild_dram_ar.len + 1));
        end
        if (first < JOURNAL_BASE || last >= JOURNAL_BASE + journal_size) begin
          fail($sformatf("burst at 0x%0h leaves the journal", first));
        end
        if ($test$plusargs("trace"))
          $display("%0d AR 0x%0h len %0d", now, first, rebuild_dram_ar.len);
        read_queue.push_back(rebuild_dram_ar);
        read_time.push_back(now + r_latency + $urandom % 8);
      end
    end
  end

  always @(posedge clk) begin
    rebuild_dram_ar_ready <= ($urandom % 100) < ar_ready_percent;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dram_rebuild_r_valid <= 1'b0;
      dram_rebuild_r <= '0;
      beat_in_burst = 0;
    end else begin
      dram_rebuild_r_valid <= 1'b0;
      if (read_queue.size() > 0 && read_time[0] <= now && ($urandom % 100) >= r_gap_percent) begin
        longint unsigned address;
        address = read_queue[0].addr + beat_in_burst * 32;
        dram_rebuild_r_valid <= 1'b1;
        dram_rebuild_r.id <= read_queue[0].id;
        dram_rebuild_r.resp <= 2'b00;
        dram_rebuild_r.data <= memory.exists(address) ? memory[address] : {8{32'hDEAD_BEEF}};
        dram_rebuild_r.last <= beat_in_burst == int'(read_queue[0].len);
        if (beat_in_burst == int'(read_queue[0].len)) begin
          beat_in_burst = 0;
          void'(read_queue.pop_front());
          void'(read_time.pop_front());
        end else begin
          beat_in_burst++;
        end
      end
    end
  end

  // OUTPUT CHECKS
  always @(posedge clk) begin
    replay_ready <= ($urandom % 100) < ready_percent;
    scan_ready   <= ($urandom % 100) < ready_percent;
  end

  always @(posedge clk) begin
    if (rst_n && replay_valid && replay_ready) begin
      if (expect_events.size() == 0) begin
        fail($sformatf("unexpected event kind %0d seq %0d", replay_event.kind, replay_event.seq));
      end else begin
        rebuild_event_t expected;
        expected = expect_events.pop_front();
        if (replay_event !== expected) begin
          fail($sformatf(
               "event kind %0d seq %0d payload %h, expected kind %0d seq %0d payload %h",
               replay_event.kind,
               replay_event.seq,
               replay_event.payload,
               expected.kind,
               expected.seq,
               expected.payload
               ));
        end
        if (replay_root !== expect_result.root) begin
          fail($sformatf(
               "event seq %0d: replay root %0d, expected %0d",
               replay_event.seq,
               replay_root,
               expect_result.root
               ));
        end
        events_checked++;
      end
    end
    if (rst_n && scan_valid && scan_ready) begin
      if (expect_scans.size() == 0) begin
        fail($sformatf("unexpected superblock %0d on the scan list", scan_sb));
      end else begin
        int unsigned expected;
        expected = expect_scans.pop_front();
        if (int'(scan_sb) != expected) begin
          fail($sformatf("scan list gave superblock %0d, expected %0d", scan_sb, expected));
        end
        scans_checked++;
      end
    end
  end

  // ONE JOURNAL
  task automatic run_journal(int unsigned index);
    longint unsigned total;
    longint unsigned limit;
    slots = size_random ? (2048 + 32 * ($urandom % 193)) / 16 : size_fixed / 16;
    journal_size = MM_JOURNAL_SIZE_W'(slots * 16);
    truth = new[slots];
    truth_seq = new[slots];
    foreach (truth[slot]) begin
      truth[slot] = '0;
      truth_seq[slot] = -1;
    end
    written = 0;
    ckpt_start.delete();
    ckpt_last.delete();
    open_set.delete();
    old_content.delete();
    next_sb = $urandom % MM_SUPERBLOCKS;

    total = records_min + ((records_max > records_min) ?
        (longint'($urandom) % (records_max - records_min + 1)) : 0);
    if (no_root && total > slots - IN_FLIGHT - 2) total = slots - IN_FLIGHT - 2;
    if (head_near_zero && total >= slots) total = total - total % slots + $urandom % IN_FLIGHT;
    write_journal(total);
    cut_and_predict();
    load_memory();

    @(posedge clk);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    @(posedge clk);
    if (!busy || done) fail($sformatf("journal %0d: start not taken", index));
    limit = now + 24 * longint'(slots) + 20000;
    while (!done && now < limit) @(posedge clk);
    if (!done) begin
      fail($sformatf("journal %0d: no done after %0d cycles", index, 24 * slots + 20000));
    end
    repeat (4) @(posedge clk);
    if ($test$plusargs("trace")) begin
      $display("design: head %0d slot %0d, run from %0d slot %0d, root %0d start %0d last %0d",
               u_dut.head_seq_q, u_dut.head_slot_q, u_dut.chain_first_seq_q,
               u_dut.chain_first_slot_q, u_dut.root_found_q, u_dut.root_start_q,
               u_dut.root_last_seq_q);
    end
    if (busy) fail($sformatf("journal %0d: busy after done", index));
    if (result !== expect_result) begin
      fail($sformatf(
           "journal %0d: result root %0d empty %0d error %0d head %0d, expected %0d %0d %0d %0d",
           index,
           result.root,
           result.empty,
           result.error,
           result.head,
           expect_result.root,
           expect_result.empty,
           expect_result.error,
           expect_result.head
           ));
    end
    if (expect_events.size() != 0) begin
      fail($sformatf("journal %0d: %0d events never sent", index, expect_events.size()));
    end
    if (expect_scans.size() != 0) begin
      fail($sformatf("journal %0d: %0d superblocks never listed", index, expect_scans.size()));
    end
    $display("journal %0d: %0d slots, %0d records, head %0d, root %0d, empty %0d, error %0d",
             index, slots, written, expect_result.head, expect_result.root, expect_result.empty,
             expect_result.error);
  endtask

  // TEST
  initial begin
    if (!$value$plusargs("test=%s", test)) test = "unnamed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("journals=%d", journals)) journals = 10;
    if (!$value$plusargs("size=%d", size_fixed)) size_fixed = 4096;
    size_random = $test$plusargs("random_size");
    if (!$value$plusargs("records_min=%d", records_min)) records_min = 0;
    if (!$value$plusargs("records_max=%d", records_max)) records_max = 2000;
    if (!$value$plusargs("land=%d", land_percent)) land_percent = 70;
    if (!$value$plusargs("torn=%d", torn_percent)) torn_percent = 30;
    if (!$value$plusargs("inflight=%d", inflight_max)) inflight_max = IN_FLIGHT;
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 100;
    if (!$value$plusargs("ar_ready=%d", ar_ready_percent)) ar_ready_percent = 100;
    if (!$value$plusargs("r_gap=%d", r_gap_percent)) r_gap_percent = 0;
    if (!$value$plusargs("r_latency=%d", r_latency)) r_latency = 40;
    if (!$value$plusargs("min_roots=%d", min_roots)) min_roots = 0;
    if (!$value$plusargs("min_wrapped=%d", min_wrapped)) min_wrapped = 0;
    if (!$value$plusargs("min_errors=%d", min_errors)) min_errors = 0;
    if (!$value$plusargs("min_torn=%d", min_torn)) min_torn = 0;
    if (!$value$plusargs("min_empty=%d", min_empty)) min_empty = 0;
    if (!$value$plusargs("min_old_broken=%d", min_old_broken)) min_old_broken = 0;
    no_root = $test$plusargs("no_root");
    head_near_zero = $test$plusargs("head_near_zero");
    broken_old = $test$plusargs("broken_old");
    broken_run = $test$plusargs("broken_run");
    if (inflight_max > IN_FLIGHT) inflight_max = IN_FLIGHT;
    process::self().srandom(seed);
    void'($urandom(seed));
    build_crc_table();

    journal_base = MM_DRAM_ADDR_W'(JOURNAL_BASE);
    journal_size = MM_JOURNAL_SIZE_W'(size_fixed);
    start = 1'b0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // A journal size of zero must be refused with the error bit and nothing read.
    if ($test$plusargs("zero_size")) begin
      rebuild_result_t refused;
      refused = '0;
      refused.error = 1'b1;
      journal_size = '0;
      @(posedge clk);
      start <= 1'b1;
      @(posedge clk);
      start <= 1'b0;
      repeat (20) @(posedge clk);
      if (!done || busy || result !== refused) fail("a journal of no slots was not refused");
      if (read_queue.size() != 0) fail("a journal of no slots was read");
    end

    for (int unsigned index = 0; index < journals; index++) begin
      run_journal(index);
    end

    if (roots_seen < min_roots) fail($sformatf("%0d journals had a root", roots_seen));
    if (wrapped_seen < min_wrapped) fail($sformatf("%0d journals had wrapped", wrapped_seen));
    if (errors_seen < min_errors) fail($sformatf("%0d broken journals", errors_seen));
    if (torn_seen < min_torn) fail($sformatf("%0d torn slots", torn_seen));
    if (empty_seen < min_empty) fail($sformatf("%0d empty journals", empty_seen));
    if (old_broken_seen < min_old_broken) begin
      fail($sformatf("%0d journals broken before the replay", old_broken_seen));
    end
    if (events_checked == 0 && !no_root && records_max > 0) fail("no event was checked");
    $display("%s: %0d events and %0d superblocks checked, %0d roots, %0d wrapped, %0d torn slots,",
             test, events_checked, scans_checked, roots_seen, wrapped_seen, torn_seen);
    $display("%0d empty journals, %0d broken in the replay and %0d before it", empty_seen,
             errors_seen, old_broken_seen);
    if (errors == 0 && u_dut.u_chk.failures == 0 && u_dut.u_read.u_chk.failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors + u_dut.u_chk.failures + u_dut.u_read.u_chk.failures);
    end
    $finish;
  end

endmodule
