// Runs the checkpoints and keeps the set of open superblocks that each root lists.
module mm_ckpt_seq
  import mm_pkg::*;
#(
    parameter int unsigned OPEN_SBS = 16,  // superblocks open at once
    parameter int unsigned EXTRA_SBS = 16,  // superblocks opened while a checkpoint runs
    parameter int unsigned ERASES = 32,  // erase and erase-start records while a checkpoint runs
    parameter int unsigned MAP_OPENS = 4,  // of the EXTRA_SBS, kept for the map stream
    localparam int unsigned ROOT_SBS = OPEN_SBS + EXTRA_SBS,
    localparam int unsigned ROOT_INDEX_W = $clog2(ROOT_SBS),
    localparam int unsigned OPEN_INDEX_W = $clog2(OPEN_SBS),
    localparam int unsigned EXTRA_INDEX_W = $clog2(EXTRA_SBS),
    localparam int unsigned ERASE_COUNT_W = $clog2(ERASES + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic running,
    input logic enable,
    input logic format,  // held from the format until its journal clear ends
    input logic format_pending,
    input logic restart,  // a rebuild hands over the journal
    input logic [31:0] restart_number,
    input journal_seq_t fill,
    input logic reserve_reached,
    input journal_seq_t journal_high,
    input logic [15:0] ckpt_closes,
    input version_t version,  // last version mm_xlt stamped

    // Record accepted one cycle earlier, in journal order
    input logic accepted_valid,
    input journal_kind_e accepted_kind,
    input journal_sb_t accepted_sb,

    // Own records toward the arbiter
    output logic event_valid,
    input logic event_ready,
    output journal_event_t event_data,
    input journal_seq_t event_seq,  // sequence number the record takes when accepted
    output journal_seq_t start_seq,
    input logic root_acked,

    output logic ckpt_mshr_writeback,
    input  logic mshr_ckpt_writeback_done,

    output logic                  image_start,
    output logic           [31:0] image_number,  // number of the running checkpoint
    input  logic                  image_done,
    input  journal_image_t        image_part,

    output logic open_hold,
    output logic erase_hold,
    output logic stream_open_hold,
    output logic busy,
    output logic trigger,  // a checkpoint starts in the next cycle
    output logic open_overflow
);

  typedef enum logic [2:0] {
    SEQ_IDLE      = 3'd0,
    SEQ_START     = 3'd1,
    SEQ_WRITEBACK = 3'd2,
    SEQ_ROOT      = 3'd3,
    SEQ_WAIT      = 3'd4,
    SEQ_IMAGE     = 3'd5
  } seq_state_e;

  localparam logic [2:0] CAUSE_RESERVE = 3'b001;
  localparam logic [2:0] CAUSE_HIGH = 3'b010;
  localparam logic [2:0] CAUSE_CLOSES = 3'b100;
  localparam logic [3:0] PART_FULL = 4'(MM_JOURNAL_ROOT_SBS);

  seq_state_e state_q;
  logic [2:0] cause;
  logic [2:0] cause_q;
  logic [31:0] number_q;
  logic [15:0] closes_q;
  logic start_take;
  logic part_take;
  logic started;
  logic counting;  // the holds of a running checkpoint apply

  logic accepted_open;
  logic accepted_gone;
  logic accepted_erase;

  logic [OPEN_SBS-1:0] open_valid_q;
  sb_t open_sb_q[OPEN_SBS];
  logic [OPEN_SBS-1:0] open_valid_next;
  logic [OPEN_SBS-1:0] open_free_onehot;
  logic [OPEN_INDEX_W-1:0] open_free_index;
  logic open_free_any;

  logic [ROOT_SBS-1:0] root_valid_q;
  sb_t root_sb_q[ROOT_SBS];
  logic [EXTRA_INDEX_W:0] extra_count_q;
  logic [ERASE_COUNT_W-1:0] erase_count_q;
  logic listing;
  logic extra_take;
  logic root_pick_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ROOT_SBS-1:0] root_pick_onehot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ROOT_INDEX_W-1:0] root_pick_index;
  logic root_pick;

  journal_image_t image_part_q;
  logic [2:0] part_number_q;
  logic [3:0] part_count_q;
  sb_t [MM_JOURNAL_ROOT_SBS-1:0] part_sbs_q;
  journal_root_t root_payload;
  logic part_ready;
  journal_start_t start_payload;

  // ACCEPTED RECORDS
  // Checkpoint superblocks hold no tokens for a rebuild to scan, so roots do not list them
  assign accepted_open = accepted_valid && accepted_kind == JR_SB_OPEN && !accepted_sb.ckpt;
  assign accepted_gone = accepted_valid && !accepted_sb.ckpt &&
      (accepted_kind == JR_SB_CLOSE || accepted_kind == JR_SB_RETIRE);
  assign accepted_erase = accepted_valid &&
      (accepted_kind == JR_SB_ERASE_START || accepted_kind == JR_SB_ERASE);

  // OPEN SUPERBLOCKS
  mm_prio_enc #(
      .WIDTH(OPEN_SBS)
  ) u_open_free (
      .request(~open_valid_q),
      .valid  (open_free_any),
      .index  (open_free_index),
      .onehot (open_free_onehot)
  );

  always_comb begin
    open_valid_next = open_valid_q;
    for (int entry = 0; entry < OPEN_SBS; entry++) begin
      if (accepted_gone && open_valid_q[entry] && open_sb_q[entry] == accepted_sb.sb) begin
        open_valid_next[entry] = 1'b0;
      end
    end
    if (accepted_open) begin
      open_valid_next = open_valid_next | open_free_onehot;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_valid_q  <= '0;
      open_overflow <= 1'b0;
    end else if (format) begin
      open_valid_q <= '0;
    end else begin
      open_valid_q <= open_valid_next;
      if (accepted_open && !open_free_any) begin
        open_overflow <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accepted_open && open_free_any) begin
      open_sb_q[open_free_index] <= accepted_sb.sb;
    end
  end

  // TRIGGERS
  // A CKPT_CLOSES of 0 counts as 1, so the closes always bound the superblocks a rebuild scans.
  always_comb begin
    cause = '0;
    if (reserve_reached) begin
      cause = cause | CAUSE_RESERVE;
    end
    if (fill >= journal_high) begin
      cause = cause | CAUSE_HIGH;
    end
    if (closes_q != '0 && closes_q >= ckpt_closes) begin
      cause = cause | CAUSE_CLOSES;
    end
  end

  // SEQUENCE
  assign start_take = state_q == SEQ_START && event_ready;
  assign part_ready = part_count_q == PART_FULL || root_valid_q == '0;
  assign part_take  = state_q == SEQ_ROOT && event_valid && event_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SEQ_IDLE;
      cause_q <= '0;
      number_q <= '0;
      closes_q <= '0;
      ckpt_mshr_writeback <= 1'b0;
      image_start <= 1'b0;
      image_number <= '0;
      start_seq <= '0;
    end else begin
      ckpt_mshr_writeback <= 1'b0;
      image_start <= 1'b0;
      if (start_take) begin
        closes_q <= '0;
      end else if (accepted_valid && accepted_kind == JR_SB_CLOSE && closes_q != '1) begin
        closes_q <= closes_q + 16'd1;
      end
      case (state_q)
        SEQ_IDLE: begin
          if (running && enable && !format_pending && cause != '0) begin
            state_q <= SEQ_START;
            cause_q <= cause;
          end
        end
        SEQ_START: begin
          if (event_ready) begin
            state_q <= SEQ_WRITEBACK;
            start_seq <= event_seq;
            number_q <= number_q + 32'd1;
            image_number <= number_q;
            ckpt_mshr_writeback <= 1'b1;
          end
        end
        SEQ_WRITEBACK: begin
          if (mshr_ckpt_writeback_done) begin
            state_q <= SEQ_IMAGE;
            image_start <= 1'b1;
          end
        end
        SEQ_IMAGE: begin
          if (image_done) begin
            state_q <= SEQ_ROOT;
          end
        end
        SEQ_ROOT: begin
          if (part_take && root_valid_q == '0) begin
            state_q <= SEQ_WAIT;
          end
        end
        SEQ_WAIT: begin
          if (root_acked) begin
            state_q <= SEQ_IDLE;
          end
        end
        default: state_q <= SEQ_IDLE;
      endcase
      // A format drops the checkpoint, as a reset would, but keeps its number and close count
      if (format) begin
        state_q <= SEQ_IDLE;
        ckpt_mshr_writeback <= 1'b0;
        image_start <= 1'b0;
      end
      // Numbers go on from the journal that a rebuild found, while no checkpoint runs
      if (restart) begin
        number_q <= restart_number;
      end
    end
  end

  assign busy = state_q != SEQ_IDLE;
  assign trigger = state_q == SEQ_IDLE && running && enable && cause != '0;

  // HOLDS
  // An open record waits while the open set could be full. Once EXTRA_SBS opens, or ERASES erase
  // and erase-start records together, have been taken since the start record, further ones wait
  // for the root, so the records of one checkpoint stay within the journal reserve. The count
  // includes the record in the accepted stage. While a format is pending the checkpoint will be
  // dropped, so only the open set holds records back, and the writer drops a record that it holds.
  // The work that the format waits for would otherwise wait for a root that needs CTRL.enable.
  assign started = state_q == SEQ_WRITEBACK || state_q == SEQ_IMAGE || state_q == SEQ_ROOT ||
      state_q == SEQ_WAIT;
  assign counting = started && !format_pending;
  assign open_hold = 32'($countones(
      open_valid_q
  )) + 32'(accepted_open) >= OPEN_SBS ||
      (counting && 32'(extra_count_q) + 32'(accepted_open) >= EXTRA_SBS);
  assign erase_hold = counting && 32'(erase_count_q) + 32'(accepted_erase) >= ERASES;

  // An open refused here would stall mm_alloc, and with it the map stream that the write-back
  // needs. mm_alloc therefore stops offering the opens of other streams MAP_OPENS short of the
  // limit. The margin of two covers an open taken in this cycle and one offered before the hold
  // is seen, so the last MAP_OPENS are left to the map stream.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_open_hold <= 1'b0;
    end else begin
      stream_open_hold <= counting &&
          32'(extra_count_q) + 32'(accepted_open) + 2 >= EXTRA_SBS - MAP_OPENS;
    end
  end

  // ROOT LIST
  // Entries 0 to OPEN_SBS-1 take the open set when the start record is accepted, and the rest take
  // the superblocks opened after it. A part waits while an open record sits in the accepted stage,
  // because that record is already ahead of the part in the journal.
  assign listing = state_q == SEQ_WRITEBACK || state_q == SEQ_IMAGE || state_q == SEQ_ROOT;
  assign extra_take = accepted_open && started;

  mm_prio_enc #(
      .WIDTH(ROOT_SBS)
  ) u_root_pick (
      .request(root_valid_q),
      .valid  (root_pick_valid),
      .index  (root_pick_index),
      .onehot (root_pick_onehot)
  );

  // Part 0 names the image and lists no superblock
  assign root_pick = state_q == SEQ_ROOT && part_number_q != '0 && root_pick_valid &&
      part_count_q != PART_FULL;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_valid_q <= '0;
      extra_count_q <= '0;
      erase_count_q <= '0;
      part_number_q <= '0;
      part_count_q <= '0;
      part_sbs_q <= '0;
    end else if (format) begin
      root_valid_q <= '0;
      extra_count_q <= '0;
      erase_count_q <= '0;
      part_number_q <= '0;
      part_count_q <= '0;
      part_sbs_q <= '0;
    end else begin
      if (start_take) begin
        root_valid_q <= {{EXTRA_SBS{1'b0}}, open_valid_next};
        extra_count_q <= '0;
        erase_count_q <= '0;
        part_number_q <= '0;
        part_count_q <= '0;
        part_sbs_q <= '0;
      end else begin
        if (extra_take) begin
          extra_count_q <= extra_count_q + 1'b1;
        end
        if (extra_take && listing) begin
          root_valid_q[OPEN_SBS+32'(extra_count_q[EXTRA_INDEX_W-1:0])] <= 1'b1;
        end
        if (accepted_erase && started) begin
          erase_count_q <= erase_count_q + 1'b1;
        end
        if (root_pick) begin
          root_valid_q[root_pick_index] <= 1'b0;
          part_sbs_q[part_count_q[2:0]] <= root_sb_q[root_pick_index];
          part_count_q <= part_count_q + 4'd1;
        end
        if (part_take) begin
          part_number_q <= part_number_q + 3'd1;
          part_count_q <= '0;
          part_sbs_q <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == SEQ_IMAGE && image_done) begin
      image_part_q <= image_part;
    end
  end

  always_ff @(posedge clk) begin
    if (start_take) begin
      for (int entry = 0; entry < OPEN_SBS; entry++) begin
        root_sb_q[entry] <= open_sb_q[entry];
      end
      if (accepted_open && open_free_any) begin
        root_sb_q[ROOT_INDEX_W'(open_free_index)] <= accepted_sb.sb;
      end
    end else if (extra_take && listing) begin
      root_sb_q[OPEN_SBS+32'(extra_count_q[EXTRA_INDEX_W-1:0])] <= accepted_sb.sb;
    end
  end

  // OWN RECORDS
  always_comb begin
    root_payload = '{
        start: start_seq,
        part: part_number_q,
        last: root_valid_q == '0,
        count: part_count_q,
        sbs: part_sbs_q
    };
    if (part_number_q == '0) begin
      root_payload.count = '0;
      root_payload.sbs   = ($bits(root_payload.sbs))'(image_part_q);
    end
  end

  assign start_payload = '{version: version + version_t'(1), cause: cause_q, number: number_q};

  always_comb begin
    event_valid = 1'b0;
    event_data  = '0;
    if (state_q == SEQ_START && !format_pending) begin
      event_valid = 1'b1;
      event_data.kind = JR_CKPT_START;
      event_data.payload = MM_JOURNAL_PAYLOAD_W'(start_payload);
    end else if (state_q == SEQ_ROOT && (part_ready || part_number_q == '0) && !accepted_open) begin
      event_valid = 1'b1;
      event_data.kind = JR_CKPT_ROOT;
      event_data.payload = MM_JOURNAL_PAYLOAD_W'(root_payload);
    end
  end

  // UNUSED
  logic unused_inputs;
  assign unused_inputs = ^{accepted_sb.erase, accepted_sb.fail, accepted_sb.stream};

endmodule
