// Host command front end: checks, page splitting, completion tracking and the completion port.
module mm_cmd
  import mm_pkg::*;
#(
    parameter int unsigned LOGICAL_PAGES = MM_LOGICAL_PAGES
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg,    // write-buffer ring size and cold threshold only
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic         s_cmd_tvalid,
    output logic         s_cmd_tready,
    input  logic [127:0] s_cmd_tdata,

    output logic         m_cpl_tvalid,
    input  logic         m_cpl_tready,
    output logic [127:0] m_cpl_tdata,

    output logic     cmd_xlt_req_valid,
    input  logic     cmd_xlt_req_ready,
    output xlt_req_t cmd_xlt_req,

    input logic     xlt_cmd_rsp_valid,
    input xlt_rsp_t xlt_cmd_rsp,

    output logic     cmd_xlt_wbdone_valid,
    output wb_slot_t cmd_xlt_wbdone_slot,

    input  logic     xlt_cmd_release_valid,
    output logic     xlt_cmd_release_ready,
    input  wb_slot_t xlt_cmd_release_slot,

    output logic        cmd_sched_read_valid,
    input  logic        cmd_sched_read_ready,
    output flash_read_t cmd_sched_read,

    input logic             sched_cmd_read_done_valid,
    input flash_read_done_t sched_cmd_read_done,

    output epoch_event_t [1:0] cmd_blk_epoch_dec,

    output logic       cmd_alloc_page_valid,
    output host_page_t cmd_alloc_page,
    input  logic       alloc_cmd_credit,

    output logic cmd_alloc_flush,

    input  ring_epoch_t  alloc_cmd_ring_epoch,
    output logic         cmd_alloc_accept_valid,
    output ring_accept_t cmd_alloc_accept,

    input logic csr_all_ready,

    output logic           cmd_ckpt_event_valid,
    input  logic           cmd_ckpt_event_ready,
    output journal_event_t cmd_ckpt_event,
    input  logic           ckpt_cmd_event_ack,

    output logic cmd_ckpt_flush_valid,
    input  logic cmd_ckpt_flush_ready,
    input  logic ckpt_cmd_flush_done,

    output stat_t      cmd_csr_stat,
    output irq_event_t cmd_csr_irq,
    output logic       cmd_csr_init_done
);

  localparam int unsigned ERROR_DEPTH = 4;
  localparam int unsigned REFUSED_DEPTH = ERROR_DEPTH + 2;  // error queue and port skid
  localparam int unsigned REFUSED_W = $clog2(REFUSED_DEPTH);
  localparam logic [32:0] PAGES_LIMIT = 33'(LOGICAL_PAGES);

  // INTAKE
  logic init_done_q;
  logic a0_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  cmd_desc_t a0_command_q;  // reserved bits ignored
  /* verilator lint_on UNUSEDSIGNAL */
  logic a0_advance;
  logic a0_tag_done_q;  // command done of the same tag accepted since this command was
  /* verilator lint_off UNUSEDSIGNAL */
  cmd_desc_t s_cmd_desc;  // tag only
  /* verilator lint_on UNUSEDSIGNAL */

  typedef struct packed {
    cmd_tag_t tag;
    logic flush;
    logic error;
    status_e status;
    cmd_page_kind_e kind;
    lpn_t lpn;
    logic [MM_PAGE_COUNT_W-1:0] count;
    logic [MM_WB_SLOT_W-1:0] place;
    stream_e stream;
  } checked_t;

  logic a1_valid_q;
  checked_t a1_q;
  checked_t a1_next;
  logic a1_advance;
  logic a1_tag_done_q;
  logic [32:0] a0_end;
  logic [MM_WB_SLOT_W-1:0] a0_slot;

  logic a2_busy;
  logic a2_reject;
  logic a2_fire;
  logic a2_is_page;
  logic a2_room;
  logic [MM_COMMANDS-1:0] busy_q;  // commands that passed every check

  // REFUSED COMMANDS IN FLIGHT
  logic [REFUSED_DEPTH-1:0] refused_valid_q;
  cmd_tag_t [REFUSED_DEPTH-1:0] refused_tag_q;
  logic [REFUSED_W-1:0] refused_write_q;
  logic [REFUSED_W-1:0] refused_read_q;
  logic refused_match;
  logic refused_done;

  logic [MM_WB_SLOT_W-1:0] wb_last_slot_q;

  // INTERNAL CHANNELS
  logic new_valid;
  cmd_active_t new_command;
  logic op_write_valid;
  cmd_op_t op_write_id;
  cmd_op_meta_t op_write_meta;
  cmd_op_owner_t op_write_owner;
  logic op_free_valid;
  cmd_op_t op_free_id;
  logic page_issued;
  cmd_page_kind_e page_issued_kind;

  logic rsp_event_valid;
  logic rsp_event_ready;
  cmd_event_t rsp_event;
  logic flash_event_valid;
  logic flash_event_ready;
  cmd_event_t flash_event;

  logic flush_valid;
  logic flush_ready;
  logic update_ready;
  logic tag_free_valid;
  cmd_tag_t tag_free;
  logic tag_done_valid;
  logic done_cpl_valid;
  logic done_cpl_ready;
  cpl_desc_t done_cpl;
  logic read_unc_valid;
  lpn_t read_unc_lpn;

  logic error_push;
  logic error_in_ready;
  logic error_valid;
  logic error_ready;
  cpl_desc_t error_cpl;
  cpl_desc_t error_entry;

  // Only the ready output of the error queue is used.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(ERROR_DEPTH+1)-1:0] error_count;
  logic error_almost_full;
  /* verilator lint_on UNUSEDSIGNAL */

  // COMPLETION PORT
  typedef struct packed {
    logic frees_tag;  // command done of a command that holds its busy bit
    logic refused;  // command done from the error queue
    cpl_desc_t cpl;
  } port_entry_t;

  logic [2:0] port_request;
  logic port_grant_valid;
  logic [2:0] port_grant;
  logic [1:0] port_grant_index;
  logic port_room;
  logic port_push;
  cpl_desc_t release_cpl;
  port_entry_t port_entry;
  port_entry_t port_out;
  logic port_wb_action;

  // RESET SEQUENCE
  // Nothing here needs a sweep, since the tag bitmaps are flops and every RAM word is written
  // before it is read, so the unit reports ready one cycle after reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= 1'b1;
    end
  end

  assign cmd_csr_init_done = init_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_last_slot_q <= '0;
    end else begin
      wb_last_slot_q <= cfg.wb_slots - MM_WB_SLOT_W'(1);
    end
  end

  // STAGE 0: COMMAND REGISTER
  assign s_cmd_tready = init_done_q && csr_all_ready && (!a0_valid_q || a0_advance);
  assign a0_advance   = a0_valid_q && (!a1_valid_q || a1_advance);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a0_valid_q <= 1'b0;
    end else if (s_cmd_tready || a0_advance) begin
      a0_valid_q <= s_cmd_tvalid && s_cmd_tready;
    end
  end

  assign s_cmd_desc = cmd_desc_t'(s_cmd_tdata);

  always_ff @(posedge clk) begin
    if (s_cmd_tvalid && s_cmd_tready) begin
      a0_command_q <= s_cmd_desc;
    end
  end

  // The tag check comes two stages after acceptance. A command done of the same tag accepted at
  // the port from the cycle of acceptance on is noted with the command, so the check still sees
  // the tag in flight.
  always_ff @(posedge clk) begin
    if (s_cmd_tvalid && s_cmd_tready) begin
      a0_tag_done_q <= tag_done_valid && tag_free == s_cmd_desc.tag;
    end else if (tag_done_valid && tag_free == a0_command_q.tag) begin
      a0_tag_done_q <= 1'b1;
    end
  end

  // STAGE 1: OPCODE, COUNT AND RANGE
  // The first write-buffer slot is brought into the ring with one subtraction, which covers any
  // value below twice the ring size.
  assign a0_end  = {1'b0, a0_command_q.lpn} + 33'(a0_command_q.count);
  assign a0_slot = a0_command_q.buffer[MM_WB_SLOT_W-1:0];

  always_comb begin
    a1_next = '0;
    a1_next.tag = a0_command_q.tag;
    a1_next.lpn = a0_command_q.lpn[MM_LPN_W-1:0];
    a1_next.count = a0_command_q.count;
    a1_next.flush = a0_command_q.opcode == OP_FLUSH;
    a1_next.status = ST_OK;
    case (a0_command_q.opcode)
      OP_READ:  a1_next.kind = CMD_PAGE_READ;
      OP_WRITE: a1_next.kind = CMD_PAGE_WRITE;
      default:  a1_next.kind = CMD_PAGE_TRIM;
    endcase
    if (a0_command_q.opcode > OP_FLUSH) begin
      a1_next.error  = 1'b1;
      a1_next.status = ST_BAD_OPCODE;
    end else if (!a1_next.flush && a0_command_q.count == '0) begin
      a1_next.error  = 1'b1;
      a1_next.status = ST_ZERO_COUNT;
    end else if (!a1_next.flush && a0_end > PAGES_LIMIT) begin
      a1_next.error  = 1'b1;
      a1_next.status = ST_RANGE;
    end
    if (a0_command_q.opcode == OP_WRITE) begin
      a1_next.place = (a0_slot >= cfg.wb_slots) ? a0_slot - cfg.wb_slots : a0_slot;
    end else begin
      a1_next.place = MM_WB_SLOT_W'(a0_command_q.buffer[MM_FRAME_W-1:0]);
    end
    if (a0_command_q.hint_cold || a0_command_q.count >= cfg.cold_pages) begin
      a1_next.stream = STREAM_COLD;
    end else begin
      a1_next.stream = STREAM_HOT;
    end
  end

  assign a1_advance = a1_valid_q && a2_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a1_valid_q <= 1'b0;
    end else if (a0_advance || a1_advance) begin
      a1_valid_q <= a0_advance;
    end
  end

  always_ff @(posedge clk) begin
    if (a0_advance) begin
      a1_q <= a1_next;
    end
  end

  always_ff @(posedge clk) begin
    if (a0_advance) begin
      a1_tag_done_q <= a0_tag_done_q || (tag_done_valid && tag_free == a0_command_q.tag);
    end else if (tag_done_valid && tag_free == a1_q.tag) begin
      a1_tag_done_q <= 1'b1;
    end
  end

  // STAGE 2: TAG CHECK AND DISPATCH
  assign a2_busy = busy_q[a1_q.tag] || refused_match || a1_tag_done_q;
  assign a2_reject = a1_q.error || a2_busy;
  assign a2_is_page = !a2_reject && !a1_q.flush;
  assign a2_room = a1_q.kind == CMD_PAGE_READ || update_ready;
  assign a2_fire = a1_valid_q &&
      (a2_reject ? error_in_ready : (a1_q.flush ? flush_ready : a2_room));

  assign error_push = a1_valid_q && a2_reject && error_in_ready;
  assign flush_valid = a1_valid_q && !a2_reject && a1_q.flush;
  assign new_valid = a1_valid_q && a2_is_page && a2_room;
  assign new_command = '{
          tag: a1_q.tag,
          kind: a1_q.kind,
          lpn: a1_q.lpn,
          page: '0,
          remaining: a1_q.count,
          place: a1_q.place,
          stream: a1_q.stream,
          ring_epoch: alloc_cmd_ring_epoch
      };

  always_comb begin
    error_entry = '0;
    error_entry.kind = CPL_CMD_DONE;
    error_entry.tag = a1_q.tag;
    error_entry.status = a1_q.error ? a1_q.status : ST_TAG_BUSY;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else begin
      for (int tag = 0; tag < MM_COMMANDS; tag++) begin
        if (a2_fire && !a2_reject && a1_q.tag == MM_CMD_TAG_W'(tag)) begin
          busy_q[tag] <= 1'b1;
        end else if (tag_free_valid && tag_free == MM_CMD_TAG_W'(tag)) begin
          busy_q[tag] <= 1'b0;
        end
      end
    end
  end

  // REFUSED COMMANDS IN FLIGHT
  // A refused command holds its tag until its command done is accepted, without touching the busy
  // bits. Error completions leave the port in queue order, so a ring as deep as the error queue
  // and the port skid holds their tags.
  always_comb begin
    refused_match = 1'b0;
    for (int entry = 0; entry < REFUSED_DEPTH; entry++) begin
      if (refused_valid_q[entry] && refused_tag_q[entry] == a1_q.tag) begin
        refused_match = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refused_valid_q <= '0;
      refused_write_q <= '0;
      refused_read_q  <= '0;
    end else begin
      if (error_push) begin
        refused_valid_q[refused_write_q] <= 1'b1;
        refused_write_q <= (refused_write_q == REFUSED_W'(REFUSED_DEPTH - 1)) ? '0 :
            refused_write_q + REFUSED_W'(1);
      end
      if (refused_done) begin
        refused_valid_q[refused_read_q] <= 1'b0;
        refused_read_q <= (refused_read_q == REFUSED_W'(REFUSED_DEPTH - 1)) ? '0 :
            refused_read_q + REFUSED_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (error_push) begin
      refused_tag_q[refused_write_q] <= a1_q.tag;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_alloc_flush <= 1'b0;
    end else begin
      cmd_alloc_flush <= flush_valid && flush_ready;
    end
  end

  // RING EPOCH OF A WRITE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_alloc_accept_valid <= 1'b0;
    end else begin
      cmd_alloc_accept_valid <= new_valid && (a1_q.kind == CMD_PAGE_WRITE);
    end
  end

  always_ff @(posedge clk) begin
    if (new_valid) begin
      cmd_alloc_accept <= '{epoch: alloc_cmd_ring_epoch, pages: a1_q.count};
    end
  end

  mm_fifo #(
      .WIDTH($bits(cpl_desc_t)),
      .DEPTH(ERROR_DEPTH)
  ) u_errors (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (error_push),
      .in_ready   (error_in_ready),
      .in_data    (error_entry),
      .out_valid  (error_valid),
      .out_ready  (error_ready),
      .out_data   (error_cpl),
      .count      (error_count),
      .almost_full(error_almost_full)
  );

  // PAGE ISSUE
  mm_cmd_issue u_issue (
      .clk              (clk),
      .rst_n            (rst_n),
      .wb_last_slot     (wb_last_slot_q),
      .new_valid        (new_valid),
      .new_command      (new_command),
      .cmd_xlt_req_valid(cmd_xlt_req_valid),
      .cmd_xlt_req_ready(cmd_xlt_req_ready),
      .cmd_xlt_req      (cmd_xlt_req),
      .alloc_cmd_credit (alloc_cmd_credit),
      .op_write_valid   (op_write_valid),
      .op_write_id      (op_write_id),
      .op_write_meta    (op_write_meta),
      .op_write_owner   (op_write_owner),
      .op_free_valid    (op_free_valid),
      .op_free_id       (op_free_id),
      .page_issued      (page_issued),
      .page_issued_kind (page_issued_kind)
  );

  // PAGE RESULTS
  mm_cmd_result u_result (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .op_write_valid           (op_write_valid),
      .op_write_id              (op_write_id),
      .op_write_meta            (op_write_meta),
      .xlt_cmd_rsp_valid        (xlt_cmd_rsp_valid),
      .xlt_cmd_rsp              (xlt_cmd_rsp),
      .cmd_sched_read_valid     (cmd_sched_read_valid),
      .cmd_sched_read_ready     (cmd_sched_read_ready),
      .cmd_sched_read           (cmd_sched_read),
      .sched_cmd_read_done_valid(sched_cmd_read_done_valid),
      .sched_cmd_read_done      (sched_cmd_read_done),
      .cmd_blk_epoch_dec        (cmd_blk_epoch_dec),
      .cmd_alloc_page_valid     (cmd_alloc_page_valid),
      .cmd_alloc_page           (cmd_alloc_page),
      .rsp_event_valid          (rsp_event_valid),
      .rsp_event_ready          (rsp_event_ready),
      .rsp_event                (rsp_event),
      .flash_event_valid        (flash_event_valid),
      .flash_event_ready        (flash_event_ready),
      .flash_event              (flash_event),
      .cmd_ckpt_event_valid     (cmd_ckpt_event_valid),
      .cmd_ckpt_event_ready     (cmd_ckpt_event_ready),
      .cmd_ckpt_event           (cmd_ckpt_event),
      .ckpt_cmd_event_ack       (ckpt_cmd_event_ack)
  );

  // COMMAND COMPLETION
  mm_cmd_done u_done (
      .clk                 (clk),
      .rst_n               (rst_n),
      .accept_valid        (new_valid),
      .accept_tag          (a1_q.tag),
      .accept_count        (a1_q.count),
      .accept_update       (a1_q.kind != CMD_PAGE_READ),
      .accept_update_ready (update_ready),
      .flush_valid         (flush_valid),
      .flush_tag           (a1_q.tag),
      .flush_ready         (flush_ready),
      .op_write_valid      (op_write_valid),
      .op_write_id         (op_write_id),
      .op_write_owner      (op_write_owner),
      .rsp_event_valid     (rsp_event_valid),
      .rsp_event_ready     (rsp_event_ready),
      .rsp_event           (rsp_event),
      .flash_event_valid   (flash_event_valid),
      .flash_event_ready   (flash_event_ready),
      .flash_event         (flash_event),
      .op_free_valid       (op_free_valid),
      .op_free_id          (op_free_id),
      .cpl_valid           (done_cpl_valid),
      .cpl_ready           (done_cpl_ready),
      .cpl                 (done_cpl),
      .read_unc_valid      (read_unc_valid),
      .read_unc_lpn        (read_unc_lpn),
      .cmd_ckpt_flush_valid(cmd_ckpt_flush_valid),
      .cmd_ckpt_flush_ready(cmd_ckpt_flush_ready),
      .ckpt_cmd_flush_done (ckpt_cmd_flush_done)
  );

  // COMPLETION PORT ARBITER
  always_comb begin
    release_cpl = '0;
    release_cpl.kind = CPL_WB_RELEASE;
    release_cpl.wb_slot = xlt_cmd_release_slot;
  end

  assign port_request = {xlt_cmd_release_valid, error_valid, done_cpl_valid};

  mm_rr_arb #(
      .REQUESTERS(3)
  ) u_port_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (port_request),
      .accept     (port_room && init_done_q),
      .grant_valid(port_grant_valid),
      .grant      (port_grant),
      .grant_index(port_grant_index)
  );

  assign port_push = port_grant_valid && port_room && init_done_q;
  assign done_cpl_ready = port_push && port_grant[0];
  assign error_ready = port_push && port_grant[1];
  assign xlt_cmd_release_ready = port_push && port_grant[2];

  always_comb begin
    port_entry.frees_tag = 1'b0;
    port_entry.refused   = 1'b0;
    case (port_grant_index)
      2'd0: begin
        port_entry.cpl = done_cpl;
        port_entry.frees_tag = done_cpl.kind == CPL_CMD_DONE;
      end
      2'd1: begin
        port_entry.cpl = error_cpl;
        port_entry.refused = 1'b1;
      end
      default: port_entry.cpl = release_cpl;
    endcase
  end

  mm_skid #(
      .WIDTH($bits(port_entry_t))
  ) u_port (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (port_push),
      .in_ready (port_room),
      .in_data  (port_entry),
      .out_valid(m_cpl_tvalid),
      .out_ready(m_cpl_tready),
      .out_data (port_out)
  );

  assign m_cpl_tdata = port_out.cpl;

  // TAG RELEASE
  // A tag stays busy until the completion of its command has been accepted at the port.
  assign tag_done_valid = m_cpl_tvalid && m_cpl_tready && (port_out.frees_tag || port_out.refused);
  assign tag_free_valid = m_cpl_tvalid && m_cpl_tready && port_out.frees_tag;
  assign refused_done = m_cpl_tvalid && m_cpl_tready && port_out.refused;
  assign tag_free = port_out.cpl.tag;

  // WRITE-BUFFER READ DONE
  assign port_wb_action = port_out.cpl.kind == CPL_READ_WB ||
      (port_out.cpl.kind == CPL_CMD_DONE && port_out.cpl.action == ACT_WB);
  assign cmd_xlt_wbdone_valid = m_cpl_tvalid && m_cpl_tready && port_wb_action;
  assign cmd_xlt_wbdone_slot = port_out.cpl.wb_slot;

  // STATISTICS AND INTERRUPTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_csr_stat <= '0;
    end else begin
      cmd_csr_stat <= '0;
      cmd_csr_stat.command <= a2_fire;
      cmd_csr_stat.page_op <= page_issued;
      cmd_csr_stat.read_command <= new_valid && a1_q.kind == CMD_PAGE_READ;
      cmd_csr_stat.write_command <= new_valid && a1_q.kind == CMD_PAGE_WRITE;
      cmd_csr_stat.trim_command <= new_valid && a1_q.kind == CMD_PAGE_TRIM;
      cmd_csr_stat.flush_command <= flush_valid && flush_ready;
      cmd_csr_stat.read_page <= page_issued && page_issued_kind == CMD_PAGE_READ;
      cmd_csr_stat.write_page <= page_issued && page_issued_kind == CMD_PAGE_WRITE;
      cmd_csr_stat.trim_page <= page_issued && page_issued_kind == CMD_PAGE_TRIM;
    end
  end

  always_comb begin
    cmd_csr_irq = '0;
    cmd_csr_irq.read_unc = read_unc_valid;
    cmd_csr_irq.read_unc_lpn = read_unc_lpn;
  end

endmodule
