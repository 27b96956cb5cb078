// Bucket list invariants of mm_blk, checked against a shadow of every list membership.
module mm_blk_bucket_chk
  import mm_pkg::*;
#(
    parameter int unsigned SUPERBLOCKS = MM_SUPERBLOCKS,
    parameter int unsigned SB_W = 12
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    sweep_start,
    input logic                    event_valid,
    input logic                    event_fifo_ready,
    input logic                    unlink_not_member,
    input logic                    victim_req_valid,
    input logic                    victim_req_ready,
    input victim_kind_e            victim_req,
    input logic                    victim_answer,
    input logic                    unlink_write,
    input logic                    link_write,
    input logic                    erase_unlink_write,
    input logic                    erase_link,
    input logic         [SB_W-1:0] sb,
    input logic                    map,
    input logic         [     7:0] from,
    input logic         [     7:0] to,
    input logic                    unlink_head,
    input logic                    unlink_tail,
    input logic         [SB_W-1:0] unlink_prev,
    input logic         [SB_W-1:0] unlink_next,
    input logic                    link_nonempty,
    input logic         [SB_W-1:0] link_tail,
    input logic         [     5:0] erase_link_bucket,
    input logic         [     5:0] erase_unlink_bucket,
    input logic         [   511:0] valid_nonempty,
    input logic                    close_issue,
    input logic         [  SB_W:0] closes_open,
    input logic         [  SB_W:0] closes_ahead
);

  assert property (@(posedge clk) disable iff (!rst_n) close_issue |-> closes_open != '0)
  else $error("close issued to the count pipeline without one received");

  assert property (@(posedge clk) disable iff (!rst_n) closes_ahead <= closes_open)
  else $error("more closes ahead of a pick than received");

  assert property (@(posedge clk) disable iff (!rst_n) event_valid |-> event_fifo_ready)
  else $error("bucket event queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) !unlink_not_member)
  else $error("unlink from an empty valid-count bucket");

  assert property (@(posedge clk) disable iff (!rst_n)
      victim_req_valid && !victim_req_ready |=> victim_req_valid && $stable(
      victim_req
  ))
  else $error("victim request changed before it was accepted");

  int picks_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      picks_open <= 0;
    end else begin
      picks_open <= picks_open + ((victim_req_valid && victim_req_ready) ? 1 : 0) -
          (victim_answer ? 1 : 0);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) picks_open >= 0 && picks_open <= 1)
  else $error("victim answers do not match requests one for one");

  // SHADOW MEMBERSHIP
  // Each superblock is in at most one valid-count list and one erase-count list. The neighbours read
  // from the link RAMs must be members of the same list.
  int valid_list[SUPERBLOCKS];
  int erase_list[SUPERBLOCKS];
  int valid_members[512];
  bit touched_valid;
  int touched_bucket;
  int list;

  // Blocking updates keep the shadow arrays cheap to simulate
  always @(posedge clk) begin
    if (!rst_n || sweep_start) begin
      for (int s = 0; s < SUPERBLOCKS; s++) begin
        valid_list[s] = -1;
        erase_list[s] = -1;
      end
      for (int b = 0; b < 512; b++) valid_members[b] = 0;
      touched_valid = 1'b0;
    end else begin
      // The non-empty flag of the bucket changed last cycle must follow its membership
      if (touched_valid && valid_nonempty[touched_bucket] !=
          (valid_members[touched_bucket] != 0)) begin
        $error("non-empty flag of valid list %0d is %0d with %0d members", touched_bucket,
               valid_nonempty[touched_bucket], valid_members[touched_bucket]);
      end
      touched_valid = 1'b0;
      if (unlink_write) begin
        list = int'({map, from});
        if (valid_list[sb] != list) begin
          $error("superblock %0d unlinked from valid list %0d while in list %0d", sb, list,
                 valid_list[sb]);
        end
        if (!unlink_head && valid_list[unlink_prev] != list) begin
          $error("previous link of superblock %0d points to %0d, outside list %0d", sb,
                 unlink_prev, list);
        end
        if (!unlink_tail && valid_list[unlink_next] != list) begin
          $error("next link of superblock %0d points to %0d, outside list %0d", sb, unlink_next,
                 list);
        end
        if ((unlink_head && unlink_tail) != (valid_members[list] == 1)) begin
          $error("list %0d has %0d members but its ends say otherwise", list, valid_members[list]);
        end
        valid_list[sb] = -1;
        valid_members[list]--;
        touched_valid  = 1'b1;
        touched_bucket = list;
      end
      if (link_write) begin
        list = int'({map, to});
        if (valid_list[sb] != -1) begin
          $error("superblock %0d linked into valid list %0d while in list %0d", sb, list,
                 valid_list[sb]);
        end
        if (link_nonempty && valid_list[link_tail] != list) begin
          $error("tail %0d of valid list %0d is not a member", link_tail, list);
        end
        valid_list[sb] = list;
        valid_members[list]++;
        touched_valid  = 1'b1;
        touched_bucket = list;
      end
      if (erase_link) begin
        if (erase_list[sb] != -1) begin
          $error("superblock %0d linked into erase list %0d while in list %0d", sb,
                 erase_link_bucket, erase_list[sb]);
        end
        erase_list[sb] = int'(erase_link_bucket);
      end
      if (erase_unlink_write) begin
        if (erase_list[sb] != int'(erase_unlink_bucket)) begin
          $error("superblock %0d unlinked from erase list %0d while in list %0d", sb,
                 erase_unlink_bucket, erase_list[sb]);
        end
        erase_list[sb] = -1;
      end
    end
  end

endmodule
