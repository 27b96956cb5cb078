// NVMe front end: command driver, write-buffer ring, completion checks against the model.
module tb_top_frontend
  import mm_pkg::*;
  import tb_top_pkg::*;
  import tb_top_gc_model_pkg::*;
  import tb_top_journal_pkg::*;
#(
    parameter longint unsigned LOGICAL_PAGES = 1024,
    parameter longint unsigned WB_BASE = 64'hC0_0000_0000,
    parameter longint unsigned READ_BASE = 64'h01_0000_0000
) (
    input logic clk,
    input logic rst_n,

    output logic         s_cmd_tvalid,
    input  logic         s_cmd_tready,
    output logic [127:0] s_cmd_tdata,

    input  logic         m_cpl_tvalid,
    output logic         m_cpl_tready,
    input  logic [127:0] m_cpl_tdata
);

  localparam int unsigned TAGS = MM_COMMANDS;
  localparam int unsigned MAX_READ_PAGES = 256;  // read frames set aside per tag
  localparam longint unsigned WB_FRAME = WB_BASE >> 12;
  localparam longint unsigned READ_FRAME = READ_BASE >> 12;

  typedef enum int {
    SLOT_FREE,
    SLOT_USED,
    SLOT_RELEASED
  } slot_state_e;

  typedef struct {
    logic [3:0] opcode;
    cmd_tag_t tag;
    longint unsigned lpn;
    int unsigned count;
    longint unsigned buffer;
    bit hint_cold;
    bit is_error;
    status_e expected;
    bit probe;  // sent with a tag that is in flight
    bit replay;  // replay of a ring slot or a kept trim after a power cut
    longint unsigned ring_mark;  // ring slots allocated before the command
    longint unsigned accepted;
    longint unsigned values[$];  // write: data id of each page, read: result
    bit resolved[$];
  } command_t;

  // STATE
  command_t send_queue[$];
  command_t in_flight[int unsigned];
  int unsigned probes[int unsigned];  // busy-tag commands in flight per tag
  bit tag_taken[int unsigned];
  slot_state_e slot_state[];
  int unsigned ring_head;
  int unsigned ring_tail;
  int unsigned ring_free;
  longint unsigned next_data_id;
  bit open_read[longint unsigned];  // accept cycles of reads in flight
  bit open_update[longint unsigned];  // accept cycles of writes and trims in flight
  command_t sending;
  bit sending_valid;

  // STATISTICS
  longint unsigned accepted_count;
  longint unsigned completed_count;
  longint unsigned pages_read_flash;
  longint unsigned pages_read_wb;
  longint unsigned wb_reads_after_program;  // slot still named after its program finished
  longint unsigned pages_read_zero;
  longint unsigned pages_read_unc;
  longint unsigned pages_written;
  longint unsigned pages_trimmed;
  longint unsigned actions_seen;
  longint unsigned releases_seen;
  longint unsigned flushes_done;
  longint unsigned failed_commands;  // completed at once with an error status
  longint unsigned commands_by_opcode[4];  // accepted without an error status
  longint unsigned pages_by_opcode[3];
  longint unsigned first_accept_cycle;

  // Command done log for directed tests
  typedef struct {
    logic [3:0] opcode;
    longint unsigned lpn;
    int unsigned count;
    status_e status;
  } done_entry_t;

  bit log_done;
  done_entry_t done_log[$];

  // Readback log of the audit: LPN -> slot it was read from, when read from flash
  bit collect_keys;
  longint unsigned key_of_lpn[longint unsigned];

  // Completion beats still to accept, or -1 for the random backpressure of cpl_stall_percent
  int cpl_allow = -1;

  // Buffers of a busy-tag probe. A read probe gets its own poisoned frames and a write probe a
  // ring slot the test chooses, so that a probe that wrongly ran leaves a mark.
  longint unsigned probe_read_frame;  // 0 leaves the buffer random
  int probe_write_slot = -1;

  int unsigned wb_slots = 4096;  // ring size, set before the start-up
  int unsigned cold_pages = 32;  // COLD_PAGES as the start-up set it

  // TRIMS AND POWER CUTS
  // Every page of a trim whose command done was accepted, with the cycle that command done was
  // first offered. The front end keeps a completed trim in power-protected memory until every ring
  // slot allocated before it has been freed.
  typedef struct {
    longint unsigned lpn;
    longint unsigned accepted;
    longint unsigned offered;
    longint unsigned done;
    longint unsigned ring_mark;  // slots allocated before the trim
  } trim_page_t;

  trim_page_t trim_log[$];

  // Every flush that completed OK, with its accept cycle and the cycle its command done was first
  // offered
  typedef struct {
    longint unsigned accepted;
    longint unsigned offered;
    longint unsigned done;
  } flush_done_t;

  flush_done_t flush_log[$];
  trim_page_t kept_trims[$];
  longint unsigned slots_allocated;
  longint unsigned slots_freed;
  longint unsigned cpl_offered;  // cycle the completion on the port was first offered
  bit cpl_waiting;
  bit keep_on_reset;
  bit power_off;  // from the cut to the end of the reset, a blocked submit gives up

  // REPLAY AFTER A POWER CUT
  // Each unfreed ring slot is sent again as a one-page write from the same slot, and each kept
  // trim as a one-page trim, in ring order. A command waits while an earlier replay of its LPN is
  // in flight, since commands in flight together may complete in any order. The slot takes a new
  // data id so that the model can tell the replayed copy from one programmed before the cut.
  int unsigned replay_open[longint unsigned];  // LPN -> replay commands in flight
  longint unsigned replayed_slots;
  longint unsigned replayed_trims;

  task automatic replay_one(input logic [3:0] opcode, input longint unsigned lpn,
                            input int unsigned slot, input longint unsigned ring_mark);
    command_t command;
    int unsigned pick;
    line_t line;
    while (replay_open.exists(lpn) || send_queue.size() >= 4 || tag_taken.num() >= TAGS - 1)
      @(posedge clk);
    command.opcode = opcode;
    command.lpn = lpn;
    command.count = 1;
    command.probe = 0;
    command.replay = 1;
    command.is_error = 0;
    command.expected = ST_OK;
    command.values = {};
    command.resolved = {};
    command.ring_mark = ring_mark;
    command.buffer = 0;
    command.hint_cold = 0;
    do pick = $urandom % TAGS; while (tag_taken.exists(pick));
    command.tag = cmd_tag_t'(pick);
    tag_taken[pick] = 1;
    if (opcode == OP_WRITE) begin
      line = frame_read(WB_FRAME + slot);
      command.hint_cold = cold_data.exists(line[191:128]);
      if (command.hint_cold) cold_data[next_data_id] = 1;
      frame_write(WB_FRAME + slot, data_line(MARK_DATA, lpn, next_data_id, '0));
      if (keep_history) wb_slot_of_data[next_data_id] = slot;
      command.values.push_back(next_data_id);
      next_data_id++;
      command.buffer   = slot;
      slot_state[slot] = SLOT_USED;
      replayed_slots++;
    end else begin
      command.values.push_back(VALUE_ZERO);
      replayed_trims++;
    end
    replay_open[lpn] = replay_open.exists(lpn) ? replay_open[lpn] + 1 : 1;
    send_queue.push_back(command);
  endtask

  // The ring position is taken once, because the releases of the first replays free slots and
  // move the tail while later ones are still being sent.
  task automatic replay();
    int unsigned unfreed;
    int unsigned slot;
    int unsigned next_trim;
    int unsigned tail;
    longint unsigned freed;
    longint unsigned allocation;
    line_t line;
    trim_page_t trims[$];
    trims = kept_trims;
    unfreed = wb_slots - ring_free;
    tail = ring_tail;
    freed = slots_freed;
    next_trim = 0;
    for (int unsigned k = 0; k < unfreed; k++) begin
      allocation = freed + k;
      while (next_trim < trims.size() && trims[next_trim].ring_mark <= allocation) begin
        replay_one(OP_TRIM, trims[next_trim].lpn, 0, trims[next_trim].ring_mark);
        next_trim++;
      end
      slot = (tail + k) % wb_slots;
      line = frame_read(WB_FRAME + slot);
      if (line[255:224] != MARK_DATA) begin
        fail($sformatf("front end: unfreed ring slot %0d holds no write data after the cut (%064h)",
                       slot, line));
        continue;
      end
      replay_one(OP_WRITE, line[223:192], slot, allocation);
    end
    while (next_trim < trims.size()) begin
      replay_one(OP_TRIM, trims[next_trim].lpn, 0, trims[next_trim].ring_mark);
      next_trim++;
    end
  endtask

  initial begin
    slot_state = new[wb_slots];
    foreach (slot_state[i]) slot_state[i] = SLOT_FREE;
    ring_free = wb_slots;
    next_data_id = 1;
  end

  function automatic void set_ring(int unsigned slots);
    if (slots == wb_slots) return;
    if (in_flight_count() != 0) fail("front end: ring resized with commands in flight");
    wb_slots   = slots;
    slot_state = new[wb_slots];
    foreach (slot_state[i]) slot_state[i] = SLOT_FREE;
    ring_head = 0;
    ring_tail = 0;
    ring_free = wb_slots;
  endfunction

  function automatic void front_reset();
    requests.delete();
    send_queue.delete();
    in_flight.delete();
    probes.delete();
    tag_taken.delete();
    cpl_waiting = 0;
    // After a power cut the ring and the kept trims stay for the replay
    if (!keep_on_reset) begin
      foreach (slot_state[i]) slot_state[i] = SLOT_FREE;
      ring_head = 0;
      ring_tail = 0;
      ring_free = wb_slots;
      kept_trims.delete();
    end
    open_read.delete();
    open_update.delete();
    replay_open.delete();
    sending_valid = 0;
    oldest_read_accept = NEVER;
    flush_pending = 0;
    trim_pages_open = 0;
  endfunction

  function automatic int unsigned in_flight_count();
    int unsigned total;
    total = in_flight.num() + send_queue.size() + sending_valid + requests.size() + submitting;
    foreach (probes[tag]) total += probes[tag];
    return total;
  endfunction

  // A probe that completes with ST_TAG_BUSY is in flight like any other command.
  function automatic bit tag_in_flight(int unsigned tag);
    return tag_taken.exists(tag) || probes.exists(tag);
  endfunction

  function automatic bit quiet();
    return in_flight_count() == 0 && ring_free == wb_slots;
  endfunction

  function automatic longint unsigned read_frame(cmd_tag_t tag, int unsigned page);
    return READ_FRAME + longint'(tag) * MAX_READ_PAGES + page;
  endfunction

  function automatic void update_oldest_read();
    longint unsigned first;
    if (open_read.first(first)) oldest_read_accept = first;
    else oldest_read_accept = NEVER;
  endfunction

  // REQUESTS
  // Callers queue requests with a function, and one process submits them, so that the blocking
  // submit below is compiled once.
  typedef struct {
    logic [3:0] opcode;
    longint unsigned lpn;
    int unsigned count;
    bit hint_cold;
    int tag;
  } request_t;

  request_t requests[$];
  bit submitting;

  function automatic void enqueue(input logic [3:0] opcode, input longint unsigned lpn,
                                  input int unsigned count, input bit hint_cold = 0,
                                  input int tag = -1);
    requests.push_back('{opcode: opcode, lpn: lpn, count: count, hint_cold: hint_cold, tag: tag
                       });
  endfunction

  function automatic bit request_room();
    return requests.size() < 4;
  endfunction

  initial begin
    request_t request;
    forever begin
      @(posedge clk);
      while (requests.size() > 0 && rst_n) begin
        request = requests.pop_front();
        submitting = 1;
        submit(request.opcode, request.lpn, request.count, request.hint_cold, request.tag);
        submitting = 0;
      end
    end
  end

  // SUBMIT
  // Reserves a tag and ring slots, writes the slot data or the poison words, and queues the beat.
  task automatic submit(input logic [3:0] opcode, input longint unsigned lpn,
                        input int unsigned count, input bit hint_cold = 0, input int tag = -1);
    command_t command;
    int unsigned pick;
    int unsigned slot;
    bit pages_ok;
    while ((send_queue.size() >= 4 || (tag < 0 && tag_taken.num() >= TAGS - 1)) && !power_off)
      @(posedge clk);
    if (power_off) return;
    command.opcode = opcode;
    command.lpn = lpn;
    command.count = count;
    command.hint_cold = hint_cold;
    command.probe = 0;
    command.values = {};
    command.resolved = {};
    command.buffer = 0;
    command.ring_mark = slots_allocated;
    command.replay = 0;

    // EXPECTED STATUS
    command.is_error = 1;
    if (opcode > 4'd3) command.expected = ST_BAD_OPCODE;
    else if (opcode != OP_FLUSH && count == 0) command.expected = ST_ZERO_COUNT;
    else if (opcode != OP_FLUSH && lpn + count > LOGICAL_PAGES) command.expected = ST_RANGE;
    else if (tag >= 0 && tag_in_flight(tag)) command.expected = ST_TAG_BUSY;
    else begin
      command.expected = ST_OK;
      command.is_error = 0;
    end

    // TAG
    if (tag >= 0) begin
      command.tag = cmd_tag_t'(tag);
      if (tag_in_flight(tag)) command.probe = 1;
      else tag_taken[tag] = 1;
    end else begin
      do pick = $urandom % TAGS; while (tag_in_flight(pick));
      command.tag = cmd_tag_t'(pick);
      tag_taken[pick] = 1;
    end
    if (command.probe && command.expected != ST_TAG_BUSY) begin
      fail("front end: busy-tag probe must be otherwise legal");
    end

    // PAGES
    pages_ok = !command.is_error && opcode != OP_FLUSH;
    if (pages_ok && opcode == OP_WRITE) begin
      while (ring_free < count && !power_off) @(posedge clk);
      if (power_off) return;
      command.buffer = ring_head;
      for (int i = 0; i < count; i++) begin
        slot = (ring_head + i) % wb_slots;
        if (slot_state[slot] != SLOT_FREE) fail("front end: ring slot allocated twice");
        slot_state[slot] = SLOT_USED;
        frame_write(WB_FRAME + slot, data_line(MARK_DATA, lpn + i, next_data_id, '0));
        if (keep_history) wb_slot_of_data[next_data_id] = slot;
        command.values.push_back(next_data_id);
        next_data_id++;
      end
      ring_head = (ring_head + count) % wb_slots;
      ring_free -= count;
      slots_allocated += count;
    end else if (pages_ok && opcode == OP_READ) begin
      if (count > MAX_READ_PAGES) fail("front end: read longer than its frame area");
      command.buffer = read_frame(command.tag, 0);
      for (int i = 0; i < count; i++) begin
        frame_write(command.buffer + i, data_line(MARK_POISON, lpn + i, 0, '0));
        flash_unc_frame.delete(command.buffer + i);
        command.values.push_back(0);
        command.resolved.push_back(0);
      end
    end else if (pages_ok && opcode == OP_TRIM) begin
      for (int i = 0; i < count; i++) command.values.push_back(VALUE_ZERO);
    end else if (opcode == OP_READ || opcode == OP_WRITE) begin
      command.buffer = longint'($urandom);
      if (command.probe && opcode == OP_READ && probe_read_frame != 0) begin
        command.buffer = probe_read_frame;
        for (int i = 0; i < count && i < MAX_READ_PAGES; i++) begin
          frame_write(probe_read_frame + i, data_line(MARK_POISON, lpn + i, 0, '0));
        end
      end
      if (command.probe && opcode == OP_WRITE && probe_write_slot >= 0) begin
        command.buffer = probe_write_slot;
      end
    end
    send_queue.push_back(command);
  endtask

  task automatic wait_quiet(input longint unsigned limit = 5000000);
    longint unsigned start;
    start = cycle;
    while (!quiet()) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf(
             "front end: not quiet after %0d cycles (%0d commands, %0d ring slots busy)",
             limit,
             in_flight_count(),
             wb_slots - ring_free
             ));
        return;
      end
    end
  endtask

  // COMMAND ACCEPTED
  function automatic void accept(command_t command);
    command.accepted = cycle;
    // A flush sent with a taken tag whose command done was accepted before this beat is an
    // ordinary flush, since the tag is no longer in flight on the port.
    if (command.probe && command.opcode == OP_FLUSH && !tag_in_flight(command.tag)) begin
      command.probe = 0;
      command.is_error = 0;
      command.expected = ST_OK;
      tag_taken[command.tag] = 1;
    end
    accepted_count++;
    if (first_accept_cycle == 0) first_accept_cycle = cycle;
    if (command.is_error) begin
      failed_commands++;
    end else begin
      commands_by_opcode[command.opcode[1:0]]++;
      if (command.opcode != OP_FLUSH) pages_by_opcode[command.opcode[1:0]] += command.count;
    end
    if (command.probe) begin
      if (!probes.exists(command.tag)) probes[command.tag] = 0;
      probes[command.tag]++;
      return;
    end
    if (!command.is_error) begin
      if (command.opcode == OP_WRITE || command.opcode == OP_TRIM) begin
        for (int i = 0; i < command.count; i++) model_accept(command.lpn + i, command.values[i]);
        if (command.opcode == OP_WRITE && (command.hint_cold || command.count >= cold_pages)) begin
          foreach (command.values[i]) cold_data[command.values[i]] = 1;
        end
        for (int i = 0; i < command.count && gm_enabled; i++) begin
          if (command.opcode == OP_TRIM) gm_host_trim(command.lpn + i);
          else gm_host_write(command.lpn + i, command.hint_cold || command.count >= gm_cold_pages);
        end
        open_update[cycle] = 1;
        if (command.opcode == OP_TRIM) trim_pages_open += command.count;
      end else if (command.opcode == OP_FLUSH) begin
        flush_pending++;
      end else if (command.opcode == OP_READ) begin
        open_read[cycle] = 1;
        update_oldest_read();
      end
    end
    in_flight[command.tag] = command;
  endfunction

  // PAGE RESULTS
  function automatic void read_page_value(ref command_t command, input int unsigned page,
                                          input longint unsigned value, input string what);
    if (page >= command.count) begin
      fail($sformatf(
           "%s: page %0d of a %0d-page read (tag %0d)", what, page, command.count, command.tag));
      return;
    end
    if (command.resolved[page]) begin
      fail($sformatf("%s: page %0d of tag %0d resolved twice", what, page, command.tag));
      return;
    end
    command.resolved[page] = 1;
    command.values[page]   = value;
    void'(model_check(command.lpn + page, value, command.accepted, what));
  endfunction

  function automatic void read_from_buffer(ref command_t command, input int unsigned page,
                                           input longint unsigned slot, input string what);
    line_t line;
    if (slot >= wb_slots) begin
      fail($sformatf("%s: slot %0d outside the ring", what, slot));
      return;
    end
    if (slot_state[slot] != SLOT_USED) begin
      fail($sformatf(
           "%s: tag %0d page %0d names slot %0d, which is %s",
           what,
           command.tag,
           page,
           slot,
           slot_state[slot] == SLOT_FREE ? "free" : "already released"
           ));
    end
    line = frame_read(WB_FRAME + slot);
    if (line[255:224] != MARK_DATA || line[223:192] != 32'(command.lpn + page)) begin
      fail($sformatf(
           "%s: slot %0d holds LPN %0d, the read is of LPN %0d",
           what,
           slot,
           line[223:192],
           command.lpn + page
           ));
    end
    pages_read_wb++;
    if (programmed_at.exists(line[191:128])) wb_reads_after_program++;
    read_page_value(command, page, line[191:128], what);
  endfunction

  function automatic void read_from_frame(ref command_t command, input int unsigned page);
    line_t line;
    token_t token;
    longint unsigned frame;
    longint unsigned lpn;
    longint unsigned data_id;
    frame = command.buffer + page;
    lpn = command.lpn + page;
    line = frame_read(frame);
    token = line[80:0];
    data_id = line[191:128];
    if (line[255:224] == MARK_POISON) begin
      pages_read_unc++;
      if (flash_unc_frame.exists(frame)) begin
        command.resolved[page] = 1;
        command.values[page]   = VALUE_UNC;
      end else begin
        read_page_value(command, page, VALUE_UNC, "uncorrectable page");
      end
      return;
    end
    if (line[255:224] != MARK_FLASH) begin
      fail($sformatf(
           "read tag %0d page %0d (LPN %0d): frame holds neither flash data nor poison",
           command.tag,
           page,
           lpn
           ));
      return;
    end
    pages_read_flash++;
    if (token.kind != TOKEN_DATA || 64'(token.id) != lpn || 64'(line[223:192]) != lpn) begin
      fail($sformatf(
           "read of LPN %0d returned slot with token kind %0d LPN %0d", lpn, token.kind, token.id));
    end
    if (!version_of.exists(data_id) || version_of[data_id] != token.version) begin
      fail($sformatf(
           "read of LPN %0d: token version %0d does not match its program", lpn, token.version));
    end
    if (collect_keys && flash_read_key.exists(frame)) key_of_lpn[lpn] = flash_read_key[frame];
    read_page_value(command, page, data_id, "flash read");
  endfunction

  // COMPLETIONS
  function automatic void complete(cpl_desc_t cpl);
    command_t command;
    trim_page_t trim_page;
    line_t line;
    bit any_unc;
    int unsigned slot;
    case (cpl.kind)
      CPL_WB_RELEASE: begin
        releases_seen++;
        slot = cpl.wb_slot;
        if (cpl.tag != 0 || cpl.status != ST_OK || cpl.action != ACT_NONE || cpl.page != 0)
          fail("release descriptor with nonzero fields");
        if (slot >= wb_slots || slot_state[slot] != SLOT_USED) begin
          fail($sformatf("release of slot %0d, which is not in use", slot));
          return;
        end
        line = frame_read(WB_FRAME + slot);
        if (!programmed_at.exists(line[191:128])) begin
          fail($sformatf("release of slot %0d (LPN %0d, data id %0h) before its data was programmed",
                         slot, line[223:192], line[191:128]));
        end
        slot_state[slot] = SLOT_RELEASED;
        while (ring_free < wb_slots && slot_state[ring_tail] == SLOT_RELEASED) begin
          slot_state[ring_tail] = SLOT_FREE;
          ring_tail = (ring_tail + 1) % wb_slots;
          ring_free++;
          slots_freed++;
        end
        while (kept_trims.size() > 0 && kept_trims[0].ring_mark <= slots_freed) begin
          void'(kept_trims.pop_front());
        end
      end
      CPL_READ_WB, CPL_READ_ZERO: begin
        if (!in_flight.exists(
                cpl.tag
            ) || in_flight[cpl.tag].opcode != OP_READ || in_flight[cpl.tag].is_error) begin
          fail(
              $sformatf(
              "page descriptor kind %0d for tag %0d, which has no read in flight", cpl.kind, cpl.tag
              ));
          return;
        end
        command = in_flight[cpl.tag];
        if (cpl.status != ST_OK || cpl.action != ACT_NONE) fail("page descriptor with status");
        if (cpl.kind == CPL_READ_WB) begin
          read_from_buffer(command, cpl.page, cpl.wb_slot, "READ_WB");
        end else begin
          if (cpl.wb_slot != 0) fail("READ_ZERO with a slot");
          pages_read_zero++;
          read_page_value(command, cpl.page, VALUE_ZERO, "READ_ZERO");
        end
        in_flight[cpl.tag] = command;
      end
      CPL_CMD_DONE: begin
        if (cpl.status == ST_TAG_BUSY && probes.exists(cpl.tag)) begin
          probes[cpl.tag]--;
          if (probes[cpl.tag] == 0) probes.delete(cpl.tag);
          completed_count++;
          return;
        end
        if (!in_flight.exists(cpl.tag) && probes.exists(cpl.tag)) begin
          fail($sformatf("tag %0d: a command sent while the tag was in flight completed with status %0d, expected ST_TAG_BUSY",
                         cpl.tag, cpl.status));
          return;
        end
        if (!in_flight.exists(cpl.tag)) begin
          fail($sformatf("command done for tag %0d, which is not in flight", cpl.tag));
          return;
        end
        command = in_flight[cpl.tag];
        if (log_done) begin
          done_log.push_back('{opcode: command.opcode, lpn: command.lpn, count: command.count,
                             status: cpl.status});
        end
        in_flight.delete(cpl.tag);
        tag_taken.delete(cpl.tag);
        completed_count++;
        if (command.is_error) begin
          if (cpl.status != command.expected) begin
            fail($sformatf(
                 "tag %0d opcode %0d LPN %0d count %0d: status %0d, expected %0d",
                 cpl.tag,
                 command.opcode,
                 command.lpn,
                 command.count,
                 cpl.status,
                 command.expected
                 ));
          end
          return;
        end
        case (command.opcode)
          OP_READ: begin
            open_read.delete(command.accepted);
            if (cpl.action == ACT_ZERO) begin
              actions_seen++;
              pages_read_zero++;
              read_page_value(command, cpl.page, VALUE_ZERO, "done with zero action");
            end else if (cpl.action == ACT_WB) begin
              actions_seen++;
              read_from_buffer(command, cpl.page, cpl.wb_slot, "done with buffer action");
            end else if (cpl.action != ACT_NONE) begin
              fail("command done with an unknown action");
            end
            for (int i = 0; i < command.count; i++) begin
              if (!command.resolved[i]) read_from_frame(command, i);
            end
            any_unc = 0;
            foreach (command.values[i]) if (command.values[i] == VALUE_UNC) any_unc = 1;
            if (cpl.status != (any_unc ? ST_UNCORRECTABLE : ST_OK)) begin
              fail($sformatf(
                   "read tag %0d LPN %0d count %0d: status %0d with %0s page",
                   cpl.tag,
                   command.lpn,
                   command.count,
                   cpl.status,
                   any_unc ? "an uncorrectable" : "no uncorrectable"
                   ));
            end
            update_oldest_read();
          end
          OP_WRITE, OP_TRIM: begin
            if (cpl.status != ST_OK || cpl.action != ACT_NONE) begin
              fail($sformatf(
                   "update tag %0d: status %0d action %0d", cpl.tag, cpl.status, cpl.action));
            end
            for (int i = 0; i < command.count; i++) begin
              model_done(command.lpn + i, command.values[i], command.accepted);
            end
            open_update.delete(command.accepted);
            if (command.opcode == OP_WRITE) pages_written += command.count;
            else pages_trimmed += command.count;
            if (command.replay) begin
              if (replay_open[command.lpn] > 1) replay_open[command.lpn]--;
              else replay_open.delete(command.lpn);
            end
            if (command.opcode == OP_TRIM && command.replay) begin
              trim_pages_open -= command.count;
            end else if (command.opcode == OP_TRIM) begin
              trim_pages_open -= command.count;
              for (int i = 0; i < command.count; i++) begin
                trim_page = '{lpn: command.lpn + i, accepted: command.accepted,
                              offered: cpl_offered, done: cycle, ring_mark: command.ring_mark};
                trim_log.push_back(trim_page);
                if (command.ring_mark > slots_freed) kept_trims.push_back(trim_page);
              end
            end
          end
          default: begin
            longint unsigned first;
            if (cpl.status != ST_OK)
              fail($sformatf("flush tag %0d: status %0d", cpl.tag, cpl.status));
            if (open_update.first(first) && first < command.accepted) begin
              fail($sformatf(
                   "flush tag %0d done before the update accepted at cycle %0d", cpl.tag, first));
            end
            flushes_done++;
            flush_pending--;
            flush_log.push_back('{accepted: command.accepted, offered: cpl_offered, done: cycle});
          end
        endcase
      end
      default: fail($sformatf("completion of unknown kind %0d", cpl.kind));
    endcase
  endfunction

  // Lists the oldest commands in flight, for a watchdog report
  function automatic void show_in_flight(int unsigned limit);
    line_t line;
    int unsigned shown;
    int unsigned resolved;
    shown = 0;
    foreach (in_flight[tag]) begin
      if (shown == limit) break;
      resolved = 0;
      foreach (in_flight[tag].resolved[i]) resolved += in_flight[tag].resolved[i];
      $display("IN FLIGHT tag %0d opcode %0d LPN %0d count %0d accepted at %0d, %0d pages resolved",
               tag, in_flight[tag].opcode, in_flight[tag].lpn, in_flight[tag].count,
               in_flight[tag].accepted, resolved);
      shown++;
    end
    $display("IN FLIGHT %0d commands, %0d ring slots busy, %0d queued", in_flight.num(),
             wb_slots - ring_free, send_queue.size() + requests.size());
    if (ring_free < wb_slots) begin
      line = frame_read(WB_FRAME + ring_tail);
      $display("IN FLIGHT oldest ring slot %0d in state %0d, LPN %0d data id %0h", ring_tail,
               slot_state[ring_tail], line[223:192], line[191:128]);
    end
  endfunction

  // PORT PROCESSES
  always @(posedge clk or negedge rst_n) begin
    cmd_desc_t beat;
    if (!rst_n) begin
      s_cmd_tvalid <= 1'b0;
      s_cmd_tdata  <= '0;
      m_cpl_tready <= 1'b0;
      front_reset();
    end else begin
      if (s_cmd_tvalid && s_cmd_tready) begin
        accept(sending);
        sending_valid = 0;
      end
      if (!sending_valid && send_queue.size() > 0) begin
        sending = send_queue.pop_front();
        sending_valid = 1;
      end
      s_cmd_tvalid <= sending_valid;
      if (sending_valid) begin
        beat = '0;
        beat.hint_cold = sending.hint_cold;
        beat.opcode = sending.opcode;
        beat.tag = sending.tag;
        beat.count = MM_PAGE_COUNT_W'(sending.count);
        beat.lpn = 32'(sending.lpn);
        beat.buffer = 40'(sending.buffer);
        s_cmd_tdata <= beat;
      end

      if (m_cpl_tvalid && !cpl_waiting) cpl_offered = cycle;
      cpl_waiting = m_cpl_tvalid && !m_cpl_tready;
      if (m_cpl_tvalid && m_cpl_tready) begin
        complete(cpl_desc_t'(m_cpl_tdata));
        if (cpl_allow > 0) cpl_allow--;
      end
      m_cpl_tready <= cpl_allow >= 0 ? cpl_allow > 0 : !chance(cpl_stall_percent);
    end
  end

endmodule
