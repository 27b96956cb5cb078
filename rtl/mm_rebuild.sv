// Runs the steps of the rebuild after a power cut and holds the block while it runs.
module mm_rebuild
  import mm_pkg::*;
#(
    parameter int unsigned CHANNELS = MM_CHANNELS,
    parameter int unsigned WAYS = MM_WAYS,
    parameter int unsigned PLANES = MM_PLANES,
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned PAGES_PER_BLOCK = MM_PAGES_PER_BLOCK,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned SUPERBLOCKS = MM_SUPERBLOCKS,
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned LOGICAL_PAGES = MM_LOGICAL_PAGES,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned BEATS = 16  // journal beats read ahead
) (
    input logic clk,
    input logic rst_n,

    // Only the enable, the journal and the directory and block-table bases are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [MM_DRAM_ADDR_W-1:0] rebuild_base,

    input  logic            csr_rebuild_start,
    output logic            rebuild_csr_busy,
    output logic            rebuild_csr_done,
    output rebuild_result_t rebuild_csr_result,
    output logic            rebuild_busy,

    output logic    rebuild_dram_ar_valid,
    input  logic    rebuild_dram_ar_ready,
    output dram_a_t rebuild_dram_ar,
    input  logic    dram_rebuild_r_valid,
    input  dram_r_t dram_rebuild_r,
    output logic    rebuild_dram_aw_valid,
    input  logic    rebuild_dram_aw_ready,
    output dram_a_t rebuild_dram_aw,
    output logic    rebuild_dram_w_valid,
    input  logic    rebuild_dram_w_ready,
    output dram_w_t rebuild_dram_w,
    input  logic    dram_rebuild_b_valid,
    input  dram_b_t dram_rebuild_b,

    // The token scan and the swaps are not built, so these paths stay idle
    /* verilator lint_off UNUSEDSIGNAL */
    output logic             rebuild_sched_read_valid,
    input  logic             rebuild_sched_read_ready,
    output flash_read_t      rebuild_sched_read,
    input  logic             sched_rebuild_read_done_valid,
    input  flash_read_done_t sched_rebuild_read_done,
    output logic             rebuild_xlt_req_valid,
    input  logic             rebuild_xlt_req_ready,
    output xlt_req_t         rebuild_xlt_req,
    input  logic             xlt_rebuild_rsp_valid,
    input  xlt_rsp_t         xlt_rebuild_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic rebuild_gtd_format,
    input  logic gtd_rebuild_format_done,
    output logic rebuild_blk_format,
    input  logic blk_rebuild_format_done,

    input  logic        blk_rebuild_sb_read_valid,
    input  sb_t         blk_rebuild_sb_read,
    output rebuild_sb_t rebuild_blk_sb_state,

    // The load of mm_blk, the journal head and the version counter are not driven yet
    /* verilator lint_off UNUSEDSIGNAL */
    output logic rebuild_blk_load,
    input  logic blk_rebuild_load_done,

    output logic          rebuild_ckpt_head_set,
    output rebuild_head_t rebuild_ckpt_head,

    output logic     rebuild_xlt_version_set,
    output version_t rebuild_xlt_version
    /* verilator lint_on UNUSEDSIGNAL */
);

  typedef enum logic [1:0] {
    REBUILD_IDLE   = 2'd0,
    REBUILD_START  = 2'd1,
    REBUILD_REPLAY = 2'd2,
    REBUILD_DONE   = 2'd3
  } rebuild_state_e;

  rebuild_state_e state_q;
  logic start_taken;
  logic done_q;
  rebuild_result_t result_q;

  // Journal side
  logic journal_start;
  logic journal_busy;
  logic journal_done;
  rebuild_result_t journal_result;
  logic replay_valid;
  logic replay_ready;
  rebuild_event_t replay_event;
  logic replay_root;
  logic scan_valid;
  logic scan_ready;
  sb_t scan_sb;
  logic journal_ar_valid;
  logic journal_ar_ready;
  dram_a_t journal_ar;
  logic journal_r_valid;

  // Applier
  // The clear is watched inside the applier, and the trim count waits for the trim step
  // verilator lint_off UNUSEDSIGNAL
  logic apply_cleared;
  journal_seq_t trim_count;
  // verilator lint_on UNUSEDSIGNAL
  logic apply_idle;
  logic apply_event_valid;
  logic apply_event_ready;
  logic apply_ar_valid;
  logic apply_ar_ready;
  dram_a_t apply_ar;
  logic apply_r_valid;

  // Formats
  logic format_needed_q;
  logic format_started_q;
  logic gtd_formatted_q;
  logic blk_formatted_q;
  logic formatted;
  logic events_allowed;
  logic replay_finished;

  // SEQUENCE
  // A start is ignored while a rebuild runs or commands are enabled.
  assign start_taken = csr_rebuild_start && !cfg.enable &&
      (state_q == REBUILD_IDLE || state_q == REBUILD_DONE);
  assign formatted = gtd_formatted_q && blk_formatted_q;
  assign replay_finished = !journal_busy && journal_done && apply_idle &&
      (!(format_needed_q || journal_result.empty) || formatted);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= REBUILD_IDLE;
    end else begin
      unique case (state_q)
        REBUILD_IDLE, REBUILD_DONE: begin
          if (start_taken) begin
            state_q <= REBUILD_START;
          end
        end
        REBUILD_START: begin
          state_q <= REBUILD_REPLAY;
        end
        REBUILD_REPLAY: begin
          if (replay_finished) begin
            state_q <= REBUILD_DONE;
          end
        end
        default: begin
          state_q <= REBUILD_IDLE;
        end
      endcase
    end
  end

  assign journal_start = state_q == REBUILD_START;

  // FORMATS
  // A replay without a root, and a journal with no acknowledged record, start from a formatted
  // directory and block table. No event is applied before both formats are answered.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      format_needed_q  <= 1'b0;
      format_started_q <= 1'b0;
      gtd_formatted_q  <= 1'b0;
      blk_formatted_q  <= 1'b0;
    end else if (start_taken) begin
      format_needed_q  <= 1'b0;
      format_started_q <= 1'b0;
      gtd_formatted_q  <= 1'b0;
      blk_formatted_q  <= 1'b0;
    end else if (state_q == REBUILD_REPLAY) begin
      if ((replay_valid && !replay_root) ||
          (!journal_busy && journal_done && journal_result.empty)) begin
        format_needed_q <= 1'b1;
      end
      if (format_needed_q) begin
        format_started_q <= 1'b1;
      end
      if (gtd_rebuild_format_done) begin
        gtd_formatted_q <= 1'b1;
      end
      if (blk_rebuild_format_done) begin
        blk_formatted_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rebuild_gtd_format <= 1'b0;
      rebuild_blk_format <= 1'b0;
    end else begin
      rebuild_gtd_format <= state_q == REBUILD_REPLAY && format_needed_q && !format_started_q;
      rebuild_blk_format <= state_q == REBUILD_REPLAY && format_needed_q && !format_started_q;
    end
  end

  assign events_allowed = state_q == REBUILD_REPLAY && (replay_root || formatted);
  assign apply_event_valid = replay_valid && events_allowed;
  assign replay_ready = apply_event_ready && events_allowed;

  // JOURNAL SIDE
  mm_rebuild_journal #(
      .BEATS(BEATS)
  ) u_journal (
      .clk                  (clk),
      .rst_n                (rst_n),
      .journal_base         (cfg.journal_base),
      .journal_size         (cfg.journal_size),
      .start                (journal_start),
      .busy                 (journal_busy),
      .done                 (journal_done),
      .result               (journal_result),
      .replay_valid         (replay_valid),
      .replay_ready         (replay_ready),
      .replay_event         (replay_event),
      .replay_root          (replay_root),
      .scan_valid           (scan_valid),
      .scan_ready           (scan_ready),
      .scan_sb              (scan_sb),
      .rebuild_dram_ar_valid(journal_ar_valid),
      .rebuild_dram_ar_ready(journal_ar_ready),
      .rebuild_dram_ar      (journal_ar),
      .dram_rebuild_r_valid (journal_r_valid),
      .dram_rebuild_r       (dram_rebuild_r)
  );

  // REPLAY APPLIER
  mm_rebuild_apply #(
      .CHANNELS   (CHANNELS),
      .WAYS       (WAYS),
      .PLANES     (PLANES),
      .SUPERBLOCKS(SUPERBLOCKS)
  ) u_apply (
      .clk                  (clk),
      .rst_n                (rst_n),
      .dir_base             (cfg.dir_base),
      .blk_base             (cfg.blk_base),
      .rebuild_base         (rebuild_base),
      .clear                (journal_start),
      .cleared              (apply_cleared),
      .idle                 (apply_idle),
      .trim_count           (trim_count),
      .event_valid          (apply_event_valid),
      .event_ready          (apply_event_ready),
      .event_in             (replay_event),
      .scan_valid           (scan_valid),
      .scan_ready           (scan_ready),
      .scan_sb              (scan_sb),
      .sb_read_valid        (blk_rebuild_sb_read_valid),
      .sb_read              (blk_rebuild_sb_read),
      .sb_state             (rebuild_blk_sb_state),
      .rebuild_dram_ar_valid(apply_ar_valid),
      .rebuild_dram_ar_ready(apply_ar_ready),
      .rebuild_dram_ar      (apply_ar),
      .dram_rebuild_r_valid (apply_r_valid),
      .dram_rebuild_r       (dram_rebuild_r),
      .rebuild_dram_aw_valid(rebuild_dram_aw_valid),
      .rebuild_dram_aw_ready(rebuild_dram_aw_ready),
      .rebuild_dram_aw      (rebuild_dram_aw),
      .rebuild_dram_w_valid (rebuild_dram_w_valid),
      .rebuild_dram_w_ready (rebuild_dram_w_ready),
      .rebuild_dram_w       (rebuild_dram_w),
      .dram_rebuild_b_valid (dram_rebuild_b_valid),
      .dram_rebuild_b       (dram_rebuild_b)
  );

  // READ ADDRESS ARBITER
  // The two readers alternate. A request offered and not yet taken keeps the port.
  logic ar_owner_q;  // 1: applier
  logic ar_locked_q;
  logic ar_pick;

  always_comb begin
    if (ar_locked_q) begin
      ar_pick = ar_owner_q;
    end else if (apply_ar_valid && journal_ar_valid) begin
      ar_pick = !ar_owner_q;
    end else begin
      ar_pick = apply_ar_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_owner_q  <= 1'b0;
      ar_locked_q <= 1'b0;
    end else begin
      ar_locked_q <= rebuild_dram_ar_valid && !rebuild_dram_ar_ready;
      if (rebuild_dram_ar_valid) begin
        ar_owner_q <= ar_pick;
      end
    end
  end

  assign rebuild_dram_ar_valid = ar_pick ? apply_ar_valid : journal_ar_valid;
  assign rebuild_dram_ar = ar_pick ? apply_ar : journal_ar;
  assign apply_ar_ready = ar_pick && rebuild_dram_ar_ready;
  assign journal_ar_ready = !ar_pick && rebuild_dram_ar_ready;

  // The applier reads with its own id, and the journal side with id 0.
  assign apply_r_valid = dram_rebuild_r_valid &&
      dram_rebuild_r.id == MM_DRAM_LID_W'(MM_REBUILD_READ_ID);
  assign journal_r_valid = dram_rebuild_r_valid &&
      dram_rebuild_r.id != MM_DRAM_LID_W'(MM_REBUILD_READ_ID);

  // STEPS NOT BUILT
  // The token scan, the token and trim swaps and the recount come after the replay. Until they
  // exist, the replay is the last step and these paths are never used.
  assign rebuild_sched_read_valid = 1'b0;
  assign rebuild_sched_read = '0;
  assign rebuild_xlt_req_valid = 1'b0;
  assign rebuild_xlt_req = '0;
  assign rebuild_blk_load = 1'b0;
  assign rebuild_ckpt_head_set = 1'b0;
  assign rebuild_ckpt_head = '0;
  assign rebuild_xlt_version_set = 1'b0;
  assign rebuild_xlt_version = '0;

  // STATUS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q   <= 1'b0;
      result_q <= '0;
    end else if (state_q == REBUILD_REPLAY && replay_finished) begin
      done_q   <= 1'b1;
      result_q <= journal_result;
    end
  end

  assign rebuild_busy = state_q == REBUILD_START || state_q == REBUILD_REPLAY;
  assign rebuild_csr_busy = rebuild_busy;
  assign rebuild_csr_done = done_q;
  assign rebuild_csr_result = result_q;

endmodule
