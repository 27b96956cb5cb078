// Failed programs reported to mm_fail with the first page of their die that the stream has not issued.
module mm_alloc_fail
  import mm_pkg::*;
#(
    parameter int unsigned CHANNELS = MM_CHANNELS,
    parameter int unsigned WAYS = MM_WAYS,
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

    // Position of each stream
    input logic [STREAMS-1:0]             stream_open,
    input sb_t  [STREAMS-1:0]             stream_sb,
    input logic [STREAMS-1:0][UNIT_W-1:0] stream_unit,

    input logic       sched_alloc_prog_done_valid,
    input prog_done_t sched_alloc_prog_done,

    output logic       alloc_fail_prog_valid,
    output fail_prog_t alloc_fail_prog
);

  localparam int unsigned DIES = CHANNELS * WAYS;
  localparam int unsigned DIE_W = mm_log2(DIES);
  localparam int unsigned PAGE_W = mm_log2(PAGES_PER_BLOCK);

  typedef struct packed {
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
          stream: unit_write_data.stream,
          sb: unit_write_data.sb,
          page: unit_write_data.page,
          die: unit_write_data.die
      };

  assign fail_done = sched_alloc_prog_done_valid && sched_alloc_prog_done.status == FS_PROGRAM_FAIL;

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
  // program has had its page of the open unit issued when its number is below the open die.
  logic [UNIT_W-1:0] position;
  logic [PAGE_W-1:0] open_page;
  die_t open_die;
  logic in_superblock;
  logic [PAGE_W:0] switch_page;

  assign position = stream_unit[unit_read.stream];
  assign open_page = PAGE_W'(32'(position) >> DIE_W);
  assign open_die = die_t'(32'(position) & (DIES - 1));
  assign in_superblock = stream_open[unit_read.stream] && stream_sb[unit_read.stream] == unit_read.sb;
  assign switch_page = (PAGE_W + 1)'(open_page) + (PAGE_W + 1)'(unit_read.die < open_die);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_fail_prog_valid <= 1'b0;
    end else begin
      alloc_fail_prog_valid <= read_q;
    end
  end

  always_ff @(posedge clk) begin
    if (read_q) begin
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
