// Directory entry writes behind their journal records, and the directory format.
module mm_gtd_write
  import mm_pkg::*;
#(
    parameter int unsigned DIR_LINES = 1,
    parameter int unsigned LAST_LINE_ENTRIES = 8,
    parameter int unsigned WRITE_QUEUE = 16,
    parameter logic [MM_DRAM_LID_W-1:0] FORMAT_ID = '0,
    parameter int unsigned WRITE_IDS = 1,  // entry writes take ids below this, the format none
    localparam int unsigned LINE_ENTRIES = MM_DRAM_DATA_W / MM_ENTRY_W,
    localparam int unsigned WORD_W = $clog2(LINE_ENTRIES),
    localparam int unsigned COUNT_W = $clog2(WRITE_QUEUE + 1)
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [MM_DRAM_ADDR_W-1:0] dir_base,

    // ENTRY WRITES
    input logic push_valid,
    output logic push_ready,
    input logic [MM_DRAM_LID_W-1:0] push_id,
    input logic [MM_DRAM_ADDR_W-1:0] push_addr,
    input logic [WORD_W-1:0] push_word,
    input ppa_t push_ppa,
    input logic push_record,  // the write waits for the acknowledge of event
    input journal_event_t push_event,
    output logic [COUNT_W-1:0] count,

    // WRITE FENCE
    input  logic fence,
    output logic fenced, // the writes of every record acknowledged before the fence are answered

    // FORMAT
    input logic init_done,
    input logic csr_gtd_format,
    input logic pipeline_drained,  // no request, line or answer is left in the directory
    output logic format_busy,
    output logic format_clear,  // the tags are cleared and the fill starts
    output logic gtd_csr_format_done,

    // JOURNAL
    output logic           gtd_ckpt_event_valid,
    input  logic           gtd_ckpt_event_ready,
    output journal_event_t gtd_ckpt_event,
    input  logic           ckpt_gtd_event_ack,

    // DRAM WRITES
    output logic    gtd_dram_aw_valid,
    input  logic    gtd_dram_aw_ready,
    output dram_a_t gtd_dram_aw,
    output logic    gtd_dram_w_valid,
    input  logic    gtd_dram_w_ready,
    output dram_w_t gtd_dram_w,
    input  logic    dram_gtd_b_valid,
    input  dram_b_t dram_gtd_b
);

  localparam logic [MM_ENTRY_W-1:0] UNMAPPED_WORD = {1'b0, MM_PPA_UNMAPPED};

  typedef struct packed {
    logic [MM_DRAM_LID_W-1:0] id;
    logic [MM_DRAM_ADDR_W-1:0] addr;
    logic [WORD_W-1:0] word;
    ppa_t ppa;
    logic record;
  } write_t;

  // Open primitive outputs
  // verilator lint_off UNUSEDSIGNAL
  logic write_almost_full;
  logic event_in_ready;
  logic [COUNT_W-1:0] event_count;
  logic event_almost_full;
  logic unused_format_ready;
  logic unused_format_busy;
  // verilator lint_on UNUSEDSIGNAL

  // WRITE QUEUE
  // Only the four bytes of the entry are written, so writes to one line may land in any order.
  write_t write_in;
  logic head_valid;
  write_t head;
  logic pop;

  assign write_in = '{
          id: push_id,
          addr: push_addr,
          word: push_word,
          ppa: push_ppa,
          record: push_record
      };

  mm_fifo #(
      .WIDTH($bits(write_t)),
      .DEPTH(WRITE_QUEUE)
  ) u_write_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (push_valid),
      .in_ready   (push_ready),
      .in_data    (write_in),
      .out_valid  (head_valid),
      .out_ready  (pop),
      .out_data   (head),
      .count      (count),
      .almost_full(write_almost_full)
  );

  // JOURNAL RECORDS
  // Every record has its write in the queue until the acknowledge, so the record queue, as deep
  // as the write queue, is never full. Acknowledges come in record order, which is write order.
  logic               ack_q;
  logic [COUNT_W-1:0] acks_q;
  logic               head_cleared;

  mm_fifo #(
      .WIDTH($bits(journal_event_t)),
      .DEPTH(WRITE_QUEUE)
  ) u_event_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (push_valid && push_record),
      .in_ready   (event_in_ready),
      .in_data    (push_event),
      .out_valid  (gtd_ckpt_event_valid),
      .out_ready  (gtd_ckpt_event_ready),
      .out_data   (gtd_ckpt_event),
      .count      (event_count),
      .almost_full(event_almost_full)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_q <= 1'b0;
    end else begin
      ack_q <= ckpt_gtd_event_ack;
    end
  end

  // The write-ahead rule: a journaled entry goes to DRAM only once its record is acknowledged
  assign head_cleared = !head.record || acks_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acks_q <= '0;
    end else if (ack_q != (pop && head.record)) begin
      acks_q <= ack_q ? acks_q + COUNT_W'(1) : acks_q - COUNT_W'(1);
    end
  end

  // FORMAT
  localparam int unsigned DIR_LINE_COUNT_W = $clog2(DIR_LINES + 1);
  localparam int unsigned DIR_LINE_W = (DIR_LINES > 1) ? $clog2(DIR_LINES) : 1;

  typedef enum logic [1:0] {
    FORMAT_IDLE,
    FORMAT_DRAIN,
    FORMAT_WAIT
  } format_state_e;

  format_state_e format_state_q;
  logic format_start;
  logic format_idle;
  logic format_done;

  assign format_start = csr_gtd_format && format_state_q == FORMAT_IDLE && init_done;
  assign format_busy  = format_state_q != FORMAT_IDLE;
  assign format_idle  = pipeline_drained && !head_valid;
  assign format_clear = format_state_q == FORMAT_DRAIN && format_idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      format_state_q <= FORMAT_IDLE;
    end else begin
      unique case (format_state_q)
        FORMAT_IDLE: begin
          if (format_start) begin
            format_state_q <= FORMAT_DRAIN;
          end
        end
        FORMAT_DRAIN: begin
          if (format_idle) begin
            format_state_q <= FORMAT_WAIT;
          end
        end
        FORMAT_WAIT: begin
          if (format_done) begin
            format_state_q <= FORMAT_IDLE;
          end
        end
        default: format_state_q <= FORMAT_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gtd_csr_format_done <= 1'b0;
    end else begin
      gtd_csr_format_done <= format_done;
    end
  end

  logic                     format_sending;
  logic    [DIR_LINE_W-1:0] format_line;
  logic                     format_aw_valid;
  dram_a_t                  format_address;
  logic                     format_w_valid;
  logic                     format_w_last;
  dram_w_t                  format_write;

  mm_burst_fill #(
      .MAX_BEATS(DIR_LINES)
  ) u_format_fill (
      .clk        (clk),
      .rst_n      (rst_n),
      .start_valid(format_clear),
      .start_ready(unused_format_ready),
      .start_base (dir_base),
      .start_beats(DIR_LINE_COUNT_W'(DIR_LINES)),
      .start_id   (FORMAT_ID),
      .busy       (unused_format_busy),
      .sending    (format_sending),
      .beat       (format_line),
      .done_valid (format_done),
      .done_ready (1'b1),
      .aw_valid   (format_aw_valid),
      .aw_ready   (gtd_dram_aw_ready),
      .aw         (format_address),
      .w_valid    (format_w_valid),
      .w_ready    (gtd_dram_w_ready),
      .w_last     (format_w_last),
      .b_valid    (dram_gtd_b_valid),
      .b_id       (dram_gtd_b.id)
  );

  // The last line holds fewer entries when the map page count is not a multiple of eight
  always_comb begin
    format_write.data = {LINE_ENTRIES{UNMAPPED_WORD}};
    format_write.strb = '1;
    if (format_line == DIR_LINE_W'(DIR_LINES - 1)) begin
      format_write.strb = MM_DRAM_STRB_W'({(LAST_LINE_ENTRIES * MM_ENTRY_W / 8) {1'b1}});
    end
    format_write.last = format_w_last;
  end

  // WRITE PORT
  logic write_valid;
  logic address_sent_q;
  logic data_sent_q;
  logic address_done;
  logic data_done;

  assign write_valid = head_valid && head_cleared;
  assign address_done = address_sent_q || (gtd_dram_aw_valid && gtd_dram_aw_ready);
  assign data_done = data_sent_q || (gtd_dram_w_valid && gtd_dram_w_ready);
  assign pop = write_valid && address_done && data_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      address_sent_q <= 1'b0;
      data_sent_q <= 1'b0;
    end else if (pop) begin
      address_sent_q <= 1'b0;
      data_sent_q <= 1'b0;
    end else begin
      address_sent_q <= address_done && write_valid;
      data_sent_q <= data_done && write_valid;
    end
  end

  always_comb begin
    if (format_sending) begin
      gtd_dram_aw_valid = format_aw_valid;
      gtd_dram_aw = format_address;
      gtd_dram_w_valid = format_w_valid;
      gtd_dram_w = format_write;
    end else begin
      gtd_dram_aw_valid = write_valid && !address_sent_q;
      gtd_dram_aw.id = head.id;
      gtd_dram_aw.addr = head.addr;
      gtd_dram_aw.len = '0;
      gtd_dram_w_valid = write_valid && !data_sent_q;
      gtd_dram_w.data = {LINE_ENTRIES{1'b0, head.ppa}};
      gtd_dram_w.strb = MM_DRAM_STRB_W'(4'hF) << (head.word * (MM_ENTRY_W / 8));
      gtd_dram_w.last = 1'b1;
    end
  end

  // WRITE FENCE
  // The acknowledged records still queued at a fence are the first record writes to leave, and the
  // answers of one id come back in order. So each of those writes, and each write already out at
  // the fence, is answered once its id has answered every write issued up to it.
  localparam int unsigned FLIGHT_W = 8;

  logic fence_q;
  logic [COUNT_W-1:0] fence_records_q;  // acknowledged record writes still queued
  logic [FLIGHT_W-1:0] id_flight_q[WRITE_IDS];
  logic [FLIGHT_W-1:0] id_flight_next[WRITE_IDS];
  logic [FLIGHT_W-1:0] id_owed_q[WRITE_IDS];  // answers of the id that the fence waits for
  logic [COUNT_W-1:0] acked_queued;
  logic fence_pop;
  logic owed_any;

  assign acked_queued = acks_q + COUNT_W'(ack_q);
  assign fence_pop = pop && head.record && (fence ? acked_queued != '0 : fence_records_q != '0);

  always_comb begin
    for (int id = 0; id < WRITE_IDS; id++) begin
      id_flight_next[id] = id_flight_q[id] +
          FLIGHT_W'(gtd_dram_aw_valid && gtd_dram_aw_ready &&
                    gtd_dram_aw.id == MM_DRAM_LID_W'(id)) -
          FLIGHT_W'(dram_gtd_b_valid && dram_gtd_b.id == MM_DRAM_LID_W'(id));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int id = 0; id < WRITE_IDS; id++) begin
        id_flight_q[id] <= '0;
        id_owed_q[id]   <= '0;
      end
    end else begin
      for (int id = 0; id < WRITE_IDS; id++) begin
        id_flight_q[id] <= id_flight_next[id];
        if (fence || (fence_pop && 32'(head.id) == id)) begin
          id_owed_q[id] <= id_flight_next[id];
        end else if (dram_gtd_b_valid && dram_gtd_b.id == MM_DRAM_LID_W'(id) &&
                     id_owed_q[id] != '0) begin
          id_owed_q[id] <= id_owed_q[id] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_q <= 1'b0;
      fence_records_q <= '0;
    end else begin
      if (fence) begin
        fence_records_q <= acked_queued - COUNT_W'(fence_pop);
      end else if (fence_pop) begin
        fence_records_q <= fence_records_q - 1'b1;
      end
      if (fence) begin
        fence_q <= 1'b1;
      end else if (fenced) begin
        fence_q <= 1'b0;
      end
    end
  end

  always_comb begin
    owed_any = fence_records_q != '0;
    for (int id = 0; id < WRITE_IDS; id++) begin
      owed_any = owed_any || id_owed_q[id] != '0;
    end
  end

  assign fenced = fence_q && !owed_any;

  // UNUSED
  logic unused_b;
  assign unused_b = ^{dram_gtd_b.resp};

endmodule
