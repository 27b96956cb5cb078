// Program completion: compare-and-swaps, releases, relocation answers, directory updates and failed slots.
module mm_alloc_done
  import mm_pkg::*;
#(
    parameter int unsigned CHANNELS = MM_CHANNELS,
    parameter int unsigned WAYS = MM_WAYS,
    parameter int unsigned PLANES = MM_PLANES,
    parameter int unsigned PAGES_PER_BLOCK = MM_PAGES_PER_BLOCK,
    localparam int unsigned SLOT_ADDR_W = MM_PROG_W + mm_log2(PLANES) + MM_SLOT_W
) (
    input logic clk,
    input logic rst_n,

    // PROGRAM TABLE WRITES
    input logic                          slot_write,
    input logic        [SLOT_ADDR_W-1:0] slot_write_addr,
    input alloc_slot_t                   slot_write_data,
    input logic                          slot_write_gc,
    input ppa_t                          slot_write_old_ppa,
    input ring_epoch_t                   slot_write_ring_epoch,
    input logic                          unit_write,
    input prog_id_t                      unit_write_addr,
    input alloc_unit_t                   unit_write_data,
    input alloc_kind_e [MM_PROGRAMS-1:0] prog_kind,

    // COMPLETIONS
    input logic       sched_alloc_prog_done_valid,
    input prog_done_t sched_alloc_prog_done,

    // TRANSLATION
    output logic        alloc_xlt_req_valid,
    input  logic        alloc_xlt_req_ready,
    output xlt_req_t    alloc_xlt_req,
    input  logic        xlt_alloc_rsp_valid,
    input  xlt_rsp_t    xlt_alloc_rsp,
    output logic        alloc_xlt_release_valid,
    input  logic        alloc_xlt_release_ready,
    output wb_release_t alloc_xlt_release,
    output logic        host_release_valid,
    output ring_epoch_t host_release_epoch,

    // DIRECTORY
    output logic        alloc_gtd_update_valid,
    input  logic        alloc_gtd_update_ready,
    output map_update_t alloc_gtd_update,

    // RELOCATION ANSWERS
    output logic          alloc_gc_done_valid,
    output gc_page_done_t alloc_gc_done,

    // FAILED SLOTS
    output logic          replay_push,
    output alloc_replay_t replay_push_data,
    output logic          replay_taken,
    output sb_t           replay_taken_sb,

    // RETIRED PROGRAMS
    output logic     [2:0] retire_valid,
    output prog_id_t [2:0] retire_prog,
    output stream_e  [2:0] retire_stream
);

  localparam int unsigned DIES = CHANNELS * WAYS;
  localparam int unsigned PLANE_W = mm_log2(PLANES);
  localparam int unsigned DIE_W = mm_log2(DIES);
  localparam int unsigned PAGE_W = mm_log2(PAGES_PER_BLOCK);
  localparam int unsigned SLOT_INDEX_W = PLANE_W + MM_SLOT_W;
  localparam int unsigned UNIT_SLOTS = PLANES * MM_SLOTS_PER_PAGE;
  localparam int unsigned FILL_W = MM_BEAT_W + 1;
  localparam int unsigned ROB_DEPTH = MM_XLT_CREDITS_ALLOC;
  localparam int unsigned ROB_W = $clog2(ROB_DEPTH);
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  // Retire ports: 0 last release or answer of a data program, 1 directory update of a map
  // program, 2 summary
  localparam int unsigned RETIRE_HOST = 0;
  localparam int unsigned RETIRE_MAP = 1;
  localparam int unsigned RETIRE_SUMMARY = 2;

  // A quiet entry stands for a map page of a failed or absent plane. It sends no update and only
  // retires its program when it is the last.
  typedef struct packed {
    map_update_t update;
    prog_id_t    prog;
    stream_e     stream;
    logic        last;
    logic        quiet;
  } gtd_entry_t;

  // A relocated slot or map page has gc set, its first GC buffer frame in aux and its old PPA
  typedef struct packed {
    logic [MM_LPN_W-1:0]     id;
    version_t                version;
    logic [MM_WB_SLOT_W-1:0] aux;
    ppa_t                    old_ppa;
    logic                    gc;
    ring_epoch_t             ring_epoch;
  } done_slot_t;

  typedef enum logic [1:0] {
    ENGINE_IDLE   = 2'd0,
    ENGINE_HEADER = 2'd1,
    ENGINE_SLOTS  = 2'd2
  } engine_state_e;

  // COMPLETED PROGRAMS
  // Host programs wait apart from map and summary programs, so a host program that waits for
  // reorder space can never hold up the write-back a map miss behind its compare-and-swap needs.
  logic     [MM_PROGRAMS-1:0] done_host_q;
  logic     [MM_PROGRAMS-1:0] done_other_q;
  logic                       host_pick_valid;
  prog_id_t                   host_pick;
  logic                       other_pick_valid;
  prog_id_t                   other_pick;
  logic                       take_host;
  logic                       take_other;
  prog_id_t                   take_prog;
  logic                       done_is_host;

  assign done_is_host = prog_kind[sched_alloc_prog_done.prog] == ALLOC_KIND_DATA;

  // FAILED PLANES
  logic [3:0] failed_planes_q[MM_PROGRAMS];

  always_ff @(posedge clk) begin
    if (sched_alloc_prog_done_valid) begin
      failed_planes_q[sched_alloc_prog_done.prog] <=
          (sched_alloc_prog_done.status == FS_PROGRAM_FAIL) ? sched_alloc_prog_done.fail_mask : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_host_q  <= '0;
      done_other_q <= '0;
    end else begin
      if (take_host) begin
        done_host_q[host_pick] <= 1'b0;
      end
      if (take_other) begin
        done_other_q[other_pick] <= 1'b0;
      end
      if (sched_alloc_prog_done_valid && done_is_host) begin
        done_host_q[sched_alloc_prog_done.prog] <= 1'b1;
      end
      if (sched_alloc_prog_done_valid && !done_is_host) begin
        done_other_q[sched_alloc_prog_done.prog] <= 1'b1;
      end
    end
  end

  mm_alloc_pick #(
      .WIDTH(MM_PROGRAMS)
  ) u_host_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (done_host_q),
      .pick_valid(host_pick_valid),
      .pick_index(host_pick)
  );

  mm_alloc_pick #(
      .WIDTH(MM_PROGRAMS)
  ) u_other_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (done_other_q),
      .pick_valid(other_pick_valid),
      .pick_index(other_pick)
  );

  // TABLE COPIES FOR COMPLETION
  logic                          unit_read;
  alloc_unit_t                   unit_read_data;
  logic                          slot_read;
  logic        [SLOT_ADDR_W-1:0] slot_read_addr;
  done_slot_t                    slot_read_data;
  done_slot_t                    slot_write_short;

  assign slot_write_short = '{
          id: slot_write_data.id,
          version: slot_write_data.version,
          aux: slot_write_data.aux,
          old_ppa: slot_write_old_ppa,
          gc: slot_write_gc,
          ring_epoch: slot_write_ring_epoch
      };

  mm_ram_1r1w #(
      .DEPTH(MM_PROGRAMS),
      .WIDTH($bits(alloc_unit_t))
  ) u_unit_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (unit_read),
      .rd_addr(take_prog),
      .rd_data(unit_read_data),
      .wr_en  (unit_write),
      .wr_addr(unit_write_addr),
      .wr_data(unit_write_data)
  );

  mm_ram_1r1w #(
      .DEPTH(MM_PROGRAMS * UNIT_SLOTS),
      .WIDTH($bits(done_slot_t))
  ) u_slot_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (slot_read),
      .rd_addr(slot_read_addr),
      .rd_data(slot_read_data),
      .wr_en  (slot_write),
      .wr_addr(slot_write_addr),
      .wr_data(slot_write_short)
  );

  // REORDER BUFFER OCCUPANCY
  logic        [ROB_W:0] rob_head_q;
  logic        [ROB_W:0] rob_tail_q;
  logic        [ROB_W:0] rob_used;
  logic                  rob_push;
  logic                  rob_pop;
  logic                  read_valid_s1;
  alloc_kind_e           read_kind_s1;
  logic                  host_room;

  assign rob_used = rob_tail_q - rob_head_q;

  // ENGINE
  engine_state_e                   engine_state_q;
  prog_id_t                        engine_prog_q;
  alloc_kind_e                     engine_kind_q;
  alloc_unit_t                     engine_unit_q;
  logic          [     FILL_W-1:0] engine_index_q;
  logic          [     FILL_W-1:0] engine_ahead_q;
  logic          [            3:0] engine_plane_q;  // one-hot
  logic          [     FILL_W-1:0] engine_step;
  logic          [     FILL_W-1:0] engine_index_next;
  logic                            engine_last;
  logic                            engine_room;
  logic          [OUT_COUNT_W-1:0] cas_count;
  logic          [OUT_COUNT_W-1:0] gtd_count;
  logic                            summary_retire;
  logic                            engine_free;
  logic          [            3:0] engine_failed_q;
  logic                            engine_absent;
  logic                            engine_failed;
  alloc_kind_e                     other_kind;
  alloc_kind_e                     host_kind;
  logic          [            3:0] other_failed;
  logic          [            3:0] host_failed;

  // Start a host program only with room for every slot it can hold, so it never stops halfway.
  assign host_room = (32'(rob_used) + 32'(read_valid_s1 && read_kind_s1 == ALLOC_KIND_DATA) +
      32'(slot_read && engine_kind_q == ALLOC_KIND_DATA) + UNIT_SLOTS) <= ROB_DEPTH;

  // The next program starts in the cycle of the last slot read, so its header read overlaps
  assign engine_free = (engine_state_q == ENGINE_IDLE) ||
      ((engine_state_q == ENGINE_SLOTS) && slot_read && engine_last);
  assign take_other = engine_free && other_pick_valid;
  assign take_host = engine_free && !other_pick_valid && host_pick_valid && host_room;
  assign take_prog = take_other ? other_pick : host_pick;
  assign unit_read = take_other || take_host;

  // The slot read address has a large fanout, so the index register only drives the address. The
  // next index and the plane of the current slot come from their own registers, and the plane is
  // kept one-hot so that synthesis cannot merge it with the index.
  assign engine_step = (engine_kind_q == ALLOC_KIND_MAP) ? FILL_W'(MM_SLOTS_PER_PAGE) : FILL_W'(1);
  assign engine_index_next = engine_ahead_q;
  assign engine_last = engine_index_next >= engine_unit_q.fill;
  assign engine_absent = (engine_unit_q.planes & engine_plane_q) == '0;
  assign engine_failed = ((engine_failed_q & engine_plane_q) != '0) && !engine_absent;
  assign engine_room = (engine_kind_q == ALLOC_KIND_MAP) ?
      (32'(gtd_count) + 32'(read_valid_s1) < OUT_DEPTH) :
      (32'(cas_count) + 32'(read_valid_s1) < OUT_DEPTH);
  assign slot_read = (engine_state_q == ENGINE_SLOTS) && engine_room;
  assign slot_read_addr = {engine_prog_q, engine_index_q[SLOT_INDEX_W-1:0]};
  // Summary and image units carry no slot that needs an answer
  assign summary_retire = (engine_state_q == ENGINE_HEADER) &&
      (engine_kind_q == ALLOC_KIND_SUMMARY || engine_kind_q == ALLOC_KIND_IMAGE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_state_q <= ENGINE_IDLE;
    end else begin
      case (engine_state_q)
        ENGINE_IDLE: begin
          if (unit_read) begin
            engine_state_q <= ENGINE_HEADER;
          end
        end
        ENGINE_HEADER: begin
          engine_state_q <= summary_retire ? ENGINE_IDLE : ENGINE_SLOTS;
        end
        ENGINE_SLOTS: begin
          if (unit_read) begin
            engine_state_q <= ENGINE_HEADER;
          end else if (slot_read && engine_last) begin
            engine_state_q <= ENGINE_IDLE;
          end
        end
        default: begin
          engine_state_q <= ENGINE_IDLE;
        end
      endcase
    end
  end

  // Both candidates are looked up ahead of the late take, which then only selects
  assign other_kind = prog_kind[other_pick];
  assign host_kind = prog_kind[host_pick];
  assign other_failed = failed_planes_q[other_pick];
  assign host_failed = failed_planes_q[host_pick];

  always_ff @(posedge clk) begin
    if (unit_read) begin
      engine_prog_q   <= take_prog;
      engine_kind_q   <= take_other ? other_kind : host_kind;
      engine_failed_q <= take_other ? other_failed : host_failed;
    end
  end

  always_ff @(posedge clk) begin
    if (engine_state_q == ENGINE_HEADER) begin
      engine_unit_q <= unit_read_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_index_q <= '0;
      engine_ahead_q <= '0;
      engine_plane_q <= 4'b0001;
    end else if (engine_state_q == ENGINE_HEADER) begin
      engine_index_q <= '0;
      engine_ahead_q <= engine_step;
      engine_plane_q <= 4'b0001;
    end else if (slot_read) begin
      engine_index_q <= engine_index_next;
      engine_ahead_q <= engine_ahead_q + engine_step;
      engine_plane_q <= 4'b0001 << (engine_ahead_q >> MM_SLOT_W);
    end
  end

  // SLOT READ STAGE
  prog_id_t              read_prog_s1;
  logic     [FILL_W-1:0] read_index_s1;
  logic                  read_last_s1;
  logic                  read_quiet_s1;
  logic                  read_failed_s1;
  ppa_t                  read_ppa_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s1 <= 1'b0;
    end else begin
      read_valid_s1 <= slot_read;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_read) begin
      read_prog_s1   <= engine_prog_q;
      read_kind_s1   <= engine_kind_q;
      read_index_s1  <= engine_index_q;
      read_last_s1   <= engine_last;
      read_quiet_s1  <= engine_absent || engine_failed;
      read_failed_s1 <= engine_failed;
    end
  end

  // The unit header of the last read still holds in the next cycle, because the next program
  // loads its header only at the end of that cycle.
  assign read_ppa_s1 = mm_ppa_make(
      engine_unit_q.sb,
      engine_unit_q.page,
      engine_unit_q.die,
      MM_PLANE_W'(read_index_s1 >> MM_SLOT_W),
      read_index_s1[MM_SLOT_W-1:0],
      PLANE_W,
      DIE_W,
      PAGE_W
  );

  // COMPARE-AND-SWAP REQUESTS
  // A host slot expects its write-buffer slot, and a GC slot the PPA it was copied from.
  logic     cas_push;
  xlt_req_t cas_request;
  logic     cas_in_ready;
  logic     cas_almost_full;
  entry_t   cas_expected;

  assign rob_push = read_valid_s1 && (read_kind_s1 == ALLOC_KIND_DATA);
  assign cas_push = rob_push && !read_quiet_s1;
  assign cas_expected = slot_read_data.gc ?
      '{wb: 1'b0, value: slot_read_data.old_ppa} :
      '{wb: 1'b1, value: slot_read_data.aux};
  assign cas_request = '{
          op: XOP_CAS,
          src: REQ_ALLOC,
          ctx: ctx_t'(rob_tail_q[ROB_W-1:0]),
          lpn: slot_read_data.id,
          value: '{wb: 1'b0, value: read_ppa_s1},
          expected: cas_expected,
          uncounted: 1'b0
      };

  mm_fifo #(
      .WIDTH($bits(xlt_req_t)),
      .DEPTH(OUT_DEPTH)
  ) u_cas_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (cas_push),
      .in_ready   (cas_in_ready),
      .in_data    (cas_request),
      .out_valid  (alloc_xlt_req_valid),
      .out_ready  (alloc_xlt_req_ready),
      .out_data   (alloc_xlt_req),
      .count      (cas_count),
      .almost_full(cas_almost_full)
  );

  // DIRECTORY UPDATES
  logic       gtd_push;
  gtd_entry_t gtd_entry;
  gtd_entry_t gtd_head;
  logic       gtd_valid;
  logic       gtd_pop;
  logic       gtd_in_ready;
  logic       gtd_almost_full;

  assign gtd_push = read_valid_s1 && (read_kind_s1 == ALLOC_KIND_MAP);
  assign gtd_entry = '{
          update: '{
              mpn: slot_read_data.id[MM_MPN_W-1:0],
              cslot: slot_read_data.gc ? '0 : slot_read_data.aux[MM_CSLOT_W-1:0],
              ppa: read_ppa_s1,
              relocate: slot_read_data.gc,
              expected: slot_read_data.gc ? slot_read_data.old_ppa : '0,
              frame: slot_read_data.gc ? frame_t'(slot_read_data.aux) : '0
          },
          prog: read_prog_s1,
          stream: engine_unit_q.stream,
          last: read_last_s1,
          quiet: read_quiet_s1
      };

  mm_fifo #(
      .WIDTH($bits(gtd_entry_t)),
      .DEPTH(OUT_DEPTH)
  ) u_gtd_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (gtd_push),
      .in_ready   (gtd_in_ready),
      .in_data    (gtd_entry),
      .out_valid  (gtd_valid),
      .out_ready  (gtd_pop),
      .out_data   (gtd_head),
      .count      (gtd_count),
      .almost_full(gtd_almost_full)
  );

  assign alloc_gtd_update_valid = gtd_valid && !gtd_head.quiet;
  assign gtd_pop = gtd_valid && (gtd_head.quiet || alloc_gtd_update_ready);
  assign alloc_gtd_update = gtd_head.update;

  // FAILED SLOTS
  // A slot of a failed plane keeps its buffer, LPN, version and ring epoch, and goes back to the
  // placement. Its write-buffer slot or GC frame is not released or answered.
  assign replay_push = read_valid_s1 && read_failed_s1;
  assign replay_push_data = '{
          stream: engine_unit_q.stream,
          slot: '{
              id: slot_read_data.id,
              version: slot_read_data.version,
              aux: slot_read_data.aux
          },
          gc: slot_read_data.gc,
          old_ppa: slot_read_data.old_ppa,
          ring_epoch: slot_read_data.ring_epoch
      };
  assign replay_taken = replay_push;
  assign replay_taken_sb = engine_unit_q.sb;

  // REORDER BUFFER
  // Releases leave in compare-and-swap issue order, which is slot order within a program. A GC
  // slot is answered as soon as its swap returns and leaves the buffer without a release.
  wb_slot_t                    rob_slot_q     [ROB_DEPTH];
  fence_t                      rob_fence_q    [ROB_DEPTH];
  prog_id_t                    rob_prog_q     [ROB_DEPTH];
  stream_e                     rob_stream_q   [ROB_DEPTH];
  ring_epoch_t                 rob_epoch_q    [ROB_DEPTH];
  logic        [ROB_DEPTH-1:0] rob_last_q;
  logic        [ROB_DEPTH-1:0] rob_gc_q;
  logic        [ROB_DEPTH-1:0] rob_quiet_q;
  logic        [ROB_DEPTH-1:0] rob_done_q;
  logic        [    ROB_W-1:0] rob_head_index;
  logic        [    ROB_W-1:0] rob_tail_index;
  logic        [    ROB_W-1:0] response_index;
  logic                        rob_head_done;

  assign rob_head_index = rob_head_q[ROB_W-1:0];
  assign rob_tail_index = rob_tail_q[ROB_W-1:0];
  assign response_index = xlt_alloc_rsp.ctx[ROB_W-1:0];
  assign rob_head_done = rob_done_q[rob_head_index] && (rob_used != '0);
  assign rob_pop = rob_head_done && (rob_gc_q[rob_head_index] || rob_quiet_q[rob_head_index] ||
      alloc_xlt_release_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_head_q <= '0;
    end else if (rob_pop) begin
      rob_head_q <= rob_head_q + (ROB_W + 1)'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_tail_q <= '0;
    end else if (rob_push) begin
      rob_tail_q <= rob_tail_q + (ROB_W + 1)'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (rob_push) begin
      rob_slot_q[rob_tail_index]   <= slot_read_data.aux;
      rob_prog_q[rob_tail_index]   <= read_prog_s1;
      rob_stream_q[rob_tail_index] <= engine_unit_q.stream;
      rob_last_q[rob_tail_index]   <= read_last_s1;
      rob_gc_q[rob_tail_index]     <= slot_read_data.gc;
      rob_epoch_q[rob_tail_index]  <= slot_read_data.ring_epoch;
      rob_quiet_q[rob_tail_index]  <= read_quiet_s1;
    end
    if (xlt_alloc_rsp_valid) begin
      rob_fence_q[response_index] <= xlt_alloc_rsp.fence;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_done_q <= '0;
    end else begin
      if (rob_pop) begin
        rob_done_q[rob_head_index] <= 1'b0;
      end
      if (xlt_alloc_rsp_valid) begin
        rob_done_q[response_index] <= 1'b1;
      end
      if (rob_push && read_quiet_s1) begin
        rob_done_q[rob_tail_index] <= 1'b1;
      end
    end
  end

  assign alloc_xlt_release_valid = rob_head_done && !rob_gc_q[rob_head_index] &&
      !rob_quiet_q[rob_head_index];
  assign alloc_xlt_release = '{
          slot: rob_slot_q[rob_head_index],
          fence: rob_fence_q[rob_head_index]
      };

  assign host_release_valid = rob_pop && !rob_gc_q[rob_head_index] && !rob_quiet_q[rob_head_index];
  assign host_release_epoch = rob_epoch_q[rob_head_index];

  // RELOCATION ANSWERS
  logic          gc_done_valid_q;
  gc_page_done_t gc_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gc_done_valid_q <= 1'b0;
    end else begin
      gc_done_valid_q <= xlt_alloc_rsp_valid && rob_gc_q[response_index];
    end
  end

  always_ff @(posedge clk) begin
    if (xlt_alloc_rsp_valid) begin
      gc_done_q <= '{
          map: 1'b0,
          frame: frame_t'(rob_slot_q[response_index]),
          cas_ok: xlt_alloc_rsp.cas_ok
      };
    end
  end

  assign alloc_gc_done_valid = gc_done_valid_q;
  assign alloc_gc_done = gc_done_q;

  // RETIRED PROGRAMS
  assign retire_valid[RETIRE_HOST] = rob_pop && rob_last_q[rob_head_index];
  assign retire_prog[RETIRE_HOST] = rob_prog_q[rob_head_index];
  assign retire_stream[RETIRE_HOST] = rob_stream_q[rob_head_index];

  assign retire_valid[RETIRE_MAP] = gtd_pop && gtd_head.last;
  assign retire_prog[RETIRE_MAP] = gtd_head.prog;
  assign retire_stream[RETIRE_MAP] = gtd_head.stream;

  assign retire_valid[RETIRE_SUMMARY] = summary_retire;
  assign retire_prog[RETIRE_SUMMARY] = engine_prog_q;
  assign retire_stream[RETIRE_SUMMARY] = unit_read_data.stream;

  // UNUSED FIELDS
  logic unused_inputs;
  assign unused_inputs = ^{xlt_alloc_rsp.op, xlt_alloc_rsp.src, xlt_alloc_rsp.ctx[MM_CTX_W-1:ROB_W],
      xlt_alloc_rsp.lpn, xlt_alloc_rsp.entry, xlt_alloc_rsp.version, xlt_alloc_rsp.epoch, cas_in_ready, cas_almost_full, gtd_in_ready, gtd_almost_full};

endmodule
