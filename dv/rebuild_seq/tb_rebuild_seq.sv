// Rebuild-sequence bench: random journals replayed into DRAM and checked against a model.
module tb_rebuild_seq;
  import mm_pkg::*;

  localparam int unsigned CHANNELS = 4;
  localparam int unsigned WAYS = 2;
  localparam int unsigned PLANES = 2;
  localparam int unsigned SUPERBLOCKS = 64;
  localparam int unsigned DIES = CHANNELS * WAYS;
  localparam int unsigned ENTRIES_PER_SB = DIES * PLANES;
  localparam int unsigned MAP_PAGES = 512;
  localparam longint unsigned JOURNAL_BASE = 64'h00_B800_0000;
  localparam longint unsigned DIR_BASE = 64'h01_0000_0000;
  localparam longint unsigned BLK_BASE = 64'h02_0000_0000;
  localparam longint unsigned REBUILD_BASE = 64'h03_0000_0000;
  localparam longint unsigned SEQ_RANGE = 64'd1 << MM_JOURNAL_SEQ_W;
  localparam int unsigned IN_FLIGHT = 32;  // records the writer can have in flight
  localparam int unsigned OPEN_LIMIT = 8;
  localparam int unsigned NO_SPARE = 13'h1FFF;

  logic clk;
  logic rst_n;
  cfg_t cfg;
  logic start;
  logic busy;
  logic done;
  logic rebuild_busy;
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
  flash_read_t sched_read;
  logic xlt_req_valid;
  xlt_req_t xlt_req;
  logic gtd_format;
  logic gtd_format_done;
  logic blk_format;
  logic blk_format_done;
  logic sb_read_valid;
  sb_t sb_read;
  rebuild_sb_t sb_state;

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
  int unsigned format_latency;
  bit no_root;
  bit broken_run;
  int unsigned min_roots;
  int unsigned min_formats;
  int unsigned min_errors;

  // JOURNAL MODEL
  int unsigned slots;
  logic [127:0] truth[];
  logic [127:0] image[];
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
  bit expect_format;
  logic [MM_DRAM_DATA_W-1:0] model[longint unsigned];
  rebuild_sb_t model_state[SUPERBLOCKS];
  int unsigned model_trims;

  // COUNTS
  int unsigned errors = 0;
  int unsigned roots_seen = 0;
  int unsigned formats_seen = 0;
  int unsigned errors_seen = 0;
  longint unsigned events_applied = 0;
  longint unsigned lines_checked = 0;
  int unsigned gtd_formats = 0;
  int unsigned blk_formats = 0;

  logic blk_load;
  logic ckpt_head_set;
  rebuild_head_t ckpt_head;
  logic version_set;
  version_t version;

  mm_rebuild #(
      .CHANNELS   (CHANNELS),
      .WAYS       (WAYS),
      .PLANES     (PLANES),
      .SUPERBLOCKS(SUPERBLOCKS)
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
      .rebuild_sched_read_ready     (1'b1),
      .rebuild_sched_read           (sched_read),
      .sched_rebuild_read_done_valid(1'b0),
      .sched_rebuild_read_done      ('0),
      .rebuild_xlt_req_valid        (xlt_req_valid),
      .rebuild_xlt_req_ready        (1'b1),
      .rebuild_xlt_req              (xlt_req),
      .xlt_rebuild_rsp_valid        (1'b0),
      .xlt_rebuild_rsp              ('0),
      .rebuild_gtd_format           (gtd_format),
      .gtd_rebuild_format_done      (gtd_format_done),
      .rebuild_blk_format           (blk_format),
      .blk_rebuild_format_done      (blk_format_done),
      .blk_rebuild_sb_read_valid    (sb_read_valid),
      .blk_rebuild_sb_read          (sb_read),
      .rebuild_blk_sb_state         (sb_state),
      .rebuild_blk_load             (blk_load),
      .blk_rebuild_load_done        (1'b0),
      .rebuild_ckpt_head_set        (ckpt_head_set),
      .rebuild_ckpt_head            (ckpt_head),
      .rebuild_xlt_version_set      (version_set),
      .rebuild_xlt_version          (version)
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

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  function automatic void fail(string message);
    $error("%s", message);
    errors++;
  endfunction

  // RECORD FORMAT
  function automatic byte unsigned record_crc(logic [127:0] record);
    byte unsigned crc = 8'hFF;
    for (int index = 127; index >= 8; index--) begin
      crc = (crc[7] ^ record[index]) ? byte'((crc << 1) ^ 8'h07) : byte'(crc << 1);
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

  function automatic logic [127:0] torn_record();
    logic [127:0] record;
    record = {$urandom, $urandom, $urandom, $urandom};
    if (record[127:124] >= 1 && record[127:124] <= 12 && record_crc(record) == record[7:0]) begin
      record[7:0] = ~record[7:0];
    end
    return record;
  endfunction

  // WRITER MODEL
  // Payloads stay inside the bench geometry, as the producers of a real drive keep them.
  function automatic void write_record(logic [127:0] record);
    int unsigned slot = int'(written % slots);
    old_content[written] = truth[slot];
    if (old_content.exists(written - IN_FLIGHT - 1)) old_content.delete(written - IN_FLIGHT - 1);
    truth[slot] = record;
    written++;
  endfunction

  function automatic logic [95:0] other_payload(output int unsigned kind, input bit in_ckpt,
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
          kind = JR_SB_OPEN;
          payload[13:12] = 2'($urandom % 4);
          payload[11:0] = 12'(next_sb);
          open_set.push_back(next_sb);
          if (in_ckpt) root_list.push_back(next_sb);
          next_sb = (next_sb + 1 + $urandom % 7) % SUPERBLOCKS;
        end
      end
      4: begin
        kind = JR_SB_ERASE;
        payload[31:16] = 16'($urandom);
        payload[14] = 1'($urandom % 2);
        payload[11:0] = 12'($urandom % SUPERBLOCKS);
      end
      5: begin
        kind = JR_SB_RETIRE;
        payload[11:0] = 12'($urandom % SUPERBLOCKS);
      end
      6: begin
        kind = JR_REMAP;
        payload[58:47] = 12'($urandom % SUPERBLOCKS);
        payload[46:39] = 8'($urandom % DIES);
        payload[38:37] = 2'($urandom % PLANES);
        payload[36:34] = 3'd1;
        payload[33:26] = ($urandom % 3 == 0) ? 8'd0 : 8'(1 + $urandom % 255);
        payload[25:13] = 13'(SUPERBLOCKS + $urandom % 3000);
        payload[12:0] = 13'($urandom % (SUPERBLOCKS + 3000));
      end
      7, 8, 9, 10: begin
        kind = JR_DIR_DELTA;
        payload[49:31] = 19'($urandom % MAP_PAGES);
        payload[30:0] = 31'($urandom);
      end
      default: begin
        kind = JR_MAP_LOST;
        payload[49:31] = 19'($urandom % MAP_PAGES);
        payload[30:0] = 31'($urandom);
      end
    endcase
    return payload;
  endfunction

  // A root moves the tail only once it is past the records that can still be in flight.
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
      if (written - tail >= slots)
        $fatal(1, "writer model overran its tail at record %0d", written);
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

  // POWER CUT AND THE EXPECTED REPLAY
  function automatic void cut_and_predict();
    longint signed acked;
    longint signed head;
    longint signed root_index;
    int unsigned   inflight;
    image = truth;
    landed.delete();
    inflight = int'((written < IN_FLIGHT) ? written : IN_FLIGHT);
    inflight = (inflight == 0) ? 0 : $urandom % (inflight + 1);
    acked = longint'(written) - 1 - longint'(inflight);
    for (longint unsigned seq = longint'(acked + 1); seq < written; seq++) begin
      landed[seq] = ($urandom % 100) < land_percent;
      if (!landed[seq]) begin
        image[seq%slots] = (($urandom % 100) < torn_percent) ? torn_record() : old_content[seq];
      end
    end
    head = acked;
    while (head + 1 < longint'(written) && landed[head+1]) head++;

    expect_events.delete();
    expect_scans.delete();
    expect_result = '0;
    expect_format = 0;
    if (head < 0) begin
      expect_result.empty = 1'b1;
      expect_format = 1;
      return;
    end
    expect_result.head = journal_seq_t'(longint'(head) % SEQ_RANGE);
    root_index = -1;
    for (int index = ckpt_last.size() - 1; index >= 0; index--) begin
      if (longint'(ckpt_last[index]) <= head) begin
        root_index = index;
        break;
      end
    end

    // A record broken inside the replay, older than the records that can be in flight, makes
    // the journal inconsistent, and then nothing is replayed.
    if (broken_run) begin
      longint signed first = (root_index >= 0) ? longint'(ckpt_start[root_index]) : 0;
      longint signed last = head - IN_FLIGHT - 1;
      if (last >= first) begin
        longint unsigned victim = longint'(first) + $urandom % longint'(last - first + 1);
        image[victim%slots][7:0] = ~image[victim%slots][7:0];
        expect_result.error = 1'b1;
        return;
      end
    end

    if (root_index >= 0) begin
      longint unsigned first = ckpt_start[root_index];
      longint unsigned last = ckpt_last[root_index];
      expect_result.root = 1'b1;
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
      expect_format = 1;
      for (longint unsigned seq = 0; seq <= longint'(head); seq++) begin
        logic [127:0] record = truth[seq%slots];
        expect_events.push_back('{kind: journal_kind_e'(record[127:124]), seq: record[123:104],
                                payload: record[103:8]});
        if (record[127:124] == JR_SB_OPEN) expect_scans.push_back(int'(record[8+:MM_SB_W]));
      end
    end
  endfunction

  // MODEL OF THE DIRECTORY, BLOCK TABLE AND STATES
  function automatic logic [63:0] model_read(longint unsigned address, int unsigned bytes);
    logic [MM_DRAM_DATA_W-1:0] line;
    longint unsigned base = address - address % 32;
    line = model.exists(base) ? model[base] : '0;
    return 64'(line >> ((address % 32) * 8)) & ((bytes >= 8) ? '1 : (64'd1 << (bytes * 8)) - 1);
  endfunction

  function automatic void model_write(longint unsigned address, int unsigned bytes,
                                      logic [127:0] value);
    logic [MM_DRAM_DATA_W-1:0] line;
    longint unsigned base = address - address % 32;
    line = model.exists(base) ? model[base] : '0;
    for (int index = 0; index < int'(bytes); index++) begin
      line[((address%32)+index)*8+:8] = value[index*8+:8];
    end
    model[base] = line;
  endfunction

  function automatic logic [63:0] make_entry(int unsigned physical, int unsigned spare,
                                             int unsigned switch_page, int unsigned state,
                                             int unsigned erases, int unsigned valid);
    return {11'(valid), 16'(erases), 3'(state), 8'(switch_page), 13'(spare), 13'(physical)};
  endfunction

  // The directory and the block table as a format leaves them
  function automatic void model_format();
    for (int unsigned page = 0; page < MAP_PAGES; page++) begin
      model_write(DIR_BASE + page * 4, 4, 128'(32'h7FFF_FFFF));
    end
    for (int unsigned sb = 0; sb < SUPERBLOCKS; sb++) begin
      for (int unsigned entry = 0; entry < ENTRIES_PER_SB; entry++) begin
        model_write(BLK_BASE + (sb * ENTRIES_PER_SB + entry) * 8, 8, 128'(make_entry(
                    sb, NO_SPARE, 0, 0, 0, 0)));
      end
    end
  endfunction

  // Stands in for the loaded image: random directory entries, and block-table entries with one
  // erase count per superblock.
  function automatic void model_image();
    for (int unsigned page = 0; page < MAP_PAGES; page++) begin
      model_write(DIR_BASE + page * 4, 4, 128'({1'b0, 31'($urandom)}));
    end
    for (int unsigned sb = 0; sb < SUPERBLOCKS; sb++) begin
      int unsigned erases = $urandom % 65536;
      for (int unsigned entry = 0; entry < ENTRIES_PER_SB; entry++) begin
        int unsigned spare = ($urandom % 5 < 3) ? NO_SPARE : SUPERBLOCKS + $urandom % 64;
        model_write(BLK_BASE + (sb * ENTRIES_PER_SB + entry) * 8, 8, 128'(make_entry(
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

  function automatic void model_apply(rebuild_event_t event_item);
    logic [95:0] payload = event_item.payload;
    unique case (event_item.kind)
      JR_DIR_DELTA: model_write(DIR_BASE + payload[49:31] * 4, 4, 128'({1'b0, payload[30:0]}));
      JR_MAP_LOST:  model_write(DIR_BASE + payload[49:31] * 4, 4, 128'(32'h7FFF_FFFE));
      JR_REMAP: begin
        longint unsigned address;
        logic [63:0] entry;
        address = BLK_BASE +
            ((longint'(payload[58:47]) * DIES + payload[46:39]) * PLANES + payload[38:37]) * 8;
        entry = model_read(address, 8);
        entry[36:0] = payload[36:0];
        model_write(address, 8, 128'(entry));
      end
      JR_SB_ERASE: begin
        int unsigned sb = payload[11:0];
        for (int unsigned entry_index = 0; entry_index < ENTRIES_PER_SB; entry_index++) begin
          longint unsigned address = BLK_BASE + (sb * ENTRIES_PER_SB + entry_index) * 8;
          logic [63:0] entry = model_read(address, 8);
          entry[52:37] = payload[31:16];
          entry[63:53] = '0;
          if (entry[25:13] != NO_SPARE) entry[33:26] = '0;
          model_write(address, 8, 128'(entry));
        end
        model_state[sb].state  = RB_SB_FREE;
        model_state[sb].stream = STREAM_HOT;
      end
      JR_SB_OPEN, JR_SB_CLOSE: begin
        model_state[payload[11:0]].state =
            (event_item.kind == JR_SB_OPEN) ? RB_SB_OPEN : RB_SB_CLOSED;
        model_state[payload[11:0]].stream = stream_e'(payload[13:12]);
      end
      JR_SB_RETIRE: begin
        model_state[payload[11:0]].state  = RB_SB_RETIRED;
        model_state[payload[11:0]].stream = STREAM_HOT;
      end
      JR_TRIM, JR_UNC: begin
        model_write(REBUILD_BASE + model_trims * 16, 16, {
                    8'd0, event_item.kind, event_item.seq, event_item.payload});
        model_trims++;
      end
      default: begin
      end
    endcase
  endfunction

  // FORMATS
  // The formats land when they are answered, so an event applied before then is overwritten
  // and shows up in the check.
  task automatic answer_format(bit gtd);
    repeat (format_latency + $urandom % (format_latency + 1)) @(posedge clk);
    if (gtd) begin
      for (int unsigned page = 0; page < MAP_PAGES; page += 8) begin
        u_dram.poke(DIR_BASE + page * 4, {8{32'h7FFF_FFFF}});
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
    if (rst_n && (sched_read_valid || xlt_req_valid))
      fail("token read or swap from a step not built");
  end

  // ONE JOURNAL
  task automatic run_journal(int unsigned index);
    longint unsigned total;
    longint unsigned limit;
    slots = size_random ? (2048 + 32 * ($urandom % 193)) / 16 : size_fixed / 16;
    cfg.journal_size = MM_JOURNAL_SIZE_W'(slots * 16);
    truth = new[slots];
    foreach (truth[slot]) truth[slot] = '0;
    written = 0;
    ckpt_start.delete();
    ckpt_last.delete();
    open_set.delete();
    old_content.delete();
    next_sb = $urandom % SUPERBLOCKS;
    total = records_min + ((records_max > records_min) ?
        (longint'($urandom) % (records_max - records_min + 1)) : 0);
    if (no_root && total > slots - IN_FLIGHT - 2) total = slots - IN_FLIGHT - 2;
    write_journal(total);
    cut_and_predict();

    // Memory before the rebuild: the journal after the cut, and an image of the tables
    u_dram.memory.delete();
    model.delete();
    model_image();
    foreach (model[address]) u_dram.poke(address, model[address]);
    for (int unsigned beat = 0; beat < slots / 2; beat++) begin
      u_dram.poke(JOURNAL_BASE + beat * 32, {image[2*beat+1], image[2*beat]});
    end
    if (expect_format) model_format();
    foreach (model_state[sb]) model_state[sb] = '0;
    model_trims = 0;
    foreach (expect_events[event_index]) model_apply(expect_events[event_index]);
    foreach (expect_scans[scan_index]) model_state[expect_scans[scan_index]].scan = 1'b1;
    gtd_formats = 0;
    blk_formats = 0;

    @(posedge clk);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    @(posedge clk);
    if (!busy || !rebuild_busy) fail($sformatf("journal %0d: start not taken", index));
    limit = u_dram.now + 40 * longint'(slots) + 40 * expect_events.size() + 40000;
    while (busy && u_dram.now < limit) begin
      @(posedge clk);
      if (busy != rebuild_busy) fail("the two busy outputs differ");
    end
    if (busy) fail($sformatf("journal %0d: still busy after %0d cycles", index, limit));
    if (!done) fail($sformatf("journal %0d: not done", index));
    if (!u_dram.quiet()) fail($sformatf("journal %0d: DRAM traffic after done", index));
    repeat (2) @(posedge clk);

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
    if (gtd_formats != 32'(expect_format) || blk_formats != 32'(expect_format)) begin
      fail($sformatf(
           "journal %0d: %0d directory and %0d block-table formats, expected %0d",
           index,
           gtd_formats,
           blk_formats,
           expect_format
           ));
    end

    foreach (model[address]) begin
      if (u_dram.peek(address) !== model[address]) begin
        fail($sformatf(
             "journal %0d: line 0x%0h is %h, expected %h",
             index,
             address,
             u_dram.peek(
                 address
             ),
             model[address]
             ));
      end
      lines_checked++;
    end
    foreach (u_dram.memory[address]) begin
      if (!model.exists(
              address
          ) && (address < JOURNAL_BASE || address >= JOURNAL_BASE + slots * 16)) begin
        fail($sformatf("journal %0d: write to 0x%0h", index, address));
      end
    end

    for (int unsigned sb = 0; sb < SUPERBLOCKS; sb++) begin
      sb_read_valid <= 1'b1;
      sb_read <= sb_t'(sb);
      @(posedge clk);
      #1;
      if (sb_state !== model_state[sb]) begin
        fail($sformatf(
             "journal %0d: superblock %0d state %0d stream %0d scan %0d, expected %0d %0d %0d",
             index,
             sb,
             sb_state.state,
             sb_state.stream,
             sb_state.scan,
             model_state[sb].state,
             model_state[sb].stream,
             model_state[sb].scan
             ));
      end
    end
    sb_read_valid <= 1'b0;

    events_applied += expect_events.size();
    if (expect_result.root) roots_seen++;
    if (expect_format) formats_seen++;
    if (expect_result.error) errors_seen++;
    $display("journal %0d: %0d slots, %0d written, %0d replayed, %0d trims, flags %0d%0d%0d",
             index, slots, written, expect_events.size(), model_trims, expect_result.root,
             expect_result.empty, expect_result.error);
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
    if (!$value$plusargs("format_latency=%d", format_latency)) format_latency = 200;
    if (!$value$plusargs("min_roots=%d", min_roots)) min_roots = 0;
    if (!$value$plusargs("min_formats=%d", min_formats)) min_formats = 0;
    if (!$value$plusargs("min_errors=%d", min_errors)) min_errors = 0;
    if (!$value$plusargs("ar_ready=%d", u_dram.ar_ready_percent)) u_dram.ar_ready_percent = 100;
    if (!$value$plusargs("aw_ready=%d", u_dram.aw_ready_percent)) u_dram.aw_ready_percent = 100;
    if (!$value$plusargs("w_ready=%d", u_dram.w_ready_percent)) u_dram.w_ready_percent = 100;
    if (!$value$plusargs("r_gap=%d", u_dram.r_gap_percent)) u_dram.r_gap_percent = 0;
    if (!$value$plusargs("read_latency=%d", u_dram.read_latency)) u_dram.read_latency = 40;
    if (!$value$plusargs("write_latency=%d", u_dram.write_latency)) u_dram.write_latency = 40;
    no_root = $test$plusargs("no_root");
    broken_run = $test$plusargs("broken_run");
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
    if (events_applied == 0 && !broken_run) fail("no event was replayed");
    $display("%s: %0d events replayed, %0d lines checked, %0d roots, %0d formats, %0d broken",
             test, events_applied, lines_checked, roots_seen, formats_seen, errors_seen);
    if (errors == 0 && u_dram.errors == 0 && u_dut.u_journal.u_chk.failures == 0 &&
        u_dut.u_journal.u_read.u_chk.failures == 0 && u_dut.u_apply.u_chk.failures == 0 &&
        u_dut.u_chk.failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors + u_dram.errors + u_dut.u_apply.u_chk.failures);
    end
    $finish;
  end

endmodule
