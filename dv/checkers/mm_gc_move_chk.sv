// Frame accounting and token checks inside the relocation stage of mm_gc.
module mm_gc_move_chk
  import mm_pkg::*;
#(
    parameter int unsigned FRAMES = MM_GC_FRAMES
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic             [        FRAMES-1:0] used_q,
    input logic             [        FRAMES-1:0] map_q,
    input logic             [        FRAMES-1:0] take,
    input logic             [        FRAMES-1:0] release_mask,
    input logic                                  map_pending,
    input logic                                  accept,
    input logic                                  live_map,
    input logic             [$clog2(FRAMES)-1:0] chosen,
    input logic             [$clog2(FRAMES)-1:0] map_first,       // first frame of the map groups
    input logic                                  ready_push,
    input logic                                  done_map,
    input logic             [$clog2(FRAMES)-1:0] done_frame,
    input flash_read_done_t                      read_done,
    input lpn_t                                  done_id,
    input logic                                  read_done_valid
);

  int unsigned failures = 0;

  function automatic void report(string message);
    $error("mm_gc_move: %s", message);
    failures++;
  endfunction

  // FRAME ACCOUNTING
  take_free_frames :
  assert property (@(posedge clk) disable iff (!rst_n) (take & used_q) == '0)
  else report("frame taken while in use");

  release_used_frames :
  assert property (@(posedge clk) disable iff (!rst_n) (release_mask & ~used_q) == '0)
  else report("free frame released");

  // A data slot in the map groups could leave a map victim a single group, and each of its pages
  // would then be padded into a unit of its own.
  map_groups_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && map_pending && !live_map |-> chosen < map_first)
  else report("data slot took a frame of the map groups while a map victim was pending");

  map_pages_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_done_valid && done_map |-> done_frame[1:0] == 2'b00 && used_q[done_frame])
  else report("map page read into a frame group that is not its own");

  done_of_used_frame :
  assert property (@(posedge clk) disable iff (!rst_n) read_done_valid |-> used_q[done_frame])
  else report("slot read finished into a free frame");

  // TOKENS
  // A slot read returns the token of what the summary named, so a mismatch is a placement fault.
  token_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      ready_push |-> read_done.token.kind == (done_map ? TOKEN_MAP : TOKEN_DATA) &&
      read_done.token.id == done_id)
  else report("token of a relocated slot names another page");

  logic unused_inputs;
  assign unused_inputs = ^map_q;

endmodule
