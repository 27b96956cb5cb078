// Protocol and invariant checks for mm_sched.
module mm_sched_chk
  import mm_pkg::*;
#(
    parameter int unsigned PLANES = MM_PLANES,
    parameter int unsigned DIES = MM_CHANNELS * MM_WAYS,
    localparam int unsigned DIE_INDEX_W = (DIES > 1) ? $clog2(DIES) : 1,
    localparam int unsigned CLASSES = 1 << MM_SCHED_CLASS_W
) (
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,

    input logic                    m_fw_tvalid,
    input logic                    m_fw_tready,
    input logic [           127:0] m_fw_tdata,
    input logic                    m_fw_tlast,
    input logic [MM_CHANNEL_W-1:0] m_fw_tdest,
    input logic                    s_fs_tvalid,
    input logic                    s_fs_tready,

    input logic           cmd_sched_read_valid,
    input logic           cmd_sched_read_ready,
    input flash_read_t    cmd_sched_read,
    input logic           mshr_sched_read_valid,
    input logic           mshr_sched_read_ready,
    input flash_read_t    mshr_sched_read,
    input logic           alloc_sched_prog_valid,
    input logic           alloc_sched_prog_ready,
    input prog_req_t      alloc_sched_prog,
    input logic           gc_sched_read_valid,
    input logic           gc_sched_read_ready,
    input flash_read_t    gc_sched_read,
    input logic           gc_sched_erase_valid,
    input logic           gc_sched_erase_ready,
    input erase_req_t     gc_sched_erase,
    input logic           sched_alloc_beat_req_valid,
    input logic           sched_alloc_beat_req_ready,
    input prog_beat_req_t sched_alloc_beat_req,
    input logic           alloc_sched_beat_valid,
    input logic           sched_blk_pblock_req_valid,
    input logic           sched_blk_pblock_req_ready,
    input pblock_req_t    sched_blk_pblock_req,
    input logic           sched_csr_init_done,

    // Internal state
    input logic                            pick_fire,
    input logic         [             3:0] pick_outstanding,
    input logic                            dequeue_valid,
    input logic         [ DIE_INDEX_W-1:0] dequeue_die,
    input sched_class_e                    dequeue_class,
    input logic         [DIES*CLASSES-1:0] nonempty,
    input logic         [             3:0] gc_share,
    input logic                            status_fire,
    input logic                            status_known,
    input logic                            header_issued,
    input logic                            header_in_flight,
    input logic                            build_push,
    input logic                            build_room,
    input logic                            read_push,
    input logic                            read_room,
    input logic                            program_push,
    input logic                            program_room,
    input logic                            beat_matched,
    input logic                            beat_overflow,
    input logic         [        DIES-1:0] program_lookup,
    input logic                            program_built,
    input logic         [ DIE_INDEX_W-1:0] program_built_die
);

  localparam int unsigned BEATS = PLANES * MM_SLOTS_PER_PAGE;

  // Read by the testbench, so that a failed assertion also fails the test. Stray statuses are
  // counted apart because a test injects them on purpose.
  int unsigned failures = 0;
  int unsigned strays = 0;

  // OUTPUT HANDSHAKES
  assert property (@(posedge clk) disable iff (!rst_n)
      m_fw_tvalid && !m_fw_tready |=> m_fw_tvalid && $stable(
      m_fw_tdata
  ) && $stable(
      m_fw_tlast
  ) && $stable(
      m_fw_tdest
  ))
  else begin
    failures++;
    $error("flash work beat changed before it was accepted");
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      sched_blk_pblock_req_valid && !sched_blk_pblock_req_ready |=>
      sched_blk_pblock_req_valid && $stable(
      sched_blk_pblock_req
  ))
  else begin
    failures++;
    $error("block request changed before it was accepted");
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      sched_alloc_beat_req_valid && !sched_alloc_beat_req_ready |=>
      sched_alloc_beat_req_valid && $stable(
      sched_alloc_beat_req
  ))
  else begin
    failures++;
    $error("beat request changed before it was accepted");
  end

  // INPUT HANDSHAKES
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_sched_read_valid && !cmd_sched_read_ready |=>
      cmd_sched_read_valid && $stable(
      cmd_sched_read
  ))
  else begin
    failures++;
    $error("host read request changed before it was accepted");
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      mshr_sched_read_valid && !mshr_sched_read_ready |=>
      mshr_sched_read_valid && $stable(
      mshr_sched_read
  ))
  else begin
    failures++;
    $error("map read request changed before it was accepted");
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_sched_prog_valid && !alloc_sched_prog_ready |=>
      alloc_sched_prog_valid && $stable(
      alloc_sched_prog
  ))
  else begin
    failures++;
    $error("program request changed before it was accepted");
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      gc_sched_read_valid && !gc_sched_read_ready |=> gc_sched_read_valid && $stable(
      gc_sched_read
  ))
  else begin
    failures++;
    $error("GC read request changed before it was accepted");
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      gc_sched_erase_valid && !gc_sched_erase_ready |=> gc_sched_erase_valid && $stable(
      gc_sched_erase
  ))
  else begin
    failures++;
    $error("erase request changed before it was accepted");
  end

  // INITIALIZATION
  assert property (@(posedge clk) disable iff (!rst_n) sched_csr_init_done |=> sched_csr_init_done)
  else begin
    failures++;
    $error("init done dropped without a reset");
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      !sched_csr_init_done |-> !cmd_sched_read_ready && !mshr_sched_read_ready &&
      !alloc_sched_prog_ready && !gc_sched_read_ready && !gc_sched_erase_ready && !m_fw_tvalid)
  else begin
    failures++;
    $error("transfer offered before the sweep finished");
  end

  assert property (@(posedge clk) disable iff (!rst_n) s_fs_tready == sched_csr_init_done)
  else begin
    failures++;
    $error("flash status not always accepted after the sweep");
  end

  // STATUS
  assert property (@(posedge clk) disable iff (!rst_n) status_fire |-> status_known)
  else begin
    // A warning, because the stray tests send such statuses on purpose. Every bench compares the
    // count with the strays it sent.
    strays++;
    $warning("flash status for an operation that is not in flight");
  end

  assert property (@(posedge clk) disable iff (!rst_n) header_issued |-> !header_in_flight)
  else begin
    failures++;
    $error("descriptor issued for an operation already in flight");
  end

  // DIE RULES
  // The class is fixed from the lists and the GC share as they were a cycle earlier, so the order
  // rules are checked against that copy.
  logic [DIES*CLASSES-1:0] nonempty_q;
  logic [3:0] gc_share_q;
  logic [CLASSES-1:0] dequeue_lists;
  logic [CLASSES-1:0] dequeue_lists_before;
  logic reads_before;
  logic gc_work_before;
  logic [DIES-1:0] last_read_gc_q;  // the last host or GC read served on the die was a GC read

  always_ff @(posedge clk) begin
    nonempty_q <= nonempty;
    gc_share_q <= gc_share;
  end

  assign dequeue_lists = nonempty[dequeue_die*CLASSES+:CLASSES];
  assign dequeue_lists_before = nonempty_q[dequeue_die*CLASSES+:CLASSES];
  assign reads_before = dequeue_lists_before[SCHED_MAP_READ] ||
      dequeue_lists_before[SCHED_HOST_READ] || dequeue_lists_before[SCHED_GC_READ];
  assign gc_work_before = dequeue_lists_before[SCHED_GC_PROGRAM] ||
      dequeue_lists_before[SCHED_ERASE];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_read_gc_q <= '1;
    end else if (dequeue_valid && (dequeue_class inside {SCHED_HOST_READ, SCHED_GC_READ})) begin
      last_read_gc_q[dequeue_die] <= dequeue_class == SCHED_GC_READ;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) pick_fire |-> pick_outstanding < cfg.die_cap)
  else begin
    failures++;
    $error("die issued past its cap");
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      dequeue_valid && (dequeue_class inside {
      SCHED_MAP_PROGRAM, SCHED_HOST_PROGRAM, SCHED_GC_PROGRAM, SCHED_ERASE}) |-> !reads_before)
  else begin
    failures++;
    $error("program or erase issued while a read waits on the same die");
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      dequeue_valid && (dequeue_class inside {SCHED_HOST_READ, SCHED_GC_READ}) |->
      !dequeue_lists_before[SCHED_MAP_READ])
  else begin
    failures++;
    $error("host or GC read issued ahead of a map read on the same die");
  end

  // Host and GC reads take turns on a die while both wait
  assert property (@(posedge clk) disable iff (!rst_n)
      dequeue_valid && (dequeue_class == SCHED_HOST_READ) && dequeue_lists_before[SCHED_GC_READ]
      |-> last_read_gc_q[dequeue_die])
  else begin
    failures++;
    $error("host read served twice in a row while a GC read waits");
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      dequeue_valid && (dequeue_class == SCHED_GC_READ) && dequeue_lists_before[SCHED_HOST_READ]
      |-> !last_read_gc_q[dequeue_die])
  else begin
    failures++;
    $error("GC read served twice in a row while a host read waits");
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      dequeue_valid && (dequeue_class inside {SCHED_HOST_PROGRAM, SCHED_GC_PROGRAM, SCHED_ERASE})
      |-> !dequeue_lists_before[SCHED_MAP_PROGRAM])
  else begin
    failures++;
    $error("host or GC program issued ahead of a map program on the same die");
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      dequeue_valid && (dequeue_class == SCHED_GC_PROGRAM) |-> !dequeue_lists_before[SCHED_ERASE])
  else begin
    failures++;
    $error("GC program issued ahead of an erase on the same die");
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      dequeue_valid && (dequeue_class == SCHED_HOST_PROGRAM) && gc_work_before |-> gc_share_q != 8)
  else begin
    failures++;
    $error("host program issued at the critical watermark while GC work waits");
  end

  assert property (@(posedge clk) disable iff (!rst_n) gc_share inside {4'd2, 4'd4, 4'd6, 4'd8})
  else begin
    failures++;
    $error("GC share outside its four levels");
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      dequeue_valid |-> dequeue_lists[dequeue_class])
  else begin
    failures++;
    $error("dequeue from an empty list");
  end

  // BUFFER BOUNDS
  assert property (@(posedge clk) disable iff (!rst_n) build_push |-> build_room)
  else begin
    failures++;
    $error("block request FIFO overflow");
  end

  assert property (@(posedge clk) disable iff (!rst_n) read_push |-> read_room)
  else begin
    failures++;
    $error("ready read FIFO overflow");
  end

  assert property (@(posedge clk) disable iff (!rst_n) program_push |-> program_room)
  else begin
    failures++;
    $error("program slot overwritten");
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_sched_beat_valid |-> beat_matched && !beat_overflow)
  else begin
    failures++;
    $error("slot beat for no waiting program");
  end

  // PROGRAM ORDER
  assert property (@(posedge clk) disable iff (!rst_n)
      dequeue_valid && (dequeue_class inside {SCHED_MAP_PROGRAM, SCHED_HOST_PROGRAM,
      SCHED_GC_PROGRAM}) |-> !program_lookup[dequeue_die])
  else begin
    failures++;
    $error("program of die %0d dequeued while its previous block lookup is open", dequeue_die);
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      program_built |-> program_lookup[program_built_die])
  else begin
    failures++;
    $error("program of die %0d built with no block lookup open", program_built_die);
  end

  // STREAM FRAMING
  logic packet_open_q;
  fw_hdr_t stream_header;
  int unsigned beats_left_q;

  assign stream_header = fw_hdr_t'(m_fw_tdata);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_open_q <= 1'b0;
      beats_left_q  <= 0;
    end else if (m_fw_tvalid && m_fw_tready) begin
      if (!packet_open_q) begin
        packet_open_q <= !m_fw_tlast;
        beats_left_q  <= (stream_header.op == FW_PROGRAM) ? BEATS : 0;
      end else begin
        packet_open_q <= !m_fw_tlast;
        beats_left_q  <= beats_left_q - 1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      m_fw_tvalid && !packet_open_q |-> (stream_header.op == FW_PROGRAM) ? !m_fw_tlast : m_fw_tlast)
  else begin
    failures++;
    $error("descriptor header with the wrong tlast");
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      m_fw_tvalid && !packet_open_q && (stream_header.op == FW_ERASE) |->
      stream_header.page == '0 && stream_header.plane_mask != '0 &&
      (stream_header.block[0] == '0 || stream_header.plane_mask[0]) &&
      (stream_header.block[1] == '0 || stream_header.plane_mask[1]) &&
      (stream_header.block[2] == '0 || stream_header.plane_mask[2]) &&
      (stream_header.block[3] == '0 || stream_header.plane_mask[3]))
  else begin
    failures++;
    $error("erase descriptor names a block outside its plane mask");
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      m_fw_tvalid && packet_open_q |-> m_fw_tlast == (beats_left_q == 1))
  else begin
    failures++;
    $error("program slot beats with the wrong tlast");
  end

endmodule
