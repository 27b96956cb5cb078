// Answers of served directory updates, held until their entry writes are acknowledged.
module mm_gtd_answer
  import mm_pkg::*;
#(
    parameter int unsigned ANSWERS = 16,  // served updates waiting for their write
    parameter int unsigned UPDATES = 16,  // updates between acceptance and their done pulse
    parameter int unsigned PENDING = MM_READS_GTD,
    localparam int unsigned ANSWER_W = $clog2(ANSWERS),
    localparam int unsigned UPDATE_W = $clog2(UPDATES),
    localparam int unsigned PENDING_W = $clog2(PENDING),
    localparam int unsigned WRITE_COUNT_W = $clog2(ANSWERS + 1)
) (
    input logic clk,
    input logic rst_n,

    // SERVED UPDATES
    input logic                   served_valid,
    input logic                   served_write,     // clear for a relocation that lost its swap
    input logic                   served_relocate,
    input logic                   served_lost,
    input logic   [ UPDATE_W-1:0] served_order,
    input mpn_t                   served_mpn,
    input cslot_t                 served_cslot,
    input ppa_t                   served_ppa,
    input frame_t                 served_frame,
    input logic                   served_cas_ok,
    input logic   [PENDING_W-1:0] served_entry,     // pending line whose AXI id the write takes

    // WRITE RESPONSES OF PENDING LINES
    input  logic                     b_valid,
    input  logic [    PENDING_W-1:0] b_id,
    output logic [WRITE_COUNT_W-1:0] writes_total,

    // UPDATE PLACES
    input  logic                update_issue,
    output logic [UPDATE_W-1:0] order_tail,
    output logic                update_room,

    // DONE PULSES
    output logic          gtd_alloc_update_done_valid,
    output logic          gtd_mshr_wb_done_valid,
    output map_wb_done_t  gtd_mshr_wb_done,
    output logic          gtd_gc_done_valid,
    output gc_page_done_t gtd_gc_done
);

  typedef struct packed {
    logic relocate;
    logic lost;
    logic [UPDATE_W-1:0] order;
    mpn_t mpn;
    cslot_t cslot;
    ppa_t ppa;
    frame_t frame;
    logic cas_ok;
  } answer_t;

  // WRITE ANSWERS
  // A served update keeps its answer here until the DRAM has acknowledged its entry write, so a
  // later reader of the DRAM directory finds it. Answers leave in the order they were served. A
  // relocation that lost its swap writes nothing and is acknowledged at once.
  logic [ANSWER_W-1:0] answer_tail_q;
  logic [ANSWER_W-1:0] answer_head_q;
  logic [ANSWERS-1:0] answer_acked_q;
  logic answer_retire;
  logic [WRITE_COUNT_W-1:0] writes_total_q;
  logic [ANSWER_W-1:0] answer_rd_addr;
  answer_t answer_in;
  answer_t answer_rd_data;
  answer_t answer_head;
  logic answer_bypass_q;
  answer_t answer_bypass_data_q;
  logic [PENDING_W-1:0] answer_entry_q[ANSWERS];
  logic [ANSWERS-1:0] b_match;
  logic [ANSWERS-1:0] b_match_rotated;
  logic [ANSWERS-1:0] unused_b_onehot;
  logic unused_b_match_any;
  logic [ANSWER_W-1:0] b_match_offset;
  logic [ANSWER_W-1:0] b_answer;

  // Entry writes of one line share its AXI ID, so the DRAM keeps them in order and its responses
  // come back in that order. A response therefore acknowledges the oldest answer of its line that
  // is still waiting.
  always_comb begin
    for (int a = 0; a < ANSWERS; a++) begin
      b_match[a] = !answer_acked_q[a] && answer_entry_q[a] == b_id &&
          32'(ANSWER_W'(ANSWER_W'(a) - answer_head_q)) < 32'(writes_total_q);
    end
  end

  assign b_match_rotated = (b_match >> answer_head_q) | (b_match << (ANSWERS - 32'(answer_head_q)));

  mm_prio_enc #(
      .WIDTH(ANSWERS)
  ) u_b_enc (
      .request(b_match_rotated),
      .valid  (unused_b_match_any),
      .index  (b_match_offset),
      .onehot (unused_b_onehot)
  );

  assign b_answer = b_match_offset + answer_head_q;

  assign answer_in = '{
          relocate: served_relocate,
          lost: served_lost,
          order: served_order,
          mpn: served_mpn,
          cslot: served_cslot,
          ppa: served_ppa,
          frame: served_frame,
          cas_ok: served_cas_ok
      };

  assign answer_retire = writes_total_q != '0 && answer_acked_q[answer_head_q];
  assign answer_rd_addr = answer_retire ? answer_head_q + ANSWER_W'(1) : answer_head_q;

  mm_ram_1r1w #(
      .DEPTH(ANSWERS),
      .WIDTH($bits(answer_t))
  ) u_answer_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (1'b1),
      .rd_addr(answer_rd_addr),
      .rd_data(answer_rd_data),
      .wr_en  (served_valid),
      .wr_addr(answer_tail_q),
      .wr_data(answer_in)
  );

  // The RAM returns the old word when the head is written in the cycle it is read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_bypass_q <= 1'b0;
    end else begin
      answer_bypass_q <= served_valid && answer_tail_q == answer_rd_addr;
    end
  end

  always_ff @(posedge clk) begin
    if (served_valid) begin
      answer_bypass_data_q <= answer_in;
      answer_entry_q[answer_tail_q] <= served_entry;
    end
  end

  assign answer_head = answer_bypass_q ? answer_bypass_data_q : answer_rd_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_tail_q  <= '0;
      answer_head_q  <= '0;
      answer_acked_q <= '0;
    end else begin
      if (served_valid) begin
        answer_tail_q <= answer_tail_q + ANSWER_W'(1);
      end
      if (answer_retire) begin
        answer_head_q <= answer_head_q + ANSWER_W'(1);
      end
      for (int a = 0; a < ANSWERS; a++) begin
        if (served_valid && answer_tail_q == ANSWER_W'(a)) begin
          answer_acked_q[a] <= !served_write;
        end else if (b_valid && b_answer == ANSWER_W'(a)) begin
          answer_acked_q[a] <= 1'b1;
        end else if (answer_retire && answer_head_q == ANSWER_W'(a)) begin
          answer_acked_q[a] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_total_q <= '0;
    end else if (served_valid != answer_retire) begin
      writes_total_q <= served_valid ? writes_total_q + WRITE_COUNT_W'(1) :
          writes_total_q - WRITE_COUNT_W'(1);
    end
  end


  // UPDATE ORDER
  // Updates finish out of order when one waits for its line, so each takes a place in acceptance
  // order and the done pulses leave from the head. A place is taken only while one is free.
  logic [UPDATE_W-1:0] order_tail_q;
  logic [UPDATE_W-1:0] order_head_q;
  logic [UPDATE_W:0] order_count_q;
  logic [UPDATES-1:0] order_done_q;
  logic order_retire;

  assign update_room  = 32'(order_count_q) < UPDATES;
  assign order_retire = order_done_q[order_head_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_tail_q <= '0;
      order_head_q <= '0;
      order_count_q <= '0;
      order_done_q <= '0;
      gtd_alloc_update_done_valid <= 1'b0;
    end else begin
      if (update_issue) begin
        order_tail_q <= order_tail_q + UPDATE_W'(1);
      end
      if (order_retire) begin
        order_head_q <= order_head_q + UPDATE_W'(1);
      end
      if (update_issue != order_retire) begin
        order_count_q <= update_issue ? order_count_q + (UPDATE_W + 1)'(1) :
            order_count_q - (UPDATE_W + 1)'(1);
      end
      for (int u = 0; u < UPDATES; u++) begin
        if (answer_retire && !answer_head.lost && answer_head.order == UPDATE_W'(u)) begin
          order_done_q[u] <= 1'b1;
        end else if (order_retire && order_head_q == UPDATE_W'(u)) begin
          order_done_q[u] <= 1'b0;
        end
      end
      gtd_alloc_update_done_valid <= order_retire;
    end
  end


  assign writes_total = writes_total_q;
  assign order_tail   = order_tail_q;

  // DONE PULSES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gtd_mshr_wb_done_valid <= 1'b0;
      gtd_gc_done_valid <= 1'b0;
    end else begin
      gtd_mshr_wb_done_valid <= answer_retire && !answer_head.relocate;
      gtd_gc_done_valid <= answer_retire && answer_head.relocate;
    end
  end

  always_ff @(posedge clk) begin
    if (answer_retire) begin
      gtd_gc_done.map <= 1'b1;
      gtd_gc_done.frame <= answer_head.frame;
      gtd_gc_done.cas_ok <= answer_head.cas_ok;
      gtd_mshr_wb_done.mpn <= answer_head.mpn;
      gtd_mshr_wb_done.cslot <= answer_head.cslot;
      gtd_mshr_wb_done.ppa <= answer_head.ppa;
    end
  end

endmodule
