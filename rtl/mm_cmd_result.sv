// Sorts translation results into page events, flash reads and pages for the allocator.
module mm_cmd_result
  import mm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         op_write_valid,
    input cmd_op_t      op_write_id,
    input cmd_op_meta_t op_write_meta,

    input logic     xlt_cmd_rsp_valid,
    input xlt_rsp_t xlt_cmd_rsp,

    output logic        cmd_sched_read_valid,
    input  logic        cmd_sched_read_ready,
    output flash_read_t cmd_sched_read,

    input logic             sched_cmd_read_done_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input flash_read_done_t sched_cmd_read_done,        // the token is not checked here
    /* verilator lint_on UNUSEDSIGNAL */

    output epoch_event_t [1:0] cmd_blk_epoch_dec,

    output logic       cmd_alloc_page_valid,
    output host_page_t cmd_alloc_page,

    output logic       rsp_event_valid,
    input  logic       rsp_event_ready,
    output cmd_event_t rsp_event,

    output logic       flash_event_valid,
    input  logic       flash_event_ready,
    output cmd_event_t flash_event,

    output logic           cmd_ckpt_event_valid,
    input  logic           cmd_ckpt_event_ready,
    output journal_event_t cmd_ckpt_event,
    input  logic           ckpt_cmd_event_ack
);

  localparam int unsigned OPS = MM_XLT_CREDITS_CMD;
  localparam int unsigned OPS_COUNT_W = $clog2(OPS + 1);

  logic rsp_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  xlt_rsp_t rsp_q;  // cas and fence fields unused
  /* verilator lint_on UNUSEDSIGNAL */
  cmd_op_meta_t meta;
  logic [$bits(cmd_op_meta_t)-1:0] meta_bits;

  logic rsp_push;
  cmd_event_t rsp_push_event;
  logic read_push;
  flash_read_t read_push_entry;
  logic alloc_push;

  logic flash_push;
  cmd_event_t flash_push_event;

  logic trim_push;
  journal_trim_t trim_record;
  journal_trim_t trim_head;
  logic trim_done_valid;
  cmd_op_t trim_done_op;
  cmd_event_t trim_done_event;


  // The queues are sized so that they never fill, which leaves these outputs unused.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [OPS_COUNT_W-1:0] rsp_event_count;
  logic [OPS_COUNT_W-1:0] read_count;
  logic [OPS_COUNT_W-1:0] flash_event_count;
  logic [OPS_COUNT_W-1:0] trim_record_count;
  logic [OPS_COUNT_W-1:0] trim_wait_count;
  logic trim_wait_valid;  // read by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */

  // OPERATION METADATA
  mm_ram_1r1w #(
      .DEPTH(OPS),
      .WIDTH($bits(cmd_op_meta_t))
  ) u_meta (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (xlt_cmd_rsp_valid),
      .rd_addr(MM_CMD_OP_W'(xlt_cmd_rsp.ctx)),
      .rd_data(meta_bits),
      .wr_en  (op_write_valid),
      .wr_addr(op_write_id),
      .wr_data(op_write_meta)
  );

  assign meta = cmd_op_meta_t'(meta_bits);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= xlt_cmd_rsp_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (xlt_cmd_rsp_valid) begin
      rsp_q <= xlt_cmd_rsp;
    end
  end

  // RESULT SORTING
  always_comb begin
    rsp_push = 1'b0;
    read_push = 1'b0;
    alloc_push = 1'b0;
    trim_push = 1'b0;
    rsp_push_event = '{op: MM_CMD_OP_W'(rsp_q.ctx), kind: CMD_EVENT_DONE, slot: '0};
    read_push_entry = '{
        ctx: rsp_q.ctx,
        ppa: rsp_q.entry.value,
        dest: MM_FRAME_W'(meta.place),
        epoch: rsp_q.epoch,
        whole_page: 1'b0
    };
    if (rsp_valid_q) begin
      if (rsp_q.op == XOP_LOOKUP) begin
        if (rsp_q.entry == MM_ENTRY_UNMAPPED) begin
          rsp_push = 1'b1;
          rsp_push_event.kind = CMD_EVENT_ZERO;
        end else if (rsp_q.entry.wb) begin
          rsp_push = 1'b1;
          rsp_push_event.kind = CMD_EVENT_WB;
          rsp_push_event.slot = rsp_q.entry.value;
        end else if (rsp_q.entry == MM_ENTRY_UNC) begin
          rsp_push = 1'b1;
          rsp_push_event.kind = CMD_EVENT_UNC;
        end else begin
          read_push = 1'b1;
        end
      end else if (rsp_q.op == XOP_TRIM) begin
        trim_push = 1'b1;
      end else begin
        rsp_push   = 1'b1;
        alloc_push = rsp_q.op == XOP_WRITE;
      end
    end
  end

  // Both queues hold one entry per page operation at most, so they never fill.
  mm_cmd_queue #(
      .WIDTH($bits(cmd_event_t)),
      .DEPTH(OPS)
  ) u_rsp_events (
      .clk         (clk),
      .rst_n       (rst_n),
      .first_valid (rsp_push),
      .first_data  (rsp_push_event),
      .second_valid(trim_done_valid),
      .second_data (trim_done_event),
      .out_valid   (rsp_event_valid),
      .out_ready   (rsp_event_ready),
      .out_data    (rsp_event),
      .count       (rsp_event_count)
  );

  mm_cmd_queue #(
      .WIDTH($bits(flash_read_t)),
      .DEPTH(OPS)
  ) u_reads (
      .clk         (clk),
      .rst_n       (rst_n),
      .first_valid (read_push),
      .first_data  (read_push_entry),
      .second_valid(1'b0),
      .second_data (read_push_entry),
      .out_valid   (cmd_sched_read_valid),
      .out_ready   (cmd_sched_read_ready),
      .out_data    (cmd_sched_read),
      .count       (read_count)
  );

  // TRIM RECORDS
  // A trim page finishes only when the journal has acknowledged its record. Acknowledges come in
  // the order the records were offered, so the waiting operations form a second queue.
  assign trim_record = '{lpn: rsp_q.lpn, version: rsp_q.version};

  mm_cmd_queue #(
      .WIDTH($bits(journal_trim_t)),
      .DEPTH(OPS)
  ) u_trim_records (
      .clk         (clk),
      .rst_n       (rst_n),
      .first_valid (trim_push),
      .first_data  (trim_record),
      .second_valid(1'b0),
      .second_data (trim_record),
      .out_valid   (cmd_ckpt_event_valid),
      .out_ready   (cmd_ckpt_event_ready),
      .out_data    (trim_head),
      .count       (trim_record_count)
  );

  assign cmd_ckpt_event = '{kind: JR_TRIM, payload: MM_JOURNAL_PAYLOAD_W'(trim_head)};

  mm_cmd_queue #(
      .WIDTH(MM_CMD_OP_W),
      .DEPTH(OPS)
  ) u_trim_waits (
      .clk         (clk),
      .rst_n       (rst_n),
      .first_valid (trim_push),
      .first_data  (MM_CMD_OP_W'(rsp_q.ctx)),
      .second_valid(1'b0),
      .second_data (MM_CMD_OP_W'(rsp_q.ctx)),
      .out_valid   (trim_wait_valid),
      .out_ready   (ckpt_cmd_event_ack),
      .out_data    (trim_done_op),
      .count       (trim_wait_count)
  );

  assign trim_done_valid = ckpt_cmd_event_ack;
  assign trim_done_event = '{op: trim_done_op, kind: CMD_EVENT_DONE, slot: '0};

  // PAGE TO THE ALLOCATOR
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_alloc_page_valid <= 1'b0;
    end else begin
      cmd_alloc_page_valid <= alloc_push;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_push) begin
      cmd_alloc_page <= '{
          lpn: rsp_q.lpn,
          version: rsp_q.version,
          slot: meta.place,
          stream: meta.stream,
          ring_epoch: meta.ring_epoch
      };
    end
  end

  // LOCATION EPOCHS
  // A lookup result leaves its epoch at once when it needs no flash read (lane 0), and otherwise
  // when the read completes (lane 1), with the epoch kept per page operation.
  logic   read_done_q;
  epoch_t read_epoch;

  mm_ram_1r1w #(
      .DEPTH(OPS),
      .WIDTH(MM_EPOCH_W)
  ) u_epoch (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (sched_cmd_read_done_valid),
      .rd_addr(MM_CMD_OP_W'(sched_cmd_read_done.ctx)),
      .rd_data(read_epoch),
      .wr_en  (read_push),
      .wr_addr(MM_CMD_OP_W'(rsp_q.ctx)),
      .wr_data(rsp_q.epoch)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_done_q <= 1'b0;
      cmd_blk_epoch_dec <= '0;
    end else begin
      read_done_q <= sched_cmd_read_done_valid;
      cmd_blk_epoch_dec[0].valid <= rsp_valid_q && rsp_q.op == XOP_LOOKUP && !read_push;
      cmd_blk_epoch_dec[0].epoch <= rsp_q.epoch;
      cmd_blk_epoch_dec[1].valid <= read_done_q;
      cmd_blk_epoch_dec[1].epoch <= read_epoch;
    end
  end

  // FLASH READ COMPLETIONS
  assign flash_push = sched_cmd_read_done_valid;
  assign flash_push_event = '{
          op: MM_CMD_OP_W'(sched_cmd_read_done.ctx),
          kind: mm_read_failed(sched_cmd_read_done.status) ? CMD_EVENT_UNC : CMD_EVENT_DONE,
          slot: '0
      };

  mm_cmd_queue #(
      .WIDTH($bits(cmd_event_t)),
      .DEPTH(OPS)
  ) u_flash_events (
      .clk         (clk),
      .rst_n       (rst_n),
      .first_valid (flash_push),
      .first_data  (flash_push_event),
      .second_valid(1'b0),
      .second_data (flash_push_event),
      .out_valid   (flash_event_valid),
      .out_ready   (flash_event_ready),
      .out_data    (flash_event),
      .count       (flash_event_count)
  );

endmodule
