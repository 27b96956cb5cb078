// Journal records of superblock opens and closes, holding each grant and close until acknowledged.
module mm_alloc_journal
  import mm_pkg::*;
#(
    localparam int unsigned STREAMS = 4
) (
    input logic clk,
    input logic rst_n,

    input logic      grant_in_valid,
    input sb_grant_t grant_in,
    input logic      close_in_valid,
    input stream_e   close_in_stream,
    input sb_t       close_in_sb,

    output logic      grant_out_valid,
    output sb_grant_t grant_out,
    output logic      close_out_valid,
    output stream_e   close_out_stream,
    output sb_t       close_out_sb,

    output logic           alloc_ckpt_event_valid,
    input  logic           alloc_ckpt_event_ready,
    output journal_event_t alloc_ckpt_event,
    input  logic           ckpt_alloc_event_ack,
    input  logic           ckpt_alloc_open_hold,    // offer no open of a stream other than map

    output logic idle  // no record waits to be offered or acknowledged
);

  // Each stream has at most one grant and one close waiting, because it takes its next superblock
  // only after the close and writes into a superblock only after the grant.
  localparam int unsigned WAITS = 2 * STREAMS;

  typedef struct packed {
    logic close;
    stream_e stream;
    sb_t sb;
  } record_t;

  // Sized for every record that can wait, so the ready outputs and counts go unused.
  /* verilator lint_off UNUSEDSIGNAL */
  logic open_in_ready;
  logic map_in_ready;
  logic close_in_ready;
  logic wait_in_ready;
  logic [$clog2(STREAMS+1)-1:0] open_count;
  logic [1:0] map_count;
  logic map_almost_full;
  logic [$clog2(STREAMS+1)-1:0] close_count;
  logic [$clog2(WAITS+1)-1:0] wait_count;
  logic open_almost_full;
  logic close_almost_full;
  logic wait_almost_full;
  /* verilator lint_on UNUSEDSIGNAL */

  logic open_valid;
  record_t open_head;
  logic map_valid;
  record_t map_head;
  logic open_offer;
  logic present_map;
  logic presented_map_q;
  logic grant_map;
  logic close_valid;
  record_t close_head;
  logic present_close;
  logic presenting_q;
  logic presented_close_q;
  logic accept;
  record_t accepted;
  journal_sb_t accepted_sb;
  logic wait_valid;
  record_t wait_head;

  // OPENS AND CLOSES
  // Map-stream opens have their own queue, so that an open of another stream held back while a
  // checkpoint runs never stands in front of the map stream, which the checkpoint's write-back needs.
  assign grant_map = grant_in.stream == STREAM_MAP;

  mm_fifo #(
      .WIDTH($bits(record_t)),
      .DEPTH(STREAMS)
  ) u_opens (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (grant_in_valid && !grant_map),
      .in_ready   (open_in_ready),
      .in_data    ({1'b0, grant_in.stream, grant_in.sb}),
      .out_valid  (open_valid),
      .out_ready  (accept && !present_close && !present_map),
      .out_data   (open_head),
      .count      (open_count),
      .almost_full(open_almost_full)
  );

  mm_fifo #(
      .WIDTH($bits(record_t)),
      .DEPTH(2)
  ) u_map_opens (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (grant_in_valid && grant_map),
      .in_ready   (map_in_ready),
      .in_data    ({1'b0, grant_in.stream, grant_in.sb}),
      .out_valid  (map_valid),
      .out_ready  (accept && !present_close && present_map),
      .out_data   (map_head),
      .count      (map_count),
      .almost_full(map_almost_full)
  );

  mm_fifo #(
      .WIDTH($bits(record_t)),
      .DEPTH(STREAMS)
  ) u_closes (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (close_in_valid),
      .in_ready   (close_in_ready),
      .in_data    ({1'b1, close_in_stream, close_in_sb}),
      .out_valid  (close_valid),
      .out_ready  (accept && present_close),
      .out_data   (close_head),
      .count      (close_count),
      .almost_full(close_almost_full)
  );

  // RECORD CHOICE
  // Closes go first, because an open can be held back until closes have shrunk the open set, and
  // map opens go before other opens. A record already offered stays offered until it is taken, so
  // the hold only keeps an open of another stream from being offered.
  assign open_offer = open_valid && !ckpt_alloc_open_hold;
  assign present_close = presenting_q ? presented_close_q : close_valid;
  assign present_map = presenting_q ? presented_map_q : map_valid;
  assign alloc_ckpt_event_valid = presenting_q || close_valid || map_valid || open_offer;
  assign accepted = present_close ? close_head : (present_map ? map_head : open_head);
  assign accept = alloc_ckpt_event_valid && alloc_ckpt_event_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      presenting_q <= 1'b0;
      presented_close_q <= 1'b0;
      presented_map_q <= 1'b0;
    end else begin
      presenting_q <= alloc_ckpt_event_valid && !alloc_ckpt_event_ready;
      presented_close_q <= present_close;
      presented_map_q <= present_map;
    end
  end

  assign accepted_sb = '{
          erase: '0,
          ckpt: 1'b0,
          fail: 1'b0,
          stream: accepted.stream,
          sb: accepted.sb
      };
  assign alloc_ckpt_event = '{
          kind: accepted.close ? JR_SB_CLOSE : JR_SB_OPEN,
          payload: MM_JOURNAL_PAYLOAD_W'(accepted_sb)
      };

  // ACKNOWLEDGES
  mm_fifo #(
      .WIDTH($bits(record_t)),
      .DEPTH(WAITS)
  ) u_waits (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (accept),
      .in_ready   (wait_in_ready),
      .in_data    (accepted),
      .out_valid  (wait_valid),
      .out_ready  (ckpt_alloc_event_ack),
      .out_data   (wait_head),
      .count      (wait_count),
      .almost_full(wait_almost_full)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_out_valid <= 1'b0;
      close_out_valid <= 1'b0;
    end else begin
      grant_out_valid <= ckpt_alloc_event_ack && !wait_head.close;
      close_out_valid <= ckpt_alloc_event_ack && wait_head.close;
    end
  end

  assign idle = !open_valid && !map_valid && !close_valid && !presenting_q && !wait_valid &&
      !grant_out_valid && !close_out_valid;

  always_ff @(posedge clk) begin
    if (ckpt_alloc_event_ack) begin
      grant_out <= '{stream: wait_head.stream, sb: wait_head.sb};
      close_out_stream <= wait_head.stream;
      close_out_sb <= wait_head.sb;
    end
  end

endmodule
