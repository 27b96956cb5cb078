// Flash status intake and routing of each completion to the unit that asked for it.
module mm_sched_route
  import mm_pkg::*;
#(
    parameter int unsigned DIES = MM_CHANNELS * MM_WAYS,
    parameter int unsigned CONTEXTS = 1024,
    localparam int unsigned DIE_INDEX_W = (DIES > 1) ? $clog2(DIES) : 1,
    localparam int unsigned CONTEXT_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    input  logic         s_fs_tvalid,
    output logic         s_fs_tready,
    input  logic [127:0] s_fs_tdata,

    // Contexts of dequeued and issued operations
    input logic                         route_write,
    input logic         [CONTEXT_W-1:0] route_write_context,
    input sched_route_t                 route_write_entry,
    input logic                         header_issued,
    input op_id_t                       header_op_id,
    input logic                         read_issued,

    // Released contexts
    output logic                   context_free,
    output logic [  CONTEXT_W-1:0] context_free_index,
    output logic                   route_done,
    output logic [DIE_INDEX_W-1:0] route_done_die,

    output logic             sched_cmd_read_done_valid,
    output flash_read_done_t sched_cmd_read_done,
    output logic             sched_mshr_read_done_valid,
    output flash_read_done_t sched_mshr_read_done,
    output logic             sched_gc_read_done_valid,
    output flash_read_done_t sched_gc_read_done,
    output logic             sched_gc_erase_done_valid,
    output erase_done_t      sched_gc_erase_done,
    output logic             sched_alloc_prog_done_valid,
    output prog_done_t       sched_alloc_prog_done,
    output stat_t            sched_csr_stat,
    output irq_event_t       sched_csr_irq
);

  typedef logic [CONTEXT_W-1:0] context_t;

  logic [CONTEXTS-1:0] in_flight_q;

  // STATUS INTAKE
  // verilator lint_off UNUSEDSIGNAL
  fs_desc_t status_desc;  // reserved bits ignored
  // verilator lint_on UNUSEDSIGNAL
  logic status_fire;
  logic status_in_range;
  logic status_known;
  context_t status_context;
  sched_route_t route_rd_data;

  assign s_fs_tready     = init_done;
  assign status_desc     = fs_desc_t'(s_fs_tdata);
  assign status_fire     = s_fs_tvalid && s_fs_tready;
  assign status_context  = status_desc.op_id[CONTEXT_W-1:0];
  assign status_in_range = (32'(status_desc.op_id) >> CONTEXT_W) == 0;
  assign status_known    = status_fire && status_in_range && in_flight_q[status_context];

  mm_ram_1r1w #(
      .DEPTH(CONTEXTS),
      .WIDTH($bits(sched_route_t))
  ) u_route_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (status_known),
      .rd_addr(status_context),
      .rd_data(route_rd_data),
      .wr_en  (route_write),
      .wr_addr(route_write_context),
      .wr_data(route_write_entry)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= '0;
    end else begin
      for (int context_index = 0; context_index < CONTEXTS; context_index++) begin
        if (header_issued && (header_op_id == op_id_t'(context_index))) begin
          in_flight_q[context_index] <= 1'b1;
        end else if (status_known && (status_context == CONTEXT_W'(context_index))) begin
          in_flight_q[context_index] <= 1'b0;
        end
      end
    end
  end

  // STATUS ROUTING
  logic route_valid_q;
  context_t route_context_q;
  fs_status_e route_status_q;
  logic [3:0] route_fail_mask_q;
  token_t route_token_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      route_valid_q <= 1'b0;
    end else begin
      route_valid_q <= status_known;
    end
  end

  always_ff @(posedge clk) begin
    if (status_known) begin
      route_context_q   <= status_context;
      route_status_q    <= status_desc.status;
      route_fail_mask_q <= status_desc.fail_mask;
      route_token_q     <= status_desc.token;
    end
  end

  assign context_free       = route_valid_q;
  assign context_free_index = route_context_q;
  assign route_done         = route_valid_q;
  assign route_done_die     = route_rd_data.die[DIE_INDEX_W-1:0];

  // COMPLETIONS
  logic cmd_done_valid_q;
  logic mshr_done_valid_q;
  logic prog_done_valid_q;
  logic gc_read_done_valid_q;
  logic erase_done_valid_q;
  flash_read_done_t read_done_q;
  prog_done_t prog_done_q;
  erase_done_t erase_done_q;
  logic program_fail_q;
  logic erase_fail_q;
  logic flash_read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_done_valid_q  <= 1'b0;
      mshr_done_valid_q <= 1'b0;
      prog_done_valid_q <= 1'b0;
      program_fail_q    <= 1'b0;
      erase_fail_q      <= 1'b0;
      flash_read_q      <= 1'b0;
    end else begin
      cmd_done_valid_q <= route_valid_q && (route_rd_data.op_class == SCHED_HOST_READ);
      mshr_done_valid_q <= route_valid_q && (route_rd_data.op_class == SCHED_MAP_READ);
      prog_done_valid_q <= route_valid_q && (route_rd_data.op_class inside {
          SCHED_MAP_PROGRAM, SCHED_HOST_PROGRAM, SCHED_GC_PROGRAM});
      program_fail_q <= route_valid_q && (route_status_q == FS_PROGRAM_FAIL);
      erase_fail_q <= route_valid_q && (route_status_q == FS_ERASE_FAIL);
      flash_read_q <= read_issued;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gc_read_done_valid_q <= 1'b0;
      erase_done_valid_q   <= 1'b0;
    end else begin
      gc_read_done_valid_q <= route_valid_q && (route_rd_data.op_class == SCHED_GC_READ);
      erase_done_valid_q   <= route_valid_q && (route_rd_data.op_class == SCHED_ERASE);
    end
  end

  always_ff @(posedge clk) begin
    if (route_valid_q) begin
      read_done_q.ctx       <= route_rd_data.ctx;
      read_done_q.status    <= route_status_q;
      read_done_q.token     <= route_token_q;
      prog_done_q.prog      <= route_rd_data.ctx[MM_PROG_W-1:0];
      prog_done_q.status    <= route_status_q;
      prog_done_q.fail_mask <= route_fail_mask_q;
    end
  end

  always_ff @(posedge clk) begin
    if (route_valid_q) begin
      erase_done_q.ctx       <= route_rd_data.ctx;
      erase_done_q.status    <= route_status_q;
      erase_done_q.fail_mask <= route_fail_mask_q;
    end
  end

  assign sched_cmd_read_done_valid   = cmd_done_valid_q;
  assign sched_cmd_read_done         = read_done_q;
  assign sched_mshr_read_done_valid  = mshr_done_valid_q;
  assign sched_mshr_read_done        = read_done_q;
  assign sched_gc_read_done_valid    = gc_read_done_valid_q;
  assign sched_gc_read_done          = read_done_q;
  assign sched_gc_erase_done_valid   = erase_done_valid_q;
  assign sched_gc_erase_done         = erase_done_q;
  assign sched_alloc_prog_done_valid = prog_done_valid_q;
  assign sched_alloc_prog_done       = prog_done_q;

  // STATISTICS AND INTERRUPTS
  always_comb begin
    sched_csr_stat             = '0;
    sched_csr_stat.flash_read  = flash_read_q;
    sched_csr_irq              = '0;
    sched_csr_irq.program_fail = program_fail_q;
    sched_csr_irq.erase_fail   = erase_fail_q;
  end

endmodule
