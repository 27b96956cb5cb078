// Finds the head and the latest complete root of the journal and replays it after a power cut.
module mm_rebuild_journal
  import mm_pkg::*;
#(
    parameter int unsigned BEATS = 128  // journal beats read ahead
) (
    input logic clk,
    input logic rst_n,

    input logic [MM_DRAM_ADDR_W-1:0] journal_base,
    input logic [MM_JOURNAL_SIZE_W-1:0] journal_size,  // bytes

    input  logic            start,
    output logic            busy,
    output logic            done,
    output rebuild_result_t result,

    output logic replay_valid,
    input logic replay_ready,
    output rebuild_event_t replay_event,
    output logic replay_root,  // replay from a root, set before the first event
    output ppa_t replay_image,  // image named by that root, with replay_root
    output pblock_t [MM_IMAGE_TABLE_SLOTS-1:0] replay_table_block,
    output rebuild_head_t head,  // where the writer resumes, once done

    output logic scan_valid,
    input  logic scan_ready,
    output sb_t  scan_sb,

    output logic    rebuild_dram_ar_valid,
    input  logic    rebuild_dram_ar_ready,
    output dram_a_t rebuild_dram_ar,
    input  logic    dram_rebuild_r_valid,
    input  dram_r_t dram_rebuild_r
);

  localparam int unsigned SCAN_INDEX_W = $clog2(MM_JOURNAL_ROOT_SBS + 1);
  localparam journal_seq_t WALK = journal_seq_t'(MM_REBUILD_WALK);
  localparam journal_seq_t ONE = journal_seq_t'(1);

  typedef enum logic [3:0] {
    JOURNAL_IDLE         = 4'd0,
    JOURNAL_NEWEST       = 4'd1,   // pass 1: newest valid record
    JOURNAL_WALK_SIZE    = 4'd2,
    JOURNAL_WALK_SETUP   = 4'd3,
    JOURNAL_WALK         = 4'd4,   // pass 2: holes before the newest record
    JOURNAL_HEAD_SETUP   = 4'd5,
    JOURNAL_HEAD         = 4'd6,
    JOURNAL_CHAIN_SETUP  = 4'd7,
    JOURNAL_CHAIN        = 4'd8,   // pass 3: run ending at the head and its roots
    JOURNAL_SPAN         = 4'd9,
    JOURNAL_REPLAY_SETUP = 4'd10,
    JOURNAL_REPLAY       = 4'd11,  // pass 4: records from the start record to the head
    JOURNAL_DONE         = 4'd12
  } journal_state_e;

  journal_state_e state_q;
  journal_seq_t slots_q;
  logic no_slots;

  // Reader
  logic run_pending_q;
  journal_seq_t run_first_q;
  journal_seq_t run_count_q;
  logic run_start;
  logic run_idle;
  logic slot_valid;
  logic slot_ready;
  // The reader has already compared the check
  /* verilator lint_off UNUSEDSIGNAL */
  journal_record_t slot_record;
  journal_record_t pair_record;
  /* verilator lint_on UNUSEDSIGNAL */
  journal_seq_t slot_index;
  logic slot_ok;
  logic slot_last;
  logic slot_take;
  journal_seq_t slot_seq;
  logic pair_valid;
  logic pair_ready;
  journal_seq_t pair_index;
  logic pair_ok;
  logic pair_last;
  logic pair_take;
  journal_seq_t pair_seq;
  logic run_end;

  // Pass 1
  logic newest_valid_q;
  journal_seq_t newest_seq_q;
  journal_seq_t newest_slot_q;
  logic newest_later_q;  // a valid record lies after the newest one in slot order
  journal_seq_t newest_difference;
  logic newer;
  journal_seq_t pair_difference;
  journal_seq_t pair_step;
  logic pair_newer;
  logic pair_over_slot;
  logic pick_valid;
  journal_seq_t pick_seq;
  journal_seq_t pick_slot;
  logic pick_later;

  // Pass 2
  journal_seq_t walk_q;
  journal_seq_t expect_seq_q;
  journal_seq_t distance_q;
  logic hole_q;
  journal_seq_t hole_distance_q;
  journal_seq_t head_distance_q;
  journal_seq_t head_seq_q;
  journal_seq_t head_slot_q;

  // Pass 3
  logic head_empty;
  logic chain_reads;
  logic chain_take;
  logic chain_clear;
  logic chain_valid_q;
  journal_seq_t chain_prev_q;
  journal_seq_t chain_first_seq_q;
  journal_seq_t chain_first_slot_q;
  logic chain_continues;
  logic pair_continues;
  logic pair_roots;
  journal_root_t slot_root;
  logic part_fits;
  logic part_follows;
  logic part_valid_q;
  journal_seq_t part_start_q;
  logic [2:0] part_next_q;
  logic root_complete;
  logic root_found_q;
  journal_seq_t root_start_q;
  journal_seq_t root_last_seq_q;
  journal_image_t part_image_q;
  journal_image_t root_image_q;
  journal_image_t slot_image;
  journal_seq_t chain_span_q;
  journal_seq_t root_span_q;
  logic replay_bad;

  // Pass 4
  logic from_root_q;
  logic first_record_q;
  logic drain_q;
  logic after_root_q;
  logic record_valid_q;
  rebuild_event_t record_q;
  logic record_last_q;
  logic event_sent_q;
  logic [SCAN_INDEX_W-1:0] scan_count_q;
  logic [SCAN_INDEX_W-1:0] scan_index_q;
  sb_t [MM_JOURNAL_ROOT_SBS-1:0] scan_sbs_q;
  logic replay_fire;
  logic scan_fire;
  logic event_done;
  logic scans_done;
  logic record_retire;
  logic record_free;
  logic start_fails;
  sb_t slot_open_sb;
  logic [SCAN_INDEX_W-1:0] slot_scan_count;

  logic done_q;
  rebuild_result_t result_q;

  function automatic journal_seq_t slot_back(journal_seq_t slot, journal_seq_t distance,
                                             journal_seq_t slots);
    return (slot >= distance) ? slot - distance : slot + slots - distance;
  endfunction

  // A journal of no slots is refused at once rather than read.
  assign no_slots = journal_size[MM_JOURNAL_SIZE_W-1:4] == '0;

  assign slot_seq = slot_record.seq;
  assign slot_root = journal_root_t'(slot_record.payload[$bits(journal_root_t)-1:0]);
  assign slot_open_sb = slot_record.payload[MM_SB_W-1:0];
  assign slot_take = slot_valid && slot_ready;
  assign pair_seq = pair_record.seq;
  assign pair_take = slot_take && pair_valid && pair_ready;
  assign run_end = (slot_take && slot_last) || (pair_take && pair_last);

  // JOURNAL READER
  assign run_start = run_pending_q && run_idle;

  mm_rebuild_jread #(
      .BEATS(BEATS)
  ) u_read (
      .clk                  (clk),
      .rst_n                (rst_n),
      .journal_base         (journal_base),
      .journal_slots        (slots_q),
      .run_start            (run_start),
      .run_first            (run_first_q),
      .run_count            (run_count_q),
      .run_idle             (run_idle),
      .slot_valid           (slot_valid),
      .slot_ready           (slot_ready),
      .slot_record          (slot_record),
      .slot_index           (slot_index),
      .slot_ok              (slot_ok),
      .slot_last            (slot_last),
      .pair_valid           (pair_valid),
      .pair_ready           (pair_ready),
      .pair_record          (pair_record),
      .pair_index           (pair_index),
      .pair_ok              (pair_ok),
      .pair_last            (pair_last),
      .rebuild_dram_ar_valid(rebuild_dram_ar_valid),
      .rebuild_dram_ar_ready(rebuild_dram_ar_ready),
      .rebuild_dram_ar      (rebuild_dram_ar),
      .dram_rebuild_r_valid (dram_rebuild_r_valid),
      .dram_rebuild_r       (dram_rebuild_r)
  );

  // The newest and chain passes take both slots of a beat, except that a root record in the odd
  // half waits a cycle. The walk and the replay take one slot per cycle.
  assign slot_ready = state_q != JOURNAL_REPLAY || record_free;
  assign pair_ready = (state_q == JOURNAL_NEWEST || state_q == JOURNAL_CHAIN) && !pair_roots;

  // PASS CONTROL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= JOURNAL_IDLE;
    end else begin
      unique case (state_q)
        JOURNAL_IDLE: begin
          if (start) begin
            state_q <= no_slots ? JOURNAL_DONE : JOURNAL_NEWEST;
          end
        end
        JOURNAL_NEWEST: begin
          if (run_end) begin
            state_q <= JOURNAL_WALK_SIZE;
          end
        end
        JOURNAL_WALK_SIZE: begin
          state_q <= JOURNAL_WALK_SETUP;
        end
        JOURNAL_WALK_SETUP: begin
          if (!newest_valid_q) begin
            state_q <= JOURNAL_DONE;
          end else if (walk_q == '0) begin
            state_q <= JOURNAL_HEAD_SETUP;
          end else begin
            state_q <= JOURNAL_WALK;
          end
        end
        JOURNAL_WALK: begin
          if (run_end) begin
            state_q <= JOURNAL_HEAD_SETUP;
          end
        end
        JOURNAL_HEAD_SETUP: begin
          state_q <= JOURNAL_HEAD;
        end
        JOURNAL_HEAD: begin
          state_q <= head_empty ? JOURNAL_DONE : JOURNAL_CHAIN_SETUP;
        end
        JOURNAL_CHAIN_SETUP: begin
          state_q <= chain_reads ? JOURNAL_CHAIN : JOURNAL_SPAN;
        end
        JOURNAL_CHAIN: begin
          if (run_end) begin
            state_q <= JOURNAL_SPAN;
          end
        end
        JOURNAL_SPAN: begin
          state_q <= JOURNAL_REPLAY_SETUP;
        end
        JOURNAL_REPLAY_SETUP: begin
          state_q <= replay_bad ? JOURNAL_DONE : JOURNAL_REPLAY;
        end
        JOURNAL_REPLAY: begin
          if ((record_retire && record_last_q) || ((drain_q || start_fails) && run_end)) begin
            state_q <= JOURNAL_DONE;
          end
        end
        JOURNAL_DONE: begin
          state_q <= JOURNAL_IDLE;
        end
        default: begin
          state_q <= JOURNAL_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slots_q <= '0;
    end else if (state_q == JOURNAL_IDLE && start) begin
      slots_q <= journal_seq_t'(journal_size >> 4);
    end
  end

  // RUNS
  // Each pass asks for its run once and the reader starts it when the previous run has drained.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_pending_q <= 1'b0;
      run_first_q   <= '0;
      run_count_q   <= '0;
    end else begin
      if (run_start) begin
        run_pending_q <= 1'b0;
      end
      unique case (state_q)
        JOURNAL_IDLE: begin
          if (start) begin
            run_pending_q <= !no_slots;
            run_first_q   <= '0;
            run_count_q   <= journal_seq_t'(journal_size >> 4);
          end
        end
        JOURNAL_WALK_SETUP: begin
          if (newest_valid_q && walk_q != '0) begin
            run_pending_q <= 1'b1;
            run_first_q   <= slot_back(newest_slot_q, walk_q, slots_q);
            run_count_q   <= walk_q;
          end
        end
        JOURNAL_CHAIN_SETUP: begin
          run_pending_q <= chain_reads;
          run_first_q   <= '0;
          run_count_q   <= head_slot_q + ONE;
        end
        JOURNAL_REPLAY_SETUP: begin
          run_pending_q <= !replay_bad;
          if (root_found_q) begin
            run_first_q <= slot_back(head_slot_q, root_span_q, slots_q);
            run_count_q <= root_span_q + ONE;
          end else begin
            run_first_q <= chain_first_slot_q;
            run_count_q <= chain_span_q + ONE;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // PASS 1: NEWEST RECORD
  assign newest_difference = slot_seq - newest_seq_q;
  assign newer = !newest_valid_q || (newest_difference != '0 &&
      !newest_difference[MM_JOURNAL_SEQ_W-1]);
  assign pair_difference = pair_seq - newest_seq_q;
  assign pair_newer = !newest_valid_q || (pair_difference != '0 &&
      !pair_difference[MM_JOURNAL_SEQ_W-1]);
  assign pair_step = pair_seq - slot_seq;
  assign pair_over_slot = pair_step != '0 && !pair_step[MM_JOURNAL_SEQ_W-1];

  // The second slot is compared with the first and with the newest record at once, which gives
  // the same result as taking the two slots one after the other.
  always_comb begin
    pick_valid = newest_valid_q;
    pick_seq   = newest_seq_q;
    pick_slot  = newest_slot_q;
    pick_later = newest_later_q;
    if (slot_ok) begin
      if (newer) begin
        pick_valid = 1'b1;
        pick_seq   = slot_seq;
        pick_slot  = slot_index;
        pick_later = 1'b0;
      end else begin
        pick_later = 1'b1;
      end
    end
    if (pair_take && pair_ok) begin
      if ((slot_ok && newer) ? pair_over_slot : pair_newer) begin
        pick_valid = 1'b1;
        pick_seq   = pair_seq;
        pick_slot  = pair_index;
        pick_later = 1'b0;
      end else begin
        pick_later = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      newest_valid_q <= 1'b0;
      newest_seq_q   <= '0;
      newest_slot_q  <= '0;
      newest_later_q <= 1'b0;
    end else if (state_q == JOURNAL_IDLE && start) begin
      newest_valid_q <= 1'b0;
      newest_later_q <= 1'b0;
    end else if (state_q == JOURNAL_NEWEST && slot_take) begin
      newest_valid_q <= pick_valid;
      newest_seq_q   <= pick_seq;
      newest_slot_q  <= pick_slot;
      newest_later_q <= pick_later;
    end
  end

  // PASS 2: HEAD
  // A slot matches when it holds the sequence number the newest record implies at its distance.
  // In the first lap after a format the walk ends at slot 0, and a hole there means that no record
  // was acknowledged.
  assign head_empty = !newest_later_q && head_distance_q > newest_slot_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q <= '0;
    end else if (state_q == JOURNAL_WALK_SIZE) begin
      walk_q <= (!newest_later_q && newest_slot_q < WALK) ? newest_slot_q : WALK;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_seq_q <= '0;
      distance_q <= '0;
      hole_q <= 1'b0;
      hole_distance_q <= '0;
    end else if (state_q == JOURNAL_WALK_SETUP) begin
      expect_seq_q <= newest_seq_q - walk_q;
      distance_q <= walk_q;
      hole_q <= 1'b0;
    end else if (state_q == JOURNAL_WALK && slot_take) begin
      expect_seq_q <= expect_seq_q + ONE;
      distance_q   <= distance_q - ONE;
      if (!hole_q && !(slot_ok && slot_seq == expect_seq_q)) begin
        hole_q <= 1'b1;
        hole_distance_q <= distance_q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_distance_q <= '0;
      head_seq_q <= '0;
      head_slot_q <= '0;
    end else if (state_q == JOURNAL_HEAD_SETUP) begin
      head_distance_q <= hole_q ? hole_distance_q + ONE : '0;
      head_seq_q <= hole_q ? newest_seq_q - hole_distance_q - ONE : newest_seq_q;
    end else if (state_q == JOURNAL_HEAD) begin
      head_slot_q <= slot_back(newest_slot_q, head_distance_q, slots_q);
    end
  end

  // PASS 3: RUN AND ROOTS
  // A root counts once its parts 0 to last carry one start sequence number, other records
  // between them allowed. A break in the run drops it.
  //
  // The run is followed from slot 0 during pass 1 already, and pass 3 carries it on over slots 0
  // to the head. This gives the state that a pass from the slot after the head around to the head
  // would reach, because a run of consecutive numbers cannot hold one slot twice, so its last
  // break lies after the head slot of the first lap. A head in the last slot needs no second read.
  assign chain_reads = head_slot_q != slots_q - ONE;
  assign chain_take = (state_q == JOURNAL_NEWEST || state_q == JOURNAL_CHAIN) && slot_take;
  assign chain_clear = state_q == JOURNAL_IDLE && start;
  assign chain_continues = slot_ok && chain_valid_q && slot_seq == chain_prev_q + ONE;
  assign pair_continues = pair_ok && slot_ok && pair_seq == slot_seq + ONE;
  assign pair_roots = pair_ok && pair_record.kind == JR_CKPT_ROOT;
  assign slot_image = journal_image_t'(slot_root.sbs);
  assign part_fits = slot_root.count <= 4'(MM_JOURNAL_ROOT_SBS);
  assign part_follows = chain_continues && part_valid_q && slot_root.part == part_next_q &&
      slot_root.start == part_start_q;
  assign root_complete = slot_ok && slot_record.kind == JR_CKPT_ROOT && part_fits &&
      slot_root.last && (slot_root.part == '0 || part_follows);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_valid_q <= 1'b0;
      chain_prev_q <= '0;
      chain_first_seq_q <= '0;
      chain_first_slot_q <= '0;
    end else if (chain_clear) begin
      chain_valid_q <= 1'b0;
    end else if (chain_take) begin
      chain_prev_q <= pair_take ? pair_seq : slot_seq;
      if (pair_take && !pair_continues) begin
        chain_valid_q <= pair_ok;
        chain_first_seq_q <= pair_seq;
        chain_first_slot_q <= pair_index;
      end else if (!chain_continues) begin
        chain_valid_q <= slot_ok;
        chain_first_seq_q <= slot_seq;
        chain_first_slot_q <= slot_index;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_valid_q <= 1'b0;
      part_start_q <= '0;
      part_next_q <= '0;
      root_found_q <= 1'b0;
      root_start_q <= '0;
      root_last_seq_q <= '0;
      part_image_q <= '0;
      root_image_q <= '0;
    end else if (chain_clear) begin
      part_valid_q <= 1'b0;
      root_found_q <= 1'b0;
    end else if (chain_take) begin
      if (!chain_continues) begin
        part_valid_q <= 1'b0;
        root_found_q <= 1'b0;
      end
      if (slot_ok && slot_record.kind == JR_CKPT_ROOT) begin
        part_valid_q <= part_fits && !slot_root.last && (slot_root.part == '0 || part_follows);
        part_start_q <= slot_root.start;
        part_next_q  <= slot_root.part + 3'd1;
        if (slot_root.part == '0) begin
          part_image_q <= slot_image;
        end
      end
      if (root_complete) begin
        root_found_q <= 1'b1;
        root_start_q <= slot_root.start;
        root_last_seq_q <= slot_seq;
        root_image_q <= (slot_root.part == '0) ? slot_image : part_image_q;
      end
      if (pair_take && !pair_continues) begin
        part_valid_q <= 1'b0;
        root_found_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_span_q <= '0;
      root_span_q  <= '0;
    end else if (state_q == JOURNAL_SPAN) begin
      chain_span_q <= head_seq_q - chain_first_seq_q;
      root_span_q  <= head_seq_q - root_start_q;
    end
  end

  // The start record of the root must lie in the run. With no root the journal has not wrapped
  // since its format, so the run must begin at slot 0 with sequence 0.
  assign replay_bad = !chain_valid_q || (root_found_q ? root_span_q > chain_span_q :
      chain_first_seq_q != '0 || chain_first_slot_q != '0);

  // PASS 4: REPLAY
  // With a root, the first record must be its start record, or nothing is replayed.
  assign start_fails = from_root_q && first_record_q && (!slot_ok ||
      slot_record.kind != JR_CKPT_START || slot_seq != root_start_q);

  always_comb begin
    slot_scan_count = '0;
    if (slot_record.kind == JR_CKPT_ROOT && from_root_q && slot_root.start == root_start_q &&
        !after_root_q) begin
      slot_scan_count = SCAN_INDEX_W'(slot_root.count);
    end else if (slot_record.kind == JR_SB_OPEN && (after_root_q || !from_root_q)) begin
      slot_scan_count = SCAN_INDEX_W'(1);
    end
  end

  assign replay_fire = replay_valid && replay_ready;
  assign scan_fire = scan_valid && scan_ready;
  assign event_done = event_sent_q || replay_fire;
  assign scans_done = scan_index_q == scan_count_q ||
      (scan_fire && scan_index_q + SCAN_INDEX_W'(1) == scan_count_q);
  assign record_retire = record_valid_q && event_done && scans_done;
  assign record_free = !record_valid_q || record_retire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      from_root_q <= 1'b0;
      first_record_q <= 1'b0;
      drain_q <= 1'b0;
      after_root_q <= 1'b0;
    end else if (state_q == JOURNAL_REPLAY_SETUP) begin
      from_root_q <= root_found_q;
      first_record_q <= 1'b1;
      drain_q <= 1'b0;
      after_root_q <= 1'b0;
    end else if (state_q == JOURNAL_REPLAY && slot_take) begin
      first_record_q <= 1'b0;
      if (start_fails) begin
        drain_q <= 1'b1;
      end
      if (from_root_q && slot_seq == root_last_seq_q) begin
        after_root_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_valid_q <= 1'b0;
      event_sent_q   <= 1'b0;
      scan_index_q   <= '0;
    end else begin
      if (state_q == JOURNAL_REPLAY && slot_take && !drain_q && !start_fails) begin
        record_valid_q <= 1'b1;
        event_sent_q   <= 1'b0;
        scan_index_q   <= '0;
      end else begin
        if (record_retire) begin
          record_valid_q <= 1'b0;
        end
        if (replay_fire) begin
          event_sent_q <= 1'b1;
        end
        if (scan_fire) begin
          scan_index_q <= scan_index_q + SCAN_INDEX_W'(1);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == JOURNAL_REPLAY && slot_take) begin
      record_q.kind <= slot_record.kind;
      record_q.seq <= slot_seq;
      record_q.payload <= slot_record.payload;
      record_last_q <= slot_last;
      scan_count_q <= slot_scan_count;
      if (slot_record.kind == JR_CKPT_ROOT) begin
        scan_sbs_q <= slot_root.sbs;
      end else begin
        scan_sbs_q <= {{(MM_JOURNAL_ROOT_SBS - 1) {MM_SB_W'(0)}}, slot_open_sb};
      end
    end
  end

  assign replay_valid = record_valid_q && !event_sent_q;
  assign replay_event = record_q;
  assign replay_root = from_root_q;
  assign replay_image = root_image_q.ppa;
  assign replay_table_block = root_image_q.table_block;

  logic unused_image;
  assign unused_image = ^root_image_q.zero;
  assign scan_valid = record_valid_q && event_sent_q && scan_index_q != scan_count_q;
  assign scan_sb = scan_sbs_q[scan_index_q];

  // RESULT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q   <= 1'b0;
      result_q <= '0;
    end else begin
      if (state_q == JOURNAL_IDLE && start) begin
        done_q <= 1'b0;
        result_q <= '0;
        result_q.error <= no_slots;
      end
      if (state_q == JOURNAL_DONE) begin
        done_q <= 1'b1;
      end
      if (state_q == JOURNAL_WALK_SETUP && !newest_valid_q) begin
        result_q.empty <= 1'b1;
      end
      if (state_q == JOURNAL_HEAD) begin
        result_q.head <= head_seq_q;
        if (head_empty) begin
          result_q.empty <= 1'b1;
          result_q.head  <= '0;
        end
      end
      if (state_q == JOURNAL_REPLAY_SETUP) begin
        result_q.root <= root_found_q && !replay_bad;
        if (replay_bad) begin
          result_q.error <= 1'b1;
        end
      end
      if (state_q == JOURNAL_REPLAY && slot_take && start_fails) begin
        result_q.root  <= 1'b0;
        result_q.error <= 1'b1;
      end
    end
  end

  // HEAD FOR THE WRITER
  // With no acknowledged record the writer starts over at slot 0 with sequence 0. Checkpoint numbers
  // go on from the newest replayed start record. The image fields are filled in by mm_rebuild,
  // which knows the geometry of a PPA.
  rebuild_head_t  head_q;
  journal_start_t slot_start;

  assign slot_start = journal_start_t'(slot_record.payload[$bits(journal_start_t)-1:0]);

  // The version of the start record is taken by mm_rebuild from the event
  logic unused_start;
  assign unused_start = ^{slot_start.version, slot_start.cause};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
    end else if (state_q == JOURNAL_IDLE && start) begin
      head_q <= '0;
    end else if (state_q == JOURNAL_REPLAY_SETUP && !result_q.empty) begin
      head_q.slot <= (head_slot_q == slots_q - ONE) ? '0 : head_slot_q + ONE;
      head_q.seq  <= head_seq_q + ONE;
      head_q.tail <= root_found_q ? root_start_q : '0;
    end else if (state_q == JOURNAL_REPLAY && slot_take && !drain_q && !start_fails &&
                 slot_record.kind == JR_CKPT_START) begin
      head_q.number <= slot_start.number + 32'd1;
    end
  end

  assign head   = head_q;
  assign busy   = state_q != JOURNAL_IDLE;
  assign done   = done_q;
  assign result = result_q;

endmodule
