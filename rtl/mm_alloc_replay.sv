// Slots of failed programs waiting to be placed again, stream holds until mm_fail answers, and planes left out.
module mm_alloc_replay
  import mm_pkg::*;
#(
    parameter int unsigned CHANNELS = MM_CHANNELS,
    parameter int unsigned WAYS = MM_WAYS,
    parameter int unsigned PLANES = MM_PLANES,
    parameter int unsigned PAGES_PER_BLOCK = MM_PAGES_PER_BLOCK,
    localparam int unsigned UNIT_W = mm_log2(PAGES_PER_BLOCK) + mm_log2(CHANNELS * WAYS),
    localparam int unsigned FILL_W = MM_BEAT_W + 1,
    localparam int unsigned STREAMS = 4
) (
    input logic clk,
    input logic rst_n,

    // FAILED SLOTS
    input  logic                        replay_push,
    input  alloc_replay_t               replay_push_data,
    output logic                        replay_valid,
    output alloc_replay_t               replay_head,
    input  logic                        replay_pop,
    output logic          [STREAMS-1:0] replay_owns,
    output logic          [STREAMS-1:0] replay_offer,

    // FAIL REPORTS AND ANSWERS
    input  logic         report_stall,
    input  logic         report_valid,
    input  fail_prog_t   report,
    input  stream_e      report_stream,
    input  logic         report_held,
    input  logic         report_image,
    output logic         image_answer_valid,
    output logic         image_answer_skipped,
    input  logic         fail_alloc_answer_valid,
    input  fail_answer_t fail_alloc_answer,

    // STREAM POSITIONS
    input logic    [STREAMS-1:0]             stream_open,
    input logic    [STREAMS-1:0]             stream_placing,
    input sb_t     [STREAMS-1:0]             stream_sb,
    input logic    [STREAMS-1:0][UNIT_W-1:0] stream_unit,
    input logic    [STREAMS-1:0][FILL_W-1:0] stream_fill,
    input logic                              unit_write,
    input stream_e                           unit_stream,
    input logic                              grant_valid,
    input stream_e                           grant_stream,

    // PLACEMENT TERMS
    output logic [STREAMS-1:0]             stream_hold,
    output logic [STREAMS-1:0]             stream_owed,
    output logic [STREAMS-1:0][       3:0] stream_planes,
    output logic [STREAMS-1:0][FILL_W-1:0] stream_slot,
    output logic [STREAMS-1:0][FILL_W-1:0] stream_fill_next,
    output logic [STREAMS-1:0]             stream_completes
);

  localparam int unsigned DIES = CHANNELS * WAYS;
  localparam int unsigned DIE_W = mm_log2(DIES);
  localparam int unsigned UNIT_SLOTS = PLANES * MM_SLOTS_PER_PAGE;
  localparam int unsigned HOLD_W = MM_PROG_W + 1;
  localparam logic [FILL_W-1:0] FULL = FILL_W'(UNIT_SLOTS);
  localparam logic [3:0] PLANE_MASK = 4'((1 << PLANES) - 1);

  typedef struct packed {
    stream_e stream;
    sb_t     sb;
    die_t    die;
    logic    held;
    logic    image;
  } pending_t;

  // Next slot index at or after index that lies in a present plane, or FULL
  function automatic logic [FILL_W-1:0] next_present(logic [FILL_W-1:0] index, logic [3:0] planes);
    logic [FILL_W-1:0] result;
    result = FULL;
    if (index >= FULL) begin
      result = FULL;
    end else if (index[MM_SLOT_W-1:0] != '0) begin
      result = index;
    end else begin
      for (int plane = PLANES - 1; plane >= 0; plane--) begin
        if (planes[plane] && (FILL_W'(plane * MM_SLOTS_PER_PAGE) >= index)) begin
          result = FILL_W'(plane * MM_SLOTS_PER_PAGE);
        end
      end
    end
    return result;
  endfunction

  // REPORTS AWAITING THEIR ANSWER
  // mm_fail answers the program fails in the order they were reported, at the earliest some cycles
  // after the report, so the read of an entry never meets its write. The queue has a place for
  // every program entry.
  pending_t                 pending_in;
  pending_t                 pending_head;
  pending_t                 pending_q;
  logic     [          3:0] pending_skip_q;
  logic                     pending_valid_q;
  logic     [MM_PROG_W-1:0] pending_write_q;
  logic     [MM_PROG_W-1:0] pending_read_q;
  logic                     answer_q;
  logic     [          3:0] skipped_q;

  assign pending_in = '{
          stream: report_stream,
          sb: report.sb,
          die: report.die,
          held: report_held,
          image: report_image
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_write_q <= '0;
      pending_read_q  <= '0;
    end else begin
      if (report_valid) begin
        pending_write_q <= pending_write_q + MM_PROG_W'(1);
      end
      if (fail_alloc_answer_valid) begin
        pending_read_q <= pending_read_q + MM_PROG_W'(1);
      end
    end
  end

  mm_ram_1r1w #(
      .DEPTH(MM_PROGRAMS),
      .WIDTH($bits(pending_t))
  ) u_pending (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (fail_alloc_answer_valid),
      .rd_addr(pending_read_q),
      .rd_data(pending_head),
      .wr_en  (report_valid),
      .wr_addr(pending_write_q),
      .wr_data(pending_in)
  );

  // The entry read from the RAM is registered before its superblock is compared, and the answer
  // takes effect one cycle later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_q        <= 1'b0;
      pending_valid_q <= 1'b0;
    end else begin
      answer_q        <= fail_alloc_answer_valid;
      pending_valid_q <= answer_q;
    end
  end

  always_ff @(posedge clk) begin
    if (fail_alloc_answer_valid) begin
      skipped_q <= fail_alloc_answer.skipped & PLANE_MASK;
    end
    if (answer_q) begin
      pending_q      <= pending_head;
      pending_skip_q <= skipped_q;
    end
  end

  // Answers to failed image programs go to the image writer, which holds no stream
  assign image_answer_valid   = pending_valid_q && pending_q.image;
  assign image_answer_skipped = pending_skip_q != '0;

  // HOLDS
  // A held stream finalizes no unit of its superblock until the answer, so no program at or above
  // the switch page is built before the remap is written. In the cycles that read the failed
  // program and register its report every stream is held, because the stream is known only then.
  logic              answer_held;
  logic [HOLD_W-1:0] hold_count_q[STREAMS];

  assign answer_held = pending_valid_q && pending_q.held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        hold_count_q[stream] <= '0;
      end
    end else begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        logic add;
        logic remove;
        add = report_valid && report_held && (report_stream == stream_e'(stream));
        remove = answer_held && (pending_q.stream == stream_e'(stream));
        if (add != remove) begin
          hold_count_q[stream] <= add ? hold_count_q[stream] + HOLD_W'(1) :
              hold_count_q[stream] - HOLD_W'(1);
        end
      end
    end
  end

  always_comb begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      stream_hold[stream] = report_stall || (hold_count_q[stream] != '0);
    end
  end

  // ANSWERS OWED
  // A stream closes its superblock only once every fail it reported has been answered. mm_fail
  // sets the summary mark of a failed summary page before its answer, so the superblock cannot
  // become a victim without it.
  logic [HOLD_W-1:0] owed_count_q[STREAMS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        owed_count_q[stream] <= '0;
      end
    end else begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        logic add;
        logic remove;
        add = report_valid && !report_image && (report_stream == stream_e'(stream));
        remove = pending_valid_q && !pending_q.image && (pending_q.stream == stream_e'(stream));
        if (add != remove) begin
          owed_count_q[stream] <= add ? owed_count_q[stream] + HOLD_W'(1) :
              owed_count_q[stream] - HOLD_W'(1);
        end
      end
    end
  end

  always_comb begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      stream_owed[stream] = report_stall || (owed_count_q[stream] != '0);
    end
  end

  // FAILED SLOT STORE
  // Every stream has its own region of the store, as deep as the slots of the program table. New
  // slots enter a stream only while its region is empty, so the slots of one stream waiting here or
  // in flight never outnumber the table and a push always finds room. The completion engine
  // therefore never waits for the store, and a stream that waits for its next superblock blocks no
  // other stream.
  localparam int unsigned STORE_W = $clog2(MM_PROGRAMS * UNIT_SLOTS);
  localparam int unsigned HEAD_DEPTH = 2;
  localparam int unsigned HEAD_COUNT_W = $clog2(HEAD_DEPTH + 1);

  logic                             store_bypass;
  logic                             store_write;
  logic                             store_read;
  stream_e                          push_stream;
  stream_e                          fetch_stream;
  alloc_replay_t                    store_read_data;
  logic          [     STORE_W+1:0] store_address;
  logic          [     STREAMS-1:0] store_empty;
  logic          [     STREAMS-1:0] fetch_want;
  logic          [     STREAMS-1:0] fetch_land_q;
  logic          [       STORE_W:0] store_write_q   [STREAMS];
  logic          [       STORE_W:0] store_read_q    [STREAMS];
  alloc_replay_t                    head_q          [STREAMS];
  alloc_replay_t                    behind_q        [STREAMS];
  logic          [HEAD_COUNT_W-1:0] head_count_q    [STREAMS];
  logic          [     STREAMS-1:0] head_valid;
  logic          [     STREAMS-1:0] stream_pop;
  logic          [     STREAMS-1:0] candidate;
  logic          [             1:0] select_q;
  logic          [             1:0] select_next;

  assign push_stream = replay_push_data.stream;

  // A slot goes straight to the head buffer while nothing of its stream waits in the RAM, so the
  // common case costs no RAM access.
  assign store_bypass = replay_push && store_empty[push_stream] && !fetch_land_q[push_stream] &&
      (head_count_q[push_stream] != HEAD_COUNT_W'(HEAD_DEPTH));
  assign store_write = replay_push && !store_bypass;

  // Fetch
  // The RAM has one port and a push never waits, so a fetch takes the cycles without a write.
  always_comb begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      store_empty[stream] = store_write_q[stream] == store_read_q[stream];
      fetch_want[stream] = !store_empty[stream] &&
          (32'(head_count_q[stream]) + 32'(fetch_land_q[stream]) < HEAD_DEPTH);
    end
    fetch_stream = STREAM_HOT;
    for (int stream = STREAMS - 1; stream >= 0; stream--) begin
      if (fetch_want[stream]) begin
        fetch_stream = stream_e'(stream);
      end
    end
  end

  assign store_read = !store_write && (fetch_want != '0);
  assign store_address = store_write ? {push_stream, store_write_q[push_stream][STORE_W-1:0]} :
      {fetch_stream, store_read_q[fetch_stream][STORE_W-1:0]};

  mm_ram_1p #(
      .DEPTH(STREAMS << STORE_W),
      .WIDTH($bits(alloc_replay_t))
  ) u_store (
      .clk    (clk),
      .rst_n  (rst_n),
      .en     (store_write || store_read),
      .we     (store_write),
      .addr   (store_address),
      .wr_data(replay_push_data),
      .rd_data(store_read_data)
  );

  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_stream
    logic          write_here;
    logic          read_here;
    logic          arrive;
    alloc_replay_t arrive_data;

    assign write_here = store_write && (push_stream == stream_e'(stream));
    assign read_here = store_read && (fetch_stream == stream_e'(stream));
    assign head_valid[stream] = head_count_q[stream] != '0;
    assign stream_pop[stream] = replay_pop && (select_q == 2'(stream));
    assign replay_offer[stream] = head_valid[stream] && (select_q == 2'(stream));
    assign replay_owns[stream] = !store_empty[stream] || fetch_land_q[stream] || head_valid[stream];

    // Pointers
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        store_write_q[stream] <= '0;
        store_read_q[stream]  <= '0;
        fetch_land_q[stream]  <= 1'b0;
      end else begin
        if (write_here) begin
          store_write_q[stream] <= store_write_q[stream] + (STORE_W + 1)'(1);
        end
        if (read_here) begin
          store_read_q[stream] <= store_read_q[stream] + (STORE_W + 1)'(1);
        end
        fetch_land_q[stream] <= read_here;
      end
    end

    // Head buffer
    assign arrive = fetch_land_q[stream] || (store_bypass && (push_stream == stream_e'(stream)));
    assign arrive_data = fetch_land_q[stream] ? store_read_data : replay_push_data;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_count_q[stream] <= '0;
      end else if (arrive != stream_pop[stream]) begin
        head_count_q[stream] <= arrive ? head_count_q[stream] + HEAD_COUNT_W'(1) :
            head_count_q[stream] - HEAD_COUNT_W'(1);
      end
    end

    always_ff @(posedge clk) begin
      if (stream_pop[stream]) begin
        head_q[stream] <= (head_count_q[stream] == HEAD_COUNT_W'(1)) ? arrive_data :
            behind_q[stream];
      end else if (arrive && (head_count_q[stream] == '0)) begin
        head_q[stream] <= arrive_data;
      end
      if (arrive && (head_count_q[stream] == HEAD_COUNT_W'(stream_pop[stream] ? 2 : 1))) begin
        behind_q[stream] <= arrive_data;
      end
    end
  end

  // HEAD SELECTION
  // One head is offered to the placement. The choice stays while its stream places and otherwise
  // moves to the next stream that has slots, is open and is not held.
  always_comb begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      candidate[stream] = replay_owns[stream] && stream_placing[stream] &&
          (hold_count_q[stream] == '0);
    end
    select_next = select_q;
    for (int offset = STREAMS - 1; offset > 0; offset--) begin
      if (candidate[2'(select_q+2'(offset))]) begin
        select_next = select_q + 2'(offset);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_q <= '0;
    end else if (!replay_pop) begin
      select_q <= select_next;
    end
  end

  assign replay_valid = head_valid[select_q];
  assign replay_head  = head_q[select_q];

  // PLANES LEFT OUT
  // Each stream keeps the present planes of every die of its superblock, and a copy of the mask of
  // the die of its open unit, which the placement reads.
  logic [3:0] present_q     [STREAMS] [DIES];
  logic [3:0] planes_q      [STREAMS];
  logic       answer_applies[STREAMS];

  always_comb begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      answer_applies[stream] = answer_held && (pending_q.stream == stream_e'(stream)) &&
          stream_open[stream] && (stream_sb[stream] == pending_q.sb);
    end
  end

  always_ff @(posedge clk) begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      for (int die = 0; die < DIES; die++) begin
        if (grant_valid && (grant_stream == stream_e'(stream))) begin
          present_q[stream][die] <= PLANE_MASK;
        end else if (answer_applies[stream] && (pending_q.die == die_t'(die))) begin
          present_q[stream][die] <= present_q[stream][die] & ~pending_skip_q;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        planes_q[stream] <= PLANE_MASK;
      end
    end else begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        logic [DIE_W-1:0] die_now;
        logic [DIE_W-1:0] die_next;
        die_now  = DIE_W'(stream_unit[stream]);
        die_next = die_now + DIE_W'(1);
        if (grant_valid && (grant_stream == stream_e'(stream))) begin
          planes_q[stream] <= PLANE_MASK;
        end else if (unit_write && (unit_stream == stream_e'(stream))) begin
          planes_q[stream] <= present_q[stream][die_next];
        end else if (answer_applies[stream] && (32'(pending_q.die) == 32'(die_now)) &&
                     (stream_fill[stream] == '0)) begin
          // An open unit that holds slots was counted below the switch page and keeps its planes
          planes_q[stream] <= planes_q[stream] & ~pending_skip_q;
        end
      end
    end
  end

  // SLOT POSITIONS
  // A slot goes to the first free index of a present plane, so an empty unit starts at its first
  // present plane and a placement skips the planes left out. The unit completes at the last slot
  // of its last present plane. That compare takes the place of the fill adder on the path into the
  // action choice, and all its terms come from flops.
  always_comb begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      logic [FILL_W-1:0] step;
      logic [FILL_W-1:0] first_slot;
      logic [FILL_W-1:0] last_slot;
      step = (stream == int'(STREAM_MAP)) ? FILL_W'(MM_SLOTS_PER_PAGE) : FILL_W'(1);
      first_slot = next_present('0, planes_q[stream]);
      last_slot = '0;
      for (int plane = 0; plane < PLANES; plane++) begin
        if (planes_q[stream][plane]) begin
          last_slot = FILL_W'((plane + 1) * MM_SLOTS_PER_PAGE) - step;
        end
      end
      stream_planes[stream] = planes_q[stream];
      stream_slot[stream] = (stream_fill[stream] == '0) ? first_slot : stream_fill[stream];
      stream_fill_next[stream] = next_present(stream_slot[stream] + step, planes_q[stream]);
      stream_completes[stream] = (stream_fill[stream] == '0) ? (first_slot == last_slot) :
          (stream_fill[stream] == last_slot);
    end
  end

  // UNUSED FIELDS
  logic unused_inputs;
  assign unused_inputs = ^{report.prog, report.page, report.fail_mask,
      report.switch_page, report.switch_ok, fail_alloc_answer.prog, fail_alloc_answer.spared};

endmodule
