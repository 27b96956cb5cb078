// Handshake, tag-row and resource checks for mm_xlt.
module mm_xlt_chk
  import mm_pkg::*;
#(
    parameter int unsigned SET_W = 12,
    parameter int unsigned RING  = 128
) (
    input logic clk,
    input logic rst_n,

    // PORTS
    input logic                       cmd_xlt_req_valid,
    input logic                       cmd_xlt_req_ready,
    input xlt_req_t                   cmd_xlt_req,
    input logic                       alloc_xlt_req_valid,
    input logic                       alloc_xlt_req_ready,
    input xlt_req_t                   alloc_xlt_req,
    input logic                       gc_xlt_req_valid,
    input logic                       gc_xlt_req_ready,
    input xlt_req_t                   gc_xlt_req,
    input logic                       alloc_xlt_release_valid,
    input logic                       alloc_xlt_release_ready,
    input wb_release_t                alloc_xlt_release,
    input logic                       xlt_cmd_release_valid,
    input logic                       xlt_cmd_release_ready,
    input wb_slot_t                   xlt_cmd_release_slot,
    input logic                       mshr_xlt_op_valid,
    input logic                       mshr_xlt_op_ready,
    input mshr_op_t                   mshr_xlt_op,
    input logic                       xlt_dram_ar_valid,
    input logic                       xlt_dram_ar_ready,
    input dram_a_t                    xlt_dram_ar,
    input logic                       xlt_dram_aw_valid,
    input logic                       xlt_dram_aw_ready,
    input dram_a_t                    xlt_dram_aw,
    input logic                       xlt_dram_w_valid,
    input logic                       xlt_dram_w_ready,
    input dram_w_t                    xlt_dram_w,
    input logic                       xlt_blk_delta_valid,
    input logic                       blk_xlt_delta_afull,
    input logic         [MM_MISS_W:0] mshr_xlt_free_count,
    input logic                       xlt_mshr_free_pop,
    input logic                       tags_swept,
    input logic                       xlt_cmd_rsp_valid,
    input xlt_rsp_t                   xlt_cmd_rsp,
    input epoch_event_t               xlt_blk_epoch_inc,

    // INTERNALS
    input logic                          s2_valid_q,
    input xlt_kind_e                     s2_kind,
    input tag_row_t                      row,
    input logic      [    MM_CWAY_W-1:0] s2_way,
    input logic                          s2_wb_start,
    input logic      [    MM_CWAY_W-1:0] s2_wb_way,
    input logic      [        SET_W-1:0] tag_rd_addr_early,
    input logic      [        SET_W-1:0] tag_wr_addr_early,
    input logic                          s1_valid_q,
    input logic      [        SET_W-1:0] s1_set,
    input logic                          tag_wr_en,
    input logic      [        SET_W-1:0] tag_wr_set,
    input tag_row_t                      tag_wr_data,
    input logic      [        SET_W-1:0] s2_set,
    input logic      [              7:0] ring_count,
    input logic      [              7:0] read_count,
    input logic                          ring_alloc,
    input logic                          ar_push_ready,
    input logic                          rspq_push,
    input logic      [              3:0] rspq_count,
    input logic      [    MM_CWAY_W-1:0] take_way,
    input logic      [        SET_W-1:0] take_set,
    input logic      [MM_CACHE_WAYS-1:0] way_mask,
    input logic      [        SET_W-1:0] set_mask,

    // UPDATE TABLE
    input logic update_alloc_valid,
    input logic update_alloc_chained,  // joins an update of the same entry
    input logic [MM_XLT_UPDATE_W-1:0] update_alloc_slot,
    input logic [MM_XLT_UPDATE_W-1:0] update_tail_slot,
    input logic update_apply_fire,
    input logic [MM_XLT_UPDATE_W-1:0] update_apply_slot,
    input xlt_req_t update_apply_req,
    input entry_t update_apply_old,
    input entry_t update_apply_new,
    input logic update_apply_cas_ok,
    input logic update_apply_writes,
    input logic update_retire_valid,
    input logic [MM_XLT_UPDATE_W-1:0] update_retire_slot
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  tag_way_t current;
  logic     duplicate;

  assign current = row[s2_way];

  always_comb begin
    duplicate = 1'b0;
    for (int first = 0; first < MM_CACHE_WAYS; first++) begin
      for (int second = first + 1; second < MM_CACHE_WAYS; second++) begin
        if (row[first].state != TAG_INVALID && row[second].state != TAG_INVALID &&
            row[first].mpn == row[second].mpn) begin
          duplicate = 1'b1;
        end
      end
    end
  end

  // REQUESTER HANDSHAKES
  cmd_req_held :
  assert property (cmd_xlt_req_valid && !cmd_xlt_req_ready |=> cmd_xlt_req_valid && $stable(
      cmd_xlt_req
  ));
  alloc_req_held :
  assert property (alloc_xlt_req_valid && !alloc_xlt_req_ready |=> alloc_xlt_req_valid && $stable(
      alloc_xlt_req
  ));
  gc_req_held :
  assert property (gc_xlt_req_valid && !gc_xlt_req_ready |=> gc_xlt_req_valid && $stable(
      gc_xlt_req
  ));
  no_request_before_init :
  assert property (!tags_swept |-> !(cmd_xlt_req_ready || alloc_xlt_req_ready ||
                                            gc_xlt_req_ready));

  no_release_before_init :
  assert property (!tags_swept |-> !alloc_xlt_release_ready);

  // RELEASES AND INTERNAL OPS
  release_in_held :
  assert property (alloc_xlt_release_valid && !alloc_xlt_release_ready |=>
                   alloc_xlt_release_valid && $stable(
      alloc_xlt_release
  ));
  release_out_held :
  assert property (xlt_cmd_release_valid && !xlt_cmd_release_ready |=>
                   xlt_cmd_release_valid && $stable(
      xlt_cmd_release_slot
  ));
  mshr_op_held :
  assert property (mshr_xlt_op_valid && !mshr_xlt_op_ready |=> mshr_xlt_op_valid && $stable(
      mshr_xlt_op
  ));

  // DRAM CHANNELS
  ar_held :
  assert property (xlt_dram_ar_valid && !xlt_dram_ar_ready |=> xlt_dram_ar_valid && $stable(
      xlt_dram_ar
  ));
  aw_held :
  assert property (xlt_dram_aw_valid && !xlt_dram_aw_ready |=> xlt_dram_aw_valid && $stable(
      xlt_dram_aw
  ));
  w_held :
  assert property (xlt_dram_w_valid && !xlt_dram_w_ready |=> xlt_dram_w_valid && $stable(
      xlt_dram_w
  ));
  ar_single_beat :
  assert property (xlt_dram_ar_valid |-> xlt_dram_ar.len == '0);

  // TAG ROWS
  no_page_in_two_ways :
  assert property (s2_valid_q |-> !duplicate);
  pin_release_on_pinned_way :
  assert property (s2_valid_q && (s2_kind == XLT_UNPIN_UPDATE || s2_kind == XLT_UNPIN) |->
                   current.pin != '0 &&
                   (current.state == TAG_RESIDENT || current.state == TAG_WRITING));
  fill_done_on_loading_way :
  assert property (s2_valid_q && s2_kind == XLT_FILL_DONE |-> current.state == TAG_LOADING);
  wb_done_on_writing_way :
  assert property (s2_valid_q && s2_kind == XLT_WB_DONE |-> current.state == TAG_WRITING);
  // A write-back starts on a dirty RESIDENT way with no pins, or on the way losing its last pin
  writeback_only_from_resident :
  assert property (s2_valid_q && s2_wb_start |-> row[s2_wb_way].state == TAG_RESIDENT &&
                   row[s2_wb_way].dirty && (row[s2_wb_way].pin == '0 ||
                   ((s2_kind == XLT_UNPIN_UPDATE || s2_kind == XLT_UNPIN) &&
                    s2_wb_way == s2_way && row[s2_wb_way].pin == MM_PIN_W'(1))));

  // TAG RAM CONTENTS
  // The shadow copy takes every tag write, the sweeps included, so it holds the RAM once a sweep
  // is done.
  localparam int unsigned SETS = 2 ** SET_W;

  tag_row_t shadow_q[SETS];
  tag_row_t shadow_old;
  tag_row_t shadow_current;  // row of the stage 2 set once this cycle's write is in

  always_ff @(posedge clk) begin
    if (tag_wr_en) begin
      shadow_q[tag_wr_set] <= tag_wr_data;
    end
  end

  assign shadow_old     = shadow_q[tag_wr_set];
  assign shadow_current = (tag_wr_en && tag_wr_set == s2_set) ? tag_wr_data : shadow_q[s2_set];

  function automatic logic row_unique(tag_row_t tags);
    for (int first = 0; first < MM_CACHE_WAYS; first++) begin
      for (int second = first + 1; second < MM_CACHE_WAYS; second++) begin
        if (tags[first].state != TAG_INVALID && tags[second].state != TAG_INVALID &&
            tags[first].mpn == tags[second].mpn) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // A way changes its page only when a take lands on an invalid way or a clean, unpinned
  // RESIDENT one, and a valid way stays valid
  function automatic logic owner_change_ok(tag_row_t old_tags, tag_row_t new_tags);
    for (int way = 0; way < MM_CACHE_WAYS; way++) begin
      if (new_tags[way].state != TAG_INVALID && (old_tags[way].state == TAG_INVALID ||
                                                 old_tags[way].mpn != new_tags[way].mpn)) begin
        if (new_tags[way].state != TAG_LOADING) return 1'b0;
        if (old_tags[way].state != TAG_INVALID && !(old_tags[way].state == TAG_RESIDENT &&
                                                    !old_tags[way].dirty &&
                                                    old_tags[way].pin == '0)) begin
          return 1'b0;
        end
      end
      if (old_tags[way].state != TAG_INVALID && new_tags[way].state == TAG_INVALID) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  tag_write_unique :
  assert property (tag_wr_en |-> row_unique(tag_wr_data))
  else $error("tag write of set %0d puts one map page in two ways", tag_wr_set);

  tag_write_one_owner :
  assert property (tag_wr_en && tags_swept |-> owner_change_ok(shadow_old, tag_wr_data))
  else $error("tag write of set %0d moves a way to another page outside a take", tag_wr_set);

  tag_row_forwarded :
  assert property (s2_valid_q |-> row == shadow_current)
  else $error("tag compare of set %0d did not see the latest row", s2_set);

  // TAG ADDRESSES GIVEN A CYCLE EARLY
  tag_read_address :
  assert property (s1_valid_q |-> $past(tag_rd_addr_early) == s1_set);
  tag_write_address :
  assert property (tag_wr_en && $past(rst_n) |-> $past(tag_wr_addr_early) == tag_wr_set);

  // RESOURCES RESERVED AT ADMISSION
  reads_within_budget :
  assert property (read_count <= 8'(MM_READS_XLT));
  reads_within_ring :
  assert property (read_count <= ring_count);
  ring_within_size :
  assert property (ring_count <= 8'(RING));
  ring_room_for_address :
  assert property (ring_alloc |-> ar_push_ready);
  response_queue_room :
  assert property (rspq_push |-> rspq_count < 4'd8);
  miss_id_available :
  assert property (xlt_mshr_free_pop |-> mshr_xlt_free_count != '0);
  delta_only_with_room :
  assert property (xlt_blk_delta_valid |-> !$past(blk_xlt_delta_afull));

  // LOCATION EPOCHS
  // A host lookup result never comes before the count of its epoch
  int epoch_counted_q[MM_EPOCHS];
  int epoch_counted_next[MM_EPOCHS];
  int epoch_total;

  always_comb begin
    epoch_total = 0;
    for (int epoch = 0; epoch < MM_EPOCHS; epoch++) begin
      epoch_counted_next[epoch] = epoch_counted_q[epoch];
      if (xlt_blk_epoch_inc.valid && xlt_blk_epoch_inc.epoch == epoch) begin
        epoch_counted_next[epoch]++;
      end
      if (xlt_cmd_rsp_valid && xlt_cmd_rsp.op == XOP_LOOKUP && xlt_cmd_rsp.epoch == epoch) begin
        epoch_counted_next[epoch]--;
      end
      epoch_total += epoch_counted_next[epoch];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int epoch = 0; epoch < MM_EPOCHS; epoch++) epoch_counted_q[epoch] <= 0;
    end else begin
      for (int epoch = 0; epoch < MM_EPOCHS; epoch++) begin
        epoch_counted_q[epoch] <= epoch_counted_next[epoch];
      end
    end
  end

  for (genvar epoch = 0; epoch < MM_EPOCHS; epoch++) begin : g_epoch
    assert property (epoch_counted_next[epoch] >= 0)
    else $error("host lookup answered in epoch %0d before it was counted", epoch);
  end

  assert property (epoch_total <= MM_XLT_CREDITS_CMD)
  else $error("more host lookups counted than the requester holds credits");

  // CACHE LIMIT
  // A miss takes a way inside the limit, once the limit has held for the depth of the pipeline
  int unsigned limit_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_age_q <= 0;
    end else if (!$stable(way_mask) || !$stable(set_mask)) begin
      limit_age_q <= 0;
    end else if (limit_age_q < 8) begin
      limit_age_q <= limit_age_q + 1;
    end
  end

  assert property (xlt_mshr_free_pop && limit_age_q >= 8 |-> way_mask[take_way] &&
                   (take_set & ~set_mask) == '0)
  else $error("miss took way %0d of set %0d outside the cache limit", take_way, take_set);

  // COMPARE-AND-SWAP ARBITRATION
  // A swap lands only on the value it expects, and a failed swap leaves the entry as it was
  cas_lands_on_expected :
  assert property (update_apply_fire && update_apply_req.op == XOP_CAS |->
                   update_apply_cas_ok == (update_apply_old == update_apply_req.expected))
  else $error("compare-and-swap outcome does not match the entry it found");

  cas_result :
  assert property (update_apply_fire && update_apply_req.op == XOP_CAS |->
                   update_apply_new == (update_apply_cas_ok ? update_apply_req.value :
                                                              update_apply_old))
  else $error("compare-and-swap wrote the wrong entry");

  failed_cas_writes_nothing :
  assert property (update_apply_fire && update_apply_req.op == XOP_CAS && !update_apply_cas_ok |->
                   !update_apply_writes)
  else $error("failed compare-and-swap issued a map write");

  host_update_applied :
  assert property (update_apply_fire && update_apply_req.op != XOP_CAS |->
                   update_apply_writes && update_apply_new ==
                   (update_apply_req.op == XOP_TRIM ? MM_ENTRY_UNMAPPED : update_apply_req.value))
  else $error("write or trim not applied as sent");

  // An update that joins another of the same entry applies after it, on the entry it left, so a
  // swap sent after a newer write or trim sees that write or trim
  logic   [ MM_XLT_UPDATES-1:0] chained_q;
  logic   [ MM_XLT_UPDATES-1:0] pred_done_q;
  logic   [MM_XLT_UPDATE_W-1:0] pred_slot_q   [MM_XLT_UPDATES];
  entry_t                       pred_new_q    [MM_XLT_UPDATES];
  logic   [ MM_XLT_UPDATES-1:0] applied_q;
  entry_t                       applied_new_q [MM_XLT_UPDATES];
  logic                         chain_error_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chained_q     <= '0;
      pred_done_q   <= '0;
      applied_q     <= '0;
      chain_error_q <= 1'b0;
    end else begin
      chain_error_q <= 1'b0;
      if (update_apply_fire) begin
        applied_q[update_apply_slot]     <= 1'b1;
        applied_new_q[update_apply_slot] <= update_apply_new;
        if (chained_q[update_apply_slot] &&
            (!pred_done_q[update_apply_slot] || update_apply_old != pred_new_q[update_apply_slot])) begin
          chain_error_q <= 1'b1;
        end
        for (int slot = 0; slot < MM_XLT_UPDATES; slot++) begin
          if (chained_q[slot] && !pred_done_q[slot] && pred_slot_q[slot] == update_apply_slot) begin
            pred_done_q[slot] <= 1'b1;
            pred_new_q[slot]  <= update_apply_new;
          end
        end
      end
      if (update_retire_valid) begin
        applied_q[update_retire_slot] <= 1'b0;
        chained_q[update_retire_slot] <= 1'b0;
      end
      if (update_alloc_valid) begin
        chained_q[update_alloc_slot]   <= update_alloc_chained;
        applied_q[update_alloc_slot]   <= 1'b0;
        pred_slot_q[update_alloc_slot] <= update_tail_slot;
        // The update it joins may already have applied, and possibly in this same cycle
        if (update_apply_fire && update_apply_slot == update_tail_slot) begin
          pred_done_q[update_alloc_slot] <= 1'b1;
          pred_new_q[update_alloc_slot]  <= update_apply_new;
        end else begin
          pred_done_q[update_alloc_slot] <= applied_q[update_tail_slot];
          pred_new_q[update_alloc_slot]  <= applied_new_q[update_tail_slot];
        end
      end
    end
  end

  update_order_per_entry :
  assert property (!chain_error_q)
  else $error("update did not apply on the entry left by the earlier update of the same entry");

endmodule
