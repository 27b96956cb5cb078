// Outstanding-read ring of the translation pipeline, with its DRAM read channels.
module mm_xlt_ring
  import mm_pkg::*;
#(
    parameter int unsigned RING = 128,
    localparam int unsigned RING_W = $clog2(RING),
    localparam int unsigned AR_DEPTH = 16,
    localparam int unsigned AR_COUNT_W = $clog2(AR_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // ALLOCATION FROM THE LAST STAGE
    input logic                                 alloc_valid,
    input xlt_ring_entry_t                      alloc_entry,
    input logic            [MM_DRAM_ADDR_W-1:0] alloc_addr,

    output fence_t                  ring_head,
    output fence_t                  ring_tail,
    output logic   [      RING_W:0] ring_count,
    output logic   [      RING_W:0] read_count,
    output logic   [AR_COUNT_W-1:0] ar_count,

    // DRAM READ CHANNELS
    output logic    xlt_dram_ar_valid,
    input  logic    xlt_dram_ar_ready,
    output dram_a_t xlt_dram_ar,
    input  logic    dram_xlt_r_valid,
    input  dram_r_t dram_xlt_r,

    // RETURNS
    output logic                           ring_rsp_valid,
    output xlt_rsp_t                       ring_rsp,
    output logic                           ring_update_valid,
    output logic     [MM_XLT_UPDATE_W-1:0] ring_update_slot,
    output entry_t                         ring_update_entry
);

  localparam int unsigned ENTRY_W = $bits(xlt_ring_entry_t);

  fence_t                               head_q;
  fence_t                               tail_q;
  logic            [          RING-1:0] done_q;
  logic            [          RING_W:0] read_count_q;
  logic                                 head_en;
  logic                                 ar_push_ready;  // room is kept by admission
  logic                                 unused_ar_full;
  logic                                 unused_fields;
  logic                                 return_valid_q;
  logic            [        RING_W-1:0] return_id_q;
  logic            [MM_DRAM_DATA_W-1:0] return_data_q;
  logic            [       ENTRY_W-1:0] return_entry_bits;
  xlt_ring_entry_t                      return_entry;
  entry_t                               return_word;

  // SEQUENCE POINTERS
  assign head_en = (head_q != tail_q) && done_q[head_q[RING_W-1:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q <= '0;
    end else if (alloc_valid) begin
      tail_q <= tail_q + fence_t'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
    end else if (head_en) begin
      head_q <= head_q + fence_t'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= '0;
    end else begin
      if (alloc_valid) begin
        done_q[tail_q[RING_W-1:0]] <= 1'b0;
      end
      if (return_valid_q) begin
        done_q[return_id_q] <= 1'b1;
      end
    end
  end

  assign ring_head  = head_q;
  assign ring_tail  = tail_q;
  assign ring_count = (RING_W + 1)'(fence_t'(tail_q - head_q));

  // READS AT DRAM
  // Every entry read is a single beat, so a data beat ends its read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_count_q <= '0;
    end else if (alloc_valid != dram_xlt_r_valid) begin
      read_count_q <= alloc_valid ? read_count_q + (RING_W + 1)'(1) :
          read_count_q - (RING_W + 1)'(1);
    end
  end

  assign read_count = read_count_q;

  // READ ADDRESS QUEUE
  mm_fifo #(
      .WIDTH($bits(dram_a_t)),
      .DEPTH(AR_DEPTH)
  ) u_ar_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (alloc_valid),
      .in_ready   (ar_push_ready),
      .in_data    ({MM_DRAM_LID_W'(tail_q[RING_W-1:0]), alloc_addr, 8'd0}),
      .out_valid  (xlt_dram_ar_valid),
      .out_ready  (xlt_dram_ar_ready),
      .out_data   (xlt_dram_ar),
      .count      (ar_count),
      .almost_full(unused_ar_full)
  );

  // ENTRY PAYLOAD
  mm_ram_1r1w #(
      .DEPTH(RING),
      .WIDTH(ENTRY_W)
  ) u_entry_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (dram_xlt_r_valid),
      .rd_addr(dram_xlt_r.id[RING_W-1:0]),
      .rd_data(return_entry_bits),
      .wr_en  (alloc_valid),
      .wr_addr(tail_q[RING_W-1:0]),
      .wr_data(alloc_entry)
  );

  // READ RETURN
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_valid_q <= 1'b0;
    end else begin
      return_valid_q <= dram_xlt_r_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (dram_xlt_r_valid) begin
      return_id_q   <= dram_xlt_r.id[RING_W-1:0];
      return_data_q <= dram_xlt_r.data;
    end
  end

  assign return_entry = return_entry_bits;
  assign return_word  = return_data_q[return_entry.lpn[2:0]*MM_ENTRY_W+:MM_ENTRY_W];

  always_comb begin
    ring_rsp       = '0;
    ring_rsp.op    = XOP_LOOKUP;
    ring_rsp.src   = return_entry.src;
    ring_rsp.ctx   = return_entry.ctx;
    ring_rsp.lpn   = return_entry.lpn;
    ring_rsp.entry = return_word;
    ring_rsp.epoch = return_entry.epoch;
    ring_rsp.fence = tail_q;
  end

  assign unused_fields = ^{ar_push_ready, dram_xlt_r.resp, dram_xlt_r.last};

  assign ring_rsp_valid    = return_valid_q && !return_entry.update;
  assign ring_update_valid = return_valid_q && return_entry.update;
  assign ring_update_slot  = return_entry.slot;
  assign ring_update_entry = return_word;

endmodule
