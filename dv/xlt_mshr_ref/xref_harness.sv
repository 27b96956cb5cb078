// Map cache under test with its neighbour models, requesters and reference checks.
module xref_harness
  import mm_pkg::*;
#(
    parameter int unsigned CACHE_SLOTS = 1024,
    parameter int unsigned LOGICAL_PAGES = 1 << 22,
    parameter string NAME = "small"
) (
    input logic clk,
    input logic active
);

  localparam logic [MM_DRAM_ADDR_W-1:0] CACHE_BASE = 40'h40_0000_0000;
  localparam int unsigned SETS = CACHE_SLOTS / MM_CACHE_WAYS;
  localparam int unsigned MAP_PAGES = (LOGICAL_PAGES + MM_ENTRIES_PER_MAP_PAGE - 1) /
      MM_ENTRIES_PER_MAP_PAGE;
  localparam longint SLOT_BYTES = 16384;
  localparam int LINES_PER_PAGE = 512;
  localparam int REQUESTERS = 3;
  localparam int CMD = 0;
  localparam int ALLOC = 1;
  localparam int GC = 2;
  localparam ppa_t INITIAL_IMAGE_BASE = 31'h1000_0000;
  localparam ppa_t WRITEBACK_BASE = 31'h4000_0000;
  localparam ppa_t CAS_BASE = 31'h2000_0000;

  // DUT NETS
  logic rst_n;
  cfg_t cfg;
  logic cmd_xlt_req_valid;
  logic cmd_xlt_req_ready;
  xlt_req_t cmd_xlt_req;
  logic alloc_xlt_req_valid;
  logic alloc_xlt_req_ready;
  xlt_req_t alloc_xlt_req;
  logic gc_xlt_req_valid;
  logic gc_xlt_req_ready;
  xlt_req_t gc_xlt_req;
  logic xlt_cmd_rsp_valid;
  xlt_rsp_t xlt_cmd_rsp;
  logic xlt_alloc_rsp_valid;
  xlt_rsp_t xlt_alloc_rsp;
  logic xlt_gc_rsp_valid;
  xlt_rsp_t xlt_gc_rsp;
  logic cmd_xlt_wbdone_valid;
  wb_slot_t cmd_xlt_wbdone_slot;
  logic alloc_xlt_release_valid;
  logic alloc_xlt_release_ready;
  wb_release_t alloc_xlt_release;
  logic xlt_cmd_release_valid;
  logic xlt_cmd_release_ready;
  wb_slot_t xlt_cmd_release_slot;
  logic xlt_blk_delta_valid;
  blk_delta_t xlt_blk_delta;
  logic blk_xlt_delta_afull;
  logic xlt_dram_ar_valid;
  logic xlt_dram_ar_ready;
  dram_a_t xlt_dram_ar;
  logic dram_xlt_r_valid;
  dram_r_t dram_xlt_r;
  logic xlt_dram_aw_valid;
  logic xlt_dram_aw_ready;
  dram_a_t xlt_dram_aw;
  logic xlt_dram_w_valid;
  logic xlt_dram_w_ready;
  dram_w_t xlt_dram_w;
  logic dram_xlt_b_valid;
  dram_b_t dram_xlt_b;
  logic mshr_xlt_op_valid;
  logic mshr_xlt_op_ready;
  mshr_op_t mshr_xlt_op;
  logic [MM_MISS_W:0] mshr_xlt_free_count;
  miss_id_t mshr_xlt_free_id;
  logic mshr_xlt_init_done;
  logic mshr_xlt_sweep_only;
  version_t xlt_ckpt_version;  // read by mm_ckpt at the top level
  version_t xlt_mshr_version;
  assign xlt_mshr_version = xlt_ckpt_version;
  logic rebuild_xlt_version_set = 1'b0;
  version_t rebuild_xlt_version = '0;
  logic rebuild_xlt_wb_versions = 1'b0;
  logic xlt_mshr_free_pop;
  logic xlt_mshr_miss_valid;
  xlt_miss_t xlt_mshr_miss;
  logic xlt_mshr_wb_valid;
  map_wb_t xlt_mshr_wb;
  logic xlt_mshr_unpark_valid;
  cslot_t xlt_mshr_unpark;
  logic xlt_mshr_fill_ack;
  logic xlt_mshr_sweep_valid;
  map_sweep_t xlt_mshr_sweep;
  logic ckpt_mshr_flush_valid;
  logic ckpt_mshr_flush_ready;
  logic mshr_ckpt_flush_done_valid;
  logic ckpt_mshr_reserve;
  logic mshr_ckpt_event_valid;
  logic mshr_ckpt_event_ready;
  journal_event_t mshr_ckpt_event;
  logic ckpt_mshr_event_ack;
  fence_t xlt_mshr_ring_head;
  fence_t xlt_mshr_ring_tail;
  stat_t xlt_csr_stat;
  logic xlt_csr_init_done;
  logic mshr_gtd_lookup_valid;
  logic mshr_gtd_lookup_ready;
  gtd_lookup_t mshr_gtd_lookup;
  logic gtd_mshr_loc_valid;
  gtd_loc_t gtd_mshr_loc;
  logic mshr_sched_read_valid;
  logic mshr_sched_read_ready;
  flash_read_t mshr_sched_read;
  logic sched_mshr_read_done_valid;
  flash_read_done_t sched_mshr_read_done;
  logic mshr_alloc_wb_valid;
  logic mshr_alloc_wb_ready;
  map_wb_t mshr_alloc_wb;
  logic gtd_mshr_wb_done_valid;
  map_wb_done_t gtd_mshr_wb_done;
  logic mshr_dram_ar_valid;
  logic mshr_dram_ar_ready;
  dram_a_t mshr_dram_ar;
  logic dram_mshr_r_valid;
  dram_r_t dram_mshr_r;
  logic mshr_dram_aw_valid;
  logic mshr_dram_aw_ready;
  dram_a_t mshr_dram_aw;
  logic mshr_dram_w_valid;
  logic mshr_dram_w_ready;
  dram_w_t mshr_dram_w;
  logic dram_mshr_b_valid;
  dram_b_t dram_mshr_b;
  stat_t mshr_csr_stat;
  irq_event_t mshr_csr_irq;
  logic mshr_csr_init_done;

  // Location epochs are not modelled here
  epoch_t blk_epoch;
  epoch_event_t xlt_blk_epoch_inc;
  epoch_event_t [1:0] mshr_blk_epoch_dec;

  assign blk_epoch = '0;

  // No flush requests in this bench
  assign ckpt_mshr_flush_valid = 1'b0;
  assign ckpt_mshr_reserve = 1'b0;

  // No rebuild, so no lost-page swaps
  logic rebuild_mshr_hold;
  logic mshr_gtd_lost_valid;
  logic mshr_gtd_lost_ready;
  gc_map_lost_t mshr_gtd_lost;
  logic gtd_mshr_lost_done_valid;
  assign rebuild_mshr_hold = 1'b0;
  assign mshr_gtd_lost_ready = 1'b0;
  assign gtd_mshr_lost_done_valid = 1'b0;

  // No format in this bench
  logic csr_xlt_format;
  logic xlt_csr_clearing;
  assign csr_xlt_format = 1'b0;

  // UNITS UNDER TEST
  mm_xlt #(
      .CACHE_SLOTS  (CACHE_SLOTS),
      .LOGICAL_PAGES(LOGICAL_PAGES)
  ) u_xlt (
      .*
  );

  mm_mshr #(.CACHE_SLOTS(CACHE_SLOTS)) u_mshr (.*);

  xref_dram #(
      .CACHE_SLOTS(CACHE_SLOTS),
      .CACHE_BASE (CACHE_BASE)
  ) u_dram (
      .*
  );

  // REFERENCE RECORDS
  typedef struct {
    int requester;
    xlt_op_e op;
    lpn_t lpn;
    entry_t value;
    entry_t expected;
    longint accepted;
    longint answered;
    bit done;
    entry_t old;
    version_t version;
    bit cas_ok;
    fence_t fence;
    int link;
    int phase;
    longint read_mark;
  } op_t;

  typedef struct {
    int phase;
    mpn_t mpn;
    longint at;
  } unc_event_t;

  typedef struct {
    miss_id_t miss;
    mpn_t mpn;
    longint due;
  } gtd_job_t;

  typedef struct {
    ctx_t ctx;
    ppa_t ppa;
    int slot;
    mpn_t mpn;
    longint due;
  } flash_job_t;

  typedef struct {
    mpn_t mpn;
    cslot_t cslot;
    longint snap_due;
    longint done_due;
    bit snapped;
    ppa_t ppa;
  } wb_job_t;

  typedef struct {
    int op;
    longint due;
  } timed_t;

  op_t ops[$];
  unc_event_t unc_events[$];
  longint cycle = 0;
  int errors = 0;
  int phase = 0;
  int phase_start_op[$];
  bit phase_quiet_end[$];

  // KNOBS
  int request_percent[REQUESTERS] = '{100, 100, 100};
  int credit_limit[REQUESTERS] = '{
      MM_XLT_CREDITS_CMD,
      MM_XLT_CREDITS_ALLOC,
      MM_XLT_CREDITS_GC
  };
  bit auto_cas = 1;
  int cas_delay_min = 5;
  int cas_delay_max = 80;
  int wbdone_delay_min = 0;
  int wbdone_delay_max = 40;
  bit hold_wbdone = 0;
  int release_ready_percent = 100;
  int alloc_release_percent = 100;
  int gtd_ready_percent = 100;
  int gtd_delay_min = 2;
  int gtd_delay_max = 20;
  int flash_ready_percent = 100;
  int flash_delay_min = 20;
  int flash_delay_max = 120;
  bit hold_flash = 0;
  int unc_permille = 0;
  int wb_ready_percent = 100;
  int wb_snap_min = 10;
  int wb_snap_max = 200;
  int wb_done_min = 10;
  int wb_done_max = 200;
  bit hold_wb_snap = 0;
  bit hold_wb_done = 0;
  int afull_percent = 0;
  bit requests_before_sweep = 0;

  int corrupt_op = -1;
  int delta_margin = MM_DELTA_MARGIN;

  // REQUESTER STATE
  int pending[REQUESTERS][$];
  int outstanding[REQUESTERS];
  int ctx_op[REQUESTERS][int];
  logic req_valid[REQUESTERS];
  xlt_req_t req_payload[REQUESTERS];
  longint blocked_cycles[REQUESTERS];
  timed_t cas_todo[$];
  wb_release_t release_todo[$];
  longint release_due[$];
  int release_cas[$];
  int release_sent_cas[$];
  timed_t wbdone_todo[$];
  int wb_records[longint];
  bit slot_released[longint];
  int slot_cas[longint];
  wb_slot_t free_slots[$];
  wb_slot_t slot_base = 0;
  int wb_slot_count = 2048;
  int releases_expected = 0;
  int releases_seen = 0;
  bit wbdone_presented = 0;
  wb_slot_t wbdone_presented_slot;
  ppa_t next_cas_ppa = CAS_BASE;

  // NEIGHBOUR STATE
  ppa_t directory[int];
  ppa_t directory_at_phase[int][int];
  logic [255:0] flash_store[longint];
  bit unc_pages[int];
  mpn_t miss_mpn[int];
  ppa_t miss_loc[int];
  int page_slot[int];
  int slot_page[int];
  int replaced_page[int];
  int gtd_lookups[int];
  int writebacks_of[int];
  bit wb_in_flight[int];
  gtd_job_t gtd_jobs[$];
  flash_job_t flash_jobs[$];
  wb_job_t wb_jobs[$];
  ppa_t next_wb_ppa = WRITEBACK_BASE;
  longint wb_accepted = 0;
  longint wb_finished = 0;
  longint flash_reads = 0;
  longint unc_reads = 0;
  longint last_fill_done[int];
  longint last_wb_done[int];
  ppa_t last_wb_ppa[int];

  // STATISTICS AND DELTAS
  longint stat_hits = 0;
  longint stat_misses = 0;
  longint stat_writebacks = 0;
  longint irq_map_unc = 0;
  longint accepted_requests = 0;
  int delta_balance[string];
  int deltas_in_afull = 0;
  longint deltas_seen = 0;
  longint ready_low_with_valid = 0;

  // HASHES AND INITIAL CONTENT
  function automatic logic [31:0] mix(logic [31:0] value);
    logic [31:0] x;
    x = value ^ 32'h6A09_E667;
    x = x ^ (x >> 16);
    x = x * 32'h7FEB_352D;
    x = x ^ (x >> 15);
    x = x * 32'h846C_A68B;
    x = x ^ (x >> 16);
    return x;
  endfunction

  function automatic bit never_written(int mpn);
    return mix(32'(mpn) ^ 32'hC0FF_EE00) % 4 == 0;
  endfunction

  function automatic ppa_t default_location(int mpn);
    if (never_written(mpn)) return MM_PPA_UNMAPPED;
    return INITIAL_IMAGE_BASE + ppa_t'(mpn * 4);
  endfunction

  function automatic entry_t initial_image_entry(longint lpn);
    logic [31:0] hash;
    hash = mix(32'(lpn));
    if (hash % 8 == 0) return MM_ENTRY_UNMAPPED;
    if (hash % 97 == 1) return MM_ENTRY_UNC;
    return '{wb: 1'b0, value: ppa_t'(hash[27:0])};
  endfunction

  function automatic logic [255:0] flash_line(ppa_t ppa, int line);
    longint key;
    logic [255:0] value;
    key = longint'(ppa) * LINES_PER_PAGE + line;
    if (flash_store.exists(key)) return flash_store[key];
    if (ppa >= INITIAL_IMAGE_BASE && ppa < WRITEBACK_BASE && (ppa - INITIAL_IMAGE_BASE) % 4 == 0)
    begin
      longint mpn;
      mpn = longint'(ppa - INITIAL_IMAGE_BASE) / 4;
      for (int word = 0; word < 8; word++) begin
        value[word*32+:32] = initial_image_entry(mpn * 4096 + line * 8 + word);
      end
      return value;
    end
    $error("flash: read of location %h that holds no map page", ppa);
    errors++;
    return '0;
  endfunction

  function automatic ppa_t location_of(int mpn);
    if (directory.exists(mpn)) return directory[mpn];
    return default_location(mpn);
  endfunction

  // Entry value at the start of a phase, from the directory as it stood at the reset.
  function automatic entry_t phase_initial(int at_phase, longint lpn);
    int mpn;
    ppa_t location;
    logic [255:0] line;
    mpn = int'(lpn >> 12);
    if (directory_at_phase[at_phase].exists(mpn)) location = directory_at_phase[at_phase][mpn];
    else location = default_location(mpn);
    if (location == MM_PPA_UNMAPPED) return MM_ENTRY_UNMAPPED;
    line = flash_line(location, int'((lpn % 4096) / 8));
    return entry_t'(line[(lpn%8)*32+:32]);
  endfunction

  function automatic int random_between(int low, int high);
    if (high <= low) return low;
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic string entry_text(entry_t entry);
    if (entry.wb) return $sformatf("wb:%0d", entry.value);
    if (entry == MM_ENTRY_UNMAPPED) return "unmapped";
    if (entry == MM_ENTRY_UNC) return "unc";
    return $sformatf("ppa:%h", entry.value);
  endfunction

  function automatic string op_text(int id);
    return $sformatf(
        "op %0d (%s lpn %0d req %0d acc %0d rsp %0d)",
        id,
        ops[id].op.name(),
        ops[id].lpn,
        ops[id].requester,
        ops[id].accepted,
        ops[id].answered
    );
  endfunction

  // REQUEST CREATION
  function automatic int issue(int requester, xlt_op_e op, longint lpn, entry_t value = '0,
                               entry_t expected = '0, int link = -1);
    op_t entry;
    entry.requester = requester;
    entry.op = op;
    entry.lpn = lpn_t'(lpn);
    entry.value = op == XOP_TRIM ? MM_ENTRY_UNMAPPED : value;
    entry.expected = expected;
    entry.accepted = -1;
    entry.answered = -1;
    entry.done = 0;
    entry.link = link;
    entry.phase = phase;
    entry.read_mark = 0;
    ops.push_back(entry);
    pending[requester].push_back(ops.size() - 1);
    if (lpn >= LOGICAL_PAGES) begin
      $error("bench: lpn %0d beyond the logical pages", lpn);
      errors++;
    end
    return ops.size() - 1;
  endfunction

  function automatic int issue_write(int requester, longint lpn);
    wb_slot_t slot;
    if (free_slots.size() == 0) return -1;
    slot = free_slots.pop_front();
    slot_released.delete(slot);
    return issue(requester, XOP_WRITE, lpn, '{wb: 1'b1, value: slot});
  endfunction

  function automatic int issue_cas_for(int write_op);
    entry_t value;
    value = '{wb: 1'b0, value: next_cas_ppa};
    next_cas_ppa++;
    return issue(ALLOC, XOP_CAS, ops[write_op].lpn, value, ops[write_op].value, write_op);
  endfunction

  // REQUEST DRIVERS
  assign cmd_xlt_req_valid = req_valid[CMD];
  assign cmd_xlt_req = req_payload[CMD];
  assign alloc_xlt_req_valid = req_valid[ALLOC];
  assign alloc_xlt_req = req_payload[ALLOC];
  assign gc_xlt_req_valid = req_valid[GC];
  assign gc_xlt_req = req_payload[GC];

  logic req_ready[REQUESTERS];
  logic rsp_valid[REQUESTERS];
  xlt_rsp_t rsp[REQUESTERS];
  always_comb begin
    req_ready[CMD] = cmd_xlt_req_ready;
    req_ready[ALLOC] = alloc_xlt_req_ready;
    req_ready[GC] = gc_xlt_req_ready;
    rsp_valid[CMD] = xlt_cmd_rsp_valid;
    rsp_valid[ALLOC] = xlt_alloc_rsp_valid;
    rsp_valid[GC] = xlt_gc_rsp_valid;
    rsp[CMD] = xlt_cmd_rsp;
    rsp[ALLOC] = xlt_alloc_rsp;
    rsp[GC] = xlt_gc_rsp;
  end

  function automatic xlt_req_t payload_of(int id);
    xlt_req_t request;
    request.op = ops[id].op;
    request.src = requester_e'(ops[id].requester);
    request.ctx = ctx_t'(id);
    request.lpn = ops[id].lpn;
    request.value = ops[id].value;
    request.expected = ops[id].expected;
    request.uncounted = 1'b0;
    return request;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int requester = 0; requester < REQUESTERS; requester++) begin
        req_valid[requester] <= requests_before_sweep && requester == CMD &&
            pending[CMD].size() != 0;
        if (requests_before_sweep && requester == CMD && pending[CMD].size() != 0)
          req_payload[requester] <= payload_of(pending[CMD][0]);
        else req_payload[requester] <= '0;
        outstanding[requester] = 0;
        ctx_op[requester].delete();
      end
    end else begin
      cycle++;
      for (int requester = 0; requester < REQUESTERS; requester++) begin
        bit sending;
        sending = req_valid[requester];
        if (req_valid[requester] && !req_ready[requester]) begin
          blocked_cycles[requester]++;
          ready_low_with_valid++;
        end
        if (req_valid[requester] && req_ready[requester]) begin
          int id;
          id = pending[requester].pop_front();
          if (!xlt_csr_init_done) begin
            $error("sweep: %s accepted before the sweep finished", op_text(id));
            errors++;
          end
          ops[id].accepted  = cycle;
          ops[id].read_mark = u_dram.xlt_ar_count;
          if (ctx_op[requester].exists(id % 65536)) begin
            $error("bench: context %0d reused while outstanding", id % 65536);
            errors++;
          end
          ctx_op[requester][id%65536] = id;
          outstanding[requester]++;
          accepted_requests++;
          if (ops[id].op == XOP_WRITE) slot_released.delete(ops[id].value.value);
          sending = 0;
        end
        if (!sending) begin
          if (pending[requester].size() != 0 && outstanding[requester] < credit_limit[requester]
              && ($urandom % 100) < request_percent[requester] && xlt_csr_init_done) begin
            req_valid[requester]   <= 1;
            req_payload[requester] <= payload_of(pending[requester][0]);
          end else begin
            req_valid[requester] <= 0;
          end
        end
      end
    end
  end

  // JOURNAL MODEL
  // A mark must name a map page whose read came back uncorrectable, and marks are acknowledged
  // in order after a short delay.
  int unsigned unc_marks_owed[int unsigned];
  version_t unc_floor[$];  // version counter when each failed read was answered, in order
  longint unc_mark_due[$];

  always @(posedge clk) begin
    ckpt_mshr_event_ack <= 1'b0;
    mshr_ckpt_event_ready <= ($urandom % 3) != 0;
    if (!rst_n) begin
      unc_mark_due.delete();
      unc_marks_owed.delete();
      unc_floor.delete();
    end else begin
      if (mshr_ckpt_event_valid && mshr_ckpt_event_ready) begin
        journal_unc_t mark;
        longint due;
        version_t floor;
        mark = journal_unc_t'(mshr_ckpt_event.payload[$bits(journal_unc_t)-1:0]);
        floor = unc_floor.size() != 0 ? unc_floor.pop_front() : '1;
        // The mark carries the last version stamped when the failed read came back
        if (mshr_ckpt_event.kind != JR_UNC || !mark.map || mark.version < floor ||
            mark.version > xlt_ckpt_version) begin
          $error("journal: event of kind %0d map %0d version %0d is not a map-page mark of versions %0d to %0d",
                 mshr_ckpt_event.kind, mark.map, mark.version, floor, xlt_ckpt_version);
          errors++;
        end else if (!unc_marks_owed.exists(int'(mark.id))) begin
          $error("journal: mark of map page %0d that had no uncorrectable read", mark.id);
          errors++;
        end else if (--unc_marks_owed[int'(mark.id)] == 0) begin
          unc_marks_owed.delete(int'(mark.id));
        end
        due = cycle + 1 + longint'($urandom % 30);
        if (unc_mark_due.size() != 0 && unc_mark_due[$] >= due) due = unc_mark_due[$] + 1;
        unc_mark_due.push_back(due);
      end
      if (unc_mark_due.size() != 0 && unc_mark_due[0] <= cycle) begin
        void'(unc_mark_due.pop_front());
        ckpt_mshr_event_ack <= 1'b1;
      end
    end
  end

  // RESPONSE MONITOR
  always @(posedge clk) begin
    if (rst_n) begin
      for (int requester = 0; requester < REQUESTERS; requester++) begin
        if (rsp_valid[requester]) receive(requester, rsp[requester]);
      end
    end
  end

  // Fields under a clear valid bit are not compared.
  function automatic string delta_key(blk_delta_t delta);
    if (!delta.dec_valid) delta.dec_ppa = '0;
    if (!delta.inc_valid) delta.inc_ppa = '0;
    return $sformatf(
        "dec %0b:%h inc %0b:%h count %0d",
        delta.dec_valid,
        delta.dec_ppa,
        delta.inc_valid,
        delta.inc_ppa,
        delta.count
    );
  endfunction

  function automatic void expect_delta(blk_delta_t delta);
    string key;
    key = delta_key(delta);
    if (!delta_balance.exists(key)) delta_balance[key] = 0;
    delta_balance[key]++;
  endfunction

  function automatic void receive(int requester, xlt_rsp_t response);
    int id;
    if (!ctx_op[requester].exists(int'(response.ctx))) begin
      $error("response: requester %0d got context %0d that is not outstanding", requester,
             response.ctx);
      errors++;
      return;
    end
    id = ctx_op[requester][int'(response.ctx)];
    ctx_op[requester].delete(int'(response.ctx));
    outstanding[requester]--;
    ops[id].answered = cycle;
    ops[id].done = 1;
    ops[id].old = response.entry;
    // Bench self-test: a deliberately altered answer must make the test fail.
    if (id == corrupt_op) ops[id].old.value ^= 31'h1;
    ops[id].version = response.version;
    ops[id].cas_ok  = response.cas_ok;
    ops[id].fence   = response.fence;
    if (response.op != ops[id].op || response.src != requester_e'(requester) ||
        response.lpn != ops[id].lpn) begin
      $error("response: %s came back as op %s src %0d lpn %0d", op_text(id), response.op.name(),
             response.src, response.lpn);
      errors++;
    end
    if (ops[id].op == XOP_LOOKUP && response.epoch != 0) begin
      $error("response: %s carries epoch %0d, expected 0 in this release", op_text(id),
             response.epoch);
      errors++;
    end

    // LOOKUP OF A BUFFERED ENTRY
    if (ops[id].op == XOP_LOOKUP && response.entry.wb) begin
      timed_t job;
      longint slot;
      slot = longint'(response.entry.value);
      if (slot_released.exists(slot)) begin
        $error("DR-01: %s returned write-buffer slot %0d after its release", op_text(id), slot);
        errors++;
      end
      // Only the host read path sends the descriptor that clears a record.
      if (requester == CMD) begin
        if (!wb_records.exists(slot)) wb_records[slot] = 0;
        wb_records[slot]++;
        job.op  = int'(slot);
        job.due = cycle + random_between(wbdone_delay_min, wbdone_delay_max);
        wbdone_todo.push_back(job);
      end
    end

    // DELTAS EXPECTED
    if (ops[id].op == XOP_WRITE || ops[id].op == XOP_TRIM) begin
      if (mm_entry_is_ppa(response.entry)) begin
        blk_delta_t delta;
        delta = '{
            dec_valid: 1'b1,
            dec_ppa: response.entry.value,
            inc_valid: 1'b0,
            inc_ppa: '0,
            count: 3'd1
        };
        expect_delta(delta);
      end
    end
    if (ops[id].op == XOP_CAS) begin
      if (response.cas_ok) begin
        blk_delta_t delta;
        delta = '0;
        delta.count = 3'd1;
        if (mm_entry_is_ppa(ops[id].value)) begin
          delta.inc_valid = 1;
          delta.inc_ppa   = ops[id].value.value;
        end
        if (mm_entry_is_ppa(response.entry)) begin
          delta.dec_valid = 1;
          delta.dec_ppa   = response.entry.value;
        end
        if (delta.inc_valid || delta.dec_valid) expect_delta(delta);
      end
      if (ops[id].link >= 0 && ops[ops[id].link].op == XOP_WRITE) begin
        wb_release_t release_entry;
        release_entry.slot  = ops[ops[id].link].value.value;
        release_entry.fence = response.fence;
        release_todo.push_back(release_entry);
        release_cas.push_back(id);
        release_due.push_back(cycle + random_between(0, 20));
      end
    end

    // HAND A WRITE TO THE ALLOCATOR
    if (ops[id].op == XOP_WRITE && requester == CMD && auto_cas) begin
      timed_t job;
      job.op  = id;
      job.due = cycle + random_between(cas_delay_min, cas_delay_max);
      cas_todo.push_back(job);
    end
  endfunction

  // ALLOCATOR-LIKE REQUESTER: SWAPS AND RELEASES
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_xlt_release_valid <= 0;
      alloc_xlt_release <= '0;
      cas_todo.delete();
      release_todo.delete();
      release_due.delete();
      release_cas.delete();
      release_sent_cas.delete();
    end else begin
      for (int index = 0; index < cas_todo.size(); index++) begin
        if (cas_todo[index].due <= cycle) begin
          void'(issue_cas_for(cas_todo[index].op));
          cas_todo.delete(index);
          break;
        end
      end
      if (alloc_xlt_release_valid && alloc_xlt_release_ready) begin
        release_sent_cas.push_back(release_cas.pop_front());
        void'(release_todo.pop_front());
        void'(release_due.pop_front());
        releases_expected++;
      end
      if (!alloc_xlt_release_valid || alloc_xlt_release_ready) begin
        if (release_todo.size() != 0 && release_due[0] <= cycle &&
            ($urandom % 100) < alloc_release_percent) begin
          alloc_xlt_release_valid <= 1;
          alloc_xlt_release <= release_todo[0];
        end else begin
          alloc_xlt_release_valid <= 0;
        end
      end
    end
  end

  // RELEASE CHANNEL AND LOOKUP RECORDS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xlt_cmd_release_ready <= 0;
      cmd_xlt_wbdone_valid  <= 0;
      cmd_xlt_wbdone_slot   <= '0;
      wbdone_todo.delete();
      wb_records.delete();
      wbdone_presented = 0;
    end else begin
      if (xlt_cmd_release_valid && xlt_cmd_release_ready) begin
        longint slot;
        int cas_id;
        int found;
        slot = longint'(xlt_cmd_release_slot);
        releases_seen++;
        found = -1;
        foreach (release_sent_cas[index]) begin
          if (found < 0 && ops[release_sent_cas[index]].link >= 0 &&
              longint'(ops[ops[release_sent_cas[index]].link].value.value) == slot)
            found = index;
        end
        if (found < 0) begin
          $error("release: slot %0d left with no release sent for it", slot);
          errors++;
        end else begin
          cas_id = release_sent_cas[found];
          release_sent_cas.delete(found);
          if (u_dram.oldest_xlt_read() < ops[cas_id].read_mark) begin
            $error({"DR-01: release of slot %0d left while an entry read accepted before its ",
                    "swap (%s) is outstanding"}, slot, op_text(cas_id));
            errors++;
          end
        end
        if (wb_records.exists(slot) && wb_records[slot] > 0) begin
          $error("release: slot %0d left while %0d lookups that returned it await wbdone", slot,
                 wb_records[slot]);
          errors++;
        end
        slot_released[slot] = 1;
        free_slots.push_back(wb_slot_t'(slot));
      end
      if (wbdone_presented) begin
        wb_records[longint'(wbdone_presented_slot)]--;
        wbdone_presented = 0;
      end
      cmd_xlt_wbdone_valid <= 0;
      if (!hold_wbdone) begin
        for (int index = 0; index < wbdone_todo.size(); index++) begin
          if (wbdone_todo[index].due <= cycle) begin
            cmd_xlt_wbdone_valid <= 1;
            cmd_xlt_wbdone_slot  <= wb_slot_t'(wbdone_todo[index].op);
            wbdone_presented = 1;
            wbdone_presented_slot = wb_slot_t'(wbdone_todo[index].op);
            wbdone_todo.delete(index);
            break;
          end
        end
      end
      xlt_cmd_release_ready <= ($urandom % 100) < release_ready_percent;
    end
  end

  // DELTA SINK
  logic afull_q;
  assign blk_xlt_delta_afull = afull_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      afull_q <= 0;
      deltas_in_afull = 0;
    end else begin
      if (xlt_blk_delta_valid) begin
        string key;
        key = delta_key(xlt_blk_delta);
        if (!delta_balance.exists(key)) delta_balance[key] = 0;
        delta_balance[key]--;
        deltas_seen++;
        if (afull_q) begin
          deltas_in_afull++;
          if (deltas_in_afull > delta_margin) begin
            $error("delta: %0d deltas sent while almost full stayed high, margin is %0d",
                   deltas_in_afull, delta_margin);
            errors++;
          end
        end
      end
      if (cycle % 64 == 0) begin
        if (($urandom % 100) < afull_percent) afull_q <= 1;
        else afull_q <= 0;
        if (!afull_q) deltas_in_afull = 0;
      end
      if (!afull_q) deltas_in_afull = 0;
    end
  end

  // RESET AND SWEEP FLAGS
  logic xlt_done_q;
  logic mshr_done_q;
  int   reset_edges = 0;
  always @(posedge clk) begin
    // Flops start random, so the first edge in reset is not checked.
    if (!rst_n && reset_edges > 0) begin
      if (xlt_cmd_rsp_valid || xlt_alloc_rsp_valid || xlt_gc_rsp_valid ||
          xlt_dram_ar_valid || xlt_dram_aw_valid || xlt_dram_w_valid || mshr_dram_ar_valid ||
          mshr_dram_aw_valid || mshr_dram_w_valid || mshr_gtd_lookup_valid ||
          mshr_sched_read_valid || mshr_alloc_wb_valid || xlt_cmd_release_valid ||
          xlt_blk_delta_valid) begin
        $error("reset: a valid output is high while rst_n is low");
        errors++;
      end
    end
    if (!rst_n) begin
      reset_edges++;
      xlt_done_q  <= 0;
      mshr_done_q <= 0;
    end else begin
      reset_edges = 0;
      if ((xlt_done_q && !xlt_csr_init_done) || (mshr_done_q && !mshr_csr_init_done)) begin
        $error("sweep: init_done fell without a reset");
        errors++;
      end
      xlt_done_q  <= xlt_csr_init_done;
      mshr_done_q <= mshr_csr_init_done;
    end
  end

  // STATISTICS
  always @(posedge clk) begin
    if (rst_n) begin
      if (xlt_csr_stat.map_hit) stat_hits++;
      if (xlt_csr_stat.map_miss) stat_misses++;
      if (mshr_csr_stat.writeback) stat_writebacks++;
      if (mshr_csr_irq.map_unc) irq_map_unc++;
    end
  end

  // DIRECTORY MODEL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mshr_gtd_lookup_ready <= 0;
      gtd_mshr_loc_valid <= 0;
      gtd_mshr_loc <= '0;
      gtd_jobs.delete();
    end else begin
      if (mshr_gtd_lookup_valid && mshr_gtd_lookup_ready) begin
        gtd_job_t job;
        int mpn;
        mpn = int'(mshr_gtd_lookup.mpn);
        if (mpn >= MAP_PAGES) begin
          $error("directory: lookup of map page %0d beyond %0d map pages", mpn, MAP_PAGES);
          errors++;
        end
        if (wb_in_flight.exists(mpn)) begin
          $error("directory: lookup of map page %0d while its write-back is in flight", mpn);
          errors++;
        end
        job.miss = mshr_gtd_lookup.miss;
        job.mpn  = mshr_gtd_lookup.mpn;
        job.due  = cycle + random_between(gtd_delay_min, gtd_delay_max);
        gtd_jobs.push_back(job);
        miss_mpn[int'(job.miss)] = job.mpn;
        if (!gtd_lookups.exists(mpn)) gtd_lookups[mpn] = 0;
        gtd_lookups[mpn]++;
      end
      gtd_mshr_loc_valid <= 0;
      for (int index = 0; index < gtd_jobs.size(); index++) begin
        if (gtd_jobs[index].due <= cycle) begin
          gtd_loc_t location;
          location.miss = gtd_jobs[index].miss;
          location.ppa = location_of(int'(gtd_jobs[index].mpn));
          location.epoch = '0;
          miss_loc[int'(location.miss)] = location.ppa;
          gtd_mshr_loc_valid <= 1;
          gtd_mshr_loc <= location;
          gtd_jobs.delete(index);
          break;
        end
      end
      mshr_gtd_lookup_ready <= ($urandom % 100) < gtd_ready_percent;
    end
  end

  // FLASH MODEL FOR MAP LOADS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mshr_sched_read_ready <= 0;
      sched_mshr_read_done_valid <= 0;
      sched_mshr_read_done <= '0;
      foreach (flash_jobs[index]) u_dram.flash_fill_end(flash_jobs[index].slot);
      flash_jobs.delete();
    end else begin
      if (mshr_sched_read_valid && mshr_sched_read_ready) begin
        flash_job_t job;
        longint frame;
        frame = longint'(mshr_sched_read.dest) - (longint'(CACHE_BASE) >> 12);
        job.ctx = mshr_sched_read.ctx;
        job.ppa = mshr_sched_read.ppa;
        job.slot = int'(frame / 4);
        job.due = cycle + random_between(flash_delay_min, flash_delay_max);
        if (!mshr_sched_read.whole_page || frame < 0 || frame % 4 != 0 ||
            frame >= longint'(CACHE_SLOTS) * 4) begin
          $error("flash: map load with dest frame %h whole_page %0b is not a cache slot",
                 mshr_sched_read.dest, mshr_sched_read.whole_page);
          errors++;
          job.slot = 0;
        end
        if (!miss_loc.exists(int'(job.ctx)) || miss_loc[int'(job.ctx)] != job.ppa) begin
          $error("flash: map load of location %h for miss %0d, directory gave %h", job.ppa,
                 job.ctx, miss_loc.exists(int'(job.ctx)) ? miss_loc[int'(job.ctx)] : 31'h0);
          errors++;
        end
        job.mpn = miss_mpn.exists(int'(job.ctx)) ? miss_mpn[int'(job.ctx)] : '0;
        page_slot[int'(job.mpn)] = job.slot;
        replaced_page[int'(job.mpn)] = slot_page.exists(job.slot) ? slot_page[job.slot] : -1;
        slot_page[job.slot] = int'(job.mpn);
        u_dram.flash_fill_begin(job.slot);
        flash_jobs.push_back(job);
        flash_reads++;
      end
      sched_mshr_read_done_valid <= 0;
      if (!hold_flash) begin
        for (int index = 0; index < flash_jobs.size(); index++) begin
          if (flash_jobs[index].due <= cycle) begin
            flash_read_done_t done;
            flash_job_t job;
            longint base_line;
            job = flash_jobs[index];
            base_line = (longint'(CACHE_BASE) + longint'(job.slot) * SLOT_BYTES) / 32;
            done.ctx = job.ctx;
            done.token = '{kind: TOKEN_MAP, id: MM_LPN_W'(job.mpn), version: '0};
            if (unc_pages.exists(int'(job.mpn)) || ($urandom % 1000) < unc_permille) begin
              // The controller may leave anything in the frames of a failed read.
              for (int line = 0; line < LINES_PER_PAGE; line++) begin
                u_dram.poke(base_line + line, {8{mix(32'(line) ^ 32'hBAD0_0000)}});
              end
              done.status = FS_UNCORRECTABLE;
              unc_events.push_back('{phase: phase, mpn: job.mpn, at: cycle});
              unc_marks_owed[int'(job.mpn)]++;
              unc_floor.push_back(xlt_ckpt_version);
              unc_pages.delete(int'(job.mpn));
              unc_reads++;
            end else begin
              for (int line = 0; line < LINES_PER_PAGE; line++) begin
                u_dram.poke(base_line + line, flash_line(job.ppa, line));
              end
              done.status = FS_OK;
            end
            u_dram.flash_fill_end(job.slot);
            last_fill_done[int'(job.mpn)] = cycle;
            sched_mshr_read_done_valid <= 1;
            sched_mshr_read_done <= done;
            flash_jobs.delete(index);
            break;
          end
        end
      end
      mshr_sched_read_ready <= ($urandom % 100) < flash_ready_percent;
    end
  end

  // ALLOCATOR MODEL FOR WRITE-BACKS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mshr_alloc_wb_ready <= 0;
      gtd_mshr_wb_done_valid <= 0;
      gtd_mshr_wb_done <= '0;
      wb_jobs.delete();
      wb_in_flight.delete();
    end else begin
      if (mshr_alloc_wb_valid && mshr_alloc_wb_ready) begin
        wb_job_t job;
        int mpn;
        mpn = int'(mshr_alloc_wb.mpn);
        if (mpn >= MAP_PAGES || int'(mshr_alloc_wb.cslot) >= CACHE_SLOTS) begin
          $error("write-back: map page %0d slot %0d out of range", mpn, mshr_alloc_wb.cslot);
          errors++;
        end
        if (wb_in_flight.exists(mpn)) begin
          $error("DR-04: second write-back of map page %0d while the first is in flight", mpn);
          errors++;
        end
        if (page_slot.exists(mpn) && page_slot[mpn] != int'(mshr_alloc_wb.cslot)) begin
          $error("write-back: map page %0d named slot %0d, it was loaded into slot %0d", mpn,
                 mshr_alloc_wb.cslot, page_slot[mpn]);
          errors++;
        end
        wb_in_flight[mpn] = 1;
        job.mpn = mshr_alloc_wb.mpn;
        job.cslot = mshr_alloc_wb.cslot;
        job.snap_due = cycle + random_between(wb_snap_min, wb_snap_max);
        job.done_due = 0;
        job.snapped = 0;
        job.ppa = '0;
        wb_jobs.push_back(job);
        wb_accepted++;
        if (!writebacks_of.exists(mpn)) writebacks_of[mpn] = 0;
        writebacks_of[mpn]++;
      end
      foreach (wb_jobs[index]) begin
        if (!wb_jobs[index].snapped && wb_jobs[index].snap_due <= cycle && !hold_wb_snap) begin
          longint base_line;
          base_line = (longint'(CACHE_BASE) + longint'(wb_jobs[index].cslot) * SLOT_BYTES) / 32;
          wb_jobs[index].ppa = next_wb_ppa;
          next_wb_ppa += 4;
          for (int line = 0; line < LINES_PER_PAGE; line++) begin
            flash_store[longint'(wb_jobs[index].ppa)*LINES_PER_PAGE+line] =
                u_dram.peek(base_line + line);
          end
          wb_jobs[index].snapped  = 1;
          wb_jobs[index].done_due = cycle + random_between(wb_done_min, wb_done_max);
        end
      end
      gtd_mshr_wb_done_valid <= 0;
      if (!hold_wb_done) begin
        for (int index = 0; index < wb_jobs.size(); index++) begin
          if (wb_jobs[index].snapped && wb_jobs[index].done_due <= cycle) begin
            map_wb_done_t done;
            done.mpn = wb_jobs[index].mpn;
            done.cslot = wb_jobs[index].cslot;
            done.ppa = wb_jobs[index].ppa;
            directory[int'(done.mpn)] = done.ppa;
            wb_in_flight.delete(int'(done.mpn));
            last_wb_done[int'(done.mpn)] = cycle;
            last_wb_ppa[int'(done.mpn)]  = done.ppa;
            gtd_mshr_wb_done_valid <= 1;
            gtd_mshr_wb_done <= done;
            wb_jobs.delete(index);
            wb_finished++;
            break;
          end
        end
      end
      mshr_alloc_wb_ready <= ($urandom % 100) < wb_ready_percent;
    end
  end

  // HANDSHAKE STABILITY
  typedef struct {
    logic valid;
    logic ready;
    logic [255:0] payload;
  } channel_t;

  channel_t channel_q[10];
  string channel_name[10] = '{
      "xlt ar",
      "xlt aw",
      "xlt w",
      "mshr ar",
      "mshr aw",
      "mshr w",
      "gtd lookup",
      "sched read",
      "alloc wb",
      "cmd release"
  };

  function automatic channel_t channel_now(int index);
    channel_t now;
    case (index)
      0: now = '{xlt_dram_ar_valid, xlt_dram_ar_ready, 256'(xlt_dram_ar)};
      1: now = '{xlt_dram_aw_valid, xlt_dram_aw_ready, 256'(xlt_dram_aw)};
      2: now = '{xlt_dram_w_valid, xlt_dram_w_ready, 256'(xlt_dram_w.data ^ 256'(xlt_dram_w.strb))};
      3: now = '{mshr_dram_ar_valid, mshr_dram_ar_ready, 256'(mshr_dram_ar)};
      4: now = '{mshr_dram_aw_valid, mshr_dram_aw_ready, 256'(mshr_dram_aw)};
      5: now = '{mshr_dram_w_valid, mshr_dram_w_ready, mshr_dram_w.data ^ 256'(mshr_dram_w.strb)};
      6: now = '{mshr_gtd_lookup_valid, mshr_gtd_lookup_ready, 256'(mshr_gtd_lookup)};
      7: now = '{mshr_sched_read_valid, mshr_sched_read_ready, 256'(mshr_sched_read)};
      8: now = '{mshr_alloc_wb_valid, mshr_alloc_wb_ready, 256'(mshr_alloc_wb)};
      default: now = '{xlt_cmd_release_valid, xlt_cmd_release_ready, 256'(xlt_cmd_release_slot)};
    endcase
    return now;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (channel_q[index]) channel_q[index] = '{0, 0, '0};
    end else begin
      for (int index = 0; index < 10; index++) begin
        channel_t now;
        now = channel_now(index);
        if (channel_q[index].valid && !channel_q[index].ready) begin
          if (!now.valid || now.payload != channel_q[index].payload) begin
            $error("handshake: %s dropped valid or changed its payload before ready",
                   channel_name[index]);
            errors++;
          end
        end
        channel_q[index] = now;
      end
    end
  end

  // TRACE
  bit trace_on;
  initial trace_on = $test$plusargs("trace");
  always @(posedge clk) begin
    if (rst_n && trace_on) begin
      if (alloc_xlt_release_valid && alloc_xlt_release_ready)
        $display(
            "%0d release in slot %0d fence %0d head %0d tail %0d",
            cycle,
            alloc_xlt_release.slot,
            alloc_xlt_release.fence,
            xlt_mshr_ring_head,
            xlt_mshr_ring_tail
        );
      if (xlt_cmd_release_valid && xlt_cmd_release_ready)
        $display(
            "%0d release out slot %0d head %0d tail %0d",
            cycle,
            xlt_cmd_release_slot,
            xlt_mshr_ring_head,
            xlt_mshr_ring_tail
        );
      if (xlt_alloc_rsp_valid)
        $display(
            "%0d cas rsp lpn %0d ok %0b fence %0d old %s head %0d tail %0d",
            cycle,
            xlt_alloc_rsp.lpn,
            xlt_alloc_rsp.cas_ok,
            xlt_alloc_rsp.fence,
            entry_text(
                xlt_alloc_rsp.entry
            ),
            xlt_mshr_ring_head,
            xlt_mshr_ring_tail
        );
      if (cmd_xlt_wbdone_valid) $display("%0d wbdone slot %0d", cycle, cmd_xlt_wbdone_slot);
      if (mshr_alloc_wb_valid && mshr_alloc_wb_ready)
        $display(
            "%0d write-back of map page %0d slot %0d", cycle, mshr_alloc_wb.mpn, mshr_alloc_wb.cslot
        );
      if (mshr_sched_read_valid && mshr_sched_read_ready)
        $display("%0d load ctx %0d dest %h", cycle, mshr_sched_read.ctx, mshr_sched_read.dest);
      if (xlt_cmd_rsp_valid && xlt_cmd_rsp.op == XOP_LOOKUP && xlt_cmd_rsp.entry.wb)
        $display(
            "%0d lookup rsp lpn %0d %s", cycle, xlt_cmd_rsp.lpn, entry_text(xlt_cmd_rsp.entry)
        );
    end
  end

  // HISTORY CHECK
  typedef struct {
    entry_t value;
    longint from_low;
    longint from_high;
  } link_t;

  // Checks every finished operation of a phase against the per-LPN history it implies.
  task automatic check_history(int at_phase, bit complete);
    int by_version[longint];
    int updates_of[longint][$];
    int lookups_of[longint][$];
    int cas_of_write[int];
    bit unfinished_update[longint];
    longint version;
    longint expect_version;
    longint min_answer;
    int first;
    int last;
    int checked_lookups;
    int skipped;
    first = phase_start_op[at_phase];
    last = at_phase + 1 < phase_start_op.size() ? phase_start_op[at_phase+1] : ops.size();
    checked_lookups = 0;
    skipped = 0;

    // VERSIONS
    for (int id = first; id < last; id++) begin
      if (!ops[id].done) begin
        if (ops[id].op != XOP_LOOKUP) unfinished_update[longint'(ops[id].lpn)] = 1;
        if (complete && ops[id].accepted >= 0) begin
          $error("history: %s accepted and never answered", op_text(id));
          errors++;
        end
        continue;
      end
      case (ops[id].op)
        XOP_WRITE, XOP_TRIM: begin
          version = longint'(ops[id].version);
          if (by_version.exists(version)) begin
            $error("version: %0d stamped twice (%s and %s)", version, op_text(by_version[version]),
                   op_text(id));
            errors++;
          end
          by_version[version] = id;
        end
        XOP_CAS: if (ops[id].link >= 0) cas_of_write[ops[id].link] = id;
        default: lookups_of[longint'(ops[id].lpn)].push_back(id);
      endcase
    end
    expect_version = 1;
    foreach (by_version[key]) begin
      if (complete && key != expect_version) begin
        $error("version: expected %0d next, found %0d (%s)", expect_version, key, op_text(
               by_version[key]));
        errors++;
      end
      expect_version = key + 1;
      updates_of[longint'(ops[by_version[key]].lpn)].push_back(by_version[key]);
    end
    min_answer = 64'h7FFF_FFFF_FFFF_FFFF;
    if (by_version.last(version)) begin
      do begin
        int id;
        id = by_version[version];
        if (min_answer < ops[id].accepted) begin
          $error("version: %s got version %0d above an update answered before it was accepted",
                 op_text(id), version);
          errors++;
        end
        if (ops[id].answered < min_answer) min_answer = ops[id].answered;
      end while (by_version.prev(
          version
      ));
    end

    // PER-LPN CHAIN
    foreach (lookups_of[lpn]) if (!updates_of.exists(lpn)) updates_of[lpn] = {};
    foreach (updates_of[lpn]) begin
      link_t chain[$];
      entry_t current;
      int event_index;
      unc_event_t events[$];
      bit lenient;
      lenient = !complete && unfinished_update.exists(lpn);
      foreach (unc_events[index]) begin
        if (unc_events[index].phase == at_phase && longint'(unc_events[index].mpn) == lpn >> 12)
          events.push_back(unc_events[index]);
      end
      current = phase_initial(at_phase, lpn);
      chain.push_back('{current, -1, -1});
      event_index = 0;
      foreach (updates_of[lpn][position]) begin
        int id;
        id = updates_of[lpn][position];
        while (event_index < events.size() && events[event_index].at < ops[id].answered) begin
          current = MM_ENTRY_UNC;
          chain.push_back('{current, events[event_index].at, events[event_index].at});
          event_index++;
        end
        if (ops[id].old != current) begin
          if (lenient) skipped++;
          else begin
            $error("history: %s returned old entry %s, the history gives %s", op_text(id),
                   entry_text(ops[id].old), entry_text(current));
            errors++;
          end
        end
        current = ops[id].value;
        chain.push_back('{current, ops[id].accepted, ops[id].answered});
        if (cas_of_write.exists(id)) begin
          int cas;
          cas = cas_of_write[id];
          if (ops[cas].cas_ok) begin
            if (ops[cas].old != ops[cas].expected) begin
              $error("cas: %s succeeded but returned old entry %s, expected %s", op_text(cas),
                     entry_text(ops[cas].old), entry_text(ops[cas].expected));
              errors++;
            end
            if (position + 1 < updates_of[lpn].size() &&
                ops[updates_of[lpn][position+1]].answered < ops[cas].accepted) begin
              $error("cas: %s succeeded after %s had already completed", op_text(cas), op_text(
                     updates_of[lpn][position+1]));
              errors++;
            end
            current = ops[cas].value;
            chain.push_back('{current, ops[cas].accepted, ops[cas].answered});
          end else begin
            if (ops[cas].old == ops[cas].expected) begin
              $error("cas: %s failed although the entry it read equalled the expected %s", op_text(
                     cas), entry_text(ops[cas].expected));
              errors++;
            end
            lookups_of[lpn].push_back(cas);
          end
        end
      end
      while (event_index < events.size()) begin
        current = MM_ENTRY_UNC;
        chain.push_back('{current, events[event_index].at, events[event_index].at});
        event_index++;
      end

      // LOOKUPS AND FAILED SWAPS AGAINST THE CHAIN
      foreach (lookups_of[lpn][index]) begin
        int id;
        bit found;
        id = lookups_of[lpn][index];
        found = 0;
        for (int position = 0; position < chain.size() && !found; position++) begin
          bit started;
          bit not_ended;
          started = position == 0 || chain[position].from_low <= ops[id].answered;
          not_ended = position + 1 == chain.size() ||
              chain[position+1].from_high >= ops[id].accepted;
          if (started && not_ended && chain[position].value == ops[id].old) found = 1;
        end
        checked_lookups++;
        if (!found) begin
          if (lenient) skipped++;
          else begin
            $error("history: %s returned %s, which the entry did not hold while it was in flight",
                   op_text(id), entry_text(ops[id].old));
            for (int position = 0; position < chain.size(); position++) begin
              $display("  history of lpn %0d: %s from %0d..%0d", lpn, entry_text(
                       chain[position].value), chain[position].from_low, chain[position].from_high);
            end
            errors++;
          end
        end
      end
    end
    $display("[%s] history of phase %0d: %0d operations, %0d lookups checked, %0d skipped", NAME,
             at_phase, last - first, checked_lookups, skipped);
  endtask

  // WAITS AND PHASES
  function automatic bit traffic_quiet();
    for (int requester = 0; requester < REQUESTERS; requester++) begin
      if (pending[requester].size() != 0 || outstanding[requester] != 0 || req_valid[requester])
        return 0;
    end
    return cas_todo.size() == 0 && release_todo.size() == 0 && !alloc_xlt_release_valid &&
        release_sent_cas.size() == 0 && wbdone_todo.size() == 0 && !wbdone_presented &&
        gtd_jobs.size() == 0 && flash_jobs.size() == 0 && u_dram.quiet();
  endfunction

  task automatic wait_quiet(longint limit, string what);
    longint start;
    start = cycle;
    while (!traffic_quiet()) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        $error("watchdog: %s not quiet after %0d cycles (pending %0d/%0d out %0d/%0d cas %0d %s",
               what, limit, pending[CMD].size(), pending[ALLOC].size(), outstanding[CMD],
               outstanding[ALLOC], cas_todo.size(),
               $sformatf("releases %0d/%0d left %0d wbdone %0d flash %0d gtd %0d dram %0b)",
                         release_todo.size(), release_sent_cas.size(), releases_seen,
                         wbdone_todo.size(), flash_jobs.size(), gtd_jobs.size(), u_dram.quiet()));
        errors++;
        break;
      end
    end
    repeat (20) @(posedge clk);
  endtask

  task automatic wait_op(int id, longint limit = 20000);
    longint start;
    start = cycle;
    while (!ops[id].done) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        $error("watchdog: %s not answered after %0d cycles", op_text(id), limit);
        errors++;
        break;
      end
    end
  endtask

  task automatic wait_writebacks(longint limit);
    longint start;
    start = cycle;
    while (wb_jobs.size() != 0) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        $error("watchdog: %0d write-backs still open after %0d cycles", wb_jobs.size(), limit);
        errors++;
        break;
      end
    end
  endtask

  // Final checks of a phase that ran to quiet.
  task automatic close_phase();
    int open_deltas;
    wait_quiet(200000, "phase end");
    check_history(phase, 1);
    open_deltas = 0;
    foreach (delta_balance[key]) begin
      if (delta_balance[key] != 0) begin
        if (open_deltas < 8) begin
          $error("delta: %s %s %0d times", key, delta_balance[key] > 0 ? "missing" : "unexpected",
                 delta_balance[key] > 0 ? delta_balance[key] : -delta_balance[key]);
        end
        open_deltas++;
      end
    end
    if (open_deltas != 0) errors++;
    if (stat_hits + stat_misses != accepted_requests) begin
      $error("stat: %0d hits and %0d misses counted for %0d accepted requests", stat_hits,
             stat_misses, accepted_requests);
      errors++;
    end
    if (stat_writebacks != wb_accepted) begin
      $error("stat: %0d write-backs counted, %0d handed over", stat_writebacks, wb_accepted);
      errors++;
    end
    if (irq_map_unc != unc_reads) begin
      $error("irq: map_unc raised %0d times for %0d uncorrectable loads", irq_map_unc, unc_reads);
      errors++;
    end
    if (releases_seen != releases_expected) begin
      $error("release: %0d releases sent, %0d left", releases_expected, releases_seen);
      errors++;
    end
    foreach (wb_records[slot]) begin
      if (wb_records[slot] != 0) begin
        $error("release: slot %0d still has %0d records", slot, wb_records[slot]);
        errors++;
      end
    end
    $display("[%s] phase %0d closed at cycle %0d: %0d hits %0d misses %0d write-backs %0d loads",
             NAME, phase, cycle, stat_hits, stat_misses, wb_accepted, flash_reads);
  endtask

  function automatic void new_phase_counters();
    stat_hits = 0;
    stat_misses = 0;
    stat_writebacks = 0;
    irq_map_unc = 0;
    accepted_requests = 0;
    wb_accepted = 0;
    unc_reads = 0;
    releases_expected = 0;
    releases_seen = 0;
    delta_balance.delete();
    slot_released.delete();
    free_slots.delete();
    for (int index = 0; index < wb_slot_count; index++) free_slots.push_back(slot_base + index);
    phase_start_op.push_back(ops.size());
    foreach (directory[mpn]) directory_at_phase[phase][mpn] = directory[mpn];
    if (!directory_at_phase.exists(phase)) directory_at_phase[phase][-1] = 0;
  endfunction

  task automatic reset_block(int low_cycles);
    rst_n = 0;
    repeat (low_cycles) @(posedge clk);
    #0.2 rst_n = 1;
  endtask

  task automatic wait_sweep();
    longint start;
    start = cycle;
    while (!(xlt_csr_init_done && mshr_csr_init_done)) begin
      @(posedge clk);
      if (cycle - start > 200000) begin
        $error("watchdog: sweep not done after %0d cycles", cycle - start);
        errors++;
        break;
      end
    end
  endtask

  // RANDOM TRAFFIC
  int traffic_pages = 64;
  int traffic_lpns = 16;
  int traffic_lookup = 60;
  int traffic_write = 30;
  int gc_percent = 2;
  int first_page = 0;

  function automatic longint random_lpn();
    longint mpn;
    mpn = (first_page + longint'($urandom % traffic_pages)) % MAP_PAGES;
    return mpn * 4096 + longint'(mix(32'(mpn)) % 3000) + longint'($urandom % traffic_lpns);
  endfunction

  task automatic random_traffic(int count);
    int issued;
    issued = 0;
    while (issued < count) begin
      if (pending[CMD].size() < 8) begin
        int choice;
        longint lpn;
        choice = int'($urandom % 100);
        lpn = random_lpn();
        if (choice < traffic_lookup) void'(issue(CMD, XOP_LOOKUP, lpn));
        else if (choice < traffic_lookup + traffic_write) void'(issue_write(CMD, lpn));
        else void'(issue(CMD, XOP_TRIM, lpn));
        if (($urandom % 100) < gc_percent) void'(issue(GC, XOP_LOOKUP, random_lpn()));
        issued++;
      end else begin
        @(posedge clk);
      end
    end
  endtask

  // SET DISCOVERY
  // The set of a map page is learned from the slot its load lands in.
  int set_pages[int][$];

  task automatic discover_sets(int pages, int start_page);
    int batch[$];
    int mpn;
    mpn = start_page;
    set_pages.delete();
    while (pages > 0) begin
      if (mpn >= MAP_PAGES) begin
        $error("setup: set discovery ran past the last map page");
        errors++;
        break;
      end
      if (!never_written(mpn)) begin
        void'(issue(CMD, XOP_LOOKUP, longint'(mpn) * 4096));
        batch.push_back(mpn);
        pages--;
      end
      mpn++;
      if (batch.size() == 128 || pages == 0) begin
        wait_quiet(100000, "set discovery");
        foreach (batch[index]) begin
          if (page_slot.exists(batch[index]))
            set_pages[page_slot[batch[index]]/MM_CACHE_WAYS].push_back(batch[index]);
        end
        batch.delete();
      end
    end
  endtask

  function automatic int fullest_set();
    int best;
    int best_count;
    best = -1;
    best_count = 0;
    foreach (set_pages[set]) begin
      if (set_pages[set].size() > best_count) begin
        best = set;
        best_count = set_pages[set].size();
      end
    end
    return best;
  endfunction

  // DIRECTED HELPERS
  function automatic longint page_lpn(int mpn, int index);
    return longint'(mpn) * 4096 + index;
  endfunction

  task automatic lookup_wait(longint lpn, int requester = CMD);
    int id;
    id = issue(requester, XOP_LOOKUP, lpn);
    wait_op(id);
  endtask

  task automatic write_wait(longint lpn);
    int id;
    id = issue_write(CMD, lpn);
    wait_op(id);
  endtask

  // Makes ways dirty by writing one entry of each page.
  task automatic dirty_pages(int pages[$]);
    int ids[$];
    foreach (pages[index]) ids.push_back(issue_write(CMD, page_lpn(pages[index], 5)));
    foreach (ids[index]) wait_op(ids[index]);
  endtask

  task automatic expect_true(bit condition, string message);
    if (!condition) begin
      $error("%s", message);
      errors++;
    end
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  function automatic longint slot_base_address(int slot);
    return longint'(CACHE_BASE) + longint'(slot) * SLOT_BYTES;
  endfunction

  // TESTS
  `include "xref_tests.svh"

endmodule
