// Unit testbench of mm_cmd with models of mm_xlt, mm_sched and mm_alloc.
module tb_cmd;
  import mm_pkg::*;

  localparam int unsigned TAGS = MM_COMMANDS;
  localparam int unsigned WB_SLOTS = 1000;
  localparam int unsigned COLD_PAGES = 8;
  localparam longint LOGICAL_PAGES = longint'(MM_LOGICAL_PAGES);

  // PAGE STATES AND RESULTS
  localparam int PAGE_XLT = 1;
  localparam int PAGE_DESC = 2;
  localparam int PAGE_FLASH = 3;
  localparam int PAGE_DONE = 4;
  localparam int PAGE_JOURNAL = 5;  // trim applied, record not yet acknowledged
  localparam int RESULT_ZERO = 1;
  localparam int RESULT_WB = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  // DUT PORTS
  cfg_t cfg;
  logic s_cmd_tvalid;
  logic s_cmd_tready;
  logic [127:0] s_cmd_tdata;
  logic m_cpl_tvalid;
  logic m_cpl_tready;
  logic [127:0] m_cpl_tdata;
  logic cmd_xlt_req_valid;
  logic cmd_xlt_req_ready;
  xlt_req_t cmd_xlt_req;
  logic xlt_cmd_rsp_valid;
  xlt_rsp_t xlt_cmd_rsp;
  logic cmd_xlt_wbdone_valid;
  wb_slot_t cmd_xlt_wbdone_slot;
  logic xlt_cmd_release_valid;
  logic xlt_cmd_release_ready;
  wb_slot_t xlt_cmd_release_slot;
  logic cmd_sched_read_valid;
  logic cmd_sched_read_ready;
  flash_read_t cmd_sched_read;
  logic sched_cmd_read_done_valid;
  flash_read_done_t sched_cmd_read_done;
  epoch_event_t [1:0] cmd_blk_epoch_dec;
  logic cmd_alloc_page_valid;
  host_page_t cmd_alloc_page;
  logic alloc_cmd_credit;
  logic cmd_alloc_flush;
  ring_epoch_t alloc_cmd_ring_epoch;
  logic cmd_alloc_accept_valid;
  ring_accept_t cmd_alloc_accept;
  logic csr_all_ready;
  stat_t cmd_csr_stat;
  irq_event_t cmd_csr_irq;
  logic cmd_csr_init_done;
  logic cmd_ckpt_event_valid;
  logic cmd_ckpt_event_ready;
  journal_event_t cmd_ckpt_event;
  logic ckpt_cmd_event_ack;
  logic cmd_ckpt_flush_valid;
  logic cmd_ckpt_flush_ready;
  logic ckpt_cmd_flush_done;

  mm_cmd #(
      .LOGICAL_PAGES(MM_LOGICAL_PAGES)
  ) u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .cfg                      (cfg),
      .s_cmd_tvalid             (s_cmd_tvalid),
      .s_cmd_tready             (s_cmd_tready),
      .s_cmd_tdata              (s_cmd_tdata),
      .m_cpl_tvalid             (m_cpl_tvalid),
      .m_cpl_tready             (m_cpl_tready),
      .m_cpl_tdata              (m_cpl_tdata),
      .cmd_xlt_req_valid        (cmd_xlt_req_valid),
      .cmd_xlt_req_ready        (cmd_xlt_req_ready),
      .cmd_xlt_req              (cmd_xlt_req),
      .xlt_cmd_rsp_valid        (xlt_cmd_rsp_valid),
      .xlt_cmd_rsp              (xlt_cmd_rsp),
      .cmd_xlt_wbdone_valid     (cmd_xlt_wbdone_valid),
      .cmd_xlt_wbdone_slot      (cmd_xlt_wbdone_slot),
      .xlt_cmd_release_valid    (xlt_cmd_release_valid),
      .xlt_cmd_release_ready    (xlt_cmd_release_ready),
      .xlt_cmd_release_slot     (xlt_cmd_release_slot),
      .cmd_sched_read_valid     (cmd_sched_read_valid),
      .cmd_sched_read_ready     (cmd_sched_read_ready),
      .cmd_sched_read           (cmd_sched_read),
      .sched_cmd_read_done_valid(sched_cmd_read_done_valid),
      .sched_cmd_read_done      (sched_cmd_read_done),
      .cmd_blk_epoch_dec        (cmd_blk_epoch_dec),
      .cmd_alloc_page_valid     (cmd_alloc_page_valid),
      .cmd_alloc_page           (cmd_alloc_page),
      .alloc_cmd_credit         (alloc_cmd_credit),
      .cmd_alloc_flush          (cmd_alloc_flush),
      .alloc_cmd_ring_epoch     (alloc_cmd_ring_epoch),
      .cmd_alloc_accept_valid   (cmd_alloc_accept_valid),
      .cmd_alloc_accept         (cmd_alloc_accept),
      .csr_all_ready            (csr_all_ready),
      .cmd_csr_stat             (cmd_csr_stat),
      .cmd_csr_irq              (cmd_csr_irq),
      .cmd_csr_init_done        (cmd_csr_init_done),
      .cmd_ckpt_event_valid     (cmd_ckpt_event_valid),
      .cmd_ckpt_event_ready     (cmd_ckpt_event_ready),
      .cmd_ckpt_event           (cmd_ckpt_event),
      .ckpt_cmd_event_ack       (ckpt_cmd_event_ack),
      .cmd_ckpt_flush_valid     (cmd_ckpt_flush_valid),
      .cmd_ckpt_flush_ready     (cmd_ckpt_flush_ready),
      .ckpt_cmd_flush_done      (ckpt_cmd_flush_done)
  );

  // TESTBENCH STATE
  typedef struct {
    bit active;
    int opcode;
    longint lpn;
    int count;
    longint buffer;
    bit cold;
    int status;  // expected error status, or -1 for a command that runs
    bit unc;
    longint seq;
    longint accept_cycle;
    ring_epoch_t ring_epoch;
  } command_t;

  typedef struct {
    longint   due;
    longint   key;
    xlt_req_t req;
  } xlt_pending_t;

  typedef struct {
    longint due;
    flash_read_t read;
  } read_pending_t;

  typedef struct {
    longint due;
    host_page_t page;
  } credit_pending_t;

  typedef struct {
    longint key;
    journal_trim_t trim;
  } trim_record_t;

  command_t commands[TAGS];
  int colliders[TAGS][$];  // expected status of each command sent while its tag was in flight
  int colliders_open;
  int page_state[longint];
  int page_result[longint];
  longint page_slot[longint];
  longint page_ppa[longint];
  epoch_t page_epoch[longint];

  // LOCATION EPOCHS
  // Each lookup result counts one read in its epoch. It may leave the epoch once its flash read
  // has completed, or at once when it needs none, and must do so within EPOCH_DELAY cycles.
  localparam int EPOCH_DELAY = 6;

  typedef struct {
    epoch_t epoch;
    longint due;
  } epoch_due_t;

  epoch_due_t epoch_due[$];
  int epoch_open[MM_EPOCHS];
  int epoch_counted;
  int epoch_taken;
  longint lpn_owner[longint];
  longint ctx_owner[int];
  entry_t map_table[longint];
  bit open_updates[longint];
  cmd_desc_t send_queue[$];
  longint send_tag_queue[$];

  xlt_pending_t xlt_pending[$];
  read_pending_t read_pending[$];
  credit_pending_t credit_pending[$];
  host_page_t alloc_expect[$];
  longint release_queue[$];
  longint release_expect[$];
  longint unc_expect[$];
  longint send_write_tag[$];  // tag of each queued beat that is a write that runs, or -1
  longint accept_expect[$];  // writes accepted at the port, waiting for their ring epoch
  longint ring_epoch_driven[MM_RING_EPOCHS];  // last cycle each epoch was offered

  longint cycle;
  longint errors;
  longint version_counter;
  longint update_seq;
  longint xlt_outstanding;
  longint xlt_outstanding_max;
  longint alloc_outstanding;
  longint alloc_outstanding_max;
  longint commands_sent;
  longint commands_accepted;
  longint commands_completed;
  longint stat_commands;
  longint stat_page_ops;
  longint xlt_requests;
  longint flush_expect;
  longint flush_seen;
  trim_record_t trim_expect[$];  // trims applied, in response order, record not yet offered
  longint trim_ack_key[$];  // records accepted, waiting for their acknowledge
  longint trim_ack_due[$];
  longint trim_records;
  longint checkpoint_due[$];  // done pulses owed for accepted flush requests
  longint checkpoints_requested;
  longint checkpoints_done;
  longint flushes_completed;
  longint last_xlt_request_cycle;
  longint first_xlt_request_cycle;

  // Knobs set by the test
  int cpl_ready_pct;
  int cpl_grants;  // completion beats still let through, or -1 for cpl_ready_pct
  int xlt_ready_pct;
  int sched_ready_pct;
  int xlt_latency_min;
  int xlt_latency_max;
  int xlt_miss_pct;
  int sched_latency_max;
  int credit_latency_max;
  int journal_ready_pct;
  int journal_latency_max;
  int checkpoint_ready_pct;
  int checkpoint_latency_max;
  bit xlt_hold_all;
  bit xlt_hold_writes;
  longint xlt_hold_lpn;  // responses for this LPN are held, -1 for none
  bit alloc_hold;
  bit program_pages;
  int ring_epoch_pct;
  longint watch_key;
  longint watch_position;
  longint watch_result;

  function automatic longint page_key(int tag, int page);
    return longint'(tag) * 65536 + longint'(page);
  endfunction

  function automatic void fail(string message);
    errors++;
    $error("[%0d] %s", cycle, message);
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic bit is_update(int opcode);
    return opcode == OP_WRITE || opcode == OP_TRIM;
  endfunction

  // RESET OF THE MODELS
  function automatic void clear_models();
    for (int tag = 0; tag < TAGS; tag++) begin
      commands[tag].active = 1'b0;
      colliders[tag].delete();
    end
    colliders_open = 0;
    page_state.delete();
    page_result.delete();
    page_slot.delete();
    page_ppa.delete();
    page_epoch.delete();
    epoch_due.delete();
    foreach (epoch_open[epoch]) epoch_open[epoch] = 0;
    lpn_owner.delete();
    ctx_owner.delete();
    open_updates.delete();
    send_queue.delete();
    send_tag_queue.delete();
    xlt_pending.delete();
    read_pending.delete();
    credit_pending.delete();
    alloc_expect.delete();
    release_queue.delete();
    release_expect.delete();
    unc_expect.delete();
    send_write_tag.delete();
    accept_expect.delete();
    xlt_outstanding = 0;
    alloc_outstanding = 0;
    commands_sent = 0;
    commands_accepted = 0;
    commands_completed = 0;
    stat_commands = 0;
    stat_page_ops = 0;
    xlt_requests = 0;
    flush_expect = 0;
    flush_seen = 0;
    trim_expect.delete();
    trim_ack_key.delete();
    trim_ack_due.delete();
    checkpoint_due.delete();
    trim_records = 0;
    checkpoints_requested = 0;
    checkpoints_done = 0;
    flushes_completed = 0;
  endfunction

  // COMMAND GENERATION
  function automatic bit tag_in_flight(int tag);
    return commands[tag].active || colliders[tag].size() != 0;
  endfunction

  function automatic int expected_status(int opcode, int tag, longint lpn, int count);
    if (opcode > OP_FLUSH) return ST_BAD_OPCODE;
    if (opcode != OP_FLUSH && count == 0) return ST_ZERO_COUNT;
    if (opcode != OP_FLUSH && lpn + count > LOGICAL_PAGES) return ST_RANGE;
    if (tag_in_flight(tag)) return ST_TAG_BUSY;
    return -1;
  endfunction

  function automatic bit lpns_free(longint lpn, int count);
    for (int page = 0; page < count; page++) begin
      if (lpn_owner.exists(lpn + page)) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int free_tag();
    int start = $urandom_range(TAGS - 1, 0);
    for (int offset = 0; offset < TAGS; offset++) begin
      int tag = (start + offset) % TAGS;
      if (!tag_in_flight(tag)) return tag;
    end
    return -1;
  endfunction

  function automatic void enqueue(int opcode, int tag, longint lpn, int count, longint buffer,
                                  bit hint_cold);
    cmd_desc_t desc;
    int status;
    desc = '0;
    desc.opcode = 4'(opcode);
    desc.tag = cmd_tag_t'(tag);
    desc.lpn = 32'(lpn);
    desc.count = 16'(count);
    desc.buffer = 40'(buffer);
    desc.hint_cold = hint_cold;
    status = expected_status(opcode, tag, lpn, count);
    if (tag_in_flight(tag)) begin
      colliders[tag].push_back(status);
      colliders_open++;
    end else begin
      commands[tag].active = 1'b1;
      commands[tag].opcode = opcode;
      commands[tag].lpn = lpn;
      commands[tag].count = count;
      commands[tag].buffer = buffer;
      commands[tag].cold = hint_cold || count >= COLD_PAGES;
      commands[tag].status = status;
      commands[tag].unc = 1'b0;
      commands[tag].seq = update_seq;
      if (status < 0 && opcode != OP_FLUSH) begin
        for (int page = 0; page < count; page++) begin
          if (lpn_owner.exists(lpn + page)) fail("testbench reused an LPN in flight");
          lpn_owner[lpn+page] = page_key(tag, page);
          page_state[page_key(tag, page)] = 0;
        end
        if (is_update(opcode)) begin
          open_updates[update_seq] = 1'b1;
          commands[tag].seq = update_seq;
          update_seq++;
        end
      end
      if (status < 0 && opcode == OP_FLUSH) flush_expect++;
    end
    send_queue.push_back(desc);
    send_write_tag.push_back((status < 0 && opcode == OP_WRITE) ? longint'(tag) : -1);
    commands_sent++;
  endfunction

  // Picks a free LPN range near the start of the drive so that reads meet earlier writes.
  function automatic bit random_command(int max_count);
    int tag;
    int opcode;
    int count;
    longint lpn;
    int pick;
    tag = free_tag();
    if (tag < 0) return 1'b0;
    pick  = $urandom_range(99, 0);
    count = chance(80) ? $urandom_range(4, 1) : $urandom_range(max_count, 1);
    lpn   = longint'($urandom_range(4095, 0));
    if (pick < 3) begin
      enqueue($urandom_range(15, 4), tag, lpn, count, 0, 1'b0);
      return 1'b1;
    end else if (pick < 5) begin
      enqueue($urandom_range(2, 0), tag, lpn, 0, 0, 1'b0);
      return 1'b1;
    end else if (pick < 7) begin
      enqueue($urandom_range(2, 0), tag, LOGICAL_PAGES - longint'($urandom_range(3, 0)), count + 4,
              0, 1'b0);
      return 1'b1;
    end else if (pick < 12) begin
      enqueue(OP_FLUSH, tag, longint'($urandom), $urandom_range(3, 0), 0, 1'b0);
      return 1'b1;
    end
    opcode = (pick < 55) ? OP_READ : ((pick < 90) ? OP_WRITE : OP_TRIM);
    if (!lpns_free(lpn, count)) return 1'b0;
    if (opcode == OP_WRITE) begin
      enqueue(opcode, tag, lpn, count, longint'($urandom_range(chance(10) ? 1999 : 999, 0)), chance(
              20));
    end else begin
      enqueue(opcode, tag, lpn, count, longint'($urandom_range(32'h0FFF_FFFF, 0)), 1'b0);
    end
    return 1'b1;
  endfunction

  // COMMAND DRIVER
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      s_cmd_tvalid <= 1'b0;
    end else begin
      if (s_cmd_tvalid && s_cmd_tready) begin
        longint tag;
        void'(send_queue.pop_front());
        tag = send_write_tag.pop_front();
        if (tag >= 0) begin
          commands[tag].accept_cycle = cycle;
          accept_expect.push_back(tag);
        end
        commands_accepted++;
      end
      if (send_queue.size() != 0) begin
        s_cmd_tvalid <= 1'b1;
        s_cmd_tdata  <= send_queue[0];
      end else begin
        s_cmd_tvalid <= 1'b0;
      end
    end
  end

  // MM_XLT MODEL
  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_xlt_req_ready <= 1'b0;
      xlt_cmd_rsp_valid <= 1'b0;
    end else begin
      if (cmd_xlt_req_valid && cmd_xlt_req_ready) accept_xlt_request(cmd_xlt_req);
      respond_xlt();
      cmd_xlt_req_ready <= chance(xlt_ready_pct);
    end
  end

  function automatic void accept_xlt_request(xlt_req_t req);
    longint key;
    int tag;
    int page;
    int latency;
    xlt_requests++;
    if (first_xlt_request_cycle < 0) first_xlt_request_cycle = cycle;
    last_xlt_request_cycle = cycle;
    if (!lpn_owner.exists(longint'(req.lpn))) begin
      fail($sformatf("xlt request for LPN %0d that no command owns", req.lpn));
      return;
    end
    key  = lpn_owner[longint'(req.lpn)];
    tag  = int'(key / 65536);
    page = int'(key % 65536);
    if (key == watch_key) watch_result = watch_position;
    watch_position++;
    if (page_state[key] != 0) fail($sformatf("page %0d of tag %0d requested twice", page, tag));
    page_state[key] = PAGE_XLT;
    if (req.src != REQ_CMD) fail("xlt request source is not REQ_CMD");
    case (commands[tag].opcode)
      OP_READ: if (req.op != XOP_LOOKUP) fail("read page sent without XOP_LOOKUP");
      OP_TRIM: if (req.op != XOP_TRIM) fail("trim page sent without XOP_TRIM");
      default: begin
        longint slot = (commands[tag].buffer + page) % WB_SLOTS;
        if (req.op != XOP_WRITE) fail("write page sent without XOP_WRITE");
        if (req.value != '{wb: 1'b1, value: MM_PPA_W'(slot)}) begin
          fail($sformatf(
               "write page %0d of tag %0d names slot %0d, expected %0d",
               page,
               tag,
               req.value.value,
               slot
               ));
        end
      end
    endcase
    if (ctx_owner.exists(int'(req.ctx))) fail($sformatf("ctx %0d reused in flight", req.ctx));
    ctx_owner[int'(req.ctx)] = key;
    xlt_outstanding++;
    if (xlt_outstanding > xlt_outstanding_max) xlt_outstanding_max = xlt_outstanding;
    if (xlt_outstanding > MM_XLT_CREDITS_CMD) fail("more xlt requests outstanding than credits");
    latency = chance(xlt_miss_pct) ? $urandom_range(400, 100) :
        $urandom_range(xlt_latency_max, xlt_latency_min);
    xlt_pending.push_back('{due: cycle + latency, key: key, req: req});
  endfunction

  function automatic void respond_xlt();
    int chosen = -1;
    xlt_rsp_t rsp;
    xlt_pending_t item;
    longint lpn;
    entry_t old_entry;
    int tag;
    int page;
    xlt_cmd_rsp_valid <= 1'b0;
    if (xlt_hold_all) return;
    foreach (xlt_pending[index]) begin
      if (xlt_pending[index].due <= cycle &&
          !(xlt_hold_writes && xlt_pending[index].req.op != XOP_LOOKUP) &&
          longint'(xlt_pending[index].req.lpn) != xlt_hold_lpn) begin
        chosen = index;
        break;
      end
    end
    if (chosen < 0) return;
    item = xlt_pending[chosen];
    xlt_pending.delete(chosen);
    xlt_outstanding--;
    lpn = longint'(item.req.lpn);
    tag = int'(item.key / 65536);
    page = int'(item.key % 65536);
    old_entry = map_table.exists(lpn) ? map_table[lpn] : MM_ENTRY_UNMAPPED;
    rsp = '0;
    rsp.op = item.req.op;
    rsp.src = item.req.src;
    rsp.ctx = item.req.ctx;
    rsp.lpn = item.req.lpn;
    rsp.entry = old_entry;
    rsp.epoch = epoch_t'($urandom_range(3, 0));
    if (item.req.op == XOP_LOOKUP) begin
      epoch_open[rsp.epoch]++;
      epoch_counted++;
      if (mm_entry_is_ppa(old_entry)) begin
        page_epoch[item.key] = rsp.epoch;
      end else begin
        epoch_due.push_back('{epoch: rsp.epoch, due: cycle + EPOCH_DELAY});
      end
    end
    case (item.req.op)
      XOP_LOOKUP: begin
        if (old_entry == MM_ENTRY_UNMAPPED) begin
          page_state[item.key]  = PAGE_DESC;
          page_result[item.key] = RESULT_ZERO;
        end else if (old_entry.wb) begin
          page_state[item.key]  = PAGE_DESC;
          page_result[item.key] = RESULT_WB;
          page_slot[item.key]   = longint'(old_entry.value);
        end else if (old_entry == MM_ENTRY_UNC) begin
          page_state[item.key] = PAGE_DONE;
          commands[tag].unc = 1'b1;
          unc_expect.push_back(lpn);
        end else begin
          page_state[item.key] = PAGE_FLASH;
          page_ppa[item.key]   = longint'(old_entry.value);
        end
      end
      XOP_WRITE: begin
        version_counter++;
        rsp.version = version_t'(version_counter);
        map_table[lpn] = item.req.value;
        page_state[item.key] = PAGE_DONE;
        alloc_expect.push_back('{lpn: item.req.lpn, version: version_t'(version_counter),
                               slot: item.req.value.value,
                               stream: commands[tag].cold ? STREAM_COLD : STREAM_HOT,
                               ring_epoch: commands[tag].ring_epoch});
      end
      default: begin
        version_counter++;
        rsp.version = version_t'(version_counter);
        map_table[lpn] = MM_ENTRY_UNMAPPED;
        page_state[item.key] = PAGE_JOURNAL;
        trim_expect.push_back('{key: item.key,
                                trim: '{lpn: item.req.lpn, version: version_t'(version_counter)}});
      end
    endcase
    if (page_state[item.key] != PAGE_FLASH) ctx_owner.delete(int'(item.req.ctx));
    xlt_cmd_rsp_valid <= 1'b1;
    xlt_cmd_rsp <= rsp;
  endfunction

  // MM_CKPT MODEL
  // Trim records are checked against the trims the map model applied, in order, and acknowledged
  // in order after a random delay. A flush request is answered with one done pulse, in order.
  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_ckpt_event_ready <= 1'b0;
      ckpt_cmd_event_ack <= 1'b0;
      cmd_ckpt_flush_ready <= 1'b0;
      ckpt_cmd_flush_done <= 1'b0;
    end else begin
      ckpt_cmd_event_ack <= 1'b0;
      ckpt_cmd_flush_done <= 1'b0;
      if (cmd_ckpt_event_valid && cmd_ckpt_event_ready) accept_trim_record(cmd_ckpt_event);
      if (trim_ack_due.size() != 0 && trim_ack_due[0] <= cycle) begin
        longint key;
        key = trim_ack_key.pop_front();
        void'(trim_ack_due.pop_front());
        if (page_state.exists(key) && page_state[key] == PAGE_JOURNAL) page_state[key] = PAGE_DONE;
        else fail($sformatf("acknowledged trim record of page %0d that does not wait", key));
        ckpt_cmd_event_ack <= 1'b1;
      end
      if (cmd_ckpt_flush_valid && cmd_ckpt_flush_ready) begin
        longint due;
        due = cycle + longint'($urandom_range(checkpoint_latency_max, 1));
        if (checkpoint_due.size() != 0 && checkpoint_due[$] >= due) due = checkpoint_due[$] + 1;
        checkpoint_due.push_back(due);
        checkpoints_requested++;
      end
      if (checkpoint_due.size() != 0 && checkpoint_due[0] <= cycle) begin
        void'(checkpoint_due.pop_front());
        checkpoints_done++;
        ckpt_cmd_flush_done <= 1'b1;
      end
      cmd_ckpt_event_ready <= chance(journal_ready_pct);
      cmd_ckpt_flush_ready <= chance(checkpoint_ready_pct);
    end
  end

  function automatic void accept_trim_record(journal_event_t event_in);
    journal_trim_t trim;
    longint due;
    trim = journal_trim_t'(event_in.payload[$bits(journal_trim_t)-1:0]);
    trim_records++;
    if (event_in.kind != JR_TRIM) fail($sformatf("journal event of kind %0d", event_in.kind));
    if (event_in.payload[MM_JOURNAL_PAYLOAD_W-1:$bits(journal_trim_t)] != '0) begin
      fail("trim record payload not zero-extended");
    end
    if (trim_expect.size() == 0) begin
      fail("trim record with no trim applied");
      return;
    end
    if (trim != trim_expect[0].trim) begin
      fail($sformatf("trim record LPN %0d version %0d, expected LPN %0d version %0d", trim.lpn,
                     trim.version, trim_expect[0].trim.lpn, trim_expect[0].trim.version));
    end
    due = cycle + longint'($urandom_range(journal_latency_max, 1));
    if (trim_ack_due.size() != 0 && trim_ack_due[$] >= due) due = trim_ack_due[$] + 1;
    trim_ack_key.push_back(trim_expect[0].key);
    trim_ack_due.push_back(due);
    void'(trim_expect.pop_front());
  endfunction

  // EPOCH MONITOR
  always @(posedge clk) begin
    if (rst_n) begin
      for (int lane = 0; lane < 2; lane++) begin
        if (cmd_blk_epoch_dec[lane].valid) begin
          automatic int found = -1;
          automatic epoch_t epoch = cmd_blk_epoch_dec[lane].epoch;
          foreach (epoch_due[index]) begin
            if (epoch_due[index].epoch == epoch) begin
              found = index;
              break;
            end
          end
          if (found < 0) begin
            fail($sformatf("epoch %0d left with no finished read in it", epoch));
          end else begin
            epoch_due.delete(found);
          end
          epoch_open[epoch]--;
          epoch_taken++;
          if (epoch_open[epoch] < 0) fail($sformatf("epoch %0d taken out below zero", epoch));
        end
      end
      foreach (epoch_due[index]) begin
        if (epoch_due[index].due < cycle) begin
          fail($sformatf(
               "epoch %0d not left %0d cycles after its read finished",
               epoch_due[index].epoch,
               EPOCH_DELAY
               ));
          epoch_due.delete(index);
          break;
        end
      end
    end
  end

  // MM_SCHED MODEL
  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_sched_read_ready <= 1'b0;
      sched_cmd_read_done_valid <= 1'b0;
    end else begin
      sched_cmd_read_done_valid <= 1'b0;
      if (cmd_sched_read_valid && cmd_sched_read_ready) accept_read(cmd_sched_read);
      foreach (read_pending[index]) begin
        if (read_pending[index].due <= cycle) begin
          finish_read(read_pending[index].read);
          read_pending.delete(index);
          break;
        end
      end
      cmd_sched_read_ready <= chance(sched_ready_pct);
    end
  end

  function automatic void accept_read(flash_read_t read);
    longint key;
    int tag;
    int page;
    if (!ctx_owner.exists(int'(read.ctx))) begin
      fail($sformatf("flash read with unknown ctx %0d", read.ctx));
      return;
    end
    key  = ctx_owner[int'(read.ctx)];
    tag  = int'(key / 65536);
    page = int'(key % 65536);
    if (page_state[key] != PAGE_FLASH) fail("flash read for a page that needs none");
    if (longint'(read.ppa) != page_ppa[key]) fail("flash read names the wrong PPA");
    if (longint'(read.dest) != ((commands[tag].buffer + page) & 64'h0FFF_FFFF)) begin
      fail($sformatf(
           "flash read dest %0h, expected frame %0h + page %0d",
           read.dest,
           commands[tag].buffer,
           page
           ));
    end
    if (read.whole_page) fail("host flash read asks for the whole page");
    if (read.epoch != page_epoch[key]) fail("flash read carries another epoch than its lookup");
    read_pending.push_back('{due: cycle + $urandom_range(sched_latency_max, 1), read: read});
  endfunction

  function automatic void finish_read(flash_read_t read);
    longint key = ctx_owner[int'(read.ctx)];
    int tag = int'(key / 65536);
    flash_read_done_t done;
    done = '0;
    done.ctx = read.ctx;
    done.token = token_t'({$urandom, $urandom, $urandom});
    done.status = FS_OK;
    if (read.ppa % 5 == 3) begin
      done.status = FS_UNCORRECTABLE;
      commands[tag].unc = 1'b1;
      unc_expect.push_back(commands[tag].lpn + key % 65536);
    end
    page_state[key] = PAGE_DONE;
    epoch_due.push_back('{epoch: page_epoch[key], due: cycle + EPOCH_DELAY});
    ctx_owner.delete(int'(read.ctx));
    sched_cmd_read_done_valid <= 1'b1;
    sched_cmd_read_done <= done;
  endfunction

  // RING EPOCHS (mm_alloc)
  // The epoch moves on at random, and each running write must be reported once, in port order,
  // with its page count and an epoch offered no earlier than its acceptance at the port.
  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_cmd_ring_epoch <= '0;
      foreach (ring_epoch_driven[epoch]) ring_epoch_driven[epoch] = -1;
    end else begin
      ring_epoch_driven[alloc_cmd_ring_epoch] = cycle;
      if (chance(ring_epoch_pct)) alloc_cmd_ring_epoch <= alloc_cmd_ring_epoch + ring_epoch_t'(1);
      if (cmd_alloc_accept_valid) begin
        longint tag;
        if (accept_expect.size() == 0) begin
          fail("ring epoch reported for no accepted write");
        end else begin
          tag = accept_expect.pop_front();
          if (int'(cmd_alloc_accept.pages) != commands[tag].count) begin
            fail($sformatf("write tag %0d reported with %0d pages, expected %0d", tag,
                           cmd_alloc_accept.pages, commands[tag].count));
          end
          if (ring_epoch_driven[cmd_alloc_accept.epoch] < commands[tag].accept_cycle) begin
            fail($sformatf("write tag %0d took ring epoch %0d, not offered since cycle %0d", tag,
                           cmd_alloc_accept.epoch, commands[tag].accept_cycle));
          end
          commands[tag].ring_epoch = cmd_alloc_accept.epoch;
        end
      end
    end
  end

  // MM_ALLOC MODEL
  // Every handed page is later programmed, which swaps its entry to a PPA when it still holds the
  // slot, and then its slot is released.
  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_cmd_credit <= 1'b0;
    end else begin
      alloc_cmd_credit <= 1'b0;
      if (cmd_alloc_page_valid) begin
        host_page_t expected;
        alloc_outstanding++;
        if (alloc_outstanding > alloc_outstanding_max) alloc_outstanding_max = alloc_outstanding;
        if (alloc_outstanding > MM_ALLOC_CREDITS) fail("more pages at mm_alloc than credits");
        if (alloc_expect.size() == 0) begin
          fail("page handed to mm_alloc without a write result");
        end else begin
          expected = alloc_expect.pop_front();
          if (cmd_alloc_page != expected) begin
            fail($sformatf("alloc page %p, expected %p", cmd_alloc_page, expected));
          end
        end
        credit_pending.push_back('{due: cycle + $urandom_range(credit_latency_max, 1),
                                 page: cmd_alloc_page});
      end
      if (!alloc_hold && credit_pending.size() != 0 && credit_pending[0].due <= cycle) begin
        credit_pending_t item;
        longint lpn;
        item = credit_pending.pop_front();
        alloc_cmd_credit <= 1'b1;
        alloc_outstanding--;
        if (program_pages) begin
          lpn = longint'(item.page.lpn);
          if (map_table.exists(lpn) && map_table[lpn] == '{wb: 1'b1, value: item.page.slot}) begin
            map_table[lpn] = '{wb: 1'b0, value: ppa_t'($urandom_range(32'h3FFF_FFFF, 0))};
          end
          release_queue.push_back(longint'(item.page.slot));
        end
      end
    end
  end

  // WRITE-BUFFER RELEASES FROM MM_XLT
  always @(posedge clk) begin
    if (!rst_n) begin
      xlt_cmd_release_valid <= 1'b0;
    end else begin
      if (xlt_cmd_release_valid && xlt_cmd_release_ready) begin
        release_expect.push_back(longint'(xlt_cmd_release_slot));
        void'(release_queue.pop_front());
      end
      if (release_queue.size() != 0) begin
        xlt_cmd_release_valid <= 1'b1;
        xlt_cmd_release_slot  <= wb_slot_t'(release_queue[0]);
      end else begin
        xlt_cmd_release_valid <= 1'b0;
      end
    end
  end

  // COMPLETION PORT CHECKER
  always @(posedge clk) begin
    if (!rst_n) begin
      m_cpl_tready <= 1'b0;
    end else begin
      bit wb_expected;
      cpl_desc_t cpl;
      wb_expected = 1'b0;
      cpl = cpl_desc_t'(m_cpl_tdata);
      if (m_cpl_tvalid && m_cpl_tready) begin
        check_completion(cpl);
        wb_expected = cpl.kind == CPL_READ_WB || (cpl.kind == CPL_CMD_DONE && cpl.action == ACT_WB);
        if (cpl_grants > 0) cpl_grants--;
      end
      if (cmd_xlt_wbdone_valid != wb_expected) begin
        fail("wbdone pulse does not match the accepted descriptor");
      end else if (wb_expected && cmd_xlt_wbdone_slot != cpl.wb_slot) begin
        fail("wbdone names the wrong slot");
      end
      m_cpl_tready <= (cpl_grants < 0) ? chance(cpl_ready_pct) : (cpl_grants > 0);
    end
  end

  function automatic void check_completion(cpl_desc_t cpl);
    int tag = int'(cpl.tag);
    int collider = -1;
    case (cpl.kind)
      CPL_WB_RELEASE: begin
        if (release_expect.size() == 0) begin
          fail("WB_RELEASE without a release");
        end else if (longint'(cpl.wb_slot) != release_expect.pop_front()) begin
          fail("WB_RELEASE out of order or with the wrong slot");
        end
      end
      CPL_READ_ZERO, CPL_READ_WB: check_page_descriptor(cpl);
      CPL_CMD_DONE: begin
        commands_completed++;
        foreach (colliders[tag][index]) begin
          if (colliders[tag][index] == int'(cpl.status)) begin
            collider = index;
            break;
          end
        end
        if (collider >= 0) begin
          colliders[tag].delete(collider);
          colliders_open--;
          if (cpl.action != ACT_NONE) fail("refused command completed with an action");
        end else if (!commands[tag].active) begin
          fail($sformatf("CMD_DONE for tag %0d that is not in flight", tag));
        end else if (commands[tag].status >= 0) begin
          if (int'(cpl.status) != commands[tag].status) begin
            fail($sformatf(
                 "tag %0d completed with status %0d, expected %0d",
                 tag,
                 cpl.status,
                 commands[tag].status
                 ));
          end
          commands[tag].active = 1'b0;
        end else if (commands[tag].opcode == OP_FLUSH) begin
          foreach (open_updates[seq]) begin
            if (seq < commands[tag].seq) begin
              fail($sformatf("flush tag %0d completed before update %0d", tag, seq));
              break;
            end
          end
          if (cpl.status != ST_OK) fail("flush completed with an error");
          flushes_completed++;
          if (flushes_completed > checkpoints_done) begin
            fail($sformatf("flush tag %0d completed before the done pulse of its checkpoint", tag));
          end
          commands[tag].active = 1'b0;
        end else begin
          check_command_done(cpl);
        end
      end
      default: fail($sformatf("unknown completion kind %0d: %p", cpl.kind, cpl));
    endcase
  endfunction

  function automatic void check_page_descriptor(cpl_desc_t cpl);
    int tag = int'(cpl.tag);
    longint key = page_key(tag, int'(cpl.page));
    if (!commands[tag].active || commands[tag].opcode != OP_READ || commands[tag].status >= 0) begin
      fail($sformatf("page descriptor for tag %0d that has no read in flight", tag));
      return;
    end
    if (commands[tag].count == 1) fail("one-page read used a separate page descriptor");
    if (!page_state.exists(key) || page_state[key] != PAGE_DESC) begin
      fail($sformatf("page descriptor for page %0d of tag %0d that is not due", cpl.page, tag));
      return;
    end
    if (cpl.kind == CPL_READ_ZERO && page_result[key] != RESULT_ZERO) fail("unexpected READ_ZERO");
    if (cpl.kind == CPL_READ_WB) begin
      if (page_result[key] != RESULT_WB) fail("unexpected READ_WB");
      else if (longint'(cpl.wb_slot) != page_slot[key]) fail("READ_WB names the wrong slot");
    end
    page_state[key] = PAGE_DONE;
  endfunction

  function automatic void check_command_done(cpl_desc_t cpl);
    int tag = int'(cpl.tag);
    int due = -1;
    int expected_status = commands[tag].unc ? ST_UNCORRECTABLE : ST_OK;
    for (int page = 0; page < commands[tag].count; page++) begin
      longint key = page_key(tag, page);
      if (page_state[key] == PAGE_DESC) begin
        if (due >= 0) fail($sformatf("tag %0d completed with two page descriptors due", tag));
        due = page;
      end else if (page_state[key] != PAGE_DONE) begin
        fail($sformatf("tag %0d completed before page %0d finished", tag, page));
      end
    end
    if (due < 0) begin
      if (cpl.action != ACT_NONE) fail($sformatf("tag %0d CMD_DONE carries a stray action", tag));
    end else begin
      longint key = page_key(tag, due);
      if (cpl.action == ACT_NONE) begin
        fail($sformatf("tag %0d CMD_DONE lost the action of page %0d", tag, due));
      end else if (int'(cpl.page) != due) begin
        fail($sformatf("tag %0d CMD_DONE carries page %0d, expected %0d", tag, cpl.page, due));
      end else if (cpl.action == ACT_ZERO && page_result[key] != RESULT_ZERO) begin
        fail("CMD_DONE carries ZERO for a page that is not unmapped");
      end else if (cpl.action == ACT_WB &&
                   (page_result[key] != RESULT_WB || longint'(cpl.wb_slot) != page_slot[key])) begin
        fail("CMD_DONE carries a wrong write-buffer action");
      end
    end
    if (int'(cpl.status) != expected_status) begin
      fail($sformatf("tag %0d status %0d, expected %0d", tag, cpl.status, expected_status));
    end
    for (int page = 0; page < commands[tag].count; page++) begin
      lpn_owner.delete(commands[tag].lpn + page);
      page_state.delete(page_key(tag, page));
    end
    if (is_update(commands[tag].opcode)) open_updates.delete(commands[tag].seq);
    commands[tag].active = 1'b0;
  endfunction

  // EVENT COUNTERS
  always @(posedge clk) begin
    if (rst_n) begin
      if (cmd_csr_stat.command) stat_commands++;
      if (cmd_csr_stat.page_op) stat_page_ops++;
      if (cmd_alloc_flush) flush_seen++;
      if (cmd_csr_irq.read_unc) begin
        int found;
        found = -1;
        foreach (unc_expect[index]) begin
          if (unc_expect[index] == longint'(cmd_csr_irq.read_unc_lpn)) begin
            found = index;
            break;
          end
        end
        if (found < 0) fail($sformatf("read_unc irq for LPN %0d", cmd_csr_irq.read_unc_lpn));
        else unc_expect.delete(found);
      end
      if (!csr_all_ready && s_cmd_tready) fail("command port ready before csr_all_ready");
    end else if (s_cmd_tready) begin
      fail("command port ready in reset");
    end
  end

  // TEST CONTROL
  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  function automatic int in_flight();
    int active = colliders_open;
    for (int tag = 0; tag < TAGS; tag++) begin
      if (commands[tag].active) active++;
    end
    return active;
  endfunction

  task automatic drain(string phase);
    longint start = cycle;
    while (in_flight() != 0 || send_queue.size() != 0 || release_queue.size() != 0 ||
           release_expect.size() != 0 || credit_pending.size() != 0) begin
      @(negedge clk);
      if (cycle - start > 200000) begin
        fail($sformatf("%s did not drain, %0d commands in flight", phase, in_flight()));
        return;
      end
    end
    wait_cycles(20);
    if (stat_commands != commands_accepted) begin
      fail($sformatf(
           "%s: %0d command stats for %0d commands", phase, stat_commands, commands_accepted));
    end
    if (stat_page_ops != xlt_requests) begin
      fail($sformatf("%s: %0d page_op stats for %0d requests", phase, stat_page_ops, xlt_requests));
    end
    if (flush_seen != flush_expect) begin
      fail($sformatf("%s: %0d flush pulses for %0d flushes", phase, flush_seen, flush_expect));
    end
    if (checkpoints_requested != flush_expect || flushes_completed != flush_expect) begin
      fail($sformatf("%s: %0d checkpoint requests and %0d flush completions for %0d flushes", phase,
                     checkpoints_requested, flushes_completed, flush_expect));
    end
    if (trim_expect.size() != 0 || trim_ack_key.size() != 0) begin
      fail($sformatf("%s: %0d trim records not offered, %0d not acknowledged", phase,
                     trim_expect.size(), trim_ack_key.size()));
    end
    if (unc_expect.size() != 0)
      fail($sformatf("%s: %0d read_unc irqs missing", phase, unc_expect.size()));
    if (alloc_expect.size() != 0) fail($sformatf("%s: pages never handed to mm_alloc", phase));
    foreach (epoch_open[epoch]) begin
      if (epoch_open[epoch] != 0) begin
        fail($sformatf("%s: %0d reads still counted in epoch %0d", phase, epoch_open[epoch], epoch
             ));
      end
    end
    if (accept_expect.size() != 0) begin
      fail($sformatf("%s: %0d writes without a ring epoch", phase, accept_expect.size()));
    end
    $display("[%0d] %s drained: %0d commands, %0d pages, max %0d at xlt, max %0d at alloc", cycle,
             phase, commands_accepted, xlt_requests, xlt_outstanding_max, alloc_outstanding_max);
    $display("[%0d] %s: %0d lookups counted, %0d taken out", cycle, phase, epoch_counted,
             epoch_taken);
    $display("[%0d] %s: %0d trim records, %0d checkpoints for flushes", cycle, phase, trim_records,
             checkpoints_done);
  endtask

  task automatic apply_reset(int hold_cycles);
    @(negedge clk);
    rst_n = 1'b0;
    clear_models();
    wait_cycles(hold_cycles);
    rst_n = 1'b1;
  endtask

  task automatic default_knobs();
    cpl_ready_pct = 100;
    cpl_grants = -1;
    xlt_ready_pct = 100;
    sched_ready_pct = 100;
    xlt_latency_min = 2;
    xlt_latency_max = 20;
    xlt_miss_pct = 0;
    sched_latency_max = 30;
    credit_latency_max = 20;
    xlt_hold_all = 1'b0;
    xlt_hold_writes = 1'b0;
    xlt_hold_lpn = -1;
    alloc_hold = 1'b0;
    program_pages = 1'b1;
    ring_epoch_pct = 10;
    journal_ready_pct = 100;
    journal_latency_max = 40;
    checkpoint_ready_pct = 100;
    checkpoint_latency_max = 200;
  endtask

  task automatic random_knobs();
    cpl_ready_pct = $urandom_range(100, 40);
    xlt_ready_pct = $urandom_range(100, 40);
    sched_ready_pct = $urandom_range(100, 30);
    xlt_latency_min = 2;
    xlt_latency_max = $urandom_range(60, 5);
    xlt_miss_pct = $urandom_range(15, 0);
    sched_latency_max = $urandom_range(200, 5);
    credit_latency_max = $urandom_range(100, 2);
    ring_epoch_pct = $urandom_range(60, 0);
    journal_ready_pct = $urandom_range(100, 20);
    journal_latency_max = $urandom_range(400, 5);
    checkpoint_ready_pct = $urandom_range(100, 20);
    checkpoint_latency_max = $urandom_range(2000, 5);
  endtask

  // Seeds the map with PPAs, uncorrectable marks and write-buffer slots.
  task automatic seed_map();
    map_table.delete();
    for (longint lpn = 0; lpn < 4096; lpn++) begin
      int pick = $urandom_range(99, 0);
      if (pick < 40)
        map_table[lpn] = '{wb: 1'b0, value: ppa_t'($urandom_range(32'h3FFF_FFFF, 0))};
      else if (pick < 45) map_table[lpn] = MM_ENTRY_UNC;
      else if (pick < 60)
        map_table[lpn] = '{wb: 1'b1, value: ppa_t'($urandom_range(WB_SLOTS - 1, 0))};
    end
  endtask

  task automatic run_random(longint cycles, int max_count);
    longint stop = cycle + cycles;
    while (cycle < stop) begin
      @(negedge clk);
      if (send_queue.size() < 2 && chance(70)) void'(random_command(max_count));
      if (chance(1)) random_knobs();
    end
  endtask

  // DIRECTED CASES
  task automatic test_ranges();
    int tag = 0;
    $display("[%0d] ranges and check order", cycle);
    enqueue(OP_READ, tag++, LOGICAL_PAGES - 1, 1, 5, 1'b0);
    enqueue(OP_READ, tag++, LOGICAL_PAGES, 1, 5, 1'b0);
    drain("last page");
    enqueue(OP_WRITE, tag++, LOGICAL_PAGES - 10, 10, 5, 1'b0);
    enqueue(OP_TRIM, tag++, LOGICAL_PAGES - 10, 11, 5, 1'b0);
    enqueue(OP_READ, tag++, 64'hFFFF_FFFF, 16'hFFFF, 5, 1'b0);
    enqueue(OP_READ, tag++, 64'h8000_0000, 1, 5, 1'b0);
    enqueue(9, tag++, 64'hFFFF_FFFF, 0, 5, 1'b0);
    enqueue(OP_WRITE, tag++, 64'hFFFF_FFFF, 0, 5, 1'b0);
    enqueue(OP_FLUSH, tag++, 64'hFFFF_FFFF, 0, 5, 1'b0);
    enqueue(15, tag++, 0, 1, 5, 1'b0);
    drain("ranges");
  endtask

  task automatic test_single_pages();
    $display("[%0d] one-page reads of every entry kind", cycle);
    map_table[100] = MM_ENTRY_UNMAPPED;
    map_table[101] = '{wb: 1'b1, value: 31'd77};
    map_table[102] = MM_ENTRY_UNC;
    map_table[103] = '{wb: 1'b0, value: 31'd1000};
    map_table[104] = '{wb: 1'b0, value: 31'd1003};
    for (int lpn = 100; lpn < 105; lpn++) enqueue(OP_READ, lpn, lpn, 1, 32'h100 + lpn, 1'b0);
    drain("single pages");
    enqueue(OP_READ, 7, 100, 5, 32'h200, 1'b0);
    drain("mixed read");
  endtask

  task automatic test_write_read();
    $display("[%0d] write, read back, trim, read back", cycle);
    enqueue(OP_WRITE, 1, 2000, 6, 997, 1'b0);
    enqueue(OP_WRITE, 2, 2010, 9, 1500, 1'b1);
    drain("writes");
    enqueue(OP_READ, 3, 2000, 6, 32'h4000, 1'b0);
    enqueue(OP_READ, 4, 2010, 9, 32'h5000, 1'b0);
    drain("read back");
    enqueue(OP_TRIM, 5, 2000, 3, 0, 1'b0);
    drain("trim");
    enqueue(OP_READ, 6, 2000, 6, 32'h4000, 1'b0);
    drain("read after trim");
  endtask

  task automatic test_tag_busy();
    $display("[%0d] tag busy", cycle);
    xlt_hold_all = 1'b1;
    enqueue(OP_READ, 5, 300, 2, 32'h10, 1'b0);
    enqueue(OP_WRITE, 5, 400, 1, 3, 1'b0);
    enqueue(OP_FLUSH, 5, 0, 0, 0, 1'b0);
    enqueue(OP_READ, 6, 500, 1, 32'h20, 1'b0);
    enqueue(OP_READ, 6, 501, 1, 32'h20, 1'b0);
    wait_cycles(200);
    if (!commands[5].active || !commands[6].active) fail("command finished while xlt held");
    xlt_hold_all = 1'b0;
    drain("tag busy");
  endtask

  // TAGS OF COMMANDS THAT COMPLETE AT ONCE
  task automatic wait_completion_offered(string phase);
    longint start = cycle;
    while (!m_cpl_tvalid) begin
      @(negedge clk);
      if (cycle - start > 1000) begin
        fail($sformatf("%s: no completion offered", phase));
        return;
      end
    end
  endtask

  task automatic send_same_tag(int tag, longint lpn);
    enqueue(OP_READ, tag, lpn, 1, 32'h70, 1'b0);
    enqueue(OP_WRITE, tag, lpn + 1, 2, 50, 1'b0);
    enqueue(OP_TRIM, tag, lpn + 3, 1, 0, 1'b0);
    enqueue(OP_FLUSH, tag, 0, 0, 0, 1'b0);
  endtask

  // Checks 0 to 2 fail on their own, and check 3 is a legal read that fails only on its tag.
  task automatic refuse(int check, int tag);
    case (check)
      0: enqueue(9, tag, 10, 1, 0, 1'b0);
      1: enqueue(OP_WRITE, tag, 10, 0, 5, 1'b0);
      2: enqueue(OP_TRIM, tag, LOGICAL_PAGES - 1, 2, 0, 1'b0);
      default: enqueue(OP_READ, tag, 20, 1, 32'h80, 1'b0);
    endcase
  endtask

  task automatic test_tag_held();
    int tag = 600;
    $display("[%0d] tags of refused commands at the held completion port", cycle);

    // Refused command and its tag
    for (int check = 0; check < 3; check++) begin
      cpl_grants = 0;
      refuse(check, tag);
      send_same_tag(tag, 6000);
      wait_cycles(200);
      cpl_grants = -1;
      drain($sformatf("tag held by refused check %0d", check));
      tag++;
    end

    // The completion of a refused command is accepted in the cycle a read of its tag is accepted,
    // or up to five cycles later, while the read passes the intake stages to its tag check.
    for (int offset = 0; offset < 6; offset++) begin
      cpl_grants = 0;
      refuse(0, tag);
      wait_completion_offered("refused command");
      enqueue(OP_READ, tag, 6100, 1, 32'h90, 1'b0);
      wait_cycles(offset);
      cpl_grants = 1;
      wait_cycles(20);
      cpl_grants = -1;
      drain($sformatf("refused command done %0d cycles after the next acceptance", offset));
      tag++;
    end

    // Command refused for a tag in flight, after the command it met has completed
    for (int check = 0; check < 4; check++) begin
      cpl_grants = 0;
      enqueue(OP_READ, tag, 6200, 1, 32'hA0, 1'b0);
      wait_completion_offered("holder");
      refuse(check, tag);
      wait_cycles(20);
      cpl_grants = 1;
      wait_cycles(10);
      if (commands[tag].active) fail("the holder was not the first completion let through");
      send_same_tag(tag, 6300);
      wait_cycles(200);
      cpl_grants = -1;
      drain($sformatf("tag held by collider of check %0d", check));
      tag++;
    end

    // Command refused for a tag in flight, completed while the command it met still runs
    for (int check = 0; check < 4; check++) begin
      xlt_hold_all = 1'b1;
      enqueue(OP_READ, tag, 6400, 2, 32'hB0, 1'b0);
      refuse(check, tag);
      wait_cycles(50);
      if (colliders[tag].size() != 0) fail("collider still in flight while its holder runs");
      send_same_tag(tag, 6500);
      wait_cycles(100);
      xlt_hold_all = 1'b0;
      drain($sformatf("holder after collider of check %0d", check));
      tag++;
    end
  endtask

  task automatic test_flush_order();
    $display("[%0d] flush against earlier and later commands", cycle);
    xlt_hold_writes = 1'b1;
    enqueue(OP_WRITE, 10, 600, 4, 10, 1'b0);
    enqueue(OP_TRIM, 11, 610, 2, 0, 1'b0);
    enqueue(OP_FLUSH, 12, 0, 0, 0, 1'b0);
    enqueue(OP_READ, 13, 620, 3, 32'h30, 1'b0);
    enqueue(OP_FLUSH, 14, 0, 0, 0, 1'b0);
    wait_cycles(300);
    if (commands[13].active) fail("read held back by an earlier flush");
    if (!commands[12].active || !commands[14].active) fail("flush completed before its writes");
    enqueue(OP_WRITE, 15, 630, 2, 20, 1'b0);
    enqueue(OP_FLUSH, 16, 0, 0, 0, 1'b0);
    wait_cycles(50);
    xlt_hold_writes = 1'b0;
    drain("flush order");
    enqueue(OP_FLUSH, 17, 0, 0, 0, 1'b0);
    enqueue(OP_FLUSH, 18, 0, 0, 0, 1'b0);
    drain("idle flushes");
    xlt_hold_lpn = 651;
    enqueue(OP_WRITE, 19, 640, 3, 30, 1'b0);
    enqueue(OP_FLUSH, 20, 0, 0, 0, 1'b0);
    enqueue(OP_WRITE, 21, 650, 3, 40, 1'b0);
    enqueue(OP_TRIM, 22, 660, 3, 0, 1'b0);
    enqueue(OP_FLUSH, 23, 0, 0, 0, 1'b0);
    wait_cycles(300);
    if (commands[20].active) fail("flush held back by a later write");
    if (commands[22].active) fail("trim held back by an earlier write");
    if (!commands[21].active || !commands[23].active) fail("held write or its flush completed");
    xlt_hold_lpn = -1;
    drain("flush against later writes");
  endtask

  // More flushes wait than there are flush epochs, so the command port stalls until the oldest
  // writes finish.
  task automatic test_many_flushes();
    $display("[%0d] flushes beyond the epoch count", cycle);
    xlt_hold_writes = 1'b1;
    for (int index = 0; index < 40; index++) begin
      enqueue(OP_WRITE, 400 + index * 2, 5000 + index, 1, index, 1'b0);
      enqueue(OP_FLUSH, 401 + index * 2, 0, 0, 0, 1'b0);
    end
    wait_cycles(300);
    xlt_hold_writes = 1'b0;
    drain("many flushes");
  endtask

  task automatic test_alloc_stall();
    $display("[%0d] allocator credits exhausted", cycle);
    alloc_hold = 1'b1;
    enqueue(OP_WRITE, 20, 700, 20, 100, 1'b0);
    enqueue(OP_WRITE, 21, 800, 20, 200, 1'b0);
    wait_cycles(50);
    enqueue(OP_READ, 22, 900, 8, 32'h40, 1'b0);
    enqueue(OP_TRIM, 23, 950, 8, 0, 1'b0);
    wait_cycles(400);
    if (commands[22].active || commands[23].active) fail("read or trim stuck behind writes");
    if (alloc_outstanding != MM_ALLOC_CREDITS) begin
      fail($sformatf(
           "%0d pages at mm_alloc, expected all %0d credits used",
           alloc_outstanding,
           MM_ALLOC_CREDITS
           ));
    end
    alloc_hold = 1'b0;
    drain("alloc stall");
  endtask

  task automatic test_xlt_credits();
    $display("[%0d] translation credits exhausted", cycle);
    xlt_hold_all = 1'b1;
    xlt_outstanding_max = 0;
    for (int tag = 0; tag < 50; tag++) enqueue(OP_READ, 100 + tag, 1000 + tag * 10, 10, 0, 1'b0);
    wait_cycles(800);
    if (xlt_outstanding != MM_XLT_CREDITS_CMD) begin
      fail($sformatf("%0d requests at xlt, expected %0d", xlt_outstanding, MM_XLT_CREDITS_CMD));
    end
    xlt_hold_all = 1'b0;
    drain("xlt credits");
  endtask

  // A one-page read may wait for one page of every other active command, plus the pages issued
  // while it passes the three intake stages and the ring's RAM latency.
  task automatic test_fairness(int others);
    int bound = others + 6;
    $display("[%0d] round robin between %0d active commands", cycle, others);
    sched_latency_max = 2;
    for (int tag = 0; tag < others; tag++) begin
      enqueue(OP_READ, 200 + tag, 3000 + tag * 200, 200, 0, 1'b0);
    end
    wait_cycles(others * 4 + 40);
    watch_key = page_key(300, 0);
    watch_position = 0;
    watch_result = -1;
    enqueue(OP_READ, 300, 8000, 1, 0, 1'b0);
    wait_cycles(100);
    $display("[%0d] one-page read issued after %0d other pages, bound %0d", cycle, watch_result,
             bound);
    if (watch_result < 0 || watch_result > bound) begin
      fail($sformatf("one-page read waited for %0d other pages", watch_result));
    end
    watch_key = -1;
    drain("fairness");
  endtask

  task automatic test_throughput();
    longint pages = 2000;
    longint start_requests;
    real rate;
    $display("[%0d] one-page read throughput", cycle);
    xlt_latency_min = 20;
    xlt_latency_max = 20;
    sched_latency_max = 10;
    start_requests = xlt_requests;
    first_xlt_request_cycle = -1;
    for (longint index = 0; index < pages; index++) begin
      enqueue(OP_READ, int'(index % TAGS), 10000 + index, 1, 0, 1'b0);
      while (commands[(index+1)%TAGS].active) @(negedge clk);
    end
    drain("throughput");
    rate = real'(xlt_requests - start_requests) /
        real'(last_xlt_request_cycle - first_xlt_request_cycle + 1);
    $display("[%0d] %0d one-page reads at %.3f pages per cycle", cycle, pages, rate);
    if (rate < 0.95) fail($sformatf("page rate %.3f is below 0.95 per cycle", rate));
  endtask

  // MAIN
  initial begin
    string test_name;
    int seed;
    longint cycles;
    longint max_cycles;
    if (!$value$plusargs("test=%s", test_name)) test_name = "directed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2000000;
    void'($urandom(seed));
    cycle = 0;
    errors = 0;
    version_counter = 0;
    update_seq = 0;
    xlt_outstanding_max = 0;
    alloc_outstanding_max = 0;
    first_xlt_request_cycle = -1;
    watch_key = -1;
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.wb_slots = MM_WB_SLOT_W'(WB_SLOTS);
    cfg.cold_pages = MM_PAGE_COUNT_W'(COLD_PAGES);
    csr_all_ready = 1'b0;
    default_knobs();
    clear_models();
    seed_map();

    fork
      begin
        wait (cycle >= max_cycles);
        fail("watchdog expired");
        $display("TEST FAILED");
        $finish;
      end
    join_none

    rst_n = 1'b0;
    wait_cycles(5);
    rst_n = 1'b1;
    wait_cycles(10);
    if (s_cmd_tready) fail("command port ready before csr_all_ready");
    csr_all_ready = 1'b1;

    case (test_name)
      "directed": begin
        test_ranges();
        test_single_pages();
        test_write_read();
        test_tag_busy();
        test_flush_order();
        test_many_flushes();
        test_alloc_stall();
        test_xlt_credits();
      end
      "tag_held": test_tag_held();
      "performance": begin
        test_fairness(4);
        test_fairness(20);
        test_throughput();
      end
      "random": begin
        random_knobs();
        run_random(cycles, 64);
        drain("random");
      end
      "reset": begin
        for (int round = 0; round < 3; round++) begin
          random_knobs();
          run_random(cycles / 3, 32);
          $display("[%0d] reset in mid-traffic with %0d commands in flight", cycle, in_flight());
          apply_reset($urandom_range(3, 1));
          // A command waits at the port from the first cycle after reset.
          void'(random_command(4));
        end
        run_random(cycles / 3, 32);
        drain("after reset");
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    if (epoch_counted == 0 || epoch_taken == 0) fail("no lookup was counted in an epoch");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
