// Write-back of every dirty map-cache page on request, by a sweep over the tag sets.
module mm_mshr_flush
  import mm_pkg::*;
#(
    parameter  int unsigned SETS  = MM_CACHE_SLOTS / MM_CACHE_WAYS,
    localparam int unsigned SET_W = mm_log2(SETS)
) (
    input logic clk,
    input logic rst_n,

    output logic init_done,

    // REQUEST
    input  logic ckpt_mshr_flush_valid,
    output logic ckpt_mshr_flush_ready,
    output logic mshr_ckpt_flush_done_valid,

    // TAG EVENTS
    input logic       xlt_mshr_sweep_valid,
    input map_sweep_t xlt_mshr_sweep,
    input logic       xlt_mshr_wb_valid,
    input cslot_t     xlt_mshr_wb_cslot,

    // VISITS
    output logic             visit_valid,
    output logic [SET_W-1:0] visit_set,
    input  logic             visit_accept
);

  localparam int unsigned WAYS = MM_CACHE_WAYS;
  localparam int unsigned WAY_W = MM_CWAY_W;
  localparam int unsigned VISIT_GAP = 4;  // cycles between visits, so requests keep most slots
  localparam int unsigned GAP_W = $clog2(VISIT_GAP);
  localparam int unsigned COUNT_W = $clog2(SETS * WAYS + 1);
  localparam int unsigned OUTSTANDING_W = 8;

  // What each way still owes the flush
  typedef enum logic [1:0] {
    OWE_NOTHING = 2'd0,
    OWE_START   = 2'd1,  // a write-back has to start, then finish
    OWE_DONE    = 2'd2,  // the write-back in flight has to finish
    OWE_AGAIN   = 2'd3   // the write-back in flight, then another one
  } owe_e;

  typedef struct packed {
    logic queued;  // the set waits for a revisit
    owe_e [WAYS-1:0] owe;
  } flush_row_t;

  typedef struct packed {
    logic visit;
    logic done;
    logic start;
    logic [SET_W-1:0] set;
    logic [WAY_W-1:0] start_way;
    logic [WAY_W-1:0] done_way;
    logic [WAYS-1:0] dirty;
    logic [WAYS-1:0] writing;
  } event_t;

  typedef enum logic [1:0] {
    FLUSH_IDLE  = 2'd0,
    FLUSH_SWEEP = 2'd1,
    FLUSH_DONE  = 2'd2
  } flush_state_e;

  // SIGNALS
  logic                             clear_q;
  logic         [        SET_W-1:0] clear_set_q;
  flush_state_e                     state_q;
  logic         [        SET_W-1:0] next_set_q;
  logic                             all_issued_q;
  logic         [        GAP_W-1:0] gap_q;
  logic         [OUTSTANDING_W-1:0] outstanding_q;
  logic         [      COUNT_W-1:0] pending_q;
  logic         [          SET_W:0] queued_count_q;

  logic                             event_valid;
  event_t                           event_in;
  logic                             event_valid_q;
  event_t                           event_q;
  flush_row_t                       read_row;
  flush_row_t                       old_row;
  flush_row_t                       new_row;
  logic                             last_valid_q;
  logic         [        SET_W-1:0] last_set_q;
  flush_row_t                       last_row_q;
  logic                             older_valid_q;
  logic         [        SET_W-1:0] older_set_q;
  flush_row_t                       older_row_q;
  logic         [          WAY_W:0] marked;
  logic                             cleared;
  logic                             owes_start;
  logic                             queued_before;
  logic                             push;

  logic                             row_wr_en;
  logic         [        SET_W-1:0] row_wr_addr;
  flush_row_t                       row_wr_data;

  logic                             revisit_valid;
  logic         [        SET_W-1:0] revisit_set;
  logic                             revisit_pop;
  logic                             unused_revisit_ready;
  logic                             visit_arrived;
  logic                             finished;
  logic                             unused_fields;

  // ROW CLEAR
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q     <= 1'b1;
      clear_set_q <= '0;
    end else if (clear_q) begin
      clear_set_q <= clear_set_q + SET_W'(1);
      if (clear_set_q == SET_W'(SETS - 1)) begin
        clear_q <= 1'b0;
      end
    end
  end

  assign init_done = !clear_q;

  // EVENTS
  // A visit and the write-back it starts arrive together and name the same set
  assign visit_arrived = xlt_mshr_sweep_valid && !xlt_mshr_sweep.done;
  assign event_valid = xlt_mshr_sweep_valid || xlt_mshr_wb_valid;

  always_comb begin
    event_in           = '0;
    event_in.visit     = visit_arrived;
    event_in.done      = xlt_mshr_sweep_valid && xlt_mshr_sweep.done;
    event_in.start     = xlt_mshr_wb_valid;
    event_in.set       = xlt_mshr_wb_cslot[WAY_W+:SET_W];
    event_in.start_way = xlt_mshr_wb_cslot[WAY_W-1:0];
    event_in.done_way  = xlt_mshr_sweep.cslot[WAY_W-1:0];
    event_in.dirty     = xlt_mshr_sweep.dirty;
    event_in.writing   = xlt_mshr_sweep.writing;
    if (xlt_mshr_sweep_valid) begin
      event_in.set = xlt_mshr_sweep.cslot[WAY_W+:SET_W];
    end
  end

  // Cache slots are numbered for the largest cache
  assign unused_fields = ^{xlt_mshr_wb_cslot, xlt_mshr_sweep.cslot};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid_q <= 1'b0;
      last_valid_q  <= 1'b0;
      older_valid_q <= 1'b0;
    end else begin
      event_valid_q <= event_valid;
      last_valid_q  <= event_valid_q;
      older_valid_q <= last_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (event_valid) begin
      event_q <= event_in;
    end
    if (event_valid_q) begin
      last_set_q <= event_q.set;
      last_row_q <= new_row;
    end
    if (last_valid_q) begin
      older_set_q <= last_set_q;
      older_row_q <= last_row_q;
    end
  end

  mm_ram_1r1w #(
      .DEPTH(SETS),
      .WIDTH($bits(flush_row_t))
  ) u_rows (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (event_valid),
      .rd_addr(event_in.set),
      .rd_data(read_row),
      .wr_en  (row_wr_en),
      .wr_addr(row_wr_addr),
      .wr_data(row_wr_data)
  );

  // ROW UPDATE
  // A row is written one cycle after its update, from the forward register, because the write data
  // fans out to every RAM tile. The read of a row therefore misses the writes of the two events
  // before it, and both are forwarded, the later one first.
  always_comb begin
    old_row = read_row;
    if (older_valid_q && older_set_q == event_q.set) begin
      old_row = older_row_q;
    end
    if (last_valid_q && last_set_q == event_q.set) begin
      old_row = last_row_q;
    end
  end

  always_comb begin
    new_row = old_row;
    marked  = '0;
    cleared = 1'b0;
    for (int way = 0; way < WAYS; way++) begin
      // First visit of the set in this flush
      if (event_q.visit && !old_row.queued && (event_q.dirty[way] || event_q.writing[way])) begin
        marked = marked + (WAY_W + 1)'(1);
        if (event_q.writing[way]) begin
          new_row.owe[way] = event_q.dirty[way] ? OWE_AGAIN : OWE_DONE;
        end else begin
          new_row.owe[way] = OWE_START;
        end
      end
      if (event_q.start && event_q.start_way == WAY_W'(way) && new_row.owe[way] == OWE_START) begin
        new_row.owe[way] = OWE_DONE;
      end
      if (event_q.done && event_q.done_way == WAY_W'(way)) begin
        if (old_row.owe[way] == OWE_DONE) begin
          new_row.owe[way] = OWE_NOTHING;
          cleared = 1'b1;
        end else if (old_row.owe[way] == OWE_AGAIN) begin
          new_row.owe[way] = OWE_START;
        end
      end
    end

    // A visit takes the set off the revisit queue, and a set that still owes a start goes back on
    owes_start = 1'b0;
    for (int way = 0; way < WAYS; way++) begin
      owes_start = owes_start || new_row.owe[way] == OWE_START;
    end
    queued_before = old_row.queued && !event_q.visit;
    push = event_valid_q && owes_start && !queued_before;
    new_row.queued = queued_before || push;
  end

  always_comb begin
    row_wr_en   = last_valid_q;
    row_wr_addr = last_set_q;
    row_wr_data = last_row_q;
    if (clear_q) begin
      row_wr_en   = 1'b1;
      row_wr_addr = clear_set_q;
      row_wr_data = '0;
    end
  end

  // REVISITS
  mm_mshr_queue #(
      .WIDTH(SET_W),
      .DEPTH(SETS)
  ) u_revisit_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (unused_revisit_ready),
      .in_data  (event_q.set),
      .out_valid(revisit_valid),
      .out_ready(revisit_pop),
      .out_data (revisit_set)
  );

  // VISIT ISSUE
  // Revisits go first, because only they start write-backs that an earlier visit could not
  assign visit_valid = state_q == FLUSH_SWEEP && gap_q == '0 && (revisit_valid || !all_issued_q);
  assign visit_set = revisit_valid ? revisit_set : next_set_q;
  assign revisit_pop = visit_accept && revisit_valid;

  assign finished = state_q == FLUSH_SWEEP && all_issued_q && outstanding_q == '0 &&
      !event_valid_q && queued_count_q == '0 && pending_q == '0;

  assign ckpt_mshr_flush_ready = state_q == FLUSH_IDLE && !clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q                    <= FLUSH_IDLE;
      next_set_q                 <= '0;
      all_issued_q               <= 1'b0;
      gap_q                      <= '0;
      mshr_ckpt_flush_done_valid <= 1'b0;
    end else begin
      mshr_ckpt_flush_done_valid <= 1'b0;
      if (visit_accept) begin
        gap_q <= GAP_W'(VISIT_GAP - 1);
      end else if (gap_q != '0) begin
        gap_q <= gap_q - GAP_W'(1);
      end
      unique case (state_q)
        FLUSH_IDLE: begin
          if (ckpt_mshr_flush_valid && ckpt_mshr_flush_ready) begin
            state_q      <= FLUSH_SWEEP;
            next_set_q   <= '0;
            all_issued_q <= 1'b0;
          end
        end
        FLUSH_SWEEP: begin
          if (visit_accept && !revisit_valid) begin
            next_set_q <= next_set_q + SET_W'(1);
            if (next_set_q == SET_W'(SETS - 1)) begin
              all_issued_q <= 1'b1;
            end
          end
          if (finished) begin
            state_q <= FLUSH_DONE;
          end
        end
        default: begin
          state_q                    <= FLUSH_IDLE;
          mshr_ckpt_flush_done_valid <= 1'b1;
        end
      endcase
    end
  end

  // COUNTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q  <= '0;
      pending_q      <= '0;
      queued_count_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + OUTSTANDING_W'(visit_accept) - OUTSTANDING_W'(visit_arrived);
      if (event_valid_q) begin
        pending_q <= pending_q + COUNT_W'(marked) - COUNT_W'(cleared);
      end
      queued_count_q <= queued_count_q + (SET_W + 1)'(push) - (SET_W + 1)'(revisit_pop);
    end
  end

endmodule
