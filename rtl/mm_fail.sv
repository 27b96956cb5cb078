// Program and erase fail handling: spare choice per plane, remap and retire requests, statistics.
module mm_fail
  import mm_pkg::*;
#(
    parameter int unsigned CHANNELS = MM_CHANNELS,
    parameter int unsigned WAYS = MM_WAYS,
    parameter int unsigned PLANES = MM_PLANES,
    parameter int unsigned PAGES_PER_BLOCK = MM_PAGES_PER_BLOCK,
    parameter int unsigned SUPERBLOCKS = MM_SUPERBLOCKS
) (
    input logic clk,
    input logic rst_n,
    // Only the spare limit is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // PROGRAM FAILS
    input  logic         alloc_fail_prog_valid,
    input  fail_prog_t   alloc_fail_prog,
    output logic         fail_alloc_answer_valid,
    output fail_answer_t fail_alloc_answer,

    // ERASE FAILS
    input logic        gc_fail_erase_valid,
    input fail_erase_t gc_fail_erase,

    // BLOCK TABLE
    output logic          fail_blk_remap_valid,
    input  logic          fail_blk_remap_ready,
    output fail_remap_t   fail_blk_remap,
    input  logic          blk_fail_remap_entry_valid,
    output logic          fail_blk_remap_write,
    input  logic          blk_fail_remap_done_valid,
    input  remap_result_e blk_fail_remap_done,
    input  blk_map_t      blk_fail_remap_map,          // entry the remap will write
    output logic          fail_blk_retire_valid,
    output sb_t           fail_blk_retire,
    output logic          fail_blk_summary_valid,
    output sb_t           fail_blk_summary,
    output logic          fail_blk_busy,
    input  logic          blk_fail_format_start,
    input  logic          blk_fail_factory_valid,
    input  blk_spare_t    blk_fail_factory,
    input  logic          blk_fail_retired_valid,
    input  sb_t           blk_fail_retired,
    output logic          fail_blk_retired_ack,

    // JOURNAL
    output logic           fail_ckpt_event_valid,
    input  logic           fail_ckpt_event_ready,
    output journal_event_t fail_ckpt_event,
    input  logic           ckpt_fail_event_ack,

    output fail_stat_t fail_csr_stat,
    output logic       fail_csr_irq
);

  // GEOMETRY
  localparam int unsigned DIES = CHANNELS * WAYS;
  localparam int unsigned PLANE_W = mm_log2(PLANES);
  localparam int unsigned PLANES_TOTAL = DIES * PLANES;
  localparam int unsigned PLANE_INDEX_W = (PLANES_TOTAL > 1) ? $clog2(PLANES_TOTAL) : 1;
  localparam int unsigned PROG_DEPTH = MM_PROGRAMS;
  localparam int unsigned ERASE_DEPTH = 2 * DIES;  // both GC lanes erase every die at most once
  localparam int unsigned SIDE_DEPTH = 2;
  localparam int unsigned JOURNAL_DEPTH = 4;
  localparam logic [3:0] PLANE_MASK = 4'((1 << PLANES) - 1);
  localparam int unsigned UNIT_SLOTS = PLANES * MM_SLOTS_PER_PAGE;
  localparam int unsigned UNITS = DIES * PAGES_PER_BLOCK;
  localparam int unsigned SUMMARY_BYTES = UNITS * UNIT_SLOTS * 4;
  localparam int unsigned UNIT_FLASH_BYTES = UNIT_SLOTS * 4096;
  localparam int unsigned SUMMARY_UNITS_CEIL = (SUMMARY_BYTES + UNIT_FLASH_BYTES - 1) / UNIT_FLASH_BYTES;
  localparam int unsigned SUMMARY_UNITS = (SUMMARY_UNITS_CEIL > 0) ? SUMMARY_UNITS_CEIL : 1;
  localparam int unsigned FIRST_SUMMARY_DIE = DIES - SUMMARY_UNITS;
  localparam int unsigned SUMMARY_SLOTS = (SUMMARY_BYTES + 4095) / 4096;
  localparam int unsigned SUMMARY_READS = (SUMMARY_SLOTS + MM_SLOTS_PER_PAGE - 1) / MM_SLOTS_PER_PAGE;

  typedef logic [PLANE_INDEX_W-1:0] plane_index_t;

  function automatic plane_index_t plane_index(die_t die, logic [MM_PLANE_W-1:0] plane);
    return plane_index_t'(((32'(die) & (DIES - 1)) << PLANE_W) | (32'(plane) & (PLANES - 1)));
  endfunction

  // A plane page of the summary sits on the last page of each plane from FIRST_SUMMARY_DIE up
  function automatic logic summary_plane(die_t die, logic [MM_PLANE_W-1:0] plane);
    int unsigned page;
    page = ((32'(die) - FIRST_SUMMARY_DIE) << PLANE_W) | (32'(plane) & (PLANES - 1));
    return 32'(die) >= FIRST_SUMMARY_DIE && page < SUMMARY_READS;
  endfunction

  typedef enum logic [3:0] {
    FAIL_SWEEP,
    FAIL_IDLE,
    FAIL_FACTORY,
    FAIL_LOAD,
    FAIL_PLANE,
    FAIL_DECIDE,
    FAIL_REMAP,
    FAIL_WAIT,
    FAIL_RECORD,
    FAIL_JOURNAL,
    FAIL_WRITE,
    FAIL_RESULT,
    FAIL_FINISH
  } fail_state_e;

  fail_state_e state_q;

  // Open outputs of the primitives, watched by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(PROG_DEPTH+1)-1:0] prog_count;
  logic [$clog2(ERASE_DEPTH+1)-1:0] erase_count;
  logic factory_in_ready;
  logic retired_in_ready;
  logic [$clog2(SIDE_DEPTH+1)-1:0] factory_count;
  logic [$clog2(SIDE_DEPTH+1)-1:0] retired_count;
  logic factory_almost_full;
  logic retired_almost_full;
  logic [$clog2(JOURNAL_DEPTH+1)-1:0] journal_count;
  logic journal_almost_full;
  logic owed_in_ready;
  logic [$clog2(JOURNAL_DEPTH+1)-1:0] owed_count;
  logic owed_almost_full;
  // verilator lint_on UNUSEDSIGNAL

  // INPUT REGISTERS
  logic prog_in_q;
  fail_prog_t prog_in_data_q;
  logic erase_in_q;
  fail_erase_t erase_in_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prog_in_q  <= 1'b0;
      erase_in_q <= 1'b0;
    end else begin
      prog_in_q  <= alloc_fail_prog_valid;
      erase_in_q <= gc_fail_erase_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_fail_prog_valid) begin
      prog_in_data_q <= alloc_fail_prog;
    end
    if (gc_fail_erase_valid) begin
      erase_in_data_q <= gc_fail_erase;
    end
  end

  // ARRIVAL ORDER
  // Each erase fail carries the count of program fails that arrived before it, and a program fail
  // that arrives in the same cycle counts as earlier. The erase is started only once that many
  // program fails have been started, so the spares go out in the order of the flash statuses.
  localparam int unsigned MARK_W = $clog2(PROG_DEPTH + 1);

  typedef struct packed {
    logic [MARK_W-1:0] mark;
    fail_erase_t fail;
  } erase_entry_t;

  logic [MARK_W-1:0] prog_arrived_q;
  logic [MARK_W-1:0] prog_started_q;
  erase_entry_t erase_in_entry;

  assign erase_in_entry = '{mark: prog_arrived_q + MARK_W'(prog_in_q), fail: erase_in_data_q};

  // QUEUES
  logic prog_pop;
  logic prog_empty;
  fail_prog_t prog_head;
  logic erase_pop;
  logic erase_empty;
  erase_entry_t erase_read;
  logic erase_fetch_q;
  logic erase_head_valid_q;
  erase_entry_t erase_head_q;
  fail_erase_t erase_head;
  logic start_erase;
  logic start_prog;

  mm_fail_queue #(
      .WIDTH($bits(fail_prog_t)),
      .DEPTH(PROG_DEPTH)
  ) u_prog_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(prog_in_q),
      .push_data (prog_in_data_q),
      .pop       (prog_pop),
      .pop_data  (prog_head),
      .empty     (prog_empty),
      .count     (prog_count)
  );

  mm_fail_queue #(
      .WIDTH($bits(erase_entry_t)),
      .DEPTH(ERASE_DEPTH)
  ) u_erase_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(erase_in_q),
      .push_data (erase_in_entry),
      .pop       (erase_pop),
      .pop_data  (erase_read),
      .empty     (erase_empty),
      .count     (erase_count)
  );

  // The oldest erase fail waits in a register, where its mark can be compared before it starts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prog_arrived_q <= '0;
      prog_started_q <= '0;
      erase_fetch_q <= 1'b0;
      erase_head_valid_q <= 1'b0;
    end else begin
      prog_arrived_q <= prog_arrived_q + MARK_W'(prog_in_q);
      prog_started_q <= prog_started_q + MARK_W'(prog_pop);
      erase_fetch_q <= erase_pop;
      if (erase_fetch_q) begin
        erase_head_valid_q <= 1'b1;
      end else if (start_erase) begin
        erase_head_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (erase_fetch_q) begin
      erase_head_q <= erase_read;
    end
  end

  assign erase_head = erase_head_q.fail;

  // Format spares and retires at the end of an erase step come many cycles apart, so two entries
  // each are enough.
  logic factory_valid;
  logic factory_pop;
  blk_spare_t factory_head;
  logic retired_valid;
  logic retired_pop;
  sb_t retired_head;

  mm_fifo #(
      .WIDTH($bits(blk_spare_t)),
      .DEPTH(SIDE_DEPTH)
  ) u_factory_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (blk_fail_factory_valid),
      .in_ready   (factory_in_ready),
      .in_data    (blk_fail_factory),
      .out_valid  (factory_valid),
      .out_ready  (factory_pop),
      .out_data   (factory_head),
      .count      (factory_count),
      .almost_full(factory_almost_full)
  );

  mm_fifo #(
      .WIDTH($bits(sb_t)),
      .DEPTH(SIDE_DEPTH)
  ) u_retired_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (blk_fail_retired_valid),
      .in_ready   (retired_in_ready),
      .in_data    (blk_fail_retired),
      .out_valid  (retired_valid),
      .out_ready  (retired_pop),
      .out_data   (retired_head),
      .count      (retired_count),
      .almost_full(retired_almost_full)
  );

  // JOURNAL EVENTS
  logic journal_push;
  logic journal_room;
  journal_event_t journal_in;

  mm_fifo #(
      .WIDTH($bits(journal_event_t)),
      .DEPTH(JOURNAL_DEPTH)
  ) u_journal_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (journal_push),
      .in_ready   (journal_room),
      .in_data    (journal_in),
      .out_valid  (fail_ckpt_event_valid),
      .out_ready  (fail_ckpt_event_ready),
      .out_data   (fail_ckpt_event),
      .count      (journal_count),
      .almost_full(journal_almost_full)
  );

  // ACKNOWLEDGES
  // The journal acknowledges the records of one producer in order, so the kind of each record
  // accepted is queued to name the acknowledge that comes back for it.
  logic owed_valid;
  logic owed_retire;
  logic ack_remap;
  logic ack_retire;

  mm_fifo #(
      .WIDTH(1),
      .DEPTH(JOURNAL_DEPTH)
  ) u_owed_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (fail_ckpt_event_valid && fail_ckpt_event_ready),
      .in_ready   (owed_in_ready),
      .in_data    (fail_ckpt_event.kind == JR_SB_RETIRE),
      .out_valid  (owed_valid),
      .out_ready  (ckpt_fail_event_ack),
      .out_data   (owed_retire),
      .count      (owed_count),
      .almost_full(owed_almost_full)
  );

  assign ack_remap  = ckpt_fail_event_ack && owed_valid && !owed_retire;
  assign ack_retire = ckpt_fail_event_ack && owed_valid && owed_retire;

  // SPARES USED PER PLANE
  logic sweep_start;
  plane_index_t sweep_index_q;
  logic count_read;
  plane_index_t count_read_index;
  pblock_t count_read_data;
  logic count_write;
  plane_index_t count_write_index;
  pblock_t count_write_data;

  assign sweep_start = blk_fail_format_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_index_q <= '0;
    end else if (sweep_start) begin
      sweep_index_q <= '0;
    end else if (state_q == FAIL_SWEEP) begin
      sweep_index_q <= sweep_index_q + 1'b1;
    end
  end

  mm_ram_1r1w #(
      .DEPTH(PLANES_TOTAL),
      .WIDTH(MM_PBLOCK_W)
  ) u_spares (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (count_read),
      .rd_addr(count_read_index),
      .rd_data(count_read_data),
      .wr_en  (count_write),
      .wr_addr(count_write_index),
      .wr_data(count_write_data)
  );

  // EVENT IN HAND
  logic event_erase_q;
  // The fail mask is taken into planes_left_q when the event is loaded
  /* verilator lint_off UNUSEDSIGNAL */
  fail_prog_t event_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [3:0] planes_left_q;
  logic [MM_PLANE_W-1:0] plane_q;
  pblock_t used_q;
  logic [3:0] spared_q;
  logic [3:0] skipped_q;
  fail_remap_t remap_q;
  remap_result_e result_q;
  blk_map_t map_q;
  logic [MM_PLANE_W-1:0] next_plane;

  always_comb begin
    next_plane = '0;
    for (int p = 3; p >= 0; p--) begin
      if (planes_left_q[p]) begin
        next_plane = MM_PLANE_W'(p);
      end
    end
  end

  // ENGINE
  // Factory spares go first, so a format has counted them before any fail can take a spare.
  logic start_factory;
  logic spare_ok;
  pblock_t spare_number;
  logic result_written;
  logic result_refused;
  pblock_t factory_used;
  logic remap_push;
  logic retire_push;

  assign start_factory = state_q == FAIL_IDLE && factory_valid;
  assign start_erase = state_q == FAIL_IDLE && !factory_valid && erase_head_valid_q &&
      erase_head_q.mark == prog_started_q;
  assign start_prog = state_q == FAIL_IDLE && !factory_valid && !start_erase && !prog_empty;

  // Retires bypass the engine, because the erase step holds a retired superblock until its record
  // is acknowledged and would otherwise block a remap waiting in the engine.
  assign remap_push = state_q == FAIL_RECORD && journal_room;
  assign retire_push = retired_valid && journal_room && !remap_push;

  assign factory_pop = state_q == FAIL_FACTORY;
  assign retired_pop = retire_push;
  assign erase_pop = !erase_empty && !erase_head_valid_q && !erase_fetch_q;
  assign prog_pop = start_prog;

  assign spare_number = pblock_t'(SUPERBLOCKS) + count_read_data;
  assign spare_ok = count_read_data < cfg.spare_limit && spare_number < MM_NO_SPARE;
  assign factory_used = factory_head.spare - pblock_t'(SUPERBLOCKS) + 1'b1;
  assign result_written = result_q == REMAP_WRITTEN;
  assign result_refused = result_q == REMAP_REFUSED;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= FAIL_SWEEP;
    end else if (sweep_start) begin
      state_q <= FAIL_SWEEP;
    end else begin
      unique case (state_q)
        FAIL_SWEEP: begin
          if (sweep_index_q == plane_index_t'(PLANES_TOTAL - 1)) begin
            state_q <= FAIL_IDLE;
          end
        end
        FAIL_IDLE: begin
          if (start_factory) begin
            state_q <= FAIL_FACTORY;
          end else if (start_erase || start_prog) begin
            state_q <= FAIL_LOAD;
          end
        end
        FAIL_FACTORY: state_q <= FAIL_IDLE;
        FAIL_LOAD: state_q <= FAIL_PLANE;
        FAIL_PLANE: begin
          if (planes_left_q == '0) begin
            state_q <= FAIL_FINISH;
          end else begin
            state_q <= FAIL_DECIDE;
          end
        end
        FAIL_DECIDE: state_q <= FAIL_REMAP;
        FAIL_REMAP: begin
          if (fail_blk_remap_ready) begin
            state_q <= FAIL_WAIT;
          end
        end
        FAIL_WAIT: begin
          if (blk_fail_remap_entry_valid) begin
            state_q <= FAIL_RECORD;
          end else if (blk_fail_remap_done_valid) begin
            state_q <= FAIL_RESULT;
          end
        end
        FAIL_RECORD: begin
          if (journal_room) begin
            state_q <= FAIL_JOURNAL;
          end
        end
        FAIL_JOURNAL: begin
          if (ack_remap) begin
            state_q <= FAIL_WRITE;
          end
        end
        FAIL_WRITE: begin
          if (blk_fail_remap_done_valid) begin
            state_q <= FAIL_RESULT;
          end
        end
        FAIL_RESULT: state_q <= FAIL_PLANE;
        FAIL_FINISH: state_q <= FAIL_IDLE;
        default: state_q <= FAIL_IDLE;
      endcase
    end
  end

  // An erase event is carried in the program event format with page and switch page 0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_erase_q <= 1'b0;
      planes_left_q <= '0;
      spared_q <= '0;
      skipped_q <= '0;
    end else begin
      if (state_q == FAIL_IDLE) begin
        event_erase_q <= start_erase;
        spared_q <= '0;
        skipped_q <= '0;
      end
      if (state_q == FAIL_LOAD) begin
        planes_left_q <= (event_erase_q ? erase_head.fail_mask : prog_head.fail_mask) & PLANE_MASK;
      end
      if (state_q == FAIL_PLANE && planes_left_q != '0) begin
        planes_left_q[next_plane] <= 1'b0;
      end
      if (state_q == FAIL_RESULT) begin
        if (result_refused) begin
          skipped_q[plane_q] <= 1'b1;
        end else begin
          spared_q[plane_q] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == FAIL_LOAD) begin
      if (event_erase_q) begin
        event_q <= '{
            prog: '0,
            sb: erase_head.sb,
            page: '0,
            die: erase_head.die,
            fail_mask: erase_head.fail_mask,
            switch_page: '0,
            switch_ok: 1'b1
        };
      end else begin
        event_q <= prog_head;
      end
    end
    if (state_q == FAIL_PLANE) begin
      plane_q <= next_plane;
    end
    if (state_q == FAIL_DECIDE) begin
      used_q <= count_read_data;
      remap_q <= '{
          sb: event_q.sb,
          die: event_q.die,
          plane: plane_q,
          spare: spare_ok ? spare_number : MM_NO_SPARE,
          switch_page: event_q.switch_page,
          failed_page: event_q.page,
          erase: event_erase_q,
          spare_ok: spare_ok && event_q.switch_ok
      };
    end
    if (state_q == FAIL_WAIT && blk_fail_remap_entry_valid) begin
      map_q <= blk_fail_remap_map;
    end
    if (blk_fail_remap_done_valid) begin
      result_q <= blk_fail_remap_done;
    end
  end

  // SPARE COUNTS
  always_comb begin
    count_read = 1'b0;
    count_read_index = plane_index(event_q.die, next_plane);
    count_write = 1'b0;
    count_write_index = sweep_index_q;
    count_write_data = '0;
    if (start_factory) begin
      count_read = 1'b1;
      count_read_index = plane_index(factory_head.die, factory_head.plane);
    end else if (state_q == FAIL_PLANE) begin
      count_read = planes_left_q != '0;
    end
    if (state_q == FAIL_SWEEP) begin
      count_write = 1'b1;
    end else if (state_q == FAIL_FACTORY) begin
      // Kept spares of a plane come in any order, so the count only grows
      count_write = factory_used > count_read_data;
      count_write_index = plane_index(factory_head.die, factory_head.plane);
      count_write_data = factory_used;
    end else if (state_q == FAIL_RESULT && result_written) begin
      count_write = 1'b1;
      count_write_index = plane_index(remap_q.die, remap_q.plane);
      count_write_data = used_q + 1'b1;
    end
  end

  // SPARES LEFT
  localparam pblock_t SPARE_NUMBERS = MM_NO_SPARE - pblock_t'(SUPERBLOCKS);

  pblock_t most_used_q;
  pblock_t spare_room_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      most_used_q  <= '0;
      spare_room_q <= SPARE_NUMBERS;
    end else begin
      if (sweep_start) begin
        most_used_q <= '0;
      end else if (count_write && state_q != FAIL_SWEEP && count_write_data > most_used_q) begin
        most_used_q <= count_write_data;
      end
      spare_room_q <= cfg.spare_limit < SPARE_NUMBERS ? cfg.spare_limit : SPARE_NUMBERS;
    end
  end

  // REQUESTS
  assign fail_blk_remap_valid = state_q == FAIL_REMAP;
  assign fail_blk_remap = remap_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_blk_remap_write    <= 1'b0;
      fail_blk_retired_ack    <= 1'b0;
      fail_blk_retire_valid   <= 1'b0;
      fail_blk_summary_valid  <= 1'b0;
      fail_alloc_answer_valid <= 1'b0;
    end else begin
      fail_blk_remap_write <= state_q == FAIL_JOURNAL && ack_remap;
      fail_blk_retired_ack <= ack_retire;
      fail_blk_retire_valid <= state_q == FAIL_RESULT && result_refused;
      fail_blk_summary_valid  <= state_q == FAIL_RESULT && result_refused && !event_erase_q &&
          summary_plane(
          remap_q.die, remap_q.plane
      );
      fail_alloc_answer_valid <= state_q == FAIL_FINISH && !event_erase_q;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == FAIL_RESULT) begin
      fail_blk_retire  <= remap_q.sb;
      fail_blk_summary <= remap_q.sb;
    end
    if (state_q == FAIL_FINISH) begin
      fail_alloc_answer <= '{prog: event_q.prog, spared: spared_q, skipped: skipped_q};
    end
  end

  // Fails sit in the input registers for a cycle before they count in the queues
  assign fail_blk_busy = prog_in_q || erase_in_q || !prog_empty || !erase_empty ||
      erase_fetch_q || erase_head_valid_q || (state_q != FAIL_IDLE && state_q != FAIL_SWEEP);

  // JOURNAL
  journal_remap_t journal_remap;

  assign journal_remap = '{sb: remap_q.sb, die: remap_q.die, plane: remap_q.plane, map: map_q};

  always_comb begin
    journal_push = 1'b0;
    journal_in   = '{kind: JR_NONE, payload: '0};
    if (remap_push) begin
      journal_push = 1'b1;
      journal_in   = '{kind: JR_REMAP, payload: MM_JOURNAL_PAYLOAD_W'(journal_remap)};
    end else if (retire_push) begin
      journal_push = 1'b1;
      journal_in   = '{kind: JR_SB_RETIRE, payload: MM_JOURNAL_PAYLOAD_W'(retired_head)};
    end
  end

  // STATISTICS AND INTERRUPT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_csr_stat <= '0;
      fail_csr_stat.spares_left <= SPARE_NUMBERS;
      fail_csr_irq <= 1'b0;
    end else begin
      fail_csr_stat.prog_fail <= prog_in_q;
      fail_csr_stat.erase_fail <= erase_in_q;
      fail_csr_stat.retired <= retire_push;
      fail_csr_stat.remap <= state_q == FAIL_RESULT && result_written;
      fail_csr_stat.spares_left <= spare_room_q > most_used_q ? spare_room_q - most_used_q : '0;
      fail_csr_irq <= state_q == FAIL_RESULT && result_refused;
    end
  end

endmodule
