// Flash operation scheduler with per-die queues, read priority and status routing.
module mm_sched
  import mm_pkg::*;
#(
    parameter int unsigned CHANNELS = MM_CHANNELS,
    parameter int unsigned WAYS = MM_WAYS,
    parameter int unsigned PLANES = MM_PLANES,
    parameter int unsigned PAGES_PER_BLOCK = MM_PAGES_PER_BLOCK,
    parameter int unsigned POOL_ENTRIES = 1024,
    parameter int unsigned CONTEXTS = 1024,
    parameter int unsigned READ_SLOTS = 16,
    parameter int unsigned PROGRAM_SLOTS = 2
) (
    input logic clk,
    input logic rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Only the die cap and the watermarks of the configuration are used here
    input cfg_t cfg,
    // verilator lint_on UNUSEDSIGNAL

    output logic                    m_fw_tvalid,
    input  logic                    m_fw_tready,
    output logic [           127:0] m_fw_tdata,
    output logic                    m_fw_tlast,
    output logic [MM_CHANNEL_W-1:0] m_fw_tdest,

    input  logic         s_fs_tvalid,
    output logic         s_fs_tready,
    input  logic [127:0] s_fs_tdata,

    input  logic             cmd_sched_read_valid,
    output logic             cmd_sched_read_ready,
    input  flash_read_t      cmd_sched_read,
    output logic             sched_cmd_read_done_valid,
    output flash_read_done_t sched_cmd_read_done,

    input  logic             mshr_sched_read_valid,
    output logic             mshr_sched_read_ready,
    input  flash_read_t      mshr_sched_read,
    output logic             sched_mshr_read_done_valid,
    output flash_read_done_t sched_mshr_read_done,

    input  logic             gc_sched_read_valid,
    output logic             gc_sched_read_ready,
    input  flash_read_t      gc_sched_read,
    output logic             sched_gc_read_done_valid,
    output flash_read_done_t sched_gc_read_done,

    input  logic        gc_sched_erase_valid,
    output logic        gc_sched_erase_ready,
    input  erase_req_t  gc_sched_erase,
    output logic        sched_gc_erase_done_valid,
    output erase_done_t sched_gc_erase_done,

    input  logic           alloc_sched_prog_valid,
    output logic           alloc_sched_prog_ready,
    input  prog_req_t      alloc_sched_prog,
    output logic           sched_alloc_beat_req_valid,
    input  logic           sched_alloc_beat_req_ready,
    output prog_beat_req_t sched_alloc_beat_req,
    input  logic           alloc_sched_beat_valid,
    input  prog_beat_t     alloc_sched_beat,
    output logic           sched_alloc_prog_done_valid,
    output prog_done_t     sched_alloc_prog_done,

    output logic        sched_blk_pblock_req_valid,
    input  logic        sched_blk_pblock_req_ready,
    output pblock_req_t sched_blk_pblock_req,
    input  logic        blk_sched_pblock_rsp_valid,
    input  pblock_rsp_t blk_sched_pblock_rsp,

    input logic [MM_SB_W:0] blk_sched_free_count,
    input logic             rebuild_sched_table,   // the rebuilt block table serves every lookup

    output stat_t      sched_csr_stat,
    output irq_event_t sched_csr_irq,
    output logic       sched_csr_init_done
);

  // GEOMETRY
  localparam int unsigned DIES = CHANNELS * WAYS;
  localparam int unsigned PLANE_W = mm_log2(PLANES);
  localparam int unsigned DIE_W = mm_log2(DIES);
  localparam int unsigned PAGE_W = mm_log2(PAGES_PER_BLOCK);
  localparam int unsigned DIE_INDEX_W = (DIES > 1) ? $clog2(DIES) : 1;
  localparam int unsigned CLASSES = 1 << MM_SCHED_CLASS_W;
  localparam int unsigned CLASS_W = MM_SCHED_CLASS_W;
  localparam int unsigned QUEUES = DIES * CLASSES;
  localparam int unsigned QUEUE_W = DIE_INDEX_W + CLASS_W;
  localparam int unsigned POOL_W = (POOL_ENTRIES > 1) ? $clog2(POOL_ENTRIES) : 1;
  localparam int unsigned CONTEXT_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;
  localparam int unsigned INPUTS = 5;
  localparam int unsigned INPUT_INDEX_W = $clog2(INPUTS);
  localparam int unsigned CAP_W = 4;

  typedef logic [QUEUE_W-1:0] queue_t;
  typedef logic [POOL_W-1:0] pool_index_t;
  typedef logic [CONTEXT_W-1:0] context_t;

  logic init_done;
  logic pool_sweep_done;
  logic context_sweep_done;

  assign init_done = pool_sweep_done && context_sweep_done;
  assign sched_csr_init_done = init_done;

  // QUEUE STATE
  // Each die has one linked list per class in the shared pool. The head lives in one of two
  // tables, picked by head_in_b_q, so an enqueue into an empty list and a dequeue that moves a
  // head can both write in the same cycle.
  logic [QUEUES-1:0] nonempty_q;
  logic [QUEUES-1:0] head_in_b_q;
  logic [POOL_ENTRIES-1:0] has_next_q;
  logic [CAP_W-1:0] outstanding_q[DIES];

  // FREE LISTS
  logic pool_push;
  pool_index_t pool_push_index;
  logic pool_free_valid;
  logic pool_pop;
  pool_index_t pool_free_index;

  mm_sched_free #(
      .DEPTH(POOL_ENTRIES)
  ) u_pool_free (
      .clk       (clk),
      .rst_n     (rst_n),
      .sweep_done(pool_sweep_done),
      .push_valid(pool_push),
      .push_index(pool_push_index),
      .pop_valid (pool_free_valid),
      .pop_ready (pool_pop),
      .pop_index (pool_free_index)
  );

  logic context_push;
  context_t context_push_index;
  logic context_free_valid;
  logic context_pop;
  context_t context_free_index;

  mm_sched_free #(
      .DEPTH(CONTEXTS)
  ) u_context_free (
      .clk       (clk),
      .rst_n     (rst_n),
      .sweep_done(context_sweep_done),
      .push_valid(context_push),
      .push_index(context_push_index),
      .pop_valid (context_free_valid),
      .pop_ready (context_pop),
      .pop_index (context_free_index)
  );

  // INPUT ARBITRATION
  logic [INPUTS-1:0] input_request;
  logic input_grant_valid;
  logic [INPUTS-1:0] input_grant;
  logic [INPUT_INDEX_W-1:0] input_grant_index;
  logic accept_open;
  logic accept_fire;
  sched_entry_t accept_entry;
  logic [DIE_INDEX_W-1:0] accept_die;
  queue_t accept_queue;

  assign input_request = {
    gc_sched_erase_valid,
    gc_sched_read_valid,
    alloc_sched_prog_valid,
    mshr_sched_read_valid,
    cmd_sched_read_valid
  };

  mm_rr_arb #(
      .REQUESTERS(INPUTS)
  ) u_input_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (input_request),
      .accept     (accept_fire),
      .grant_valid(input_grant_valid),
      .grant      (input_grant),
      .grant_index(input_grant_index)
  );

  assign accept_open            = init_done && pool_free_valid;
  assign accept_fire            = input_grant_valid && accept_open;
  assign cmd_sched_read_ready   = accept_open && input_grant[0];
  assign mshr_sched_read_ready  = accept_open && input_grant[1];
  assign alloc_sched_prog_ready = accept_open && input_grant[2];
  assign gc_sched_read_ready    = accept_open && input_grant[3];
  assign gc_sched_erase_ready   = accept_open && input_grant[4];
  assign pool_pop               = accept_fire;

  // The location epoch of a read is not needed until the erase fence is built
  // verilator lint_off UNUSEDSIGNAL
  function automatic sched_entry_t read_entry(flash_read_t read, sched_class_e op_class);
    sched_entry_t entry;
    entry            = '0;
    entry.op_class   = op_class;
    entry.ctx        = read.ctx;
    entry.sb         = mm_ppa_sb(read.ppa, PLANE_W, DIE_W, PAGE_W);
    entry.page       = mm_ppa_page(read.ppa, PLANE_W, DIE_W, PAGE_W);
    entry.plane      = mm_ppa_plane(read.ppa, PLANE_W);
    entry.slot       = read.ppa[MM_SLOT_W-1:0];
    entry.whole_page = read.whole_page;
    entry.dest       = read.dest;
    return entry;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic sched_class_e program_class(stream_e stream);
    unique case (stream)
      STREAM_MAP: return SCHED_MAP_PROGRAM;
      STREAM_GC: return SCHED_GC_PROGRAM;
      default: return SCHED_HOST_PROGRAM;
    endcase
  endfunction

  always_comb begin
    accept_entry = '0;
    accept_die   = '0;
    unique case (input_grant_index)
      INPUT_INDEX_W'(0): begin
        accept_entry = read_entry(cmd_sched_read, SCHED_HOST_READ);
        accept_die   = DIE_INDEX_W'(mm_ppa_die(cmd_sched_read.ppa, PLANE_W, DIE_W));
      end
      INPUT_INDEX_W'(1): begin
        accept_entry = read_entry(mshr_sched_read, SCHED_MAP_READ);
        accept_die   = DIE_INDEX_W'(mm_ppa_die(mshr_sched_read.ppa, PLANE_W, DIE_W));
      end
      INPUT_INDEX_W'(3): begin
        accept_entry = read_entry(gc_sched_read, SCHED_GC_READ);
        accept_die   = DIE_INDEX_W'(mm_ppa_die(gc_sched_read.ppa, PLANE_W, DIE_W));
      end
      INPUT_INDEX_W'(4): begin
        accept_entry.op_class = SCHED_ERASE;
        accept_entry.ctx = gc_sched_erase.ctx;
        accept_entry.sb = gc_sched_erase.sb;
        accept_entry.plane_mask = gc_sched_erase.plane_mask;
        accept_die = DIE_INDEX_W'(gc_sched_erase.die);
      end
      default: begin
        accept_entry.op_class = program_class(alloc_sched_prog.stream);
        accept_entry.ctx = ctx_t'(alloc_sched_prog.prog);
        accept_entry.sb = alloc_sched_prog.sb;
        accept_entry.page = alloc_sched_prog.page;
        accept_entry.plane_mask = alloc_sched_prog.plane_mask;
        accept_die = DIE_INDEX_W'(alloc_sched_prog.die);
      end
    endcase
  end

  assign accept_queue = {accept_die, accept_entry.op_class};

  // ENQUEUE
  logic enqueue_valid_q;
  queue_t enqueue_queue_q;
  pool_index_t enqueue_index_q;
  sched_entry_t enqueue_entry_q;
  logic enqueue_chain_q;
  pool_index_t tail_rd_data;
  pool_index_t enqueue_tail;
  logic enqueue_link;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enqueue_valid_q <= 1'b0;
      enqueue_chain_q <= 1'b0;
    end else begin
      enqueue_valid_q <= accept_fire;
      enqueue_chain_q <= accept_fire && enqueue_valid_q && (accept_queue == enqueue_queue_q);
    end
  end

  always_ff @(posedge clk) begin
    if (accept_fire) begin
      enqueue_queue_q <= accept_queue;
      enqueue_index_q <= pool_free_index;
      enqueue_entry_q <= accept_entry;
    end
  end

  // The tail read misses the write of the enqueue just ahead, so take that index instead
  pool_index_t enqueue_previous_q;

  always_ff @(posedge clk) begin
    if (accept_fire) begin
      enqueue_previous_q <= enqueue_index_q;
    end
  end

  assign enqueue_tail = enqueue_chain_q ? enqueue_previous_q : tail_rd_data;
  assign enqueue_link = enqueue_valid_q && nonempty_q[enqueue_queue_q];

  mm_ram_1r1w #(
      .DEPTH(QUEUES),
      .WIDTH(POOL_W)
  ) u_tail_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (accept_fire),
      .rd_addr(accept_queue),
      .rd_data(tail_rd_data),
      .wr_en  (enqueue_valid_q),
      .wr_addr(enqueue_queue_q),
      .wr_data(enqueue_index_q)
  );

  logic dequeue_rd_en;
  pool_index_t dequeue_head;
  sched_entry_t entry_rd_data;
  pool_index_t next_rd_data;

  mm_ram_1r1w #(
      .DEPTH(POOL_ENTRIES),
      .WIDTH($bits(sched_entry_t))
  ) u_entry_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (dequeue_rd_en),
      .rd_addr(dequeue_head),
      .rd_data(entry_rd_data),
      .wr_en  (enqueue_valid_q),
      .wr_addr(enqueue_index_q),
      .wr_data(enqueue_entry_q)
  );

  mm_ram_1r1w #(
      .DEPTH(POOL_ENTRIES),
      .WIDTH(POOL_W)
  ) u_next_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (dequeue_rd_en),
      .rd_addr(dequeue_head),
      .rd_data(next_rd_data),
      .wr_en  (enqueue_link),
      .wr_addr(enqueue_tail),
      .wr_data(enqueue_index_q)
  );

  // DIE CHOICE
  logic [DIES-1:0] die_under_cap;
  logic [DIES-1:0] die_locked;
  logic read_slot_free;
  logic program_slot_free;
  logic die_grant_valid;
  logic [DIES-1:0] die_grant;
  logic [DIE_INDEX_W-1:0] die_grant_index;
  logic pick_fire;

  logic dequeue_valid_q;
  logic [DIE_INDEX_W-1:0] dequeue_die_q;
  sched_class_e dequeue_class;
  context_t dequeue_context_q;
  logic [DIES-1:0] dequeue_lock_q;
  queue_t dequeue_queue;
  logic dequeue1_valid_q;
  logic [DIE_INDEX_W-1:0] dequeue1_die_q;
  sched_class_e dequeue1_class_q;
  context_t dequeue1_context_q;
  logic dequeue1_in_b_q;
  logic [DIES-1:0] dequeue1_lock_q;
  logic dequeue2_valid_q;
  logic [DIE_INDEX_W-1:0] dequeue2_die_q;
  logic [DIES-1:0] dequeue2_lock_q;

  logic [DIES-1:0] program_lookup_q;

  for (genvar die = 0; die < DIES; die++) begin : g_under_cap
    assign die_under_cap[die] = outstanding_q[die] < cfg.die_cap;
  end

  assign die_locked = (dequeue_valid_q ? dequeue_lock_q : '0) |
      (dequeue1_valid_q ? dequeue1_lock_q : '0) | (dequeue2_valid_q ? dequeue2_lock_q : '0);

  mm_sched_pick #(
      .DIES(DIES)
  ) u_pick (
      .clk              (clk),
      .rst_n            (rst_n),
      .free_count       (blk_sched_free_count),
      .free_low         (cfg.free_low),
      .free_critical    (cfg.free_critical),
      .nonempty         (nonempty_q),
      .under_cap        (die_under_cap),
      .locked           (die_locked),
      .program_held     (program_lookup_q),
      .read_slot_free   (read_slot_free),
      .program_slot_free(program_slot_free),
      .grant_valid      (die_grant_valid),
      .grant            (die_grant),
      .grant_index      (die_grant_index),
      .dequeue_valid    (dequeue_valid_q),
      .dequeue_die      (dequeue_die_q),
      .dequeue_lock     (dequeue_lock_q),
      .dequeue_class    (dequeue_class)
  );

  assign pick_fire   = init_done && die_grant_valid && context_free_valid;
  assign context_pop = pick_fire;

  // DEQUEUE STAGE 0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dequeue_valid_q <= 1'b0;
    end else begin
      dequeue_valid_q <= pick_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_fire) begin
      dequeue_die_q     <= die_grant_index;
      dequeue_context_q <= context_free_index;
      dequeue_lock_q    <= die_grant;
    end
  end

  assign dequeue_queue = {dequeue_die_q, dequeue_class};

  // SLOT CREDITS
  logic read_taken;
  logic program_taken;
  logic read_issued;
  logic program_issued;
  logic [$clog2(READ_SLOTS+1)-1:0] read_slot_count;
  logic [$clog2(PROGRAM_SLOTS+1)-1:0] program_slot_count;
  // verilator lint_off UNUSEDSIGNAL
  logic read_slot_any;  // watched by the bound checker
  logic program_slot_any;  // watched by the bound checker
  // verilator lint_on UNUSEDSIGNAL

  // Slots are taken once the class is known, a cycle after the pick, so a pick also leaves room
  // for the dequeue ahead of it. A program pick needs a free read slot as well, because its die
  // may turn to a read before the class is fixed. An erase is one beat and takes a read slot.
  assign read_taken = dequeue_valid_q &&
      (dequeue_class inside {SCHED_MAP_READ, SCHED_HOST_READ, SCHED_GC_READ, SCHED_ERASE});
  assign program_taken = dequeue_valid_q && !read_taken;
  assign read_slot_free = read_slot_count > $bits(read_slot_count)'(dequeue_valid_q);
  assign program_slot_free = program_slot_count > $bits(program_slot_count)'(dequeue_valid_q);

  mm_credit #(
      .CREDITS(READ_SLOTS)
  ) u_read_credit (
      .clk          (clk),
      .rst_n        (rst_n),
      .credit_take  (read_taken),
      .credit_return(read_issued),
      .available    (read_slot_any),
      .count        (read_slot_count)
  );

  mm_credit #(
      .CREDITS(PROGRAM_SLOTS)
  ) u_program_credit (
      .clk          (clk),
      .rst_n        (rst_n),
      .credit_take  (program_taken),
      .credit_return(program_issued),
      .available    (program_slot_any),
      .count        (program_slot_count)
  );

  // HEAD TABLES
  pool_index_t head_a_rd_data;
  pool_index_t head_b_rd_data;
  logic head_b_write;
  queue_t head_b_queue;
  pool_index_t head_b_index;

  mm_ram_1r1w #(
      .DEPTH(QUEUES),
      .WIDTH(POOL_W)
  ) u_head_a_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (dequeue_valid_q),
      .rd_addr(dequeue_queue),
      .rd_data(head_a_rd_data),
      .wr_en  (enqueue_valid_q && !enqueue_link),
      .wr_addr(enqueue_queue_q),
      .wr_data(enqueue_index_q)
  );

  mm_ram_1r1w #(
      .DEPTH(QUEUES),
      .WIDTH(POOL_W)
  ) u_head_b_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (dequeue_valid_q),
      .rd_addr(dequeue_queue),
      .rd_data(head_b_rd_data),
      .wr_en  (head_b_write),
      .wr_addr(head_b_queue),
      .wr_data(head_b_index)
  );

  // DEQUEUE STAGE 1
  queue_t dequeue1_queue;
  logic   dequeue1_enqueue_same;
  logic   dequeue1_last;
  logic   dequeue1_forward;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dequeue1_valid_q <= 1'b0;
    end else begin
      dequeue1_valid_q <= dequeue_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (dequeue_valid_q) begin
      dequeue1_die_q     <= dequeue_die_q;
      dequeue1_class_q   <= dequeue_class;
      dequeue1_context_q <= dequeue_context_q;
      dequeue1_in_b_q    <= head_in_b_q[dequeue_queue];
      dequeue1_lock_q    <= dequeue_lock_q;
    end
  end

  // An enqueue to the same list in this cycle links behind the head, so the list stays non-empty
  // and the new index is forwarded as the next pointer the RAM read cannot see yet.
  assign dequeue1_queue        = {dequeue1_die_q, dequeue1_class_q};
  assign dequeue_head          = dequeue1_in_b_q ? head_b_rd_data : head_a_rd_data;
  assign dequeue_rd_en         = dequeue1_valid_q;
  assign dequeue1_enqueue_same = enqueue_valid_q && (enqueue_queue_q == dequeue1_queue);
  assign dequeue1_last         = !has_next_q[dequeue_head] && !dequeue1_enqueue_same;
  assign dequeue1_forward      = !has_next_q[dequeue_head] && dequeue1_enqueue_same;
  assign pool_push             = dequeue1_valid_q;
  assign pool_push_index       = dequeue_head;

  // DEQUEUE STAGE 2
  queue_t dequeue2_queue_q;
  context_t dequeue2_context_q;
  logic dequeue2_last_q;
  logic dequeue2_forward_q;
  pool_index_t dequeue2_forward_index_q;
  sched_build_t dequeue2_op;
  sched_route_t dequeue2_route;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dequeue2_valid_q <= 1'b0;
    end else begin
      dequeue2_valid_q <= dequeue1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (dequeue1_valid_q) begin
      dequeue2_die_q           <= dequeue1_die_q;
      dequeue2_lock_q          <= dequeue1_lock_q;
      dequeue2_queue_q         <= dequeue1_queue;
      dequeue2_context_q       <= dequeue1_context_q;
      dequeue2_last_q          <= dequeue1_last;
      dequeue2_forward_q       <= dequeue1_forward;
      dequeue2_forward_index_q <= enqueue_index_q;
    end
  end

  assign head_b_write            = dequeue2_valid_q && !dequeue2_last_q;
  assign head_b_queue            = dequeue2_queue_q;
  assign head_b_index            = dequeue2_forward_q ? dequeue2_forward_index_q : next_rd_data;

  assign dequeue2_op.entry       = entry_rd_data;
  assign dequeue2_op.die         = die_t'(dequeue2_die_q);
  assign dequeue2_route.op_class = entry_rd_data.op_class;
  assign dequeue2_route.ctx      = entry_rd_data.ctx;
  assign dequeue2_route.die      = die_t'(dequeue2_die_q);

  // LIST FLAGS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nonempty_q  <= '0;
      head_in_b_q <= '0;
    end else begin
      for (int queue = 0; queue < QUEUES; queue++) begin
        if (enqueue_valid_q && (enqueue_queue_q == QUEUE_W'(queue))) begin
          nonempty_q[queue] <= 1'b1;
        end else if (dequeue1_valid_q && dequeue1_last && (dequeue1_queue == QUEUE_W'(queue))) begin
          nonempty_q[queue] <= 1'b0;
        end
        if (enqueue_valid_q && !enqueue_link && (enqueue_queue_q == QUEUE_W'(queue))) begin
          head_in_b_q[queue] <= 1'b0;
        end else if (head_b_write && (head_b_queue == QUEUE_W'(queue))) begin
          head_in_b_q[queue] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      has_next_q <= '0;
    end else begin
      for (int index = 0; index < POOL_ENTRIES; index++) begin
        if (enqueue_link && (enqueue_tail == POOL_W'(index))) begin
          has_next_q[index] <= 1'b1;
        end else if (enqueue_valid_q && (enqueue_index_q == POOL_W'(index))) begin
          has_next_q[index] <= 1'b0;
        end
      end
    end
  end

  // ISSUE AND STATUS
  logic program_built;
  die_t program_built_die;
  logic header_issued;
  op_id_t header_op_id;
  logic flash_read_issued;
  logic route_done;
  logic [DIE_INDEX_W-1:0] route_done_die;

  mm_sched_issue #(
      .CHANNELS     (CHANNELS),
      .PLANES       (PLANES),
      .CONTEXTS     (CONTEXTS),
      .READ_SLOTS   (READ_SLOTS),
      .PROGRAM_SLOTS(PROGRAM_SLOTS)
  ) u_issue (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .build_valid               (dequeue2_valid_q),
      .build_context             (dequeue2_context_q),
      .build_op                  (dequeue2_op),
      .table_lookup              (rebuild_sched_table),
      .sched_blk_pblock_req_valid(sched_blk_pblock_req_valid),
      .sched_blk_pblock_req_ready(sched_blk_pblock_req_ready),
      .sched_blk_pblock_req      (sched_blk_pblock_req),
      .blk_sched_pblock_rsp_valid(blk_sched_pblock_rsp_valid),
      .blk_sched_pblock_rsp      (blk_sched_pblock_rsp),
      .sched_alloc_beat_req_valid(sched_alloc_beat_req_valid),
      .sched_alloc_beat_req_ready(sched_alloc_beat_req_ready),
      .sched_alloc_beat_req      (sched_alloc_beat_req),
      .alloc_sched_beat_valid    (alloc_sched_beat_valid),
      .alloc_sched_beat          (alloc_sched_beat),
      .m_fw_tvalid               (m_fw_tvalid),
      .m_fw_tready               (m_fw_tready),
      .m_fw_tdata                (m_fw_tdata),
      .m_fw_tlast                (m_fw_tlast),
      .m_fw_tdest                (m_fw_tdest),
      .read_issued               (read_issued),
      .flash_read_issued         (flash_read_issued),
      .program_issued            (program_issued),
      .program_built             (program_built),
      .program_built_die         (program_built_die),
      .header_issued             (header_issued),
      .header_op_id              (header_op_id)
  );

  mm_sched_route #(
      .DIES    (DIES),
      .CONTEXTS(CONTEXTS)
  ) u_route (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .init_done                  (init_done),
      .s_fs_tvalid                (s_fs_tvalid),
      .s_fs_tready                (s_fs_tready),
      .s_fs_tdata                 (s_fs_tdata),
      .route_write                (dequeue2_valid_q),
      .route_write_context        (dequeue2_context_q),
      .route_write_entry          (dequeue2_route),
      .header_issued              (header_issued),
      .header_op_id               (header_op_id),
      .read_issued                (flash_read_issued),
      .context_free               (context_push),
      .context_free_index         (context_push_index),
      .route_done                 (route_done),
      .route_done_die             (route_done_die),
      .sched_cmd_read_done_valid  (sched_cmd_read_done_valid),
      .sched_cmd_read_done        (sched_cmd_read_done),
      .sched_mshr_read_done_valid (sched_mshr_read_done_valid),
      .sched_mshr_read_done       (sched_mshr_read_done),
      .sched_gc_read_done_valid   (sched_gc_read_done_valid),
      .sched_gc_read_done         (sched_gc_read_done),
      .sched_gc_erase_done_valid  (sched_gc_erase_done_valid),
      .sched_gc_erase_done        (sched_gc_erase_done),
      .sched_alloc_prog_done_valid(sched_alloc_prog_done_valid),
      .sched_alloc_prog_done      (sched_alloc_prog_done),
      .sched_csr_stat             (sched_csr_stat),
      .sched_csr_irq              (sched_csr_irq)
  );

  // PROGRAM ORDER
  // Block lookups can answer out of order, and program slots fill in answer order. A die therefore
  // dequeues its next program only once the block lookup of its previous one has answered.
  for (genvar die = 0; die < DIES; die++) begin : g_program_lookup
    logic lookup_start;
    logic lookup_end;

    assign lookup_start = program_taken && (dequeue_die_q == DIE_INDEX_W'(die));
    assign lookup_end   = program_built && (program_built_die == die_t'(die));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        program_lookup_q[die] <= 1'b0;
      end else if (lookup_start) begin
        program_lookup_q[die] <= 1'b1;
      end else if (lookup_end) begin
        program_lookup_q[die] <= 1'b0;
      end
    end
  end

  // OUTSTANDING COUNTS

  for (genvar die = 0; die < DIES; die++) begin : g_outstanding
    logic count_up;
    logic count_down;

    assign count_up   = pick_fire && die_grant[die];
    assign count_down = route_done && (route_done_die == DIE_INDEX_W'(die));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        outstanding_q[die] <= '0;
      end else if (count_up != count_down) begin
        outstanding_q[die] <= count_up ? outstanding_q[die] + CAP_W'(1) :
            outstanding_q[die] - CAP_W'(1);
      end
    end
  end

endmodule
