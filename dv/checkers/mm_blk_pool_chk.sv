// Free-pool and take invariants of mm_blk.
module mm_blk_pool_chk
  import mm_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                alloc_blk_close_valid,
    input logic                close_fifo_ready,
    input logic                close_not_open,
    input logic                close_out_of_range,
    input logic                mark_not_closed,
    input logic                release_not_victim,
    input logic                grant_fire,
    input stream_e             grant_stream,
    input logic    [      3:0] take_pending,
    input logic                pop_write,
    input logic    [MM_SB_W:0] free_count,
    input logic    [MM_SB_W:0] free_critical,
    input logic                pool_empty,
    input logic    [MM_SB_W:0] pool_count,
    input logic    [MM_SB_W:0] floor,
    input logic                floor_held,
    input logic                rebuild,
    input logic                format_waiting,
    input logic                sweeping,
    input logic                pop_map_rebuild,
    input logic                map_take_waiting,
    input logic                reserves_full
);

  assert property (@(posedge clk) disable iff (!rst_n) alloc_blk_close_valid |-> close_fifo_ready)
  else $error("close queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) !close_not_open)
  else $error("closed a superblock that was not open");

  assert property (@(posedge clk) disable iff (!rst_n) !close_out_of_range)
  else $error("close of a superblock beyond the table");

  assert property (@(posedge clk) disable iff (!rst_n) !mark_not_closed)
  else $error("victim state written over a superblock that was not closed");

  assert property (@(posedge clk) disable iff (!rst_n) !release_not_victim)
  else $error("erased superblock returned to the pool while not a victim");

  assert property (@(posedge clk) disable iff (!rst_n) grant_fire |-> take_pending[grant_stream])
  else $error("grant for a stream with no take pending");

  // Host streams never take at or below the critical watermark, except in the wait of a format
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_fire && (grant_stream == STREAM_HOT || grant_stream == STREAM_COLD) && !format_waiting
      |-> free_count > free_critical)
  else $error("host take granted at the critical watermark");

  assert property (@(posedge clk) disable iff (!rst_n) pop_write |-> pool_count != '0)
  else $error("superblock taken from an empty pool");

  assert property (@(posedge clk) disable iff (!rst_n) pool_empty |=> !pool_empty)
  else $error("pool-empty pulse held for two cycles");

  // REBUILD FLOOR
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_write && floor_held && !pop_map_rebuild && !format_waiting |-> pool_count > floor)
  else $error("a take outside the swaps of a rebuild went below the held floor");

  assert property (@(posedge clk) disable iff (!rst_n)
      !sweeping && !floor_held && pool_count > floor && reserves_full |=> floor_held || sweeping)
  else $error("the floor is complete but not held");

  assert property (@(posedge clk) disable iff (!rst_n) free_count <= pool_count)
  else $error("free count above the pool");

  // A refill of the map reserve from the last free superblock shows the same flags for a few
  // cycles, so only a wait of 64 cycles counts.
  int unsigned floor_empty_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      floor_empty_cycles <= 0;
    end else if (rebuild && map_take_waiting && pool_count == '0) begin
      floor_empty_cycles <= floor_empty_cycles + 1;
    end else begin
      floor_empty_cycles <= 0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) floor_empty_cycles < 64)
  else $error("a map-stream take of a rebuild waits with the floor empty");

endmodule
