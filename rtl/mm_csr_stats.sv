// Statistics counters with their snapshot copies.
module mm_csr_stats
  import mm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic        write,
    input  logic [11:0] offset,
    input  logic [ 1:0] write_data,
    output logic        read_hit,
    output logic        read_only,
    output logic [31:0] read_value,

    // Each unit drives only the event fields it owns.
    /* verilator lint_off UNUSEDSIGNAL */
    input stat_t      cmd_csr_stat,
    input stat_t      xlt_csr_stat,
    input stat_t      mshr_csr_stat,
    input stat_t      alloc_csr_stat,
    input stat_t      sched_csr_stat,
    input gc_stat_t   gc_csr_stat,
    input ckpt_stat_t ckpt_csr_stat,
    input fail_stat_t fail_csr_stat,

    input irq_event_t cmd_csr_irq,
    input irq_event_t mshr_csr_irq,
    input irq_event_t gc_csr_irq,
    /* verilator lint_on UNUSEDSIGNAL */

    input journal_seq_t ckpt_csr_fill
);

  // REGISTER MAP
  localparam logic [11:0] ADDR_SNAPSHOT = 12'h0F0;
  localparam logic [3:0] PAGE_LIVE = 4'h1;  // offset bits 11:8 of the live statistics
  localparam logic [3:0] PAGE_SNAP = 4'h2;  // and of their copies

  localparam int unsigned SLOTS = 38;  // word slots from 0x100 to 0x194
  localparam int unsigned ADD_W = MM_BEAT_W + 1;

  // Slot order, matching the addresses
  localparam int unsigned STAT_COMMANDS = 0;
  localparam int unsigned STAT_PAGE_OPS = 1;
  localparam int unsigned STAT_MAP_HITS = 2;
  localparam int unsigned STAT_MAP_MISSES = 3;
  localparam int unsigned STAT_WRITEBACKS = 4;
  localparam int unsigned STAT_PROGRAMS = 5;
  localparam int unsigned STAT_FLASH_READS = 6;
  localparam int unsigned STAT_SLOTS_HOT = 7;
  localparam int unsigned STAT_ERASES = 11;
  localparam int unsigned STAT_GC_VICTIMS = 12;
  localparam int unsigned STAT_MAP_VICTIMS = 13;
  localparam int unsigned STAT_WEAR_SWAPS = 14;
  localparam int unsigned STAT_RELOCATED = 15;
  localparam int unsigned STAT_LOST_SWAPS = 16;
  localparam int unsigned STAT_MAP_RESERVE_OPENS = 17;
  localparam int unsigned STAT_PROG_FAILS = 18;
  localparam int unsigned STAT_ERASE_FAILS = 19;
  localparam int unsigned STAT_RETIRED = 20;
  localparam int unsigned STAT_REMAPS = 21;
  localparam int unsigned STAT_MAP_LOST = 22;
  localparam int unsigned STAT_CHECKPOINTS = 24;
  localparam int unsigned STAT_JOURNAL_RECORDS = 25;
  localparam int unsigned LEVEL_JOURNAL_FILL = 26;
  localparam int unsigned STAT_READ_COMMANDS = 27;
  localparam int unsigned STAT_WRITE_COMMANDS = 28;
  localparam int unsigned STAT_TRIM_COMMANDS = 29;
  localparam int unsigned STAT_FLUSH_COMMANDS = 30;
  localparam int unsigned STAT_READ_PAGES = 31;
  localparam int unsigned STAT_WRITE_PAGES = 32;
  localparam int unsigned STAT_TRIM_PAGES = 33;
  localparam int unsigned STAT_COALESCED = 34;
  localparam int unsigned STAT_UNC_READS = 35;
  localparam int unsigned STAT_MAP_UNC_FILLS = 36;
  localparam int unsigned LEVEL_SPARES_LEFT = 37;

  // Slot 23 (0x15C) is unmapped
  localparam logic [SLOTS-1:0] LEVELS = (SLOTS'(1) << LEVEL_JOURNAL_FILL) |
      (SLOTS'(1) << LEVEL_SPARES_LEFT);
  localparam logic [SLOTS-1:0] COUNTERS = ~LEVELS & ~(SLOTS'(1) << 23);

  logic [ADD_W-1:0] stat_add[SLOTS];
  logic [ADD_W-1:0] add_q[SLOTS];
  logic [31:0] count_q[SLOTS];
  logic [31:0] live_value[SLOTS];
  logic [31:0] snap_q[SLOTS];

  logic snapshot_write;
  logic take_snapshot;
  logic clear_all;
  logic [5:0] slot_index;
  logic slot_aligned;

  // EVENTS
  // Events pass through a flop here, so the adders see no wire from a distant unit.
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      stat_add[slot] = '0;
    end
    stat_add[STAT_COMMANDS] = ADD_W'(cmd_csr_stat.command);
    stat_add[STAT_PAGE_OPS] = ADD_W'(cmd_csr_stat.page_op);
    stat_add[STAT_MAP_HITS] = ADD_W'(xlt_csr_stat.map_hit);
    stat_add[STAT_MAP_MISSES] = ADD_W'(xlt_csr_stat.map_miss);
    stat_add[STAT_WRITEBACKS] = ADD_W'(mshr_csr_stat.writeback);
    stat_add[STAT_PROGRAMS] = ADD_W'(alloc_csr_stat.programmed);
    stat_add[STAT_FLASH_READS] = ADD_W'(sched_csr_stat.flash_read);
    stat_add[STAT_ERASES] = ADD_W'(gc_csr_stat.erase);
    stat_add[STAT_GC_VICTIMS] = ADD_W'(gc_csr_stat.victim);
    stat_add[STAT_MAP_VICTIMS] = ADD_W'(gc_csr_stat.map_victim);
    stat_add[STAT_WEAR_SWAPS] = ADD_W'(gc_csr_stat.wear_swap);
    stat_add[STAT_RELOCATED] = ADD_W'(gc_csr_stat.relocated);
    stat_add[STAT_LOST_SWAPS] = ADD_W'(gc_csr_stat.lost_swap);
    stat_add[STAT_MAP_RESERVE_OPENS] = ADD_W'(gc_csr_stat.map_reserve_open);
    stat_add[STAT_PROG_FAILS] = ADD_W'(fail_csr_stat.prog_fail);
    stat_add[STAT_ERASE_FAILS] = ADD_W'(fail_csr_stat.erase_fail);
    stat_add[STAT_RETIRED] = ADD_W'(fail_csr_stat.retired);
    stat_add[STAT_REMAPS] = ADD_W'(fail_csr_stat.remap);
    stat_add[STAT_MAP_LOST] = ADD_W'(gc_csr_stat.map_lost);
    stat_add[STAT_CHECKPOINTS] = ADD_W'(ckpt_csr_stat.checkpoint);
    stat_add[STAT_JOURNAL_RECORDS] = ADD_W'(ckpt_csr_stat.record);
    stat_add[STAT_READ_COMMANDS] = ADD_W'(cmd_csr_stat.read_command);
    stat_add[STAT_WRITE_COMMANDS] = ADD_W'(cmd_csr_stat.write_command);
    stat_add[STAT_TRIM_COMMANDS] = ADD_W'(cmd_csr_stat.trim_command);
    stat_add[STAT_FLUSH_COMMANDS] = ADD_W'(cmd_csr_stat.flush_command);
    stat_add[STAT_READ_PAGES] = ADD_W'(cmd_csr_stat.read_page);
    stat_add[STAT_WRITE_PAGES] = ADD_W'(cmd_csr_stat.write_page);
    stat_add[STAT_TRIM_PAGES] = ADD_W'(cmd_csr_stat.trim_page);
    stat_add[STAT_COALESCED] = ADD_W'(xlt_csr_stat.coalesced);
    stat_add[STAT_UNC_READS] = ADD_W'(cmd_csr_irq.read_unc) + ADD_W'(gc_csr_irq.read_unc);
    stat_add[STAT_MAP_UNC_FILLS] = ADD_W'(mshr_csr_irq.map_unc);
    if (alloc_csr_stat.programmed) begin
      stat_add[STAT_SLOTS_HOT+32'(alloc_csr_stat.slots_stream)] = ADD_W'(alloc_csr_stat.slots);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        add_q[slot] <= '0;
      end
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        add_q[slot] <= stat_add[slot];
      end
    end
  end

  // COUNTERS
  // A write to one counter drops the event of its cycle. A clear from the snapshot register keeps
  // it, so that back-to-back snapshots add up to the totals.
  assign snapshot_write = write && offset == ADDR_SNAPSHOT;
  assign take_snapshot = snapshot_write && write_data[0];
  assign clear_all = snapshot_write && write_data[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        count_q[slot] <= '0;
      end
    end else begin
      // Slots without a counter have no events and stay at 0
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (clear_all) begin
          count_q[slot] <= 32'(add_q[slot]);
        end else if (write && offset == {PAGE_LIVE, 8'(slot * 4)}) begin
          count_q[slot] <= '0;
        end else if (add_q[slot] != '0) begin
          count_q[slot] <= count_q[slot] + 32'(add_q[slot]);
        end
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      live_value[slot] = COUNTERS[slot] ? count_q[slot] : '0;
    end
    live_value[LEVEL_JOURNAL_FILL] = 32'(ckpt_csr_fill);
    live_value[LEVEL_SPARES_LEFT]  = 32'(fail_csr_stat.spares_left);
  end

  // SNAPSHOT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        snap_q[slot] <= '0;
      end
    end else if (take_snapshot) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        snap_q[slot] <= live_value[slot];
      end
    end
  end

  // READ DECODE
  assign slot_index   = offset[7:2];
  assign slot_aligned = offset[1:0] == 2'd0;

  always_comb begin
    read_hit   = offset == ADDR_SNAPSHOT;
    read_only  = 1'b0;
    read_value = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (slot_aligned && slot_index == 6'(slot) && (COUNTERS[slot] || LEVELS[slot])) begin
        if (offset[11:8] == PAGE_LIVE) begin
          read_hit   = 1'b1;
          read_only  = LEVELS[slot];
          read_value = live_value[slot];
        end
        if (offset[11:8] == PAGE_SNAP) begin
          read_hit   = 1'b1;
          read_only  = 1'b1;
          read_value = snap_q[slot];
        end
      end
    end
  end

endmodule
