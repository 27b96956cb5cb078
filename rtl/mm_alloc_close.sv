// Superblock takes and closes of the four streams, and the programs each stream has in flight.
module mm_alloc_close
  import mm_pkg::*;
#(
    localparam int unsigned STREAMS = 4
) (
    input logic clk,
    input logic rst_n,

    // Stream states
    input logic [STREAMS-1:0] stream_take,
    input logic [STREAMS-1:0] stream_drain,
    input logic [STREAMS-1:0] stream_owed,   // fail reports not yet answered
    input sb_t  [STREAMS-1:0] stream_sb,

    // Take
    output logic          take_load,
    output logic    [1:0] take_pick,
    output logic          alloc_blk_take_valid,
    input  logic          alloc_blk_take_ready,
    output stream_e       alloc_blk_take,

    // Close
    output logic          close_go,
    output logic    [1:0] close_pick,
    output logic          close_valid,
    output stream_e       close_stream,
    output sb_t           close_sb,
    input  logic          close_out_valid,
    input  stream_e       close_out_stream,
    output logic          map_closing,

    // Directory updates
    input logic alloc_gtd_update_valid,
    input logic alloc_gtd_update_ready,
    input logic gtd_alloc_update_done_valid,

    // Programs in flight
    input logic          spare_take,
    input logic          act_summary,
    input logic    [1:0] act_stream,
    input stream_e       place_stream,
    input logic    [2:0] retire_valid,
    input stream_e [2:0] retire_stream,

    output logic idle  // no take, close, update or program of any stream outstanding
);

  localparam int unsigned OUTSTANDING_W = MM_PROG_W + 1;
  localparam int unsigned UPDATES_W = 16;  // directory updates accepted and not finished

  // SUPERBLOCK TAKE
  logic    take_valid_q;
  stream_e take_stream_q;

  // The map stream asks first, because write-backs are what unblock everything else
  always_comb begin
    take_load = 1'b0;
    take_pick = '0;
    if (!take_valid_q || alloc_blk_take_ready) begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        if (stream_take[stream]) begin
          take_load = 1'b1;
          take_pick = 2'(stream);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_valid_q <= 1'b0;
    end else if (take_load) begin
      take_valid_q <= 1'b1;
    end else if (alloc_blk_take_ready) begin
      take_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take_load) begin
      take_stream_q <= stream_e'(take_pick);
    end
  end

  assign alloc_blk_take_valid = take_valid_q;
  assign alloc_blk_take = take_stream_q;

  // PROGRAMS IN FLIGHT
  // Up to three programs of one stream retire per cycle, one per retire port
  logic [OUTSTANDING_W-1:0] outstanding_q   [STREAMS];
  logic [OUTSTANDING_W-1:0] outstanding_next[STREAMS];

  always_comb begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      outstanding_next[stream] = outstanding_q[stream];
      if (spare_take && (act_summary ? (act_stream == 2'(stream)) :
                                        (place_stream == stream_e'(stream)))) begin
        outstanding_next[stream] = outstanding_next[stream] + OUTSTANDING_W'(1);
      end
      for (int port = 0; port < 3; port++) begin
        if (retire_valid[port] && (retire_stream[port] == stream_e'(stream))) begin
          outstanding_next[stream] = outstanding_next[stream] - OUTSTANDING_W'(1);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        outstanding_q[stream] <= '0;
      end
    end else begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        outstanding_q[stream] <= outstanding_next[stream];
      end
    end
  end

  // SUPERBLOCK CLOSE
  // A data program retires only after the answers to all its compare-and-swaps, and a map program
  // once its directory updates are accepted. The map stream therefore also waits until mm_gtd
  // has finished every update it accepted, because the superblock must not become a GC candidate
  // while a directory entry can still move into it (DR-16). A failed summary program retires at
  // its status, before mm_fail has marked the page, so the close also waits for every answer the
  // stream is owed.
  logic    [UPDATES_W-1:0] updates_pending_q;
  logic                    update_sent;
  logic                    close_valid_q;
  sb_t                     close_sb_q;
  stream_e                 close_stream_q;
  logic                    map_closing_q;

  assign update_sent = alloc_gtd_update_valid && alloc_gtd_update_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      updates_pending_q <= '0;
    end else if (update_sent != gtd_alloc_update_done_valid) begin
      updates_pending_q <= update_sent ? updates_pending_q + UPDATES_W'(1) :
          updates_pending_q - UPDATES_W'(1);
    end
  end

  always_comb begin
    close_go   = 1'b0;
    close_pick = '0;
    for (int stream = STREAMS - 1; stream >= 0; stream--) begin
      if (stream_drain[stream] && (outstanding_q[stream] == '0) && !stream_owed[stream] &&
          ((stream != int'(STREAM_MAP)) || (updates_pending_q == '0))) begin
        close_go   = 1'b1;
        close_pick = 2'(stream);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_valid_q <= 1'b0;
    end else begin
      close_valid_q <= close_go;
    end
  end

  always_ff @(posedge clk) begin
    if (close_go) begin
      close_sb_q <= stream_sb[close_pick];
      close_stream_q <= stream_e'(close_pick);
    end
  end

  assign close_valid = close_valid_q;
  assign close_stream = close_stream_q;
  assign close_sb = close_sb_q;

  // MAP CLOSE BEFORE THE NEXT TAKE
  // The map stream takes its next superblock only once mm_blk has its close. mm_gc picks a map
  // victim when the map stream opens its reserve, and counts the closed map superblocks in mm_blk
  // at that moment, so a close still waiting for its record would be missed.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_closing_q <= 1'b0;
    end else if (close_go && (close_pick == 2'(STREAM_MAP))) begin
      map_closing_q <= 1'b1;
    end else if (close_out_valid && (close_out_stream == STREAM_MAP)) begin
      map_closing_q <= 1'b0;
    end
  end

  assign map_closing = map_closing_q;

  // IDLE
  logic [STREAMS-1:0] stream_quiet;

  always_comb begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      stream_quiet[stream] = outstanding_q[stream] == '0;
    end
  end

  assign idle = &stream_quiet && !take_valid_q && !close_valid_q && !map_closing_q &&
      updates_pending_q == '0;

endmodule
