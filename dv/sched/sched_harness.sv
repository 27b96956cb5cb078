// mm_sched with models of its requesters, mm_blk, mm_alloc and the flash back end.
module sched_harness
  import mm_pkg::*;
#(
    parameter int unsigned CHANNELS = 16,
    parameter int unsigned WAYS = 8,
    parameter int unsigned PLANES = 4,
    parameter int unsigned PAGES_PER_BLOCK = 256,
    parameter int unsigned POOL_ENTRIES = 1024,
    parameter int unsigned CONTEXTS = 1024
) (
    input logic clk,
    input logic active,
    output logic finished,
    output int unsigned errors
);

  localparam int unsigned DIES = CHANNELS * WAYS;
  localparam int unsigned PLANE_BITS = $clog2(PLANES);
  localparam int unsigned DIE_BITS = $clog2(DIES);
  localparam int unsigned PAGE_BITS = $clog2(PAGES_PER_BLOCK);
  localparam int unsigned LOW_BITS = MM_SLOT_W + PLANE_BITS + DIE_BITS + PAGE_BITS;
  localparam int unsigned SB_BITS = (MM_PPA_W - LOW_BITS < MM_SB_W) ? MM_PPA_W - LOW_BITS : MM_SB_W;
  localparam int unsigned BEATS = PLANES * 4;
  localparam int unsigned PROGRAM_IDS = 1 << MM_PROG_W;
  localparam int unsigned READ_SLOTS = 16;
  localparam int unsigned PROGRAM_SLOTS = 2;

  // A read accepted at cycle a is in the class copy that a dequeue at a+3 uses, and a dequeue at
  // d sends its block request at d+3, so a program whose block request leaves at t had its class
  // fixed after any read accepted by t-6.
  localparam int unsigned ORDER_LATENCY = 6;

  localparam int KIND_HOST_READ = 0;
  localparam int KIND_MAP_READ = 1;
  localparam int KIND_PROGRAM = 2;
  localparam int KIND_GC_READ = 3;
  localparam int KIND_ERASE = 4;

  // Throttle phases: free count, which program kinds are offered, and whether map programs join
  localparam int PHASES = 8;
  localparam int SETTLE_CYCLES = 300;
  localparam int THROTTLE_DEPTH = 8;  // waiting host and GC operations kept on each die
  localparam int unsigned PHASE_FREE[PHASES] = '{100, 40, 24, 23, 9, 8, 8, 100};
  localparam bit PHASE_HOST[PHASES] = '{1, 1, 1, 1, 1, 1, 1, 0};
  localparam bit PHASE_GC[PHASES] = '{1, 1, 1, 1, 1, 1, 0, 1};
  localparam bit PHASE_MAP[PHASES] = '{0, 0, 0, 0, 0, 1, 0, 0};

  // DUT
  logic                                rst_n;
  cfg_t                                cfg;
  logic                                m_fw_tvalid;
  logic                                m_fw_tready;
  logic             [           127:0] m_fw_tdata;
  logic                                m_fw_tlast;
  logic             [MM_CHANNEL_W-1:0] m_fw_tdest;
  logic                                s_fs_tvalid;
  logic                                s_fs_tready;
  logic             [           127:0] s_fs_tdata;
  logic                                cmd_sched_read_valid;
  logic                                cmd_sched_read_ready;
  flash_read_t                         cmd_sched_read;
  logic                                sched_cmd_read_done_valid;
  flash_read_done_t                    sched_cmd_read_done;
  logic                                mshr_sched_read_valid;
  logic                                mshr_sched_read_ready;
  flash_read_t                         mshr_sched_read;
  logic                                sched_mshr_read_done_valid;
  flash_read_done_t                    sched_mshr_read_done;
  logic                                gc_sched_read_valid;
  logic                                gc_sched_read_ready;
  flash_read_t                         gc_sched_read;
  logic                                sched_gc_read_done_valid;
  flash_read_done_t                    sched_gc_read_done;
  logic                                gc_sched_erase_valid;
  logic                                gc_sched_erase_ready;
  erase_req_t                          gc_sched_erase;
  logic                                sched_gc_erase_done_valid;
  erase_done_t                         sched_gc_erase_done;
  logic                                alloc_sched_prog_valid;
  logic                                alloc_sched_prog_ready;
  prog_req_t                           alloc_sched_prog;
  logic                                sched_alloc_beat_req_valid;
  logic                                sched_alloc_beat_req_ready;
  prog_beat_req_t                      sched_alloc_beat_req;
  logic                                alloc_sched_beat_valid;
  prog_beat_t                          alloc_sched_beat;
  logic                                sched_alloc_prog_done_valid;
  prog_done_t                          sched_alloc_prog_done;
  logic                                sched_blk_pblock_req_valid;
  logic                                sched_blk_pblock_req_ready;
  pblock_req_t                         sched_blk_pblock_req;
  logic                                blk_sched_pblock_rsp_valid;
  pblock_rsp_t                         blk_sched_pblock_rsp;
  logic             [       MM_SB_W:0] blk_sched_free_count;
  stat_t                               sched_csr_stat;
  irq_event_t                          sched_csr_irq;
  logic                                sched_csr_init_done;

  mm_sched #(
      .CHANNELS       (CHANNELS),
      .WAYS           (WAYS),
      .PLANES         (PLANES),
      .PAGES_PER_BLOCK(PAGES_PER_BLOCK),
      .POOL_ENTRIES   (POOL_ENTRIES),
      .CONTEXTS       (CONTEXTS),
      .READ_SLOTS     (READ_SLOTS),
      .PROGRAM_SLOTS  (PROGRAM_SLOTS)
  ) u_dut (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .cfg                        (cfg),
      .m_fw_tvalid                (m_fw_tvalid),
      .m_fw_tready                (m_fw_tready),
      .m_fw_tdata                 (m_fw_tdata),
      .m_fw_tlast                 (m_fw_tlast),
      .m_fw_tdest                 (m_fw_tdest),
      .s_fs_tvalid                (s_fs_tvalid),
      .s_fs_tready                (s_fs_tready),
      .s_fs_tdata                 (s_fs_tdata),
      .cmd_sched_read_valid       (cmd_sched_read_valid),
      .cmd_sched_read_ready       (cmd_sched_read_ready),
      .cmd_sched_read             (cmd_sched_read),
      .sched_cmd_read_done_valid  (sched_cmd_read_done_valid),
      .sched_cmd_read_done        (sched_cmd_read_done),
      .mshr_sched_read_valid      (mshr_sched_read_valid),
      .mshr_sched_read_ready      (mshr_sched_read_ready),
      .mshr_sched_read            (mshr_sched_read),
      .sched_mshr_read_done_valid (sched_mshr_read_done_valid),
      .sched_mshr_read_done       (sched_mshr_read_done),
      .gc_sched_read_valid        (gc_sched_read_valid),
      .gc_sched_read_ready        (gc_sched_read_ready),
      .gc_sched_read              (gc_sched_read),
      .sched_gc_read_done_valid   (sched_gc_read_done_valid),
      .sched_gc_read_done         (sched_gc_read_done),
      .gc_sched_erase_valid       (gc_sched_erase_valid),
      .gc_sched_erase_ready       (gc_sched_erase_ready),
      .gc_sched_erase             (gc_sched_erase),
      .sched_gc_erase_done_valid  (sched_gc_erase_done_valid),
      .sched_gc_erase_done        (sched_gc_erase_done),
      .alloc_sched_prog_valid     (alloc_sched_prog_valid),
      .alloc_sched_prog_ready     (alloc_sched_prog_ready),
      .alloc_sched_prog           (alloc_sched_prog),
      .sched_alloc_beat_req_valid (sched_alloc_beat_req_valid),
      .sched_alloc_beat_req_ready (sched_alloc_beat_req_ready),
      .sched_alloc_beat_req       (sched_alloc_beat_req),
      .alloc_sched_beat_valid     (alloc_sched_beat_valid),
      .alloc_sched_beat           (alloc_sched_beat),
      .sched_alloc_prog_done_valid(sched_alloc_prog_done_valid),
      .sched_alloc_prog_done      (sched_alloc_prog_done),
      .sched_blk_pblock_req_valid (sched_blk_pblock_req_valid),
      .sched_blk_pblock_req_ready (sched_blk_pblock_req_ready),
      .sched_blk_pblock_req       (sched_blk_pblock_req),
      .blk_sched_pblock_rsp_valid (blk_sched_pblock_rsp_valid),
      .blk_sched_pblock_rsp       (blk_sched_pblock_rsp),
      .blk_sched_free_count       (blk_sched_free_count),
      .rebuild_sched_table        (1'b0),
      .sched_csr_stat             (sched_csr_stat),
      .sched_csr_irq              (sched_csr_irq),
      .sched_csr_init_done        (sched_csr_init_done)
  );

  // TEST KNOBS
  int unsigned cycles;
  int unsigned die_cap;
  int unsigned cmd_rate;  // percent of cycles a new request appears
  int unsigned mshr_rate;
  int unsigned prog_rate;
  int unsigned gc_read_rate;
  int unsigned erase_rate;
  int unsigned map_rate;  // throttle test: map programs in the phase that offers them
  int unsigned free_count;
  int unsigned free_low;
  int unsigned free_critical;
  int unsigned phase_cycles;
  int unsigned max_read_wait;  // nonzero: cycles a read may wait from acceptance to issue
  longint unsigned longest_read_wait;
  int unsigned fw_ready_rate;
  int unsigned blk_ready_rate;
  int unsigned beat_ready_rate;
  int unsigned hot_dies;  // nonzero: requests go to this many dies only
  int unsigned stall_from;  // flash work port held not ready in [stall_from, stall_to)
  int unsigned stall_to;
  int unsigned reset_at;
  int unsigned remap_rate;  // percent of (superblock, die, plane) blocks remapped
  int unsigned max_wait;  // nonzero: cycles a request may wait from acceptance to issue
  longint unsigned longest_wait;
  int unsigned stray_rate;  // percent of idle status cycles that carry an op id not in flight
  bit order_check;
  bit expect_full;
  bit throttle;
  bit read_share_check;

  // REFERENCE RECORDS
  typedef struct {
    int kind;
    ctx_t ctx;
    prog_id_t prog;
    int unsigned stream;
    int unsigned sb;
    int unsigned page;
    int unsigned die;
    int unsigned plane;
    int unsigned slot;
    bit whole_page;
    logic [3:0] plane_mask;
    frame_t dest;
    longint unsigned accept_cycle;
    longint unsigned block_cycle;
    bit accepted;
    bit issued;
    bit done;
    bit abandoned;
  } request_t;

  request_t requests[$];

  typedef struct {
    int unsigned seq;
    longint unsigned due;
  } timed_t;

  typedef struct {
    int unsigned seq;
    op_id_t op_id;
    longint unsigned due;
  } flash_op_t;

  typedef struct {
    int unsigned seq;
    fs_status_e status;
    logic [3:0] fail_mask;
    token_t token;
    longint unsigned sent;
  } expected_done_t;

  longint unsigned cycle;
  int unsigned epoch_first;  // first request of the current reset epoch

  // Driver state
  bit cmd_busy;
  int unsigned cmd_seq;
  bit mshr_busy;
  int unsigned mshr_seq;
  bit prog_busy;
  int unsigned prog_seq;
  bit gc_read_busy;
  int unsigned gc_read_seq;
  bit erase_busy;
  int unsigned erase_seq;
  int unsigned erases_made;
  bit prog_id_used[PROGRAM_IDS];
  int unsigned prog_owner[PROGRAM_IDS];
  bit saw_input_stall;
  int unsigned input_stall_run;

  // Programs of one die and one program queue, in acceptance order (hot and cold share a queue)
  int unsigned program_order[int unsigned][$];
  int unsigned programs_in_order;

  function automatic int unsigned program_queue(int unsigned die, int unsigned stream);
    return die * 4 + ((stream == STREAM_COLD) ? STREAM_HOT : stream);
  endfunction

  // Neighbour model state
  pblock_req_t block_pending[$];
  longint unsigned block_due[$];
  longint unsigned block_seen_cycle[op_id_t];
  pblock_req_t block_seen[op_id_t];
  prog_beat_req_t beat_pending[$];
  longint unsigned beat_due[$];
  int unsigned beat_requested[PROGRAM_IDS];
  int unsigned op_owner[op_id_t];
  flash_op_t flash_pending[$];
  longint unsigned die_free_at[DIES];
  int unsigned die_outstanding[DIES];
  bit status_busy;
  bit status_stray;
  int unsigned strays_sent;
  fs_desc_t status_desc;
  int unsigned status_seq;
  expected_done_t expect_cmd[$];
  expected_done_t expect_mshr[$];
  expected_done_t expect_prog[$];
  expected_done_t expect_gc_read[$];
  expected_done_t expect_erase[$];

  // Stream reassembly
  bit packet_open;
  fw_hdr_t packet_header;
  int unsigned packet_beats;
  int unsigned packet_seq;
  bit packet_known;

  // Counters
  int unsigned read_headers;
  int unsigned flash_read_stats;
  int unsigned program_fails_sent;
  int unsigned program_fail_irqs;
  int unsigned erase_fail_irqs;
  int unsigned erase_fails_sent;
  int unsigned erase_headers;

  // Throttle measurement
  int unsigned phase;
  longint unsigned phase_start[PHASES];
  longint unsigned phase_count_from[PHASES];
  int unsigned phase_host[PHASES];
  int unsigned phase_gc[PHASES];
  int unsigned phase_map[PHASES];
  int unsigned phase_map_offered[PHASES];
  int unsigned host_waiting[DIES];
  int unsigned gc_waiting[DIES];
  int unsigned throttle_die;
  bit throttle_gc_turn;
  int unsigned completed;
  longint unsigned first_read_cycle;
  longint unsigned last_read_cycle;

  // HELPERS
  function automatic int unsigned random_below(int unsigned limit);
    return (limit == 0) ? 0 : $urandom % limit;
  endfunction

  function automatic bit chance(int unsigned percent);
    return random_below(100) < percent;
  endfunction

  function automatic ppa_t compose_ppa(int unsigned sb, int unsigned page, int unsigned die,
                                       int unsigned plane, int unsigned slot);
    longint unsigned value;
    value = sb;
    value = (value << PAGE_BITS) | page;
    value = (value << DIE_BITS) | die;
    value = (value << PLANE_BITS) | plane;
    value = (value << MM_SLOT_W) | slot;
    return ppa_t'(value);
  endfunction

  function automatic int unsigned mix(int unsigned a, int unsigned b, int unsigned c);
    int unsigned h;
    h = a * 32'h9E37_79B1;
    h = h ^ (b * 32'h85EB_CA6B) ^ (c * 32'hC2B2_AE35);
    h = h ^ (h >> 15);
    return h;
  endfunction

  // Some blocks are remapped from a switch page on, and those cost a long lookup.
  function automatic bit block_remapped(int unsigned sb, int unsigned die, int unsigned plane,
                                        int unsigned page);
    int unsigned h;
    h = mix(sb, die, plane);
    return ((h >> 7) % 100 < remap_rate) && (page >= (h >> 11) % PAGES_PER_BLOCK);
  endfunction

  function automatic pblock_t expected_block(int unsigned sb, int unsigned die, int unsigned plane,
                                             int unsigned page);
    if (plane >= PLANES) return '0;
    if (block_remapped(sb, die, plane, page))
      return pblock_t'(13'h1000 | (mix(sb, die, plane) & 12'hFFF));
    return pblock_t'(sb);
  endfunction

  function automatic fw_slot_t expected_beat(int unsigned seq, int unsigned beat);
    fw_slot_t slot;
    slot = '0;
    slot.source = frame_t'(mix(seq, beat, 7));
    slot.token.kind = token_kind_e'(beat % 4);
    slot.token.id = MM_LPN_W'(seq);
    slot.token.version = version_t'(seq * 32 + beat);
    return slot;
  endfunction

  function automatic int unsigned pick_die();
    if (hot_dies != 0) return random_below(hot_dies);
    return random_below(DIES);
  endfunction

  task automatic fail(string message);
    errors++;
    $error("[%0d x %0d] cycle %0d: %s", CHANNELS, WAYS, cycle, message);
  endtask

  function automatic bit is_read(int kind);
    return kind inside {KIND_HOST_READ, KIND_MAP_READ, KIND_GC_READ};
  endfunction

  // Host programs (hot and cold streams) against GC work (GC-stream programs and erases)
  function automatic bit is_host_program(request_t request);
    return request.kind == KIND_PROGRAM && request.stream inside {STREAM_HOT, STREAM_COLD};
  endfunction

  function automatic bit is_gc_work(request_t request);
    return request.kind == KIND_ERASE || (request.kind == KIND_PROGRAM &&
        request.stream == STREAM_GC);
  endfunction

  // GC share in eighths from the watermark rules, written apart from the design
  function automatic int unsigned expected_share(int unsigned free, int unsigned low,
                                                 int unsigned critical);
    int unsigned midpoint;
    midpoint = (low + critical) / 2;
    if (free <= critical) return 8;
    if (free > low) return 2;
    if (free >= midpoint) return 4;
    return 6;
  endfunction

  function automatic request_t new_read(int kind);
    request_t request;
    request = '{default: 0};
    request.kind = kind;
    request.sb = random_below(1 << SB_BITS);
    request.page = random_below(PAGES_PER_BLOCK);
    request.die = pick_die();
    request.plane = random_below(PLANES);
    request.slot = random_below(4);
    request.whole_page = (kind == KIND_MAP_READ) ? 1'b1 : chance((kind == KIND_GC_READ) ? 50 : 10);
    request.dest = frame_t'(requests.size() + 1);
    request.ctx = ctx_t'(requests.size() * 7 + kind);
    return request;
  endfunction

  // The superblock of an erase is unique among the erases in flight, which names its request
  // when the descriptor comes out.
  function automatic request_t new_erase(int unsigned die);
    request_t request;
    request = '{default: 0};
    request.kind = KIND_ERASE;
    request.sb = erases_made % (1 << SB_BITS);
    request.die = die;
    request.plane_mask = 4'(1 + random_below((1 << PLANES) - 1));
    request.ctx = ctx_t'(requests.size() * 7 + KIND_ERASE);
    erases_made++;
    return request;
  endfunction

  // RESET OF THE MODELS
  task automatic clear_models();
    for (int seq = epoch_first; seq < requests.size(); seq++) begin
      if (!requests[seq].done) requests[seq].abandoned = 1'b1;
    end
    epoch_first = requests.size();
    program_order.delete();
    cmd_busy = 0;
    mshr_busy = 0;
    prog_busy = 0;
    gc_read_busy = 0;
    erase_busy = 0;
    for (int die = 0; die < DIES; die++) begin
      host_waiting[die] = 0;
      gc_waiting[die]   = 0;
    end
    for (int id = 0; id < PROGRAM_IDS; id++) begin
      prog_id_used[id]   = 0;
      beat_requested[id] = 0;
    end
    block_pending.delete();
    block_due.delete();
    block_seen.delete();
    block_seen_cycle.delete();
    beat_pending.delete();
    beat_due.delete();
    op_owner.delete();
    flash_pending.delete();
    for (int die = 0; die < DIES; die++) begin
      die_free_at[die] = 0;
      die_outstanding[die] = 0;
    end
    status_busy  = 0;
    status_stray = 0;
    expect_cmd.delete();
    expect_mshr.delete();
    expect_prog.delete();
    expect_gc_read.delete();
    expect_erase.delete();
    packet_open = 0;
    cmd_sched_read_valid <= 1'b0;
    mshr_sched_read_valid <= 1'b0;
    alloc_sched_prog_valid <= 1'b0;
    gc_sched_read_valid <= 1'b0;
    gc_sched_erase_valid <= 1'b0;
    alloc_sched_beat_valid <= 1'b0;
    blk_sched_pblock_rsp_valid <= 1'b0;
    s_fs_tvalid <= 1'b0;
  endtask

  // REQUEST DRIVERS
  task automatic drive_requests(bit generate_new);
    flash_read_t read;
    prog_req_t prog;
    request_t request;

    // Handshakes seen at this edge
    if (cmd_busy && cmd_sched_read_valid && cmd_sched_read_ready) begin
      requests[cmd_seq].accepted = 1;
      requests[cmd_seq].accept_cycle = cycle;
      cmd_busy = 0;
    end
    if (mshr_busy && mshr_sched_read_valid && mshr_sched_read_ready) begin
      requests[mshr_seq].accepted = 1;
      requests[mshr_seq].accept_cycle = cycle;
      mshr_busy = 0;
    end
    if (prog_busy && alloc_sched_prog_valid && alloc_sched_prog_ready) begin
      requests[prog_seq].accepted = 1;
      requests[prog_seq].accept_cycle = cycle;
      program_order[program_queue(requests[prog_seq].die, requests[prog_seq].stream)].push_back(
          prog_seq);
      prog_busy = 0;
    end
    if (gc_read_busy && gc_sched_read_valid && gc_sched_read_ready) begin
      requests[gc_read_seq].accepted = 1;
      requests[gc_read_seq].accept_cycle = cycle;
      gc_read_busy = 0;
    end
    if (erase_busy && gc_sched_erase_valid && gc_sched_erase_ready) begin
      requests[erase_seq].accepted = 1;
      requests[erase_seq].accept_cycle = cycle;
      erase_busy = 0;
    end

    if ((cmd_busy && !cmd_sched_read_ready) || (prog_busy && !alloc_sched_prog_ready)) begin
      if (sched_csr_init_done) input_stall_run++;
      if (input_stall_run > 50) saw_input_stall = 1;
    end else begin
      input_stall_run = 0;
    end

    // New requests
    if (!cmd_busy && generate_new && chance(cmd_rate)) begin
      request = new_read(KIND_HOST_READ);
      cmd_seq = requests.size();
      requests.push_back(request);
      read = '0;
      read.ctx = request.ctx;
      read.ppa = compose_ppa(request.sb, request.page, request.die, request.plane, request.slot);
      read.dest = request.dest;
      read.epoch = epoch_t'(random_below(4));
      read.whole_page = request.whole_page;
      cmd_sched_read <= read;
      cmd_busy = 1;
    end
    if (!mshr_busy && generate_new && chance(mshr_rate)) begin
      request  = new_read(KIND_MAP_READ);
      mshr_seq = requests.size();
      requests.push_back(request);
      read = '0;
      read.ctx = request.ctx;
      read.ppa = compose_ppa(request.sb, request.page, request.die, request.plane, request.slot);
      read.dest = request.dest;
      read.whole_page = request.whole_page;
      mshr_sched_read <= read;
      mshr_busy = 1;
    end
    if (!gc_read_busy && generate_new && chance(gc_read_rate)) begin
      request = new_read(KIND_GC_READ);
      gc_read_seq = requests.size();
      requests.push_back(request);
      read = '0;
      read.ctx = request.ctx;
      read.ppa = compose_ppa(
          request.sb,
          request.page,
          request.die,
          request.plane,
          request.whole_page ? 0 : request.slot
      );
      read.dest = request.dest;
      read.whole_page = request.whole_page;
      if (request.whole_page) requests[gc_read_seq].slot = 0;
      gc_sched_read <= read;
      gc_read_busy = 1;
    end
    if (!erase_busy && generate_new && !throttle && chance(erase_rate)) begin
      request = new_erase(pick_die());
      push_erase(request);
    end
    if (throttle) begin
      if (generate_new) drive_throttle();
    end else if (!prog_busy && generate_new && chance(prog_rate)) begin
      int unsigned id;
      id = random_below(PROGRAM_IDS);
      if (!prog_id_used[id]) begin
        request = '{default: 0};
        request.kind = KIND_PROGRAM;
        request.prog = prog_id_t'(id);
        request.stream = random_below(4);
        request.sb = random_below(1 << SB_BITS);
        request.page = random_below(PAGES_PER_BLOCK);
        request.die = pick_die();
        prog_seq = requests.size();
        requests.push_back(request);
        prog_id_used[id] = 1;
        prog_owner[id] = prog_seq;
        beat_requested[id] = 0;
        prog = '0;
        prog.prog = request.prog;
        prog.stream = stream_e'(request.stream);
        prog.sb = sb_t'(request.sb);
        prog.page = page_t'(request.page);
        prog.die = die_t'(request.die);
        prog.plane_mask = 4'((1 << PLANES) - 1);
        alloc_sched_prog <= prog;
        prog_busy = 1;
      end
    end
    cmd_sched_read_valid   <= cmd_busy;
    mshr_sched_read_valid  <= mshr_busy;
    alloc_sched_prog_valid <= prog_busy;
    gc_sched_read_valid    <= gc_read_busy;
    gc_sched_erase_valid   <= erase_busy;
  endtask

  task automatic push_erase(request_t request);
    erase_req_t erase;
    erase_seq = requests.size();
    requests.push_back(request);
    erase = '0;
    erase.ctx = request.ctx;
    erase.sb = sb_t'(request.sb);
    erase.die = die_t'(request.die);
    erase.plane_mask = request.plane_mask;
    gc_sched_erase <= erase;
    erase_busy = 1;
  endtask

  task automatic push_program(int unsigned stream, int unsigned die);
    int unsigned id;
    request_t request;
    prog_req_t prog;
    id = random_below(PROGRAM_IDS);
    if (prog_id_used[id]) return;
    request = '{default: 0};
    request.kind = KIND_PROGRAM;
    request.prog = prog_id_t'(id);
    request.stream = stream;
    request.sb = random_below(1 << SB_BITS);
    request.page = random_below(PAGES_PER_BLOCK);
    request.die = die;
    prog_seq = requests.size();
    requests.push_back(request);
    prog_id_used[id] = 1;
    prog_owner[id] = prog_seq;
    beat_requested[id] = 0;
    prog = '0;
    prog.prog = request.prog;
    prog.stream = stream_e'(request.stream);
    prog.sb = sb_t'(request.sb);
    prog.page = page_t'(request.page);
    prog.die = die_t'(request.die);
    prog.plane_mask = 4'((1 << PLANES) - 1);
    alloc_sched_prog <= prog;
    prog_busy = 1;
  endtask

  // Keeps THROTTLE_DEPTH host programs and THROTTLE_DEPTH GC operations waiting on every hot die
  // while the phase offers them, and adds map programs where the phase asks for them.
  task automatic drive_throttle();
    int unsigned die;
    if (!prog_busy && PHASE_MAP[phase] && chance(map_rate)) begin
      push_program(STREAM_MAP, pick_die());
      if (prog_busy) phase_map_offered[phase]++;
    end
    if (!prog_busy) begin
      die = throttle_die;
      if (throttle_gc_turn && PHASE_GC[phase] && gc_waiting[die] < THROTTLE_DEPTH) begin
        push_program(STREAM_GC, die);
        if (prog_busy) gc_waiting[die]++;
      end else if (!throttle_gc_turn && PHASE_HOST[phase] && host_waiting[die] < THROTTLE_DEPTH) begin
        push_program(chance(50) ? STREAM_HOT : STREAM_COLD, die);
        if (prog_busy) host_waiting[die]++;
      end
      throttle_gc_turn = !throttle_gc_turn;
      if (!throttle_gc_turn) throttle_die = (throttle_die + 1) % hot_dies;
    end
    if (!erase_busy && PHASE_GC[phase] && chance(30)) begin
      die = pick_die();
      if (gc_waiting[die] < THROTTLE_DEPTH) begin
        push_erase(new_erase(die));
        gc_waiting[die]++;
      end
    end
  endtask

  // BLOCK LOOKUP MODEL
  task automatic model_blocks();
    pblock_req_t request;
    pblock_rsp_t response;
    bit remapped;
    int found;

    if (sched_blk_pblock_req_valid && sched_blk_pblock_req_ready) begin
      request = sched_blk_pblock_req;
      if (block_seen.exists(request.tag))
        fail($sformatf("block request tag %0d reused", request.tag));
      block_seen[request.tag] = request;
      block_seen_cycle[request.tag] = cycle;
      remapped = 0;
      for (int plane = 0; plane < PLANES; plane++) begin
        remapped |= block_remapped(request.sb, request.die, plane, request.page);
      end
      block_pending.push_back(request);
      block_due.push_back(cycle + (remapped ? 40 + random_below(80) : 1 + random_below(6)));
    end

    found = -1;
    for (int index = 0; index < block_pending.size(); index++) begin
      if (block_due[index] <= cycle) begin
        found = index;
        break;
      end
    end
    if (found >= 0) begin
      request = block_pending[found];
      response.tag = request.tag;
      for (int plane = 0; plane < 4; plane++) begin
        response.block[plane] = expected_block(request.sb, request.die, plane, request.page);
      end
      blk_sched_pblock_rsp <= response;
      blk_sched_pblock_rsp_valid <= 1'b1;
      block_pending.delete(found);
      block_due.delete(found);
    end else begin
      blk_sched_pblock_rsp_valid <= 1'b0;
    end
    sched_blk_pblock_req_ready <= chance(blk_ready_rate);
  endtask

  // SLOT BEAT MODEL
  task automatic model_beats();
    prog_beat_req_t request;
    prog_beat_t beat;
    int found;

    if (sched_alloc_beat_req_valid && sched_alloc_beat_req_ready) begin
      request = sched_alloc_beat_req;
      if (!prog_id_used[request.prog]) begin
        fail($sformatf("beat request for idle program id %0d", request.prog));
      end else if (request.beat != MM_BEAT_W'(beat_requested[request.prog])) begin
        fail($sformatf(
             "program %0d beat %0d requested, expected %0d",
             request.prog,
             request.beat,
             beat_requested[request.prog]
             ));
      end
      beat_requested[request.prog]++;
      beat_pending.push_back(request);
      beat_due.push_back(cycle + 1 + random_below(6));
    end

    found = -1;
    for (int index = 0; index < beat_pending.size(); index++) begin
      if (beat_due[index] <= cycle) begin
        found = index;
        break;
      end
    end
    if (found >= 0) begin
      request   = beat_pending[found];
      beat.prog = request.prog;
      beat.beat = request.beat;
      beat.slot = expected_beat(prog_owner[request.prog], request.beat);
      alloc_sched_beat <= beat;
      alloc_sched_beat_valid <= 1'b1;
      beat_pending.delete(found);
      beat_due.delete(found);
    end else begin
      alloc_sched_beat_valid <= 1'b0;
    end
    sched_alloc_beat_req_ready <= chance(beat_ready_rate);
  endtask

  // FLASH BACK END MODEL
  // An op id whose block request was seen may already sit in the output register, so it is never
  // used for a stray status.
  function automatic bit op_id_busy(op_id_t op_id);
    return op_owner.exists(op_id) || block_seen.exists(op_id);
  endfunction

  task automatic start_flash_op(int unsigned seq, op_id_t op_id);
    flash_op_t op;
    int unsigned die;
    longint unsigned start;
    die = requests[seq].die;
    if (op_owner.exists(op_id)) fail($sformatf("op id %0d issued while in flight", op_id));
    op_owner[op_id] = seq;
    die_outstanding[die]++;
    if (die_outstanding[die] > die_cap) begin
      fail($sformatf(
           "die %0d has %0d operations outstanding, cap %0d", die, die_outstanding[die], die_cap));
    end
    start = (die_free_at[die] > cycle) ? die_free_at[die] : cycle;
    case (requests[seq].kind)
      KIND_PROGRAM: die_free_at[die] = start + 20 + random_below(60);
      KIND_ERASE: die_free_at[die] = start + 30 + random_below(60);
      default: die_free_at[die] = start + 3 + random_below(20);
    endcase
    // A block lookup that answers late must not let a later program of its queue overtake it
    if (requests[seq].kind == KIND_PROGRAM) begin
      int unsigned queue;
      queue = program_queue(die, requests[seq].stream);
      if (!program_order.exists(queue) || program_order[queue].size() == 0) begin
        fail($sformatf("program %0d of die %0d issued but never accepted", seq, die));
      end else if (program_order[queue][0] != seq) begin
        fail($sformatf("program %0d of die %0d issued ahead of program %0d of its queue", seq, die,
                       program_order[queue][0]));
        for (int index = 0; index < program_order[queue].size(); index++) begin
          if (program_order[queue][index] == seq) begin
            program_order[queue].delete(index);
            break;
          end
        end
      end else begin
        void'(program_order[queue].pop_front());
        programs_in_order++;
      end
    end
    op.seq   = seq;
    op.op_id = op_id;
    op.due   = die_free_at[die];
    flash_pending.push_back(op);
    requests[seq].issued = 1;
    if (cycle - requests[seq].accept_cycle > longest_wait) begin
      longest_wait = cycle - requests[seq].accept_cycle;
    end
    if (max_wait != 0 && cycle - requests[seq].accept_cycle > max_wait) begin
      fail($sformatf(
           "request %0d waited %0d cycles for issue", seq, cycle - requests[seq].accept_cycle));
    end
    if (is_read(requests[seq].kind) && cycle - requests[seq].accept_cycle > longest_read_wait) begin
      longest_read_wait = cycle - requests[seq].accept_cycle;
    end
    if (block_seen_cycle.exists(op_id)) begin
      requests[seq].block_cycle = block_seen_cycle[op_id];
      if (block_seen[op_id].die != die_t'(die) || block_seen[op_id].sb != sb_t'(requests[seq].sb) ||
          block_seen[op_id].page != ((requests[seq].kind == KIND_ERASE) ? page_t'('1) :
          page_t'(requests[seq].page))) begin
        fail($sformatf("block request of op %0d does not match its request", op_id));
      end
      block_seen.delete(op_id);
      block_seen_cycle.delete(op_id);
    end else begin
      fail($sformatf("op %0d issued without a block request", op_id));
    end
    if (throttle) count_throttle(seq);
  endtask

  // Counts each program or erase in the phase in which its block request left, once the phase has
  // settled, so that operations picked under the previous share are not counted. A phase that
  // offers one kind counts from the cycle the other kind has drained.
  task automatic count_throttle(int unsigned seq);
    int found;
    if (is_host_program(requests[seq]) && host_waiting[requests[seq].die] != 0)
      host_waiting[requests[seq].die]--;
    if (is_gc_work(requests[seq]) && gc_waiting[requests[seq].die] != 0)
      gc_waiting[requests[seq].die]--;
    found = -1;
    for (int index = 0; index < PHASES; index++) begin
      if (requests[seq].block_cycle >= phase_count_from[index] &&
          requests[seq].block_cycle < phase_start[index] + phase_cycles) begin
        found = index;
      end
    end
    if (found < 0) return;
    if (is_host_program(requests[seq])) phase_host[found]++;
    if (is_gc_work(requests[seq])) phase_gc[found]++;
    if (requests[seq].kind == KIND_PROGRAM && requests[seq].stream == STREAM_MAP)
      phase_map[found]++;
  endtask

  task automatic check_header_common(fw_hdr_t header, int unsigned seq);
    if (header.die != die_t'(requests[seq].die)) fail("header die");
    if (header.page != page_t'(requests[seq].page)) fail("header page");
    if (m_fw_tdest != MM_CHANNEL_W'(requests[seq].die % CHANNELS)) fail("tdest");
    for (int plane = 0; plane < 4; plane++) begin
      bit taking;
      // Programs of this bench take every plane
      taking = is_read(requests[seq].kind) ? plane == requests[seq].plane : plane < PLANES;
      if (header.block[plane] != (taking ? expected_block(
              requests[seq].sb, requests[seq].die, plane, requests[seq].page
          ) : pblock_t'(0))) begin
        fail($sformatf("header block of plane %0d", plane));
      end
    end
  endtask

  // An erase header names its request by die and superblock, and carries the physical block of
  // page 0 for each plane of its mask and zero for the others.
  task automatic check_erase(fw_hdr_t header);
    int found;
    op_id_t op_id;
    found = -1;
    erase_headers++;
    if (!m_fw_tlast) fail("erase header without tlast");
    if (m_fw_tdest != MM_CHANNEL_W'(header.die % CHANNELS)) fail("tdest of erase");
    op_id = header.op_id;
    if (!block_seen.exists(op_id)) begin
      fail($sformatf("erase op %0d issued without a block request", op_id));
      return;
    end
    for (int seq = epoch_first; seq < requests.size(); seq++) begin
      if (requests[seq].kind == KIND_ERASE && requests[seq].accepted && !requests[seq].issued &&
          die_t'(requests[seq].die) == header.die && sb_t'(requests[seq].sb) == block_seen[op_id].sb
          ) begin
        found = seq;
      end
    end
    if (found < 0) begin
      fail($sformatf("erase header names no waiting erase (die %0d)", header.die));
      return;
    end
    if (header.page != '0) fail("erase page not 0");
    if (header.plane_mask != requests[found].plane_mask) fail("erase plane mask");
    if (header.whole_page || header.dest != '0) fail("erase read fields not zero");
    for (int plane = 0; plane < 4; plane++) begin
      // The erase takes the block of the last page, which is the spare whenever there is one
      if (header.block[plane] != (header.plane_mask[plane] ? expected_block(
              requests[found].sb, requests[found].die, plane, 255
          ) : pblock_t'(0))) begin
        fail($sformatf("erase block of plane %0d", plane));
      end
    end
    start_flash_op(found, op_id);
  endtask

  task automatic model_stream();
    fw_hdr_t header;
    fw_slot_t slot;
    int unsigned seq;

    if (m_fw_tvalid && m_fw_tready) begin
      if (!packet_open) begin
        header = fw_hdr_t'(m_fw_tdata);
        if (header.op == FW_READ) begin
          if (read_headers == 0) first_read_cycle = cycle;
          last_read_cycle = cycle;
          read_headers++;
          seq = header.dest - 1;
          if (!m_fw_tlast) fail("read header without tlast");
          if (header.dest == 0 || seq >= requests.size() || !is_read(requests[seq].kind)) begin
            fail($sformatf("read header names no read request (dest %0h)", header.dest));
          end else if (requests[seq].issued || !requests[seq].accepted ||
                       requests[seq].abandoned) begin
            fail($sformatf("read %0d issued twice or never accepted", seq));
          end else begin
            check_header_common(header, seq);
            if (header.plane != MM_PLANE_W'(requests[seq].plane)) fail("read plane");
            if (header.slot != MM_SLOT_W'(requests[seq].slot)) fail("read slot");
            if (header.whole_page != requests[seq].whole_page) fail("read whole page");
            start_flash_op(seq, header.op_id);
          end
        end else if (header.op == FW_ERASE) begin
          check_erase(header);
        end else if (header.op == FW_PROGRAM) begin
          if (m_fw_tlast) fail("program header with tlast");
          packet_open   = 1;
          packet_header = header;
          packet_beats  = 0;
        end else begin
          fail("unexpected descriptor kind");
        end
      end else begin
        slot = fw_slot_t'(m_fw_tdata);
        if (packet_beats == 0) begin
          packet_seq = slot.token.id;
          if (packet_seq < epoch_first || packet_seq >= requests.size() ||
              requests[packet_seq].kind != KIND_PROGRAM || requests[packet_seq].issued) begin
            fail("program beats name no waiting program");
            packet_known = 0;
          end else begin
            packet_known = 1;
            check_header_common(packet_header, packet_seq);
            if (packet_header.plane_mask != 4'((1 << PLANES) - 1)) fail("program plane mask");
          end
        end
        if (packet_known && slot != expected_beat(packet_seq, packet_beats)) begin
          fail($sformatf("program slot beat %0d out of order or wrong", packet_beats));
        end
        if (m_fw_tdest != MM_CHANNEL_W'(packet_header.die % CHANNELS)) fail("tdest of slot beat");
        packet_beats++;
        if (m_fw_tlast != (packet_beats == BEATS)) fail("program tlast");
        if (m_fw_tlast || packet_beats == BEATS) begin
          packet_open = 0;
          if (packet_known) start_flash_op(packet_seq, packet_header.op_id);
        end
      end
    end
    if (cycle >= stall_from && cycle < stall_to) begin
      m_fw_tready <= 1'b0;
    end else begin
      m_fw_tready <= chance(fw_ready_rate);
    end
  endtask

  task automatic model_status();
    expected_done_t expected;
    int found;
    longint unsigned best;

    if (status_busy && status_stray && s_fs_tvalid && s_fs_tready) begin
      strays_sent++;
      status_busy  = 0;
      status_stray = 0;
    end else if (status_busy && s_fs_tvalid && s_fs_tready) begin
      expected.seq = status_seq;
      expected.status = status_desc.status;
      expected.fail_mask = status_desc.fail_mask;
      expected.token = status_desc.token;
      expected.sent = cycle;
      case (requests[status_seq].kind)
        KIND_HOST_READ: expect_cmd.push_back(expected);
        KIND_MAP_READ: expect_mshr.push_back(expected);
        KIND_GC_READ: expect_gc_read.push_back(expected);
        KIND_ERASE: expect_erase.push_back(expected);
        default: expect_prog.push_back(expected);
      endcase
      if (status_desc.status == FS_PROGRAM_FAIL) program_fails_sent++;
      if (status_desc.status == FS_ERASE_FAIL) erase_fails_sent++;
      die_outstanding[requests[status_seq].die]--;
      op_owner.delete(status_desc.op_id);
      status_busy = 0;
    end

    if (!status_busy) begin
      found = -1;
      best  = 0;
      for (int index = 0; index < flash_pending.size(); index++) begin
        if (flash_pending[index].due <= cycle && (found < 0 || flash_pending[index].due < best)) begin
          found = index;
          best  = flash_pending[index].due;
        end
      end
      // Strays stop with the new traffic, so the checker has counted the last one before the
      // final compare.
      if (found < 0 && stray_rate != 0 && cycle < cycles && chance(stray_rate)) begin
        status_desc = '0;
        status_desc.op_id = op_id_t'(random_below(CONTEXTS + 16));
        while (op_id_busy(
            status_desc.op_id
        )) begin
          status_desc.op_id = op_id_t'(random_below(CONTEXTS + 16));
        end
        status_desc.status = FS_PROGRAM_FAIL;
        status_busy = 1;
        status_stray = 1;
      end else if (found >= 0) begin
        status_seq = flash_pending[found].seq;
        status_desc = '0;
        status_desc.op_id = flash_pending[found].op_id;
        if (requests[status_seq].kind == KIND_PROGRAM) begin
          if (chance(8)) begin
            status_desc.status = FS_PROGRAM_FAIL;
            status_desc.fail_mask = 4'(1 << random_below(PLANES));
          end else begin
            status_desc.status = FS_OK;
          end
        end else if (requests[status_seq].kind == KIND_ERASE) begin
          if (chance(10)) begin
            status_desc.status = FS_ERASE_FAIL;
            status_desc.fail_mask = requests[status_seq].plane_mask & 4'(1 << random_below(PLANES));
            if (status_desc.fail_mask == '0)
              status_desc.fail_mask = requests[status_seq].plane_mask;
          end else begin
            status_desc.status = FS_OK;
          end
        end else begin
          status_desc.status = chance(5) ? FS_UNCORRECTABLE : FS_OK;
          status_desc.token.kind = token_kind_e'(random_below(4));
          status_desc.token.id = MM_LPN_W'($urandom);
          status_desc.token.version = {16'($urandom), 32'($urandom)};
        end
        flash_pending.delete(found);
        status_busy = 1;
      end
    end
    s_fs_tvalid <= status_busy;
    s_fs_tdata  <= status_desc;
  endtask

  // COMPLETION CHECKS
  task automatic check_read_done(ref expected_done_t queue[$], input flash_read_done_t done,
                                 input string port);
    expected_done_t expected;
    if (queue.size() == 0) begin
      fail($sformatf("%s read done with nothing expected", port));
      return;
    end
    expected = queue.pop_front();
    if (done.ctx != requests[expected.seq].ctx) fail($sformatf("%s read done ctx", port));
    if (done.status != expected.status) fail($sformatf("%s read done status", port));
    if (done.token != expected.token) fail($sformatf("%s read done token", port));
    if (requests[expected.seq].done) fail($sformatf("%s read completed twice", port));
    requests[expected.seq].done = 1;
    completed++;
  endtask

  task automatic check_completions();
    expected_done_t expected;
    if (sched_cmd_read_done_valid) check_read_done(expect_cmd, sched_cmd_read_done, "host");
    if (sched_mshr_read_done_valid) check_read_done(expect_mshr, sched_mshr_read_done, "map");
    if (sched_gc_read_done_valid) check_read_done(expect_gc_read, sched_gc_read_done, "GC");
    if (sched_gc_erase_done_valid) begin
      if (expect_erase.size() == 0) begin
        fail("erase done with nothing expected");
      end else begin
        expected = expect_erase.pop_front();
        if (sched_gc_erase_done.ctx != requests[expected.seq].ctx) fail("erase done ctx");
        if (sched_gc_erase_done.status != expected.status) fail("erase done status");
        if (sched_gc_erase_done.fail_mask != expected.fail_mask) fail("erase done fail mask");
        if (requests[expected.seq].done) fail("erase completed twice");
        requests[expected.seq].done = 1;
        completed++;
      end
    end
    if (sched_alloc_prog_done_valid) begin
      if (expect_prog.size() == 0) begin
        fail("program done with nothing expected");
      end else begin
        expected = expect_prog.pop_front();
        if (sched_alloc_prog_done.prog != requests[expected.seq].prog) fail("program done id");
        if (sched_alloc_prog_done.status != expected.status) fail("program done status");
        if (sched_alloc_prog_done.fail_mask != expected.fail_mask) fail("program done fail mask");
        if (requests[expected.seq].done) fail("program completed twice");
        requests[expected.seq].done = 1;
        prog_id_used[requests[expected.seq].prog] = 0;
        completed++;
      end
    end
    if ((expect_cmd.size() != 0 && cycle - expect_cmd[0].sent > 8) ||
        (expect_mshr.size() != 0 && cycle - expect_mshr[0].sent > 8) ||
        (expect_prog.size() != 0 && cycle - expect_prog[0].sent > 8) ||
        (expect_gc_read.size() != 0 && cycle - expect_gc_read[0].sent > 8) ||
        (expect_erase.size() != 0 && cycle - expect_erase[0].sent > 8)) begin
      fail("completion missing for a returned status");
      expect_cmd.delete();
      expect_mshr.delete();
      expect_prog.delete();
      expect_gc_read.delete();
      expect_erase.delete();
    end
    if (sched_csr_stat.flash_read) flash_read_stats++;
    if (sched_csr_irq.program_fail) program_fail_irqs++;
    if (sched_csr_irq.erase_fail) erase_fail_irqs++;
  endtask

  // Every read accepted well before a program on its die was dequeued must be dequeued first.
  task automatic check_order();
    int unsigned violations;
    violations = 0;
    for (int later = 0; later < requests.size(); later++) begin
      if (is_read(requests[later].kind) || !requests[later].issued) continue;
      for (int read = 0; read < requests.size(); read++) begin
        if (!is_read(requests[read].kind) || !requests[read].issued) continue;
        if (requests[read].die != requests[later].die) continue;
        if (requests[read].accept_cycle + ORDER_LATENCY <= requests[later].block_cycle &&
            requests[read].block_cycle > requests[later].block_cycle) begin
          violations++;
        end
      end
    end
    if (violations != 0) begin
      fail($sformatf("%0d reads dequeued after a later program or erase", violations));
    end
  endtask

  function automatic int unsigned open_requests();
    int unsigned count;
    count = 0;
    for (int seq = epoch_first; seq < requests.size(); seq++) begin
      if (requests[seq].accepted && !requests[seq].done) count++;
    end
    return count;
  endfunction

  function automatic int unsigned queued_requests();
    int unsigned count;
    count = 0;
    for (int seq = epoch_first; seq < requests.size(); seq++) begin
      if (requests[seq].accepted && !requests[seq].issued) count++;
    end
    return count;
  endfunction

  // Each phase that offers both kinds must give GC its share of the slots, counted over all hot
  // dies. A phase that offers one kind gives it every slot.
  task automatic check_throttle();
    int unsigned share;
    int unsigned total;
    real both_rate;
    int unsigned both_phases;
    real expected_gc;
    real slack;
    longint unsigned window;
    both_rate   = 0.0;
    both_phases = 0;
    for (int index = 0; index < PHASES; index++) begin
      share  = expected_share(PHASE_FREE[index], cfg.free_low, cfg.free_critical);
      total  = phase_host[index] + phase_gc[index];
      window = phase_start[index] + phase_cycles - phase_count_from[index];
      $display(
          "phase %0d: free %0d, GC share %0d/8, host %0d, GC %0d, map %0d of %0d in %0d cycles",
          index, PHASE_FREE[index], share, phase_host[index], phase_gc[index], phase_map[index],
          phase_map_offered[index], window);
      if (phase_count_from[index] > phase_start[index] + phase_cycles / 2) begin
        fail($sformatf("phase %0d: the kind it does not offer never drained", index));
        continue;
      end
      if (total < 100) fail($sformatf("phase %0d measured only %0d slots", index, total));
      if (PHASE_HOST[index] && PHASE_GC[index]) begin
        expected_gc = real'(total) * real'(share) / 8.0;
        slack = 4.0 + real'(total) / 50.0;
        if (real'(phase_gc[index]) < expected_gc - slack ||
            real'(phase_gc[index]) > expected_gc + slack) begin
          fail($sformatf(
               "phase %0d: GC took %0d of %0d slots, expected %0.1f",
               index,
               phase_gc[index],
               total,
               expected_gc
               ));
        end
        if (share == 8 && phase_host[index] != 0) begin
          fail($sformatf(
               "phase %0d: %0d host programs at the critical watermark", index, phase_host[index]));
        end
        both_rate += real'(total) / real'(window);
        both_phases++;
      end else begin
        if (PHASE_HOST[index] && phase_gc[index] != 0) fail("GC slots in a host-only phase");
        if (PHASE_GC[index] && phase_host[index] != 0) fail("host slots in a GC-only phase");
      end
      if (PHASE_MAP[index] && (phase_map_offered[index] == 0 || phase_map[index] == 0)) begin
        fail($sformatf("phase %0d: no map program issued", index));
      end
    end
    // Work conserving: a kind alone must fill the slots at well over the rate its share would give
    // it (none for host programs at the critical watermark, a quarter for GC above the low one).
    // The mix of programs and erases differs between phases, so the bound is not tighter.
    for (int index = 0; index < PHASES; index++) begin
      total  = phase_host[index] + phase_gc[index];
      window = phase_start[index] + phase_cycles - phase_count_from[index];
      if (!(PHASE_HOST[index] && PHASE_GC[index]) && both_phases != 0 &&
          real'(total) / real'(window) < 0.6 * both_rate / real'(both_phases)) begin
        fail($sformatf(
             "phase %0d: one kind alone took only %0d slots in %0d cycles", index, total, window));
      end
    end
  endtask

  function automatic int unsigned waiting_total(int unsigned waiting[DIES]);
    int unsigned total;
    total = 0;
    for (int die = 0; die < DIES; die++) total += waiting[die];
    return total;
  endfunction

  // Host and GC reads on the same dies each get close to half of the read slots
  task automatic check_read_share();
    int unsigned host;
    int unsigned gc;
    host = 0;
    gc   = 0;
    for (int seq = epoch_first; seq < requests.size(); seq++) begin
      if (!requests[seq].issued) continue;
      if (requests[seq].kind == KIND_HOST_READ) host++;
      if (requests[seq].kind == KIND_GC_READ) gc++;
    end
    $display("reads issued: host %0d, GC %0d", host, gc);
    if (host + gc < 200) fail("too few reads for a share");
    if (real'(host) < 0.4 * real'(host + gc) || real'(gc) < 0.4 * real'(host + gc)) begin
      fail($sformatf("host and GC reads shared %0d to %0d", host, gc));
    end
  endtask

  // TEST SEQUENCE
  task automatic run_test();
    int unsigned seed;
    int unsigned drain;
    int unsigned queued;
    int unsigned queued_peak;
    bit reset_done;

    finished = 0;
    errors = 0;
    rst_n = 0;
    cfg = '0;
    blk_sched_free_count = '0;
    m_fw_tready = 0;
    s_fs_tvalid = 0;
    s_fs_tdata = '0;
    cmd_sched_read_valid = 0;
    cmd_sched_read = '0;
    mshr_sched_read_valid = 0;
    mshr_sched_read = '0;
    alloc_sched_prog_valid = 0;
    alloc_sched_prog = '0;
    gc_sched_read_valid = 0;
    gc_sched_read = '0;
    gc_sched_erase_valid = 0;
    gc_sched_erase = '0;
    sched_alloc_beat_req_ready = 0;
    alloc_sched_beat_valid = 0;
    alloc_sched_beat = '0;
    sched_blk_pblock_req_ready = 0;
    blk_sched_pblock_rsp_valid = 0;
    blk_sched_pblock_rsp = '0;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 5000;
    if (!$value$plusargs("die_cap=%d", die_cap)) die_cap = 2;
    if (!$value$plusargs("cmd_rate=%d", cmd_rate)) cmd_rate = 60;
    if (!$value$plusargs("mshr_rate=%d", mshr_rate)) mshr_rate = 10;
    if (!$value$plusargs("prog_rate=%d", prog_rate)) prog_rate = 5;
    if (!$value$plusargs("fw_ready=%d", fw_ready_rate)) fw_ready_rate = 80;
    if (!$value$plusargs("blk_ready=%d", blk_ready_rate)) blk_ready_rate = 80;
    if (!$value$plusargs("beat_ready=%d", beat_ready_rate)) beat_ready_rate = 80;
    if (!$value$plusargs("hot_dies=%d", hot_dies)) hot_dies = 0;
    if (!$value$plusargs("stall_from=%d", stall_from)) stall_from = 0;
    if (!$value$plusargs("stall_to=%d", stall_to)) stall_to = 0;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("remap_rate=%d", remap_rate)) remap_rate = 5;
    if (!$value$plusargs("stray_rate=%d", stray_rate)) stray_rate = 0;
    if (!$value$plusargs("max_wait=%d", max_wait)) max_wait = 0;
    if (!$value$plusargs("gc_read_rate=%d", gc_read_rate)) gc_read_rate = 0;
    if (!$value$plusargs("erase_rate=%d", erase_rate)) erase_rate = 0;
    if (!$value$plusargs("map_rate=%d", map_rate)) map_rate = 1;
    if (!$value$plusargs("free_count=%d", free_count)) free_count = 100;
    if (!$value$plusargs("free_low=%d", free_low)) free_low = 8;
    if (!$value$plusargs("free_critical=%d", free_critical)) free_critical = 6;
    if (!$value$plusargs("phase_cycles=%d", phase_cycles)) phase_cycles = 6000;
    if (!$value$plusargs("max_read_wait=%d", max_read_wait)) max_read_wait = 0;
    longest_wait = 0;
    longest_read_wait = 0;
    order_check = $test$plusargs("check_order");
    expect_full = $test$plusargs("expect_full");
    throttle = $test$plusargs("throttle");
    read_share_check = $test$plusargs("check_read_share");
    cfg.die_cap = 4'(die_cap);
    cfg.enable = 1'b1;
    cfg.free_low = (MM_SB_W + 1)'(free_low);
    cfg.free_critical = (MM_SB_W + 1)'(free_critical);
    if (throttle) begin
      cycles = PHASES * phase_cycles;
      if (hot_dies == 0) hot_dies = 4;
    end
    blk_sched_free_count = (MM_SB_W + 1)'(throttle ? PHASE_FREE[0] : free_count);
    phase = 0;
    throttle_die = 0;
    throttle_gc_turn = 0;
    erases_made = 0;
    for (int index = 0; index < PHASES; index++) begin
      phase_start[index] = longint'(index) * phase_cycles;
      phase_count_from[index] = (PHASE_HOST[index] && PHASE_GC[index]) ?
          phase_start[index] + SETTLE_CYCLES : '1;
      phase_host[index] = 0;
      phase_gc[index] = 0;
      phase_map[index] = 0;
      phase_map_offered[index] = 0;
    end

    cycle = 0;
    epoch_first = 0;
    completed = 0;
    read_headers = 0;
    flash_read_stats = 0;
    program_fails_sent = 0;
    program_fail_irqs = 0;
    erase_fail_irqs = 0;
    erase_fails_sent = 0;
    erase_headers = 0;
    saw_input_stall = 0;
    input_stall_run = 0;
    strays_sent = 0;
    queued_peak = 0;
    reset_done = 0;
    clear_models();

    // Reset, then traffic from the first cycle after it
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    drain = 0;
    forever begin
      @(posedge clk);
      cycle++;

      if (reset_at != 0 && !reset_done && cycle == reset_at) begin
        rst_n <= 1'b0;
        clear_models();
        repeat (3) begin
          @(posedge clk);
          cycle++;
          if (m_fw_tvalid || sched_cmd_read_done_valid || sched_mshr_read_done_valid ||
              sched_alloc_prog_done_valid || sched_gc_read_done_valid ||
              sched_gc_erase_done_valid || cmd_sched_read_ready || gc_sched_read_ready ||
              gc_sched_erase_ready || s_fs_tready) begin
            fail("port active in reset");
          end
        end
        rst_n <= 1'b1;
        reset_done = 1;
        read_headers = 0;
        flash_read_stats = 0;
        program_fails_sent = 0;
        program_fail_irqs = 0;
        erase_fails_sent = 0;
        erase_fail_irqs = 0;
        continue;
      end

      if (throttle && cycle < cycles && cycle / phase_cycles != phase) begin
        phase = cycle / phase_cycles;
        blk_sched_free_count <= (MM_SB_W + 1)'(PHASE_FREE[phase]);
      end

      if (throttle && phase_count_from[phase] == '1 && cycle >= phase_start[phase] + SETTLE_CYCLES &&
          (PHASE_HOST[phase] ? waiting_total(
              gc_waiting
          ) : waiting_total(
              host_waiting
          )) == 0) begin
        phase_count_from[phase] = cycle;
      end

      check_completions();
      model_status();
      model_stream();
      model_beats();
      model_blocks();
      drive_requests(cycle < cycles);

      queued = queued_requests();
      if (queued > queued_peak) queued_peak = queued;
      if (queued > POOL_ENTRIES + READ_SLOTS + PROGRAM_SLOTS + 4)
        fail($sformatf("%0d requests held, pool has %0d", queued, POOL_ENTRIES));

      if (cycle >= cycles && !cmd_busy && !mshr_busy && !prog_busy && !gc_read_busy &&
          !erase_busy && open_requests() == 0 &&
          flash_pending.size() == 0 && !status_busy) begin
        drain++;
        if (drain > 20) break;
      end
      if (cycle > cycles + 200000) begin
        fail($sformatf("watchdog: %0d requests still open", open_requests()));
        break;
      end
    end

    // FINAL CHECKS
    for (int seq = epoch_first; seq < requests.size(); seq++) begin
      if (requests[seq].accepted && !requests[seq].done)
        fail($sformatf("request %0d never completed", seq));
    end
    if (expect_cmd.size() + expect_mshr.size() + expect_prog.size() + expect_gc_read.size() +
        expect_erase.size() != 0)
      fail("completions missing at end");
    if (flash_read_stats != read_headers) begin
      fail($sformatf("flash read stat %0d, read descriptors %0d", flash_read_stats, read_headers));
    end
    if (program_fail_irqs != program_fails_sent) begin
      fail($sformatf(
           "program fail irqs %0d, failed programs %0d", program_fail_irqs, program_fails_sent));
    end
    if (erase_fail_irqs != erase_fails_sent) begin
      fail($sformatf("erase fail irqs %0d, failed erases %0d", erase_fail_irqs, erase_fails_sent));
    end
    if (erase_rate != 0 && erase_headers == 0) fail("no erase descriptor was issued");
    if (max_read_wait != 0 && longest_read_wait > max_read_wait) begin
      fail($sformatf(
           "a read waited %0d cycles for issue, at most %0d allowed",
           longest_read_wait,
           max_read_wait
           ));
    end
    if (throttle) check_throttle();
    if (read_share_check) check_read_share();
    if (order_check) check_order();
    if (expect_full && queued_peak < POOL_ENTRIES - 4) begin
      fail($sformatf("pool never filled (peak %0d of %0d)", queued_peak, POOL_ENTRIES));
    end
    if (expect_full && !saw_input_stall) fail("input never held off");
    if (completed == 0) fail("no operation completed");
    if (stray_rate != 0 && strays_sent == 0) fail("no stray status was sent");
    if (strays_sent != 0) $display("%0d stray statuses dropped", strays_sent);
    if (erase_headers != 0) begin
      $display("%0d erase descriptors, %0d erase fails", erase_headers, erase_fails_sent);
    end
    $display("longest wait from acceptance to issue %0d cycles", longest_wait);
    $display("%0d programs issued in the order of their queue", programs_in_order);
    if (u_dut.u_sched_chk.strays != strays_sent) begin
      fail($sformatf(
           "checker flagged %0d stray statuses, %0d sent", u_dut.u_sched_chk.strays, strays_sent));
    end
    if (u_dut.u_sched_chk.failures != 0) begin
      fail($sformatf("%0d checker assertions failed", u_dut.u_sched_chk.failures));
    end
    $display(
        "[%0d x %0d dies] %0d requests, %0d completed, %0d read descriptors, peak queued %0d, %0d errors",
        CHANNELS, WAYS, requests.size(), completed, read_headers, queued_peak, errors);
    if (read_headers > 1) begin
      $display("read descriptors per cycle %0.3f",
               real'(read_headers - 1) / real'(last_read_cycle - first_read_cycle));
    end
    finished = 1;
  endtask

  initial begin
    finished = 0;
    errors = 0;
    rst_n = 0;
    @(posedge clk);
    if (active) run_test();
  end

endmodule
