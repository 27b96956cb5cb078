// DRAM client-port model with random latency, random stalls and out-of-order responses.
module tb_gtd_blk_dram
  import mm_pkg::*;
#(
    parameter int unsigned READ_LIMIT = 0  // reads outstanding at most, 0 for no limit
) (
    input  logic        clk,
    input  logic        rst_n,
    input  int unsigned stall_percent,
    input  int unsigned latency_min,
    input  int unsigned latency_max,
    input  logic        ar_valid,
    output logic        ar_ready,
    input  dram_a_t     ar,
    output logic        r_valid,
    output dram_r_t     r,
    input  logic        aw_valid,
    output logic        aw_ready,
    input  dram_a_t     aw,
    input  logic        w_valid,
    output logic        w_ready,
    input  dram_w_t     w,
    output logic        b_valid,
    output dram_b_t     b
);

  typedef logic [MM_DRAM_DATA_W-1:0] line_t;

  typedef struct {
    logic [MM_DRAM_LID_W-1:0] id;
    longint unsigned line;
    int unsigned beats_left;
    longint unsigned due;
  } read_t;

  typedef struct {
    logic [MM_DRAM_LID_W-1:0] id;
    longint unsigned line;
    int unsigned beats;
  } burst_t;

  typedef struct {
    logic [MM_DRAM_LID_W-1:0] id;
    longint unsigned line[$];
    line_t data[$];
    logic [MM_DRAM_STRB_W-1:0] strb[$];
    longint unsigned due;
  } write_t;

  line_t memory[longint unsigned];
  read_t reads[$];
  burst_t bursts[$];
  dram_w_t beats[$];
  write_t writes[$];
  longint unsigned cycle;
  longint unsigned read_due_last[int unsigned];
  longint unsigned write_due_last[int unsigned];
  int unsigned writes_outstanding;
  int unsigned reads_outstanding;
  int unsigned max_reads_outstanding;

  // Lines never written read as a hash of their address
  function automatic line_t background(longint unsigned line);
    line_t value;
    for (int i = 0; i < MM_DRAM_DATA_W / 32; i++) begin
      value[i*32+:32] = 32'(line * 32'h9E37_79B1) ^ 32'(i * 32'h85EB_CA6B) ^ 32'h5BD1_E995;
    end
    return value;
  endfunction

  function automatic line_t read_line(longint unsigned line);
    return memory.exists(line) ? memory[line] : background(line);
  endfunction

  function automatic void write_line(longint unsigned line, line_t data,
                                     logic [MM_DRAM_STRB_W-1:0] strb);
    line_t value;
    value = read_line(line);
    for (int i = 0; i < MM_DRAM_STRB_W; i++) begin
      if (strb[i]) begin
        value[i*8+:8] = data[i*8+:8];
      end
    end
    memory[line] = value;
  endfunction

  function automatic longint unsigned due_time(int unsigned id,
                                               ref longint unsigned last[int unsigned]);
    longint unsigned due;
    due = cycle + longint'($urandom_range(latency_max, latency_min));
    if (last.exists(id) && due <= last[id]) begin
      due = last[id] + 1;
    end
    last[id] = due;
    return due;
  endfunction

  function automatic int unsigned pending_writes();
    return writes_outstanding;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads.delete();
      bursts.delete();
      beats.delete();
      writes.delete();
      read_due_last.delete();
      write_due_last.delete();
      writes_outstanding = 0;
      reads_outstanding  = 0;
      ar_ready <= 1'b0;
      aw_ready <= 1'b0;
      w_ready  <= 1'b0;
      r_valid  <= 1'b0;
      b_valid  <= 1'b0;
      cycle = 0;
    end else begin
      cycle++;

      // ACCEPT
      if (ar_valid && ar_ready) begin
        automatic read_t request;
        request.id = ar.id;
        request.line = longint'(ar.addr) >> 5;
        request.beats_left = int'(ar.len) + 1;
        request.due = due_time(int'(ar.id), read_due_last);
        reads.push_back(request);
        reads_outstanding++;
        if (reads_outstanding > max_reads_outstanding) begin
          max_reads_outstanding = reads_outstanding;
        end
      end
      if (aw_valid && aw_ready) begin
        automatic burst_t burst;
        burst.id = aw.id;
        burst.line = longint'(aw.addr) >> 5;
        burst.beats = int'(aw.len) + 1;
        bursts.push_back(burst);
        writes_outstanding++;
      end
      if (w_valid && w_ready) begin
        beats.push_back(w);
      end

      // Gather complete bursts
      while (bursts.size() != 0 && beats.size() >= bursts[0].beats) begin
        automatic write_t write;
        write.id = bursts[0].id;
        for (int i = 0; i < bursts[0].beats; i++) begin
          automatic dram_w_t beat;
          beat = beats.pop_front();
          write.line.push_back(bursts[0].line + longint'(i));
          write.data.push_back(beat.data);
          write.strb.push_back(beat.strb);
          if (beat.last != (i == bursts[0].beats - 1)) begin
            $error("dram: wlast wrong on beat %0d of a %0d-beat burst", i, bursts[0].beats);
          end
        end
        write.due = due_time(int'(bursts[0].id), write_due_last);
        writes.push_back(write);
        void'(bursts.pop_front());
      end

      // READ DATA
      r_valid <= 1'b0;
      for (int i = 0; i < reads.size(); i++) begin
        if (reads[i].due <= cycle) begin
          automatic logic older_same_id;
          older_same_id = 1'b0;
          for (int j = 0; j < i; j++) begin
            older_same_id |= reads[j].id == reads[i].id;
          end
          if (!older_same_id) begin
            r_valid <= 1'b1;
            r.id <= reads[i].id;
            r.data <= read_line(reads[i].line);
            r.resp <= 2'b00;
            r.last <= reads[i].beats_left == 1;
            reads[i].beats_left--;
            reads[i].line++;
            if (reads[i].beats_left == 0) begin
              reads.delete(i);
              reads_outstanding--;
            end
            break;
          end
        end
      end

      // WRITE RESPONSES
      // Data lands in memory when the response is sent
      b_valid <= 1'b0;
      for (int i = 0; i < writes.size(); i++) begin
        if (writes[i].due <= cycle) begin
          automatic logic older_same_id;
          older_same_id = 1'b0;
          for (int j = 0; j < i; j++) begin
            older_same_id |= writes[j].id == writes[i].id;
          end
          if (!older_same_id) begin
            for (int k = 0; k < writes[i].line.size(); k++) begin
              write_line(writes[i].line[k], writes[i].data[k], writes[i].strb[k]);
            end
            b_valid <= 1'b1;
            b.id <= writes[i].id;
            b.resp <= 2'b00;
            writes.delete(i);
            writes_outstanding--;
            break;
          end
        end
      end

      // STALLS
      ar_ready <= $urandom_range(99) >= stall_percent &&
          (READ_LIMIT == 0 || reads_outstanding < READ_LIMIT);
      aw_ready <= $urandom_range(99) >= stall_percent;
      w_ready  <= $urandom_range(99) >= stall_percent;
    end
  end

endmodule
