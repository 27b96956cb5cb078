// Protocol, room and acknowledge checks for mm_ckpt.
module mm_ckpt_chk
  import mm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic    ckpt_dram_aw_valid,
    input logic    ckpt_dram_aw_ready,
    input dram_a_t ckpt_dram_aw,
    input logic    ckpt_dram_w_valid,
    input logic    ckpt_dram_w_ready,
    input dram_w_t ckpt_dram_w,
    input logic    dram_ckpt_b_valid,
    input logic    done_valid,
    input logic    ckpt_dram_ar_valid,
    input logic    ckpt_dram_ar_ready,
    input dram_a_t ckpt_dram_ar,
    input logic    dram_ckpt_r_valid,
    input dram_r_t dram_ckpt_r,

    input logic ckpt_alloc_image_valid,
    input logic ckpt_alloc_image_ready,
    input logic [31:0] image_number,
    input logic alloc_ckpt_image_done_valid,

    input logic [7:0] event_valid,
    input logic [7:0] event_ready,
    input logic [7:0] event_ack,
    input logic accept,
    input journal_kind_e accepted_kind,
    input logic room_any,
    input logic room_open,
    input journal_seq_t fill_q,
    input journal_seq_t records_q,
    input logic running,
    input logic open_overflow,
    input logic ack_pop,
    input logic [6:0] answered_q,
    input logic [6:0] ack_count,
    input logic erase_acked,
    input logic erase_taken,
    input logic [2:0] erases_out,
    input logic rebuild_ckpt_busy,
    input logic [7:0] room_for,
    input logic format_waiting,
    input logic [7:0] held,
    input logic [7:0] exempt
);

  // The bench reads this count, so a failed property also fails the test
  int unsigned failures = 0;

  function automatic void report(string message);
    $error("mm_ckpt: %s", message);
    failures++;
  endfunction

  // HANDSHAKES HELD
  aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ckpt_dram_aw_valid && !ckpt_dram_aw_ready |=> ckpt_dram_aw_valid && $stable(
      ckpt_dram_aw
  ))
  else report("journal write address changed before it was accepted");

  w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ckpt_dram_w_valid && !ckpt_dram_w_ready |=> ckpt_dram_w_valid && $stable(
      ckpt_dram_w
  ))
  else report("journal write data changed before it was accepted");

  single_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      ckpt_dram_aw_valid |-> ckpt_dram_aw.len == '0 && ckpt_dram_aw.addr[4:0] == '0)
  else report("journal write is not one aligned beat");

  response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) dram_ckpt_b_valid |-> done_valid)
  else report("write response with no journal beat in flight");

  // TABLE READS OF THE IMAGE
  logic [1:0] table_reads_q;
  logic table_answer;

  assign table_answer = dram_ckpt_r_valid && dram_ckpt_r.id == MM_DRAM_LID_W'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_reads_q <= '0;
    end else begin
      table_reads_q <= table_reads_q + 2'(ckpt_dram_ar_valid && ckpt_dram_ar_ready) -
          2'(table_answer);
    end
  end

  ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ckpt_dram_ar_valid && !ckpt_dram_ar_ready |=> ckpt_dram_ar_valid && $stable(
      ckpt_dram_ar
  ))
  else report("table read address changed before it was accepted");

  ar_single_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      ckpt_dram_ar_valid |-> ckpt_dram_ar.len == '0 && ckpt_dram_ar.addr[4:0] == '0)
  else report("table read is not one aligned beat");

  one_table_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ckpt_dram_ar_valid |-> table_reads_q == '0) and (table_answer |-> table_reads_q == 2'd1))
  else report("more than one table read in flight, or an answer with none");

  // IMAGE TOKENS
  // mm_alloc keeps one checkpoint number for every image program in flight, so a unit of another
  // checkpoint may only start once every earlier unit has answered.
  int unsigned image_units_out;
  logic [31:0] image_number_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      image_units_out <= 0;
      image_number_q  <= '0;
    end else begin
      image_units_out <= image_units_out + 32'(ckpt_alloc_image_valid && ckpt_alloc_image_ready) -
          32'(alloc_ckpt_image_done_valid);
      if (ckpt_alloc_image_valid && ckpt_alloc_image_ready) begin
        image_number_q <= image_number;
      end
    end
  end

  one_image_number :
  assert property (@(posedge clk) disable iff (!rst_n)
      ckpt_alloc_image_valid && ckpt_alloc_image_ready && image_units_out != 0 |->
      image_number == image_number_q)
  else report("image unit of a new checkpoint while units of the last one are in flight");

  // ROOM DURING A REBUILD
  // No checkpoint can free the journal before CTRL.enable, so a record of the rebuild held for room
  // waits for good. The write-backs and lost pages of a rebuild take no slot, and the opens and
  // closes of its map superblocks and the marks of its map fills must fit above the last 16 slots.
  rebuild_record_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      rebuild_ckpt_busy && running |-> (event_valid & ~room_for) == '0)
  else report("a record of the rebuild waits for journal room");

  // ROOM DURING A FORMAT WAIT
  // No root can free the journal before the format, so no record of a producer may wait for room
  // or behind a hold. The checkpoint's own records are source 0 and keep their rules.
  format_record_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      format_waiting && running |-> (event_valid & ~room_for & ~8'h01) == '0 &&
      (event_valid & held & ~exempt & ~8'h01) == '0)
  else report("a record waits for journal room while a format waits");

  // ARBITER
  ready_only_when_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (event_ready & ~event_valid) == '0)
  else report("ready given to a source without a record");

  one_accept :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(event_ready))
  else report("more than one record accepted in a cycle");

  accept_while_running :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> running)
  else report("record accepted during the format clear");

  // ROOM
  fill_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) running |-> fill_q <= records_q)
  else report("fill above the journal size");

  room_for_any :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> room_any)
  else report("record accepted into a full journal");

  // The mark of a map fill during a rebuild may take the reserve, as the other rebuild records do
  reserve_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && (accepted_kind == JR_TRIM || (accepted_kind == JR_UNC && !rebuild_ckpt_busy)) |->
      room_open)
  else report("trim or mark accepted into the reserve");

  open_set_fits :
  assert property (@(posedge clk) disable iff (!rst_n) !open_overflow)
  else report("more superblocks open than the open set holds");

  // ACKNOWLEDGES
  one_ack :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(event_ack))
  else report("more than one acknowledge in a cycle");

  ack_answered :
  assert property (@(posedge clk) disable iff (!rst_n) ack_pop |-> answered_q != '0)
  else report("acknowledge before a write response");

  answered_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) answered_q <= ack_count)
  else report("more records answered than accepted");

  // WRITE FENCE
  // mm_gc hands an erased report to mm_blk only after the acknowledge of its record, and its two
  // lanes and report register hold at most three
  erased_after_ack :
  assert property (@(posedge clk) disable iff (!rst_n) erase_taken |-> erases_out != '0)
  else report("erased report taken without an acknowledged erase record");

  erases_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) erases_out <= 3'd3)
  else report("more erase records acknowledged and not taken than mm_gc holds");

endmodule
