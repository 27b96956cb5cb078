// Registered unit writes, the program issue queue to mm_sched and the program statistics.
module mm_alloc_issue
  import mm_pkg::*;
#(
    parameter  int unsigned PLANES = MM_PLANES,
    localparam int unsigned FILL_W = MM_BEAT_W + 1
) (
    input logic clk,
    input logic rst_n,

    // Finished units
    input logic        unit_write,
    input logic        unit_skip,
    input logic        unit_image,
    input prog_id_t    unit_write_addr,
    input alloc_unit_t unit_write_data,

    // Registered unit
    output logic        unit_issue_q,
    output prog_id_t    unit_write_addr_q,
    output alloc_unit_t unit_write_data_q,
    output logic        issue_room,

    // Issue queue, also watched by the bound checker
    output logic issue_push,
    output logic issue_in_ready,

    output logic      alloc_sched_prog_valid,
    input  logic      alloc_sched_prog_ready,
    output prog_req_t alloc_sched_prog,

    output stat_t alloc_csr_stat
);

  localparam int unsigned UNIT_SLOTS = PLANES * MM_SLOTS_PER_PAGE;
  localparam int unsigned ISSUE_DEPTH = 4;
  localparam int unsigned ISSUE_COUNT_W = $clog2(ISSUE_DEPTH + 1);

  typedef struct packed {
    prog_req_t         request;
    logic [FILL_W-1:0] slots;
  } issue_entry_t;

  // UNIT WRITE STAGE
  // A finished unit is registered before it reaches the unit tables and the issue queue, because
  // its program entry and superblock come out of the action choice, which starts at the late valid
  // inputs. Its program cannot be read earlier, since mm_sched sees it only from the queue. The
  // queue keeps a place for the registered unit.
  logic                             unit_write_q;
  logic                             unit_skip_q;
  logic                             unit_image_q;
  issue_entry_t                     issue_entry;
  issue_entry_t                     issue_head;
  logic         [ISSUE_COUNT_W-1:0] issue_count;
  // verilator lint_off UNUSEDSIGNAL
  logic                             issue_almost_full;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unit_write_q <= 1'b0;
      unit_skip_q  <= 1'b0;
      unit_image_q <= 1'b0;
    end else begin
      unit_write_q <= unit_write;
      unit_skip_q  <= unit_skip;
      unit_image_q <= unit_image;
    end
  end

  assign unit_issue_q = unit_write_q && !unit_skip_q;

  // Loaded in every cycle, because unit_write is too late to serve as their enable
  always_ff @(posedge clk) begin
    unit_write_addr_q <= unit_write_addr;
    unit_write_data_q <= unit_write_data;
  end

  assign issue_room = issue_count + ISSUE_COUNT_W'(unit_write_q) < ISSUE_COUNT_W'(ISSUE_DEPTH);

  // PROGRAM ISSUE
  // The slot statistic leaves out the slots of absent planes, and every slot of an image unit,
  // which is full and carries the hot stream although it holds no host data
  logic [FILL_W-1:0] issue_slots;

  always_comb begin
    issue_slots = '0;
    for (int entry = 0; entry < UNIT_SLOTS; entry++) begin
      if (!unit_image_q && (FILL_W'(entry) < unit_write_data_q.fill) &&
          unit_write_data_q.planes[entry/MM_SLOTS_PER_PAGE]) begin
        issue_slots = issue_slots + FILL_W'(1);
      end
    end
  end

  assign issue_push = unit_issue_q;
  assign issue_entry = '{
          request: '{
              prog: unit_write_addr_q,
              stream: unit_write_data_q.stream,
              sb: unit_write_data_q.sb,
              page: unit_write_data_q.page,
              die: unit_write_data_q.die,
              plane_mask: unit_write_data_q.planes
          },
          slots: issue_slots
      };

  mm_fifo #(
      .WIDTH($bits(issue_entry_t)),
      .DEPTH(ISSUE_DEPTH)
  ) u_issue_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (issue_push),
      .in_ready   (issue_in_ready),
      .in_data    (issue_entry),
      .out_valid  (alloc_sched_prog_valid),
      .out_ready  (alloc_sched_prog_ready),
      .out_data   (issue_head),
      .count      (issue_count),
      .almost_full(issue_almost_full)
  );

  assign alloc_sched_prog = issue_head.request;

  // STATISTICS
  stat_t stat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_q <= '0;
    end else begin
      stat_q <= '0;
      if (alloc_sched_prog_valid && alloc_sched_prog_ready) begin
        stat_q.programmed   <= 1'b1;
        stat_q.slots        <= issue_head.slots;
        stat_q.slots_stream <= issue_head.request.stream;
      end
    end
  end

  assign alloc_csr_stat = stat_q;

endmodule
