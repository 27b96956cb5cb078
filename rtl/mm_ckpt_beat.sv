// Packs journal records into DRAM beats and writes them through DRAM client 6.
module mm_ckpt_beat
  import mm_pkg::*;
#(
    parameter int unsigned INFLIGHT = 16,  // beats written and not yet answered
    localparam int unsigned BEATS = 4,
    localparam int unsigned BEAT_COUNT_W = $clog2(BEATS + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic [MM_DRAM_ADDR_W-1:0] journal_base,

    // Accepted record, sequence number already assigned
    input logic record_valid,
    input journal_record_t record,
    input journal_seq_t record_slot,

    // Zero beat of a clear, with the record halves it writes
    input logic clear_valid,
    input journal_seq_t clear_beat,
    input logic [1:0] clear_halves,

    output logic [BEAT_COUNT_W-1:0] beat_count,
    output logic hold_valid,
    output logic idle,

    // Records whose beat write was answered
    output logic done_valid,
    output logic [1:0] done_records,

    output logic    ckpt_dram_aw_valid,
    input  logic    ckpt_dram_aw_ready,
    output dram_a_t ckpt_dram_aw,
    output logic    ckpt_dram_w_valid,
    input  logic    ckpt_dram_w_ready,
    output dram_w_t ckpt_dram_w,
    input  logic    dram_ckpt_b_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  dram_b_t dram_ckpt_b
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned HALF_W = MM_DRAM_DATA_W / 2;
  localparam int unsigned HALF_STRB_W = MM_DRAM_STRB_W / 2;
  localparam int unsigned INFLIGHT_COUNT_W = $clog2(INFLIGHT + 1);

  typedef struct packed {
    logic [MM_DRAM_ADDR_W-1:0] addr;
    logic [MM_DRAM_DATA_W-1:0] data;
    logic [MM_DRAM_STRB_W-1:0] strb;
    logic [1:0] records;
  } beat_t;

  journal_record_t checked;
  logic [MM_DRAM_ADDR_W-1:0] record_addr;
  logic [MM_DRAM_ADDR_W-1:0] clear_addr;

  logic hold_valid_q;
  journal_record_t hold_record_q;
  logic [MM_DRAM_ADDR_W-1:0] hold_addr_q;

  logic push;
  beat_t push_beat;
  logic head_valid;
  beat_t head_beat;
  logic pop;
  logic aw_sent_q;
  logic w_sent_q;
  logic aw_fire;
  logic w_fire;

  logic inflight_in_ready;
  logic inflight_out_valid;
  logic [1:0] inflight_records;
  logic [INFLIGHT_COUNT_W-1:0] inflight_count;
  /* verilator lint_off UNUSEDSIGNAL */
  logic beats_in_ready;
  logic beats_almost_full;
  logic inflight_almost_full;
  /* verilator lint_on UNUSEDSIGNAL */

  // CHECK AND ADDRESS
  always_comb begin
    checked = record;
    // The check field of the input is zero and is replaced here
    checked.check = mm_journal_check(record[MM_JOURNAL_RECORD_W-1:MM_JOURNAL_CHECK_W]);
  end

  assign record_addr = journal_base + {
    {(MM_DRAM_ADDR_W - MM_JOURNAL_SEQ_W - 4) {1'b0}}, record_slot[MM_JOURNAL_SEQ_W-1:1], 5'd0
  };
  assign clear_addr = journal_base + {
    {(MM_DRAM_ADDR_W - MM_JOURNAL_SEQ_W - 5) {1'b0}}, clear_beat, 5'd0
  };

  // PAIRING
  // An even slot waits one cycle in the hold register for the odd slot of its beat. A lone record
  // is written with the strobes of its own half, so the other half of the beat keeps its contents.
  always_comb begin
    push = 1'b0;
    push_beat = '0;
    if (clear_valid) begin
      push = 1'b1;
      push_beat.addr = clear_addr;
      push_beat.strb = {{HALF_STRB_W{clear_halves[1]}}, {HALF_STRB_W{clear_halves[0]}}};
    end else if (hold_valid_q && record_valid) begin
      push = 1'b1;
      push_beat.addr = hold_addr_q;
      push_beat.data = {checked, hold_record_q};
      push_beat.strb = '1;
      push_beat.records = 2'd2;
    end else if (hold_valid_q) begin
      push = 1'b1;
      push_beat.addr = hold_addr_q;
      push_beat.data = {{HALF_W{1'b0}}, hold_record_q};
      push_beat.strb = {{HALF_STRB_W{1'b0}}, {HALF_STRB_W{1'b1}}};
      push_beat.records = 2'd1;
    end else if (record_valid && record_slot[0]) begin
      push = 1'b1;
      push_beat.addr = record_addr;
      push_beat.data = {checked, {HALF_W{1'b0}}};
      push_beat.strb = {{HALF_STRB_W{1'b1}}, {HALF_STRB_W{1'b0}}};
      push_beat.records = 2'd1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
    end else begin
      hold_valid_q <= record_valid && !record_slot[0];
    end
  end

  always_ff @(posedge clk) begin
    if (record_valid && !record_slot[0]) begin
      hold_record_q <= checked;
      hold_addr_q   <= record_addr;
    end
  end

  assign hold_valid = hold_valid_q;

  // BEAT QUEUE
  // The caller keeps room for every record in flight toward the queue, so a push never waits.
  mm_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(BEATS)
  ) u_beats (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (push),
      .in_ready   (beats_in_ready),
      .in_data    (push_beat),
      .out_valid  (head_valid),
      .out_ready  (pop),
      .out_data   (head_beat),
      .count      (beat_count),
      .almost_full(beats_almost_full)
  );

  // ADDRESS AND DATA
  assign ckpt_dram_aw_valid = head_valid && !aw_sent_q && inflight_in_ready;
  assign ckpt_dram_aw = '{id: '0, addr: head_beat.addr, len: 8'd0};
  assign ckpt_dram_w_valid = head_valid && !w_sent_q;
  assign ckpt_dram_w = '{data: head_beat.data, strb: head_beat.strb, last: 1'b1};

  assign aw_fire = ckpt_dram_aw_valid && ckpt_dram_aw_ready;
  assign w_fire = ckpt_dram_w_valid && ckpt_dram_w_ready;
  assign pop = head_valid && (aw_sent_q || aw_fire) && (w_sent_q || w_fire);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_sent_q <= 1'b0;
      w_sent_q  <= 1'b0;
    end else begin
      aw_sent_q <= !pop && (aw_sent_q || aw_fire);
      w_sent_q  <= !pop && (w_sent_q || w_fire);
    end
  end

  // WRITE RESPONSES
  // Every beat uses the same AXI id, so its responses return in the order of the addresses.
  mm_fifo #(
      .WIDTH(2),
      .DEPTH(INFLIGHT)
  ) u_inflight (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (aw_fire),
      .in_ready   (inflight_in_ready),
      .in_data    (head_beat.records),
      .out_valid  (inflight_out_valid),
      .out_ready  (dram_ckpt_b_valid),
      .out_data   (inflight_records),
      .count      (inflight_count),
      .almost_full(inflight_almost_full)
  );

  assign done_valid = dram_ckpt_b_valid && inflight_out_valid;
  assign done_records = inflight_records;

  assign idle = !head_valid && !hold_valid_q && inflight_count == '0;

endmodule
