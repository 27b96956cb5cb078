// Failed programs reported to mm_fail with the first page of their die that the stream has not issued.
module mm_alloc_fail
  import mm_pkg::*;
#(
    parameter int unsigned CHANNELS = MM_CHANNELS,
    parameter int unsigned WAYS = MM_WAYS,
    parameter int unsigned PLANES = MM_PLANES,
    parameter int unsigned PAGES_PER_BLOCK = MM_PAGES_PER_BLOCK,
    localparam int unsigned UNIT_W = mm_log2(PAGES_PER_BLOCK) + mm_log2(CHANNELS * WAYS),
    localparam int unsigned STREAMS = 4
) (
    input logic clk,
    input logic rst_n,

    // Program table copy
    input logic        unit_write,
    input prog_id_t    unit_write_addr,
    // The fill of a unit is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input alloc_unit_t unit_write_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        unit_write_image,

    // Position of the checkpoint image
    input sb_t               image_sb,
    input logic [UNIT_W-1:0] image_unit,
    input logic              image_open,

    // Position of each stream
    input logic [STREAMS-1:0]             stream_open,
    input sb_t  [STREAMS-1:0]             stream_sb,
    input logic [STREAMS-1:0][UNIT_W-1:0] stream_unit,
    input logic [STREAMS-1:0]             stream_started,

    input logic       sched_alloc_prog_done_valid,
    input prog_done_t sched_alloc_prog_done,

    output logic       alloc_fail_prog_valid,
    output fail_prog_t alloc_fail_prog,
    output stream_e    alloc_fail_stream,
    output logic       alloc_fail_held,
    output logic       alloc_fail_image,
    output logic       report_stall
);

  localparam int unsigned DIES = CHANNELS * WAYS;
  localparam int unsigned DIE_W = mm_log2(DIES);
  localparam int unsigned PAGE_W = mm_log2(PAGES_PER_BLOCK);
  localparam logic [3:0] PLANE_MASK = 4'((1 << PLANES) - 1);

  typedef struct packed {
    logic image;
    stream_e stream;
    sb_t sb;
    page_t page;
    die_t die;
  } fail_unit_t;

  // PROGRAM TABLE COPY
  logic fail_done;
  fail_unit_t unit_read;
  fail_unit_t unit_in;

  assign unit_in = '{
          image: unit_write_image,
          stream: unit_write_data.stream,
          sb: unit_write_data.sb,
          page: unit_write_data.page,
          die: unit_write_data.die
      };

  // A fail status that names no plane of the program has nothing to place again
  assign fail_done = sched_alloc_prog_done_valid && sched_alloc_prog_done.status == FS_PROGRAM_FAIL &&
      ((sched_alloc_prog_done.fail_mask & PLANE_MASK) != '0);

  mm_ram_1r1w #(
      .DEPTH(MM_PROGRAMS),
      .WIDTH($bits(fail_unit_t))
  ) u_units (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (fail_done),
      .rd_addr(sched_alloc_prog_done.prog),
      .rd_data(unit_read),
      .wr_en  (unit_write),
      .wr_addr(unit_write_addr),
      .wr_data(unit_in)
  );

  logic read_q;
  // Only program fails are stored, so the status is known
  /* verilator lint_off UNUSEDSIGNAL */
  prog_done_t done_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= 1'b0;
    end else begin
      read_q <= fail_done;
    end
  end

  always_ff @(posedge clk) begin
    if (fail_done) begin
      done_q <= sched_alloc_prog_done;
    end
  end

  // SWITCH PAGE
  // Units before the open unit of the stream may already sit at mm_sched. The die of the failed
  // program has had its page of the open unit issued when its number is below the open die. An
  // open unit of that die that already holds slots also counts as issued, because its slots may
  // lie in a plane that the answer leaves out. It is programmed on the old block after the answer.
  logic [UNIT_W-1:0] position;
  logic [PAGE_W-1:0] open_page;
  die_t open_die;
  logic in_superblock;
  logic [PAGE_W:0] switch_page;

  // An image issues its units in order and waits for all of them before it goes on, so a failed
  // image program is never held and counts no open unit as issued.
  assign position = unit_read.image ? image_unit : stream_unit[unit_read.stream];
  assign open_page = PAGE_W'(32'(position) >> DIE_W);
  assign open_die = die_t'(32'(position) & (DIES - 1));
  assign in_superblock = unit_read.image ? image_open && image_sb == unit_read.sb :
      stream_open[unit_read.stream] && stream_sb[unit_read.stream] == unit_read.sb;
  assign switch_page = (PAGE_W + 1)'(open_page) + (PAGE_W + 1)'((unit_read.die < open_die) ||
      ((unit_read.die == open_die) && stream_started[unit_read.stream] && !unit_read.image));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_fail_prog_valid <= 1'b0;
    end else begin
      alloc_fail_prog_valid <= read_q;
    end
  end

  assign report_stall = read_q || alloc_fail_prog_valid;

  always_ff @(posedge clk) begin
    if (read_q) begin
      alloc_fail_stream <= unit_read.stream;
      alloc_fail_held <= in_superblock && !unit_read.image;
      alloc_fail_image <= unit_read.image;
      alloc_fail_prog <= '{
          prog: done_q.prog,
          sb: unit_read.sb,
          page: unit_read.page,
          die: unit_read.die,
          fail_mask: done_q.fail_mask,
          switch_page: page_t'(switch_page),
          switch_ok: in_superblock && switch_page < (PAGE_W + 1)'(PAGES_PER_BLOCK)
      };
    end
  end

endmodule
