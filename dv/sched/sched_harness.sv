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
  bit prog_id_used[PROGRAM_IDS];
  int unsigned prog_owner[PROGRAM_IDS];
  bit saw_input_stall;
  int unsigned input_stall_run;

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

  function automatic request_t new_read(int kind);
    request_t request;
    request = '{default: 0};
    request.kind = kind;
    request.sb = random_below(1 << SB_BITS);
    request.page = random_below(PAGES_PER_BLOCK);
    request.die = pick_die();
    request.plane = random_below(PLANES);
    request.slot = random_below(4);
    request.whole_page = (kind == KIND_MAP_READ) ? 1'b1 : chance(10);
    request.dest = frame_t'(requests.size() + 1);
    request.ctx = ctx_t'(requests.size() * 7 + kind);
    return request;
  endfunction

  // RESET OF THE MODELS
  task automatic clear_models();
    for (int seq = epoch_first; seq < requests.size(); seq++) begin
      if (!requests[seq].done) requests[seq].abandoned = 1'b1;
    end
    epoch_first = requests.size();
    cmd_busy = 0;
    mshr_busy = 0;
    prog_busy = 0;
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
    packet_open = 0;
    cmd_sched_read_valid <= 1'b0;
    mshr_sched_read_valid <= 1'b0;
    alloc_sched_prog_valid <= 1'b0;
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
      prog_busy = 0;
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
    if (!prog_busy && generate_new && chance(prog_rate)) begin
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
    die_free_at[die] = start +
        ((requests[seq].kind == KIND_PROGRAM) ? 20 + random_below(60) : 3 + random_below(20));
    op.seq = seq;
    op.op_id = op_id;
    op.due = die_free_at[die];
    flash_pending.push_back(op);
    requests[seq].issued = 1;
    if (cycle - requests[seq].accept_cycle > longest_wait) begin
      longest_wait = cycle - requests[seq].accept_cycle;
    end
    if (max_wait != 0 && cycle - requests[seq].accept_cycle > max_wait) begin
      fail($sformatf(
           "request %0d waited %0d cycles for issue", seq, cycle - requests[seq].accept_cycle));
    end
    if (block_seen_cycle.exists(op_id)) begin
      requests[seq].block_cycle = block_seen_cycle[op_id];
      if (block_seen[op_id].die != die_t'(die) || block_seen[op_id].sb != sb_t'(requests[seq].sb) ||
          block_seen[op_id].page != page_t'(requests[seq].page)) begin
        fail($sformatf("block request of op %0d does not match its request", op_id));
      end
      block_seen.delete(op_id);
      block_seen_cycle.delete(op_id);
    end else begin
      fail($sformatf("op %0d issued without a block request", op_id));
    end
  endtask

  task automatic check_header_common(fw_hdr_t header, int unsigned seq);
    if (header.die != die_t'(requests[seq].die)) fail("header die");
    if (header.page != page_t'(requests[seq].page)) fail("header page");
    if (m_fw_tdest != MM_CHANNEL_W'(requests[seq].die % CHANNELS)) fail("tdest");
    for (int plane = 0; plane < 4; plane++) begin
      if (header.block[plane] != expected_block(
              requests[seq].sb, requests[seq].die, plane, requests[seq].page
          )) begin
        fail($sformatf("header block of plane %0d", plane));
      end
    end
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
          if (header.dest == 0 || seq >= requests.size() || requests[seq].kind == KIND_PROGRAM) begin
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
        default: expect_prog.push_back(expected);
      endcase
      if (status_desc.status == FS_PROGRAM_FAIL) program_fails_sent++;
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
      if (found < 0 && stray_rate != 0 && chance(stray_rate)) begin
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
        (expect_prog.size() != 0 && cycle - expect_prog[0].sent > 8)) begin
      fail("completion missing for a returned status");
      expect_cmd.delete();
      expect_mshr.delete();
      expect_prog.delete();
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
      if (requests[later].kind != KIND_PROGRAM || !requests[later].issued) continue;
      for (int read = 0; read < requests.size(); read++) begin
        if (requests[read].kind == KIND_PROGRAM || !requests[read].issued) continue;
        if (requests[read].die != requests[later].die) continue;
        if (requests[read].accept_cycle + ORDER_LATENCY <= requests[later].block_cycle &&
            requests[read].block_cycle > requests[later].block_cycle) begin
          violations++;
        end
      end
    end
    if (violations != 0) fail($sformatf("%0d reads dequeued after a later program", violations));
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
    longest_wait = 0;
    order_check = $test$plusargs("check_order");
    expect_full = $test$plusargs("expect_full");
    cfg.die_cap = 4'(die_cap);
    cfg.enable = 1'b1;

    cycle = 0;
    epoch_first = 0;
    completed = 0;
    read_headers = 0;
    flash_read_stats = 0;
    program_fails_sent = 0;
    program_fail_irqs = 0;
    erase_fail_irqs = 0;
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
              sched_alloc_prog_done_valid || cmd_sched_read_ready || s_fs_tready) begin
            fail("port active in reset");
          end
        end
        rst_n <= 1'b1;
        reset_done = 1;
        read_headers = 0;
        flash_read_stats = 0;
        program_fails_sent = 0;
        program_fail_irqs = 0;
        continue;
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

      if (cycle >= cycles && !cmd_busy && !mshr_busy && !prog_busy && open_requests() == 0 &&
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
    if (expect_cmd.size() + expect_mshr.size() + expect_prog.size() != 0)
      fail("completions missing at end");
    if (flash_read_stats != read_headers) begin
      fail($sformatf("flash read stat %0d, read descriptors %0d", flash_read_stats, read_headers));
    end
    if (program_fail_irqs != program_fails_sent) begin
      fail($sformatf(
           "program fail irqs %0d, failed programs %0d", program_fail_irqs, program_fails_sent));
    end
    if (erase_fail_irqs != 0) fail("erase fail irq without an erase");
    if (order_check) check_order();
    if (expect_full && queued_peak < POOL_ENTRIES - 4) begin
      fail($sformatf("pool never filled (peak %0d of %0d)", queued_peak, POOL_ENTRIES));
    end
    if (expect_full && !saw_input_stall) fail("input never held off");
    if (completed == 0) fail("no operation completed");
    if (stray_rate != 0 && strays_sent == 0) fail("no stray status was sent");
    if (strays_sent != 0) $display("%0d stray statuses dropped", strays_sent);
    $display("longest wait from acceptance to issue %0d cycles", longest_wait);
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
