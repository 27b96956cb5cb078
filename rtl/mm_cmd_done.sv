// Counts finished pages per command, orders flushes and queues the completion descriptors.
module mm_cmd_done
  import mm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                           accept_valid,
    input  cmd_tag_t                       accept_tag,
    input  logic     [MM_PAGE_COUNT_W-1:0] accept_count,
    input  logic                           accept_update,
    output logic                           accept_update_ready,

    input  logic     flush_valid,
    input  cmd_tag_t flush_tag,
    output logic     flush_ready,

    input logic          op_write_valid,
    input cmd_op_t       op_write_id,
    input cmd_op_owner_t op_write_owner,

    input  logic       rsp_event_valid,
    output logic       rsp_event_ready,
    input  cmd_event_t rsp_event,
    input  logic       flash_event_valid,
    output logic       flash_event_ready,
    input  cmd_event_t flash_event,

    output logic    op_free_valid,
    output cmd_op_t op_free_id,

    output logic      cpl_valid,
    input  logic      cpl_ready,
    output cpl_desc_t cpl,

    output logic read_unc_valid,
    output lpn_t read_unc_lpn,

    output logic cmd_ckpt_flush_valid,
    input  logic cmd_ckpt_flush_ready,
    input  logic ckpt_cmd_flush_done
);

  localparam int unsigned SEQS = MM_COMMANDS;
  localparam int unsigned SEQ_W = $clog2(SEQS) + 1;  // one wrap bit
  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned CHECKPOINTS = 4;
  localparam int unsigned CHECKPOINT_W = $clog2(CHECKPOINTS + 1);

  typedef logic [SEQ_W-1:0] seq_t;

  typedef struct packed {
    logic [MM_PAGE_COUNT_W-1:0] count;
    logic update;
    seq_t seq;
  } context_t;

  typedef struct packed {
    logic [MM_PAGE_COUNT_W-1:0] done;
    logic unc;
  } progress_t;

  typedef struct packed {
    cmd_tag_t tag;
    seq_t     seq;  // updates accepted before the flush
  } flush_entry_t;

  // Room is reserved before anything is pushed, which leaves these outputs unused.
  /* verilator lint_off UNUSEDSIGNAL */
  logic out_in_ready;
  logic out_almost_full;
  logic [CHECKPOINT_W-1:0] checkpoint_count;
  logic checkpoint_almost_full;
  /* verilator lint_on UNUSEDSIGNAL */

  // UPDATE ORDER
  seq_t seq_tail_q;
  seq_t seq_head_q;
  logic [SEQS-1:0] seq_done_q;
  logic seq_accept;
  logic seq_finish;
  logic seq_retire;
  seq_t head_behind;
  logic flush_push;
  logic flush_out_valid;
  logic flush_pop;
  flush_entry_t flush_head;
  logic flush_due;
  logic flush_finish;
  logic checkpoint_in_ready;
  logic checkpoint_valid;
  cmd_tag_t checkpoint_tag;
  logic [CHECKPOINT_W-1:0] checkpoint_done_q;

  // PIPELINE
  logic pick_flash_q;
  logic pick_rsp;
  logic pick_flash;
  logic pick;
  cmd_event_t pick_event;

  logic d1_valid_q;
  cmd_event_t d1_event_q;
  cmd_op_owner_t d1_owner;
  logic [$bits(cmd_op_owner_t)-1:0] d1_owner_bits;

  logic d2_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  cmd_event_t d2_event_q;  // operation id already freed
  /* verilator lint_on UNUSEDSIGNAL */
  cmd_op_owner_t d2_owner_q;
  context_t d2_context;
  logic [$bits(context_t)-1:0] d2_context_bits;
  progress_t d2_progress_ram;
  logic [$bits(progress_t)-1:0] d2_progress_bits;
  progress_t d2_progress_old;
  progress_t d2_progress_new;
  logic d2_last;

  logic written_valid_q;
  cmd_tag_t written_tag_q;
  progress_t written_progress_q;

  logic [MM_COMMANDS-1:0] fresh_q;

  // OUTPUT QUEUE
  logic out_push;
  cpl_desc_t out_entry;
  logic [OUT_COUNT_W-1:0] out_count;
  logic [OUT_COUNT_W+1:0] out_reserved;

  // EVENT PICK
  // Room for every event already in the pipeline is reserved before a new one is picked, so the
  // pipeline never stalls and the RAM outputs need no holding register.
  assign out_reserved = (OUT_COUNT_W + 2)'(out_count) + (OUT_COUNT_W + 2)'(d1_valid_q) +
      (OUT_COUNT_W + 2)'(d2_valid_q);
  assign pick = (out_reserved < (OUT_COUNT_W + 2)'(OUT_DEPTH)) && checkpoint_done_q == '0 &&
      (rsp_event_valid || flash_event_valid);
  assign pick_flash = pick && flash_event_valid && (pick_flash_q || !rsp_event_valid);
  assign pick_rsp = pick && !pick_flash;
  assign pick_event = pick_flash ? flash_event : rsp_event;
  assign rsp_event_ready = pick_rsp;
  assign flash_event_ready = pick_flash;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_flash_q <= 1'b0;
    end else if (pick) begin
      pick_flash_q <= !pick_flash;
    end
  end

  // STAGE 1: OWNER OF THE OPERATION
  mm_ram_1r1w #(
      .DEPTH(MM_XLT_CREDITS_CMD),
      .WIDTH($bits(cmd_op_owner_t))
  ) u_owner (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (pick),
      .rd_addr(pick_event.op),
      .rd_data(d1_owner_bits),
      .wr_en  (op_write_valid),
      .wr_addr(op_write_id),
      .wr_data(op_write_owner)
  );

  assign d1_owner = cmd_op_owner_t'(d1_owner_bits);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d1_valid_q <= 1'b0;
    end else begin
      d1_valid_q <= pick;
    end
  end

  always_ff @(posedge clk) begin
    if (pick) begin
      d1_event_q <= pick_event;
    end
  end

  assign op_free_valid = d1_valid_q;
  assign op_free_id = d1_event_q.op;

  // STAGE 2: COMMAND PROGRESS
  mm_ram_1r1w #(
      .DEPTH(MM_COMMANDS),
      .WIDTH($bits(context_t))
  ) u_context (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (d1_valid_q),
      .rd_addr(d1_owner.tag),
      .rd_data(d2_context_bits),
      .wr_en  (accept_valid),
      .wr_addr(accept_tag),
      .wr_data({accept_count, accept_update, seq_tail_q})
  );

  mm_ram_1r1w #(
      .DEPTH(MM_COMMANDS),
      .WIDTH($bits(progress_t))
  ) u_progress (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (d1_valid_q),
      .rd_addr(d1_owner.tag),
      .rd_data(d2_progress_bits),
      .wr_en  (d2_valid_q),
      .wr_addr(d2_owner_q.tag),
      .wr_data(d2_progress_new)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d2_valid_q <= 1'b0;
    end else begin
      d2_valid_q <= d1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (d1_valid_q) begin
      d2_event_q <= d1_event_q;
      d2_owner_q <= d1_owner;
    end
  end

  assign d2_context = context_t'(d2_context_bits);
  assign d2_progress_ram = progress_t'(d2_progress_bits);

  // A new command starts from zero without a RAM write, and the progress written in the previous
  // cycle is forwarded because the RAM read of that cycle returned the old word.
  always_comb begin
    if (fresh_q[d2_owner_q.tag]) begin
      d2_progress_old = '0;
    end else if (written_valid_q && written_tag_q == d2_owner_q.tag) begin
      d2_progress_old = written_progress_q;
    end else begin
      d2_progress_old = d2_progress_ram;
    end
    d2_progress_new.done = d2_progress_old.done + MM_PAGE_COUNT_W'(1);
    d2_progress_new.unc  = d2_progress_old.unc || (d2_event_q.kind == CMD_EVENT_UNC);
  end

  assign d2_last = d2_progress_new.done == d2_context.count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_valid_q <= 1'b0;
    end else begin
      written_valid_q <= d2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (d2_valid_q) begin
      written_tag_q <= d2_owner_q.tag;
      written_progress_q <= d2_progress_new;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= '0;
    end else begin
      for (int tag = 0; tag < MM_COMMANDS; tag++) begin
        if (accept_valid && accept_tag == MM_CMD_TAG_W'(tag)) begin
          fresh_q[tag] <= 1'b1;
        end else if (d2_valid_q && d2_owner_q.tag == MM_CMD_TAG_W'(tag)) begin
          fresh_q[tag] <= 1'b0;
        end
      end
    end
  end

  // UPDATE ORDER
  // Every write and trim takes the next sequence number when it is accepted, and the head moves
  // past each number once its command is done. A flush notes the tail when it is accepted and is
  // due once the head has reached that number. The head stops one short of a lap past the oldest
  // waiting flush, so that the wrap bit still tells reached from not reached.
  assign seq_accept = accept_valid && accept_update;
  assign seq_finish = d2_valid_q && d2_last && d2_context.update;
  assign accept_update_ready = seq_tail_q - seq_head_q != SEQ_W'(SEQS);
  assign head_behind = seq_head_q - flush_head.seq;
  assign seq_retire = seq_head_q != seq_tail_q && seq_done_q[seq_head_q[SEQ_W-2:0]] &&
      !(flush_out_valid && head_behind == SEQ_W'(SEQS - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_tail_q <= '0;
      seq_head_q <= '0;
      seq_done_q <= '0;
    end else begin
      if (seq_accept) begin
        seq_tail_q <= seq_tail_q + SEQ_W'(1);
      end
      if (seq_retire) begin
        seq_head_q <= seq_head_q + SEQ_W'(1);
        seq_done_q[seq_head_q[SEQ_W-2:0]] <= 1'b0;
      end
      if (seq_finish) begin
        seq_done_q[d2_context.seq[SEQ_W-2:0]] <= 1'b1;
      end
    end
  end

  // FLUSH QUEUE
  // Every command in flight can be a flush, so the queue holds one entry per tag.
  assign flush_push = flush_valid && flush_ready;

  mm_mshr_queue #(
      .WIDTH($bits(flush_entry_t)),
      .DEPTH(MM_COMMANDS),
      .MACRO(1'b1)
  ) u_flushes (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (flush_push),
      .in_ready (flush_ready),
      .in_data  ({flush_tag, seq_tail_q}),
      .out_valid(flush_out_valid),
      .out_ready(flush_pop),
      .out_data (flush_head)
  );

  // JOURNAL WAIT OF A FLUSH
  // A due flush asks mm_ckpt for the journal and waits for its done pulse. The pulses come in
  // request order, one for each request.
  assign flush_due = flush_out_valid && !head_behind[SEQ_W-1];
  assign cmd_ckpt_flush_valid = flush_due && checkpoint_in_ready;
  assign flush_pop = cmd_ckpt_flush_valid && cmd_ckpt_flush_ready;

  mm_fifo #(
      .WIDTH($bits(cmd_tag_t)),
      .DEPTH(CHECKPOINTS)
  ) u_checkpoints (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (flush_pop),
      .in_ready   (checkpoint_in_ready),
      .in_data    (flush_head.tag),
      .out_valid  (checkpoint_valid),
      .out_ready  (flush_finish),
      .out_data   (checkpoint_tag),
      .count      (checkpoint_count),
      .almost_full(checkpoint_almost_full)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checkpoint_done_q <= '0;
    end else if (ckpt_cmd_flush_done != flush_finish) begin
      checkpoint_done_q <= flush_finish ? checkpoint_done_q - CHECKPOINT_W'(1) :
          checkpoint_done_q + CHECKPOINT_W'(1);
    end
  end

  // A finished journal wait stops new events until the pipeline has drained, because the
  // completion of the flush takes the input of the output queue and a steady event stream must not
  // starve it.
  assign flush_finish = checkpoint_done_q != '0 && checkpoint_valid && !d1_valid_q && !d2_valid_q &&
      (out_count < OUT_COUNT_W'(OUT_DEPTH));

  // COMPLETIONS
  always_comb begin
    out_push = 1'b0;
    out_entry = '0;
    out_entry.tag = d2_owner_q.tag;
    if (d2_valid_q) begin
      if (d2_last) begin
        out_push = 1'b1;
        out_entry.kind = CPL_CMD_DONE;
        out_entry.status = d2_progress_new.unc ? ST_UNCORRECTABLE : ST_OK;
        if (d2_event_q.kind == CMD_EVENT_ZERO) begin
          out_entry.action = ACT_ZERO;
          out_entry.page   = d2_owner_q.page;
        end else if (d2_event_q.kind == CMD_EVENT_WB) begin
          out_entry.action = ACT_WB;
          out_entry.page = d2_owner_q.page;
          out_entry.wb_slot = d2_event_q.slot;
        end
      end else if (d2_event_q.kind == CMD_EVENT_ZERO) begin
        out_push = 1'b1;
        out_entry.kind = CPL_READ_ZERO;
        out_entry.page = d2_owner_q.page;
      end else if (d2_event_q.kind == CMD_EVENT_WB) begin
        out_push = 1'b1;
        out_entry.kind = CPL_READ_WB;
        out_entry.page = d2_owner_q.page;
        out_entry.wb_slot = d2_event_q.slot;
      end
    end else if (flush_finish) begin
      out_push = 1'b1;
      out_entry.kind = CPL_CMD_DONE;
      out_entry.tag = checkpoint_tag;
      out_entry.status = ST_OK;
    end
  end

  mm_fifo #(
      .WIDTH($bits(cpl_desc_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (out_push),
      .in_ready   (out_in_ready),
      .in_data    (out_entry),
      .out_valid  (cpl_valid),
      .out_ready  (cpl_ready),
      .out_data   (cpl),
      .count      (out_count),
      .almost_full(out_almost_full)
  );

  // UNCORRECTABLE READ REPORT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_unc_valid <= 1'b0;
    end else begin
      read_unc_valid <= d2_valid_q && d2_event_q.kind == CMD_EVENT_UNC;
    end
  end

  always_ff @(posedge clk) begin
    if (d2_valid_q && d2_event_q.kind == CMD_EVENT_UNC) begin
      read_unc_lpn <= d2_owner_q.lpn;
    end
  end

endmodule
