// Page splitter that rotates the active commands and sends one page a cycle to mm_xlt.
module mm_cmd_issue
  import mm_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic [MM_WB_SLOT_W-1:0] wb_last_slot,

    input logic        new_valid,
    input cmd_active_t new_command,

    output logic     cmd_xlt_req_valid,
    input  logic     cmd_xlt_req_ready,
    output xlt_req_t cmd_xlt_req,

    input logic alloc_cmd_credit,

    output logic          op_write_valid,
    output cmd_op_t       op_write_id,
    output cmd_op_meta_t  op_write_meta,
    output cmd_op_owner_t op_write_owner,

    input logic    op_free_valid,
    input cmd_op_t op_free_id,

    output logic           page_issued,
    output cmd_page_kind_e page_issued_kind
);

  localparam int unsigned OPS = MM_XLT_CREDITS_CMD;
  localparam int unsigned OPS_COUNT_W = $clog2(OPS + 1);
  localparam int unsigned ALLOC_COUNT_W = $clog2(MM_ALLOC_CREDITS + 1);

  cmd_active_t current_q;
  logic current_valid_q;
  cmd_active_t current_next;
  logic current_valid_next;
  logic current_en;
  cmd_active_t advanced;

  logic ring_out_valid;
  logic ring_out_ready;
  cmd_active_t ring_out;
  logic rotate_valid;
  cmd_active_t rotate_entry;

  logic [OPS_COUNT_W-1:0] fresh_ops_q;
  logic fresh_available;
  logic free_out_valid;
  logic free_out_ready;
  cmd_op_t free_out_data;
  logic op_available;
  cmd_op_t op_id;

  logic credit_available;
  logic credit_take;

  logic xlt_room;
  xlt_req_t request;

  logic is_write;
  logic last_page;
  logic issue;
  logic credit_stall;

  // The queues are sized so that they never fill, which leaves these outputs unused.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(MM_COMMANDS+1)-1:0] ring_count;
  logic free_in_ready;
  logic [$clog2(OPS+1)-1:0] free_count;
  logic free_almost_full;
  logic [ALLOC_COUNT_W-1:0] credit_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // ACTIVE RING
  mm_cmd_queue #(
      .WIDTH($bits(cmd_active_t)),
      .DEPTH(MM_COMMANDS)
  ) u_ring (
      .clk         (clk),
      .rst_n       (rst_n),
      .first_valid (rotate_valid),
      .first_data  (rotate_entry),
      .second_valid(new_valid),
      .second_data (new_command),
      .out_valid   (ring_out_valid),
      .out_ready   (ring_out_ready),
      .out_data    (ring_out),
      .count       (ring_count)
  );

  // PAGE-OPERATION IDS
  // Ids are handed out from a counter until every id has been used once since reset, which stands
  // in for sweeping the free list.
  assign fresh_available = fresh_ops_q != OPS_COUNT_W'(OPS);
  assign op_available = fresh_available || free_out_valid;
  assign op_id = fresh_available ? MM_CMD_OP_W'(fresh_ops_q) : free_out_data;
  assign free_out_ready = issue && !fresh_available;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_ops_q <= '0;
    end else if (issue && fresh_available) begin
      fresh_ops_q <= fresh_ops_q + OPS_COUNT_W'(1);
    end
  end

  mm_fifo #(
      .WIDTH(MM_CMD_OP_W),
      .DEPTH(OPS)
  ) u_free_ops (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (op_free_valid),
      .in_ready   (free_in_ready),
      .in_data    (op_free_id),
      .out_valid  (free_out_valid),
      .out_ready  (free_out_ready),
      .out_data   (free_out_data),
      .count      (free_count),
      .almost_full(free_almost_full)
  );

  // ALLOCATOR CREDITS
  assign credit_take = issue && is_write;

  mm_credit #(
      .CREDITS(MM_ALLOC_CREDITS)
  ) u_alloc_credit (
      .clk          (clk),
      .rst_n        (rst_n),
      .credit_take  (credit_take),
      .credit_return(alloc_cmd_credit),
      .available    (credit_available),
      .count        (credit_count)
  );

  // ISSUE DECISION
  // A write without an allocator credit gives its turn away, so reads keep flowing while the
  // allocator is stalled on a full drive.
  assign is_write = current_q.kind == CMD_PAGE_WRITE;
  assign last_page = current_q.remaining == MM_PAGE_COUNT_W'(1);
  assign issue = current_valid_q && op_available && xlt_room && (!is_write || credit_available);
  assign credit_stall = current_valid_q && is_write && !credit_available;

  always_comb begin
    advanced = current_q;
    advanced.lpn = current_q.lpn + MM_LPN_W'(1);
    advanced.page = current_q.page + MM_PAGE_COUNT_W'(1);
    advanced.remaining = current_q.remaining - MM_PAGE_COUNT_W'(1);
    if (is_write && current_q.place == wb_last_slot) begin
      advanced.place = '0;
    end else begin
      advanced.place = current_q.place + MM_WB_SLOT_W'(1);
    end
  end

  always_comb begin
    current_next = ring_out;
    current_valid_next = current_valid_q;
    ring_out_ready = 1'b0;
    rotate_valid = 1'b0;
    rotate_entry = advanced;
    if (issue) begin
      if (last_page) begin
        current_valid_next = ring_out_valid;
        ring_out_ready = ring_out_valid;
      end else if (ring_out_valid) begin
        rotate_valid   = 1'b1;
        ring_out_ready = 1'b1;
      end else begin
        current_next = advanced;
      end
    end else if (credit_stall && ring_out_valid) begin
      rotate_valid   = 1'b1;
      rotate_entry   = current_q;
      ring_out_ready = 1'b1;
    end else if (!current_valid_q) begin
      current_valid_next = ring_out_valid;
      ring_out_ready = ring_out_valid;
    end
  end

  assign current_en = issue || ring_out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_valid_q <= 1'b0;
    end else if (current_en) begin
      current_valid_q <= current_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    if (current_en) begin
      current_q <= current_next;
    end
  end

  // REQUEST TO MM_XLT
  always_comb begin
    request = '0;
    request.src = REQ_CMD;
    request.ctx = MM_CTX_W'(op_id);
    request.lpn = current_q.lpn;
    request.value = MM_ENTRY_UNMAPPED;
    case (current_q.kind)
      CMD_PAGE_WRITE: begin
        request.op = XOP_WRITE;
        request.value = '{wb: 1'b1, value: current_q.place};
      end
      CMD_PAGE_TRIM: request.op = XOP_TRIM;
      default: request.op = XOP_LOOKUP;
    endcase
  end

  mm_skid #(
      .WIDTH($bits(xlt_req_t))
  ) u_xlt_req (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue),
      .in_ready (xlt_room),
      .in_data  (request),
      .out_valid(cmd_xlt_req_valid),
      .out_ready(cmd_xlt_req_ready),
      .out_data (cmd_xlt_req)
  );

  // PAGE-OPERATION TABLE WRITE
  assign op_write_valid = issue;
  assign op_write_id = op_id;
  assign op_write_meta = '{
          place: current_q.place,
          stream: current_q.stream,
          ring_epoch: current_q.ring_epoch
      };
  assign op_write_owner = '{tag: current_q.tag, page: current_q.page, lpn: current_q.lpn};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      page_issued <= 1'b0;
      page_issued_kind <= CMD_PAGE_READ;
    end else begin
      page_issued <= issue;
      page_issued_kind <= current_q.kind;
    end
  end

endmodule
