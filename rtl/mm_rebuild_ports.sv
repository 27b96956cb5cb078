// Shares the lookup, flash read, DRAM and superblock state ports of the rebuild among its steps.
module mm_rebuild_ports
  import mm_pkg::*;
#(
    parameter int unsigned APPLY_READ_ID  = MM_REBUILD_READ_ID,
    parameter int unsigned MAPS_READ_ID   = MM_REBUILD_READ_ID + 1,
    parameter int unsigned APPLY_WRITE_ID = 0,
    parameter int unsigned SCAN_WRITE_ID  = 1,
    parameter int unsigned MAPS_WRITE_ID  = 2
) (
    input logic clk,
    input logic rst_n,

    // Current step
    input logic step_replay,
    input logic step_scan,
    input logic step_maps,
    input logic step_copy,
    input logic step_swap,
    input logic step_count,

    // Lookups
    input  logic     swap_xlt_req_valid,
    input  xlt_req_t swap_xlt_req,
    input  logic     count_xlt_req_valid,
    input  xlt_req_t count_xlt_req,
    output logic     rebuild_xlt_req_valid,
    output xlt_req_t rebuild_xlt_req,

    // Flash reads
    input  logic        image_read_valid,
    input  flash_read_t image_read,
    input  logic        scan_read_valid,
    input  flash_read_t scan_read,
    input  logic        maps_read_valid,
    input  flash_read_t maps_read,
    input  logic        swap_read_valid,
    input  flash_read_t swap_read,
    input  logic        probe_read_valid,
    input  flash_read_t probe_read,
    output logic        rebuild_sched_read_valid,
    output flash_read_t rebuild_sched_read,

    // DRAM read addresses
    input  logic    journal_ar_valid,
    output logic    journal_ar_ready,
    input  dram_a_t journal_ar,
    input  logic    apply_ar_valid,
    output logic    apply_ar_ready,
    input  dram_a_t apply_ar,
    input  logic    maps_ar_valid,
    input  dram_a_t maps_ar,
    input  logic    copy_ar_valid,
    input  dram_a_t copy_ar,
    input  logic    swap_ar_valid,
    input  dram_a_t swap_ar,
    input  logic    count_ar_valid,
    output logic    count_ar_ready,
    input  dram_a_t count_ar,
    input  logic    probe_ar_valid,
    output logic    probe_ar_ready,
    input  dram_a_t probe_ar,
    output logic    rebuild_dram_ar_valid,
    input  logic    rebuild_dram_ar_ready,
    output dram_a_t rebuild_dram_ar,

    // DRAM read data
    input  logic                     dram_rebuild_r_valid,
    input  logic [MM_DRAM_LID_W-1:0] dram_rebuild_r_id,
    output logic                     journal_r_valid,
    output logic                     apply_r_valid,
    output logic                     maps_r_valid,

    // DRAM writes
    input  logic    scan_aw_valid,
    input  dram_a_t scan_aw,
    input  logic    scan_w_valid,
    input  dram_w_t scan_w,
    input  logic    maps_aw_valid,
    input  dram_a_t maps_aw,
    input  logic    maps_w_valid,
    input  dram_w_t maps_w,
    input  logic    copy_aw_valid,
    input  dram_a_t copy_aw,
    input  logic    copy_w_valid,
    input  dram_w_t copy_w,
    input  logic    count_aw_valid,
    input  dram_a_t count_aw,
    input  logic    count_w_valid,
    input  dram_w_t count_w,
    input  logic    apply_aw_valid,
    input  dram_a_t apply_aw,
    input  logic    apply_w_valid,
    input  dram_w_t apply_w,
    output logic    rebuild_dram_aw_valid,
    output dram_a_t rebuild_dram_aw,
    output logic    rebuild_dram_w_valid,
    output dram_w_t rebuild_dram_w,

    // DRAM write answers
    input  logic                     dram_rebuild_b_valid,
    input  logic [MM_DRAM_LID_W-1:0] dram_rebuild_b_id,
    output logic                     apply_b_valid,
    output logic                     scan_b_valid,
    output logic                     maps_b_valid,

    // Superblock state reads of the applier
    input  logic scan_state_read_valid,
    input  sb_t  scan_state_read,
    input  logic swap_sb_read_valid,
    input  sb_t  swap_sb_read,
    input  logic count_sb_read_valid,
    input  sb_t  count_sb_read,
    input  logic probe_state_read_valid,
    input  sb_t  probe_state_read,
    input  logic blk_rebuild_sb_read_valid,
    input  sb_t  blk_rebuild_sb_read,
    output logic apply_sb_read_valid,
    output sb_t  apply_sb_read
);

  // LOOKUP PORT
  always_comb begin
    if (step_swap) begin
      rebuild_xlt_req_valid = swap_xlt_req_valid;
      rebuild_xlt_req = swap_xlt_req;
    end else if (step_count) begin
      rebuild_xlt_req_valid = count_xlt_req_valid;
      rebuild_xlt_req = count_xlt_req;
    end else begin
      rebuild_xlt_req_valid = 1'b0;
      rebuild_xlt_req = count_xlt_req;
    end
  end

  // FLASH READS
  // Only one step reads at a time, and each has every answer before the next one starts.
  always_comb begin
    if (step_replay) begin
      rebuild_sched_read_valid = image_read_valid;
      rebuild_sched_read = image_read;
    end else if (step_scan) begin
      rebuild_sched_read_valid = scan_read_valid;
      rebuild_sched_read = scan_read;
    end else if (step_maps) begin
      rebuild_sched_read_valid = maps_read_valid;
      rebuild_sched_read = maps_read;
    end else if (step_swap) begin
      rebuild_sched_read_valid = swap_read_valid;
      rebuild_sched_read = swap_read;
    end else if (step_count) begin
      rebuild_sched_read_valid = probe_read_valid;
      rebuild_sched_read = probe_read;
    end else begin
      rebuild_sched_read_valid = 1'b0;
      rebuild_sched_read = image_read;
    end
  end

  // READ ADDRESS ARBITER
  // The journal side and the applier alternate during the replay, and the recount and the probe
  // during the recount. A request offered and not yet taken keeps the port. The other steps read
  // alone.
  logic ar_owner_q;  // 1: applier
  logic ar_locked_q;
  logic ar_pick;
  logic step_reading;
  logic step_ar_valid;
  dram_a_t step_ar;
  logic count_owner_q;
  logic count_locked_q;
  logic count_pick;

  always_comb begin
    if (count_locked_q) begin
      count_pick = count_owner_q;
    end else begin
      count_pick = count_ar_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_owner_q  <= 1'b0;
      count_locked_q <= 1'b0;
    end else begin
      count_locked_q <= step_count && rebuild_dram_ar_valid && !rebuild_dram_ar_ready;
      count_owner_q  <= count_pick;
    end
  end

  assign count_ar_ready = step_count && count_pick && rebuild_dram_ar_ready;
  assign probe_ar_ready = step_count && !count_pick && rebuild_dram_ar_ready;

  assign step_reading   = step_maps || step_copy || step_swap || step_count;

  always_comb begin
    if (step_copy) begin
      step_ar_valid = copy_ar_valid;
      step_ar = copy_ar;
    end else if (step_swap) begin
      step_ar_valid = swap_ar_valid;
      step_ar = swap_ar;
    end else if (step_count) begin
      step_ar_valid = count_pick ? count_ar_valid : probe_ar_valid;
      step_ar = count_pick ? count_ar : probe_ar;
    end else begin
      step_ar_valid = maps_ar_valid;
      step_ar = maps_ar;
    end
  end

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
      ar_locked_q <= rebuild_dram_ar_valid && !rebuild_dram_ar_ready && !step_reading;
      if (rebuild_dram_ar_valid && !step_reading) begin
        ar_owner_q <= ar_pick;
      end
    end
  end

  assign rebuild_dram_ar_valid = step_reading ? step_ar_valid :
      (ar_pick ? apply_ar_valid : journal_ar_valid);
  assign rebuild_dram_ar = step_reading ? step_ar : (ar_pick ? apply_ar : journal_ar);
  assign apply_ar_ready = !step_reading && ar_pick && rebuild_dram_ar_ready;
  assign journal_ar_ready = !step_reading && !ar_pick && rebuild_dram_ar_ready;

  // The copy, the swaps and the recount pick their own answers by id
  assign apply_r_valid = dram_rebuild_r_valid && dram_rebuild_r_id == MM_DRAM_LID_W'(APPLY_READ_ID);
  assign maps_r_valid = dram_rebuild_r_valid && dram_rebuild_r_id == MM_DRAM_LID_W'(MAPS_READ_ID);
  assign journal_r_valid = dram_rebuild_r_valid && dram_rebuild_r_id == '0;

  // WRITES
  always_comb begin
    if (step_scan) begin
      rebuild_dram_aw_valid = scan_aw_valid;
      rebuild_dram_aw = scan_aw;
      rebuild_dram_w_valid = scan_w_valid;
      rebuild_dram_w = scan_w;
    end else if (step_maps) begin
      rebuild_dram_aw_valid = maps_aw_valid;
      rebuild_dram_aw = maps_aw;
      rebuild_dram_w_valid = maps_w_valid;
      rebuild_dram_w = maps_w;
    end else if (step_copy) begin
      rebuild_dram_aw_valid = copy_aw_valid;
      rebuild_dram_aw = copy_aw;
      rebuild_dram_w_valid = copy_w_valid;
      rebuild_dram_w = copy_w;
    end else if (step_count) begin
      rebuild_dram_aw_valid = count_aw_valid;
      rebuild_dram_aw = count_aw;
      rebuild_dram_w_valid = count_w_valid;
      rebuild_dram_w = count_w;
    end else begin
      rebuild_dram_aw_valid = apply_aw_valid;
      rebuild_dram_aw = apply_aw;
      rebuild_dram_w_valid = apply_w_valid;
      rebuild_dram_w = apply_w;
    end
  end

  assign apply_b_valid = dram_rebuild_b_valid && dram_rebuild_b_id == MM_DRAM_LID_W'(APPLY_WRITE_ID);
  assign scan_b_valid = dram_rebuild_b_valid && dram_rebuild_b_id == MM_DRAM_LID_W'(SCAN_WRITE_ID);
  assign maps_b_valid = dram_rebuild_b_valid && dram_rebuild_b_id == MM_DRAM_LID_W'(MAPS_WRITE_ID);

  // SUPERBLOCK STATES
  // The token scan, the recount, the probe and the swaps read the states in their own steps, and
  // mm_blk at the load. The probe starts after the recount has read them.
  always_comb begin
    if (step_scan) begin
      apply_sb_read_valid = scan_state_read_valid;
      apply_sb_read = scan_state_read;
    end else if (step_swap) begin
      apply_sb_read_valid = swap_sb_read_valid;
      apply_sb_read = swap_sb_read;
    end else if (step_count) begin
      apply_sb_read_valid = count_sb_read_valid || probe_state_read_valid;
      apply_sb_read = count_sb_read_valid ? count_sb_read : probe_state_read;
    end else begin
      apply_sb_read_valid = blk_rebuild_sb_read_valid;
      apply_sb_read = blk_rebuild_sb_read;
    end
  end

endmodule
