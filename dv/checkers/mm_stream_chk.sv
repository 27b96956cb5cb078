// Superblock ownership checks across mm_blk, mm_alloc and mm_sched.
module mm_stream_chk
  import mm_pkg::*;
#(
    parameter int unsigned SUPERBLOCKS = MM_SUPERBLOCKS
) (
    input logic clk,
    input logic rst_n,

    input logic       blk_alloc_grant_valid,
    input sb_grant_t  blk_alloc_grant,
    input logic       alloc_blk_close_valid,
    input sb_t        alloc_blk_close,
    input logic       alloc_sched_prog_valid,
    input logic       alloc_sched_prog_ready,
    input prog_req_t  alloc_sched_prog,
    input logic       blk_ckpt_grant_valid,
    input sb_t        blk_ckpt_grant,
    input logic       ckpt_blk_release_valid,
    input logic       ckpt_blk_release_ready,
    input sb_t        ckpt_blk_release,
    input logic       gc_blk_erased_valid,
    input logic       gc_blk_erased_ready,
    input gc_erased_t gc_blk_erased,
    input logic       fail_blk_summary_valid,
    input sb_t        fail_blk_summary,
    // Load of mm_blk after a rebuild: the sweep, then one state per superblock
    input logic       load_sweep,
    input logic       format_sweep,
    input logic       load_valid,
    input sb_t        load_sb,
    input sb_info_t   load_info
);

  // OWNERSHIP SHADOW
  // A superblock is granted once between two erases, so a second grant means two owners.
  logic [SUPERBLOCKS-1:0] granted_q;
  logic [SUPERBLOCKS-1:0] open_q;
  stream_e owner_q[SUPERBLOCKS];
  logic [SUPERBLOCKS-1:0] ckpt_q;  // taken for images
  logic [SUPERBLOCKS-1:0] released_q;  // released by the checkpoint for its erase
  logic release_fire;

  assign release_fire = ckpt_blk_release_valid && ckpt_blk_release_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      granted_q <= '0;
      open_q <= '0;
      ckpt_q <= '0;
      released_q <= '0;
    end else if (load_sweep || format_sweep) begin
      granted_q <= '0;
      open_q <= '0;
      ckpt_q <= '0;
      released_q <= '0;
    end else begin
      // A closed superblock has an owner until its erase, and the image superblock is held by
      // the checkpoint until its release
      if (load_valid) begin
        granted_q[load_sb] <= load_info.state == SB_CLOSED || load_info.state == SB_OPEN;
        open_q[load_sb] <= 1'b0;
        ckpt_q[load_sb] <= load_info.state == SB_OPEN;
        released_q[load_sb] <= 1'b0;
      end
      if (blk_ckpt_grant_valid) begin
        granted_q[blk_ckpt_grant] <= 1'b1;
        ckpt_q[blk_ckpt_grant] <= 1'b1;
      end
      if (release_fire) released_q[ckpt_blk_release] <= 1'b1;
      if (blk_alloc_grant_valid) begin
        granted_q[blk_alloc_grant.sb] <= 1'b1;
        open_q[blk_alloc_grant.sb] <= 1'b1;
        owner_q[blk_alloc_grant.sb] <= blk_alloc_grant.stream;
      end
      if (alloc_blk_close_valid) open_q[alloc_blk_close] <= 1'b0;
      if (gc_blk_erased_valid && gc_blk_erased_ready) begin
        granted_q[gc_blk_erased.sb] <= 1'b0;
        ckpt_q[gc_blk_erased.sb] <= 1'b0;
        released_q[gc_blk_erased.sb] <= 1'b0;
      end
    end
  end

  // CHECKS
  no_superblock_in_two_streams :
  assert property (@(posedge clk) disable iff (!rst_n)
      blk_alloc_grant_valid |-> !granted_q[blk_alloc_grant.sb])
  else $error("superblock %0d granted twice", blk_alloc_grant.sb);

  checkpoint_superblock_granted_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      blk_ckpt_grant_valid |-> !granted_q[blk_ckpt_grant] &&
      !(blk_alloc_grant_valid && blk_alloc_grant.sb == blk_ckpt_grant))
  else $error("checkpoint superblock %0d granted while it has an owner", blk_ckpt_grant);

  release_of_checkpoint_superblock :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_fire |-> ckpt_q[ckpt_blk_release] && !released_q[ckpt_blk_release])
  else $error("release of superblock %0d, which the checkpoint does not hold", ckpt_blk_release);

  close_of_open_superblock :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_blk_close_valid |-> open_q[alloc_blk_close])
  else $error("close of superblock %0d that is not open", alloc_blk_close);

  erase_of_closed_superblock :
  assert property (@(posedge clk) disable iff (!rst_n)
      gc_blk_erased_valid && gc_blk_erased_ready |->
      granted_q[gc_blk_erased.sb] && !open_q[gc_blk_erased.sb] &&
      (!ckpt_q[gc_blk_erased.sb] || released_q[gc_blk_erased.sb]))
  else $error("erase of superblock %0d that is open or was never granted", gc_blk_erased.sb);

  // A superblock may become a victim from its close on, so its summary mark must be set by then
  summary_mark_before_close :
  assert property (@(posedge clk) disable iff (!rst_n)
      fail_blk_summary_valid |-> open_q[fail_blk_summary] || ckpt_q[fail_blk_summary])
  else $error("summary mark of superblock %0d after its close", fail_blk_summary);

  program_inside_open_superblock :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_sched_prog_valid && alloc_sched_prog_ready |->
      (open_q[alloc_sched_prog.sb] && owner_q[alloc_sched_prog.sb] == alloc_sched_prog.stream) ||
      (ckpt_q[alloc_sched_prog.sb] && !released_q[alloc_sched_prog.sb]))
  else
    $error("program into superblock %0d, which its stream does not hold open", alloc_sched_prog.sb);

endmodule
